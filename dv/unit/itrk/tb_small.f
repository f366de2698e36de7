rtl/pn_itrk.v
dv/sva/pn_itrk_chk.sv
dv/unit/itrk/tb_itrk.sv
dv/unit/itrk/tb_itrk_small.sv
