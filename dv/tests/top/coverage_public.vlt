`verilator_config

// Only the testbench is seen from cocotb, so the design stays private to the model.
public_flat_rw -module "mgn_tb" -var "*"
public_flat_rw -module "mgn_tb_player" -var "*"

// The one backdoor: test_top_tick_wrap deposits the front end's tick counter and its phase.
public_flat_rw -module "mgn_fe_tick" -var "tick_next_q"
public_flat_rw -module "mgn_fe_tick" -var "tick_next_phase_q"

// The tracking bench's Verilator run builds with this file too.
public_flat_rw -module "mgn_trk_tb" -var "*"
public_flat_rw -module "mgn_trk_player" -var "*"
public_flat_rw -module "mgn_trk_log" -var "*"
public_flat_rw -module "mgn_trk_mem" -var "*"
