# Timing constraints for mgn_top and for each unit laid out alone.
# Units laid out alone see only clk_core; the front end also sees clk_fe.

set core_period 16.29
set fe_period 48.87

create_clock -name clk_core -period $core_period [get_ports clk_core]
if {[llength [get_ports -quiet clk_fe]] > 0} {
  create_clock -name clk_fe -period $fe_period [get_ports clk_fe]
}

# Port delays: a quarter of the period for the maximum, a small hold margin
# for the minimum, on every data port of its clock. Only the front-end
# sample ports belong to clk_fe.
set core_inputs {}
set fe_inputs {}
set has_fe_clock [expr {[llength [get_clocks -quiet clk_fe]] > 0}]
foreach port_object [all_inputs] {
  set port [get_full_name $port_object]
  if {[string match clk_* $port] || [string match rst_* $port] || [string match *_rst_n $port]} {
    continue
  }
  if {$has_fe_clock && ([string match fe_a_* $port] || [string match fe_b_* $port])} {
    lappend fe_inputs $port
  } else {
    lappend core_inputs $port
  }
}
if {[llength $core_inputs] > 0} {
  set_input_delay -max [expr {$core_period * 0.25}] -clock clk_core [get_ports $core_inputs]
  set_input_delay -min 0.5 -clock clk_core [get_ports $core_inputs]
}
if {[llength $fe_inputs] > 0} {
  set_input_delay -max [expr {$fe_period * 0.25}] -clock clk_fe [get_ports $fe_inputs]
  set_input_delay -min 0.5 -clock clk_fe [get_ports $fe_inputs]
}
set_output_delay -max [expr {$core_period * 0.25}] -clock clk_core [all_outputs]
set_output_delay -min 0.5 -clock clk_core [all_outputs]

# The external resets of mgn_top assert asynchronously and are released
# through the reset synchronizers, so these two pins carry no timed path.
# The unit resets (core_rst_n, fe_rst_n) come from those synchronizers and
# get their port delays once placement has buffered them.
foreach reset_port {rst_core_n rst_fe_n} {
  if {[llength [get_ports -quiet $reset_port]] > 0} {
    set_false_path -from [get_ports $reset_port]
  }
}

# Clock crossings
# The two clocks have no known phase relation, so every crossing is bounded
# by a maximum delay on the data path alone and has no hold check. A crossing
# that is not listed here is timed as if the clocks were synchronous.
# Patterns match the flat netlist whatever separator the hierarchy left.
if {$has_fe_clock} {
  # The write pointer steps at most once a sample period. Arriving within
  # that period, it never shows the reader bits of two different steps.
  set write_pointer [get_cells -quiet *u_fifo?wr_gray_q*]
  set write_pointer_sync [get_cells -quiet *u_fifo?u_wr_ptr_sync?sync_meta_q*]
  if {[llength $write_pointer] > 0 && [llength $write_pointer_sync] > 0} {
    set_max_delay $fe_period -ignore_clock_latency -from $write_pointer -to $write_pointer_sync
    set_false_path -hold -from $write_pointer -to $write_pointer_sync
  }

  # The read pointer may step every core cycle, so its bound is a core
  # period, well inside one sample period.
  set read_pointer [get_cells -quiet *u_fifo?rd_gray_q*]
  set read_pointer_sync [get_cells -quiet *u_fifo?u_rd_ptr_sync?sync_meta_q*]
  if {[llength $read_pointer] > 0 && [llength $read_pointer_sync] > 0} {
    set_max_delay $core_period -ignore_clock_latency -from $read_pointer -to $read_pointer_sync
    set_false_path -hold -from $read_pointer -to $read_pointer_sync
  }

  # An entry is read four core cycles after its write pointer reaches the
  # synchronizer at the earliest. Bounding the entry at one core period
  # keeps it settled by then whatever the pointer path takes.
  set fifo_entries [get_cells -quiet *u_fifo?fifo_mem*]
  if {[llength $fifo_entries] > 0} {
    set_max_delay $core_period -ignore_clock_latency -from $fifo_entries -to [get_clocks clk_core]
    set_false_path -hold -from $fifo_entries -to [get_clocks clk_core]
  }

  # The write-side reset reaches the read side only as the run flag. The
  # write pointer jumps to zero in that reset and has two more stages, so the
  # read side stops before it can see the jump as long as the flag arrives
  # within a core period of it. Half a period leaves the other half for skew
  # between the resets of the two flops.
  set run_flag [get_cells -quiet *u_fifo?wr_run_q*]
  set run_flag_sync [get_cells -quiet *u_fifo?u_wr_run_sync?sync_meta_q*]
  if {[llength $run_flag] > 0 && [llength $run_flag_sync] > 0} {
    set_max_delay [expr {$core_period * 0.5}] -ignore_clock_latency -from $run_flag -to $run_flag_sync
    set_false_path -hold -from $run_flag -to $run_flag_sync
  }

  # In mgn_top the core reset also clears the front-end reset synchronizers,
  # which release it on clk_fe.
  set core_reset [get_cells -quiet *u_core_rst_sync?rst_out_q*]
  if {[llength $core_reset] > 0} {
    set_max_delay $fe_period -ignore_clock_latency -from $core_reset -to [get_clocks clk_fe]
    set_false_path -hold -from $core_reset -to [get_clocks clk_fe]
  }
}

set_load 0.01 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 [all_inputs]
