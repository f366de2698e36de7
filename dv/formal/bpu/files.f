pn_rst_sync.v
pn_ram_sp.v
pn_ram_1r1w.v
pn_req.v
pn_wgt.v
pn_wgt_lane.v
pn_sum.v
pn_trk.v
pn_rcv.v
pn_trn.v
pn_csr.v
pn_bpu.v
pn_bpu_inv_chk.sv
pn_bpu_formal.sv
