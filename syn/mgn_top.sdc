# Timing constraints for mgn_top and for each unit laid out alone.
# Units laid out alone see only clk_core; the front end also sees clk_fe.

set core_period 16.29
set fe_period 48.87

create_clock -name clk_core -period $core_period [get_ports clk_core]
if {[llength [get_ports -quiet clk_fe]] > 0} {
  create_clock -name clk_fe -period $fe_period [get_ports clk_fe]
  # The two clocks are unrelated at run time; every crossing goes through the
  # gray-coded FIFO or a two-flop synchronizer.
  set_clock_groups -asynchronous -group {clk_core} -group {clk_fe}
}

# Port delays: a quarter of the period for the maximum, a small hold margin
# for the minimum, on every data port of its clock.
set core_inputs {}
set fe_inputs {}
foreach port_object [all_inputs] {
  set port [get_full_name $port_object]
  if {[string match clk_* $port] || [string match rst_* $port]} { continue }
  if {[string match fe_a_* $port] || [string match fe_b_* $port]} {
    lappend fe_inputs $port
  } else {
    lappend core_inputs $port
  }
}
if {[llength $core_inputs] > 0} {
  set_input_delay -max [expr {$core_period * 0.25}] -clock clk_core [get_ports $core_inputs]
  set_input_delay -min 0.5 -clock clk_core [get_ports $core_inputs]
}
if {[llength $fe_inputs] > 0 && [llength [get_clocks -quiet clk_fe]] > 0} {
  set_input_delay -max [expr {$fe_period * 0.25}] -clock clk_fe [get_ports $fe_inputs]
  set_input_delay -min 0.5 -clock clk_fe [get_ports $fe_inputs]
}
set_output_delay -max [expr {$core_period * 0.25}] -clock clk_core [all_outputs]
set_output_delay -min 0.5 -clock clk_core [all_outputs]

# Resets assert asynchronously and are released through synchronizers, so
# the external reset pins carry no timed path.
foreach reset_port {rst_core_n rst_fe_n core_rst_n fe_rst_n} {
  if {[llength [get_ports -quiet $reset_port]] > 0} {
    set_false_path -from [get_ports $reset_port]
  }
}

set_load 0.01 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 [all_inputs]
