class pn_mdp_sb;
  int     checks;
  int     errors;
  int     max_errors = 10;
  longint cycle;
  int     cover_hits[string];
  bit     quiet;                        // count and keep failures without an error
  string  quiet_log[$];

  // ITEMS COMPARED
  longint n_rsp;                        // answer cycles, with or without an answer
  longint n_slots;                      // answered slots compared field by field
  longint n_ready;                      // cycles with the three readies compared
  longint n_reg;                        // register transfers
  longint n_write;                      // cycles compared on the table write interface
  longint n_write_made;                 // table writes compared word, mask and data

  function void check(bit ok, string what, string detail = "");
    checks++;
    if (!ok) fail(what, detail);
  endfunction

  function void fail(string what, string detail = "");
    errors++;
    if (quiet) begin
      quiet_log.push_back($sformatf("cycle %0d: %s %s", cycle, what, detail));
      return;
    end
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
    $display("checks %0d, errors %0d", checks, errors);
    $display("compared: %0d answer cycles, %0d answered slots, %0d ready cycles, %0d register transfers, %0d write cycles with %0d writes",
             n_rsp, n_slots, n_ready, n_reg, n_write, n_write_made);
    foreach (cover_hits[name]) $display("  cover %s %0d", name, cover_hits[name]);
  endfunction
endclass
