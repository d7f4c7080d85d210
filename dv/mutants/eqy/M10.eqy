# M10: reset value of cur_last_pass in mgn_fft_sched. Every register with a
# reset starts from its reset value (run.py writes the init scripts) and the
# whole module is one partition, so the check runs from reset. Only the
# mutated register is left unmatched. It is read only when an inverse frame
# is issued, and a block take writes it before that.

[gold]
read_verilog -I . gold.v
prep -top mgn_fft_sched
memory
script gold_inits.ys

[gate]
read_verilog -I . gate.v
prep -top mgn_fft_sched
memory
script gate_inits.ys

[match mgn_fft_sched]
gold-nomatch cur_last_pass

[collect mgn_fft_sched]
group *

[strategy pdr]
use sby
engine abc pdr
