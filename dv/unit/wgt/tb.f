+incdir+rtl
rtl/pn_ram_sp.v
rtl/pn_wgt_lane.v
rtl/pn_wgt.v
dv/sva/pn_wgt_chk.sv
dv/unit/wgt/tb_wgt.sv
