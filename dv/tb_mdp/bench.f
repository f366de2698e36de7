+incdir+rtl
+incdir+dv/tb_mdp
-f rtl/pn_mdp.f
dv/sva/pn_mreq_chk.sv
dv/sva/pn_mtab_chk.sv
dv/sva/pn_mtrn_chk.sv
dv/sva/pn_mtrk_chk.sv
dv/sva/pn_mcsr_chk.sv
dv/sva/pn_mdp_proto_chk.sv
dv/sva/pn_mdp_inv_chk.sv
dv/tb_mdp/pn_mdp_if.sv
dv/tb_mdp/pn_mdp_tb_pkg.sv
