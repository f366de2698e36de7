class pn_mdp_env;
  virtual pn_mdp_if vif;
  pn_mdp_cfg        cfg;
  pn_mdp_sb         sb;
  pn_mdp_model      model;
  pn_mdp_disp       disp;
  pn_mdp_be         be;
  pn_mdp_apb        apb;

  longint           cycle;
  longint           max_cycles = 400000;
  int               min_answers = 20;   // answered groups a passing test must compare
  bit               rst_low;
  int               rst_action;         // 1 assert, 2 release, in the middle of the next cycle
  longint           ready_cycle = -1;   // cycle 0 of the last reset
  pn_mdp_drive_t    drv;
  pn_mdp_sample_t   last;

  function new(virtual pn_mdp_if vif, pn_mdp_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    sb = new();
    model = new(cfg, sb);
    disp = new(cfg);
    be = new(cfg, disp, model, sb);
    apb = new();
    drv = '0;
  endfunction

  // SAMPLE AND DRIVE
  function pn_mdp_sample_t sample();
    pn_mdp_sample_t s;
    s.cycle = cycle;
    s.in_reset = vif.cb.rst_n !== 1'b1;
    s.in = drv;
    s.req_ready = vif.cb.req_ready;
    s.rsp_valid = vif.cb.rsp_valid;
    s.rsp_slot_valid = vif.cb.rsp_slot_valid;
    s.rsp_wait = vif.cb.rsp_wait;
    s.rsp_tag = vif.cb.rsp_tag;
    s.vio_ready = vif.cb.vio_ready;
    s.prdata = vif.cb.prdata;
    s.pready = vif.cb.pready;
    s.pslverr = vif.cb.pslverr;
    s.wr.en = vif.cb.wr_en;
    s.wr.word = vif.cb.wr_word;
    s.wr.data = vif.cb.wr_data;
    s.wr.mask = vif.cb.wr_mask;
    if ($isunknown({vif.cb.req_ready, vif.cb.rsp_valid, vif.cb.vio_ready, vif.cb.pready, vif.cb.wr_en}))
      sb.fail("control output unknown", $sformatf("ready %b rsp %b vio %b pready %b wr %b", vif.cb.req_ready,
              vif.cb.rsp_valid, vif.cb.vio_ready, vif.cb.pready, vif.cb.wr_en));
    if (!s.in_reset && $isunknown({vif.cb.rsp_slot_valid, vif.cb.rsp_wait, vif.cb.rsp_tag}))
      sb.fail("answer unknown");
    if (!s.in_reset && vif.cb.wr_en === 1'b1 && $isunknown({vif.cb.wr_word, vif.cb.wr_data, vif.cb.wr_mask}))
      sb.fail("table write unknown");
    if (drv.psel && drv.penable && vif.cb.pready === 1'b1 && $isunknown({vif.cb.pslverr, vif.cb.prdata}))
      sb.fail("APB read data or error unknown");
    return s;
  endfunction

  function void drive();
    vif.cb.req_valid <= drv.req_valid;
    vif.cb.req_slot_valid <= drv.slot_valid;
    vif.cb.req_slot_store <= drv.slot_store;
    vif.cb.req_slot_pc <= drv.slot_pc;
    vif.cb.req_slot_tag <= drv.slot_tag;
    vif.cb.issue_valid <= drv.issue_valid;
    vif.cb.issue_tag <= drv.issue_tag;
    vif.cb.squash_valid <= drv.squash_valid;
    vif.cb.squash_tag <= drv.squash_tag;
    vif.cb.flush <= drv.flush;
    vif.cb.vio_valid <= drv.vio_valid;
    vif.cb.vio_load_pc <= drv.vio_load_pc;
    vif.cb.vio_store_pc <= drv.vio_store_pc;
    vif.cb.psel <= drv.psel;
    vif.cb.penable <= drv.penable;
    vif.cb.pwrite <= drv.pwrite;
    vif.cb.paddr <= drv.paddr;
    vif.cb.pwdata <= drv.pwdata;
  endfunction

  function void zero_inputs();
    vif.req_valid = 0;
    vif.req_slot_valid = 0;
    vif.req_slot_store = 0;
    vif.req_slot_pc = 0;
    vif.req_slot_tag = 0;
    vif.issue_valid = 0;
    vif.issue_tag = 0;
    vif.squash_valid = 0;
    vif.squash_tag = 0;
    vif.flush = 0;
    vif.vio_valid = 0;
    vif.vio_load_pc = 0;
    vif.vio_store_pc = 0;
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = 0;
    vif.pwdata = 0;
  endfunction

  // CYCLE
  task step();
    pn_mdp_sample_t s;
    if (rst_action != 0) begin
      #3;
      vif.rst_n = rst_action == 2;
      rst_low = rst_action == 1;
      rst_action = 0;
    end
    @(vif.cb);
    s = sample();
    last = s;
    model.step(s);
    if (s.in_reset) ready_cycle = -1;
    else if (s.req_ready && ready_cycle < 0) ready_cycle = s.cycle;
    disp.observe(s);
    be.observe(s);
    apb.observe(s);
    cycle++;
    drv = '0;
    be.plan(cycle, drv);
    disp.plan(cycle, drv);
    apb.plan(cycle, drv);
    drive();
    if (cycle > max_cycles) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  endtask

  task run(longint n);
    repeat (n) step();
  endtask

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

  // Runs until the first cycle with the dispatch port ready
  task wait_ready();
    int n = 0;
    while (ready_cycle < 0) begin
      step();
      if (++n > 20) $fatal(1, "TEST FAILED: dispatch port not ready after reset");
    end
  endtask

  task wait_sweep();
    int n = 0;
    while (model.sweep_busy()) begin
      step();
      if (++n > 4 * cfg.words() + 100) $fatal(1, "TEST FAILED: sweep never ended");
    end
  endtask

  // Reset of low_cycles cycles, returning in the first ready cycle
  task reset_pulse(int low_cycles);
    rst_action = 1;
    run(low_cycles);
    rst_action = 2;
    run(1);
    wait_ready();
  endtask

  // REGISTER ACCESS
  task apb_write(bit [11:0] addr, bit [31:0] data);
    pn_mdp_apb_op op = apb.add(1, addr, data);
    while (!op.done) step();
  endtask

  task apb_read(bit [11:0] addr, output bit [31:0] data);
    pn_mdp_apb_op op = apb.add(0, addr);
    while (!op.done) step();
    data = op.rdata;
  endtask

  task apb_burst(pn_mdp_apb_op ops[$]);
    foreach (ops[k]) apb.q.push_back(ops[k]);
    while (!ops[$].done) step();
  endtask

  task read_all_registers();
    pn_mdp_apb_op ops[$];
    for (int k = 0; k <= 10; k++) ops.push_back(pn_mdp_apb_op::make(0, 12'(4 * k)));
    apb_burst(ops);
  endtask

  // END OF TEST
  // Dispatch stops, every op issues, and the violations drain.
  task drain(int limit = 20000);
    int n = 0;
    disp.stop = 1;
    disp.hold = 0;
    apb.p_background_pm = 0;
    be.events_on = 0;
    be.intake = 0;
    be.issue_on = 1;
    be.hold_stores = 0;
    be.p_issue = 100;
    be.p_issue2 = 100;
    be.p_vio_gap = 0;
    while (!(disp.idle() && be.idle() && model.vq_level() == 0 && apb.idle())) begin
      step();
      if (++n > limit) begin
        sb.fail("drain did not finish", $sformatf("live %0d pending %0d violations %0d", be.live.size(),
                be.pending.size(), be.vq.size()));
        return;
      end
    end
    run(8);
  endtask

  task finish();
    drain();
    read_all_registers();
    sb.check(model.n_answers >= min_answers, "too few answers compared",
             $sformatf("%0d of %0d", model.n_answers, min_answers));
    report();
    if (sb.errors == 0 && sb.checks > 0)
      $display("TEST PASSED: %0d checks, %0d answers, %0d groups, %0d violations accepted, %0d register transfers",
               sb.checks, model.n_answers, model.n_groups, model.n_vio_accepted, apb.n_transfers);
    else $fatal(1, "TEST FAILED: %0d errors, %0d checks", sb.errors, sb.checks);
    $finish;
  endtask

  function void report();
    $display("cycles %0d, groups offered %0d accepted %0d, ops %0d, refetched %0d, store-queue holds %0d, refused %0d",
             cycle, disp.n_offered, disp.n_accepted, disp.n_ops, disp.n_refetched, disp.n_sq_full, disp.n_refused);
    $display("back end: issues %0d loads %0d stores (%0d before a reset, %0d on both ports), waits %0d (%0d met in the answer cycle, %0d unknown), named issues %0d, issues in D1 of a set %0d",
             be.n_load_issues, be.n_store_issues, be.n_stale_issues, be.n_dup_issues, be.n_waits,
             be.n_met_in_answer_cycle, be.n_wait_unknown, be.n_named_issues, be.n_issue_in_d1_of_set);
    $display("back end: violations %0d sent %0d, squashes %0d branch %0d violation %0d directed (%0d with F = tail + 1, %0d before a reset), flushes %0d (%0d with a squash), answers lost in reset %0d, missing %0d",
             be.n_violations, be.n_vio_sent, be.n_branch_squashes, be.n_vio_squashes, be.n_forced_squashes,
             be.n_squash_f_tail, be.n_stale_squashes, be.n_flushes, be.n_squash_flush, be.n_lost_in_reset,
             be.n_missing_answers);
    $display("model: groups %0d answers %0d killed %0d, loads %0d stores %0d, waits %0d loads %0d stores, violations %0d accepted %0d dropped, sweeps %0d, refused %0d",
             model.n_groups, model.n_answers, model.n_killed, model.n_loads, model.n_stores, model.n_load_waits,
             model.n_store_waits, model.n_vio_accepted, model.n_vio_dropped, model.n_sweeps, model.n_refused);
    $display("apb: %0d transfers, %0d back to back, %0d errors, %0d wait states", apb.n_transfers,
             apb.n_back_to_back, apb.n_errors, apb.n_waited);
    sb.report();
  endfunction
endclass
