class pn_itp_work_tests;
  pn_itp_env          env;
  pn_itp_itrace       trace;
  pn_itp_trace_source source;
  string              name;
  string              trace_path;
  int                 limit;

  localparam int WARMUP = 10000;
  localparam int BLOCKS = 100000;
  localparam real ACCURACY_TARGET = 95.0;
  localparam real RETIRE_STALL_LIMIT = 1.0;
  // Throughput commits may start 24 to 54 cycles after acceptance, which is
  // 22 to 52 after the response. Taken in order, they commit 45 cycles after
  // acceptance on average.
  localparam int COMMIT_FROM_MIN = 22;
  localparam int COMMIT_FROM_MAX = 52;

  function new(pn_itp_env env);
    this.env = env;
  endfunction

  task run(string test);
    if (!$value$plusargs("TRACE=%s", trace_path)) $fatal(1, "TEST FAILED: no +TRACE given");
    if (!$value$plusargs("NAME=%s", name)) name = test;
    if (!$value$plusargs("BRANCHES=%d", limit)) limit = 0;
    case (test)
      "throughput": throughput();
      "accuracy": accuracy($test$plusargs("GAPS"));
      "program": program_trace();
      default: $fatal(1, "TEST FAILED: unknown test %s", test);
    endcase
  endtask

  // SET-UP
  task load(int branches_wanted);
    trace = new(trace_path);
    if (!trace.load(branches_wanted)) $fatal(1, "TEST FAILED: trace %s not loaded", trace_path);
    source = new(env, trace, trace.size());
    source.warmup = WARMUP;
  endtask

  function longint cycle_limit();
    return 64 * longint'(source.trace_block_count()) + 100000;
  endfunction

  // Resolutions come 5 to 35 cycles after the response and commits 30 to 56,
  // so a branch commits 45 cycles after acceptance on average.
  function void trace_timing();
    env.be.res_delay_min = 5;
    env.be.res_delay_max = 35;
    env.be.cmt_delay_min = 30;
    env.be.cmt_delay_max = 56;
  endfunction

  function void quiet_core();
    env.be.quiet();
    env.be.p_commit = 100;
    env.be.p_commit2 = 100;
    env.be.p_res2 = 50;
    env.fe.p_valid = 100;
    env.fe.p_corrected = 100;
  endfunction

  task start();
    env.max_cycles = cycle_limit() + 50000;
    env.fe.stop = 1;
    env.start();
    env.clear_stats();
    env.fe.source = source;
    env.fe.stop   = 0;
  endtask

  task run_trace();
    env.run_until_idle(cycle_limit());
  endtask

  // REPORTING
  function real percent(longint part, longint whole);
    return whole ? 100.0 * part / whole : 0.0;
  endfunction

  function real mean_latency();
    return env.be.n_commit ? real'(env.be.latency_sum) / env.be.n_commit : 0.0;
  endfunction

  // Cycles from the end of the sweep to the last commit
  function longint run_cycles();
    return env.be.last_commit_cycle - env.model.ready_from + 1;
  endfunction

  // +NO_TARGETS prints a missed target without failing the run.
  function void target(string what, string figure, string requirement, bit met);
    $display("TARGET %s: %s (%s) %s", what, figure, requirement, met ? "met" : "missed");
    if (!$test$plusargs("NO_TARGETS"))
      env.sb.check(met, "target missed", $sformatf("%s %s", what, figure));
  endfunction

  function void print_run();
    $display("%s: trace %s, %0d branches at %0d sites%s", name, trace.path, source.branches,
             trace.distinct_sites(), trace.complete ? "" : ", the first part of the trace only");
    foreach (trace.notes[k]) $display("%s: trace note:%s", name, trace.notes[k]);
    $display(
        "%s: %0d trace blocks (%.1f%% with an indirect branch), %0d wrong-path blocks, %0d blocks accepted",
        name, source.trace_block_count(), percent(source.branches, source.trace_block_count()),
        source.wrong_blocks, env.model.n_accepted);
    $display("%s: events: %0d redirects, %0d squash-afters, %0d squash-alls, %0d flushes", name,
             source.events[1], source.events[2], source.events[3], source.events[4]);
    $display(
        "%s: corrected block accepted in the event cycle %0d times, %0d waits (ring-full %0d), model bubbles %0d",
        name, source.corrected_accepted, source.corrected_waiting, env.model.n_ring_wait,
        env.model.n_bubbles);
    $display(
        "%s: %0d cycles from the end of the sweep to the last commit, %0d commits, mean latency %.2f cycles",
        name, run_cycles(), env.be.n_commit, mean_latency());
    $display("%s: %0d cycles with a block refused, %0d retire stall cycles", name,
             env.model.n_stall, env.model.n_retire_stall);
  endfunction

  // Every branch of the trace committed once, in order
  function void check_complete();
    env.sb.check(source.last_committed == source.branches - 1, "trace not committed to its end",
                 $sformatf("%0d of %0d", source.last_committed + 1, source.branches));
    env.sb.check(source.misordered == 0, "commits off the trace path");
    env.sb.check(env.model.n_commits == source.committed_branches,
                 "model and trace counts of commits differ", $sformatf(
                 "model %0d trace %0d", env.model.n_commits, source.committed_branches));
  endfunction

  function real mispredictions_per_thousand();
    return 1000.0 * (source.committed_branches - source.answered_right) / source.branches;
  endfunction

  function void comparison_line();
    pn_itp_last_target last_target = new();
    foreach (trace.pc[k])
    if (k < source.branches) last_target.update(trace.pc[k][38:1], trace.target[k][38:1]);
    $display(
        "%s: mispredictions per 1000 indirect branches: ITP %.2f (%0d), last-target table of %0d entries %.2f (%0d)",
        name, mispredictions_per_thousand(), source.committed_branches - source.answered_right,
        1 << last_target.index_bits, last_target.mpki(), last_target.misses);
  endfunction

  // THROUGHPUT
  // Every branch resolves to the target it was answered with or followed,
  // so nothing redirects.
  task throughput();
    int  blocks;
    real latency;
    if (!$value$plusargs("BLOCKS=%d", blocks)) blocks = BLOCKS;
    load(blocks);
    source.limit_blocks(blocks);
    source.as_predicted = 1;
    quiet_core();
    env.be.res_delay_min = 1;
    env.be.res_delay_max = COMMIT_FROM_MIN - 1;
    env.be.cmt_delay_min = COMMIT_FROM_MIN;
    env.be.cmt_delay_max = COMMIT_FROM_MAX;
    start();
    run_trace();
    latency = mean_latency();
    print_run();
    check_complete();
    env.sb.check(source.trace_block_count() == blocks, "test condition: block count", $sformatf(
                 "%0d", source.trace_block_count()));
    env.sb.check(source.events[1] + source.events[2] + source.events[3] + source.events[4] == 0,
                 "test condition: event in the throughput run");
    $display("%s: commits may start %0d to %0d cycles after acceptance, in order, two a cycle",
             name, COMMIT_FROM_MIN + 2, COMMIT_FROM_MAX + 2);
    $display("%s: %.2f%% of the blocks indirect, mean %.2f cycles from acceptance to commit", name,
             percent(source.branches, blocks), latency);
    target(name, $sformatf(
           "%0d blocks accepted, %0d cycles refused", env.model.n_accepted, env.model.n_stall),
           "one block accepted every cycle with no stall",
           env.model.n_accepted == blocks && env.model.n_stall == 0 && env.model.n_bubbles == 0);
    env.finish();
  endtask

  // ACCURACY
  task accuracy(bit gaps);
    real right;
    load(limit);
    quiet_core();
    trace_timing();
    if (gaps) begin
      env.fe.p_valid = 70;
      env.be.p_sqa_pm = 4;
      env.be.p_flush_pm = 1;
      source.p_sqall_pm = 3;
    end
    start();
    run_trace();
    right = percent(source.counted_right, source.counted);
    print_run();
    comparison_line();
    $display("%s: %0d of %0d branches after a %0d-branch warm-up answered with their target (%s)",
             name, source.counted_right, source.counted, WARMUP,
             gaps ? "front-end gaps and random events" : "plain");
    check_complete();
    env.sb.check(source.counted > 0, "test condition: no branch after the warm-up");
    if (gaps)
      env.sb.check(source.events[2] + source.events[3] + source.events[4] > 0,
                   "test condition: no random event in the run");
    target(name, $sformatf("%.2f%%", right), $sformatf(">= %.0f%%", ACCURACY_TARGET),
           right >= ACCURACY_TARGET);
    if (gaps) bubble_target();
    env.finish();
  endtask

  // PROGRAM TRACE
  task program_trace();
    real stalls;
    load(limit);
    quiet_core();
    trace_timing();
    start();
    run_trace();
    stalls = percent(env.model.n_retire_stall, run_cycles());
    print_run();
    comparison_line();
    check_complete();
    target({name, " retire stalls"}, $sformatf("%.3f%%", stalls), $sformatf(
           "< %.0f%%", RETIRE_STALL_LIMIT), stalls < RETIRE_STALL_LIMIT);
    bubble_target();
    env.finish();
  endtask

  // A corrected block offered in its event cycle and refused is a bubble,
  // unless the ring stays full.
  function void bubble_target();
    longint bubbles = source.corrected_waiting - env.model.n_ring_wait;
    target({name, " recovery bubbles"}, $sformatf(
           "%0d in %0d events (model %0d)",
           bubbles,
           source.events[1] + source.events[2] + source.events[3],
           env.model.n_bubbles
           ), "= 0", bubbles == 0 && env.model.n_bubbles == 0);
  endfunction
endclass
