`verilator_config

// Only the testbench is seen from cocotb, so the design stays private to the model.
public_flat_rw -module "mgn_tb" -var "*"
public_flat_rw -module "mgn_tb_player" -var "*"

// The tracking bench's Verilator run builds with this file too.
public_flat_rw -module "mgn_trk_tb" -var "*"
public_flat_rw -module "mgn_trk_player" -var "*"
public_flat_rw -module "mgn_trk_log" -var "*"
public_flat_rw -module "mgn_trk_mem" -var "*"
