+incdir+rtl
+incdir+dv/tb_mdp
dv/gl/pn_mdp_shell.sv
dv/gl/pn_mdp_known_chk.sv
dv/sva/pn_mdp_proto_chk.sv
dv/tb_mdp/pn_mdp_if.sv
dv/tb_mdp/pn_mdp_tb_pkg.sv
dv/tb_mdp/tb_mdp_top.sv
