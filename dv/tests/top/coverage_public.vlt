`verilator_config

// Only the testbench is seen from cocotb, so the design stays private to the model.
public_flat_rw -module "mgn_tb" -var "*"
public_flat_rw -module "mgn_tb_player" -var "*"
