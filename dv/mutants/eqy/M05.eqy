# M05: reset value of gen_target_q in mgn_cgen_core, original (gold) against
# the mutant (gate). run.py places both copies in the working directory and
# writes the init scripts, which start every register from its reset value.
#
# Only the ports are matched, so the two designs are compared as one
# sequential problem from reset and PDR has to find the invariant itself.
# The target is read only while a seek runs, and every seek starts with a
# load that writes it.

[gold]
read_verilog -I . gold.v
prep -top mgn_cgen_core
script gold_inits.ys

[gate]
read_verilog -I . gate.v
prep -top mgn_cgen_core
script gate_inits.ys

[match mgn_cgen_core]
gold-nomatch gen_*

[collect mgn_cgen_core]
group *

[strategy pdr]
use sby
engine abc pdr
