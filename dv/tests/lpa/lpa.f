-f rtl/lib/lib.f
-f rtl/lpa/lpa.f
dv/checkers/mgn_lpa_chk.sv
