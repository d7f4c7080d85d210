// Code memory word order, included inside every module that steps through
// the words of a memory code or overlay, after mgn_defs.vh; holds functions only.

// word that follows a word, back to word 0 after the last one
function [MGN_CMEM_WORD_W-1:0] mgn_word_after;
  input [MGN_CMEM_WORD_W-1:0] word;
  input [MGN_CMEM_WORD_W-1:0] last_word;
  begin
    mgn_word_after = (word == last_word) ? {MGN_CMEM_WORD_W{1'b0}} : word + 1'b1;
  end
endfunction
