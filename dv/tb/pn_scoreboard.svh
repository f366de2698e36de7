class pn_scoreboard;
  int          checks;
  int          errors;
  int          max_errors = 10;
  int          cover_hits[string];
  longint      cycle;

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

  function void report_cover();
    foreach (cover_hits[name]) $display("  cover %s %0d", name, cover_hits[name]);
  endfunction
endclass
