class pn_trace_test;
  pn_env          env;
  pn_trace        trace;
  pn_trace_source source;
  string          name;
  string          make_target;

  longint         cycle_limit;

  function new(pn_env env, string name, string make_target);
    this.env = env;
    this.name = name;
    this.make_target = make_target;
  endfunction

  // A limit of 0 loads the whole trace. A block limit keeps the first blocks
  // instead, of at most two branches each.
  task load(string path, bit follow_outcomes, int limit, int block_limit = 0);
    trace = new(path);
    if (!trace.load(block_limit > 0 ? 2 * block_limit : limit))
      $fatal(1, "TEST FAILED: trace %s not loaded", path);
    if (block_limit > 0) trace.cut_blocks(block_limit);
    source = new(trace, env.fetch);
    source.follow_outcomes = follow_outcomes;
    env.fetch.source = source;
    env.fetch.p_valid = 100;
    env.fetch.p_corrected = 100;
    env.no_random_events();             // wrong-path branches resolve as predicted
    env.backend.p_res2 = 100;
    cycle_limit = 40 * longint'(trace.size()) + 100000;
    env.max_cycles = cycle_limit + 50000;
  endtask

  // A negative theta leaves THETA at its reset value.
  task start(bit enable, int theta = -1);
    env.fetch.stop = 1;
    env.start();
    if (!enable) env.apb_write(REG_CTRL, 32'h0);
    if (theta >= 0) env.apb_write(REG_THETA, theta);
    source.ready_from = env.model.ready_from;
    env.fetch.stop = 0;
  endtask

  task run_trace();
    env.run_until_done(cycle_limit);
  endtask

  function longint cycles();
    return source.last_commit - source.ready_from;
  endfunction

  function real mean_latency();
    longint sum = 0;
    foreach (env.backend.commit_latency[k]) sum += env.backend.commit_latency[k];
    return env.backend.commit_latency.size() ? real'(sum) / env.backend.commit_latency.size() : 0.0;
  endfunction

  function void latency_range(output longint lo, output longint hi);
    lo = -1;
    hi = -1;
    foreach (env.backend.commit_latency[k]) begin
      if (lo < 0 || env.backend.commit_latency[k] < lo) lo = env.backend.commit_latency[k];
      if (env.backend.commit_latency[k] > hi) hi = env.backend.commit_latency[k];
    end
  endfunction

  function string cycle_list(longint cycles[$]);
    string text = "";
    foreach (cycles[k]) begin
      if (k == 8) return {text, " ..."};
      text = {text, $sformatf(" %0d", cycles[k])};
    end
    return text;
  endfunction

  function real percent(longint part, longint whole);
    return whole ? 100.0 * part / whole : 0.0;
  endfunction

  function void print_run();
    $display("%s: trace %s, %0d branches (%0d taken)%s", name, trace.path, trace.size(), trace.taken,
             trace.complete ? "" : ", the first part of the trace only");
    foreach (trace.notes[k]) $display("%s: trace note:%s", name, trace.notes[k]);
    $display("%s: %0d blocks on the trace path (%0d with two slots), %0d wrong-path blocks, %0d blocks accepted",
             name, source.blocks, source.two_slot_blocks, source.wrong_blocks, source.accepted_blocks);
    $display("%s: %0d slots answered on the trace path, %0d slot-1 branches behind a taken slot 0",
             name, source.slots_answered, source.slots_skipped);
    $display("%s: %0d cycles from the end of the sweep to the last commit, %0d commits", name, cycles(),
             env.n_commits);
    if (source.stalled.size() > 0)
      $display("%s: %0d retire stall cycles after the sweep:%s", name, source.stalled.size(),
               cycle_list(source.stalled));
    if (source.refused.size() > 0)
      $display("%s: %0d cycles after the sweep with a block refused:%s", name, source.refused.size(),
               cycle_list(source.refused));
  endfunction

  // Trace completeness
  function void check_complete();
    longint answered = 0;
    foreach (source.answered[k]) answered += source.answered[k];
    env.sb.check(answered == source.slots_answered, "trace branch answered twice");
    env.sb.check(env.n_retire_stall == source.stalled.size() && env.n_offered_not_ready == source.refused.size(),
                 "env and trace counts of stall cycles differ");
    if (source.follow_outcomes) begin
      env.sb.check(answered == trace.size(), "trace branch never answered",
                   $sformatf("%0d of %0d", answered, trace.size()));
      env.sb.check(env.backend.n_misp == source.mispredicts, "mispredicted resolutions differ from the trace",
                   $sformatf("resolved %0d trace %0d", env.backend.n_misp, source.mispredicts));
    end
  endfunction

  function real mpki();
    return 1000.0 * source.mispredicts / trace.size();
  endfunction

  function real accuracy_after(int warmup, output longint counted);
    longint right = 0;
    counted = 0;
    for (int k = warmup; k < trace.size(); k++) begin
      counted++;
      if (source.predicted[k] == trace.outcome[k]) right++;
    end
    return percent(right, counted);
  endfunction

  // +NO_TARGETS reports a missed target without failing the run, for the
  // sweeps that only measure.
  function void target(bit met, string what);
    bit measure_only = $test$plusargs("NO_TARGETS");
    $display("TARGET %s: %s, measured by make %s", met ? "MET" : "MISSED", what, make_target);
    if (!measure_only) env.sb.check(met, "target missed", what);
  endfunction

  // Rates per run window
  function void window_lines(int parts);
    longint span = source.last_commit - source.ready_from + 1;
    for (int w = 0; w < parts; w++) begin
      longint lo = span * w / parts;
      longint hi = span * (w + 1) / parts;
      longint blocks = 0;
      longint slots = 0;
      longint refused = 0;
      longint stalls = 0;
      foreach (source.answer_at[k]) if (source.answer_at[k] >= lo && source.answer_at[k] < hi) begin
        blocks++;
        slots += source.answer_slots[k];
      end
      foreach (source.refused[k]) if (source.refused[k] >= lo && source.refused[k] < hi) refused++;
      foreach (source.stalled[k]) if (source.stalled[k] >= lo && source.stalled[k] < hi) stalls++;
      $display("%s: cycles %0d to %0d: %0d blocks answered, %.3f answered branches a block, %0d refused, %0d retire stall cycles",
               name, lo, hi - 1, blocks, blocks ? real'(slots) / blocks : 0.0, refused, stalls);
    end
  endfunction

  // Sweep table line
  function void measure_line(longint cycles);
    $display("MEASURE %s stalls %0d cycles %0d refused %0d", trace.path, env.n_retire_stall, cycles,
             env.n_offered_not_ready);
  endfunction
endclass
