+incdir+rtl
rtl/pn_trn.v
dv/sva/pn_trn_chk.sv
dv/unit/trn/tb_trn.sv
