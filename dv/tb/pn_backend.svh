class pn_branch;
  int      tag;
  bit      d;
  int      y;
  longint  resp_cycle;
  longint  due;
  bit      outcome;
  bit      resolved;
  pn_block blk;
endclass

typedef struct {
  int tag;
  bit taken;
} pn_forced_res_t;

class pn_backend;
  pn_cfg          cfg;
  pn_fetch        fetch;

  // KNOBS (PERCENT OR PER MILLE)
  int             p_misp = 12;
  int             p_taken = -1;         // outcomes independent of d when set
  int             delay_min = 1;
  int             delay_max = 24;
  int             p_res2 = 60;
  int             p_sqa_pm = 15;
  int             p_flush_pm = 3;
  int             p_commit = 85;
  int             p_commit2 = 70;
  int             p_hold = 70;
  bit             resolve_on = 1;
  bit             commit_on = 1;
  bit             sqa_on = 1;
  bit             flush_on = 1;

  // NEXT-CYCLE DIRECTED ACTIONS
  pn_forced_res_t force_res[$];
  bit             force_sqa_valid;
  int             force_sqa_tag;
  bit             force_flush;
  int             force_commit = -1;
  int             stale_tag = -1;       // a resolution or squash-after of a tag that is not live
  bit             stale_sqa;

  // RAW COMMIT
  // Driven in every cycle, through a reset too, until it transfers outside
  // reset, or up to raw_cmt_until when that is set, whatever the live
  // branches are.
  bit             raw_cmt_on;
  bit [1:0]       raw_cmt_valid;
  int             raw_cmt_tag[2];
  bit [1:0]       raw_cmt_taken;
  longint         raw_cmt_until = -1;
  longint         raw_cmt_cycle = -1;   // cycle it first transferred

  // RAW RESOLUTIONS AND SQUASH-AFTER
  // Driven in every cycle up to raw_evt_until, through a reset too, whatever
  // the live branches are.
  bit [1:0]       raw_res_valid;
  int             raw_res_tag[2];
  bit [1:0]       raw_res_taken;
  bit             raw_sqa_valid;
  int             raw_sqa_tag;
  longint         raw_evt_until = -1;

  pn_branch       live_q[$];
  bit             cmt_pending;
  int             n_res;
  int             n_misp;
  int             n_sqa;
  int             n_flush;
  int             n_commit;
  int             n_forced_dropped;
  int             n_stale;
  longint         commit_latency[$];    // acceptance of the block to commit
  longint         last_commit_cycle;

  function new(pn_cfg cfg, pn_fetch fetch);
    this.cfg = cfg;
    this.fetch = fetch;
  endfunction

  function void reset();
    live_q.delete();
    force_res.delete();
    force_sqa_valid = 0;
    force_flush = 0;
    force_commit = -1;
    cmt_pending = 0;
  endfunction

  function int index_of(int tag);
    foreach (live_q[i]) if (live_q[i].tag == tag) return i;
    return -1;
  endfunction

  // Random unresolved branch by age
  function int pick_unresolved(longint c, int lo, int hi);
    int cand[$];
    for (int i = lo; i <= hi && i < live_q.size(); i++)
      if (!live_q[i].resolved && live_q[i].resp_cycle < c) cand.push_back(i);
    return cand.size() ? cand[$urandom_range(0, cand.size() - 1)] : -1;
  endfunction

  function void add_response(pn_sample_t s);
    pn_block blk = fetch.block_at(s.cycle - 2);
    for (int k = 0; k < 2; k++) begin
      pn_branch b;
      if (!s.rsp_slot_valid[k]) continue;
      b = new();
      b.tag = int'(s.rsp_tag[k]);
      b.d = s.rsp_taken[k];
      b.y = sext14(s.rsp_y[k*14+:14]);
      b.resp_cycle = s.cycle;
      b.blk = blk;
      b.due = s.cycle + $urandom_range(delay_min, delay_max);
      if (blk != null && blk.outcome_set) b.outcome = blk.outcome[k];
      else if (p_taken >= 0) b.outcome = $urandom_range(0, 99) < p_taken;
      else b.outcome = ($urandom_range(0, 99) < p_misp) ? !b.d : b.d;
      live_q.push_back(b);
    end
  endfunction

  // Responses join first, then the winner squashes younger branches, then
  // commits retire.
  function void observe(pn_sample_t s);
    int w = -1;
    int ncmt = 0;
    if (s.in_reset) begin
      reset();
      return;
    end
    if (s.rsp_valid) add_response(s);
    for (int p = 0; p < 2; p++) begin
      int i;
      if (!s.res_valid[p]) continue;
      i = index_of(int'(s.res_tag[p]));
      if (i < 0) continue;
      live_q[i].resolved = 1;
      n_res++;
      if (s.res_taken[p] != live_q[i].d) begin
        n_misp++;
        if (w < 0 || i < w) w = i;
      end
    end
    if (s.sqa_valid) begin
      int i = index_of(int'(s.sqa_tag));
      if (i >= 0) begin
        n_sqa++;
        if (w < 0 || i < w) w = i;
      end
    end
    // A commit slot without a live branch is ignored.
    if (s.cmt_valid[0] && s.cmt_ready) begin
      ncmt = s.cmt_valid[1] ? 2 : 1;
      if (raw_cmt_on) begin
        if (raw_cmt_cycle < 0) raw_cmt_cycle = s.cycle;
        if (raw_cmt_until < 0) raw_cmt_on = 0;
      end
      if (ncmt > live_q.size()) ncmt = live_q.size();
    end
    if (raw_cmt_on && raw_cmt_until >= 0 && s.cycle >= raw_cmt_until) raw_cmt_on = 0;
    if (ncmt > 0) begin
      last_commit_cycle = s.cycle;
      for (int k = 0; k < ncmt && k < live_q.size(); k++)
        if (live_q[k].blk != null) commit_latency.push_back(s.cycle - live_q[k].blk.accept_cycle);
    end
    if (s.flush) begin
      n_flush++;
      repeat (ncmt) void'(live_q.pop_front());
      live_q.delete();
    end else begin
      if (w >= 0) live_q = live_q[0:w];
      repeat (ncmt) void'(live_q.pop_front());
    end
    n_commit += ncmt;
  endfunction

  function void plan(longint c, ref pn_drive_t d, output bit redirect_planned, output bit flush_planned);
    int res_i[$];
    int sqa_i = -1;
    int w = -1;
    int ncmt;
    redirect_planned = 0;
    d.flush = force_flush || (flush_on && $urandom_range(0, 999) < p_flush_pm && live_q.size() > 0);
    flush_planned = d.flush;
    force_flush = 0;

    // Resolutions
    // A directed action is dropped if its branch was squashed or resolved meanwhile.
    foreach (force_res[k]) begin
      int i = index_of(force_res[k].tag);
      if (i < 0 || live_q[i].resolved || live_q[i].resp_cycle >= c) begin
        n_forced_dropped++;
        continue;
      end
      live_q[i].outcome = force_res[k].taken;
      res_i.push_back(i);
    end
    force_res.delete();
    if (resolve_on && res_i.size() == 0) begin
      int cand[$];
      foreach (live_q[i]) if (!live_q[i].resolved && live_q[i].resp_cycle < c && live_q[i].due <= c) cand.push_back(i);
      cand.shuffle();
      if (cand.size() > 0) res_i.push_back(cand[0]);
      if (cand.size() > 1 && $urandom_range(0, 99) < p_res2) res_i.push_back(cand[1]);
    end
    d.res_valid = 0;
    foreach (res_i[k]) begin
      pn_branch b = live_q[res_i[k]];
      d.res_valid[k] = 1;
      d.res_tag[k] = 6'(b.tag);
      d.res_taken[k] = b.outcome;
      if (b.outcome != b.d && (w < 0 || res_i[k] < w)) w = res_i[k];
    end

    // Squash-after event
    d.sqa_valid = 0;
    if (force_sqa_valid) begin
      sqa_i = index_of(force_sqa_tag);
      if (sqa_i >= 0 && live_q[sqa_i].resp_cycle >= c) sqa_i = -1;
      if (sqa_i < 0) n_forced_dropped++;
    end
    else if (sqa_on && $urandom_range(0, 999) < p_sqa_pm) begin
      int cand[$];
      foreach (live_q[i]) if (live_q[i].resp_cycle < c) cand.push_back(i);
      if (cand.size() > 0) sqa_i = cand[$urandom_range(0, cand.size() - 1)];
    end
    force_sqa_valid = 0;
    if (sqa_i >= 0) begin
      d.sqa_valid = 1;
      d.sqa_tag = 6'(live_q[sqa_i].tag);
      if (w < 0 || sqa_i < w) w = sqa_i;
    end
    if (stale_tag >= 0) begin
      if (stale_sqa && !d.sqa_valid) begin
        d.sqa_valid = 1;
        d.sqa_tag = 6'(stale_tag);
        n_stale++;
      end else if (!d.res_valid[1]) begin
        int p = d.res_valid[0] ? 1 : 0;
        d.res_valid[p] = 1;
        d.res_tag[p] = 6'(stale_tag);
        d.res_taken[p] = 1'($urandom);
        n_stale++;
      end
      stale_tag = -1;
    end
    redirect_planned = w >= 0 && !d.flush;

    // Commits that survive this cycle
    ncmt = 0;
    for (int i = 0; i < 2 && i < live_q.size(); i++) begin
      bit resolved_now = live_q[i].resolved;
      foreach (res_i[k]) if (res_i[k] == i) resolved_now = 1;
      if (!resolved_now || (w >= 0 && i > w)) break;
      ncmt++;
    end
    if (force_commit >= 0) begin
      if (force_commit > ncmt) n_forced_dropped++;
      else ncmt = force_commit;
      force_commit = -1;
    end else if (!commit_on) ncmt = 0;
    else if (cmt_pending && $urandom_range(0, 99) < p_hold) ncmt = ncmt;
    else if ($urandom_range(0, 99) >= p_commit) ncmt = 0;
    else if (ncmt == 2 && $urandom_range(0, 99) >= p_commit2) ncmt = 1;
    d.cmt_valid = 0;
    for (int i = 0; i < ncmt; i++) begin
      d.cmt_valid[i] = 1;
      d.cmt_tag[i] = 6'(live_q[i].tag);
      d.cmt_taken[i] = live_q[i].outcome;
    end
    cmt_pending = ncmt > 0;
    if (raw_cmt_on) begin
      d.cmt_valid = raw_cmt_valid;
      for (int k = 0; k < 2; k++) d.cmt_tag[k] = 6'(raw_cmt_tag[k]);
      d.cmt_taken = raw_cmt_taken;
      cmt_pending = 0;
    end
    if (c <= raw_evt_until) begin
      d.res_valid = raw_res_valid;
      for (int k = 0; k < 2; k++) d.res_tag[k] = 6'(raw_res_tag[k]);
      d.res_taken = raw_res_taken;
      d.sqa_valid = raw_sqa_valid;
      d.sqa_tag = 6'(raw_sqa_tag);
    end
  endfunction

  function void hold_commit(bit [1:0] valid, int tag0, int tag1, bit [1:0] taken);
    raw_cmt_on = 1;
    raw_cmt_valid = valid;
    raw_cmt_tag[0] = tag0;
    raw_cmt_tag[1] = tag1;
    raw_cmt_taken = taken;
    raw_cmt_until = -1;
    raw_cmt_cycle = -1;
  endfunction

  function void hold_events(bit [1:0] res_valid, int res_tag0, int res_tag1, bit [1:0] res_taken, bit sqa_valid,
                            int sqa_tag, longint last_cycle);
    raw_res_valid = res_valid;
    raw_res_tag[0] = res_tag0;
    raw_res_tag[1] = res_tag1;
    raw_res_taken = res_taken;
    raw_sqa_valid = sqa_valid;
    raw_sqa_tag = sqa_tag;
    raw_evt_until = last_cycle;
  endfunction
endclass
