# Synthesis of one unit for its layout, with the stages the equivalence
# checker takes as hints.
# Arguments: top, flat file list, output folder, SDC, threads, then macros.
lassign $argv top file_list out_dir sdc_file threads
set macros [lrange $argv 5 end]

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

set handle [open $file_list r]
set files {}
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne ""} {
    lappend files $line
  }
}
close $handle

set_design_rules -same_polarity
read_rtl -top $top -include rtl/include -define MGN_SRAM_MACROS=1 -ignore_assertions {*}$files
link_design $top
read_sdc $sdc_file

file mkdir $out_dir
synthesize -effort medium -goal speed -stages $out_dir/stages

write_netlist $out_dir/$top.v
report_checks -path_count 5 > $out_dir/timing.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
