-f dv/tb_mdp/bench.f
dv/tb_mdp/tb_mdp_top.sv
