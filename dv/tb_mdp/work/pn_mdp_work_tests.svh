typedef struct {
  string  name;
  longint loads;
  longint violations;
  longint waits;
  longint needless;
  longint cycles;
  longint squashes;
} pn_mdp_policy_result_t;

class pn_mdp_work_tests;
  pn_mdp_env    env;
  pn_mdp_cfg    cfg;
  pn_mdp_mtrace trace;
  string        name;
  string        trace_path;

  localparam int WARMUP = 10000;
  localparam int GROUPS = 100000;
  localparam int INTAKE_CYCLES = 100000;
  localparam real VIOLATIONS_TARGET = 1.0;

  function new(pn_mdp_env env);
    this.env = env;
    cfg = env.cfg;
  endfunction

  task run(string test);
    if (!$value$plusargs("NAME=%s", name)) name = test;
    case (test)
      "throughput": throughput();
      "intake": intake();
      "accuracy": accuracy();
      default: $fatal(1, "TEST FAILED: unknown test %s", test);
    endcase
  endtask

  // SET-UP
  task load(int load_limit);
    if (!$value$plusargs("TRACE=%s", trace_path)) $fatal(1, "TEST FAILED: no +TRACE given");
    trace = new(trace_path);
    if (!trace.load(load_limit)) $fatal(1, "TEST FAILED: trace %s not loaded", trace_path);
    $display("%s: trace %s, %0d ops (%0d loads, %0d stores) at %0d PCs%s", name, trace.path, trace.count(),
             trace.loads, trace.stores(), trace.distinct_pcs(), trace.complete ? "" : ", the first part only");
    foreach (trace.notes[k]) $display("%s: trace note:%s", name, trace.notes[k]);
  endtask

  // Dispatch and back end anew, for a run after a reset
  function void new_core();
    env.disp = new(cfg);
    env.be = new(cfg, env.disp, env.model, env.sb);
  endfunction

  static function string pad(string text, int width);
    string padded = text;
    while (padded.len() < width) padded = {padded, " "};
    return padded;
  endfunction

  function real ratio(longint part, longint whole, real scale = 1.0);
    return whole ? scale * part / whole : 0.0;
  endfunction

  // +NO_TARGETS prints a missed target without failing the run.
  function void target(string what, string figure, string requirement, bit met);
    $display("TARGET %s: %s (%s) %s", what, figure, requirement, met ? "met" : "missed");
    if (!$test$plusargs("NO_TARGETS")) env.sb.check(met, "target missed", $sformatf("%s %s", what, figure));
  endfunction

  task run_until_idle(longint limit);
    longint n = 0;
    while (!(env.disp.idle() && env.be.idle())) begin
      env.step();
      if (++n > limit) $fatal(1, "TEST FAILED: trace not finished after %0d cycles", limit);
    end
  endtask

  // THROUGHPUT
  // A group is offered in every cycle after the reset sweep, with squashes,
  // flushes and violations in the stream. The block must take every one and
  // answer every group that no squash or flush kills two cycles later.
  task throughput();
    int groups;
    longint first;
    longint last;
    longint accepted0;
    longint refused0;
    longint held0;
    longint answers0;
    longint killed0;
    longint model_refused0;
    longint offered_cycles = 0;
    longint accepted;
    longint answered;
    longint killed;
    pn_mdp_trace_source source;
    if (!$value$plusargs("GROUPS=%d", groups)) groups = GROUPS;
    load(0);
    source = new(trace, 1);
    env.max_cycles = 4 * longint'(groups) + 100000;
    env.disp.source = source;
    env.disp.hold = 1;
    env.disp.p_valid = 100;
    env.disp.p_empty = 0;
    env.be.p_squash_pm = 4;
    env.be.p_flush_pm = 1;
    env.start();
    env.wait_sweep();
    accepted0 = env.disp.n_accepted;
    refused0 = env.disp.n_refused;
    held0 = env.disp.n_sq_full;
    answers0 = env.model.n_answers;
    killed0 = env.model.n_killed;
    model_refused0 = env.model.n_refused;
    env.disp.hold = 0;
    first = env.cycle + 1;
    while (env.disp.n_accepted - accepted0 < groups) begin
      env.disp.hold = env.disp.n_accepted - accepted0 + (env.disp.cur != null) >= groups;
      env.step();
      offered_cycles += env.last.in.req_valid;
    end
    last = env.cycle - 1;
    env.disp.hold = 1;
    env.run(4);
    accepted = env.disp.n_accepted - accepted0;
    answered = env.model.n_answers - answers0;
    killed = env.model.n_killed - killed0;
    $display("%s: %0d groups of %0d ops in %0d cycles (%.3f a cycle), %0d cycles with a group offered, %0d trace passes",
             name, accepted, env.disp.n_ops, last - first + 1, ratio(accepted, last - first + 1), offered_cycles,
             source.passes);
    $display("%s: %0d groups answered, %0d killed, %0d answers missing, %0d cycles refused (model %0d), %0d groups cut or held back for a full store queue",
             name, answered, killed, env.be.n_missing_answers, env.disp.n_refused - refused0,
             env.model.n_refused - model_refused0, env.disp.n_sq_full - held0);
    $display("%s: %0d violations, %0d branch squashes, %0d violation squashes, %0d flushes", name,
             env.be.n_violations, env.be.n_branch_squashes, env.be.n_vio_squashes, env.be.n_flushes);
    env.sb.check(env.be.n_violations > 0 && env.be.n_branch_squashes > 0 && env.be.n_flushes > 0,
                 "test condition: no violation, squash or flush in the stream");
    target(name, $sformatf("%0d groups accepted, %0d refused, %0d of %0d answered or killed", accepted,
           env.disp.n_refused - refused0, answered + killed, accepted),
           "every group accepted and answered two cycles later unless killed",
           accepted == groups && env.disp.n_refused == refused0 && env.model.n_refused == model_refused0 &&
           env.be.n_missing_answers == 0 && answered + killed == accepted);
    env.finish();
  endtask

  // VIOLATION INTAKE
  // Violations held valid back to back while groups flow, in a window with
  // no sweep. The rate is taken between the first and last transfer.
  task intake();
    int cycles;
    longint sweeps;
    longint taken = 0;
    longint first = -1;
    longint last = -1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = INTAKE_CYCLES;
    env.max_cycles = longint'(cycles) + 100000;
    env.start();
    env.wait_sweep();
    env.apb_write(MDP_CLEAR_LOG2, 0);
    env.be.intake = 1;
    env.be.p_vio_gap = 0;
    env.run(20);
    sweeps = env.model.n_sweeps;
    repeat (cycles) begin
      env.step();
      if (env.last.in.vio_valid && env.last.vio_ready) begin
        if (first < 0) first = env.last.cycle;
        last = env.last.cycle;
        taken++;
      end
    end
    env.be.intake = 0;
    env.sb.check(env.model.n_sweeps == sweeps, "test condition: sweep in the intake window");
    $display("%s: %0d violations taken in %0d cycles, %0d dropped by ENABLE, %0d groups answered alongside", name, taken,
             cycles, env.model.n_vio_dropped, env.model.n_answers);
    target(name, $sformatf("%0d violations in %0d cycles from the first to the last (%.4f a cycle)", taken,
           last - first, ratio(taken - 1, last - first)), "one every two cycles",
           taken > 1 && 2 * (taken - 1) >= last - first);
    env.finish();
  endtask

  // ACCURACY
  // The trace runs three times from reset through the same back end: with
  // the block's answers, with no wait, and waiting for every older store.
  // The block is checked in all three.
  task accuracy();
    int loads;
    string names[3] = '{"store sets", "never wait", "every older store"};
    pn_mdp_policy_result_t r[3];
    if (!$value$plusargs("LOADS=%d", loads)) loads = 0;
    load(loads);
    env.max_cycles = 3 * (40 * longint'(trace.count()) + 200000);
    for (int policy = 0; policy < 3; policy++) begin
      pn_mdp_trace_source source = new(trace);
      longint start;
      if (policy > 0) new_core();
      env.disp.source = source;
      env.disp.hold = 1;
      env.be.quiet();
      env.be.policy = policy;
      env.be.warmup = WARMUP;
      if (policy == 0) env.start();
      else env.reset_pulse(2);
      env.wait_sweep();
      env.disp.p_valid = 100;
      env.disp.hold = 0;
      start = env.cycle;
      run_until_idle(40 * longint'(trace.count()) + 100000);
      r[policy].name = names[policy];
      r[policy].loads = env.be.counted_loads;
      r[policy].violations = env.be.counted_violations;
      r[policy].waits = env.be.counted_waits;
      r[policy].needless = env.be.counted_needless;
      r[policy].cycles = env.cycle - start;
      r[policy].squashes = env.be.n_vio_squashes;
      env.sb.check(env.be.n_retired_loads == trace.loads, "test condition: loads retired",
                   $sformatf("%0d of %0d", env.be.n_retired_loads, trace.loads));
    end
    $display("%s: %0d-load warm-up, figures over the loads after it", name, WARMUP);
    $display("%s: %s %9s %10s %9s %10s %10s %9s", name, pad("policy", 18), "loads", "violations", "per 1000", "waits",
             "needless", "cycles");
    foreach (r[p])
      $display("%s: %s %9d %10d %9.3f %9.2f%% %9.2f%% %9d", name, pad(r[p].name, 18), r[p].loads, r[p].violations,
               ratio(r[p].violations, r[p].loads, 1000.0), ratio(r[p].waits, r[p].loads, 100.0),
               ratio(r[p].needless, r[p].loads, 100.0), r[p].cycles);
    env.sb.check(r[0].loads > 0, "test condition: no load after the warm-up");
    target(name, $sformatf("%.3f violations per 1000 loads", ratio(r[0].violations, r[0].loads, 1000.0)),
           $sformatf("<= %.1f", VIOLATIONS_TARGET), ratio(r[0].violations, r[0].loads, 1000.0) <= VIOLATIONS_TARGET);
    env.finish();
  endtask
endclass
