class pn_itp_env;
  virtual pn_itp_if vif;
  pn_itp_cfg        cfg;
  pn_itp_sb         sb;
  pn_itp_model      model;
  pn_itp_fe         fe;
  pn_itp_be         be;
  pn_itp_apb        apb;

  longint           cycle;
  longint           max_cycles = 400000;
  longint           reset_until = -1;
  int               stall_limit = 3000;
  int               min_answers = 20;   // answered slots a passing test must compare
  bit               rst_low;
  int               rst_action;         // 1 assert, 2 release, in the middle of the next cycle
  pn_itp_drive_t    drv;

  function new(virtual pn_itp_if vif, pn_itp_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    sb = new();
    model = new(cfg, sb);
    fe = new(cfg);
    be = new(cfg, fe, model);
    apb = new();
    drv = '0;
    if ($test$plusargs("ITP_NO_WRITE_CHECK")) model.check_writes = 0;
  endfunction

  // SAMPLE AND DRIVE
  function pn_itp_sample_t sample();
    pn_itp_sample_t s;
    s.cycle = cycle;
    s.in_reset = rst_low || cycle <= reset_until;
    s.in = drv;
    s.req_ready = vif.cb.req_ready;
    s.rsp_valid = vif.cb.rsp_valid;
    s.rsp_slot_valid = vif.cb.rsp_slot_valid;
    s.rsp_hit = vif.cb.rsp_hit;
    s.rsp_target = vif.cb.rsp_target;
    s.rsp_strong = vif.cb.rsp_strong;
    s.rsp_tag = vif.cb.rsp_tag;
    s.cmt_ready = vif.cb.cmt_ready;
    s.prdata = vif.cb.prdata;
    s.pready = vif.cb.pready;
    s.pslverr = vif.cb.pslverr;
    s.wr.t0_we = vif.cb.wr_t0_we;
    s.wr.t0_index = int'(vif.cb.wr_t0_index);
    s.wr.t0_wdata = vif.cb.wr_t0_wdata;
    s.wr.we = vif.cb.wr_we;
    s.wr.u_we = vif.cb.wr_u_we;
    s.wr.u_wdata = vif.cb.wr_u_wdata;
    for (int k = 0; k < 8; k++) begin
      s.wr.index[k] = int'(vif.cb.wr_index[k]);
      s.wr.wdata[k] = vif.cb.wr_wdata[k];
    end
    if ($isunknown({vif.cb.req_ready, vif.cb.rsp_valid, vif.cb.cmt_ready, vif.cb.pready}))
      sb.fail("control output unknown", $sformatf("%b", {vif.cb.req_ready, vif.cb.rsp_valid, vif.cb.cmt_ready, vif.cb.pready}));
    if (!s.in_reset && vif.cb.rsp_valid === 1'b1 && $isunknown(vif.cb.rsp_slot_valid)) sb.fail("response unknown");
    if (!s.in_reset && vif.cb.rsp_valid === 1'b1 && vif.cb.rsp_slot_valid === 1'b1 &&
        $isunknown({vif.cb.rsp_hit, vif.cb.rsp_target, vif.cb.rsp_strong, vif.cb.rsp_tag}))
      sb.fail("answer unknown");
    if (!s.in_reset && model.check_writes &&
        $isunknown({vif.cb.wr_t0_we, vif.cb.wr_we, vif.cb.wr_u_we}))
      sb.fail("table write enable unknown");
    if (drv.psel && drv.penable && vif.cb.pready === 1'b1 && $isunknown({vif.cb.pslverr, vif.cb.prdata}))
      sb.fail("APB read data or error unknown");
    return s;
  endfunction

  function void drive();
    vif.cb.req_valid <= drv.req_valid;
    vif.cb.req_addr <= drv.req_addr;
    vif.cb.req_slot_valid <= drv.req_slot_valid;
    vif.cb.req_slot_offset <= drv.req_slot_offset;
    vif.cb.res_valid <= drv.res_valid;
    vif.cb.res_tag <= drv.res_tag;
    vif.cb.res_target <= drv.res_target;
    vif.cb.res_redirect <= drv.res_redirect;
    vif.cb.sqa_valid <= drv.sqa_valid;
    vif.cb.sqa_all <= drv.sqa_all;
    vif.cb.sqa_tag <= drv.sqa_tag;
    vif.cb.cmt_valid <= drv.cmt_valid;
    vif.cb.cmt_tag <= drv.cmt_tag;
    vif.cb.cmt_target <= drv.cmt_target;
    vif.cb.flush <= drv.flush;
    vif.cb.psel <= drv.psel;
    vif.cb.penable <= drv.penable;
    vif.cb.pwrite <= drv.pwrite;
    vif.cb.paddr <= drv.paddr;
    vif.cb.pwdata <= drv.pwdata;
  endfunction

  function void zero_inputs();
    vif.req_valid = 0;
    vif.req_addr = 0;
    vif.req_slot_valid = 0;
    vif.req_slot_offset = 0;
    vif.res_valid = 0;
    vif.res_tag = 0;
    vif.res_target = 0;
    vif.res_redirect = 0;
    vif.sqa_valid = 0;
    vif.sqa_all = 0;
    vif.sqa_tag = 0;
    vif.cmt_valid = 0;
    vif.cmt_tag = 0;
    vif.cmt_target = 0;
    vif.flush = 0;
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = 0;
    vif.pwdata = 0;
  endfunction

  // CYCLE
  task step();
    pn_itp_sample_t s;
    bit event_planned;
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
    model.step(s);
    fe.observe(s);
    be.observe(s);
    apb.observe(s);
    if (s.in_reset) fe.reset();
    cycle++;
    drv = '0;
    be.plan(cycle, drv, event_planned);
    fe.plan(cycle, event_planned, drv);
    apb.plan(cycle, drv);
    drive();
    if (cycle > max_cycles) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
    if (be.commit_on && be.live_q.size() > 0 && cycle - be.last_commit_cycle > stall_limit &&
        cycle > reset_until + stall_limit)
      $fatal(1, "TEST FAILED: no commit for %0d cycles with %0d live branches", stall_limit, be.live_q.size());
  endtask

  task run(int n);
    repeat (n) step();
  endtask

  task run_until_idle(longint limit);
    longint n = 0;
    while (!(fe.idle() && be.live_q.size() == 0 && model.live_count() == 0 && model.p1 == null)) begin
      step();
      if (++n > limit) $fatal(1, "TEST FAILED: not idle after %0d cycles", limit);
    end
  endtask

  function void clear_stats();
    model.clear_stats();
  endfunction

  // RESET
  // Reset asserts just after time zero so that every flop sees the edge.
  task start();
    zero_inputs();
    vif.rst_n = 1;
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
    while (rst_low || cycle <= reset_until || model.sweeping(cycle)) begin
      step();
      if (++n > 4 * cfg.sweep_cycles + 20) $fatal(1, "TEST FAILED: sweep never ended");
    end
  endtask

  // Reset of low_cycles cycles; returns in the first cycle after it
  task reset_pulse(int low_cycles);
    rst_action = 1;
    run(low_cycles);
    rst_action = 2;
    run(1);
    be.last_commit_cycle = cycle;
  endtask

  // REGISTER ACCESS
  task apb_write(bit [11:0] addr, bit [31:0] data);
    pn_itp_apb_op op = apb.add(1, addr, data);
    while (!op.done) step();
  endtask

  task apb_read(bit [11:0] addr, output bit [31:0] data);
    pn_itp_apb_op op = apb.add(0, addr);
    while (!op.done) step();
    data = op.rdata;
  endtask

  // Back-to-back transfers
  task apb_burst(pn_itp_apb_op ops[$]);
    foreach (ops[k]) apb.q.push_back(ops[k]);
    while (!ops[$].done) step();
  endtask

  task read_all_registers();
    pn_itp_apb_op ops[$];
    bit [11:0] regs[8] = '{ITP_CTRL, ITP_STATUS, ITP_CONFIG, ITP_NANS, ITP_NHIT, ITP_NCMT, ITP_NMISP, ITP_NSTALL};
    foreach (regs[k]) ops.push_back(pn_itp_apb_op::make(0, regs[k]));
    apb_burst(ops);
  endtask

  // END OF TEST
  task drain(int limit = 20000);
    int n = 0;
    fe.stop = 1;
    fe.force_q.delete();
    apb.p_background_pm = 0;
    be.events_on = 0;
    be.pause_left = 0;
    be.stale_cycles = 0;
    be.resolve_on = 1;
    be.commit_on = 1;
    be.p_commit = 100;
    be.p_commit2 = 100;
    be.res_delay_max = be.res_delay_min + 1;
    foreach (be.live_q[i]) begin
      if (be.live_q[i].res_due > cycle + 2) be.live_q[i].res_due = cycle + 2;
      if (be.live_q[i].cmt_due > cycle + 3) be.live_q[i].cmt_due = cycle + 3;
    end
    be.cmt_delay_min = 1;
    be.cmt_delay_max = 3;
    run(4);
    while (be.live_q.size() > 0 || model.live_count() > 0 || model.pending_updates() > 0 || !apb.idle()) begin
      step();
      if (++n > limit) begin
        sb.fail("drain did not finish", $sformatf("live %0d updates %0d", model.live_count(), model.pending_updates()));
        return;
      end
    end
    run(4);
  endtask

  task finish();
    drain();
    read_all_registers();
    sb.check(sb.n_answer >= min_answers, "too few answers compared", $sformatf("%0d of %0d", sb.n_answer, min_answers));
    report();
    if (sb.errors == 0 && sb.checks > 0)
      $display("TEST PASSED: %0d checks, %0d answers, %0d ready cycles, %0d update cycles, %0d register transfers compared",
               sb.checks, sb.n_answer, sb.n_req_ready, sb.n_write, sb.n_reg);
    else $fatal(1, "TEST FAILED: %0d errors, %0d checks", sb.errors, sb.checks);
    $finish;
  endtask

  function void report();
    $display("cycles %0d, blocks offered %0d accepted %0d, resolutions %0d (%0d redirecting), squash-afters %0d, squash-alls %0d, flushes %0d, commits %0d, held across reset %0d, directed actions dropped %0d",
             cycle, fe.n_offered, fe.n_accepted, be.n_res, be.n_redirect, be.n_sqa, be.n_sqall, be.n_flush,
             be.n_commit, be.n_stale, be.n_dropped);
    $display("model: answers %0d hits %0d, commits %0d correct %0d mispredicted %0d, updates %0d, stall cycles %0d (after a flush %0d), retire stalls %0d",
             model.n_answers, model.n_hits, model.n_commits, model.n_correct, model.n_misp, model.n_updates,
             model.n_stall, model.n_stall_flush, model.n_retire_stall);
    $display("recovery: %0d winning events, corrected blocks accepted in the event cycle %0d, ring-full waits %0d, bubbles %0d",
             model.n_events, model.n_corrected, model.n_ring_wait, model.n_bubbles);
    sb.report();
  endfunction
endclass
