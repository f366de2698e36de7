+incdir+rtl
rtl/pn_rst_sync.v
rtl/pn_ram_sp.v
rtl/pn_ram_1r1w.v
rtl/pn_req.v
rtl/pn_wgt.v
rtl/pn_wgt_lane.v
rtl/pn_sum.v
rtl/pn_trk.v
rtl/pn_rcv.v
rtl/pn_trn.v
rtl/pn_csr.v
rtl/pn_bpu.v
