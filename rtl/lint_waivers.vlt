`verilator_config
// Waivers for the Verilator lint of the shipped builds. Each line carries its reason.

// Every module includes the whole shared definitions file and uses only some of it.
lint_off -rule UNUSEDPARAM -file "*" -match "*'MGN_*'"
lint_off -rule UNUSEDPARAM -file "*" -match "*'ICM_*'"
lint_off -rule UNUSEDPARAM -file "*" -match "*'GPC_*'"

// Every chain unit receives the whole job descriptor and latches only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'ctl_job_desc'*"

// Units whose windows hold only read-only registers ignore the write data.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'ctl_rb_wdata'*"

// The acquisition overlay output is for confirmation jobs, whose unit takes the
// overlay from the descriptor instead.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mgn_top.v" -match "*'cgen_acq_ovl'"

// APB pprot and AXI bid are ignored by the interface definition; paddr[1:0] too.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/mgn_ctl.v" -match "*'pprot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/mgn_ctl.v" -match "*'m_axi_bid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/mgn_ctl_apb.v" -match "*'paddr'*"

// The push check reads only the descriptor fields it validates.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/mgn_ctl_check.v" -match "*'ctl_stage_desc'*"

// The writer's small FIFOs leave their fill count open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/ctl/mgn_ctl_axi.v"

// Short delay lines are flop chains that carry data only and need no reset.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fft/mgn_fft_delay.v" -match "*'rst_n'*"

// Placeholder bodies of units not built yet take their ports unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/icm/mgn_icm.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/mgn_trk.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lpa/mgn_lpa.v"
