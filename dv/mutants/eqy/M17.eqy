# M17: reset value of read_1 in mgn_det_store. The RAM banks are unchanged
# and are read as black boxes. Every register starts from its reset value
# (run.py writes the init scripts) and only the ports and the banks are
# matched, so the bank pipeline is compared from reset. With read_1 set in
# the first cycle, bank_2 takes bank_1, which is still at its reset value.

[gold]
read_verilog -lib -I . rtl/lib/mgn_ram_1p.v
read_verilog -I . gold.v
prep -top mgn_det_store
script gold_inits.ys

[gate]
read_verilog -lib -I . rtl/lib/mgn_ram_1p.v
read_verilog -I . gate.v
prep -top mgn_det_store
script gate_inits.ys

[match mgn_det_store]
gold-nomatch read_1
gold-nomatch bank_1
gold-nomatch bank_2

[collect mgn_det_store]
group *

[strategy pdr]
use sby
engine abc pdr
