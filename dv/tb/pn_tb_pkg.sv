package pn_tb_pkg;

  `include "pn_types.svh"
  `include "pn_scoreboard.svh"
  `include "pn_model.svh"
  `include "pn_fetch.svh"
  `include "pn_backend.svh"
  `include "pn_apb_driver.svh"
  `include "pn_env.svh"
  `include "pn_tests.svh"

endpackage
