class pn_itp_tests;
  pn_itp_env env;
  pn_itp_cfg cfg;

  function new(pn_itp_env env);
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
      "random_mix": random_mix(20000, 0);
      "random_recovery": random_mix(20000, 1);
      "random_start": random_mix(8000, 0);
      "back_to_back": back_to_back();
      "ring_full_flush": ring_full_flush();
      "ring_full_redirect": ring_full_redirect();
      "dual_redirect": dual_redirect();
      "redirect_commit_flush": redirect_commit_flush();
      "squash_all": squash_all();
      "redirect_p1": redirect_p1();
      "lookup_update": lookup_update();
      "alloc_u_full": alloc_u_full();
      "ctr_u_limits": ctr_u_limits();
      "inflight_same": inflight_same();
      "enable_traffic": enable_traffic();
      "apb_regs": apb_regs();
      "reset_midtraffic": reset_midtraffic();
      "first_cycle": first_cycle();
      "gaps_redirects": gaps_redirects();
      "uq_full": uq_full();
      "commit_order": commit_order();
      "stall_counter_write": stall_counter_write();
      default: $fatal(1, "TEST FAILED: unknown test %s", name);
    endcase
    env.finish();
  endtask

  // COMMON STEPS
  function void freeze();
    env.be.resolve_on = 0;
    env.be.commit_on = 0;
    env.be.events_on = 0;
    env.fe.stop = 1;
    env.fe.cur = null;
  endfunction

  function void thaw();
    env.be.resolve_on = 1;
    env.be.commit_on = 1;
    env.be.events_on = 1;
    env.fe.stop = 0;
    env.fe.use_queue = 0;
  endfunction

  // Every live branch may commit at once
  function void mature();
    foreach (env.be.live_q[i]) env.be.live_q[i].cmt_due = 0;
  endfunction

  function pn_itp_block random_ind();
    pn_itp_block b = pn_itp_block::make({7'($urandom), $urandom}, 1, 4'($urandom), {6'($urandom), $urandom});
    return b;
  endfunction

  // Steps until every accepted block is answered and known to the back end
  task settle(int limit = 200);
    int n = 0;
    while (!(env.fe.cur == null && env.fe.block_q.size() == 0 && env.fe.force_q.size() == 0 && env.model.p1 == null &&
             !env.model.exp_rsp.valid && env.be.live_q.size() == env.model.live_count())) begin
      env.step();
      if (++n > limit) $fatal(1, "TEST FAILED: no settle after %0d cycles", limit);
    end
    env.run(2);
  endtask

  // Ring filled to n live branches with the back end frozen
  task fill(int n);
    freeze();
    settle();
    env.fe.stop = 0;
    env.fe.use_queue = 1;
    env.fe.p_valid = 100;
    for (int k = env.model.live_count(); k < n; k++) env.fe.block_q.push_back(random_ind());
    settle(400 + 4 * n);
    env.fe.stop = 1;
    env.sb.check(env.model.live_count() == n, "ring not filled", $sformatf("%0d of %0d", env.model.live_count(), n));
  endtask

  // Planned actions take effect in the cycle after the next step.
  task act();
    env.step();
    env.step();
  endtask

  task empty_ring();
    env.be.force_flush = 1;
    act();
    settle();
  endtask

  // RANDOM TRAFFIC
  task random_mix(int n, bit recovery);
    env.fe.p_valid = $urandom_range(50, 100);
    env.fe.p_ind = $urandom_range(20, 90);
    env.fe.new_hot_pool($urandom_range(2, 40));
    env.be.target_pool = $urandom_range(1, 4);
    env.be.p_btb_right = $urandom_range(0, 90);
    env.be.res_delay_max = $urandom_range(2, 40);
    env.be.cmt_delay_max = env.be.res_delay_max + $urandom_range(0, 30);
    env.be.p_commit = $urandom_range(50, 100);
    env.be.p_commit2 = $urandom_range(40, 100);
    env.be.p_pause_pm = $urandom_range(0, 12);
    if ($urandom_range(0, 2) == 0) env.be.cmt_delay_max = $urandom_range(60, 150);
    env.be.p_sqa_pm = recovery ? $urandom_range(20, 80) : $urandom_range(0, 15);
    env.be.p_sqall_pm = recovery ? $urandom_range(20, 80) : $urandom_range(0, 15);
    env.be.p_flush_pm = recovery ? $urandom_range(5, 20) : $urandom_range(0, 4);
    env.apb.p_background_pm = $urandom_range(0, 40);
    env.apb.background_ctrl = $urandom_range(0, 3) == 0;
    $display("traffic: valid %0d%% indirect %0d%% hot %0d targets %0d btb %0d%% delays %0d/%0d commit %0d%% pause %0d sqa %0d sqall %0d flush %0d apb %0d ctrl %0d",
             env.fe.p_valid, env.fe.p_ind, env.fe.hot_size, env.be.target_pool, env.be.p_btb_right,
             env.be.res_delay_max, env.be.cmt_delay_max, env.be.p_commit, env.be.p_pause_pm, env.be.p_sqa_pm, env.be.p_sqall_pm,
             env.be.p_flush_pm, env.apb.p_background_pm, env.apb.background_ctrl);
    env.run(n);
    env.apb.background_ctrl = 0;
    if (env.model.enable == 0) env.apb_write(ITP_CTRL, 1);
  endtask

  // DIRECTED TESTS
  // A dispatch loop of indirect branches in back-to-back blocks; the
  // scoreboard compares every table write with the model.
  task back_to_back();
    pn_itp_block loop_q[$];
    int handlers = 6;
    env.be.quiet();
    env.be.cmt_delay_min = 10;
    env.be.cmt_delay_max = 40;
    env.fe.p_valid = 100;
    for (int k = 0; k < handlers; k++) loop_q.push_back(random_ind());
    for (int k = 0; k < handlers; k++) loop_q[k].actual = loop_q[(k + 1) % handlers].addr[38:1];
    repeat (500) foreach (loop_q[k]) env.fe.push(pn_itp_block::make(loop_q[k].addr, 1, loop_q[k].offset, loop_q[k].actual));
    env.run(300);
    env.clear_stats();
    settle(20000);
    $display("dispatch loop after warm-up: %0d of %0d commits answered with their target", env.model.n_correct,
             env.model.n_commits);
    env.sb.require("answer_tagged", 100);
    env.sb.check(env.sb.n_write > 1000, "too few update cycles compared", $sformatf("%0d", env.sb.n_write));
    env.sb.check(env.model.check_writes, "table writes not compared");
  endtask

  task ring_full_flush();
    // Full ring, blocks held back, flush without commits
    fill(cfg.ring);
    env.fe.stop = 0;
    env.fe.use_queue = 1;
    repeat (8) env.fe.block_q.push_back(random_ind());
    env.run(6);
    env.be.force_flush = 1;
    act();
    settle();

    // Full ring, flush with two commits
    fill(cfg.ring);
    mature();
    env.be.force_res.push_back('{env.be.live_q[0].tag, env.be.live_q[0].actual, 0});
    env.be.force_res.push_back('{env.be.live_q[1].tag, env.be.live_q[1].actual, 0});
    act();
    env.fe.stop = 0;
    repeat (4) env.fe.block_q.push_back(random_ind());
    env.run(3);
    env.be.force_flush = 1;
    env.be.force_ncmt = 2;
    act();
    settle();
    env.sb.require("flush_ring_full", 2);
    env.sb.require("flush_with_commits");
    env.sb.require("lookup_after_flush");
    thaw();
    env.run(2000);
  endtask

  // Redirect of the youngest with the ring at RING - 1 and a block in P1,
  // then at RING, then of the second youngest at RING.
  task ring_full_redirect();
    pn_itp_block x;
    pn_itp_block y;
    pn_itp_block z;
    fill(cfg.ring - 1);
    x = random_ind();
    env.fe.force_q.push_back(x);
    env.step();
    y = random_ind();
    env.be.force_res.push_back('{env.be.live_q[$].tag, {6'($urandom), $urandom}, 1});
    env.fe.force_q.push_back(y);
    env.step();
    env.sb.check(x.accept_cycle >= 0, "block not accepted at RING - 1 live", x.image());
    env.step();
    env.sb.check(y.accept_cycle >= 0, "corrected block not accepted in the redirect cycle", y.image());
    env.sb.require("event_kills_indirect_p1");
    env.sb.require("corrected_block_by_redirect_term");
    settle();
    env.sb.check(env.model.live_count() == cfg.ring, "ring not full after the corrected block");

    // Youngest of a full ring: a ring-full wait, not a bubble
    z = random_ind();
    env.be.force_res.push_back('{env.be.live_q[$].tag, {6'($urandom), $urandom}, 1});
    env.fe.force_q.push_back(z);
    act();
    env.sb.check(z.accept_cycle < 0, "corrected block accepted with a full ring", z.image());
    env.sb.require("ring_full_youngest_redirect_waits");
    env.run(3);
    z = random_ind();
    env.be.force_sqa_tag = env.be.live_q[$].tag;
    env.fe.force_q.push_back(z);
    act();
    env.sb.check(z.accept_cycle < 0, "corrected block accepted after a squash-after of the youngest of a full ring");
    env.sb.require("ring_full_youngest_redirect_waits", 2);
    env.run(3);
    empty_ring();

    // Second youngest of a full ring
    fill(cfg.ring);
    z = random_ind();
    env.be.force_res.push_back('{env.be.live_q[cfg.ring-2].tag, {6'($urandom), $urandom}, 1});
    env.fe.force_q.push_back(z);
    act();
    env.sb.check(z.accept_cycle >= 0, "corrected block not accepted after a redirect of age RING - 2", z.image());
    env.sb.require("corrected_block_by_redirect_term", 2);
    settle();
    empty_ring();

    // Youngest of a full ring with a commit in its cycle
    fill(cfg.ring);
    mature();
    env.be.force_res.push_back('{env.be.live_q[0].tag, env.be.live_q[0].actual, 0});
    act();
    z = random_ind();
    env.be.force_res.push_back('{env.be.live_q[$].tag, {6'($urandom), $urandom}, 1});
    env.be.force_ncmt = 1;
    env.fe.force_q.push_back(z);
    act();
    env.sb.check(z.accept_cycle >= 0, "corrected block not accepted after a full-ring redirect with a commit", z.image());
    env.sb.require("full_ring_winner_with_commits");
    settle();
    thaw();
    env.run(2000);
  endtask

  task dual_redirect();
    int n = cfg.ring < 8 ? cfg.ring : 8;
    for (int round = 0; round < 4; round++) begin
      int older = n / 2 - 1;
      int younger = n - 1;
      int first = round % 2 ? younger : older;
      int second = round % 2 ? older : younger;
      pn_itp_block corrected = random_ind();
      freeze();
      empty_ring();
      fill(n);
      env.be.force_res.push_back('{env.be.live_q[first].tag, {6'($urandom), $urandom}, 1});
      env.be.force_res.push_back('{env.be.live_q[second].tag, {6'($urandom), $urandom}, 1});
      env.fe.force_q.push_back(corrected);
      act();
      settle();
      env.sb.check(env.model.live_count() == older + 1 + (corrected.accept_cycle >= 0), "survivors of two redirects",
                   $sformatf("%0d live, expected %0d", env.model.live_count(), older + 1));
    end
    env.sb.require("two_redirects_older_port0", 2);
    env.sb.require("two_redirects_older_port1", 2);
    thaw();
    env.run(2000);
  endtask

  // A redirect and the commit of one branch in one cycle, a flush, then lookups
  task redirect_commit_flush();
    for (int round = 0; round < 4; round++) begin
      int age = round % 2;
      freeze();
      empty_ring();
      fill(4 < cfg.ring ? 4 : cfg.ring);
      mature();
      if (age == 1) begin
        env.be.force_res.push_back('{env.be.live_q[0].tag, env.be.live_q[0].actual, 0});
        act();
      end
      env.be.force_res.push_back('{env.be.live_q[age].tag, {6'($urandom), $urandom}, 1});
      env.be.force_ncmt = age + 1;
      env.fe.force_q.push_back(random_ind());
      act();
      env.be.force_flush = 1;
      repeat (6) env.fe.force_q.push_back(random_ind());
      act();
      settle();
    end
    env.sb.require("redirect_of_committing_branch", 4);
    env.sb.require("lookup_after_flush", 4);
    env.sb.require("flush_kills_request", 4);
    thaw();
    env.run(2000);
  endtask

  task squash_all();
    // Nothing live, with and without a block in P1
    freeze();
    settle();
    empty_ring();
    env.be.force_sqall = 1;
    env.fe.force_q.push_back(random_ind());
    act();
    empty_ring();
    env.fe.force_q.push_back(random_ind());
    env.step();
    env.be.force_sqall = 1;
    env.fe.force_q.push_back(random_ind());
    act();
    settle();
    env.sb.require("squash_all_nothing_live", 2);

    // With one and two commits in its cycle
    for (int n = 1; n <= 2; n++) begin
      fill(4 < cfg.ring ? 4 : cfg.ring);
      mature();
      env.be.force_res.push_back('{env.be.live_q[0].tag, env.be.live_q[0].actual, 0});
      env.be.force_res.push_back('{env.be.live_q[1].tag, env.be.live_q[1].actual, 0});
      act();
      env.be.force_sqall = 1;
      env.be.force_ncmt = n;
      env.fe.force_q.push_back(random_ind());
      act();
      settle();
      env.sb.check(env.model.live_count() == 1, "live after squash-all", $sformatf("%0d", env.model.live_count()));
      empty_ring();
    end
    env.sb.require("squash_all_with_1_commits");
    env.sb.require("squash_all_with_2_commits");

    // With a redirect of the youngest committing branch
    fill(4 < cfg.ring ? 4 : cfg.ring);
    mature();
    env.be.force_res.push_back('{env.be.live_q[0].tag, env.be.live_q[0].actual, 0});
    act();
    env.be.force_res.push_back('{env.be.live_q[1].tag, {6'($urandom), $urandom}, 1});
    env.be.force_sqall = 1;
    env.be.force_ncmt = 2;
    env.fe.force_q.push_back(random_ind());
    act();
    settle();
    env.sb.require("squash_all_loses_to_redirect_of_committing");
    thaw();
    env.be.p_sqall_pm = 60;
    env.run(3000);
  endtask

  task redirect_p1();
    env.fe.p_valid = 100;
    env.fe.p_ind = 100;
    env.be.target_pool = 3;
    env.be.p_btb_right = 20;
    env.be.p_flush_pm = 0;
    env.run(6000);
    env.sb.require("event_kills_indirect_p1", 20);
    env.sb.require("corrected_block_after_redirect", 20);
  endtask

  // The lookup of a block accepted in the cycle its entry is updated
  task lookup_update();
    freeze();
    settle();
    empty_ring();
    for (int round = 0; round < 8; round++) begin
      pn_itp_block x = random_ind();
      pn_itp_block again;
      env.fe.force_q.push_back(x);
      settle();
      mature();
      env.be.force_res.push_back('{x.tag, x.actual, 0});
      env.be.force_ncmt = 1;
      again = pn_itp_block::make(x.addr, 1, x.offset, x.actual);
      env.fe.force_q.push_back(null);
      env.fe.force_q.push_back(null);
      env.fe.force_q.push_back(again);
      env.run(6);
      env.sb.check(again.accept_cycle >= 0 && again.hit && again.target == x.actual,
                   "lookup in the cycle of the update does not see it", again.image());
      settle();
      mature();
      env.be.force_res.push_back('{again.tag, again.actual, 0});
      env.be.force_ncmt = 1;
      act();
      settle();
    end
    env.sb.require("lookup_sees_apply_t0", 8);
    thaw();
    env.fe.new_hot_pool(2);
    env.be.target_pool = 2;
    env.run(3000);
  endtask

  // A learned loop sets u bits. Then, with nothing in flight, a branch is
  // chosen whose entries at the present history all have u = 1 and do not
  // hit, so its miss clears them instead of allocating.
  task alloc_u_full();
    pn_itp_block lead_a = random_ind();
    pn_itp_block lead_b = random_ind();
    pn_itp_block x = random_ind();
    bit [37:0] after_a = {6'($urandom), $urandom};
    bit [37:0] after_b = {6'($urandom), $urandom};
    int placed = 0;
    env.be.quiet();
    env.fe.p_valid = 100;
    for (int round = 0; round < 20 && placed < 3; round++) begin
      for (int k = 0; k < 300; k++) begin
        env.fe.push(pn_itp_block::make(lead_a.addr, 1, lead_a.offset, lead_a.actual));
        env.fe.push(pn_itp_block::make(x.addr, 1, x.offset, after_a));
        env.fe.push(pn_itp_block::make(lead_b.addr, 1, lead_b.offset, lead_b.actual));
        env.fe.push(pn_itp_block::make(x.addr, 1, x.offset, after_b));
        if (k % 4 == 0) env.fe.push(random_ind());
      end
      settle(40000);
      freeze();
      settle();
      while (env.model.pending_updates() > 0) env.step();
      for (int tries = 0; tries < 5000; tries++) begin
        pn_itp_block y = random_ind();
        if (!on_useful_entries(y)) continue;
        env.fe.force_q.push_back(y);
        settle();
        mature();
        env.be.force_res.push_back('{y.tag, y.actual, 0});
        env.be.force_ncmt = 1;
        act();
        settle();
        placed++;
        break;
      end
      thaw();
      env.fe.use_queue = 1;
      env.be.quiet();
    end
    env.sb.require("alloc_all_u_set");
    env.sb.require("alloc_all_u_set_every_table");
    env.sb.require("allocate_one_of_two");
    env.sb.require("allocate_two");
  endtask

  // Whether a block looked up now would miss every tagged table on u = 1
  function bit on_useful_entries(pn_itp_block y);
    pn_itp_look l = env.model.lookup(y.addr, 1, y.offset, env.model.sph, -1);
    if (l.prov > 0) return 0;
    for (int k = 1; k <= cfg.nt; k++) if (!env.model.ubit[k][l.idx[k]]) return 0;
    return 1;
  endfunction

  // A branch whose target follows the branch before it, so the tagged
  // tables learn it, then the rule changes twice.
  task ctr_u_limits();
    pn_itp_block lead_a = random_ind();
    pn_itp_block lead_b = random_ind();
    pn_itp_block x = random_ind();
    bit [37:0] after_a = {6'($urandom), $urandom};
    bit [37:0] after_b = {6'($urandom), $urandom};
    env.be.quiet();
    env.fe.p_valid = 100;
    for (int phase = 0; phase < 3; phase++) begin
      for (int k = 0; k < 1500; k++) begin
        bit [37:0] xa = phase == 1 ? after_b : after_a;
        bit [37:0] xb = phase == 0 ? after_b : after_a;
        env.fe.push(pn_itp_block::make(lead_a.addr, 1, lead_a.offset, lead_a.actual));
        env.fe.push(pn_itp_block::make(x.addr, 1, x.offset, xa));
        env.fe.push(pn_itp_block::make(lead_b.addr, 1, lead_b.offset, lead_b.actual));
        env.fe.push(pn_itp_block::make(x.addr, 1, x.offset, xb));
      end
      settle(40000);
    end

    // Random order and targets, then a small random pool
    for (int k = 0; k < 3000; k++) begin
      pn_itp_block lead = $urandom_range(0, 1) ? lead_a : lead_b;
      env.fe.push(pn_itp_block::make(lead.addr, 1, lead.offset, lead.actual));
      env.fe.push(pn_itp_block::make(x.addr, 1, x.offset, $urandom_range(0, 1) ? after_a : after_b));
    end
    settle(40000);
    env.fe.use_queue = 0;
    env.fe.new_hot_pool(6);
    env.fe.p_hot = 95;
    env.fe.p_ind = 70;
    env.be.target_pool = 2;
    env.run(8000);
    env.sb.require("ctr_saturated_up");
    env.sb.require("ctr_zero_takes_target");
    env.sb.require("t0_ctr_saturated_up");
    env.sb.require("t0_ctr_zero_takes_target");
    env.sb.require("u_set");
    env.sb.require("u_set_when_set");
    env.sb.require("u_clear");
    env.sb.require("u_clear_when_clear");
  endtask

  // Many instances of one context in flight, each updating from its own record
  task inflight_same();
    pn_itp_block x = random_ind();
    bit [37:0] other = {6'($urandom), $urandom};
    env.be.quiet();
    env.be.cmt_delay_min = 20;
    env.be.cmt_delay_max = 40;
    env.fe.p_valid = 100;
    for (int k = 0; k < 1200; k++)
      env.fe.push(pn_itp_block::make(x.addr, 1, x.offset, (k / 100) % 2 ? other : x.actual));
    settle(20000);
    env.sb.require("updates_on_one_index_back_to_back", 100);
    env.sb.require("provider_changed_since_lookup");
    env.sb.require("t0_changed_since_lookup");
  endtask

  task enable_traffic();
    env.fe.new_hot_pool(12);
    env.be.target_pool = 2;
    for (int k = 0; k < 12; k++) begin
      env.run(400 + $urandom_range(0, 300));
      void'(env.apb.add(1, ITP_CTRL, k % 2 ? 32'h1 : 32'hFFFF_FFFE));
      void'(env.apb.add(0, ITP_CTRL));
    end
    env.run(500);
    if (env.model.enable == 0) env.apb_write(ITP_CTRL, 1);
    env.sb.require("enable_changed", 10);
    env.sb.require("answer_disabled");
    env.sb.require("commit_not_trained_disabled");
  endtask

  task apb_regs();
    pn_itp_apb_op ops[$];
    bit [11:0] bad[6] = '{12'h004, 12'h024, 12'h001, 12'h00A, 12'hFFC, 12'h800};
    env.run(500);
    env.apb.p_gap = 0;
    env.read_all_registers();
    ops.push_back(pn_itp_apb_op::make(1, ITP_CTRL, 32'h0));
    ops.push_back(pn_itp_apb_op::make(0, ITP_CTRL));
    ops.push_back(pn_itp_apb_op::make(1, ITP_CTRL, 32'hFFFF_FFFF));
    ops.push_back(pn_itp_apb_op::make(0, ITP_CTRL));
    ops.push_back(pn_itp_apb_op::make(1, ITP_STATUS, 32'hFFFF_FFFF));
    ops.push_back(pn_itp_apb_op::make(1, ITP_CONFIG, 32'h0));
    ops.push_back(pn_itp_apb_op::make(0, ITP_STATUS));
    ops.push_back(pn_itp_apb_op::make(0, ITP_CONFIG));
    foreach (bad[k]) begin
      ops.push_back(pn_itp_apb_op::make(0, bad[k]));
      ops.push_back(pn_itp_apb_op::make(1, bad[k], $urandom));
    end
    for (int k = 0; k < 5; k++) begin
      ops.push_back(pn_itp_apb_op::make(0, ITP_NANS + 12'(4 * k)));
      ops.push_back(pn_itp_apb_op::make(1, ITP_NANS + 12'(4 * k), $urandom));
      ops.push_back(pn_itp_apb_op::make(0, ITP_NANS + 12'(4 * k)));
    end
    env.apb_burst(ops);
    env.apb.p_background_pm = 80;
    env.run(5000);
    env.apb.p_background_pm = 0;
    env.sb.require("apb_back_to_back", 20);
    env.sb.require("apb_bad_read", 6);
    env.sb.require("apb_bad_write", 6);
    env.sb.require("apb_read_only_write", 2);
    env.sb.require("counter_read_nonzero", 5);
    env.sb.require("counter_event_lost_to_write");
    env.sb.require("status_read_queue_busy");
  endtask

  // Reset with 10 tags live; the core keeps presenting their resolutions,
  // squash-afters and commits after the sweep.
  task reset_midtraffic();
    int want = 10 < cfg.ring ? 10 : cfg.ring - 1;
    for (int round = 0; round < 2; round++) begin
      int n = 0;
      env.be.commit_on = 0;
      env.be.events_on = 0;
      env.fe.p_ind = 80;
      while (env.model.live_count() < want || env.be.live_q.size() < want) begin
        env.step();
        if (++n > 5000) $fatal(1, "TEST FAILED: ring never reached %0d live", want);
      end
      env.be.hold_across_reset = 1;
      env.fe.stop = 1;
      env.reset_pulse(3 + round);
      env.wait_ready();
      env.be.hold_across_reset = 0;
      env.run(40);
      env.sb.check(env.be.stale_cycles > 0, "held traffic stopped before the front end resumed");
      env.fe.stop = 0;
      env.be.commit_on = 1;
      env.be.events_on = 1;
      env.run(1500);
    end
    env.sb.check(env.be.n_stale >= 40, "too little traffic held across the reset", $sformatf("%0d", env.be.n_stale));
    env.sb.require("commit_ignored", 5);
    env.sb.require("resolution_not_live", 5);
    env.sb.require("squash_after_not_live", 5);
  endtask

  // APB access and a request in the first cycle out of reset and in the
  // first cycle after the sweep
  task first_cycle();
    pn_itp_block b0 = random_ind();
    pn_itp_block b1 = random_ind();
    env.run(500);
    freeze();
    settle(2000);
    env.rst_action = 1;
    env.run(3);
    env.rst_action = 2;
    void'(env.apb.add(0, ITP_STATUS));
    void'(env.apb.add(0, ITP_NANS));
    env.fe.force_q.push_back(null);
    env.fe.force_q.push_back(b0);
    env.run(4);
    env.sb.check(b0.accept_cycle < 0, "request accepted in the clear sweep");
    while (env.cycle < env.model.ready_from - 4) env.step();
    void'(env.apb.add(0, ITP_STATUS));
    void'(env.apb.add(0, ITP_STATUS));
    env.run(3);
    env.fe.force_q.push_back(b1);
    env.run(6);
    env.sb.check(b1.accept_cycle == env.model.ready_from, "request not accepted in the first cycle after the sweep",
                 $sformatf("accepted %0d, sweep ends %0d", b1.accept_cycle, env.model.ready_from));
    env.sb.require("apb_access_first_cycle_after_reset");
    env.sb.require("request_first_cycle_after_reset");
    env.sb.require("request_first_cycle_after_sweep");
    env.sb.require("status_read_in_sweep", 2);
    env.sb.require("status_read_first_cycle_after_sweep");
    thaw();
    env.run(1000);
  endtask

  // Commits out of order or on slot 1 alone are ignored
  task commit_order();
    int slots[4] = '{1, 3, 2, 3};
    int first[4] = '{1, 0, 0, 1};
    int second[4] = '{0, 2, 0, 2};
    freeze();
    settle();
    empty_ring();
    fill(6 < cfg.ring ? 6 : cfg.ring);
    mature();
    for (int k = 0; k < env.be.live_q.size(); k += 2) begin
      env.be.force_res.push_back('{env.be.live_q[k].tag, env.be.live_q[k].actual, 0});
      if (k + 1 < env.be.live_q.size())
        env.be.force_res.push_back('{env.be.live_q[k+1].tag, env.be.live_q[k+1].actual, 0});
      act();
    end
    foreach (slots[k]) begin
      if (env.be.live_q.size() <= 2) break;
      env.be.force_cmt_valid = slots[k];
      env.be.force_cmt_tag[0] = env.be.live_q[first[k]].tag;
      env.be.force_cmt_tag[1] = env.be.live_q[second[k]].tag;
      act();
      env.run(2);
    end
    env.sb.require("commit_ignored", 2);
    env.sb.require("commit_slot1_ignored");
    thaw();
    env.run(2000);
  endtask

  // Commit bursts of two a cycle after pauses fill the update queue
  task uq_full();
    env.fe.p_valid = 100;
    env.fe.p_ind = 100;
    env.be.quiet();
    env.be.res_delay_max = 4;
    env.be.cmt_delay_min = 1;
    env.be.cmt_delay_max = 4;
    env.be.p_commit = 100;
    env.be.p_commit2 = 100;
    for (int k = 0; k < 40; k++) begin
      env.be.commit_on = 0;
      env.run($urandom_range(20, 60));
      env.be.commit_on = 1;
      env.run($urandom_range(4, 8));
      void'(env.apb.add(0, ITP_STATUS));
      env.run($urandom_range(20, 60));
    end
    env.sb.require("update_queue_high", 10);
    env.sb.require("retire_stall", 10);
    env.sb.require("status_read_queue_busy");
  endtask

  // Counter writes that meet retire stalls and commits
  task stall_counter_write();
    env.fe.p_valid = 100;
    env.fe.p_ind = 100;
    env.be.quiet();
    env.be.res_delay_max = 4;
    env.be.cmt_delay_min = 1;
    env.be.cmt_delay_max = 4;
    env.be.p_commit = 100;
    env.be.p_commit2 = 100;
    env.apb.p_gap = 0;
    for (int k = 0; k < 30; k++) begin
      env.be.commit_on = 0;
      env.run($urandom_range(20, 40));
      env.be.commit_on = 1;
      for (int n = 0; n < 8; n++) begin
        void'(env.apb.add(1, ITP_NSTALL, $urandom));
        void'(env.apb.add(1, ITP_NCMT, $urandom));
      end
      void'(env.apb.add(0, ITP_NSTALL));
      void'(env.apb.add(0, ITP_NCMT));
      env.run($urandom_range(30, 50));
    end
    env.sb.require("retire_stall", 10);
    env.sb.require("counter_event_lost_to_write", 10);
    env.sb.require("counter_read_nonzero", 10);
  endtask

  // Random front-end gaps with redirects
  task gaps_redirects();
    env.fe.p_valid = 45;
    env.fe.p_ind = 60;
    env.fe.p_corrected = 70;
    env.fe.new_hot_pool(10);
    env.be.target_pool = 2;
    env.be.p_btb_right = 30;
    env.be.p_sqa_pm = 20;
    env.be.p_sqall_pm = 20;
    env.be.p_flush_pm = 1;
    env.run(20000);
    env.sb.check(env.model.n_events >= 200, "too few recovery events", $sformatf("%0d", env.model.n_events));
    env.sb.check(env.model.n_bubbles == 0, "bubbles after redirects", $sformatf("%0d", env.model.n_bubbles));
  endtask

  // MODEL SELF TEST
  // Hash values, training steps and the winner rule, each worked out by hand.
  function void expect_int(string what, longint seen, longint want);
    env.sb.check(seen == want, what, $sformatf("seen %0h expected %0h", seen, want));
  endfunction

  function int winner_code(int kind, int keep, int port);
    return kind * 10000 + keep * 100 + port + 1;
  endfunction

  task model_selftest();
    pn_itp_cfg full = new(9, 4, 8, 5, 3);
    pn_itp_cfg reduced = new(3, 2, 3, 2, 2);
    pn_itp_model m;
    pn_itp_entry_t e;
    pn_itp_look l;
    pn_itp_update u;
    bit t0_we;
    pn_itp_entry_t t0_new;
    bit we[];
    pn_itp_entry_t wnew[];
    bit uset[];
    bit uval[];
    int kind;
    int keep;
    int port;
    bit [37:0] a = 38'h00_1234_5678;
    bit [37:0] b = 38'h00_0abc_def0;

    // PC, chunk and history shift
    expect_int("pc_of", pn_itp_cfg::pc_of(39'h7F_FFFF_FFE0, 4'hA), 38'h3F_FFFF_FFFA);
    expect_int("chunk", pn_itp_cfg::chunk(38'h12_3456_789A), 8'h92);
    expect_int("chunk of ones", pn_itp_cfg::chunk('1), 8'h3F);
    expect_int("shift", full.shift(64'h0123_4567_89AB_CDEF, 8'h5A), 64'h2345_6789_ABCD_EF5A);
    expect_int("shift small", reduced.shift(16'h1234, 8'h5A), 16'h345A);

    // Indices and tags of the PC alone
    expect_int("T0 index of 1", full.t0_index(38'h1), 1);
    expect_int("T0 index of bits 0 and 9", full.t0_index(38'h201), 0);
    expect_int("T0 index of ones", full.t0_index('1), 3);
    expect_int("T1 index of ones", full.tk_index(1, '1, 0), 8'h3F);
    expect_int("T1 tag of ones", full.tk_tag(1, '1, 0), 10'h3FF);
    expect_int("T1 tag of bit 8", full.tk_tag(1, 38'h100, 0), 1);
    expect_int("small T0 index of ones", reduced.t0_index('1), 3'b011);
    expect_int("small T1 index of 0xFF", reduced.tk_index(1, 38'hFF, 0), 3);

    // History placement
    expect_int("T1 index, c0 = 1", full.tk_index(1, 0, 64'h01), 1);
    expect_int("T1 tag, c0 = 1", full.tk_tag(1, 0, 64'h01), 1);
    expect_int("T1 index ignores c1", full.tk_index(1, 0, 64'h8000), 0);
    expect_int("T2 index, c1 = 0x80", full.tk_index(2, 0, 64'h8000), 1);
    expect_int("T2 tag, c1 = 0x80", full.tk_tag(2, 0, 64'h8000), 1);
    expect_int("T3 ignores c7", full.tk_index(3, 0, 64'h0100_0000_0000_0000), 0);
    expect_int("T4 index, c7 = 1", full.tk_index(4, 0, 64'h0100_0000_0000_0000), 8'h80);
    expect_int("T4 tag, c7 = 1", full.tk_tag(4, 0, 64'h0100_0000_0000_0000), 10'h002);
    expect_int("T2 small index, c1 = 0xFF", reduced.tk_index(2, 0, 16'hFF00), 3'b110);

    // Counter steps
    e = '{valid: 1, tag: 0, ctr: 3, target: a};
    expect_int("ctr saturates", pn_itp_model::train(e, a).ctr, 3);
    e.ctr = 1;
    expect_int("ctr counts down", pn_itp_model::train(e, b).ctr, 0);
    expect_int("target kept", pn_itp_model::train(e, b).target, a);
    e.ctr = 0;
    expect_int("target taken at 0", pn_itp_model::train(e, b).target, b);
    expect_int("ctr stays 0", pn_itp_model::train(e, b).ctr, 0);

    // Training sequence of one branch at history 0, full size
    m = new(full, env.sb);
    we = new[full.nt + 1];
    wnew = new[full.nt + 1];
    uset = new[full.nt + 1];
    uval = new[full.nt + 1];
    l = m.lookup(39'h0_0001_2340, 1, 4'h3, 0, 0);
    expect_int("PC of the block", l.pc, 38'h91A3);
    expect_int("its T0 index", l.t0_idx, 9'h1EB);
    expect_int("its T1 index", l.idx[1], 8'h32);
    expect_int("its T1 tag", l.tg[1], 10'h091);
    expect_int("empty tables: no provider", l.prov, -1);
    m.answer(l);
    u = new();
    u.look = l;
    u.target = a;
    m.apply(u, t0_we, t0_new, we, wnew, uset, uval);
    expect_int("first commit writes T0", t0_we, 1);
    expect_int("T0 written with A and ctr 0", {t0_new.valid, t0_new.ctr, t0_new.target}, {1'b1, 2'd0, a});
    expect_int("T1 allocated", wnew[1], {1'b1, 10'h091, 2'd0, a});
    expect_int("two allocations, T1 and T2", {we[1], we[2], we[3], we[4]}, 4'b1100);
    expect_int("T2 allocated with its own tag", wnew[2].tag, l.tg[2]);
    expect_int("u written 0 in T1 and T2", {uset[1], uval[1], uset[2], uval[2], uset[3]}, 5'b10100);
    m.tab[0][l.t0_idx] = t0_new;
    m.tab[1][l.idx[1]] = wnew[1];
    m.tab[2][l.idx[2]] = wnew[2];

    // T2 at ctr 0 with T1 as alternate: the alternate answers
    l = m.lookup(39'h0_0001_2340, 1, 4'h3, 0, 1);
    m.answer(l);
    expect_int("provider T2", l.prov, 2);
    expect_int("alternate T1", l.alt, 1);
    expect_int("answered by T1", {l.hit, l.target, l.confident}, {1'b1, a, 1'b0});
    u.look = l;
    u.target = b;
    m.apply(u, t0_we, t0_new, we, wnew, uset, uval);
    expect_int("T2 at 0 takes B", {wnew[2].valid, wnew[2].ctr, wnew[2].target}, {1'b1, 2'd0, b});
    expect_int("T0 untouched under a tagged provider", t0_we, 0);
    expect_int("T2 u holds when both wrong", uset[2], 0);
    expect_int("miss allocates T3 and T4", {we[1], we[3], we[4]}, 3'b011);
    expect_int("T3 entry", {wnew[3].valid, wnew[3].ctr, wnew[3].target}, {1'b1, 2'd0, b});
    m.tab[2][l.idx[2]] = wnew[2];
    m.tab[3][l.idx[3]] = wnew[3];
    m.tab[4][l.idx[4]] = wnew[4];

    // T4 at ctr 0 with T3 right: answered B, both right, no allocation past TNT
    l = m.lookup(39'h0_0001_2340, 1, 4'h3, 0, 2);
    m.answer(l);
    expect_int("provider T4", l.prov, 4);
    expect_int("alternate T3", l.alt, 3);
    u.look = l;
    m.apply(u, t0_we, t0_new, we, wnew, uset, uval);
    expect_int("T4 counts up", wnew[4].ctr, 1);
    expect_int("u holds when both right", uset[4], 0);
    expect_int("only the provider written", {t0_we, we[1], we[2], we[3], we[4]}, 5'b00001);
    m.tab[4][l.idx[4]] = wnew[4];

    // Provider right and alternate wrong sets u, then the reverse clears it
    m.tab[3][l.idx[3]].target = a;
    l = m.lookup(39'h0_0001_2340, 1, 4'h3, 0, 3);
    m.answer(l);
    expect_int("T4 at ctr 1 answers", {l.hit, l.target}, {1'b1, b});
    u.look = l;
    u.target = b;
    m.apply(u, t0_we, t0_new, we, wnew, uset, uval);
    expect_int("u set", {uset[4], uval[4]}, 2'b11);
    u.target = a;
    m.apply(u, t0_we, t0_new, we, wnew, uset, uval);
    expect_int("u cleared", {uset[4], uval[4]}, 2'b10);
    expect_int("T4 counts down", {wnew[4].ctr, wnew[4].target}, {2'd0, b});
    expect_int("no allocation past TNT", {we[1], we[2], we[3]}, 3'b000);

    // Disabled answers: no hit, zero target and chunk, record kept
    m.enable = 0;
    m.answer(l);
    expect_int("disabled answer", {l.hit, l.target, l.confident, l.chunk}, '0);
    expect_int("record keeps the provider when disabled", l.prov, 4);
    m.enable = 1;

    // Strong answer at ctr 3 and the chunk of its target
    m.tab[4][l.idx[4]].ctr = 3;
    l = m.lookup(39'h0_0001_2340, 1, 4'h3, 0, 4);
    m.answer(l);
    expect_int("strong at ctr 3", {l.hit, l.confident, l.chunk}, {1'b1, 1'b1, pn_itp_cfg::chunk(b)});

    // u bits of another branch with no provider
    l = m.lookup(39'h0_0000_0000, 1, 4'h0, 0, 5);
    expect_int("zero PC, no provider", l.prov, -1);
    m.answer(l);
    u.look = l;
    for (int k = 1; k <= 4; k++) m.ubit[k][l.idx[k]] = 1;
    m.apply(u, t0_we, t0_new, we, wnew, uset, uval);
    expect_int("no allocation with every longer u set", {we[1], we[2], we[3], we[4]}, 4'b0000);
    expect_int("every longer u bit cleared", {uset[1], uval[1], uset[2], uval[2], uset[3], uval[3], uset[4], uval[4]},
               8'b10101010);
    m.ubit[2][l.idx[2]] = 0;
    m.ubit[4][l.idx[4]] = 0;
    m.apply(u, t0_we, t0_new, we, wnew, uset, uval);
    expect_int("allocation skips the useful tables", {we[1], we[2], we[3], we[4]}, 4'b0101);
    m.ubit[2][l.idx[2]] = 1;
    m.apply(u, t0_we, t0_new, we, wnew, uset, uval);
    expect_int("one table with u = 0", {we[1], we[2], we[3], we[4]}, 4'b0001);

    // Winner rule
    pn_itp_model::pick_winner(3, 1, -1, 0, 0, 0, kind, keep, port);
    expect_int("two redirects, older on port 1", winner_code(kind, keep, port), winner_code(1, 2, 1));
    pn_itp_model::pick_winner(1, 3, -1, 0, 0, 0, kind, keep, port);
    expect_int("two redirects, older on port 0", winner_code(kind, keep, port), winner_code(1, 2, 0));
    pn_itp_model::pick_winner(2, -1, 2, 0, 0, 0, kind, keep, port);
    expect_int("redirect and squash-after of one tag", winner_code(kind, keep, 0), winner_code(1, 3, 0));
    pn_itp_model::pick_winner(4, -1, 1, 0, 0, 0, kind, keep, port);
    expect_int("older squash-after wins", winner_code(kind, keep, 0), winner_code(2, 2, 0));
    pn_itp_model::pick_winner(-1, 0, -1, 1, 1, 0, kind, keep, port);
    expect_int("squash-all and redirect of the committing branch", winner_code(kind, keep, 0), winner_code(1, 1, 0));
    pn_itp_model::pick_winner(-1, 1, -1, 1, 1, 0, kind, keep, port);
    expect_int("squash-all beats a younger redirect", winner_code(kind, keep, 0), winner_code(3, 1, 0));
    pn_itp_model::pick_winner(-1, -1, -1, 1, 0, 0, kind, keep, port);
    expect_int("squash-all alone", winner_code(kind, keep, 0), winner_code(3, 0, 0));
    pn_itp_model::pick_winner(0, 1, 0, 1, 0, 1, kind, keep, port);
    expect_int("flush drops every event", kind, 0);

    // Configuration word and sweep length
    expect_int("CONFIG at the delivered size", full.config_word(), 32'h0003_5489);
    expect_int("sweep at the delivered size", full.sweep_cycles, 128);
    expect_int("sweep at the small size", reduced.sweep_cycles, 8);

    env.sb.report();
    if (env.sb.errors == 0 && env.sb.checks >= 60) $display("TEST PASSED: %0d model checks", env.sb.checks);
    else $fatal(1, "TEST FAILED: %0d errors in %0d checks", env.sb.errors, env.sb.checks);
    $finish;
  endtask
endclass
