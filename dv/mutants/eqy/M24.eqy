# M24: the LOG2K clamp in mgn_icm_regs compares with >= instead of >. The
# two differ only when the field equals the largest group size, and then
# both give that size, so the register block is equal at its ports. Every
# register is matched and the clamp is combinational, so a short induction
# settles it.

[gold]
read_verilog -lib -I . rtl/lib/mgn_sync2.v
read_verilog -I . gold.v
prep -top mgn_icm_regs
script gold_inits.ys

[gate]
read_verilog -lib -I . rtl/lib/mgn_sync2.v
read_verilog -I . gate.v
prep -top mgn_icm_regs
script gate_inits.ys

[collect mgn_icm_regs]
group *

[strategy induction]
use sby
engine smtbmc
depth 2
