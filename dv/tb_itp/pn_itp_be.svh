class pn_itp_be_branch;
  int          tag;
  pn_itp_block blk;
  longint      rsp_cycle;
  longint      res_due;
  longint      cmt_due;
  bit          resolved;
  bit          hit;
  bit [37:0]   answered;
  bit [37:0]   actual;
  bit [37:0]   followed;
endclass

typedef struct {
  int        tag;
  bit [37:0] target;
  bit        redirect;
} pn_itp_res_t;

// The core side: resolutions after a random delay, squash events, flushes
// and in-order commits, planned one cycle ahead within the protocol.
class pn_itp_be;
  pn_itp_cfg       cfg;
  pn_itp_fe        fe;
  pn_itp_model     model;

  // KNOBS (PERCENT OR PER MILLE)
  int              res_delay_min = 1;
  int              res_delay_max = 20;
  int              cmt_delay_min = 2;
  int              cmt_delay_max = 30;
  int              p_res2 = 50;
  int              p_commit = 85;
  int              p_commit2 = 70;
  int              p_sqa_pm = 10;
  int              p_sqall_pm = 10;
  int              p_flush_pm = 3;
  int              p_pause_pm = 0;      // starts a pause of 5 to 80 cycles without commits
  int              target_pool = 3;     // actual targets a PC can have
  int              p_btb_right = 50;
  bit              resolve_on = 1;
  bit              commit_on = 1;
  bit              events_on = 1;
  bit              hold_across_reset;
  int              stale_cycles;        // cycles after a reset with held traffic
  bit [37:0]       salt;

  // NEXT-CYCLE DIRECTED ACTIONS
  pn_itp_res_t     force_res[$];
  int              force_sqa_tag = -1;
  bit              force_sqall;
  bit              force_flush;
  int              force_ncmt = -1;
  int              force_cmt_valid = -1; // commit slots as given, tags in force_cmt_tag
  int              force_cmt_tag[2];

  pn_itp_be_branch live_q[$];
  pn_itp_be_branch stale_q[$];
  int              pause_left;

  // COUNTS
  int              n_res;
  int              n_redirect;
  int              n_sqa;
  int              n_sqall;
  int              n_flush;
  int              n_commit;
  int              n_stale;
  int              n_dropped;
  longint          last_commit_cycle;
  longint          latency_sum;         // acceptance to commit

  function new(pn_itp_cfg cfg, pn_itp_fe fe, pn_itp_model model);
    this.cfg = cfg;
    this.fe = fe;
    this.model = model;
    salt = {6'($urandom), $urandom};
  endfunction

  function void quiet();
    p_sqa_pm = 0;
    p_sqall_pm = 0;
    p_flush_pm = 0;
  endfunction

  function int index_of(int tag);
    foreach (live_q[i]) if (live_q[i].tag == tag) return i;
    return -1;
  endfunction

  // Actual target of a drawn pool
  function bit [37:0] pool_target(bit [37:0] pc, int r);
    bit [37:0] t = pc ^ salt ^ (38'h15_5a3c_96e1 * 38'(r + 1));
    return t;
  endfunction

  function void add_response(pn_itp_sample_t s);
    pn_itp_block blk = fe.block_at(s.cycle - 2);
    pn_itp_be_branch b = new();
    if (blk == null) begin
      blk = new();
      blk.ind = 1;
    end
    b.tag = int'(s.rsp_tag);
    b.blk = blk;
    b.rsp_cycle = s.cycle;
    b.res_due = s.cycle + $urandom_range(res_delay_min, res_delay_max);
    b.cmt_due = s.cycle + $urandom_range(cmt_delay_min, cmt_delay_max);
    b.hit = s.rsp_hit;
    b.answered = s.rsp_target;
    if (blk.actual_set) b.actual = blk.actual;
    else b.actual = pool_target(blk.pc(), $urandom_range(0, target_pool - 1));
    if (b.hit) b.followed = b.answered;
    else if (blk.btb_set) b.followed = blk.btb;
    else if ($urandom_range(0, 99) < p_btb_right) b.followed = b.actual;
    else b.followed = b.actual ^ 38'(1 + $urandom_range(0, 1000));
    blk.rsp_cycle = s.cycle;
    blk.tag = b.tag;
    blk.hit = b.hit;
    blk.confident = s.rsp_strong;
    blk.target = b.answered;
    blk.followed = b.followed;
    blk.misp = b.followed != b.actual;
    if (!blk.actual_set) blk.actual = b.actual;
    live_q.push_back(b);
    if (fe.source != null) fe.source.answered(blk);
  endfunction

  // The model's events of the cycle decide what survives.
  function void observe(pn_itp_sample_t s);
    if (s.in_reset) begin
      if (hold_across_reset && live_q.size() > 0) begin
        stale_q = live_q;
        stale_cycles = 400;
      end
      live_q.delete();
      return;
    end
    if (s.rsp_valid && s.rsp_slot_valid) add_response(s);
    if (model.ev_kind == 4) begin
      repeat (model.ev_ncmt) retire(s.cycle);
      foreach (live_q[i]) live_q[i].blk.killed = 1;
      live_q.delete();
      if (fe.source != null) fe.source.recover(s.cycle, null, 4);
      return;
    end
    if (model.ev_kind != 0) begin
      pn_itp_block w = null;
      int i = model.ev_kind == 3 ? -1 : index_of(model.ev_tag);
      if (i >= 0) w = live_q[i].blk;
      while (live_q.size() > model.ev_keep) begin
        live_q[$].blk.killed = 1;
        void'(live_q.pop_back());
      end
      repeat (model.ev_ncmt) retire(s.cycle);
      if (fe.source != null) fe.source.recover(s.cycle, w, model.ev_kind);
      return;
    end
    repeat (model.ev_ncmt) retire(s.cycle);
  endfunction

  function void retire(longint c);
    pn_itp_be_branch b;
    if (live_q.size() == 0) return;
    b = live_q.pop_front();
    n_commit++;
    last_commit_cycle = c;
    if (b.blk.accept_cycle >= 0) latency_sum += c - b.blk.accept_cycle;
    if (fe.source != null) fe.source.committed(b.blk);
  endfunction

  function void plan(longint c, ref pn_itp_drive_t d, output bit event_planned);
    int res_i[$];
    int sqa_i = -1;
    bit sqall;
    int limit = cfg.ring + 1;           // smallest S of the redirects and the squash-after
    int ncmt;

    // FLUSH
    d.flush = force_flush || (events_on && $urandom_range(0, 999) < p_flush_pm && live_q.size() > 0);
    force_flush = 0;

    // RESOLUTIONS
    // A directed resolution is dropped if its branch is gone or not yet answered.
    foreach (force_res[k]) begin
      int i = index_of(force_res[k].tag);
      if (i < 0 || live_q[i].resolved || live_q[i].rsp_cycle >= c || res_i.size() == 2) begin
        n_dropped++;
        continue;
      end
      live_q[i].actual = force_res[k].target;
      live_q[i].followed = force_res[k].redirect ? ~force_res[k].target : force_res[k].target;
      res_i.push_back(i);
    end
    force_res.delete();
    if (resolve_on && res_i.size() == 0) begin
      int cand[$];
      foreach (live_q[i]) if (!live_q[i].resolved && live_q[i].rsp_cycle < c && live_q[i].res_due <= c) cand.push_back(i);
      cand.shuffle();
      if (cand.size() > 0) res_i.push_back(cand[0]);
      if (cand.size() > 1 && $urandom_range(0, 99) < p_res2) res_i.push_back(cand[1]);
      if (res_i.size() == 2 && $urandom_range(0, 1)) res_i.reverse();
    end
    d.res_valid = 0;
    foreach (res_i[k]) begin
      pn_itp_be_branch b = live_q[res_i[k]];
      d.res_valid[k] = 1;
      d.res_tag[k] = 8'(b.tag);
      d.res_target[k] = b.actual;
      d.res_redirect[k] = b.followed != b.actual;
      if (d.res_redirect[k] && res_i[k] + 1 < limit) limit = res_i[k] + 1;
      b.resolved = 1;
      b.blk.misp = b.followed != b.actual;
      n_res++;
      if (d.res_redirect[k]) n_redirect++;
    end

    // SQUASH-AFTER AND SQUASH-ALL
    if (force_sqa_tag >= 0) begin
      sqa_i = index_of(force_sqa_tag);
      if (sqa_i >= 0 && live_q[sqa_i].rsp_cycle >= c) sqa_i = -1;
      if (sqa_i < 0) n_dropped++;
    end else if (events_on && !force_sqall && $urandom_range(0, 999) < p_sqa_pm) begin
      int cand[$];
      foreach (live_q[i]) if (live_q[i].rsp_cycle < c) cand.push_back(i);
      if (cand.size() > 0) sqa_i = cand[$urandom_range(0, cand.size() - 1)];
    end
    force_sqa_tag = -1;
    sqall = sqa_i < 0 && (force_sqall || (events_on && $urandom_range(0, 999) < p_sqall_pm));
    force_sqall = 0;
    d.sqa_valid = sqa_i >= 0 || sqall;
    d.sqa_all = sqall;
    d.sqa_tag = sqa_i >= 0 ? 8'(live_q[sqa_i].tag) : 8'($urandom_range(0, cfg.ring - 1));
    if (sqa_i >= 0) begin
      if (sqa_i + 1 < limit) limit = sqa_i + 1;
      n_sqa++;
    end
    if (sqall) n_sqall++;

    // COMMITS
    // No commit beyond the survivors of a redirect or squash-after.
    if (pause_left > 0) pause_left--;
    else if (events_on && $urandom_range(0, 999) < p_pause_pm) pause_left = $urandom_range(5, 80);
    ncmt = 0;
    for (int i = 0; i < 2 && i < live_q.size() && i < limit; i++) begin
      if (!live_q[i].resolved || live_q[i].cmt_due > c) break;
      ncmt++;
    end
    if (force_ncmt >= 0) begin
      if (force_ncmt > ncmt) begin
        n_dropped++;
        force_ncmt = ncmt;
      end
      ncmt = force_ncmt;
      force_ncmt = -1;
    end else if (!commit_on || pause_left > 0) ncmt = 0;
    else if ($urandom_range(0, 99) >= p_commit) ncmt = 0;
    else if (ncmt == 2 && $urandom_range(0, 99) >= p_commit2) ncmt = 1;
    d.cmt_valid = 0;
    for (int i = 0; i < ncmt; i++) begin
      d.cmt_valid[i] = 1;
      d.cmt_tag[i] = 8'(live_q[i].tag);
      d.cmt_target[i] = live_q[i].actual;
    end
    if (force_cmt_valid >= 0) begin
      d.cmt_valid = 2'(force_cmt_valid);
      for (int k = 0; k < 2; k++) begin
        int i = index_of(force_cmt_tag[k]);
        d.cmt_tag[k] = 8'(force_cmt_tag[k]);
        d.cmt_target[k] = i >= 0 ? live_q[i].actual : '0;
      end
      force_cmt_valid = -1;
    end

    if (d.flush) n_flush++;
    event_planned = d.flush || sqall || limit <= cfg.ring;
    if (stale_cycles > 0) begin
      stale_cycles--;
      add_stale(d);
    end
  endfunction

  // Held traffic of branches from before a reset, on free ports only, and
  // only until the first branch after the reset is allocated.
  function void add_stale(ref pn_itp_drive_t d);
    pn_itp_be_branch b;
    if (model.n_allocated > 0) begin
      stale_cycles = 0;
      stale_q.delete();
    end
    if (stale_q.size() == 0) return;
    b = stale_q[$urandom_range(0, stale_q.size() - 1)];
    if (model.age_of(b.tag) >= 0) return;
    case ($urandom_range(0, 2))
      0: if (d.cmt_valid == 0) begin
        d.cmt_valid = 2'b01;
        d.cmt_tag[0] = 8'(b.tag);
        d.cmt_target[0] = b.actual;
        n_stale++;
      end
      1: if (d.res_valid[1] == 0) begin
        d.res_valid[1] = 1;
        d.res_tag[1] = 8'(b.tag);
        d.res_target[1] = ~b.followed;
        d.res_redirect[1] = 1;
        n_stale++;
      end
      default: if (!d.sqa_valid) begin
        d.sqa_valid = 1;
        d.sqa_all = 0;
        d.sqa_tag = 8'(b.tag);
        n_stale++;
      end
    endcase
  endfunction
endclass
