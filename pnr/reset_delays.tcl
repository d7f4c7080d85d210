# Reset port delays, given once placement has buffered the reset nets

# The unit resets are released by the reset synchronizers of mgn_top, so
# their release is timed like data from the same clock. They are left out
# of the SDC because their unbuffered fan-out would swamp timing-driven
# placement.
foreach {reset_port clock_name} {core_rst_n clk_core fe_rst_n clk_fe} {
  if {[llength [get_ports -quiet $reset_port]] == 0 || [llength [get_clocks -quiet $clock_name]] == 0} {
    continue
  }
  set period [get_property [get_clocks $clock_name] period]
  set_input_delay -max [expr {$period * 0.25}] -clock $clock_name [get_ports $reset_port]
  set_input_delay -min 0.5 -clock $clock_name [get_ports $reset_port]
}

# In mgn_fe the core reset also clears the front-end reset synchronizers,
# which release it again on clk_fe. That crossing is bounded like the
# others in the SDC and has no hold check.
if {[llength [get_ports -quiet core_rst_n]] > 0 && [llength [get_clocks -quiet clk_fe]] > 0} {
  set fe_period [get_property [get_clocks clk_fe] period]
  set_max_delay $fe_period -ignore_clock_latency -from [get_ports core_rst_n] -to [get_clocks clk_fe]
  set_false_path -hold -from [get_ports core_rst_n] -to [get_clocks clk_fe]
}
