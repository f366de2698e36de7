package pn_obs_pkg;

  // MONITOR COPIES
  // The monitors write these at the falling edge, mid-cycle.
  bit [1023:0] wgt_op_done;
  bit [447:0]  sum_sr;
  bit [30:0]   sum_hist;
  bit [447:0]  trn_r;
  bit [30:0]   trn_g;

  // BINDING FLAGS
  bit          wgt_bound;
  bit          sum_bound;
  bit          trn_bound;

  // PROTOCOL CHECKER
  int          proto_errors;
  int          proto_checks;
  bit          proto_quiet;

endpackage
