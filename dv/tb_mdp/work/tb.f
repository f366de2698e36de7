+define+PN_MDP_WORK
+incdir+dv/tb_mdp/work
-f dv/tb_mdp/bench.f
dv/tb_mdp/work/pn_mdp_work_pkg.sv
dv/tb_mdp/tb_mdp_top.sv
