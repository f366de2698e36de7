package pn_itp_work_pkg;

  import pn_itp_tb_pkg::*;

  `include "pn_itp_itrace.svh"
  `include "pn_itp_last_target.svh"
  `include "pn_itp_trace_source.svh"
  `include "pn_itp_work_tests.svh"

endpackage
