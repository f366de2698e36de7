// LOOKUP RECORD
// Levels: -1 none, 0 T0, k for Tk.
class pn_itp_look;
  longint        accept_cycle;
  bit            ind;
  bit [37:0]     pc;
  bit [63:0]     ckpt;
  int            t0_idx;
  pn_itp_entry_t t0e;
  int            idx[];
  bit [9:0]      tg[];
  pn_itp_entry_t e[];
  bit            tk_hit[];
  int            prov;
  int            alt;
  pn_itp_entry_t prov_e;
  pn_itp_entry_t alt_e;
  pn_itp_entry_t used_e;

  // ANSWER, SET IN P1
  bit            hit;
  bit [37:0]     target;
  bit            confident;
  bit [7:0]      chunk;
endclass

class pn_itp_branch;
  int         tag;
  pn_itp_look look;
  bit [7:0]   chunk;                    // final chunk once committed
  bit         fixed;                    // a redirect of it has won
endclass

class pn_itp_update;
  pn_itp_look look;
  bit [37:0]  target;
  longint     commit_cycle;
endclass

typedef struct {
  bit        valid;
  bit        slot_valid;
  bit        hit;
  bit [37:0] target;
  bit        confident;
  int        tag;
  longint    accept_cycle;
} pn_itp_rsp_t;

class pn_itp_model;
  pn_itp_cfg       cfg;
  pn_itp_sb        sb;
  bit              check_writes = 1;

  // TABLES
  pn_itp_entry_t   tab[][];             // [0] is T0, [k] is Tk
  bit              ubit[][];

  // HISTORY
  bit [63:0]       sph;
  bit [63:0]       cph;

  // RING, OLDEST FIRST
  pn_itp_branch    ring_q[$];
  int              head_tag;
  int              tail_tag;

  // PIPELINE
  pn_itp_look      p1;
  pn_itp_rsp_t     exp_rsp;
  pn_itp_branch    t1_q[$];             // commits in T1 this cycle
  bit [37:0]       t1_target[$];
  pn_itp_update    uq[$];
  bit              acc_prev;            // A of the ready formula
  int              ncmt_prev;           // K of the commit ready formula
  bit              flush_prev;

  // RESET AND SWEEP
  bit              in_reset_prev = 1;
  longint          sweep_first;
  longint          ready_from;

  // REGISTERS
  bit              enable;
  bit [31:0]       counter[5];
  int              counter_inc[5];      // events of this cycle
  int              ncmt_count_prev;
  bit              stall_prev;
  bit              apb_wait;
  bit [31:0]       apb_snap;
  bit              apb_done_prev;

  // EVENTS OF THE LAST CYCLE, FOR THE FRONT AND BACK END
  int              ev_kind;             // 0 none, 1 redirect, 2 squash-after, 3 squash-all, 4 flush
  int              ev_keep;             // survivors S
  int              ev_tag;
  int              ev_ncmt;

  // COUNTS
  longint          n_answers;
  longint          n_hits;
  longint          n_commits;
  longint          n_correct;
  longint          n_misp;
  longint          n_req_cycles;
  longint          n_accepted;
  longint          n_stall;
  longint          n_stall_flush;
  longint          n_events;
  longint          n_corrected;
  longint          n_bubbles;
  longint          n_ring_wait;
  longint          n_retire_stall;
  longint          n_updates;
  longint          n_allocated;         // tags allocated since reset

  // APPLY OF THIS CYCLE, FOR THE MEETING-POINT COVER
  int              applied_t0 = -1;
  int              applied_tk[];
  longint          last_apply_cycle = -10;
  int              last_apply_idx[];
  longint          last_commit_of_apply;
  bit [37:0]       last_target_of_apply;

  function new(pn_itp_cfg cfg, pn_itp_sb sb);
    this.cfg = cfg;
    this.sb = sb;
    tab = new[cfg.nt + 1];
    ubit = new[cfg.nt + 1];
    tab[0] = new[1 << cfg.t0_w];
    for (int k = 1; k <= cfg.nt; k++) begin
      tab[k] = new[1 << cfg.tab_w];
      ubit[k] = new[1 << cfg.tab_w];
    end
    applied_tk = new[cfg.nt + 1];
    last_apply_idx = new[cfg.nt + 1];
    reset_state();
  endfunction

  function void reset_state();
    foreach (tab[k, i]) tab[k][i] = '0;
    foreach (ubit[k, i]) ubit[k][i] = 0;
    sph = 0;
    cph = 0;
    ring_q.delete();
    head_tag = 0;
    tail_tag = 0;
    p1 = null;
    exp_rsp = '{default: 0};
    t1_q.delete();
    t1_target.delete();
    uq.delete();
    acc_prev = 0;
    ncmt_prev = 0;
    flush_prev = 0;
    enable = 1;
    foreach (counter[k]) counter[k] = 0;
    foreach (counter_inc[k]) counter_inc[k] = 0;
    ncmt_count_prev = 0;
    stall_prev = 0;
    apb_wait = 0;
    apb_done_prev = 0;
    ev_kind = 0;
    ev_ncmt = 0;
    n_allocated = 0;
  endfunction

  function void clear_stats();
    n_answers = 0;
    n_hits = 0;
    n_commits = 0;
    n_correct = 0;
    n_misp = 0;
    n_req_cycles = 0;
    n_accepted = 0;
    n_stall = 0;
    n_stall_flush = 0;
    n_events = 0;
    n_corrected = 0;
    n_bubbles = 0;
    n_ring_wait = 0;
    n_retire_stall = 0;
    n_updates = 0;
  endfunction

  // RING
  function int live_count();
    return ring_q.size();
  endfunction

  function int age_of(int tag);
    int age = (tag - head_tag) & (cfg.ring - 1);
    return (age < ring_q.size()) ? age : -1;
  endfunction

  function int pending_updates();
    return uq.size() + t1_q.size();
  endfunction

  function bit sweeping(longint c);
    return in_reset_prev || c < ready_from;
  endfunction

  // ALGORITHM
  function pn_itp_look lookup(bit [38:0] addr, bit ind, bit [3:0] offset, bit [63:0] h, longint c);
    pn_itp_look l = new();
    l.accept_cycle = c;
    l.ind = ind;
    l.pc = pn_itp_cfg::pc_of(addr, offset);
    l.ckpt = h;
    l.t0_idx = cfg.t0_index(l.pc);
    l.t0e = tab[0][l.t0_idx];
    l.idx = new[cfg.nt + 1];
    l.tg = new[cfg.nt + 1];
    l.e = new[cfg.nt + 1];
    l.tk_hit = new[cfg.nt + 1];
    l.prov = -1;
    for (int k = 1; k <= cfg.nt; k++) begin
      l.idx[k] = cfg.tk_index(k, l.pc, h);
      l.tg[k] = cfg.tk_tag(k, l.pc, h);
      l.e[k] = tab[k][l.idx[k]];
      l.tk_hit[k] = l.e[k].valid && l.e[k].tag == l.tg[k];
      if (l.tk_hit[k]) l.prov = k;
    end
    l.alt = -1;
    if (l.prov >= 1) begin
      for (int j = l.prov - 1; j >= 1 && l.alt < 0; j--) if (l.tk_hit[j]) l.alt = j;
      if (l.alt < 0 && l.t0e.valid) l.alt = 0;
      l.prov_e = l.e[l.prov];
    end else if (l.t0e.valid) begin
      l.prov = 0;
      l.prov_e = l.t0e;
    end
    if (l.alt == 0) l.alt_e = l.t0e;
    else if (l.alt > 0) l.alt_e = l.e[l.alt];
    l.used_e = (l.prov >= 1 && l.prov_e.ctr == 0 && l.alt >= 0) ? l.alt_e : l.prov_e;
    if (ind && c == last_apply_cycle) begin
      if (applied_t0 == l.t0_idx) sb.hit("lookup_sees_apply_t0");
      for (int k = 1; k <= cfg.nt; k++) if (applied_tk[k] == l.idx[k]) sb.hit("lookup_sees_apply_tk");
    end
    if (ind && l.prov >= 1 && l.prov_e.ctr == 0 && l.alt >= 0) sb.hit("answer_from_alternate");
    return l;
  endfunction

  // Answer in P1 with ENABLE of that cycle
  function void answer(pn_itp_look l);
    l.hit = enable && l.prov >= 0;
    l.target = l.hit ? l.used_e.target : '0;
    l.confident = l.hit && l.used_e.ctr == 2'd3;
    l.chunk = l.hit ? pn_itp_cfg::chunk(l.target) : 8'h0;
    if (l.ind && !enable) sb.hit("answer_disabled");
    if (l.ind && l.hit) sb.hit(l.prov >= 1 ? "answer_tagged" : "answer_t0");
  endfunction

  static function pn_itp_entry_t train(pn_itp_entry_t e, bit [37:0] a);
    if (e.target == a) begin
      if (e.ctr != 2'd3) e.ctr = e.ctr + 2'd1;
    end else if (e.ctr == 2'd0) e.target = a;
    else e.ctr = e.ctr - 2'd1;
    e.valid = 1;
    return e;
  endfunction

  // One update: table writes and u bits, applied to the model's tables.
  function void apply(pn_itp_update u, ref bit t0_we, ref pn_itp_entry_t t0_new, ref bit we[],
                      ref pn_itp_entry_t wnew[], ref bit uset[], ref bit uval[]);
    pn_itp_look l = u.look;
    bit [37:0] a = u.target;
    bit miss;
    t0_we = 0;
    foreach (we[k]) begin
      we[k] = 0;
      uset[k] = 0;
      uval[k] = 0;
    end

    // Provider
    if (l.prov >= 1) begin
      int k = l.prov;
      bit prov_right = l.prov_e.target == a;
      bit alt_right = l.alt >= 0 && l.alt_e.target == a;
      if (tab[k][l.idx[k]] != l.prov_e) sb.hit("provider_changed_since_lookup");
      we[k] = 1;
      wnew[k] = train(l.prov_e, a);
      wnew[k].tag = l.tg[k];
      if (prov_right && l.prov_e.ctr == 2'd3) sb.hit("ctr_saturated_up");
      if (!prov_right && l.prov_e.ctr == 2'd0) sb.hit("ctr_zero_takes_target");
      if (prov_right && !alt_right) begin
        uset[k] = 1;
        uval[k] = 1;
        sb.hit(ubit[k][l.idx[k]] ? "u_set_when_set" : "u_set");
      end else if (!prov_right && alt_right) begin
        uset[k] = 1;
        uval[k] = 0;
        sb.hit(ubit[k][l.idx[k]] ? "u_clear" : "u_clear_when_clear");
      end
    end else begin
      t0_we = 1;
      if (tab[0][l.t0_idx] != l.t0e) sb.hit("t0_changed_since_lookup");
      if (l.prov == 0) begin
        t0_new = train(l.t0e, a);
        if (l.t0e.target == a && l.t0e.ctr == 2'd3) sb.hit("t0_ctr_saturated_up");
        if (l.t0e.target != a && l.t0e.ctr == 2'd0) sb.hit("t0_ctr_zero_takes_target");
      end else begin
        t0_new = '0;
        t0_new.valid = 1;
        t0_new.target = a;
      end
      t0_new.tag = 0;
    end

    // Allocation in the two shortest longer tables with u = 0
    miss = !l.hit || l.target != a;
    if (miss && l.prov != cfg.nt) begin
      int start = l.prov >= 1 ? l.prov + 1 : 1;
      int found = 0;
      for (int j = start; j <= cfg.nt && found < 2; j++) begin
        if (ubit[j][l.idx[j]]) continue;
        we[j] = 1;
        wnew[j] = '0;
        wnew[j].valid = 1;
        wnew[j].tag = l.tg[j];
        wnew[j].target = a;
        uset[j] = 1;
        uval[j] = 0;
        if (j > start + found) sb.hit("allocate_past_useful");
        found++;
      end
      if (found == 2) sb.hit("allocate_two");
      else if (found == 1) sb.hit(cfg.nt - start >= 1 ? "allocate_one_of_two" : "allocate_last_table");
      else begin
        for (int j = start; j <= cfg.nt; j++) begin
          uset[j] = 1;
          uval[j] = 0;
        end
        sb.hit("alloc_all_u_set");
        if (start == 1) sb.hit("alloc_all_u_set_every_table");
      end
    end
  endfunction

  // CYCLE
  function void step(pn_itp_sample_t s);
    longint c = s.cycle;
    bit sw;
    bit accepted;
    bit cmt_transfer;
    int ncmt;
    int win_kind;
    int win_keep;
    int win_port;
    int win_age;
    bit [37:0] win_target;
    bit exp_req_ready;
    bit exp_cmt_ready;
    bit reg_ready;
    bit term;
    bit [63:0] cph_start;
    bit [63:0] sph_event;
    pn_itp_branch committed[$];
    pn_itp_branch t1_now[$];
    bit [37:0] t1_now_target[$];
    int start_live;

    sb.cycle = c;
    ev_kind = 0;
    ev_ncmt = 0;

    if (s.in_reset) begin
      reset_state();
      in_reset_prev = 1;
      // From a random start the synchronized reset can still be high at the
      // first edge, so the first cycle is not checked.
      if (c > 0) check_reset_outputs(s);
      return;
    end
    if (in_reset_prev) begin
      sweep_first = c;
      ready_from = c + cfg.sweep_cycles;
      in_reset_prev = 0;
    end
    sw = c < ready_from;
    if (!sw) n_req_cycles++;

    // REGISTERS, AS AT THE START OF THE CYCLE
    apb_cycle(s);

    // RESPONSE
    check_response(s);

    // COMMIT TAKE
    start_live = ring_q.size();
    ncmt = 0;
    cmt_transfer = !sw && s.in.cmt_valid[0] && s.cmt_ready;
    if (cmt_transfer) begin
      if (ring_q.size() > 0 && int'(s.in.cmt_tag[0]) == head_tag) begin
        ncmt = 1;
        if (s.in.cmt_valid[1] && ring_q.size() > 1 && int'(s.in.cmt_tag[1]) == cfg.tag_add(head_tag, 1)) ncmt = 2;
        else if (s.in.cmt_valid[1]) sb.hit("commit_slot1_ignored");
      end else sb.hit("commit_ignored");
    end

    // WINNER
    win_kind = 0;
    win_keep = 0;
    win_port = -1;
    if (!sw) begin
      int res_age[2];
      int sqa_age = -1;
      for (int p = 0; p < 2; p++) begin
        res_age[p] = -1;
        if (!s.in.res_valid[p]) continue;
        if (age_of(int'(s.in.res_tag[p])) < 0) sb.hit("resolution_not_live");
        else if (s.in.res_redirect[p]) res_age[p] = age_of(int'(s.in.res_tag[p]));
        else sb.hit("resolution_without_redirect");
      end
      if (s.in.sqa_valid && !s.in.sqa_all) begin
        sqa_age = age_of(int'(s.in.sqa_tag));
        if (sqa_age < 0) sb.hit("squash_after_not_live");
      end
      pick_winner(res_age[0], res_age[1], sqa_age, s.in.sqa_valid && s.in.sqa_all, ncmt, s.in.flush,
                  win_kind, win_keep, win_port);
      if (win_port >= 0) win_target = s.in.res_target[win_port];
      if (win_kind == 1 || win_kind == 2) win_age = win_keep - 1;
      cover_winner(res_age[0], res_age[1], sqa_age, s.in.sqa_valid && s.in.sqa_all, s.in.flush, win_kind);
      if (win_kind != 0 && win_keep < ncmt)
        sb.fail("protocol: a winning event squashes a committing branch", $sformatf("S %0d commits %0d", win_keep, ncmt));
    end

    // REQUEST READY
    reg_ready = !sw && (ring_q.size() + int'(acc_prev) + 1 <= cfg.ring);
    term = !sw && win_kind != 0 && win_keep - ncmt <= cfg.ring - 1;
    exp_req_ready = reg_ready || term;
    sb.n_req_ready++;
    sb.check(s.req_ready == exp_req_ready, "pn_ireq_ready_p0",
             $sformatf("seen %b expected %b (live %0d, A %0d, event %0d S %0d)", s.req_ready, exp_req_ready,
                       ring_q.size(), acc_prev, win_kind, win_keep));
    accepted = !sw && s.in.req_valid && s.req_ready;
    if (s.in.req_valid && !s.req_ready && !sw) begin
      n_stall++;
      if (flush_prev) n_stall_flush++;
    end
    if (!sw && win_kind != 0) begin
      n_events++;
      if (s.in.req_valid) begin
        if (accepted) n_corrected++;
        else if (exp_req_ready) n_bubbles++;
        else begin
          n_ring_wait++;
          sb.hit("ring_full_youngest_redirect_waits");
        end
      end
      if (term && !reg_ready && accepted) sb.hit("corrected_block_by_redirect_term");
      if (term && !reg_ready && accepted && win_keep == cfg.ring && ncmt > 0) sb.hit("full_ring_winner_with_commits");
      if (start_live >= cfg.ring - 1 && s.in.req_valid) sb.hit("event_with_ring_full");
    end
    if (accepted) n_accepted++;
    if (c == ready_from && s.in.req_valid) sb.hit("request_first_cycle_after_sweep");
    if (c == sweep_first && s.in.req_valid) sb.hit("request_first_cycle_after_reset");

    // COMMIT READY
    exp_cmt_ready = !sw && (uq.size() + ncmt_prev <= cfg.uq - 2);
    sb.n_cmt_ready++;
    sb.check(s.cmt_ready == exp_cmt_ready, "pn_icmt_ready",
             $sformatf("seen %b expected %b (queue %0d, K %0d)", s.cmt_ready, exp_cmt_ready, uq.size(), ncmt_prev));
    if (!sw && s.in.cmt_valid[0] && !s.cmt_ready) begin
      n_retire_stall++;
      sb.hit("retire_stall");
    end

    // STATE CHANGES
    cph_start = cph;
    if (s.in.flush && !sw) begin
      sb.hit("flush");
      if (p1 != null) sb.hit("flush_kills_p1");
      if (accepted) sb.hit("flush_kills_request");
      if (ring_q.size() >= cfg.ring - 1) sb.hit("flush_ring_full");
      if (ncmt > 0) sb.hit("flush_with_commits");
      commit(ncmt, s, c, committed);
      ring_q.delete();
      tail_tag = head_tag;
      p1 = null;
      ev_kind = 4;
    end else if (win_kind != 0) begin
      pn_itp_branch w = (win_kind != 3) ? ring_q[win_age] : null;
      ev_kind = win_kind;
      ev_keep = win_keep;
      ev_tag = w != null ? w.tag : -1;
      if (win_kind == 1) begin
        w.chunk = pn_itp_cfg::chunk(win_target);
        w.fixed = 1;
        sph_event = cfg.shift(w.look.ckpt, w.chunk);
        sb.hit("redirect");
        if (win_age < ncmt) sb.hit("redirect_of_committing_branch");
        if (win_age == ring_q.size() - 1) sb.hit("redirect_of_youngest");
      end else if (win_kind == 2) begin
        sph_event = cfg.shift(w.look.ckpt, w.chunk);
        sb.hit(w.fixed ? "squash_after_of_redirected" : "squash_after");
      end else begin
        sb.hit(ring_q.size() == 0 ? "squash_all_nothing_live" : "squash_all");
        if (ncmt > 0) sb.hit($sformatf("squash_all_with_%0d_commits", ncmt));
      end
      if (p1 != null) sb.hit(p1.ind ? "event_kills_indirect_p1" : "event_kills_p1");
      while (ring_q.size() > win_keep) void'(ring_q.pop_back());
      commit(ncmt, s, c, committed);
      if (win_kind == 3) sph_event = cph;
      tail_tag = cfg.tag_add(head_tag, ring_q.size());
      p1 = null;
    end else begin
      commit(ncmt, s, c, committed);
    end

    // P1
    if (p1 != null) begin
      answer(p1);
      exp_rsp = '{default: 0};
      exp_rsp.valid = 1;
      exp_rsp.slot_valid = p1.ind;
      exp_rsp.hit = p1.hit;
      exp_rsp.target = p1.target;
      exp_rsp.confident = p1.confident;
      exp_rsp.accept_cycle = p1.accept_cycle;
      if (p1.ind) begin
        pn_itp_branch b = new();
        n_allocated++;
        b.tag = tail_tag;
        b.look = p1;
        b.chunk = p1.chunk;
        ring_q.push_back(b);
        exp_rsp.tag = b.tag;
        tail_tag = cfg.tag_add(tail_tag, 1);
        if (ring_q.size() > cfg.ring) sb.fail("ring overflow: a block was accepted without room");
        if (ring_q.size() == cfg.ring) sb.hit("ring_full");
        sph = cfg.shift(sph, p1.chunk);
      end
      p1 = null;
    end else exp_rsp = '{default: 0};

    // T1: updates formed from the commits of the last cycle
    foreach (t1_q[k]) begin
      pn_itp_look l = t1_q[k].look;
      bit right = l.hit && l.target == t1_target[k];
      if (!right) counter_event(CNT_NMISP);
      if (enable) begin
        t1_now.push_back(t1_q[k]);
        t1_now_target.push_back(t1_target[k]);
        n_updates++;
      end else sb.hit("commit_not_trained_disabled");
    end

    // APPLY
    apply_cycle(s, c);
    foreach (t1_now[k]) begin
      pn_itp_update u = new();
      u.look = t1_now[k].look;
      u.target = t1_now_target[k];
      u.commit_cycle = c - 1;
      uq.push_back(u);
    end
    if (uq.size() > cfg.uq) sb.fail("update queue overflow", $sformatf("%0d updates", uq.size()));
    if (uq.size() >= cfg.uq - 2) sb.hit("update_queue_high");
    t1_q = committed;
    t1_target.delete();
    foreach (committed[k]) t1_target.push_back(s.in.cmt_target[k]);

    // HISTORY BY CYCLE
    if (flush_prev) sph = cph_start;
    else if (s.in.flush && !sw) sph = cph;
    else if (win_kind != 0) sph = sph_event;
    if (!sw && !s.in.flush && ring_q.size() == 0 && sph != cph)
      sb.fail("model: SPH differs from CPH with nothing live", $sformatf("%h %h", sph, cph));

    // P0
    if (accepted && !s.in.flush) begin
      pn_itp_block b = new();
      b.addr = s.in.req_addr;
      b.ind = s.in.req_slot_valid;
      b.offset = s.in.req_slot_offset;
      p1 = lookup(b.addr, b.ind, b.offset, sph, c);
      if (flush_prev) sb.hit("lookup_after_flush");
      if (win_kind == 1) sb.hit("corrected_block_after_redirect");
      if (win_kind == 3) sb.hit("corrected_block_after_squash_all");
    end
    acc_prev = accepted && !s.in.flush;
    flush_prev = s.in.flush && !sw;
    ncmt_prev = ncmt;
    ev_ncmt = ncmt;

    // COUNTERS
    // Commits and retire stalls count in the cycle after their own.
    counter_event(CNT_NCMT, ncmt_count_prev);
    counter_event(CNT_NSTALL, int'(stall_prev));
    ncmt_count_prev = ncmt;
    stall_prev = s.in.cmt_valid[0] && !s.cmt_ready;
    apb_commit(s);
  endfunction

  // Winner of the events of a cycle. An age is -1 when its event is absent
  // or its tag is not live. Kind: 0 none, 1 redirect, 2 squash-after,
  // 3 squash-all; keep is S.
  static function void pick_winner(int res_age0, int res_age1, int sqa_age, bit sqall, int ncmt, bit flush,
                                   output int kind, output int keep, output int port);
    kind = 0;
    keep = 0;
    port = -1;
    if (res_age0 >= 0) begin
      kind = 1;
      keep = res_age0 + 1;
      port = 0;
    end
    if (res_age1 >= 0 && (kind == 0 || res_age1 + 1 < keep)) begin
      kind = 1;
      keep = res_age1 + 1;
      port = 1;
    end
    if (sqa_age >= 0 && (kind == 0 || sqa_age + 1 < keep)) begin
      kind = 2;
      keep = sqa_age + 1;
      port = -1;
    end
    if (sqall && (kind == 0 || ncmt < keep)) begin
      kind = 3;
      keep = ncmt;
      port = -1;
    end
    if (flush) begin
      kind = 0;
      keep = 0;
      port = -1;
    end
  endfunction

  function void cover_winner(int res_age0, int res_age1, int sqa_age, bit sqall, bit flush, int kind);
    if (res_age0 >= 0 && res_age1 >= 0) sb.hit(res_age0 < res_age1 ? "two_redirects_older_port0" : "two_redirects_older_port1");
    if (sqa_age >= 0 && (res_age0 == sqa_age || res_age1 == sqa_age)) sb.hit("redirect_and_squash_after_same_tag");
    else if (sqa_age >= 0 && (res_age0 >= 0 || res_age1 >= 0)) sb.hit("redirect_and_squash_after_other_tags");
    if (sqall && kind == 1) sb.hit("squash_all_loses_to_redirect_of_committing");
    else if (sqall && kind == 3 && (res_age0 >= 0 || res_age1 >= 0 || sqa_age >= 0)) sb.hit("squash_all_beats_other_event");
    if (flush && (res_age0 >= 0 || res_age1 >= 0 || sqa_age >= 0 || sqall)) sb.hit("flush_drops_event");
  endfunction

  // Commit take, with the corrected chunk of a winning redirect bypassed
  function void commit(int n, pn_itp_sample_t s, longint c, ref pn_itp_branch committed[$]);
    for (int k = 0; k < n; k++) begin
      pn_itp_branch b = ring_q.pop_front();
      pn_itp_look l = b.look;
      bit [37:0] a = s.in.cmt_target[k];
      cph = cfg.shift(cph, b.chunk);
      head_tag = cfg.tag_add(head_tag, 1);
      committed.push_back(b);
      n_commits++;
      if (l.hit && l.target == a) n_correct++;
      else n_misp++;
    end
    if (n == 2) sb.hit("two_commits");
  endfunction

  // Oldest update, then the writes seen on the update interface
  function void apply_cycle(pn_itp_sample_t s, longint c);
    bit t0_we = 0;
    pn_itp_entry_t t0_new;
    bit we[] = new[cfg.nt + 1];
    pn_itp_entry_t wnew[] = new[cfg.nt + 1];
    bit uset[] = new[cfg.nt + 1];
    bit uval[] = new[cfg.nt + 1];
    pn_itp_look l = null;
    bit uold[] = new[cfg.nt + 1];
    string what = " (no update)";
    applied_t0 = -1;
    foreach (applied_tk[k]) applied_tk[k] = -1;
    if (uq.size() > 0) begin
      pn_itp_update u = uq.pop_front();
      l = u.look;
      last_commit_of_apply = u.commit_cycle;
      last_target_of_apply = u.target;
      if (c == last_apply_cycle + 1) begin
        bit same = 0;
        for (int k = 1; k <= cfg.nt; k++) if (last_apply_idx[k] == l.idx[k]) same = 1;
        if (same) sb.hit("updates_on_one_index_back_to_back");
      end
      for (int k = 1; k <= cfg.nt; k++) uold[k] = ubit[k][l.idx[k]];
      apply(u, t0_we, t0_new, we, wnew, uset, uval);
      if (t0_we) begin
        tab[0][l.t0_idx] = t0_new;
        applied_t0 = l.t0_idx;
      end
      for (int k = 1; k <= cfg.nt; k++) begin
        if (we[k]) begin
          tab[k][l.idx[k]] = wnew[k];
          applied_tk[k] = l.idx[k];
        end
        if (uset[k]) ubit[k][l.idx[k]] = uval[k];
        last_apply_idx[k] = l.idx[k];
      end
      last_apply_cycle = c;
      if (c == u.commit_cycle + 2) sb.hit("update_applied_at_earliest");
      else sb.hit("update_applied_late");
    end
    if (!check_writes) return;
    sb.n_write++;
    if (l != null) what = $sformatf(" (update of the commit in %0d: provider %0d alternate %0d hit %b target %h, actual %h)",
                                  last_commit_of_apply, l.prov, l.alt, l.hit, l.target, last_target_of_apply);
    sb.check(s.wr.t0_we == t0_we, "T0 write enable", $sformatf("seen %b expected %b%s", s.wr.t0_we, t0_we, what));
    if (t0_we && s.wr.t0_we) begin
      bit [40:0] want = {t0_new.valid, t0_new.ctr, t0_new.target};
      sb.check(s.wr.t0_index == l.t0_idx && s.wr.t0_wdata == want, "T0 write",
               $sformatf("seen [%0d] %h expected [%0d] %h%s", s.wr.t0_index, s.wr.t0_wdata, l.t0_idx, want, what));
    end
    for (int k = 1; k <= cfg.nt; k++) begin
      bit u_seen;
      bit u_want;
      sb.check(s.wr.we[k-1] == we[k], $sformatf("T%0d write enable", k),
               $sformatf("seen %b expected %b%s", s.wr.we[k-1], we[k], what));
      if (we[k] && s.wr.we[k-1])
        sb.check(s.wr.index[k-1] == l.idx[k] && s.wr.wdata[k-1] == 51'(wnew[k]), $sformatf("T%0d write", k),
                 $sformatf("seen [%0d] %h expected [%0d] %h%s", s.wr.index[k-1], s.wr.wdata[k-1], l.idx[k], 51'(wnew[k]), what));
      // u compared by effect: a write of the value it holds is allowed.
      if (l == null) begin
        sb.check(!s.wr.u_we[k-1], $sformatf("T%0d u write without an update", k));
        continue;
      end
      if (s.wr.u_we[k-1]) begin
        sb.check(s.wr.index[k-1] == l.idx[k], $sformatf("T%0d u write index", k),
                 $sformatf("seen %0d expected %0d", s.wr.index[k-1], l.idx[k]));
        u_seen = s.wr.u_wdata[k-1];
      end else u_seen = uold[k];
      u_want = ubit[k][l.idx[k]];
      sb.check(u_seen == u_want, $sformatf("T%0d u bit after update", k),
               $sformatf("index %0d seen %b expected %b%s", l.idx[k], u_seen, u_want, what));
    end
  endfunction

  // RESPONSE
  function void check_reset_outputs(pn_itp_sample_t s);
    sb.check(!s.req_ready && !s.cmt_ready && !s.pready, "ready high in reset",
             $sformatf("req %b cmt %b apb %b", s.req_ready, s.cmt_ready, s.pready));
    sb.check(!s.rsp_valid && !s.rsp_slot_valid && !s.rsp_hit && s.rsp_target == 0 && !s.rsp_strong &&
             s.rsp_tag == 0, "response not low in reset");
    sb.check(s.prdata == 0 && !s.pslverr, "APB output not low in reset");
  endfunction

  function void check_response(pn_itp_sample_t s);
    sb.n_rsp++;
    if (!exp_rsp.valid) begin
      sb.check(!s.rsp_valid, "unexpected response");
      return;
    end
    sb.check(s.rsp_valid, "missing response", $sformatf("block accepted in %0d", exp_rsp.accept_cycle));
    if (exp_rsp.slot_valid) begin
      n_answers++;
      counter_event(CNT_NANS);
      if (exp_rsp.hit) begin
        n_hits++;
        counter_event(CNT_NHIT);
      end
    end
    if (!s.rsp_valid) return;
    sb.check(s.rsp_slot_valid == exp_rsp.slot_valid, "pn_irsp_slot_valid_p2",
             $sformatf("seen %b expected %b", s.rsp_slot_valid, exp_rsp.slot_valid));
    if (!exp_rsp.slot_valid) return;
    sb.n_answer++;
    sb.check(s.rsp_hit == exp_rsp.hit && s.rsp_target == exp_rsp.target && s.rsp_strong == exp_rsp.confident &&
             int'(s.rsp_tag) == exp_rsp.tag, "answer",
             $sformatf("seen hit %b target %h strong %b tag %0d, expected hit %b target %h strong %b tag %0d (accepted %0d)",
                       s.rsp_hit, s.rsp_target, s.rsp_strong, s.rsp_tag, exp_rsp.hit, exp_rsp.target,
                       exp_rsp.confident, exp_rsp.tag, exp_rsp.accept_cycle));
  endfunction

  // REGISTERS
  function void counter_event(int k, int n = 1);
    counter_inc[k] += n;
  endfunction

  function bit [31:0] read_value(bit [11:0] a, longint c);
    case (a)
      ITP_CTRL: return {31'b0, enable};
      ITP_STATUS: return {20'b0, 4'(uq.size()), 7'b0, c < ready_from};
      ITP_CONFIG: return cfg.config_word();
      ITP_NANS: return counter[CNT_NANS];
      ITP_NHIT: return counter[CNT_NHIT];
      ITP_NCMT: return counter[CNT_NCMT];
      ITP_NMISP: return counter[CNT_NMISP];
      ITP_NSTALL: return counter[CNT_NSTALL];
      default: return 0;
    endcase
  endfunction

  static function bit reg_ok(bit [11:0] a);
    return a inside {ITP_CTRL, ITP_STATUS, ITP_CONFIG, ITP_NANS, ITP_NHIT, ITP_NCMT, ITP_NMISP, ITP_NSTALL};
  endfunction

  // Reads and checks; writes take effect in apb_commit at the end of the cycle.
  function void apb_cycle(pn_itp_sample_t s);
    longint c = s.cycle;
    bit access = s.in.psel && s.in.penable;
    sb.check(s.pready == (c != sweep_first), "pn_iapb_pready", $sformatf("seen %b", s.pready));
    if (s.in.psel && !s.in.penable && apb_done_prev) sb.hit("apb_back_to_back");
    apb_done_prev = access && s.pready;
    if (!access) return;
    if (!apb_wait) apb_snap = read_value(s.in.paddr, c);
    if (!s.pready) begin
      apb_wait = 1;
      sb.hit("apb_wait_state");
      return;
    end
    if (c == sweep_first + 1 && apb_wait) sb.hit("apb_access_first_cycle_after_reset");
    apb_wait = 0;
    sb.n_reg++;
    if (!reg_ok(s.in.paddr)) begin
      sb.check(s.pslverr, "PSLVERR low for a bad address", $sformatf("addr %h", s.in.paddr));
      if (!s.in.pwrite) sb.check(s.prdata == 0, "read of a bad address not zero", $sformatf("%h", s.prdata));
      sb.hit(s.in.pwrite ? "apb_bad_write" : "apb_bad_read");
      return;
    end
    sb.check(!s.pslverr, "PSLVERR high for a register", $sformatf("addr %h", s.in.paddr));
    if (s.in.pwrite) return;
    sb.check(s.prdata == apb_snap, "APB read data",
             $sformatf("addr %h seen %h expected %h", s.in.paddr, s.prdata, apb_snap));
    if (s.in.paddr == ITP_STATUS) sb.hit(apb_snap[0] ? "status_read_in_sweep" : "status_read_after_sweep");
    if (s.in.paddr == ITP_STATUS && c == ready_from) sb.hit("status_read_first_cycle_after_sweep");
    if (s.in.paddr == ITP_STATUS && apb_snap[11:8] != 0) sb.hit("status_read_queue_busy");
    if (s.in.paddr >= ITP_NANS && apb_snap != 0) sb.hit("counter_read_nonzero");
  endfunction

  function void apb_commit(pn_itp_sample_t s);
    bit wr = s.in.psel && s.in.penable && s.pready && s.in.pwrite && reg_ok(s.in.paddr);
    for (int k = 0; k < 5; k++) begin
      bit cleared = wr && s.in.paddr == ITP_NANS + 12'(4 * k);
      if (cleared) begin
        if (counter_inc[k] != 0) sb.hit("counter_event_lost_to_write");
        counter[k] = 0;
      end else counter[k] += 32'(counter_inc[k]);
      counter_inc[k] = 0;
    end
    if (wr && s.in.paddr == ITP_CTRL) begin
      if (enable != s.in.pwdata[0]) sb.hit("enable_changed");
      enable = s.in.pwdata[0];
    end
    if (wr && (s.in.paddr == ITP_STATUS || s.in.paddr == ITP_CONFIG)) sb.hit("apb_read_only_write");
  endfunction
endclass
