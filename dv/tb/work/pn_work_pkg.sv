package pn_work_pkg;

  import pn_tb_pkg::*;

  `include "pn_trace.svh"
  `include "pn_gshare.svh"
  `include "pn_trace_source.svh"
  `include "pn_trace_test.svh"
  `include "pn_work_tests.svh"

endpackage
