class pn_work_tests;
  pn_env env;
  string trace_path;
  string make_target;
  int    limit;

  localparam int WARMUP = 10000;
  localparam real RETIRE_STALL_LIMIT = 1.0;
  localparam real ACCURACY_TARGET = 97.0;
  localparam real COMMIT_LATENCY_LIMIT = 45.0;
  localparam int TRAIN_RESOLVE_DELAY = 43;  // commit 45 cycles after acceptance
  localparam bit [31:0] THETA_MAX = 32'h1fff;
  localparam real FULL_LOAD = 1.29;          // 30% two-branch blocks
  localparam int WALK_LATENCY = 45;
  localparam int THETA_RESET = 73;

  function new(pn_env env);
    this.env = env;
  endfunction

  task run(string name);
    if (!$value$plusargs("TRACE=%s", trace_path)) $fatal(1, "TEST FAILED: no +TRACE given");
    if (!$value$plusargs("MAKE=%s", make_target)) make_target = "test";
    if (!$value$plusargs("BRANCHES=%d", limit)) limit = 0;
    case (name)
      "program": program_trace();
      "threshold": threshold_trace();
      "throughput": throughput_trace(1);
      "throughput_disabled": throughput_trace(0);
      "throughput_train": throughput_train_trace();
      "walk": walk_trace();
      "ring_room": ring_room_trace();
      default: $fatal(1, "TEST FAILED: unknown test %s", name);
    endcase
  endtask

  function void gshare_line(pn_trace_test t);
    pn_gshare g = new();
    foreach (t.trace.pc[k]) void'(g.predict_update(t.trace.pc[k], t.trace.outcome[k]));
    $display("%s: mispredictions per 1000 branches: path-based %.2f (%0d), gshare 2^14 x 2-bit, history 14 %.2f (%0d)",
             t.name, t.mpki(), t.source.mispredicts, g.mpki(), g.misses);
  endfunction

  function void recovery_line(pn_trace_test t);
    $display("%s: %0d redirects, corrected block accepted in the redirect cycle %0d, bubbles %0d",
             t.name, env.model.redirects, env.model.corrected_accepted, env.model.bubbles);
  endfunction

  // PROGRAM TRACE RETIRE STALLS
  task program_trace();
    pn_trace_test t = new(env, "program", make_target);
    longint cycles;
    real stall_pct;
    t.load(trace_path, 1, limit);
    t.start(1);
    t.run_trace();
    cycles = t.cycles();
    stall_pct = t.percent(env.n_retire_stall, cycles);
    t.print_run();
    gshare_line(t);
    recovery_line(t);
    $display("%s: retire stall cycles %0d of %0d (%.3f%%), two commits a cycle, warm-up included",
             t.name, env.n_retire_stall, cycles, stall_pct);
    t.measure_line(cycles);
    t.check_complete();
    t.target(stall_pct < RETIRE_STALL_LIMIT,
             $sformatf("retire stalls %.3f%% < %.1f%% on %s%s", stall_pct, RETIRE_STALL_LIMIT, trace_path,
                       t.trace.complete ? "" : $sformatf(" (first %0d branches)", t.trace.size())));
    env.finish();
  endtask

  // ACCURACY ON A THRESHOLD TRACE
  task threshold_trace();
    pn_trace_test t = new(env, "threshold", make_target);
    longint counted;
    real accuracy;
    t.load(trace_path, 1, limit);
    t.start(1);
    t.run_trace();
    accuracy = t.accuracy_after(WARMUP, counted);
    t.print_run();
    gshare_line(t);
    recovery_line(t);
    $display("%s: accuracy %.3f%% over %0d branches after a %0d-branch warm-up, retire stall cycles %0d",
             t.name, accuracy, counted, WARMUP, env.n_retire_stall);
    t.measure_line(t.cycles());
    t.check_complete();
    t.target(accuracy >= ACCURACY_TARGET,
             $sformatf("accuracy %.3f%% >= %.1f%% after %0d branches on %s", accuracy, ACCURACY_TARGET,
                       WARMUP, trace_path));
    env.finish();
  endtask

  // THROUGHPUT WITH NO REDIRECTS
  task throughput_trace(bit enable);
    pn_trace_test t = new(env, enable ? "throughput" : "throughput_disabled", make_target);
    real latency;
    longint span;
    t.load(trace_path, 0, limit);
    env.backend.delay_min = 38;
    env.backend.delay_max = 38;
    t.start(enable);
    t.run_trace();
    latency = t.mean_latency();
    span = t.source.last_accept - t.source.first_accept + 1;
    t.print_run();
    $display("%s: CTRL.ENABLE %0d, %.3f answered branches a block, mean accept-to-commit latency %.2f cycles, retire stall cycles %0d",
             t.name, enable, real'(t.source.slots_answered) / t.source.blocks, latency, env.n_retire_stall);
    $display("%s: %0d blocks accepted in %0d cycles, %0d cycles with a block refused", t.name,
             t.source.accepted_blocks, span, env.n_offered_not_ready);
    t.measure_line(t.cycles());
    env.sb.check(env.model.redirects == 0, "redirect in the throughput run");
    env.sb.check(latency <= COMMIT_LATENCY_LIMIT, "test condition: mean commit latency above the limit",
                 $sformatf("%.2f", latency));
    t.check_complete();
    t.target(env.n_offered_not_ready == 0 && span == t.source.accepted_blocks,
             $sformatf("one block accepted every cycle over %0d blocks (%0d branches), %0d refused",
                       t.source.accepted_blocks, t.trace.size(), env.n_offered_not_ready));
    env.finish();
  endtask

  // LOOP WALK RUN
  // Every branch resolves as predicted and commits latency cycles after its
  // block is accepted, or later when retire stalls hold it. The ring-room rule
  // is checked in every cycle of the run.
  task walk_run(pn_trace_test t, int latency, bit enable, int theta, int blocks);
    t.load(trace_path, 0, limit, blocks);
    env.backend.delay_min = latency - 2;
    env.backend.delay_max = latency - 2;
    t.start(enable, theta);
    t.source.ring = env.cfg.ring;
    t.source.check_ring_room = 1;
    t.run_trace();
  endtask

  function void walk_lines(pn_trace_test t, int latency, output longint refused, output real stall_pct);
    longint cycles = t.cycles();
    longint span = t.source.last_accept - t.source.first_accept + 1;
    longint lo;
    longint hi;
    t.latency_range(lo, hi);
    refused = env.n_offered_not_ready;
    stall_pct = t.percent(env.n_retire_stall, cycles);
    t.print_run();
    $display("%s: CTRL.ENABLE %0d, THETA %0d, commits %0d to %0d cycles after acceptance (mean %.2f, set to %0d)",
             t.name, env.model.enable, env.model.theta, lo, hi, t.mean_latency(), latency);
    $display("%s: %0d blocks, %0d with two branches (%.2f%%), %.3f answered branches a block", t.name,
             t.source.blocks, t.source.two_slot_blocks, t.percent(t.source.two_slot_blocks, t.source.blocks),
             real'(t.source.slots_answered) / t.source.blocks);
    $display("%s: %0d blocks accepted in %0d cycles, %0d of %0d cycles refused (%.3f%%), ring-room rule low in %0d",
             t.name, t.source.accepted_blocks, span, refused, cycles, t.percent(refused, cycles),
             t.source.rule_low);
    $display("%s: %0d retire stall cycles of %0d (%.3f%%)", t.name, env.n_retire_stall, cycles, stall_pct);
    t.window_lines(10);
    t.measure_line(cycles);
  endfunction

  // Test conditions of every walk run
  function void walk_checks(pn_trace_test t, int latency, bit enable);
    longint lo;
    longint hi;
    int blocks;
    int two;
    t.latency_range(lo, hi);
    env.sb.check(env.model.redirects == 0, "redirect in a walk run");
    env.sb.check(t.source.rule_differs.size() == 0, "pn_req_ready_p0 differs from the ring-room rule",
                 $sformatf("%0d cycles:%s", t.source.rule_differs.size(), t.cycle_list(t.source.rule_differs)));
    env.sb.check(lo == latency, "test condition: commit earlier or later than set",
                 $sformatf("first commit latency %0d, set %0d", lo, latency));
    if (!enable) begin
      env.sb.check(hi == latency, "test condition: commit held with nothing training",
                   $sformatf("%0d cycles", hi));
      env.sb.check(t.source.slots_answered == t.trace.size(), "test condition: slot left unanswered",
                   $sformatf("%0d of %0d", t.source.slots_answered, t.trace.size()));
    end
    t.trace.header_blocks(blocks, two);
    if (t.trace.complete)
      env.sb.check(blocks == t.source.blocks && two == t.source.two_slot_blocks,
                   "test condition: blocks differ from the trace header",
                   $sformatf("header %0d and %0d, run %0d and %0d", blocks, two, t.source.blocks,
                             t.source.two_slot_blocks));
    t.check_complete();
  endfunction

  // THROUGHPUT ON A LOOP WALK
  task walk_trace();
    pn_trace_test t = new(env, "walk", make_target);
    int latency;
    int enable;
    int theta;
    int blocks;
    longint refused;
    longint span;
    real stall_pct;
    string what;
    if (!$value$plusargs("LATENCY=%d", latency)) latency = WALK_LATENCY;
    if (!$value$plusargs("ENABLE=%d", enable)) enable = 0;
    if (!$value$plusargs("THETA=%d", theta)) theta = -1;
    if (!$value$plusargs("BLOCKS=%d", blocks)) blocks = 0;
    walk_run(t, latency, enable != 0, theta, blocks);
    walk_lines(t, latency, refused, stall_pct);
    walk_checks(t, latency, enable != 0);
    env.sb.check(env.model.enable == (enable != 0) && env.model.theta == (theta >= 0 ? theta : THETA_RESET),
                 "test condition: CTRL.ENABLE or THETA not as set");
    span = t.source.last_accept - t.source.first_accept + 1;
    what = $sformatf("%s%0d blocks (%0d branches, %.2f%% two-branch) at commit latency %0d, CTRL.ENABLE %0d",
                     t.trace.complete ? "" : "first ", t.source.blocks, t.trace.size(),
                     t.percent(t.source.two_slot_blocks, t.source.blocks), latency, enable != 0);
    t.target(refused == 0 && span == t.source.accepted_blocks,
             $sformatf("one block accepted every cycle over %s, %0d refused", what, refused));
    if (enable)
      t.target(stall_pct < RETIRE_STALL_LIMIT,
               $sformatf("retire stalls %.3f%% (%0d cycles) < %.1f%% over %s", stall_pct, env.n_retire_stall,
                         RETIRE_STALL_LIMIT, what));
    env.finish();
  endtask

  // RING-ROOM RULE
  // Every block holds two branches and commits exactly latency cycles after
  // acceptance. Ready never falls at a latency of RING/2 - 1 or less, and
  // falls at any longer one.
  task ring_room_trace();
    pn_trace_test t = new(env, "ring_room", make_target);
    int latency;
    int bound = env.cfg.ring / 2 - 1;
    longint refused;
    real stall_pct;
    if (!$value$plusargs("LATENCY=%d", latency)) $fatal(1, "TEST FAILED: no +LATENCY given");
    walk_run(t, latency, 0, -1, 0);
    walk_lines(t, latency, refused, stall_pct);
    walk_checks(t, latency, 0);
    env.sb.check(t.source.two_slot_blocks == t.source.blocks, "test condition: block with one branch");
    if (latency <= bound)
      env.sb.check(refused == 0, "block refused within the ring-room bound",
                   $sformatf("%0d refused at latency %0d, bound %0d", refused, latency, bound));
    else
      env.sb.check(refused > 0, "no block refused beyond the ring-room bound",
                   $sformatf("latency %0d, bound %0d", latency, bound));
    $display("ring_room: latency %0d, bound %0d, %0d refused", latency, bound, refused);
    env.finish();
  endtask

  // TRAINING AT FULL THROUGHPUT
  // A warm-up pass teaches slot 0 of every two-branch block to fall through.
  // The measured pass resolves every branch as predicted, and THETA at its
  // maximum makes every commit train.
  task throughput_train_trace();
    pn_trace_test t = new(env, "throughput_train", make_target);
    pn_trace_source warm;
    int redirects;
    int guard = 0;
    real latency;
    real answered;
    real stall_pct;
    longint span;
    longint cycles;
    int resolve_delay;
    if (!$value$plusargs("RESOLVE_DELAY=%d", resolve_delay)) resolve_delay = TRAIN_RESOLVE_DELAY;
    t.load(trace_path, 1, limit);
    env.max_cycles = 2 * t.cycle_limit + 100000;
    warm = t.source;
    warm.fall_through_first = 1;
    env.backend.delay_min = resolve_delay;
    env.backend.delay_max = resolve_delay;
    t.start(1);
    env.apb_write(REG_THETA, THETA_MAX);

    // Warm-up pass
    env.run_until_done(t.cycle_limit);
    while (env.model.pending_ops() > 0) begin
      env.step();
      if (++guard > 20000) $fatal(1, "TEST FAILED: warm-up ops never reported");
    end
    env.run(4);
    $display("%s: warm-up of %0d blocks, %0d mispredicted, %0d slot-1 branches behind a taken slot 0, ends at cycle %0d",
             t.name, warm.blocks, warm.mispredicts, warm.slots_skipped, env.cycle);

    // Measured pass
    t.source = new(t.trace, env.fetch);
    t.source.follow_outcomes = 0;
    t.source.ready_from = env.cycle;
    env.fetch.source = t.source;
    env.clear_stats();
    redirects = env.model.redirects;
    t.run_trace();
    latency = t.mean_latency();
    span = t.source.last_accept - t.source.first_accept + 1;
    cycles = t.cycles();
    answered = real'(t.source.slots_answered) / t.source.blocks;
    stall_pct = t.percent(env.n_retire_stall, cycles);
    t.print_run();
    $display("%s: THETA %0d, %.3f answered branches a block, mean accept-to-commit latency %.2f cycles (offered at %0d)",
             t.name, env.model.theta, answered, latency, resolve_delay + 2);
    $display("%s: %0d blocks accepted in %0d cycles, %0d cycles with a block refused, %0d retire stall cycles of %0d (%.3f%%)",
             t.name, t.source.accepted_blocks, span, env.n_offered_not_ready, env.n_retire_stall, cycles, stall_pct);
    t.window_lines(10);
    t.measure_line(cycles);
    env.sb.check(env.model.redirects == redirects, "redirect in the measured pass");
    env.sb.check(env.model.theta == int'(THETA_MAX), "test condition: THETA not at its maximum");
    t.check_complete();
    t.target(env.n_offered_not_ready == 0 && span == t.source.accepted_blocks,
             $sformatf("every commit training, one block accepted every cycle over %0d blocks (%0d branches), %0d refused, %.3f answered branches a block",
                       t.source.accepted_blocks, t.trace.size(), env.n_offered_not_ready, answered));
    t.target(stall_pct < RETIRE_STALL_LIMIT,
             $sformatf("every commit training, retire stalls %.3f%% (%0d of %0d cycles) < %.1f%%", stall_pct,
                       env.n_retire_stall, cycles, RETIRE_STALL_LIMIT));
    // The run measures the full load only while slot 1 of the two-branch
    // blocks is answered.
    t.target(answered >= FULL_LOAD,
             $sformatf("every commit training, %.3f answered branches a block >= %.2f over %0d blocks, %0d slot-1 branches behind a taken slot 0",
                       answered, FULL_LOAD, t.source.blocks, t.source.slots_skipped));
    env.finish();
  endtask
endclass
