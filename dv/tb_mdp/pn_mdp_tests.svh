class pn_mdp_tests;
  pn_mdp_env env;
  pn_mdp_cfg cfg;

  function new(pn_mdp_env env);
    this.env = env;
    cfg = env.cfg;
  endfunction

  task run(string name);
    if (name == "model_selftest") begin
      model_selftest();
      return;
    end
    env.start();
    case (name)
      "random_mix": random_mix(20000);
      "random_start": random_mix(8000);
      "squash": squash();
      "reset_traffic": reset_traffic();
      "clear_log2": clear_log2();
      "clear_in_training": clear_in_training();
      "enable_pending": enable_pending();
      "group_one_set": group_one_set();
      "chain": chain();
      "issue_race": issue_race();
      "squash_flush": squash_flush();
      "issue_squash_race": issue_squash_race();
      "log2_at_interval": log2_at_interval();
      "vio_entries": vio_entries();
      "vio_back_to_back": vio_back_to_back();
      "sweep_vio": sweep_vio();
      "log2_traffic": log2_traffic();
      "enable_traffic": enable_traffic();
      "apb_regs": apb_regs();
      "counters": counters();
      default: $fatal(1, "TEST FAILED: unknown test %s", name);
    endcase
    env.finish();
  endtask

  // COMMON STEPS
  function void require(bit ok, string what, string detail = "");
    env.sb.check(ok, what, detail);
  endfunction

  function void freeze();
    env.disp.hold = 1;
    env.be.events_on = 0;
    env.be.hold_stores = 1;
    env.apb.p_background_pm = 0;
  endfunction

  function void thaw();
    env.disp.hold = 0;
    env.disp.stop = 0;
    env.be.events_on = 1;
    env.be.hold_stores = 0;
  endfunction

  // Every group offered has been answered
  task settle(int limit = 400);
    int n = 0;
    while (!(env.disp.cur == null && env.disp.force_q.size() == 0 && env.be.pending.size() == 0)) begin
      env.step();
      if (++n > limit) $fatal(1, "TEST FAILED: no settle after %0d cycles", limit);
    end
    env.step();
  endtask

  // Every store issued, then every op
  task issue_all(int limit = 5000);
    int n = 0;
    bit hold = env.be.hold_stores;
    env.be.hold_stores = 0;
    while (env.be.live.size() > 0 || env.be.pending.size() > 0) begin
      env.step();
      if (++n > limit) $fatal(1, "TEST FAILED: ops not issued after %0d cycles", limit);
    end
    env.be.hold_stores = hold;
  endtask

  // Tracker emptied by a flush, so that a case starts from known state
  task clean();
    settle();
    env.be.force_flush = 1;
    env.step();
    settle();
  endtask

  task ready();
    env.wait_sweep();
  endtask

  // No traffic, no store issue and no violation left from the random start
  task calm();
    ready();
    freeze();
    wait_training();
  endtask

  task wait_training(int limit = 3000);
    int n = 0;
    while (env.be.vq.size() > 0 || env.model.vq_level() > 0) begin
      env.step();
      if (++n > limit) $fatal(1, "TEST FAILED: violations not trained after %0d cycles", limit);
    end
    env.run(8);
  endtask

  task train(bit [37:0] load_pc, bit [37:0] store_pc);
    env.be.vq.push_back('{load_pc, store_pc});
    wait_training();
  endtask

  // PCS AND SETS
  function bit [37:0] random_pc();
    return pn_mdp_random_source::random_pc();
  endfunction

  function int index_of(bit [37:0] pc);
    return env.be.index_of_pc(pc);
  endfunction

  // A PC at a given table index
  function bit [37:0] pc_at(int index);
    bit [37:0] pc = random_pc();
    return pc ^ 38'(index_of(pc) ^ index);
  endfunction

  function int new_ssid(bit [37:0] pc);
    int id = 0;
    for (int b = 0; b < 38; b++) if (pc[b]) id ^= 1 << (b % cfg.ssid_w);
    return id;
  endfunction

  function int entry(bit [37:0] pc);
    return env.model.ssit_entry(index_of(pc));
  endfunction

  function int valid_entry(int ssid);
    return (1 << cfg.ssid_w) | ssid;
  endfunction

  function int set_of(bit [37:0] pc);
    return env.be.set_of(pc);
  endfunction

  // A PC in a table word with no valid entry and none of the PCs given
  function bit [37:0] pc_apart(bit [37:0] others[$]);
    for (int tries = 0; tries < 1000; tries++) begin
      bit [37:0] pc = random_pc();
      bit ok = 1;
      for (int lane = 0; lane < 8; lane++)
        if (env.model.ssit_entry((index_of(pc) & ~7) | lane) >> cfg.ssid_w != 0) ok = 0;
      foreach (others[i]) if (index_of(others[i]) >> 3 == index_of(pc) >> 3) ok = 0;
      if (ok) return pc;
    end
    $fatal(1, "TEST FAILED: no free table word found");
  endfunction

  function bit [37:0] pc_free();
    bit [37:0] none[$];
    return pc_apart(none);
  endfunction

  // GROUPS
  function pn_mdp_op load(bit [37:0] pc, bit [63:0] addr = 64'h1000);
    return pn_mdp_op::make(0, pc, addr, 8);
  endfunction

  function pn_mdp_op store(bit [37:0] pc, bit [63:0] addr = 64'h1000);
    return pn_mdp_op::make(1, pc, addr, 8);
  endfunction

  // Ops on slots 0 up, or spread over random slots
  function pn_mdp_dispatch_group group_of(pn_mdp_op ops[$], bit spread = 0);
    pn_mdp_dispatch_group g = new();
    int all[$];
    for (int k = 0; k < cfg.slots; k++) all.push_back(k);
    if (spread) begin
      all.shuffle();
      while (all.size() > ops.size()) void'(all.pop_back());
      all.sort();
    end
    foreach (ops[i]) begin
      if (i >= cfg.slots) break;
      g.ops.push_back(ops[i]);
      g.slot.push_back(all[i]);
    end
    return g;
  endfunction

  function void send(pn_mdp_dispatch_group g);
    env.disp.force_q.push_back(g);
  endfunction

  task dispatch(pn_mdp_dispatch_group g);
    send(g);
    settle();
    require(g.accept_cycle >= 0, "directed group not accepted");
  endtask

  task dispatch_ops(pn_mdp_op ops[$]);
    pn_mdp_dispatch_group g = group_of(ops);
    dispatch(g);
  endtask

  // The youngest live store older than op that has not issued, as seen from
  // the back end when every live store belongs to op's set
  function pn_mdp_op youngest_older_store(pn_mdp_op op);
    pn_mdp_op found = null;
    foreach (env.be.live[i]) begin
      pn_mdp_op x = env.be.live[i];
      if (x.seq >= op.seq) break;
      if (x.store && (!x.issued || x.issue_cycle >= op.answer_cycle)) found = x;
    end
    return found;
  endfunction

  function void expect_wait(pn_mdp_op op, pn_mdp_op want, string what);
    string seen = op.waits ? (op.wait_op != null ? op.wait_op.image() : $sformatf("tag %0d", op.wait_tag)) : "no wait";
    require(op.answered, {what, ": not answered"}, op.image());
    if (want == null) require(!op.waits, what, $sformatf("%s: expected no wait, seen %s", op.image(), seen));
    else require(op.waits && op.wait_op == want, what, $sformatf("%s: expected %s, seen %s", op.image(), want.image(), seen));
  endfunction

  // RANDOM TRAFFIC
  task random_mix(int n);
    int resets = $urandom_range(0, 3) == 0 ? $urandom_range(1, 2) : 0;
    int chunk;
    env.disp.p_valid = $urandom_range(50, 100);
    env.disp.random_source.p_store = $urandom_range(20, 50);
    env.disp.random_source.p_home = $urandom_range(50, 100);
    env.disp.random_source.n_addr = $urandom_range(2, 16);
    env.disp.random_source.new_pools($urandom_range(2, 20), $urandom_range(1, 12));
    env.be.addr_delay_max = $urandom_range(1, 30);
    env.be.data_delay_max = $urandom_range(1, 30);
    env.be.p_issue = $urandom_range(50, 100);
    env.be.p_issue2 = $urandom_range(20, 100);
    env.be.p_named_issue = $urandom_range(0, 100);
    env.be.p_dup_pm = $urandom_range(0, 50);
    env.be.p_squash_pm = $urandom_range(0, 20);
    env.be.p_flush_pm = $urandom_range(0, 5);
    env.be.p_vio_gap = $urandom_range(0, 80);
    env.apb.p_background_pm = $urandom_range(0, 30);
    env.apb.background_ctrl = $urandom_range(0, 3) == 0;
    env.apb.background_log2 = $urandom_range(0, 3) == 0;
    $display("traffic: valid %0d%% stores %0d%% home %0d%% addresses %0d pcs %0d/%0d delays %0d/%0d issue %0d/%0d named %0d squash %0d flush %0d vio gap %0d apb %0d ctrl %0d log2 %0d resets %0d",
             env.disp.p_valid, env.disp.random_source.p_store, env.disp.random_source.p_home,
             env.disp.random_source.n_addr, env.disp.random_source.load_pc.size(),
             env.disp.random_source.store_pc.size(), env.be.addr_delay_max, env.be.data_delay_max, env.be.p_issue,
             env.be.p_issue2, env.be.p_named_issue, env.be.p_squash_pm, env.be.p_flush_pm, env.be.p_vio_gap,
             env.apb.p_background_pm, env.apb.background_ctrl, env.apb.background_log2, resets);
    chunk = n / (resets + 1);
    for (int r = 0; r <= resets; r++) begin
      env.run(chunk);
      if (r < resets) env.reset_pulse($urandom_range(1, 4));
    end
    env.apb.background_ctrl = 0;
    env.apb.background_log2 = 0;
    require(env.model.n_answers > n / 10, "random traffic answered too little");
    require(env.be.n_store_issues > n / 20, "random traffic issued too few stores");
  endtask

  // M1: SQUASH WITH F AT THE TAIL, ONE PAST IT AND AT THE OLDEST STORE
  // Every live store belongs to X and none issues, so the youngest older
  // survivor is the expected wait of a load of X.
  task squash();
    bit [37:0] lx;
    bit [37:0] sx;
    calm();
    lx = random_pc();
    sx = pc_at(index_of(lx) ^ 9);
    train(lx, sx);
    require(set_of(lx) >= 0 && set_of(sx) == set_of(lx), "store set X not formed", $sformatf("%h %h", entry(lx),
            entry(sx)));
    for (int c = 0; c < 6; c++) squash_case(lx, sx, c / 2, c % 2);
    squash_wrap(lx, sx);
    squash_full(lx, sx);
    thaw();
    env.run(2000);
  endtask

  // kind 0: F = tail + 1, 1: F = tail, 2: F = oldest tracked
  task squash_case(bit [37:0] lx, bit [37:0] sx, int kind, bit in_d1);
    pn_mdp_dispatch_group g;
    pn_mdp_op probe;
    pn_mdp_op youngest;
    pn_mdp_op oldest;
    longint killed;
    int f;
    clean();
    dispatch_ops('{store(sx), load(lx)});
    if (cfg.sq() >= 8) dispatch_ops('{store(sx), store(sx)});
    dispatch_ops('{load(lx), store(sx)});
    youngest = env.be.live_store(env.be.live[$].tag);
    oldest = env.be.live[0];
    f = kind == 0 ? (youngest.tag + 1) % (1 << cfg.stag_w()) : kind == 1 ? youngest.tag : oldest.tag;
    g = group_of('{load(lx), store(sx), store(sx)}, 1);
    killed = env.model.n_killed;
    if (in_d1) begin
      send(g);
      env.step();
    end
    case (kind)
      0: env.be.force_squash_boundary = 1;
      1: env.be.force_squash_op = youngest;
      default: env.be.force_squash_op = oldest;
    endcase
    if (!in_d1) send(g);
    env.step();
    env.step();
    require(env.last.in.squash_valid && int'(env.last.in.squash_tag) == f, "squash not driven with the F of the case",
            $sformatf("kind %0d F %0d driven %0d", kind, f, env.last.in.squash_tag));
    if (in_d1) require(env.model.n_killed == killed + 1, "group in D1 not killed by the squash");
    else require(g.ops[1].tag == f, "first store after the squash does not take F", $sformatf("%0d", g.ops[1].tag));
    settle();
    probe = load(lx);
    dispatch_ops('{probe});
    expect_wait(probe, youngest_older_store(probe), $sformatf("load after a squash of kind %0d%s", kind,
                in_d1 ? " with a group in D1" : " with a group in D0"));
    issue_all();
  endtask

  // Stores across the tag wrap, squashed from the last tag before it and from
  // the first after it
  task squash_wrap(bit [37:0] lx, bit [37:0] sx);
    int top = (1 << cfg.stag_w()) - 1;
    for (int k = 0; k < 2; k++) begin
      pn_mdp_op s[4];
      pn_mdp_op probe;
      pn_mdp_dispatch_group g;
      clean();
      env.disp.next_tag = top - 1;
      foreach (s[i]) s[i] = store(sx);
      dispatch_ops('{s[0], s[1]});
      dispatch_ops('{s[2], s[3]});
      require(s[0].tag == top - 1 && s[3].tag == 1, "stores not placed across the tag wrap");
      env.be.force_squash_op = s[1 + k];
      g = group_of('{store(sx), load(lx)});
      send(g);
      env.step();
      env.step();
      require(g.ops[0].tag == s[1 + k].tag, "store after a squash across the wrap does not take F");
      settle();
      probe = load(lx);
      dispatch_ops('{probe});
      expect_wait(probe, g.ops[0], "load after a squash across the tag wrap");
      issue_all();
    end
  endtask

  // SQ stores of X in flight, all squashed from the oldest
  task squash_full(bit [37:0] lx, bit [37:0] sx);
    pn_mdp_op first;
    pn_mdp_op probe;
    clean();
    for (int n = 0; n < cfg.sq(); n += 2) dispatch_ops('{store(sx), store(sx)});
    require(env.be.unissued_stores() == cfg.sq(), "store queue not full", $sformatf("%0d", env.be.unissued_stores()));
    first = env.be.live[0];
    env.be.force_squash_op = first;
    env.step();
    env.step();
    require(env.be.unissued_stores() == 0, "full squash left stores");
    probe = load(lx);
    dispatch_ops('{store(sx), probe});
    expect_wait(probe, env.be.live[0], "load after a squash of SQ stores");
    issue_all();
  endtask

  // M2: RESET IN TRAFFIC
  // Stores held over the reset issue and are squashed afterwards, and every
  // port is used in the cycles around the first ready cycle.
  task reset_traffic();
    pn_mdp_op stale_op;
    env.be.addr_delay_max = 20;
    env.be.data_delay_max = 20;
    for (int round = 0; round < 3; round++) begin
      int n = 0;
      env.run(600);
      env.be.hold_stores = 1;
      env.run(40);
      env.be.hold_stores = 0;
      while (env.be.pending.size() < 2 && n++ < 2000) env.step();
      env.reset_pulse(2 + round);
      env.disp.hold = 1;
      env.be.events_on = 0;
      env.be.hold_stores = 0;

      // Cleared in every round, because Verilator keeps a loop body's
      // variable from one pass to the next, and the store of an earlier round
      // has left the back end by now.
      stale_op = null;
      foreach (env.be.live[i]) if (env.be.live[i].stale && env.be.live[i].store && !env.be.live[i].issued) stale_op = env.be.live[i];
      if (stale_op != null) env.be.force_squash_op = stale_op;
      env.run(30);
      thaw();
      env.run(1000);
    end
    first_cycles(0);
    first_cycles(1);
    require(env.be.n_stale_issues >= (cfg.sq() >= 16 ? 10 : 2), "too few issues of stores held over a reset", $sformatf("%0d", env.be.n_stale_issues));
    require(env.be.n_stale_squashes >= 2, "too few squashes of stores held over a reset");
    require(env.be.n_lost_in_reset > 0, "no answer lost in a reset");
    thaw();
    env.run(2000);
  endtask

  // A store issue, a squash or flush, a violation and an APB read are
  // offered from the cycle rst_n rises, so each is offered in the first
  // cycle after reset and taken in cycle 0. A group follows in cycle 0.
  task first_cycles(bit flush);
    pn_mdp_dispatch_group g;
    pn_mdp_op stale[$];
    pn_mdp_apb_op op;
    longint rise;
    int waited = env.apb.n_waited;
    longint violations = env.model.n_vio_accepted;
    thaw();
    env.be.hold_stores = 1;
    env.run(200);
    env.disp.hold = 1;
    env.be.events_on = 0;
    env.rst_action = 1;
    env.run(3);
    env.be.vq.push_back('{random_pc(), random_pc()});
    env.be.p_vio_gap = 0;
    op = env.apb.add(0, MDP_STATUS);
    env.rst_action = 2;
    env.step();
    rise = env.cycle - 1;
    foreach (env.be.live[i]) if (env.be.live[i].store && !env.be.live[i].issued) stale.push_back(env.be.live[i]);
    g = group_of('{store(random_pc()), load(random_pc())});
    require(stale.size() >= 3, "too few stores held over the reset", $sformatf("%0d", stale.size()));

    // First cycle after reset: the youngest issues, and a flush or a squash
    // from the second oldest comes with it. Cycle 0: the oldest issues.
    env.be.force_issue.push_back(stale[$].tag);
    if (flush) env.be.force_flush = 1;
    else env.be.force_squash_op = stale[1];
    env.step();
    if (!flush) env.be.force_issue.push_back(stale[0].tag);
    send(g);
    env.run(3);
    env.wait_ready();
    env.run(4);
    require(env.ready_cycle == rise + 3, "dispatch port ready in the wrong cycle after reset",
            $sformatf("rst_n rose in %0d, ready in %0d", rise, env.ready_cycle));
    require(g.accept_cycle == env.ready_cycle, "group offered in cycle 0 not taken",
            $sformatf("taken in %0d", g.accept_cycle));
    require(op.done && env.apb.n_waited > waited, "APB access in the first cycle after reset had no wait state");
    require(env.model.n_vio_accepted > violations, "violation not accepted after reset");
    issue_all();
  endtask

  // M3: CLEAR_LOG2 CLAMP, RESTART, AND SWEEPS WITH VIOLATIONS QUEUED
  task clear_log2();
    int written[12] = '{0, 1, 5, 9, 10, 11, 20, 29, 30, 31, 32'hFFFF_FFE7, 32'h0000_0120};
    longint write_cycle;
    longint sweeps;
    longint sweep_seen = -1;
    longint busy_queued = 0;
    ready();
    foreach (written[k]) begin
      bit [31:0] data;
      int n = written[k] & 31;
      int want = n == 0 ? 0 : n <= 10 ? 10 : n >= 30 ? 30 : n;
      env.apb_write(MDP_CLEAR_LOG2, written[k]);
      env.apb_read(MDP_CLEAR_LOG2, data);
      require(data == want, "CLEAR_LOG2 clamp", $sformatf("wrote %h read %h expected %h", written[k], data, want));
    end

    // A write restarts the interval, also below the count reached.
    env.apb_write(MDP_CLEAR_LOG2, 20);
    env.run(1500);
    sweeps = env.model.n_sweeps;
    for (int k = 0; k < 3; k++) begin
      pn_mdp_apb_op op = env.apb.add(1, MDP_CLEAR_LOG2, 10);
      while (!op.done) env.step();
      write_cycle = op.access_cycle;
      env.run(k < 2 ? 900 : 0);
    end
    require(env.model.n_sweeps == sweeps, "sweep before the restarted interval ended");
    while (env.cycle < write_cycle + 1024 + 20) begin
      env.step();
      if (sweep_seen < 0 && env.model.n_sweeps > sweeps) sweep_seen = env.cycle - 1;
    end
    require(sweep_seen >= write_cycle + 1024 && sweep_seen <= write_cycle + 1024 + 8,
            "interval sweep not 2^10 cycles after the CLEAR_LOG2 write",
            $sformatf("write %0d, first sweep write %0d", write_cycle, sweep_seen));

    // Traffic and violation bursts at CLEAR_LOG2 = 10
    sweeps = env.model.n_sweeps;
    env.be.p_squash_pm = 2;
    for (int k = 0; k < 8; k++) begin
      env.be.intake = 1;
      for (int c = 0; c < 300; c++) begin
        env.step();
        busy_queued += env.model.sweep_busy() && env.model.vq_level() > 0;
      end
      env.be.intake = 0;
      env.run(700);
    end
    require(env.model.n_sweeps >= sweeps + 4, "too few interval sweeps", $sformatf("%0d", env.model.n_sweeps - sweeps));
    require(busy_queued >= 50, "too few cycles with violations queued during a sweep", $sformatf("%0d", busy_queued));
    env.apb_write(MDP_CLEAR_LOG2, 0);
  endtask

  // M4: CTRL.CLEAR IN EACH CYCLE OF A VIOLATION'S TRAINING
  // Whatever the order, the two new entries are either both trained or both
  // cleared, never one of each.
  task clear_in_training();
    int trained = 0;
    int cleared = 0;
    env.be.p_vio_gap = 0;
    for (int offset = -2; offset <= 7; offset++) begin
      bit [37:0] l;
      bit [37:0] s;
      int el;
      int es;
      freeze();
      ready();
      settle();
      l = pc_free();
      s = pc_apart('{l});
      for (int j = offset < 1 ? offset - 1 : 0; j <= (offset > 0 ? offset : 0); j++) begin
        if (j == 0) env.be.vq.push_back('{l, s});
        if (j == offset - 1) void'(env.apb.add(1, MDP_CTRL, 32'h3));
        env.step();
      end
      wait_training();
      ready();
      wait_training();
      el = entry(l);
      es = entry(s);
      if (el == valid_entry(new_ssid(l)) && es == el) trained++;
      else if (el >> cfg.ssid_w == 0 && es >> cfg.ssid_w == 0) cleared++;
      else env.sb.fail("table mixes a cleared and a trained entry", $sformatf("offset %0d: L %h S %h", offset, el, es));
    end
    require(trained > 0 && cleared > 0, "CLEAR writes fell on one side of the training only",
            $sformatf("trained %0d cleared %0d", trained, cleared));
    thaw();
    env.run(2000);
  endtask

  // M5: ENABLE 0 WITH A PENDING STORE OF A SET
  task enable_pending();
    bit [37:0] lx;
    bit [37:0] sx;
    longint violations;
    calm();
    lx = pc_free();
    sx = pc_apart('{lx});
    train(lx, sx);
    for (int round = 0; round < 4; round++) begin
      pn_mdp_op s1 = store(sx, 64'h2000);
      pn_mdp_op s2 = store(sx, 64'h3000);
      pn_mdp_op l1 = load(lx, 64'h2000);
      clean();
      dispatch_ops('{s1});
      env.apb_write(MDP_CTRL, 0);
      dispatch_ops('{s2});
      require(!s2.waits, "store answered with a wait while ENABLE is 0");
      env.apb_write(MDP_CTRL, 1);
      if (round % 2) env.run(3);
      dispatch_ops('{l1});
      expect_wait(l1, s1, "load of X after ENABLE returns to 1");
      violations = env.be.n_violations;
      env.be.force_issue.push_back(s2.tag);
      env.run(4);
      issue_all();
      require(env.be.n_violations == violations, "the trained pair violated again");
    end
    thaw();
    env.run(1000);
  endtask

  // A GROUP OF SLOTS OPS OF ONE SET
  task group_one_set();
    bit [37:0] l1;
    bit [37:0] s1;
    bit [37:0] l2;
    bit [37:0] s2;
    bit pattern[4][4] = '{'{1, 0, 1, 0}, '{0, 1, 0, 1}, '{1, 1, 1, 1}, '{0, 0, 0, 0}};
    calm();
    l1 = pc_free();
    s1 = pc_apart('{l1});
    l2 = pc_apart('{l1, s1});
    s2 = pc_apart('{l1, s1, l2});
    train(l1, s1);
    train(l2, s1);
    train(l1, s2);
    require(set_of(l2) == set_of(l1) && set_of(s2) == set_of(l1) && set_of(s1) == set_of(l1),
            "four PCs not in one set");
    for (int round = 0; round < 8; round++) begin
      pn_mdp_op ops[$];
      clean();
      if (round % 2) dispatch_ops('{store(s1)});
      for (int k = 0; k < 4; k++) begin
        bit st = round < 4 ? pattern[round][k] : $urandom_range(0, 1);
        ops.push_back(st ? store(k % 2 ? s2 : s1) : load(k % 2 ? l2 : l1));
      end
      dispatch_ops(ops);
      foreach (ops[i]) if (i < cfg.slots) expect_wait(ops[i], youngest_older_store(ops[i]), "op of a group of one set");
      issue_all();
    end
    require(env.be.n_in_group_waits >= 8, "too few waits on a store of the own group",
            $sformatf("%0d", env.be.n_in_group_waits));
    thaw();
    env.run(2000);
  endtask

  // STORES CHAINED IN A SET
  task chain();
    bit [37:0] lx;
    bit [37:0] s[3];
    pn_mdp_op st[3];
    pn_mdp_op l;
    calm();
    lx = pc_free();
    s[0] = pc_apart('{lx});
    s[1] = pc_apart('{lx, s[0]});
    s[2] = pc_apart('{lx, s[0], s[1]});
    foreach (s[i]) train(lx, s[i]);
    foreach (s[i]) require(set_of(s[i]) == set_of(lx) && set_of(lx) >= 0, "chain store not in the load's set",
                           $sformatf("store %0d: %h, load %h", i, entry(s[i]), entry(lx)));
    for (int round = 0; round < 4; round++) begin
      clean();
      foreach (st[i]) st[i] = store(s[i], 64'h4000 + 64'(8 * i));
      l = load(lx, 64'h4000);
      if (round % 2) dispatch_ops('{st[0], st[1], st[2], l});
      else begin
        foreach (st[i]) dispatch_ops('{st[i]});
        dispatch_ops('{l});
      end
      expect_wait(st[0], null, "first store of the chain");
      expect_wait(st[1], st[0], "second store of the chain");
      expect_wait(st[2], st[1], "third store of the chain");
      expect_wait(l, st[2], "load behind the chain");
      issue_all();
      require(st[0].issue_cycle < st[1].issue_cycle && st[1].issue_cycle < st[2].issue_cycle &&
              st[2].issue_cycle < l.issue_cycle, "chain not issued in order");
    end
    thaw();
    env.disp.random_source.new_pools(4, 3);
    env.disp.random_source.n_addr = 3;
    env.run(4000);
    require(env.model.n_store_waits > 20, "too few store-to-store waits", $sformatf("%0d", env.model.n_store_waits));
  endtask

  // A STORE ISSUING IN THE D1 CYCLE AND IN THE ANSWER CYCLE OF A LOAD OF ITS SET
  task issue_race();
    bit [37:0] lx;
    bit [37:0] sx;
    calm();
    lx = pc_free();
    sx = pc_apart('{lx});
    train(lx, sx);
    for (int round = 0; round < 4; round++) begin
      pn_mdp_op older = store(sx);
      pn_mdp_op younger = store(sx);
      pn_mdp_op l = load(lx);
      longint met = env.be.n_met_in_answer_cycle;
      bit with_older = round % 2;
      clean();
      if (with_older) dispatch_ops('{older});
      dispatch_ops('{younger});

      // Issue in D1: the search leaves it out
      send(group_of('{l}, 1));
      env.step();
      env.be.force_issue.push_back(younger.tag);
      env.step();
      settle();
      require(younger.issue_cycle == l.accept_cycle + 1, "store not issued in the D1 cycle of the load");
      expect_wait(l, with_older ? older : null, "load whose store issued in its D1 cycle");
      issue_all();

      // Issue in the answer cycle: named, and the wait is met
      younger = store(sx);
      l = load(lx);
      dispatch_ops('{younger});
      send(group_of('{l}, 1));
      env.step();
      env.step();
      env.be.force_issue.push_back(younger.tag);
      env.step();
      settle();
      require(younger.issue_cycle == l.answer_cycle, "store not issued in the answer cycle of the load");
      expect_wait(l, younger, "load whose store issued in its answer cycle");
      require(env.be.n_met_in_answer_cycle == met + 1, "wait not met in the answer cycle");
      issue_all();
    end
    thaw();
    env.be.p_named_issue = 100;
    env.run(4000);
    require(env.be.n_met_in_answer_cycle >= 10, "random traffic met too few waits in the answer cycle",
            $sformatf("%0d", env.be.n_met_in_answer_cycle));
    require(env.be.n_issue_in_d1_of_set >= 10, "random traffic issued too few stores in the D1 cycle of their set",
            $sformatf("%0d", env.be.n_issue_in_d1_of_set));
  endtask

  // A SQUASH AND A FLUSH IN ONE CYCLE
  // The flush wins, so no store of the set is left for a later load to wait
  // for, while the squash alone would leave the oldest.
  task squash_flush();
    bit [37:0] lx;
    bit [37:0] sx;
    pn_mdp_op s[$];
    int both = env.sb.count("squash_and_flush");
    calm();
    lx = pc_free();
    sx = pc_apart('{lx});
    train(lx, sx);
    for (int round = 0; round < 6; round++) begin
      pn_mdp_op probe = load(lx);
      pn_mdp_op behind = load(lx);
      pn_mdp_dispatch_group g = group_of('{load(lx), store(sx), store(sx)}, 1);
      longint killed = 0;
      int n = 3 + round % 3;
      if (n > cfg.sq() - 2) n = cfg.sq() - 2;
      clean();
      s.delete();
      for (int k = 0; k < n; k++) begin
        s.push_back(store(sx));
        dispatch_ops('{s[k]});
      end
      require(env.be.unissued_stores() == n, "stores of the set not held", $sformatf("%0d of %0d",
              env.be.unissued_stores(), n));

      // Group in D1, and in odd rounds a load offered in the event cycle
      killed = env.model.n_killed;
      send(g);
      if (round % 2) send(group_of('{behind}, 1));
      env.step();
      env.be.force_flush = 1;
      env.be.force_squash_op = s[1];
      env.step();
      env.step();
      require(env.last.in.flush && env.last.in.squash_valid && int'(env.last.in.squash_tag) == s[1].tag,
              "squash from the second store not driven with the flush", $sformatf("flush %b squash %b F %0d",
              env.last.in.flush, env.last.in.squash_valid, env.last.in.squash_tag));
      require(env.model.n_killed == killed + 1, "group in D1 not killed by the flush");
      settle();
      if (round % 2) expect_wait(behind, null, "load taken in the cycle of a squash and a flush");

      dispatch_ops('{probe});
      expect_wait(probe, null, "load after a squash and a flush");
      issue_all();
    end
    env.sb.require("squash_and_flush", both + 6);
    thaw();
    env.run(2000);
  endtask

  // AN ISSUE AND A SQUASH OF ONE STORE
  // The squash is from s1. The issue is of a store that the squash covers, of
  // one it does not, or of both, and a covered store is on port 0. From round
  // 4 the loads are offered in the cycle of the squash, and s1 no longer
  // issues, because the new store of that group takes its tag (F) and an issue
  // of that tag would come before the new store's answer.
  task issue_squash_race();
    bit [37:0] lx;
    bit [37:0] sx;
    int port0[8] = '{3, 0, 3, 1, 3, 0, 3, 2};
    int port1[8] = '{-1, -1, 0, 2, -1, -1, 0, 3};  // -1 for no second issue
    int met = env.sb.count("issue_and_squash_of_one_store");
    calm();
    lx = pc_free();
    sx = pc_apart('{lx});
    train(lx, sx);
    for (int round = 0; round < 8; round++) begin
      pn_mdp_op s[4];
      pn_mdp_op ops[$] = '{load(lx), store(sx), load(lx)};
      pn_mdp_dispatch_group g = group_of(ops);
      pn_mdp_op left = null;
      clean();
      foreach (s[i]) s[i] = store(sx);
      dispatch_ops('{s[0], s[1]});
      dispatch_ops('{s[2], s[3]});
      foreach (s[i]) require(s[i].answered && !s[i].issued, "store of the set not answered and held", s[i].image());

      if (round >= 4) send(g);
      env.be.force_squash_op = s[1];
      env.be.force_issue.push_back(s[port0[round]].tag);
      if (port1[round] >= 0) env.be.force_issue.push_back(s[port1[round]].tag);
      env.step();
      env.step();
      require(env.last.in.squash_valid && !env.last.in.flush && int'(env.last.in.squash_tag) == s[1].tag,
              "squash from s1 not driven");
      require(env.last.in.issue_valid[0] && int'(env.last.in.issue_tag[0]) == s[port0[round]].tag,
              "store issue not driven on port 0 with the squash");
      if (port1[round] >= 0)
        require(env.last.in.issue_valid[1] && int'(env.last.in.issue_tag[1]) == s[port1[round]].tag,
                "store issue not driven on port 1 with the squash");
      if (!s[0].issued) left = s[0];

      // Loads of the set, with a new store between them
      if (round < 4) send(g);
      settle();
      require(g.accept_cycle >= 0, "group after the squash not accepted");
      expect_wait(ops[0], left, "load after an issue and a squash of one store");
      expect_wait(ops[1], left, "store after an issue and a squash of one store");
      if (cfg.slots > 2) expect_wait(ops[2], ops[1], "load behind the new store");
      issue_all();
    end
    env.sb.require("issue_and_squash_of_one_store", met + 8);
    thaw();
    env.run(2000);
  endtask

  // CLEAR_LOG2 WRITTEN IN THE CYCLE THAT THE INTERVAL ENDS
  // The write wins: no sweep at the end of the first interval, and the next
  // comes 2^10 cycles after the second write. Violations arrive in every
  // cycle of the second round.
  task log2_at_interval();
    int lost = env.sb.count("interval_request_lost_to_log2_write");
    ready();
    for (int round = 0; round < 2; round++) begin
      pn_mdp_apb_op first;
      pn_mdp_apb_op second;
      longint sweeps = 0;
      longint sweep_seen = -1;
      bit [31:0] count_before;
      bit [31:0] count_after;
      env.be.intake = round;
      env.apb_read(MDP_NSWEEP, count_before);
      sweeps = env.model.n_sweeps;
      first = env.apb.add(1, MDP_CLEAR_LOG2, 10);
      while (!first.done) env.step();

      // A transfer queued now is in its access phase two cycles later.
      while (env.cycle < first.access_cycle + 1024 - 2) env.step();
      second = env.apb.add(1, MDP_CLEAR_LOG2, 10);
      while (!second.done) env.step();
      require(second.access_cycle == first.access_cycle + 1024, "second CLEAR_LOG2 write not at the interval end",
              $sformatf("first %0d second %0d", first.access_cycle, second.access_cycle));
      require(env.sb.count("interval_request_lost_to_log2_write") == lost + round + 1,
              "interval request not lost to the CLEAR_LOG2 write");

      while (sweep_seen < 0 && env.cycle < second.access_cycle + 1024 + 40) begin
        env.step();
        if (env.model.n_sweeps > sweeps) sweep_seen = env.cycle - 1;
      end
      require(sweep_seen >= second.access_cycle + 1024 && sweep_seen <= second.access_cycle + 1024 + 8,
              "sweep not 2^10 cycles after the second CLEAR_LOG2 write",
              $sformatf("second write %0d, first sweep write %0d", second.access_cycle, sweep_seen));
      env.be.intake = 0;
      env.wait_sweep();
      env.apb_read(MDP_NSWEEP, count_after);
      require(count_after == count_before + 1, "NSWEEP does not count one sweep",
              $sformatf("%0d then %0d", count_before, count_after));
    end
    env.apb_write(MDP_CLEAR_LOG2, 0);
    env.run(1000);
  endtask

  // VIOLATIONS ON ONE WORD AND ONE ENTRY, AND THE MERGE CASES
  task vio_entries();
    calm();
    for (int round = 0; round < 4; round++) begin
      bit [37:0] s = pc_free();
      bit [37:0] l = s ^ 38'h1;
      bit [37:0] a;
      bit [37:0] b;
      bit [37:0] c;
      bit [37:0] d;
      int x;
      int y;

      // Both new in one word: one write of two entries
      require(index_of(l) >> 3 == index_of(s) >> 3 && index_of(l) != index_of(s), "pair not in one word");
      train(l, s);
      require(entry(l) == valid_entry(new_ssid(l)) && entry(s) == entry(l), "new pair in one word",
              $sformatf("%h %h", entry(l), entry(s)));

      // One entry for both
      s = pc_apart('{s});
      l = s ^ 38'h1 ^ (38'h1 << cfg.ssit_w);
      require(index_of(l) == index_of(s), "pair not on one entry");
      train(l, s);
      require(entry(l) == valid_entry(new_ssid(l)), "pair on one entry", $sformatf("%h", entry(l)));
      train(l, s);
      require(entry(l) == valid_entry(new_ssid(l)), "trained pair on one entry changed");

      // One valid: the other copies it, in the same word
      c = s ^ 38'h2;
      train(c, s);
      require(entry(c) == entry(s), "load did not take the store's set");

      // Both valid and different: the larger takes the smaller
      a = pc_apart('{s});
      b = pc_apart('{s, a});
      train(a, b);
      d = a ^ 38'h4;
      train(d, pc_apart('{s, a, b}));
      x = entry(a);
      y = entry(d);
      if (x != y) begin
        train(a, d);
        require(entry(a) == (x < y ? x : y) && entry(d) == (x < y ? x : y), "merge of two sets in one word",
                $sformatf("%h %h to %h %h", x, y, entry(a), entry(d)));
      end
    end
    thaw();
    env.run(1000);
  endtask

  // BACK-TO-BACK VIOLATIONS
  task vio_back_to_back();
    longint first;
    longint accepted;
    bit [31:0] stalls;
    ready();
    env.be.intake = 1;
    env.be.p_vio_gap = 0;
    env.run(100);
    first = env.cycle;
    accepted = env.be.n_vio_sent;
    env.run(3000);
    accepted = env.be.n_vio_sent - accepted;
    env.be.intake = 0;
    require(2 * accepted >= env.cycle - first - 2, "back-to-back violations taken slower than one every two cycles",
            $sformatf("%0d in %0d cycles", accepted, env.cycle - first));
    env.apb_read(MDP_NVSTALL, stalls);
    require(stalls > 0, "no violation stall counted");
    for (int k = 0; k < 20; k++) begin
      repeat ($urandom_range(2, 9)) env.be.vq.push_back('{random_pc(), random_pc()});
      env.run($urandom_range(5, 40));
    end
  endtask

  // A SWEEP WHILE VIOLATIONS WAIT
  task sweep_vio();
    longint busy_queued = 0;
    ready();
    env.be.p_vio_gap = 0;
    for (int round = 0; round < 4; round++) begin
      repeat (cfg.vq() + 2) env.be.vq.push_back('{random_pc(), random_pc()});
      env.run(round);
      env.apb_write(MDP_CTRL, 32'h3);
      while (env.model.sweep_busy() || env.be.vq.size() > 0 || env.model.vq_level() > 0) begin
        env.step();
        busy_queued += env.model.sweep_busy() && env.model.vq_level() > 0;
      end
      env.run(20);
    end
    require(busy_queued >= 4 * 400, "violations not held over the sweeps", $sformatf("%0d", busy_queued));
    env.run(1000);
  endtask

  // CLEAR_LOG2 AND CTRL WRITTEN IN TRAFFIC
  task log2_traffic();
    env.be.p_squash_pm = 6;
    for (int k = 0; k < 10; k++) begin
      env.run($urandom_range(400, 1200));
      void'(env.apb.add(1, MDP_CLEAR_LOG2, k % 3 == 2 ? 0 : $urandom_range(0, 12)));
      void'(env.apb.add(0, MDP_CLEAR_LOG2));
      if (k % 4 == 3) void'(env.apb.add(1, MDP_CTRL, 32'h3));
      void'(env.apb.add(0, MDP_STATUS));
    end
    env.run(2000);
    require(env.model.n_sweeps >= 4, "too few sweeps", $sformatf("%0d", env.model.n_sweeps));
    env.apb_write(MDP_CLEAR_LOG2, 0);
  endtask

  task enable_traffic();
    env.be.p_squash_pm = 6;
    env.disp.random_source.new_pools(6, 4);
    env.disp.random_source.n_addr = 4;
    for (int k = 0; k < 16; k++) begin
      env.run($urandom_range(300, 700));
      void'(env.apb.add(1, MDP_CTRL, k % 2 ? 32'h1 : 32'hFFFF_FFFC));
      void'(env.apb.add(0, MDP_CTRL));
    end
    env.run(500);
    require(env.model.n_vio_dropped > 0, "no violation dropped while ENABLE was 0");
  endtask

  // REGISTERS
  task apb_regs();
    pn_mdp_apb_op ops[$];
    pn_mdp_apb_op bad[$];
    pn_mdp_apb_op read_only[$];
    pn_mdp_apb_op config_read;
    bit [11:0] bad_addr[8] = '{12'h02C, 12'h030, 12'hFFC, 12'h800, 12'h001, 12'h002, 12'h007, 12'h013};
    bit [31:0] config_word = 32'(cfg.slots | cfg.sq_w << 4 | cfg.ssid_w << 8 | cfg.vq_w << 12 | cfg.ssit_w << 16);
    env.run(300);
    env.apb.p_gap = 0;
    env.read_all_registers();
    ops.push_back(pn_mdp_apb_op::make(1, MDP_CTRL, 32'h0));
    ops.push_back(pn_mdp_apb_op::make(0, MDP_CTRL));
    ops.push_back(pn_mdp_apb_op::make(1, MDP_CTRL, 32'hFFFF_FFFD));
    ops.push_back(pn_mdp_apb_op::make(0, MDP_CTRL));
    read_only.push_back(pn_mdp_apb_op::make(1, MDP_STATUS, 32'hFFFF_FFFF));
    read_only.push_back(pn_mdp_apb_op::make(1, MDP_CONFIG, 32'h0));
    foreach (read_only[k]) ops.push_back(read_only[k]);
    config_read = pn_mdp_apb_op::make(0, MDP_CONFIG);
    ops.push_back(pn_mdp_apb_op::make(0, MDP_STATUS));
    ops.push_back(config_read);
    foreach (bad_addr[k]) begin
      bad.push_back(pn_mdp_apb_op::make(0, bad_addr[k]));
      bad.push_back(pn_mdp_apb_op::make(1, bad_addr[k], $urandom));
    end
    foreach (bad[k]) ops.push_back(bad[k]);
    for (int k = 0; k < 7; k++) begin
      ops.push_back(pn_mdp_apb_op::make(0, MDP_NLOAD + 12'(4 * k)));
      ops.push_back(pn_mdp_apb_op::make(1, MDP_NLOAD + 12'(4 * k), $urandom));
      ops.push_back(pn_mdp_apb_op::make(0, MDP_NLOAD + 12'(4 * k)));
    end
    env.apb_burst(ops);
    foreach (bad[k]) require(bad[k].slverr && (bad[k].write || bad[k].rdata == 0), "bad address not refused",
                             $sformatf("%h", bad[k].addr));
    foreach (read_only[k]) require(!read_only[k].slverr, "write to a read-only register refused");
    require(config_read.rdata == config_word, "CONFIG", $sformatf("%h expected %h", config_read.rdata, config_word));
    require(env.apb.n_back_to_back >= 40, "too few back-to-back transfers", $sformatf("%0d", env.apb.n_back_to_back));
    env.apb.p_background_pm = 80;
    env.apb.background_ctrl = 1;
    env.run(5000);
    env.apb.p_background_pm = 0;
    env.apb.background_ctrl = 0;
  endtask

  // Counter writes meeting their events, back to back in traffic
  task counters();
    env.disp.p_valid = 100;
    env.be.p_vio_gap = 0;
    env.apb.p_gap = 0;
    for (int k = 0; k < 30; k++) begin
      env.be.intake = k % 2;
      if (k % 5 == 4) void'(env.apb.add(1, MDP_CTRL, 32'h3));
      for (int n = 0; n < 7; n++) void'(env.apb.add(1, MDP_NLOAD + 12'(4 * n), $urandom));
      for (int n = 0; n < 7; n++) void'(env.apb.add(0, MDP_NLOAD + 12'(4 * n)));
      env.run($urandom_range(30, 80));
    end
    env.be.intake = 0;
    require(env.apb.n_transfers >= 30 * 14, "counter transfers not done");
  endtask

  // MODEL SELF TEST
  task model_selftest();
    int errors = pn_mdp_model_selftest::run();
    if (errors == 0) $display("TEST PASSED: model self test");
    else $fatal(1, "TEST FAILED: model self test, %0d errors", errors);
    $finish;
  endtask
endclass
