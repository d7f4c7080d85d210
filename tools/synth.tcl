# Synthesis of one build for SG13G2 at the slow corner with the SRAM macros.
# Arguments: top, file list, output folder, SDC, threads, then the macro names in use.
lassign $argv top file_list out_dir sdc_file threads
set macros [lrange $argv 5 end]

proc read_lines {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return [split $text "\n"]
}

set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set_thread_count $threads

read_liberty $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach macro $macros {
  read_liberty $pdk/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
}
read_lef -tech $pdk/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef -library $pdk/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach macro $macros {
  read_lef -library $pdk/sg13g2_sram/lef/${macro}.lef
}

set files {}
foreach line [read_lines $file_list] {
  set line [string trim $line]
  if {$line eq "" || [string match "+incdir+*" $line]} { continue }
  if {[string match "-f *" $line]} {
    foreach inner [read_lines [string range $line 3 end]] {
      set inner [string trim $inner]
      if {$inner ne "" && ![string match "+incdir+*" $inner] && ![string match "-f *" $inner]} {
        lappend files $inner
      }
    }
    continue
  }
  lappend files $line
}
set_design_rules -same_polarity
read_rtl -top $top -include rtl/include -define MGN_SRAM_MACROS=1 -ignore_assertions {*}$files
link_design $top
read_sdc $sdc_file

synthesize -effort medium -goal speed

file mkdir $out_dir
write_netlist $out_dir/$top.v
report_checks -path_count 20 -format end > $out_dir/timing_end.rpt
report_checks -path_count 5 > $out_dir/timing.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
