+incdir+rtl
rtl/pn_ram_sp.v
rtl/pn_wgt_lane.v
rtl/pn_wgt.v
