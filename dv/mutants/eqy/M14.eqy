# M14: reset value of ctl_wr_start in mgn_ctl_queue. The queue output on its
# own differs during reset, so we compare the whole controller, flattened,
# with the RAM and FIFO wrappers and the unchanged APB, register and check
# blocks read as black boxes. Every register starts from its reset value
# (run.py writes the init scripts). A start pulse right after reset loads
# the burst planner with the values it already holds from reset.
#
# Everything except ctl_wr_start is matched and compared in every cycle, so
# k-induction is enough. Both copies of ctl_wr_start follow the same
# next-state function, and they can differ only in the first cycle after a
# reset, when every register is at its reset value.

[gold]
read_verilog -lib -I . rtl/lib/mgn_ram_1p.v rtl/lib/mgn_ram_2p.v rtl/lib/mgn_fifo_sync.v
read_verilog -lib -I . rtl/ctl/mgn_ctl_apb.v rtl/ctl/mgn_ctl_regs.v rtl/ctl/mgn_ctl_check.v
read_verilog -I . gold.v rtl/ctl/mgn_ctl_axi.v rtl/ctl/mgn_ctl.v
prep -top mgn_ctl
flatten
script gold_inits.ys

[gate]
read_verilog -lib -I . rtl/lib/mgn_ram_1p.v rtl/lib/mgn_ram_2p.v rtl/lib/mgn_fifo_sync.v
read_verilog -lib -I . rtl/ctl/mgn_ctl_apb.v rtl/ctl/mgn_ctl_regs.v rtl/ctl/mgn_ctl_check.v
read_verilog -I . gate.v rtl/ctl/mgn_ctl_axi.v rtl/ctl/mgn_ctl.v
prep -top mgn_ctl
flatten
script gate_inits.ys

[match mgn_ctl]
gold-nomatch *ctl_wr_start

[collect mgn_ctl]
group *

[strategy induction]
use sby
engine smtbmc
depth 4
