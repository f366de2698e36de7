+incdir+rtl
rtl/pn_mtrk.v
dv/sva/pn_mtrk_chk.sv
dv/unit/mtrk/tb_mtrk.sv
