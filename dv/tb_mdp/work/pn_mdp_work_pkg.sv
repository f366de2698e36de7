package pn_mdp_work_pkg;

  import pn_mdp_tb_pkg::*;

  `include "pn_mdp_mtrace.svh"
  `include "pn_mdp_work_tests.svh"

endpackage
