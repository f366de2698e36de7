+incdir+rtl
rtl/pn_iupd.v
dv/sva/pn_iupd_chk.sv
dv/unit/iupd/tb_iupd.sv
