-f rtl/lib/lib.f
-f rtl/lpa/lpa.f
dv/checkers/mgn_lpa_chk.sv
dv/checkers/mgn_lpa_spm_chk.sv
dv/checkers/mgn_lpa_queue_chk.sv
dv/checkers/mgn_lpa_engine_chk.sv
