// RANDOM TRAFFIC KNOBS
class pn_traffic_knobs;
  rand int p_valid;
  rand int p_misp;
  rand int delay_max;
  rand int p_sqa_pm;
  rand int p_flush_pm;
  rand int p_commit;
  rand int hot_size;
  rand int two_slot_weight;
  rand int apb_pm;

  constraint ranges_c {
    p_valid inside {[50 : 100]};
    p_misp inside {[0 : 30]};
    delay_max inside {[2 : 60]};
    p_sqa_pm inside {[0 : 40]};
    p_flush_pm inside {[0 : 8]};
    p_commit inside {[40 : 100]};
    hot_size inside {[1 : 64]};
    two_slot_weight inside {[0 : 80]};
    apb_pm inside {[0 : 60]};
  }

  constraint recovery_budget_c {p_misp + p_sqa_pm / 10 <= 32;}

  function void apply(pn_env env);
    env.fetch.p_valid = p_valid;
    env.fetch.new_hot_pool(hot_size);
    env.fetch.slot_weight = '{15, 85 - two_slot_weight, two_slot_weight};
    env.backend.p_misp = p_misp;
    env.backend.delay_max = delay_max;
    env.backend.p_sqa_pm = p_sqa_pm;
    env.backend.p_flush_pm = p_flush_pm;
    env.backend.p_commit = p_commit;
    env.apb.p_background_pm = apb_pm;
    $display("traffic: valid %0d%% misp %0d%% delay 1..%0d sqa %0d/1000 flush %0d/1000 commit %0d%% hot %0d two-slot %0d apb %0d/1000",
             p_valid, p_misp, delay_max, p_sqa_pm, p_flush_pm, p_commit, hot_size, two_slot_weight, apb_pm);
  endfunction
endclass

// TESTS
class pn_tests;
  pn_env   env;
  pn_cfg   cfg;

  function new(pn_env env);
    this.env = env;
    cfg = env.cfg;
  endfunction

  task run(string name);
    // These tests place every block themselves from the first cycle after the sweep.
    if (name inside {"reset_held_commit", "reset_held_commit2"}) begin
      env.fetch.stop = 1;
      freeze();
    end
    env.start();
    case (name)
      "smoke": smoke();
      "random_mix": random_mix(20000);
      "random_recovery": random_recovery();
      "random_start": random_mix(8000);
      "slot0_taken": slot0_taken();
      "y_zero": y_zero();
      "neg_min": neg_min();
      "theta_edge": theta_edge();
      "saturate": saturate();
      "same_weight": same_weight();
      "dual_misp": dual_misp();
      "res_consecutive": res_consecutive();
      "res_commit": res_commit();
      "redirect_flush": redirect_flush();
      "redirect_noreq": redirect_noreq();
      "ring_full_redirect": ring_full_redirect();
      "ring_full_flush": ring_full_flush();
      "flush_commit2": flush_commit2();
      "redirect_train_row": redirect_train_row();
      "squash_after": squash_after();
      "uq_full": uq_full();
      "ctrl_midtraffic": ctrl_midtraffic();
      "reset_midtraffic": reset_midtraffic();
      "apb_regs": apb_regs();
      "one_block_loop": one_block_loop();
      "stale_events": stale_events();
      "reset_held_commit": reset_held_commit(0);
      "reset_held_commit2": reset_held_commit(1);
      "status_sweep_end": status_sweep_end();
      "sqa_commit": sqa_commit();
      "reset_held_events": reset_held_events();
      "flush_held_commit": flush_held_commit();
      "model_selftest": model_selftest();
      default: $fatal(1, "TEST FAILED: unknown test %s", name);
    endcase
    env.finish();
  endtask

  // COMMON STEPS
  function void freeze();
    env.backend.resolve_on = 0;
    env.backend.commit_on = 0;
    env.backend.sqa_on = 0;
    env.backend.flush_on = 0;
  endfunction

  function void thaw();
    env.backend.resolve_on = 1;
    env.backend.commit_on = 1;
  endfunction

  function void one_address(int slots);
    env.fetch.new_hot_pool(1);
    env.fetch.p_hot = 100;
    env.fetch.slot_weight = '{slots == 0, slots == 1, slots == 2};
  endfunction

  // Patterned one-address blocks
  function void pattern_blocks(int n, bit [38:0] addr, bit [63:0] pattern, int period);
    env.fetch.use_queue = 1;
    for (int k = 0; k < n; k++) begin
      pn_block b = new();
      b.addr = addr;
      b.slot_valid = 2'b01;
      b.offset[0] = 4'd3;
      b.offset[1] = 4'd0;
      b.outcome_set = 1;
      b.outcome[0] = pattern[k%period];
      env.fetch.block_q.push_back(b);
    end
  endfunction

  task until_live(int n, int limit = 2000);
    int k = 0;
    while (env.backend.live_q.size() < n) begin
      env.step();
      if (++k > limit) $fatal(1, "TEST FAILED: ring never held %0d branches", n);
    end
  endtask

  task until_ring_full();
    int k = 0;
    env.fetch.p_valid = 100;
    while (!(env.model.live_count() >= cfg.ring - 1 && !env.vif.req_ready)) begin
      env.step();
      if (++k > 4 * cfg.ring + 100) $fatal(1, "TEST FAILED: ring never filled");
    end
    env.run(3);
  endtask

  // RANDOM
  task smoke();
    env.backend.p_misp = 5;
    env.run(3000);
  endtask

  task random_mix(int n);
    pn_traffic_knobs knobs = new();
    for (int k = 0; k < 4; k++) begin
      if (!knobs.randomize()) $fatal(1, "TEST FAILED: traffic knobs do not solve");
      knobs.apply(env);
      env.run(n / 4);
    end
  endtask

  task random_recovery();
    env.backend.p_misp = 30;
    env.backend.p_sqa_pm = 40;
    env.backend.p_flush_pm = 8;
    env.backend.delay_max = 60;
    env.apb.p_background_pm = 30;
    env.run(20000);
    env.sb.require("redirect_mispredict", 100);
    env.sb.require("redirect_squash_after", 20);
  endtask

  // DIRECTED
  // Blocks whose slot 0 always falls through or always jumps are mixed into
  // random traffic so that both cases train.
  task slot0_taken();
    bit [38:0] biased[8];
    foreach (biased[k]) biased[k] = {$urandom, $urandom} & 39'h7f_ffff_ffff;
    env.fetch.slot_weight = '{0, 1, 3};
    env.backend.p_taken = 50;
    env.fetch.use_queue = 1;
    for (int chunk = 0; chunk < 24; chunk++) begin
      for (int n = 0; n < 600; n++) begin
        pn_block b = env.fetch.random_block();
        int pick = $urandom_range(0, 3);
        if (pick < 2) begin
          b.addr = biased[$urandom_range(0, 3) + 4 * pick];
          b.slot_valid = 2'b11;
          b.offset[0] = 4'd5;
          b.offset[1] = 4'd11;
          b.outcome_set = 1;
          b.outcome = {1'($urandom), pick == 1};
        end
        env.fetch.block_q.push_back(b);
      end
      env.run(500);
      env.fetch.block_q.delete();
      if (chunk >= 7 && env.sb.count("slot0_taken_slot1_dropped") >= 40 && env.sb.count("block_two_answered") >= 40)
        break;
    end
    env.sb.require("slot0_taken_slot1_dropped", 20);
    env.sb.require("block_two_answered", 20);
  endtask

  task y_zero();
    env.run(300);
    env.sb.require("y_zero_taken");
    env.apb_write(REG_CTRL, 0);
    env.run(300);
    env.apb_write(REG_CTRL, 1);
    env.run(300);
    env.sb.require("predict_disabled", 20);
  endtask

  // Alternating outcomes drive the odd banks to -128 at one row.
  task neg_min();
    env.apb_write(REG_THETA, 32'h1fff);
    one_address(1);
    pattern_blocks(1500, env.fetch.hot_pool[0], 64'h5555_5555_5555_5555, 64);
    env.backend.p_misp = 0;
    env.run(4000);
    env.sb.require("saturate_at_min");
    env.sb.require("neg_of_min_weight", 20);
  endtask

  task saturate();
    env.apb_write(REG_THETA, 32'h1fff);
    pattern_blocks(700, 39'h12_3456_7800, 64'hffff_ffff_ffff_ffff, 64);
    pattern_blocks(700, 39'h12_3456_7800, 64'h0, 64);
    pattern_blocks(300, 39'h12_3456_7800, 64'h0f0f_0f0f_0f0f_0f0f, 64);
    env.run(6000);
    env.sb.require("saturate_at_max", 20);
    env.sb.require("saturate_at_min", 20);
    env.sb.require("max_weight_added", 20);
  endtask

  task same_weight();
    env.apb_write(REG_THETA, 32'h1fff);
    pattern_blocks(2000, 39'h00_0abc_de00, 64'h3cf0_a5c3_9e61_b7d4, 64);
    env.backend.p_commit = 100;
    env.backend.p_commit2 = 100;
    env.backend.delay_max = 4;
    env.run(6000);
    env.sb.require("same_weight_back_to_back", 20);
    env.sb.require("same_weight_back_to_back_opposite", 20);
    env.sb.require("two_ops_one_weight_one_cycle");
  endtask

  // THETA edge of training
  task theta_edge();
    env.backend.p_misp = 0;
    env.backend.commit_on = 0;
    env.backend.sqa_on = 0;
    env.backend.flush_on = 0;
    env.fetch.p_valid = 40;
    env.run(2000);
    env.backend.commit_on = 1;
    env.run(3000);
    env.backend.commit_on = 0;
    for (int k = 0; k < 80; k++) begin
      int v;
      int guard = 0;
      while (env.backend.live_q.size() == 0 || !env.backend.live_q[0].resolved) begin
        env.step();
        if (++guard > 500) $fatal(1, "TEST FAILED: no resolved branch at the head");
      end
      v = env.backend.live_q[0].y < 0 ? -env.backend.live_q[0].y : env.backend.live_q[0].y;
      if (v == 0) v = 1;
      if (k % 4 >= 2) begin
        // The write lands in the access cycle of the commit and must govern it.
        env.apb_write(REG_THETA, k % 2 ? v : v - 1);
        void'(env.apb.add(1, REG_THETA, k % 2 ? v - 1 : v));
        env.step();
        env.backend.force_commit = 1;
        env.step();
        env.step();
        env.step();
        if (env.backend.last_commit_cycle == env.cycle - 1) continue;
      end else env.apb_write(REG_THETA, k % 2 ? v - 1 : v);
      while (1) begin
        env.backend.force_commit = 1;
        env.step();
        env.step();
        if (env.backend.last_commit_cycle == env.cycle - 1) break;
      end
    end
    env.sb.require("train_y_equals_theta", 20);
    env.sb.require("no_train_y_theta_plus_one", 10);
    env.sb.require("commit_in_theta_write_cycle", 10);
  endtask

  // Two mispredictions in one cycle
  task dual_misp();
    env.backend.p_misp = 3;
    env.backend.sqa_on = 0;
    env.backend.flush_on = 0;
    for (int k = 0; k < 400; k++) begin
      int a;
      int b;
      env.run($urandom_range(5, 40));
      a = env.backend.pick_unresolved(env.cycle + 1, 0, 30);
      b = env.backend.pick_unresolved(env.cycle + 1, 0, 30);
      if (a < 0 || b < 0 || a == b) continue;
      env.backend.force_res.push_back('{env.backend.live_q[a].tag, !env.backend.live_q[a].d});
      env.backend.force_res.push_back('{env.backend.live_q[b].tag, !env.backend.live_q[b].d});
      env.step();
      if (env.sb.count("dual_misp_wrapped_port0") >= 2 && env.sb.count("dual_misp_wrapped_port1") >= 2 &&
          env.sb.count("dual_misp_older_port0") >= 8 && env.sb.count("dual_misp_older_port1") >= 8)
        break;
    end
    env.sb.require("dual_misp_older_port0", 5);
    env.sb.require("dual_misp_older_port1", 5);
    env.sb.require("dual_misp_wrapped_port0");
    env.sb.require("dual_misp_wrapped_port1");
  endtask

  task res_consecutive();
    env.backend.p_misp = 2;
    env.backend.sqa_on = 0;
    env.backend.flush_on = 0;
    // Training stalls slow the back end, so the loop runs until the case count is reached.
    for (int k = 0; k < 600 && env.sb.count("misp_older_after_younger") < 10; k++) begin
      int a;
      int b;
      env.run($urandom_range(10, 40));
      b = env.backend.pick_unresolved(env.cycle + 1, 6, 30);
      if (b < 0) continue;
      a = env.backend.pick_unresolved(env.cycle + 1, 0, b - 1);
      if (a < 0) continue;
      begin
        int tag_a = env.backend.live_q[a].tag;
        bit d_a = env.backend.live_q[a].d;
        env.backend.force_res.push_back('{env.backend.live_q[b].tag, !env.backend.live_q[b].d});
        env.step();
        if (env.backend.index_of(tag_a) < 0) continue;
        env.backend.force_res.push_back('{tag_a, $urandom_range(0, 1) ? !d_a : d_a});
        env.step();
      end
    end
    env.sb.require("misp_older_after_younger", 10);
  endtask

  task res_commit();
    env.backend.sqa_on = 0;
    env.backend.flush_on = 0;
    for (int k = 0; k < 2000 && (k < 200 || env.sb.count("resolve_commit_same_cycle") < 20 ||
                                 env.sb.count("resolve_commit_same_cycle_misp") < 20); k++) begin
      env.backend.commit_on = 0;
      env.backend.resolve_on = 0;
      until_live(3);
      while (env.backend.live_q[0].resp_cycle >= env.cycle) env.step();
      if (!env.backend.live_q[0].resolved) begin
        pn_branch h = env.backend.live_q[0];
        env.backend.force_res.push_back('{h.tag, (k % 2) ? !h.d : h.d});
        env.backend.force_commit = 1;
        if (k % 4 == 0 && env.backend.live_q[1].resolved && k % 2 == 0) env.backend.force_commit = 2;
        env.step();
      end
      thaw();
      env.run($urandom_range(2, 20));
    end
    env.sb.require("resolve_commit_same_cycle", 20);
    env.sb.require("resolve_commit_same_cycle_misp", 20);
  endtask

  task redirect_flush();
    env.backend.sqa_on = 0;
    env.backend.flush_on = 0;
    for (int k = 0; k < 60; k++) begin
      int a;
      env.run($urandom_range(10, 60));
      a = env.backend.pick_unresolved(env.cycle + 1, 0, 20);
      if (a < 0) continue;
      env.backend.force_res.push_back('{env.backend.live_q[a].tag, !env.backend.live_q[a].d});
      if (k % 3 == 0) begin
        env.backend.force_sqa_valid = 1;
        env.backend.force_sqa_tag = env.backend.live_q[0].tag;
      end
      env.backend.force_flush = 1;
      env.step();
    end
    env.sb.require("flush_with_redirect", 40);
    env.sb.require("flush_kills_p1", 20);
  endtask

  task redirect_noreq();
    env.backend.sqa_on = 0;
    env.backend.flush_on = 0;
    for (int k = 0; k < 80; k++) begin
      int a;
      pn_block z;
      env.fetch.p_corrected = 90;
      env.run($urandom_range(10, 50));
      a = env.backend.pick_unresolved(env.cycle + 1, 0, 20);
      if (a < 0) continue;
      env.backend.force_res.push_back('{env.backend.live_q[a].tag, !env.backend.live_q[a].d});
      env.fetch.p_corrected = 0;
      env.fetch.cur = null;
      if (k % 2 == 0) begin
        z = new();
        z.addr = {$urandom, $urandom};
        z.slot_valid = 0;
        env.fetch.force_q.push_back(null);
        env.fetch.force_q.push_back(z);
      end
      env.step();
    end
    env.fetch.p_corrected = 90;
    env.sb.require("redirect_no_request", 40);
    env.sb.require("zero_slot_after_redirect_no_request", 20);
    env.sb.require("sr_checked_after_recovery", 20);
  endtask

  task ring_full_redirect();
    env.fetch.p_corrected = 100;
    for (int k = 0; k < 16; k++) begin
      int a;
      freeze();
      env.backend.resolve_on = 1;
      env.backend.delay_min = 200;
      env.backend.delay_max = 400;
      until_ring_full();
      case (k % 4)
        0: a = env.backend.pick_unresolved(env.cycle + 1, cfg.ring - 3, cfg.ring - 3);
        1: a = env.backend.pick_unresolved(env.cycle + 1, cfg.ring - 2, cfg.ring - 1);
        default: a = env.backend.pick_unresolved(env.cycle + 1, 0, cfg.ring - 3);
      endcase
      if (a >= 0) begin
        env.backend.force_res.push_back('{env.backend.live_q[a].tag, !env.backend.live_q[a].d});
        env.step();
      end
      env.backend.delay_min = 1;
      env.backend.delay_max = 24;
      foreach (env.backend.live_q[i]) env.backend.live_q[i].due = env.cycle + $urandom_range(1, 20);
      thaw();
      env.run(150);
    end
    env.sb.require("redirect_ring_full", 8);
    env.sb.require("redirect_ring_full_accepted", 5);
    env.sb.require("redirect_ring_full_age_limit", 2);
    env.sb.require("redirect_ring_full_age_over", 2);
  endtask

  task ring_full_flush();
    env.fetch.p_valid_on_flush = 100;
    for (int k = 0; k < 8; k++) begin
      freeze();
      until_ring_full();
      env.backend.force_flush = 1;
      env.step();
      thaw();
      env.run(100);
    end
    env.sb.require("flush_ring_full", 8);
  endtask

  task flush_commit2();
    env.backend.p_misp = 0;
    env.backend.sqa_on = 0;
    env.backend.flush_on = 0;
    env.fetch.p_valid = 100;
    env.fetch.p_valid_on_flush = 0;
    for (int k = 0; k < 60; k++) begin
      env.backend.commit_on = 0;
      until_live(6);
      while (env.backend.live_q.size() >= 2 && !(env.backend.live_q[0].resolved && env.backend.live_q[1].resolved))
        env.step();
      while (!env.vif.cmt_ready) env.step();
      env.backend.force_commit = 2;
      env.backend.force_flush = 1;
      env.step();
      env.backend.commit_on = 1;
      env.run($urandom_range(20, 60));
    end
    env.sb.require("flush_with_two_commits", 40);
    env.sb.require("request_after_flush", 40);
  endtask

  task redirect_train_row();
    env.apb_write(REG_THETA, 32'h1fff);
    env.fetch.new_hot_pool(2);
    env.fetch.p_hot = 100;
    env.fetch.p_corrected = 100;
    env.backend.p_misp = 30;
    env.run(8000);
    env.sb.require("redirect_request_training_same_row", 20);
  endtask

  task squash_after();
    env.backend.p_sqa_pm = 80;
    env.backend.flush_on = 0;
    env.run(4000);
    for (int k = 0; k < 120; k++) begin
      int a;
      int b;
      env.run($urandom_range(5, 30));
      a = env.backend.pick_unresolved(env.cycle + 1, 0, 20);
      if (a < 0) continue;
      case (k % 3)
        0: b = a;
        1: b = env.backend.pick_unresolved(env.cycle + 1, 0, a - 1);
        default: b = env.backend.pick_unresolved(env.cycle + 1, a + 1, 30);
      endcase
      if (b < 0) continue;
      env.backend.force_sqa_valid = 1;
      env.backend.force_sqa_tag = env.backend.live_q[a].tag;
      env.backend.force_res.push_back('{env.backend.live_q[b].tag, !env.backend.live_q[b].d});
      env.step();
    end
    env.sb.require("redirect_squash_after", 100);
    env.sb.require("squash_after_with_misp_same", 10);
    env.sb.require("squash_after_with_misp_older", 10);
    env.sb.require("squash_after_with_misp_younger", 10);
    env.sb.require("squash_after_of_redirected_branch", 5);
  endtask

  // Every commit trains and retires at two a cycle while fetch keeps every
  // sub-bank busy, which makes the lanes fall behind.
  task uq_full();
    env.apb_write(REG_THETA, 32'h1fff);
    env.backend.sqa_on = 0;
    env.backend.flush_on = 0;
    env.backend.p_misp = 0;
    env.fetch.p_valid = 100;
    env.fetch.slot_weight = '{0, 0, 1};
    env.fetch.new_hot_pool(64);
    for (int k = 0; k < 24; k++) begin
      int guard = 0;
      env.backend.commit_on = 0;
      env.backend.delay_min = 1;
      env.backend.delay_max = 3;
      until_ring_full();
      env.run(10);
      env.backend.commit_on = 1;
      env.backend.p_commit = 100;
      env.backend.p_commit2 = 100;
      while (env.model.update_level() < cfg.uq - 1 && guard < 200) begin
        env.step();
        guard++;
      end
      if (env.model.update_level() >= cfg.uq - 1 && k % 2 == 0) begin
        env.run($urandom_range(0, 3));
        env.backend.force_flush = 1;
        env.step();
      end
      env.run(100);
    end
    env.sb.require("retire_stall", 20);
    env.sb.require("update_queue_full", 3);
    env.sb.require("flush_update_queue_full", 2);
  endtask

  task ctrl_midtraffic();
    env.fetch.p_valid = 95;
    env.backend.p_taken = 90;
    for (int k = 0; k < 200; k++) begin
      env.run($urandom_range(5, 60));
      if (k % 2 == 0) env.apb_write(REG_CTRL, !env.model.enable);
      else env.apb_write(REG_THETA, $urandom_range(0, 3) == 0 ? $urandom_range(0, 8191) : $urandom_range(0, 200));
    end
    env.apb_write(REG_CTRL, 1);
    env.run(500);
    env.sb.require("enable_changed", 50);
    env.sb.require("theta_changed", 50);
    env.sb.require("predict_disabled", 50);
    env.sb.require("commit_disabled", 20);
    env.sb.require("redirect_disabled", 10);
  endtask

  task reset_midtraffic();
    env.backend.p_misp = 25;
    env.backend.p_sqa_pm = 30;
    for (int k = 0; k < 7; k++) begin
      bit [31:0] v;
      env.run($urandom_range(200, 1500));
      if (k == 6) begin
        env.reset_pulse(2);
        env.run($urandom_range(10, 200));
      end
      if (k % 2 == 1) begin
        int guard = 0;
        while (!env.model.last_redirect && guard < 2000) begin
          env.step();
          guard++;
        end
      end
      void'(env.apb.add(0, REG_STATUS));
      env.reset_pulse($urandom_range(1, 4));
      env.fetch.p_valid = 100;
      while (env.model.in_reset_prev || env.cycle < env.model.ready_from - 2) env.step();
      void'(env.apb.add(0, REG_NPRED));
      env.wait_ready();
      env.fetch.p_valid = 85;
      env.apb_read(REG_CTRL, v);
      if (k % 2 == 0) env.apb_write(REG_THETA, 32'h1fff);
    end
    env.sb.require("apb_first_cycle_after_reset", 5);
    env.sb.require("request_first_after_sweep", 5);
    env.sb.require("request_first_after_reset", 5);
    env.sb.require("apb_first_cycle_after_sweep", 5);
  endtask

  task apb_regs();
    bit [31:0] v;
    bit [11:0] bad[6] = '{12'h020, 12'h024, 12'hffc, 12'h001, 12'h006, 12'h803};
    env.apb_write(REG_CTRL, 0);
    env.apb_write(REG_THETA, 5);
    env.run(200);
    env.reset_pulse(2);
    env.read_all_registers();
    env.wait_ready();
    env.read_all_registers();
    env.apb_write(REG_CTRL, 32'hffff_fffe);
    env.apb_read(REG_CTRL, v);
    env.apb_write(REG_CTRL, 32'hffff_ffff);
    env.apb_read(REG_CTRL, v);
    env.apb_write(REG_THETA, 32'hffff_ffff);
    env.apb_read(REG_THETA, v);
    env.apb_write(REG_THETA, 32'd73);
    env.apb_write(REG_STATUS, 32'hffff_ffff);
    env.apb_write(REG_CONFIG, 32'h0);
    env.read_all_registers();
    foreach (bad[k]) begin
      env.apb_write(bad[k], 32'hffff_ffff);
      env.apb_read(bad[k], v);
    end
    env.read_all_registers();
    env.run(3000);
    env.drain();
    env.read_all_registers();
    env.fetch.stop = 0;
    env.backend.sqa_on = 1;
    env.backend.flush_on = 1;
    env.backend.p_commit = 85;
    env.backend.p_commit2 = 50;
    env.backend.delay_max = 24;
    for (int k = 0; k < 40; k++) begin
      env.run($urandom_range(1, 30));
      env.apb_write(REG_NPRED + 12'(4 * $urandom_range(0, 3)), $urandom);
    end
    // Clears and reads in traffic
    env.apb.p_background_pm = 100;
    for (int k = 0; k < 60; k++) begin
      pn_apb_op ops[$];
      bit [11:0] a = REG_NPRED + 12'(4 * $urandom_range(0, 3));
      env.run($urandom_range(0, 12));
      if (k % 2 == 0) ops.push_back(pn_apb_op::make(1, a, $urandom));
      ops.push_back(pn_apb_op::make(0, a));
      ops.push_back(pn_apb_op::make(0, REG_NPRED + 12'(4 * $urandom_range(0, 3))));
      env.apb_burst(ops);
    end
    env.drain();
    env.read_all_registers();
    env.sb.require("apb_bad_write", 6);
    env.sb.require("apb_bad_read", 6);
    env.sb.require("apb_read_only_write", 2);
    env.sb.require("counter_read_quiet", 12);
    env.sb.require("counter_read_event_last_cycle", 20);
    env.sb.require("counter_read_back_to_back_with_write", 10);
    env.sb.require("apb_back_to_back", 40);
    env.sb.require("counter_event_lost_to_write", 2);
    env.sb.require("status_read_in_sweep");
  endtask

  // A loop of one block reads the same sub-banks every cycle while the lanes
  // still hold ops for other rows of those sub-banks.
  task one_block_loop();
    env.apb_write(REG_THETA, 32'h1fff);
    env.fetch.p_valid = 100;
    env.backend.p_commit = 100;
    env.backend.p_commit2 = 100;
    env.backend.delay_max = 8;
    env.backend.p_misp = 5;
    for (int k = 0; k < 8; k++) begin
      bit [38:0] loop_addr = {$urandom, $urandom};
      int pushed = env.model.pushed;
      env.fetch.use_queue = 0;
      env.fetch.new_hot_pool(64);
      env.run(80);
      env.fetch.use_queue = 1;
      env.fetch.block_q.delete();
      for (int n = 0; n < 600; n++) begin
        pn_block b = new();
        b.addr = loop_addr;
        b.slot_valid = 2'b11;
        b.offset[0] = 4'd2;
        b.offset[1] = 4'd9;
        env.fetch.block_q.push_back(b);
      end
      env.run(700);
      env.sb.check(env.model.pushed > pushed + 300, "one-block loop stopped training",
                   $sformatf("%0d updates", env.model.pushed - pushed));
    end
  endtask

  // Events on tags that are not live must be ignored, and the protocol
  // checker must flag exactly these.
  task stale_events();
    bit before_reset[int];
    pn_obs_pkg::proto_quiet = 1;
    for (int k = 0; k < 200; k++) begin
      int live;
      env.run($urandom_range(3, 30));
      live = env.model.live_count();
      if (live > cfg.ring - 4) continue;
      env.backend.stale_tag = (env.model.head_tag - 1 - $urandom_range(0, cfg.ring - 4 - live)) & (cfg.ring - 1);
      if (env.model.age_of(env.backend.stale_tag) >= 0) $fatal(1, "TEST FAILED: stale tag %0d is live", env.backend.stale_tag);
      env.backend.stale_sqa = k % 3 == 0;
      env.step();
    end
    // Stale events in the sweep, on tags that were not live at the reset,
    // because those of live branches may still be presented then
    env.run(5);
    foreach (env.backend.live_q[i]) before_reset[env.backend.live_q[i].tag] = 1;
    env.reset_pulse(2);
    while (env.cycle < env.model.ready_from - 4 || env.model.in_reset_prev) begin
      if (env.cycle % 3 == 0 && before_reset.size() < cfg.ring) begin
        int tag;
        do tag = $urandom_range(0, cfg.ring - 1); while (before_reset.exists(tag));
        env.backend.stale_tag = tag;
        env.backend.stale_sqa = $urandom_range(0, 1);
      end
      env.step();
    end
    env.wait_ready();
    env.run(500);
    env.proto_expected = env.backend.n_stale;
    env.sb.require("resolution_not_live", 50);
    env.sb.require("squash_after_not_live", 20);
  endtask

  // COMMITS WITHOUT A LIVE TAG
  // The core presents a commit of tag 0 (and 1) as the block enters reset and
  // holds it through the sweep, so it transfers in the first cycle after the
  // sweep, when no tag is live. Later blocks reuse the rows of the branches
  // before the reset, so any training from the held commit shows in y.
  task reset_held_commit(bit both);
    int        nblocks = cfg.ring - 4 < 10 ? cfg.ring - 4 : 10;
    pn_block   blocks[$];
    bit [1:0]  dir;
    bit [1:0]  taken;
    longint    s_cycle;
    int        accepted;
    int        quiet = cfg.ring - 3 < 20 ? cfg.ring - 3 : 20;
    bit [31:0] v;

    // Blocks of one branch in consecutive cycles
    env.fetch.use_queue = 1;
    env.fetch.p_valid = 100;
    for (int k = 0; k < nblocks; k++) begin
      pn_block b = new();
      b.addr = {$urandom, $urandom} & 39'h7f_ffff_ffff;
      b.slot_valid = 2'b01;
      b.offset[0] = 4'($urandom);
      b.offset[1] = 4'd0;
      blocks.push_back(b);
      env.fetch.block_q.push_back(b);
    end
    env.fetch.stop = 0;
    until_live(nblocks);
    env.fetch.stop = 1;
    env.fetch.use_queue = 0;
    for (int k = 0; k < nblocks; k++) begin
      env.sb.check(blocks[k].accept_cycle == blocks[0].accept_cycle + k, "blocks not accepted in consecutive cycles",
                   $sformatf("block %0d in %0d", k, blocks[k].accept_cycle));
      env.sb.check(env.backend.live_q[k].tag == k, "tag after reset", $sformatf("branch %0d has tag %0d", k, env.backend.live_q[k].tag));
    end
    env.run(2);

    // Resolution in r - 1, then the commit in r as rst_n falls. With both
    // slots, tag 1 mispredicts, so NMISP would count a commit that trained.
    dir = {env.backend.live_q[1].d, env.backend.live_q[0].d};
    taken = both ? {!dir[1], dir[0]} : {1'b0, dir[0]};
    env.backend.force_res.push_back('{0, taken[0]});
    if (both) env.backend.force_res.push_back('{1, taken[1]});
    env.step();
    env.backend.hold_commit(both ? 2'b11 : 2'b01, 0, 1, taken);
    env.step();
    env.sb.check(env.last.res_valid == (both ? 2'b11 : 2'b01), "resolutions before the reset not driven");

    // Copies of the same blocks in every cycle through reset and sweep
    env.fetch.use_queue = 1;
    for (int k = 0; k < 3000; k++) begin
      pn_block b = new();
      b.addr = blocks[k%nblocks].addr;
      b.slot_valid = 2'b01;
      b.offset[0] = blocks[k%nblocks].offset[0];
      b.offset[1] = 4'd0;
      env.fetch.block_q.push_back(b);
    end
    env.fetch.stop = 0;
    env.reset_pulse(3);
    while (env.model.in_reset_prev || env.cycle < env.model.ready_from) begin
      env.step();
      env.sb.check(env.backend.raw_cmt_on, "held commit transferred before the sweep ended",
                   $sformatf("cycle %0d", env.last.cycle));
      if (!env.last.in_reset) env.sb.check(env.last.req_valid && env.last.cmt_valid == env.backend.raw_cmt_valid,
                                           "block or commit not presented in the sweep");
    end

    // Cycle s
    s_cycle = env.cycle;
    env.step();
    env.sb.check(env.last.cycle == s_cycle && env.last.cmt_valid[0] && env.last.cmt_ready,
                 "held commit did not transfer in the first cycle after the sweep");
    env.sb.check(env.backend.raw_cmt_cycle == s_cycle, "held commit not dropped after its transfer");
    env.sb.check(env.last.req_valid && env.last.req_ready, "block offered in the first cycle after the sweep not accepted");
    env.sb.check(env.model.last_ignored_cycle == s_cycle, "held commit was not ignored");
    accepted = env.fetch.n_accepted;

    // From s + 1 blocks keep being accepted, and the counters stay clear
    for (int k = 0; k < quiet; k++) begin
      env.step();
      env.sb.check(env.last.req_ready, "pn_req_ready_p0 low after the held commit",
                   $sformatf("cycle s + %0d", env.last.cycle - s_cycle));
    end
    env.sb.check(env.fetch.n_accepted == accepted + quiet, "blocks refused after the held commit",
                 $sformatf("%0d of %0d accepted", env.fetch.n_accepted - accepted, quiet));
    env.sb.check(env.vif.rst_n === 1'b1, "rst_n low after the sweep");
    env.apb_read(REG_NCMT, v);
    env.sb.check(v == 0, "NCMT counted the held commit", $sformatf("%0d", v));
    env.apb_read(REG_NMISP, v);
    env.sb.check(v == 0, "NMISP counted the held commit", $sformatf("%0d", v));
    env.apb_read(REG_NSTALL, v);

    // Traffic on the rows of the branches before the reset, without flushes,
    // which would hide a stuck ready
    thaw();
    env.backend.sqa_on = 1;
    accepted = env.fetch.n_accepted;
    env.run(1000);
    env.sb.check(env.fetch.n_accepted > accepted + 200, "blocks refused in traffic after the held commit",
                 $sformatf("%0d of 1000 accepted", env.fetch.n_accepted - accepted));
    env.sb.require("commit_ignored_after_sweep");
    env.sb.require("commit_presented_in_sweep", cfg.sweep_cycles);

    // Outside reset: a commit of two slots with one live tag, and a commit
    // with none
    env.fetch.stop = 1;
    env.fetch.use_queue = 0;
    env.fetch.block_q.delete();
    env.backend.sqa_on = 0;
    env.backend.p_misp = 0;
    env.run_until_done(5000);
    env.run(4);
    env.backend.resolve_on = 0;
    env.backend.commit_on = 0;
    env.fetch.force_q.push_back(blocks[0]);
    env.run(6);
    env.sb.check(env.backend.live_q.size() == 1, "one branch expected live", $sformatf("%0d", env.backend.live_q.size()));
    if (env.backend.live_q.size() == 1) begin
      pn_branch b = env.backend.live_q[0];
      env.backend.force_res.push_back('{b.tag, b.d});
      env.step();
      env.step();
      env.backend.hold_commit(both ? 2'b11 : 2'b01, b.tag, cfg.tag_add(b.tag, 1), {1'($urandom), b.d});
      while (env.backend.raw_cmt_on) env.step();
      env.run(4);
      env.sb.check(env.model.live_count() == 0 && env.backend.live_q.size() == 0, "live branch left after its commit");
      env.backend.hold_commit(both ? 2'b11 : 2'b01, env.model.head_tag, cfg.tag_add(env.model.head_tag, 1), 2'($urandom));
      while (env.backend.raw_cmt_on) env.step();
    end
    thaw();
    env.run(100);
    env.sb.require("commit_ignored_no_live_tag", 2);
    if (both) env.sb.require("commit_slot1_ignored");
  endtask

  // STATUS read with its access phase in the last sweep cycle, in the first
  // cycle after it, and back to back across it. Then reads in training.
  task status_sweep_end();
    for (int k = 0; k < 3; k++) begin
      pn_apb_op ops[$];
      env.reset_pulse(2);
      while (env.model.in_reset_prev || env.cycle < env.model.ready_from - (k == 1 ? 2 : 3)) env.step();
      ops.push_back(env.apb.add(0, REG_STATUS));
      if (k == 2) ops.push_back(env.apb.add(0, REG_STATUS));
      while (!ops[$].done) env.step();
      foreach (ops[n]) begin
        longint want = env.model.ready_from - 1 + (k == 1) + 2 * n;
        env.sb.check(ops[n].access_cycle == want, "STATUS access not in the planned cycle",
                     $sformatf("cycle %0d, sweep ends before %0d", ops[n].access_cycle, env.model.ready_from));
        env.sb.check(ops[n].rdata[0] == (ops[n].access_cycle < env.model.ready_from), "STATUS.SWEEP_BUSY",
                     $sformatf("access in cycle s %0d: %h", ops[n].access_cycle - env.model.ready_from, ops[n].rdata));
      end
    end
    env.sb.require("status_read_last_sweep_cycle", 2);
    env.sb.require("status_read_first_after_sweep", 1);

    // UQ_LEVEL while every commit trains
    env.apb_write(REG_THETA, 32'h1fff);
    env.fetch.p_valid = 100;
    env.fetch.slot_weight = '{0, 1, 3};
    env.backend.p_commit = 100;
    env.backend.p_commit2 = 100;
    env.backend.delay_max = 6;
    env.backend.flush_on = 0;
    for (int k = 0; k < 300; k++) begin
      pn_apb_op ops[$];
      repeat ($urandom_range(1, 6)) ops.push_back(pn_apb_op::make(0, REG_STATUS));
      env.apb_burst(ops);
      env.run($urandom_range(0, 8));
    end
    env.sb.require("status_read_uq_busy", 100);
    env.sb.require("status_read_uq_changed", 50);
    env.sb.require("uq_two_freed_one_cycle");
  endtask

  // A squash-after of the head, or of the next branch, with the commit of
  // that branch in the same cycle
  task sqa_commit();
    env.backend.sqa_on = 0;
    env.backend.flush_on = 0;
    env.backend.p_misp = 5;
    for (int k = 0; k < 2000 && (k < 100 || env.sb.count("squash_after_commit_same_cycle") < 20 ||
                                 env.sb.count("squash_after_commit_slot1") < 20); k++) begin
      int n = 1 + k % 2;
      bit ok = 1;
      env.backend.commit_on = 0;
      env.backend.resolve_on = 0;
      until_live(3);
      while (env.backend.live_q[n].resp_cycle >= env.cycle) env.step();
      for (int i = 0; i < n; i++) begin
        pn_branch b = env.backend.live_q[i];
        if (!b.resolved) env.backend.force_res.push_back('{b.tag, b.d});
      end
      env.step();
      env.step();
      for (int i = 0; i < n; i++) if (i >= env.backend.live_q.size() || !env.backend.live_q[i].resolved) ok = 0;
      if (ok) begin
        env.backend.force_sqa_valid = 1;
        env.backend.force_sqa_tag = env.backend.live_q[n-1].tag;
        env.backend.force_commit = n;
        env.step();
      end
      thaw();
      env.run($urandom_range(2, 20));
    end
    env.sb.require("squash_after_commit_same_cycle", 20);
    env.sb.require("squash_after_commit_slot1", 20);
  endtask

  // EVENTS HELD ACROSS A RESET
  // With branches live, the core presents two resolutions, a squash-after and
  // a two-slot commit of branches from before the reset as rst_n falls, and
  // holds them through the reset and the sweep up to cycle s + 1. The first
  // block after the sweep is accepted in s, so its branch is allocated at the
  // end of s + 1 and every held event must be ignored.
  task reset_held_events();
    pn_branch  older[2];
    int        unresolved[$];
    int        sqa_tag;
    bit [1:0]  res_taken;
    int        res_seen;
    int        sqa_seen;
    longint    s_cycle;
    bit [31:0] v;

    // Random traffic, then branches left unresolved while the resolved ones
    // retire
    env.run(2000);
    freeze();
    env.backend.commit_on = 1;
    env.fetch.p_valid = 100;
    env.fetch.slot_weight = '{0, 1, 1};
    for (int n = 0; unresolved.size() < 4; n++) begin
      if (n > 2000) $fatal(1, "TEST FAILED: fewer than four unresolved branches live");
      env.step();
      unresolved.delete();
      for (int i = 2; i < env.backend.live_q.size(); i++)
        if (!env.backend.live_q[i].resolved && env.backend.live_q[i].resp_cycle < env.cycle - 1)
          unresolved.push_back(env.backend.live_q[i].tag);
    end
    env.backend.commit_on = 0;
    env.run(2);
    unresolved.shuffle();
    sqa_tag = env.backend.live_q[$urandom_range(0, env.backend.live_q.size() - 1)].tag;
    res_taken = 2'($urandom);

    // The two oldest resolve as predicted in r - 1 and commit in r
    for (int i = 0; i < 2; i++) begin
      older[i] = env.backend.live_q[i];
      if (!older[i].resolved) env.backend.force_res.push_back('{older[i].tag, older[i].d});
    end
    env.step();
    env.backend.hold_commit(2'b11, older[0].tag, older[1].tag, {older[1].outcome, older[0].outcome});
    env.backend.hold_events(2'b11, unresolved[0], unresolved[1], res_taken, 1, sqa_tag, env.cycle + 100000);
    env.step();
    env.sb.check(older[0].resolved && older[1].resolved && env.backend.live_q.size() >= 6,
                 "the two oldest branches did not resolve before the reset");

    // Reset of three cycles, then the sweep
    env.reset_pulse(3);
    while (env.model.in_reset_prev || env.cycle < env.model.ready_from) begin
      env.step();
      env.sb.check(env.last.res_valid == 2'b11 && env.last.sqa_valid && env.last.cmt_valid == 2'b11,
                   "held events not presented", $sformatf("cycle %0d", env.last.cycle));
      if (!env.last.in_reset)
        env.sb.check(env.last.req_valid, "no block offered in the sweep", $sformatf("cycle %0d", env.last.cycle));
    end

    // Cycles s and s + 1
    s_cycle = env.cycle;
    env.backend.raw_evt_until = s_cycle + 1;
    env.backend.raw_cmt_until = s_cycle + 1;
    res_seen = env.sb.count("resolution_not_live");
    sqa_seen = env.sb.count("squash_after_not_live");
    for (int k = 0; k < 2; k++) begin
      env.step();
      env.sb.check(env.last.res_valid == 2'b11 && env.last.sqa_valid && env.last.cmt_valid == 2'b11 &&
                   env.last.cmt_ready, "held events not presented after the sweep",
                   $sformatf("cycle s + %0d", k));
      env.sb.check(env.model.last_ignored_cycle == s_cycle + k, "held commit was not ignored",
                   $sformatf("cycle s + %0d", k));
      if (k == 0) env.sb.check(env.last.req_valid && env.last.req_ready, "first block after the sweep not accepted in s");
    end
    env.sb.check(env.sb.count("resolution_not_live") == res_seen + 4, "resolutions after the sweep not ignored",
                 $sformatf("%0d of 4", env.sb.count("resolution_not_live") - res_seen));
    env.sb.check(env.sb.count("squash_after_not_live") == sqa_seen + 2, "squash-afters after the sweep not ignored",
                 $sformatf("%0d of 2", env.sb.count("squash_after_not_live") - sqa_seen));

    // Cycle s + 2: the first branch answered with tag 0, the events gone
    env.step();
    env.sb.check(env.last.res_valid == 2'b00 && !env.last.sqa_valid && env.last.cmt_valid == 2'b00,
                 "held events still presented in s + 2");
    env.sb.check(env.last.rsp_valid && env.last.rsp_slot_valid[0] && env.last.rsp_tag[0] == 0,
                 "first block after the sweep not answered with tag 0 in s + 2");
    env.apb_read(REG_NCMT, v);
    env.sb.check(v == 0, "NCMT counted a held commit", $sformatf("%0d", v));
    env.apb_read(REG_NMISP, v);
    env.sb.check(v == 0, "NMISP counted a held commit", $sformatf("%0d", v));

    // Random traffic on
    thaw();
    env.backend.sqa_on = 1;
    env.backend.flush_on = 1;
    env.fetch.p_valid = 85;
    env.fetch.slot_weight = '{15, 50, 35};
    env.run(3000);
    env.sb.require("commit_presented_in_sweep", cfg.sweep_cycles);
    env.sb.require("commit_ignored_after_sweep");
  endtask

  // COMMIT HELD IN A FLUSH CYCLE
  // A commit presented with ready low in a flush cycle is squashed with its
  // branch, and the core drops it in the next cycle.
  task flush_held_commit();
    int guard = 0;
    env.apb_write(REG_THETA, 32'h1fff);
    env.backend.sqa_on = 0;
    env.backend.flush_on = 0;
    env.backend.p_misp = 0;
    env.backend.delay_max = 4;
    env.backend.p_commit = 100;
    env.backend.p_commit2 = 100;
    env.backend.p_hold = 100;
    env.fetch.p_valid = 100;
    env.fetch.slot_weight = '{0, 0, 1};
    env.fetch.new_hot_pool(64);
    while (env.sb.count("flush_commit_not_ready") < 20) begin
      if (++guard > 100000) $fatal(1, "TEST FAILED: no flush met a retire stall");
      env.step();
      if (!(env.last.cmt_valid[0] && !env.last.cmt_ready)) continue;

      // The flush falls two cycles after the stall seen, which a stall
      // usually outlasts
      env.backend.force_flush = 1;
      env.run(2);
      if (!(env.last.flush && env.last.cmt_valid[0] && !env.last.cmt_ready)) continue;
      env.sb.hit("flush_commit_not_ready");
      env.step();
      env.sb.check(env.last.cmt_valid == 2'b00, "commit still presented after the flush that squashed it");
    end
    env.sb.require("flush_update_queue_full");
  endtask

  // MODEL SELF-TEST
  task model_selftest();
    pn_cfg h3_cfg = new(3, 3, 3, 2);
    pn_scoreboard sb = env.sb;
    pn_model m = new(h3_cfg, sb);
    pn_pending_block p = new();
    sb.check(h3_cfg.theta_reset == 19, "model: THETA at H=3");
    m.wt[1][1] = -128;
    m.wt[2][1] = 5;
    m.wt[3][1] = -3;
    m.wt[0][2] = 10;
    p.slot_valid = 2'b11;
    p.row = '{1, 2};
    p.w0 = new[4];
    p.w1 = new[4];
    foreach (p.w0[j]) begin
      p.w0[j] = m.wt[j][1];
      p.w1[j] = m.wt[j][2];
    end
    p.enable = 0;
    m.predict(p);
    sb.check(m.exp_next.answered == 2'b11 && m.exp_next.taken == 2'b00, "model: disabled block answers both slots");
    sb.check(m.exp_next.y[0] == 0, "model: y of slot 0");
    // Slot 0 with d = 0 leaves SR[3] = 0 + ~(-128) = 127, SR[2] = ~5 = -6 and SR[1] = ~(-3) = 2.
    sb.check(m.exp_next.y[1] == 137, "model: y of slot 1 chains on slot 0", $sformatf("%0d", m.exp_next.y[1]));
    sb.check(m.sr[3] == -7 && m.sr[2] == 1 && m.sr[1] == -1, "model: SR after slot 1",
             $sformatf("%0d %0d %0d", m.sr[1], m.sr[2], m.sr[3]));
    sb.check(m.ring_q.size() == 2 && m.ring_q[1].tag == 1, "model: tags");
    // Slot 0 flipped to taken restores SR[3] = -128, SR[2] = 5 and SR[1] = -3.
    m.restore(0, 0);
    sb.check(m.sr[3] == -128 && m.sr[2] == 5 && m.sr[1] == -3 && m.sg == 3'b001, "model: restore after slot 0");
    // Slot 0 committed taken
    m.ring_q = m.ring_q[0:0];
    m.theta = 19;
    m.enable = 1;
    begin
      pn_sample_t s = '{default: 0};
      s.cmt_taken = 2'b01;
      s.cmt_tag = 0;
      m.do_commits(s, 10, 1);
    end
    m.install_updates(11);
    sb.check(m.pushed == 1, "model: mispredicted commit trains");
    sb.check(m.uq_arr[0].row[0] == 1 && m.uq_arr[0].inc[0] == 1 && m.uq_arr[0].row[3] == 0 && m.uq_arr[0].inc[3] == 0,
             "model: training ops");
    sb.check(m.path[1] == 1 && m.g == 3'b001 && m.r[3] == -128, "model: path, G and R after commit");
    begin
      pn_sample_t s = '{default: 0};
      s.op_done[0*4+0] = 1;
      s.op_done[3*4+0] = 1;
      m.apply_reports(s, 12);
    end
    sb.check(m.wt[0][1] == 1 && m.wt[3][0] == -1, "model: reported ops applied");
    sb.check(sat_step(127, 1) == 127 && sat_step(-128, 0) == -128 && ones_neg(-128) == 127, "model: saturation and negation");
    sb.check(h3_cfg.pc_row(39'h0) == 0, "model: row hash of zero");
    sb.check(cfg.pc_row(39'h7f_ffff_ffff) == (10'h3ff ^ 10'h3ff ^ 10'h3ff ^ 10'h0ff), "model: row hash fields");
    env.run(10);
  endtask
endclass
