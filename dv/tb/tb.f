+incdir+rtl
+incdir+dv/tb
-f rtl/pn_bpu.f
dv/tb/pn_obs_pkg.sv
dv/tb/pn_tb_pkg.sv
dv/tb/pn_bpu_if.sv
dv/tb/pn_obs_bind.sv
dv/sva/pn_bpu_proto_chk.sv
dv/sva/pn_req_chk.sv
dv/sva/pn_wgt_chk.sv
dv/sva/pn_sum_chk.sv
dv/sva/pn_trk_chk.sv
dv/sva/pn_rcv_chk.sv
dv/sva/pn_trn_chk.sv
dv/sva/pn_csr_chk.sv
dv/sva/pn_bpu_inv_chk.sv
dv/tb/tb_top.sv
