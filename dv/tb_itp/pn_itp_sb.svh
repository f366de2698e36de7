class pn_itp_sb;
  int          checks;
  int          errors;
  int          max_errors = 10;
  longint      cycle;
  int          cover_hits[string];

  // ITEMS COMPARED
  longint      n_rsp;                   // response cycles, with or without a response
  longint      n_answer;                // answered slots compared field by field
  longint      n_req_ready;
  longint      n_cmt_ready;
  longint      n_reg;                   // register transfers
  longint      n_write;                 // update cycles compared on the table writes

  function void check(bit ok, string what, string detail = "");
    checks++;
    if (!ok) fail(what, detail);
  endfunction

  function void fail(string what, string detail = "");
    errors++;
    $error("cycle %0d: %s %s", cycle, what, detail);
    if (errors >= max_errors) $fatal(1, "TEST FAILED: %0d errors, stopping", errors);
  endfunction

  function void hit(string name, int n = 1);
    if (cover_hits.exists(name)) cover_hits[name] += n;
    else cover_hits[name] = n;
  endfunction

  function int count(string name);
    return cover_hits.exists(name) ? cover_hits[name] : 0;
  endfunction

  // Directed case reached
  function void require(string name, int at_least = 1);
    checks++;
    if (count(name) < at_least)
      fail("cover point not reached", $sformatf("%s: %0d of %0d", name, count(name), at_least));
  endfunction

  function void report();
    $display("compared: %0d response cycles, %0d answered slots, %0d request-ready cycles, %0d commit-ready cycles, %0d register transfers, %0d update cycles",
             n_rsp, n_answer, n_req_ready, n_cmt_ready, n_reg, n_write);
    foreach (cover_hits[name]) $display("  cover %s %0d", name, cover_hits[name]);
  endfunction
endclass
