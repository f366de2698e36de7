+incdir+rtl
rtl/pn_mtrn.v
dv/sva/pn_mtrn_chk.sv
dv/unit/mtrn/tb_mtrn.sv
