-f dv/tb_mdp/tb.f
+incdir+dv/tb_mdp/work
dv/tb_mdp/work/pn_mdp_work_pkg.sv
dv/tb_mdp/work/tb_mdp_work.sv
