+incdir+rtl
+incdir+dv/tb
dv/tb/pn_obs_pkg.sv
dv/tb/pn_tb_pkg.sv
dv/tb/pn_bpu_if.sv
dv/tb/pn_obs_bind.sv
dv/sva/pn_bpu_proto_chk.sv
dv/tb/tb_top.sv
