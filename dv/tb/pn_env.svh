class pn_env;
  virtual pn_bpu_if vif;
  pn_cfg            cfg;
  pn_scoreboard     sb;
  pn_model          model;
  pn_fetch          fetch;
  pn_backend        backend;
  pn_apb_driver     apb;

  longint           cycle;
  longint           max_cycles = 200000;
  longint           reset_until = -1;
  int               stall_limit = 3000;
  int               proto_expected;     // protocol errors a test injects on purpose
  bit               rst_low;
  int               rst_action;         // 1 assert, 2 release, in the middle of the next cycle
  pn_drive_t        drv;
  pn_sample_t       last;               // the cycle sampled by the last step

  // RUN STATISTICS
  longint           n_cycles;
  longint           n_offered_not_ready;
  longint           n_retire_stall;
  longint           n_answered;
  longint           n_commits;
  longint           n_misp_commits;

  function new(virtual pn_bpu_if vif, pn_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    sb = new();
    model = new(cfg, sb);
    fetch = new(cfg);
    backend = new(cfg, fetch);
    apb = new();
    drv = '{default: 0};
  endfunction

  // SAMPLE AND DRIVE
  function pn_sample_t sample();
    pn_sample_t s;
    s.cycle = cycle;
    s.in_reset = rst_low || cycle <= reset_until;
    s.req_valid = drv.req_valid;
    s.req_addr = drv.req_addr;
    s.req_slot_valid = drv.req_slot_valid;
    s.req_slot_offset = drv.req_slot_offset;
    s.res_valid = drv.res_valid;
    s.res_tag = drv.res_tag;
    s.res_taken = drv.res_taken;
    s.sqa_valid = drv.sqa_valid;
    s.sqa_tag = drv.sqa_tag;
    s.cmt_valid = drv.cmt_valid;
    s.cmt_tag = drv.cmt_tag;
    s.cmt_taken = drv.cmt_taken;
    s.flush = drv.flush;
    s.psel = drv.psel;
    s.penable = drv.penable;
    s.pwrite = drv.pwrite;
    s.paddr = drv.paddr;
    s.pwdata = drv.pwdata;
    s.req_ready = vif.cb.req_ready;
    s.rsp_valid = vif.cb.rsp_valid;
    s.rsp_slot_valid = vif.cb.rsp_slot_valid;
    s.rsp_taken = vif.cb.rsp_taken;
    s.rsp_y = vif.cb.rsp_y;
    s.rsp_tag = vif.cb.rsp_tag;
    s.rsp_hist = vif.cb.rsp_hist;
    s.cmt_ready = vif.cb.cmt_ready;
    s.prdata = vif.cb.prdata;
    s.pready = vif.cb.pready;
    s.pslverr = vif.cb.pslverr;
    s.op_done = pn_obs_pkg::wgt_op_done;
    s.sr_q = pn_obs_pkg::sum_sr;
    s.hist_q = pn_obs_pkg::sum_hist;
    s.r_q = pn_obs_pkg::trn_r;
    s.g_q = pn_obs_pkg::trn_g;
    if ($isunknown({vif.cb.req_ready, vif.cb.rsp_valid, vif.cb.cmt_ready, vif.cb.pready, vif.cb.pslverr}))
      sb.fail("control output unknown", $sformatf("%b", {vif.cb.req_ready, vif.cb.rsp_valid, vif.cb.cmt_ready, vif.cb.pready, vif.cb.pslverr}));
    if (!s.in_reset && vif.cb.rsp_valid === 1'b1) begin
      if ($isunknown({vif.cb.rsp_slot_valid, vif.cb.rsp_hist})) sb.fail("response unknown");
      for (int k = 0; k < 2; k++)
        if (vif.cb.rsp_slot_valid[k] === 1'b1 &&
            $isunknown({vif.cb.rsp_taken[k], vif.cb.rsp_y[k*14+:14], vif.cb.rsp_tag[k]}))
          sb.fail("answered slot unknown", $sformatf("slot %0d", k));
    end
    if (s.psel && s.penable && vif.cb.pready === 1'b1 && !s.pwrite && $isunknown(vif.cb.prdata))
      sb.fail("APB read data unknown");
    return s;
  endfunction

  function void drive();
    vif.cb.req_valid <= drv.req_valid;
    vif.cb.req_addr <= drv.req_addr;
    vif.cb.req_slot_valid <= drv.req_slot_valid;
    vif.cb.req_slot_offset <= drv.req_slot_offset;
    vif.cb.res_valid <= drv.res_valid;
    vif.cb.res_tag <= drv.res_tag;
    vif.cb.res_taken <= drv.res_taken;
    vif.cb.sqa_valid <= drv.sqa_valid;
    vif.cb.sqa_tag <= drv.sqa_tag;
    vif.cb.cmt_valid <= drv.cmt_valid;
    vif.cb.cmt_tag <= drv.cmt_tag;
    vif.cb.cmt_taken <= drv.cmt_taken;
    vif.cb.flush <= drv.flush;
    vif.cb.psel <= drv.psel;
    vif.cb.penable <= drv.penable;
    vif.cb.pwrite <= drv.pwrite;
    vif.cb.paddr <= drv.paddr;
    vif.cb.pwdata <= drv.pwdata;
  endfunction

  // STATISTICS
  function void count(pn_sample_t s);
    if (s.in_reset || s.cycle < model.ready_from) return;
    n_cycles++;
    if (s.req_valid && !s.req_ready) n_offered_not_ready++;
    if (s.cmt_valid[0] && !s.cmt_ready) n_retire_stall++;
    if (s.rsp_valid) n_answered += s.rsp_slot_valid[0] + s.rsp_slot_valid[1];
    n_commits += model.commits_now;
    n_misp_commits += model.misp_commits_now;
  endfunction

  // Measured window start
  function void clear_stats();
    n_cycles = 0;
    n_offered_not_ready = 0;
    n_retire_stall = 0;
    n_answered = 0;
    n_commits = 0;
    n_misp_commits = 0;
    backend.commit_latency.delete();
  endfunction

  // RUNNING
  // Quiet back end
  function void no_random_events();
    backend.p_misp = 0;
    backend.sqa_on = 0;
    backend.flush_on = 0;
    backend.p_commit = 100;
    backend.p_commit2 = 100;
    backend.p_hold = 100;
  endfunction

  // Run until every branch retires
  task run_until_done(longint limit);
    longint n = 0;
    while (!(fetch.idle() && backend.live_q.size() == 0 && model.live_count() == 0)) begin
      step();
      if (++n > limit) $fatal(1, "TEST FAILED: not done after %0d cycles", limit);
    end
  endtask

  function void zero_inputs();
    vif.req_valid = 0;
    vif.req_addr = 0;
    vif.req_slot_valid = 0;
    vif.req_slot_offset = 0;
    vif.res_valid = 0;
    vif.res_tag = 0;
    vif.res_taken = 0;
    vif.sqa_valid = 0;
    vif.sqa_tag = 0;
    vif.cmt_valid = 0;
    vif.cmt_tag = 0;
    vif.cmt_taken = 0;
    vif.flush = 0;
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = 0;
    vif.pwdata = 0;
  endfunction

  task step();
    pn_sample_t s;
    bit redirect_planned;
    bit flush_planned;
    if (rst_action != 0) begin
      #3;
      vif.rst_n = rst_action == 2;
      if (rst_action == 1) rst_low = 1;
      else begin
        rst_low = 0;
        reset_until = cycle + 1;
      end
      rst_action = 0;
    end
    @(vif.cb);
    s = sample();
    last = s;
    model.step(s);
    fetch.observe(s);
    backend.observe(s);
    apb.observe(s);
    count(s);
    if (fetch.source != null && (model.last_redirect || model.last_flush))
      fetch.source.redirect(s.cycle, model.last_winner_tag, model.last_winner_keep, model.last_flush);
    if (s.in_reset) fetch.reset();
    cycle++;
    drv = '{default: 0};
    backend.plan(cycle, drv, redirect_planned, flush_planned);
    fetch.plan(cycle, redirect_planned, flush_planned, drv);
    apb.plan(cycle, drv);
    drive();
    if (cycle > max_cycles) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
    if (backend.commit_on && backend.live_q.size() > 0 && cycle - backend.last_commit_cycle > stall_limit &&
        cycle > reset_until + stall_limit)
      $fatal(1, "TEST FAILED: no commit for %0d cycles with %0d live branches", stall_limit, backend.live_q.size());
  endtask

  task run(int n);
    repeat (n) step();
  endtask

  // RESET
  // Reset asserts just after time zero so that every flop sees the edge.
  task start();
    zero_inputs();
    #3;
    vif.rst_n = 0;
    rst_low = 1;
    drive();
    run(4);
    rst_action = 2;
    run(1);
    wait_ready();
  endtask

  task wait_ready();
    int n = 0;
    while (rst_low || cycle <= reset_until + 1 || model.in_reset_prev || cycle <= model.ready_from) begin
      step();
      if (++n > 4 * cfg.sweep_cycles + 20) $fatal(1, "TEST FAILED: sweep never ended");
    end
  endtask

  task reset_pulse(int low_cycles);
    rst_action = 1;
    run(low_cycles);
    rst_action = 2;
    run(1);
    backend.last_commit_cycle = cycle;
  endtask

  // REGISTER ACCESS
  task apb_write(bit [11:0] addr, bit [31:0] data);
    pn_apb_op op = apb.add(1, addr, data);
    while (!op.done) step();
  endtask

  task apb_read(bit [11:0] addr, output bit [31:0] data);
    pn_apb_op op = apb.add(0, addr);
    while (!op.done) step();
    data = op.rdata;
  endtask

  // Back-to-back transfers
  task apb_burst(pn_apb_op ops[$]);
    foreach (ops[k]) apb.q.push_back(ops[k]);
    while (!ops[$].done) step();
  endtask

  // END OF TEST
  // Drain branches and training ops
  task drain(int limit = 20000);
    int n = 0;
    fetch.stop = 1;
    apb.p_background_pm = 0;
    backend.sqa_on = 0;
    backend.flush_on = 0;
    backend.resolve_on = 1;
    backend.commit_on = 1;
    backend.p_commit = 100;
    backend.p_commit2 = 100;
    backend.delay_max = backend.delay_min + 2;
    foreach (backend.live_q[i]) if (backend.live_q[i].due > cycle + 3) backend.live_q[i].due = cycle + 3;
    run(4);
    while (backend.live_q.size() > 0 || model.live_count() > 0 || model.pending_ops() > 0 || !apb.idle()) begin
      step();
      if (++n > limit) begin
        sb.fail("drain did not finish", $sformatf("live %0d ops %0d", model.live_count(), model.pending_ops()));
        return;
      end
    end
    run(6);
  endtask

  task read_all_registers();
    pn_apb_op ops[$];
    bit [11:0] regs[8] = '{REG_CTRL, REG_THETA, REG_STATUS, REG_CONFIG, REG_NPRED, REG_NCMT, REG_NMISP, REG_NSTALL};
    foreach (regs[k]) ops.push_back(pn_apb_op::make(0, regs[k]));
    apb_burst(ops);
  endtask

  task finish();
    drain();
    read_all_registers();
    sb.check(model.pending_ops() == 0, "training ops never reported", $sformatf("%0d", model.pending_ops()));
    sb.check(pn_obs_pkg::wgt_bound && pn_obs_pkg::sum_bound && pn_obs_pkg::trn_bound,
             "internal monitors are not bound");
    sb.checks += pn_obs_pkg::proto_checks;
    sb.check(pn_obs_pkg::proto_errors == proto_expected, "protocol checker errors",
             $sformatf("%0d, %0d of them injected", pn_obs_pkg::proto_errors, proto_expected));
    report();
    if (sb.errors == 0 && sb.checks > 0) $display("TEST PASSED: %0d checks", sb.checks);
    else $fatal(1, "TEST FAILED: %0d errors, %0d checks", sb.errors, sb.checks);
    $finish;
  endtask

  function void report();
    $display("cycles %0d, blocks offered %0d accepted %0d, resolutions %0d (%0d mispredicted), squash-afters %0d, flushes %0d, commits %0d",
             cycle, fetch.n_offered, fetch.n_accepted, backend.n_res, backend.n_misp, backend.n_sqa, backend.n_flush,
             backend.n_commit);
    $display("updates pushed %0d, SR checks %0d, R checks %0d, directed actions dropped %0d", model.pushed,
             model.obs_checks_sr, model.obs_checks_r, backend.n_forced_dropped);
    $display("zero-bubble: %0d redirects, corrected block offered in %0d, accepted in the redirect cycle %0d, answered %0d, bubbles %0d (excused: ring full %0d, killed by a later event %0d)",
             model.redirects, model.corrected_presented, model.corrected_accepted, model.corrected_answered,
             model.bubbles, model.exempt_ring_full, model.exempt_killed);
    sb.report_cover();
  endfunction
endclass
