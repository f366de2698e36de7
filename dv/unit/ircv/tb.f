rtl/pn_ircv.v
dv/sva/pn_ircv_chk.sv
dv/unit/ircv/tb_ircv.sv
