package pn_itp_tb_pkg;

  `include "pn_itp_types.svh"
  `include "pn_itp_sb.svh"
  `include "pn_itp_model.svh"
  `include "pn_itp_fe.svh"
  `include "pn_itp_be.svh"
  `include "pn_itp_apb.svh"
  `include "pn_itp_env.svh"
  `include "pn_itp_tests.svh"

endpackage
