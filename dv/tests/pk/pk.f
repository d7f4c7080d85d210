-f rtl/pk/pk.f
dv/checkers/mgn_pk_chk.sv
