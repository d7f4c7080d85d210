# Sign-off figures of a routed unit, one section each, for the unit summary

# The flow runs this file inside a procedure, so the procedures below take
# the report's path rather than a global.
set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set handle [open $signoff_file w]
close $handle

proc signoff_line {signoff_file text} {
  set handle [open $signoff_file a]
  puts $handle $text
  close $handle
}

# worst slack of each path group per corner
foreach corner [sta::corners] {
  set corner_name [$corner name]
  signoff_line $signoff_file "== setup $corner_name"
  report_checks -path_delay max -corner $corner_name -format slack_only -digits 3 >> $signoff_file
  signoff_line $signoff_file "== hold $corner_name"
  report_checks -path_delay min -corner $corner_name -format slack_only -digits 3 >> $signoff_file
}

# cells, area and utilization
set block [ord::get_db_block]
set logic_cells 0
set macro_cells 0
foreach inst [$block getInsts] {
  set master_type [[$inst getMaster] getType]
  if {$master_type eq "BLOCK"} {
    incr macro_cells
  } elseif {$master_type eq "CORE"} {
    incr logic_cells
  }
}
signoff_line $signoff_file "== cells"
signoff_line $signoff_file "logic cells $logic_cells"
signoff_line $signoff_file "macros $macro_cells"
signoff_line $signoff_file "== area"
report_design_area >> $signoff_file

# A signal net with two or more pins and no wire was left unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
signoff_line $signoff_file "== routing"
signoff_line $signoff_file "unrouted nets $unrouted"
