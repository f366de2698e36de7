rtl/pn_sum.v
dv/sva/pn_sum_chk.sv
dv/unit/sum/tb_sum.sv
