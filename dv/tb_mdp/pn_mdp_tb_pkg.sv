package pn_mdp_tb_pkg;

  `include "pn_mdp_types.svh"
  `include "pn_mdp_sb.svh"
  `include "pn_mdp_model.svh"
  `include "pn_mdp_model_selftest.svh"
  `include "pn_mdp_disp.svh"
  `include "pn_mdp_be.svh"
  `include "pn_mdp_apb.svh"
  `include "pn_mdp_env.svh"
  `include "pn_mdp_tests.svh"

endpackage
