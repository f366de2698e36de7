`timescale 1ns / 1ps

package tb_trn_pkg;
`ifdef TB_TRN_SMALL
  localparam integer H = 3;
  localparam integer LOG2N = 3;
  localparam integer RING_W = 3;
  localparam integer UQ_W = 2;
`else
  localparam integer H = 31;
  localparam integer LOG2N = 10;
  localparam integer RING_W = 6;
  localparam integer UQ_W = 4;
`endif
  `include "pn_params.vh"
  localparam integer SUM_MIN = -(1 << (SUM_W - 1));
  localparam integer SUM_MAX = (1 << (SUM_W - 1)) - 1;
  localparam integer SUM_MASK = (1 << SUM_W) - 1;
  localparam integer THETA_MAX = (1 << THETA_W) - 1;
  localparam integer LANE_MAX = 8;  // entries of the lane model
endpackage

import tb_trn_pkg::*;

interface trn_if (
    input logic clk
);
  logic rst_n;
  logic [1:0] pn_cmt_valid;
  logic pn_cmt_ready;
  logic [2*TAG_W-1:0] pn_cmt_tag;
  logic [1:0] pn_cmt_taken;
  logic pn_wgt_sweep;
  logic pn_csr_enable;
  logic [THETA_W-1:0] pn_csr_theta;
  logic [1:0] pn_trn_cmt_fire_t0;
  logic [1:0] pn_trk_live_q;
  logic [2*LOG2N-1:0] pn_trk_cmt_row_t1;
  logic [2*SUM_W-1:0] pn_trk_cmt_y_t1;
  logic [1:0] pn_trk_cmt_dir_t1;
  logic [2*PWGT_W-1:0] pn_trk_cmt_pwgt_t1;
  logic [SR_W-1:0] pn_trn_r_next;
  logic [H-1:0] pn_trn_g_next;
  logic [SR_W-1:0] pn_trn_r_q;
  logic [H-1:0] pn_trn_g_q;
  logic [2*BANKS-1:0] pn_trn_op_valid_q;
  logic [2*BANKS*LOG2N-1:0] pn_trn_op_row_q;
  logic [2*BANKS-1:0] pn_trn_op_inc_q;
  logic [2*BANKS*UQ_W-1:0] pn_trn_op_entry_q;
  logic [2*BANKS-1:0] pn_wgt_op_take;
  logic [BANKS*UQ-1:0] pn_wgt_wait_q;
  logic [UQ_W:0] pn_trn_uq_level_next;
  logic [1:0] pn_trn_ev_cmt;
  logic [1:0] pn_trn_ev_misp;
  logic pn_trn_ev_stall;
endinterface

// COMMIT RECORD
class trn_commit;
  bit taken;
  bit dir;
  int y;
  int row;
  int weight[H+1];  // banks 1..H
endclass

class trn_update;
  int row[BANKS];
  bit inc[BANKS];
endclass

// MODEL
// An entry leaves the cycle after its last op took effect, at most two a cycle
// and oldest first.
class trn_model;
  int r[H+1];  // r[0] is the constant zero
  bit g[H];  // g[0] is the most recent outcome
  int path[H+1];  // path[1..H]
  trn_update updates[int];
  int reports[int];  // ops of the update that took effect
  int pushed;
  int visible;  // updates that have reached the op stages
  int freed;

  function void reset();
    foreach (r[k]) r[k] = 0;
    foreach (g[k]) g[k] = 1'b0;
    foreach (path[k]) path[k] = 0;
    updates.delete();
    reports.delete();
    pushed  = 0;
    visible = 0;
    freed   = 0;
  endfunction

  function int level();
    return pushed - freed;
  endfunction

  function bit trains(bit enable, int theta, trn_commit c);
    int magnitude;
    magnitude = c.y < 0 ? -c.y : c.y;
    return enable && (c.taken != c.dir || magnitude <= theta);
  endfunction

  function void commit(bit train, trn_commit c);
    int next_r[H+1];
    if (train) begin
      trn_update u = new();
      u.row[0] = c.row;
      u.inc[0] = c.taken;
      for (int j = 1; j <= H; j++) begin
        u.row[j] = path[j];
        u.inc[j] = g[j-1] == c.taken;
      end
      updates[pushed] = u;
      reports[pushed] = 0;
      pushed++;
    end
    next_r[0] = 0;
    for (int j = 1; j <= H; j++) begin
      int term = c.taken ? c.weight[j] : -c.weight[j] - 1;
      next_r[H-j+1] = (r[H-j] + term) & SUM_MASK;
    end
    r = next_r;
    for (int k = H - 1; k > 0; k--) g[k] = g[k-1];
    g[0] = c.taken;
    for (int j = H; j > 1; j--) path[j] = path[j-1];
    path[1] = c.row;
  endfunction

  function bit complete(int n);
    return n < pushed && reports[n] == BANKS;
  endfunction

  // entries leaving at this edge
  function int frees();
    if (!complete(freed)) return 0;
    if (!complete(freed + 1)) return 1;
    return 2;
  endfunction

  function void release_entries(int count);
    repeat (count) begin
      updates.delete(freed);
      reports.delete(freed);
      freed++;
    end
  endfunction
endclass

// LANE MODEL
// A deferred op takes effect with every op of its lane entry when the entry's
// old value arrives. Wait bit q is set while an entry waits with its oldest op
// from queue entry q.
class trn_lane;
  int index;
  int taken;
  int take_pct;
  int pair_pct;
  int now_pct;
  int join_pct;
  int delay_max;
  int entries;
  int starve_until;
  bit busy[LANE_MAX];
  int first[LANE_MAX];
  int due[LANE_MAX];
  int held[LANE_MAX][$];
  int effect_list[$];  // pushes whose op takes effect this cycle
  bit [UQ-1:0] wait_bits;
  int deferred;
  int joins;
  int refusals;

  function new(int index);
    this.index = index;
    reset();
  endfunction

  function void reset();
    taken = 0;
    starve_until = 0;
    foreach (busy[e]) begin
      busy[e] = 1'b0;
      held[e].delete();
    end
    effect_list.delete();
    wait_bits = '0;
    randomize_rates(0);
  endfunction

  function void randomize_rates(bit slow);
    take_pct  = slow ? $urandom_range(60, 5) : $urandom_range(100, 40);
    pair_pct  = $urandom_range(100, 0);
    now_pct   = $urandom_range(90, 0);
    join_pct  = $urandom_range(100, 0);
    delay_max = $urandom_range(slow ? 24 : 6, 0);
    entries   = $urandom_range(slow ? 2 : LANE_MAX, 1);
  endfunction

  // registered wait bits
  function void sample_wait();
    wait_bits = '0;
    foreach (busy[e]) if (busy[e]) wait_bits[first[e]%UQ] = 1'b1;
  endfunction

  function int pick_waiting();
    int found[$];
    foreach (busy[e]) if (busy[e]) found.push_back(e);
    if (found.size() == 0) return -1;
    return found[$urandom_range(found.size()-1, 0)];
  endfunction

  function int pick_free();
    for (int e = 0; e < entries; e++) if (!busy[e]) return e;
    return -1;
  endfunction

  // Takes come before arrivals, so an op that joins an entry whose value
  // arrives in the same cycle takes effect with it.
  function int choose(int cycle, int available);
    int count = 0;
    effect_list.delete();
    if (cycle >= starve_until) begin
      while (count < 2 && count < available) begin
        int n = taken + count;
        if ($urandom_range(99, 0) >= (count == 0 ? take_pct : pair_pct)) break;
        if ($urandom_range(99, 0) < now_pct) begin
          effect_list.push_back(n);
        end else begin
          int e = pick_waiting();
          if (e >= 0 && $urandom_range(99, 0) < join_pct) begin
            joins++;
          end else begin
            e = pick_free();
            if (e < 0) begin
              refusals++;
              break;
            end
            busy[e]  = 1'b1;
            first[e] = n;
            due[e]   = cycle + $urandom_range(delay_max, 0);
          end
          held[e].push_back(n);
          deferred++;
        end
        count++;
      end
    end
    foreach (busy[e]) begin
      if (busy[e] && due[e] <= cycle) begin
        for (int i = 0; i < held[e].size(); i++) effect_list.push_back(held[e][i]);
        held[e].delete();
        busy[e] = 1'b0;
      end
    end
    return count;
  endfunction

  function bit idle();
    foreach (busy[e]) if (busy[e]) return 1'b0;
    return 1'b1;
  endfunction
endclass

// ENVIRONMENT
class trn_env;
  virtual trn_if vif;
  trn_model model;
  trn_lane lanes[BANKS];

  int cycle;
  int checks;
  int errors;

  // phase settings
  int offer_pct;
  int pair_pct;
  int hold_pct;
  int theta_pct;
  int enable_pct;
  int taken_pct;
  bit sweep;
  bit stress_theta;
  int alloc_pct;
  int recover_per_mille;
  int alloc_from;  // first cycle with allocations

  // driven this cycle
  bit reset_now;
  bit enable_now;
  int theta_now;
  bit [1:0] offer_valid;
  bit [1:0] offer_taken;
  int take_count[BANKS];

  // commit state
  int ring_live;  // tags live at the start of the cycle
  bit held_since_reset;
  int next_tag;
  bit ready_exp;
  trn_commit in_t1[$];
  trn_commit at_t0[2];

  // coverage
  int cov_pairs;
  int cov_full;
  int cov_credit_stall;
  int cov_two_pushes;
  int cov_two_frees;
  int cov_weak_trains;
  int cov_wrong_trains;
  int cov_skips;
  int cov_disabled;
  int cov_boundary;
  int cov_starved;
  int cov_wait_first;
  int cov_wait_second;
  int cov_reset_waiting;
  int cov_no_live_0;
  int cov_no_live_1;
  int cov_held_reset;

  function new(virtual trn_if vif);
    this.vif = vif;
    model = new();
    foreach (lanes[j]) lanes[j] = new(j);
    enable_now = 1'b1;
    theta_now = THETA_RST;
    offer_pct = 0;
    pair_pct = 0;
    hold_pct = 50;
    theta_pct = 0;
    enable_pct = 0;
    taken_pct = 50;
    sweep = 1'b1;
    alloc_pct = 80;
    recover_per_mille = 5;
  endfunction

  function void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function int sum_field(logic [SR_W-1:0] vector, int k);
    return int'(vector[(k-1)*SUM_W+:SUM_W]);
  endfunction

  // REGISTERED OUTPUTS
  function void check_registered();
    int level = model.level();
    check(vif.pn_cmt_ready === (ready_exp && !vif.pn_wgt_sweep), $sformatf(
          "ready %b, expected %b", vif.pn_cmt_ready, ready_exp && !vif.pn_wgt_sweep));
    for (int k = 1; k <= H; k++) begin
      check(sum_field(vif.pn_trn_r_q, k) == model.r[k], $sformatf(
            "R[%0d] %0d, expected %0d", k, sum_field(vif.pn_trn_r_q, k), model.r[k]));
    end
    for (int k = 0; k < H; k++) begin
      check(vif.pn_trn_g_q[k] === model.g[k], $sformatf("G[%0d] wrong", k));
    end
    if (level == UQ) cov_full++;
    foreach (lanes[j]) check_lane(j);
  endfunction

  function void check_lane(int j);
    for (int k = 0; k < 2; k++) begin
      int n;
      int slot;
      bit expect_valid;
      n = lanes[j].taken + k;
      slot = 2 * j + k;
      expect_valid = n < model.visible;
      check(vif.pn_trn_op_valid_q[slot] === expect_valid, $sformatf(
            "lane %0d op %0d valid %b, expected %b", j, k, vif.pn_trn_op_valid_q[slot], expect_valid
            ));
      if (expect_valid) begin
        trn_update u;
        u = model.updates[n];
        check(
            int'(vif.pn_trn_op_row_q[slot*LOG2N+:LOG2N]) == u.row[j] &&
              vif.pn_trn_op_inc_q[slot] === u.inc[j] &&
              int'(vif.pn_trn_op_entry_q[slot*UQ_W+:UQ_W]) == n % UQ,
            $sformatf(
            "lane %0d op %0d of push %0d: row %0d inc %b entry %0d, expected %0d %b %0d",
            j,
            k,
            n,
            vif.pn_trn_op_row_q[slot*LOG2N+:LOG2N],
            vif.pn_trn_op_inc_q[slot],
            vif.pn_trn_op_entry_q[slot*UQ_W+:UQ_W],
            u.row[j],
            u.inc[j],
            n % UQ
            ));
      end
    end
  endfunction

  // STIMULUS
  function int random_y(int theta);
    int y;
    case ($urandom_range(
        7, 0
    ))
      0: y = theta;
      1: y = theta + 1;
      2: y = -theta;
      3: y = -theta - 1;
      4: y = int'($urandom_range(2 * theta, 0)) - theta;
      5: y = int'($urandom_range(SUM_MASK, 0)) + SUM_MIN;
      6: y = $urandom_range(1, 0) == 1 ? SUM_MIN : SUM_MAX;
      default: y = int'($urandom_range(1, 0)) - 1;
    endcase
    if (y < SUM_MIN) y = SUM_MIN;
    if (y > SUM_MAX) y = SUM_MAX;
    return y;
  endfunction

  function trn_commit new_commit(bit taken);
    trn_commit c = new();
    c.taken = taken;
    c.dir = $urandom_range(99, 0) < 60 ? taken : !taken;
    c.y = random_y(theta_now);
    c.row = $urandom_range(NROWS - 1, 0);
    for (int j = 1; j <= H; j++) begin
      case ($urandom_range(
          5, 0
      ))
        0: c.weight[j] = -128;
        1: c.weight[j] = 127;
        default: c.weight[j] = int'($urandom_range(255, 0)) - 128;
      endcase
    end
    return c;
  endfunction

  function void plan_commit();
    bit keep = vif.pn_cmt_valid[0] && !vif.pn_cmt_ready && $urandom_range(99, 0) < hold_pct;
    if (!keep) begin
      held_since_reset = 1'b0;
      offer_valid = 2'b00;
      if ($urandom_range(99, 0) < offer_pct) begin
        offer_valid = $urandom_range(99, 0) < pair_pct ? 2'b11 : 2'b01;
      end
      offer_taken[0] = $urandom_range(99, 0) < taken_pct;
      offer_taken[1] = $urandom_range(99, 0) < taken_pct;
    end
    vif.pn_cmt_valid = offer_valid;
    vif.pn_cmt_taken = offer_taken;
    vif.pn_cmt_tag   = {TAG_W'(next_tag + 1), TAG_W'(next_tag)};
  endfunction

  function void plan_csr();
    if ($urandom_range(99, 0) < theta_pct) begin
      case ($urandom_range(
          5, 0
      ))
        0: theta_now = 0;
        1: theta_now = THETA_MAX;
        2: theta_now = THETA_RST;
        default: theta_now = $urandom_range(stress_theta ? THETA_MAX : 300, 0);
      endcase
    end
    if ($urandom_range(99, 0) < enable_pct) enable_now = !enable_now;
    vif.pn_csr_enable = enable_now;
    vif.pn_csr_theta  = THETA_W'(theta_now);
    vif.pn_wgt_sweep  = sweep;
  endfunction

  // Slots without a commit in T1 carry junk that must be ignored.
  function void plan_ring();
    logic [2*LOG2N-1:0] rows;
    logic [2*SUM_W-1:0] ys;
    logic [1:0] dirs;
    logic [2*PWGT_W-1:0] weights;
    for (int s = 0; s < 2; s++) begin
      trn_commit c;
      if (s < in_t1.size()) c = in_t1[s];
      else c = new_commit(1'($urandom_range(1, 0)));
      rows[s*LOG2N+:LOG2N] = LOG2N'(c.row);
      ys[s*SUM_W+:SUM_W] = SUM_W'(c.y);
      dirs[s] = c.dir;
      for (int j = 1; j <= H; j++) begin
        weights[s*PWGT_W+(j-1)*WGT_W+:WGT_W] = WGT_W'(c.weight[j]);
      end
    end
    vif.pn_trk_live_q = {ring_live >= 2, ring_live >= 1};
    vif.pn_trk_cmt_row_t1 = rows;
    vif.pn_trk_cmt_y_t1 = ys;
    vif.pn_trk_cmt_dir_t1 = dirs;
    vif.pn_trk_cmt_pwgt_t1 = weights;
  endfunction

  function void plan_lanes();
    logic [ 2*BANKS-1:0] take;
    logic [BANKS*UQ-1:0] waits;
    take  = '0;
    waits = '0;
    foreach (lanes[j]) begin
      int available = reset_now ? 0 : model.visible - lanes[j].taken;
      lanes[j].sample_wait();
      waits[j*UQ+:UQ] = lanes[j].wait_bits;
      take_count[j]   = reset_now ? 0 : lanes[j].choose(cycle, available);
      if (take_count[j] > 0) take[2*j] = 1'b1;
      if (take_count[j] > 1) take[2*j+1] = 1'b1;
      if (cycle < lanes[j].starve_until && available >= UQ) cov_starved++;
    end
    vif.pn_wgt_op_take = take;
    vif.pn_wgt_wait_q  = waits;
  endfunction

  // FREE RULE
  // Frees by take counts
  function bit all_took(int n);
    foreach (lanes[j]) if (lanes[j].taken <= n) return 1'b0;
    return 1'b1;
  endfunction

  function bit any_wait(int n);
    foreach (lanes[j]) if (lanes[j].wait_bits[n%UQ]) return 1'b1;
    return 1'b0;
  endfunction

  function int rule_frees();
    int f = model.freed;
    if (f >= model.pushed || !all_took(f) || any_wait(f)) return 0;
    if (f + 1 >= model.pushed || !all_took(f + 1) || any_wait(f + 1)) return 1;
    return 2;
  endfunction

  // COMBINATIONAL OUTPUTS AND MODEL STEP
  function void step();
    bit [1:0] fire_exp;
    int frees;
    int pushes_before;
    int misp = 0;
    int fires;
    int oldest;

    // A slot fires only on a live tag of the ring.
    fire_exp[0] = offer_valid[0] && ready_exp && !sweep && ring_live >= 1;
    fire_exp[1] = offer_valid[1] && ready_exp && !sweep && ring_live >= 2;
    fires = int'(fire_exp[0]) + int'(fire_exp[1]);
    if (offer_valid[0] && ready_exp && !sweep && ring_live == 0) begin
      cov_no_live_0++;
      if (held_since_reset) cov_held_reset++;
    end
    if (offer_valid[1] && ready_exp && !sweep && ring_live == 1) cov_no_live_1++;
    check(vif.pn_trn_cmt_fire_t0 === fire_exp, $sformatf(
          "fire %b, expected %b", vif.pn_trn_cmt_fire_t0, fire_exp));
    check(vif.pn_trn_ev_cmt === 2'(fires), "commit event count");
    check(vif.pn_trn_ev_stall === (offer_valid[0] && !(ready_exp && !sweep)), "stall event");
    if (offer_valid[0] && !ready_exp && !sweep && !reset_now) cov_credit_stall++;
    if (fires == 2) cov_pairs++;

    // frees by the registered state
    frees = model.frees();
    check(rule_frees() == frees, $sformatf(
          "free rule gives %0d entries, take effects %0d", rule_frees(), frees));
    if (frees == 2) cov_two_frees++;
    oldest = model.freed;
    if (oldest < model.pushed && all_took(oldest)) begin
      if (any_wait(oldest)) cov_wait_first++;
      else if (oldest + 1 < model.pushed && all_took(oldest + 1) && any_wait(oldest + 1))
        cov_wait_second++;
    end

    pushes_before = model.pushed;
    model.visible = model.pushed;
    foreach (in_t1[s]) begin
      trn_commit c;
      bit train;
      int magnitude;
      c = in_t1[s];
      train = model.trains(enable_now, theta_now, c);
      magnitude = c.y < 0 ? -c.y : c.y;
      if (c.taken != c.dir) misp++;
      if (!enable_now) cov_disabled++;
      else if (!train) cov_skips++;
      else if (c.taken == c.dir) cov_weak_trains++;
      else cov_wrong_trains++;
      if (magnitude == theta_now || magnitude == theta_now + 1) cov_boundary++;
      model.commit(train, c);
    end
    if (model.pushed - pushes_before == 2) cov_two_pushes++;
    check(vif.pn_trn_ev_misp === 2'(misp), "mispredict event count");
    for (int k = 1; k <= H; k++) begin
      check(sum_field(vif.pn_trn_r_next, k) == model.r[k], $sformatf(
            "R next [%0d] %0d, expected %0d", k, sum_field(vif.pn_trn_r_next, k), model.r[k]));
    end
    for (int k = 0; k < H; k++) begin
      check(vif.pn_trn_g_next[k] === model.g[k], $sformatf("G next [%0d] wrong", k));
    end

    // state after the edge
    model.release_entries(frees);
    check(vif.pn_trn_uq_level_next === (UQ_W + 1)'(model.level()), $sformatf(
          "next queue level %0d, expected %0d", vif.pn_trn_uq_level_next, model.level()));
    foreach (lanes[j]) begin
      foreach (lanes[j].effect_list[i]) begin
        int n = lanes[j].effect_list[i];
        check(model.reports.exists(n) && n < lanes[j].taken + take_count[j], $sformatf(
              "lane %0d: op of push %0d takes effect outside the queue", j, n));
        if (model.reports.exists(n)) model.reports[n]++;
      end
      lanes[j].taken += take_count[j];
    end
    check(model.level() <= UQ, $sformatf("queue overflow: %0d entries", model.level()));

    in_t1.delete();
    for (int s = 0; s < fires; s++) begin
      in_t1.push_back(at_t0[s]);
    end
    next_tag += fires;
    ready_exp = UQ - model.level() - fires >= 2;
    step_ring(fires);
  endfunction

  // RING OCCUPANCY
  // Blocks allocate up to two tags a cycle, and recoveries squash some of the
  // youngest.
  function void step_ring(int fires);
    ring_live -= fires;
    if (cycle >= alloc_from && $urandom_range(99, 0) < alloc_pct) begin
      ring_live += $urandom_range(2, 1);
    end
    if ($urandom_range(999, 0) < recover_per_mille) begin
      ring_live = $urandom_range(ring_live, 0);
    end
    if (ring_live > RING) ring_live = RING;
  endfunction

  function void reset_state();
    model.reset();
    foreach (lanes[j]) lanes[j].reset();
    in_t1.delete();
    held_since_reset = offer_valid[0];
    ring_live = 0;
    next_tag = 0;
    ready_exp = 1'b0;
  endfunction

  // One cycle at the falling edge
  task cycle_once();
    @(negedge vif.clk);
    cycle++;
    if (!reset_now) check_registered();
    vif.rst_n = !reset_now;
    plan_csr();
    plan_commit();
    for (int s = 0; s < 2; s++) at_t0[s] = new_commit(offer_taken[s]);
    plan_ring();
    plan_lanes();
    #1;
    if (reset_now) begin
      check(
          vif.pn_cmt_ready === 1'b0 && vif.pn_trn_uq_level_next === '0 &&
            vif.pn_trn_op_valid_q === '0 && vif.pn_trn_r_q === '0 && vif.pn_trn_g_q === '0,
          "state in reset");
      check(
          vif.pn_trn_cmt_fire_t0 === 2'b00 && vif.pn_trn_ev_cmt === 2'b00 &&
            vif.pn_trn_ev_misp === 2'b00 && vif.pn_trn_ev_stall === offer_valid[0],
          "events in reset");
      reset_state();
    end else begin
      step();
    end
  endtask

  task run_cycles(int count);
    repeat (count) cycle_once();
  endtask

  // PHASES
  // Commits offered in reset are held through the sweep, and the ring stays
  // empty for a few cycles after it.
  task phase_reset(int cycles, int sweep_cycles);
    reset_now = 1'b1;
    sweep = 1'b1;
    offer_pct = 50;
    pair_pct = 50;
    hold_pct = 100;
    run_cycles(cycles);
    reset_now  = 1'b0;
    alloc_from = cycle + sweep_cycles + $urandom_range(3, 1);
    run_cycles(sweep_cycles);
    sweep = 1'b0;
    hold_pct = 50;
  endtask

  task lanes_random(int slow_pct);
    foreach (lanes[j]) lanes[j].randomize_rates($urandom_range(99, 0) < slow_pct);
  endtask

  task phase_random(int cycles);
    offer_pct = 70;
    pair_pct = 50;
    theta_pct = 2;
    enable_pct = 0;
    stress_theta = 1'b0;
    repeat (cycles / 100) begin
      lanes_random(20);
      run_cycles(100);
    end
  endtask

  // One lane is starved while every commit trains, so the queue fills. Single
  // commits are offered now and then, because a held pair waits for two credits.
  task phase_starved(int rounds);
    offer_pct  = 100;
    hold_pct   = 80;
    theta_pct  = 0;
    enable_now = 1'b1;
    theta_now  = THETA_MAX;
    foreach (lanes[j]) begin
      lanes[j].take_pct  = 100;
      lanes[j].pair_pct  = 100;
      lanes[j].now_pct   = 50;
      lanes[j].delay_max = 2;
      lanes[j].entries   = LANE_MAX;
    end
    repeat (rounds) begin
      int victim;
      victim = $urandom_range(BANKS - 1, 0);
      pair_pct = $urandom_range(100, 40);
      lanes[victim].starve_until = cycle + $urandom_range(600, 200);
      run_cycles($urandom_range(800, 300));
    end
    hold_pct = 50;
  endtask

  task phase_settings(int cycles);
    offer_pct = 80;
    pair_pct = 60;
    theta_pct = 30;
    enable_pct = 5;
    stress_theta = 1'b1;
    repeat (cycles / 100) begin
      lanes_random(30);
      run_cycles(100);
    end
    enable_pct   = 0;
    enable_now   = 1'b1;
    stress_theta = 1'b0;
  endtask

  // Few live tags, so commits meet an empty ring or one live tag.
  task phase_sparse(int cycles);
    offer_pct = 90;
    pair_pct  = 80;
    alloc_pct = 30;
    run_cycles(cycles);
    alloc_pct = 80;
  endtask

  task phase_disabled(int cycles);
    offer_pct  = 90;
    pair_pct   = 70;
    enable_now = 1'b0;
    run_cycles(cycles);
    enable_now = 1'b1;
  endtask

  task phase_drain(int limit);
    int waited = 0;
    offer_pct = 0;
    foreach (lanes[j]) begin
      lanes[j].starve_until = 0;
      lanes[j].take_pct = 100;
      lanes[j].pair_pct = 100;
      lanes[j].now_pct = 50;
      lanes[j].delay_max = 3;
      lanes[j].entries = LANE_MAX;
    end
    while (waited < limit && (model.level() != 0 || in_t1.size() != 0)) begin
      cycle_once();
      waited++;
    end
    run_cycles(4);
    check(model.level() == 0 && vif.pn_trn_uq_level_next === '0, "queue drained");
    foreach (lanes[j]) begin
      check(lanes[j].taken == model.pushed && lanes[j].idle(), $sformatf(
            "lane %0d took %0d of %0d updates", j, lanes[j].taken, model.pushed));
    end
  endtask

  // Lanes filled by long waits
  task phase_full_lanes(int cycles);
    offer_pct = 90;
    pair_pct  = 70;
    foreach (lanes[j]) begin
      lanes[j].take_pct  = 100;
      lanes[j].pair_pct  = 100;
      lanes[j].now_pct   = $urandom_range(1, 0) * 20;
      lanes[j].join_pct  = $urandom_range(100, 30);
      lanes[j].delay_max = $urandom_range(30, 8);
      lanes[j].entries   = $urandom_range(2, 1);
    end
    run_cycles(cycles);
  endtask

  // Reset with lanes waiting
  function bit lanes_waiting();
    foreach (lanes[j]) if (!lanes[j].idle()) return 1'b1;
    return 1'b0;
  endfunction

  task phase_reset_busy(int limit);
    int waited = 0;
    while (waited < limit && !(lanes_waiting() && model.level() > 0)) begin
      cycle_once();
      waited++;
    end
    if (lanes_waiting() && model.level() > 0) cov_reset_waiting++;
    phase_reset(2, 9);
  endtask

  function void check_coverage();
    int deferred = 0;
    int joins = 0;
    int refusals = 0;
    foreach (lanes[j]) begin
      deferred += lanes[j].deferred;
      joins += lanes[j].joins;
      refusals += lanes[j].refusals;
    end
    check(cov_pairs > 0, "no cycle with two commits");
    check(cov_full > 0, "queue never full");
    check(cov_credit_stall > 0, "no stall from credits");
    check(cov_two_pushes > 0, "no cycle with two pushes");
    check(cov_two_frees > 0, "no cycle with two frees");
    check(cov_weak_trains > 0, "no training on a weak correct prediction");
    check(cov_wrong_trains > 0, "no training on a misprediction");
    check(cov_skips > 0, "no commit without training");
    check(cov_disabled > 0, "no commit while disabled");
    check(cov_boundary > 0, "no |y| at THETA or THETA + 1");
    check(cov_starved > 0, "no starved lane behind a full column");
    check(cov_wait_first > 0, "no oldest entry held by a wait bit alone");
    check(cov_wait_second > 0, "no second entry held by a wait bit alone");
    check(cov_reset_waiting > 0, "no reset with deferred ops");
    check(cov_no_live_0 > 0, "no commit offered with no live tag");
    check(cov_no_live_1 > 0, "no pair offered with one live tag");
    check(cov_held_reset > 0, "no commit held across a reset");
    check(joins > 0, "no op joined a waiting entry");
    check(refusals > 0, "no op refused by a full lane");
    $display("pairs %0d, full %0d, credit stalls %0d, two pushes %0d, two frees %0d", cov_pairs,
             cov_full, cov_credit_stall, cov_two_pushes, cov_two_frees);
    $display("starved %0d, boundary %0d", cov_starved, cov_boundary);
    $display("deferred %0d, joins %0d, refusals %0d, held by wait first %0d second %0d", deferred,
             joins, refusals, cov_wait_first, cov_wait_second);
    $display("trains weak %0d wrong %0d, skips %0d, disabled %0d, updates %0d", cov_weak_trains,
             cov_wrong_trains, cov_skips, cov_disabled, model.pushed);
    $display("no live tag for slot 0 %0d, slot 1 %0d, held across reset %0d", cov_no_live_0,
             cov_no_live_1, cov_held_reset);
  endfunction

  task run();
    phase_reset(4, 30);
    phase_random(3000);
    phase_sparse(1000);
    phase_starved(4);
    phase_disabled(300);
    phase_settings(2000);
    phase_full_lanes(1500);
    phase_drain(5000);
    phase_reset(3, 12);
    phase_random(1000);
    phase_full_lanes(500);
    phase_reset_busy(200);
    phase_random(1000);
    phase_starved(2);
    phase_settings(1000);
    phase_drain(5000);
    check_coverage();
  endtask
endclass

module tb_trn;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  trn_if bus (.clk(clk));

  pn_trn #(
      .H     (H),
      .LOG2N (LOG2N),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (bus.rst_n),
      .pn_cmt_valid        (bus.pn_cmt_valid),
      .pn_cmt_ready        (bus.pn_cmt_ready),
      .pn_cmt_tag          (bus.pn_cmt_tag),
      .pn_cmt_taken        (bus.pn_cmt_taken),
      .pn_wgt_sweep        (bus.pn_wgt_sweep),
      .pn_csr_enable       (bus.pn_csr_enable),
      .pn_csr_theta        (bus.pn_csr_theta),
      .pn_trn_cmt_fire_t0  (bus.pn_trn_cmt_fire_t0),
      .pn_trk_live_q       (bus.pn_trk_live_q),
      .pn_trk_cmt_row_t1   (bus.pn_trk_cmt_row_t1),
      .pn_trk_cmt_y_t1     (bus.pn_trk_cmt_y_t1),
      .pn_trk_cmt_dir_t1   (bus.pn_trk_cmt_dir_t1),
      .pn_trk_cmt_pwgt_t1  (bus.pn_trk_cmt_pwgt_t1),
      .pn_trn_r_next       (bus.pn_trn_r_next),
      .pn_trn_g_next       (bus.pn_trn_g_next),
      .pn_trn_r_q          (bus.pn_trn_r_q),
      .pn_trn_g_q          (bus.pn_trn_g_q),
      .pn_trn_op_valid_q   (bus.pn_trn_op_valid_q),
      .pn_trn_op_row_q     (bus.pn_trn_op_row_q),
      .pn_trn_op_inc_q     (bus.pn_trn_op_inc_q),
      .pn_trn_op_entry_q   (bus.pn_trn_op_entry_q),
      .pn_wgt_op_take      (bus.pn_wgt_op_take),
      .pn_wgt_wait_q       (bus.pn_wgt_wait_q),
      .pn_trn_uq_level_next(bus.pn_trn_uq_level_next),
      .pn_trn_ev_cmt       (bus.pn_trn_ev_cmt),
      .pn_trn_ev_misp      (bus.pn_trn_ev_misp),
      .pn_trn_ev_stall     (bus.pn_trn_ev_stall)
  );

  initial begin
    trn_env env;
    bus.rst_n = 1'b0;
    bus.pn_cmt_valid = '0;
    bus.pn_cmt_taken = '0;
    bus.pn_cmt_tag = '0;
    bus.pn_wgt_sweep = 1'b1;
    bus.pn_csr_enable = 1'b1;
    bus.pn_csr_theta = THETA_W'(THETA_RST);
    bus.pn_trk_live_q = '0;
    bus.pn_trk_cmt_row_t1 = '0;
    bus.pn_trk_cmt_y_t1 = '0;
    bus.pn_trk_cmt_dir_t1 = '0;
    bus.pn_trk_cmt_pwgt_t1 = '0;
    bus.pn_wgt_op_take = '0;
    bus.pn_wgt_wait_q = '0;
    env = new(bus);
    env.run();
    if (env.errors == 0 && env.checks > 0) begin
      $display("TEST PASSED: %0d checks", env.checks);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", env.errors, env.checks);
    end
  end

endmodule
