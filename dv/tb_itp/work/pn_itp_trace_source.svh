// TRACE SOURCE
// A block holds a trace branch with probability 1 / (1 + gap_mean), and the
// blocks between run on from the last target. A branch whose followed target
// is wrong sends fetch down a wrong path until its redirect, and every event
// restarts the trace after its youngest survivor.
class pn_itp_trace_source extends pn_itp_source;
  pn_itp_env env;
  pn_itp_itrace trace;
  int branches;  // trace branches in use
  int gap[];  // blocks without a branch before branch i
  bit [37:0] btb[];  // last-target prediction of branch i
  int gap_mean = 3;  // 25% of the blocks hold a branch
  int warmup = 10000;
  bit as_predicted;  // every branch resolves to its answer
  int p_sqall_pm;  // squash-alls injected without commits

  // POSITION
  int pos;  // next trace branch
  int filled;  // blocks offered before it
  bit wrong;
  int wrong_from;  // mispredicted branch that opened the wrong path
  pn_itp_block wrong_branch;
  bit [38:0] wrong_addr;

  // PLANNED EVENT
  int plan_kind;
  pn_itp_block plan_winner;
  pn_itp_block corrected_block;

  // RESULTS
  int last_committed = -1;
  longint committed_branches;
  longint answered_right;  // trace branches committed with a hit on their target
  longint counted;  // after the warm-up
  longint counted_right;
  longint wrong_blocks;
  longint events[5];
  longint corrected_accepted;
  longint corrected_waiting;
  longint misordered;

  function new(pn_itp_env env, pn_itp_itrace trace, int branches);
    pn_itp_last_target last_target = new();
    this.env = env;
    this.trace = trace;
    this.branches = branches;
    gap = new[branches];
    btb = new[branches];
    foreach (gap[i]) begin
      gap[i] = 0;
      while ($urandom_range(0, gap_mean) != 0) gap[i]++;
      btb[i] = last_target.predict(trace.pc[i][38:1]);
      last_target.update(trace.pc[i][38:1], trace.target[i][38:1]);
    end
  endfunction

  // Trims the trace to exactly this many blocks.
  function void limit_blocks(int blocks);
    int total = 0;
    for (int i = 0; i < branches; i++) begin
      if (total + gap[i] + 1 >= blocks) begin
        gap[i]   = blocks - total - 1;
        branches = i + 1;
        break;
      end
      total += gap[i] + 1;
    end
  endfunction

  // BLOCKS
  function pn_itp_block filler(int i, int j);
    bit [38:0] base;
    pn_itp_block b;
    if (i == 0) base = {trace.pc[0][38:5], 5'b0} - 39'(32 * gap[0]);
    else base = {trace.target[i-1][38:5], 5'b0};
    b = pn_itp_block::make(base + 39'(32 * j), 0, 4'(j));
    b.user = -1;
    return b;
  endfunction

  function pn_itp_block branch_block(int i);
    pn_itp_block b = pn_itp_block::make(
        {trace.pc[i][38:5], 5'b0}, 1, trace.pc[i][4:1], trace.target[i][38:1]
    );
    b.btb = btb[i];
    b.btb_set = 1;
    b.user = i;
    return b;
  endfunction

  function pn_itp_block wrong_block();
    pn_itp_block b;
    bit ind = $urandom_range(0, gap_mean) == 0;
    bit [3:0] offset = 4'($urandom);
    b = pn_itp_block::make(wrong_addr, ind, offset, {wrong_addr[38:5], offset} ^ 38'h2a_5a5a_5a5a);
    b.btb = b.actual;
    b.btb_set = ind;
    b.user = -1;
    wrong_addr += 39'd32;
    wrong_blocks++;
    return b;
  endfunction

  // EVENT OF THE CYCLE
  // The back end has planned this cycle, so the winner and the corrected
  // block follow from the drive, by the same rule as the model.
  function void plan_event();
    pn_itp_drive_t d = env.drv;
    int keep = env.cfg.ring + 1;
    plan_winner = null;
    plan_kind   = 0;
    if (d.flush) begin
      plan_kind = 4;
      return;
    end
    if (d.sqa_valid && d.sqa_all) begin
      if (d.cmt_valid != 0) env.sb.fail("trace source: squash-all planned with commits");
      plan_kind = 3;
      pos = last_committed + 1;
      filled = 0;
      wrong = 0;
      return;
    end
    for (int k = 0; k < 2; k++) begin
      int i;
      if (!d.res_valid[k] || !d.res_redirect[k]) continue;
      i = env.be.index_of(int'(d.res_tag[k]));
      if (i >= 0 && i + 1 < keep) begin
        keep = i + 1;
        plan_kind = 1;
      end
    end
    if (d.sqa_valid) begin
      int i = env.be.index_of(int'(d.sqa_tag));
      if (i >= 0 && i + 1 < keep) begin
        keep = i + 1;
        plan_kind = 2;
      end
    end
    if (plan_kind == 0) begin
      env.sb.fail("trace source: corrected block asked with no event planned");
      return;
    end
    plan_winner = env.be.live_q[keep-1].blk;
    if (plan_winner.user >= 0 && (!wrong || plan_winner.user < wrong_from ||
                                  (plan_kind == 1 && plan_winner.user == wrong_from))) begin
      pos = plan_winner.user + 1;
      filled = 0;
      wrong = 0;
    end else if (!wrong) begin
      env.sb.fail("trace source: event on the trace path with no older trace branch");
    end else if (plan_winner.user < 0 && plan_kind == 1) begin
      wrong_addr = {plan_winner.actual, 1'b0} & ~39'h1f;
    end
  endfunction

  virtual function pn_itp_block next(longint cycle, bit corrected);
    pn_itp_block b;
    corrected_block = null;
    if (corrected) begin
      plan_event();
      if (plan_kind == 4) return null;
    end else if (p_sqall_pm > 0 && !env.be.force_sqall && $urandom_range(0, 999) < p_sqall_pm) begin
      env.be.force_sqall = 1;
      env.be.force_ncmt  = 0;
    end

    if (wrong) b = wrong_block();
    else if (pos >= branches) b = null;
    else if (filled < gap[pos]) begin
      b = filler(pos, filled);
      filled++;
    end else begin
      b = branch_block(pos);
      pos++;
      filled = 0;
    end
    if (corrected) corrected_block = b;
    return b;
  endfunction

  virtual function void answered(pn_itp_block b);
    if (as_predicted) begin
      pn_itp_be_branch branch = env.be.live_q[$];
      branch.actual = branch.followed;
      b.actual = b.followed;
      b.misp = 0;
      return;
    end
    if (!wrong && b.user >= 0 && b.misp) begin
      wrong = 1;
      wrong_from = b.user;
      wrong_branch = b;
      wrong_addr = {b.followed, 1'b0} & ~39'h1f;
    end
  endfunction

  virtual function void recover(longint cycle, pn_itp_block winner, int kind);
    events[kind]++;
    if (kind != plan_kind || (kind <= 2 && winner != plan_winner))
      env.sb.fail("trace source: event differs from the one planned", $sformatf(
                  "kind %0d planned %0d", kind, plan_kind));
    if (kind == 4) begin
      pos = last_committed + 1;
      filled = 0;
      wrong = 0;
      return;
    end
    // A response in the event cycle may open a wrong path that the event
    // squashes at once.
    if (wrong && wrong_branch.killed) wrong = 0;
    if (corrected_block != null && corrected_block.accept_cycle == cycle) corrected_accepted++;
    else if (corrected_block != null) corrected_waiting++;
  endfunction

  virtual function void committed(pn_itp_block b);
    bit right = b.hit && b.target == b.actual;
    if (b.user != last_committed + 1) begin
      misordered++;
      env.sb.fail("trace source: commit off the trace path", $sformatf(
                  "branch %0d after %0d", b.user, last_committed));
      return;
    end
    last_committed = b.user;
    committed_branches++;
    if (right) answered_right++;
    if (b.user >= warmup) begin
      counted++;
      if (right) counted_right++;
    end
  endfunction

  virtual function bit done();
    return last_committed == branches - 1;
  endfunction

  function longint trace_block_count();
    longint total = 0;
    for (int i = 0; i < branches; i++) total += gap[i] + 1;
    return total;
  endfunction
endclass
