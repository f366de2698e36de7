typedef struct {
  bit [37:0] load_pc;
  bit [37:0] store_pc;
} pn_mdp_vio_pair_t;

// BACK END
// The load-store unit of the core. Every op is held until its answer has
// come, its address (and for a store its data) is ready and its wait is met,
// then issues. Stores issue on the two ports. A store that issues after a
// younger overlapping load has issued is a violation: it is reported, and the
// core squashes from the load. Branch squashes and exception flushes come at
// random. Everything is planned one cycle ahead, before the dispatch model
// plans its group, so that a group of the event cycle follows the event.
class pn_mdp_be;
  pn_mdp_cfg       cfg;
  pn_mdp_disp      disp;
  pn_mdp_model     model;
  pn_mdp_sb        sb;

  // KNOBS (PERCENT OR PER MILLE)
  int              addr_delay_min = 1;
  int              addr_delay_max = 12;
  int              data_delay_min = 1;
  int              data_delay_max = 16;
  int              p_issue = 90;
  int              p_issue2 = 70;
  int              p_named_issue = 50;  // prefer a store that the next answer will name
  int              p_dup_pm = 10;       // one store on both ports
  int              p_squash_pm = 4;     // branch squash
  int              p_flush_pm = 1;
  int              p_both = 10;         // a flush also carries a squash
  int              vio_delay_min = 1;
  int              vio_delay_max = 3;
  int              p_vio_gap = 30;
  int              p_junk = 30;
  int              p_any_tag = 50;
  int              policy;              // 0 the block's answers, 1 never wait, 2 every older store
  bit              events_on = 1;
  bit              issue_on = 1;
  bit              intake;              // violations offered in every cycle
  int              stall_limit = 3000;

  // DIRECTED ACTIONS FOR THE NEXT CYCLE
  bit              force_flush;
  pn_mdp_op        force_squash_op;     // squash from this op
  bit              force_squash_boundary; // squash after every op accepted two or more cycles ago
  int              force_squash_tag = -1; // squash with this F as it is
  int              force_issue[$];      // tags issued as they are
  bit              hold_stores;         // no store issues but the forced ones

  // STATE
  pn_mdp_op        live[$];             // program order
  pn_mdp_dispatch_group     pending[$];          // accepted and not yet answered
  pn_mdp_op        sq_owner[];
  pn_mdp_op        vsq_op;              // load to squash from after a violation
  longint          vsq_due;
  pn_mdp_vio_pair_t     vq[$];
  bit              vio_offer;
  bit              in_reset_prev;
  longint          last_progress;
  bit [37:0]       intake_pc[$];

  // COUNTS
  longint          n_load_issues;
  longint          n_store_issues;
  longint          n_stale_issues;      // issues of stores dispatched before a reset
  longint          n_stale_squashes;
  longint          n_dup_issues;
  longint          n_branch_squashes;
  longint          n_vio_squashes;
  longint          n_forced_squashes;
  longint          n_flushes;
  longint          n_squash_flush;
  longint          n_violations;
  longint          n_vio_sent;
  longint          n_waits;
  longint          n_met_in_answer_cycle;
  longint          n_issue_in_d1_of_set;
  longint          n_named_issues;
  longint          n_wait_unknown;
  longint          n_in_group_waits;
  longint          n_missing_answers;
  longint          n_lost_in_reset;
  longint          n_retired_loads;
  longint          n_retired_stores;
  longint          n_squash_f_tail;     // F = tail + 1 with a group in D1
  longint          n_refetched_ops;

  // ACCURACY WINDOW
  int              warmup = 0;
  bit              counting;
  longint          count_from_cycle = -1;
  longint          counted_loads;
  longint          counted_violations;
  longint          counted_waits;
  longint          counted_needless;

  function new(pn_mdp_cfg cfg, pn_mdp_disp disp, pn_mdp_model model, pn_mdp_sb sb);
    this.cfg = cfg;
    this.disp = disp;
    this.model = model;
    this.sb = sb;
    sq_owner = new[cfg.sq()];
    disp.be = this;
    repeat (16) intake_pc.push_back(pn_mdp_random_source::random_pc());
  endfunction

  function void quiet();
    p_squash_pm = 0;
    p_flush_pm = 0;
  endfunction

  // STORE QUEUE
  // An entry is held from dispatch to retirement, as in the core, so that a
  // squash never covers more than SQ tags.
  function int sq_index(int tag);
    return tag & (cfg.sq() - 1);
  endfunction

  function bit sq_busy(int tag);
    return sq_owner[sq_index(tag)] != null;
  endfunction

  function void release_store(pn_mdp_op op);
    if (op.store && sq_owner[sq_index(op.tag)] == op) sq_owner[sq_index(op.tag)] = null;
  endfunction

  function int index_of(pn_mdp_op op);
    foreach (live[i]) if (live[i] == op) return i;
    return -1;
  endfunction

  function pn_mdp_op live_store(int tag);
    for (int i = live.size() - 1; i >= 0; i--) if (live[i].store && live[i].tag == tag) return live[i];
    return null;
  endfunction

  function int unissued_stores();
    int n = 0;
    foreach (live[i]) n += live[i].store && !live[i].issued;
    return n;
  endfunction

  function bit idle();
    return live.size() == 0 && pending.size() == 0 && vq.size() == 0 && vsq_op == null;
  endfunction

  // SSIT entry of a PC as the model holds it now, for picking stores that
  // an answer will likely name
  function int index_of_pc(bit [37:0] pc);
    int index = 0;
    for (int b = 0; b < 38; b++) if (pc[b]) index ^= 1 << (b % cfg.ssit_w);
    return index;
  endfunction

  function int set_of(bit [37:0] pc);
    int e = model.ssit_entry(index_of_pc(pc));
    return (e >> cfg.ssid_w) & 1 ? e & ((1 << cfg.ssid_w) - 1) : -1;
  endfunction

  // ACCEPTANCE
  function void accept(pn_mdp_dispatch_group g, longint c);
    foreach (g.ops[i]) begin
      pn_mdp_op op = g.ops[i];
      if (op.store) begin
        if (sq_busy(op.tag)) sb.fail("bench: store queue entry taken twice", op.image());
        sq_owner[sq_index(op.tag)] = op;
      end
      live.push_back(op);
    end
    pending.push_back(g);
  endfunction

  // OBSERVATION
  function void observe(pn_mdp_sample_t s);
    if (s.in_reset) begin
      if (!in_reset_prev) reset_seen(s.cycle);
      in_reset_prev = 1;
      return;
    end
    in_reset_prev = 0;
    if (s.in.vio_valid && s.vio_ready) begin
      if (vq.size() > 0) void'(vq.pop_front());
      vio_offer = 0;
      n_vio_sent++;
    end
    while (pending.size() > 0 && pending[0].accept_cycle < s.cycle - 2) begin
      sb.fail("bench: group left unanswered", $sformatf("accepted %0d", pending[0].accept_cycle));
      void'(pending.pop_front());
    end
    if (pending.size() > 0 && pending[0].accept_cycle == s.cycle - 2) take_answer(s, pending.pop_front());
  endfunction

  // The core takes every op waiting for its answer as answered with no wait.
  function void reset_seen(longint c);
    foreach (pending[g])
      foreach (pending[g].ops[i]) begin
        pn_mdp_op op = pending[g].ops[i];
        if (op.squashed) continue;
        set_ready(op, c);
        n_lost_in_reset++;
      end
    pending.delete();
    foreach (live[i]) live[i].stale = 1;
    if (live.size() == 0) disp.reset_seen();
  endfunction

  function void set_ready(pn_mdp_op op, longint c);
    int a = $urandom_range(addr_delay_min, addr_delay_max);
    int d = $urandom_range(data_delay_min, data_delay_max);
    op.answered = 1;
    op.answer_cycle = c;
    op.ready_at = c + (op.store && d > a ? d : a);
  endfunction

  function void take_answer(pn_mdp_sample_t s, pn_mdp_dispatch_group g);
    if (!s.rsp_valid) n_missing_answers++;
    foreach (g.ops[i]) begin
      pn_mdp_op op = g.ops[i];
      int k = g.slot[i];
      bit w = s.rsp_valid && s.rsp_wait[k];
      if (op.squashed) continue;
      set_ready(op, s.cycle);
      case (policy)
        0: if (w) begin
          pn_mdp_op named = live_store(int'(s.rsp_tag[k]));
          op.waits = 1;
          op.wait_tag = int'(s.rsp_tag[k]);
          n_waits++;
          if (named == null || named.seq >= op.seq) n_wait_unknown++;
          else begin
            op.wait_op = named;
            op.needless = !op.overlaps(named);
            if (named.accept_cycle == op.accept_cycle) n_in_group_waits++;
            if (named.issued && named.issue_cycle == s.cycle) n_met_in_answer_cycle++;
          end
        end
        2: begin
          bit overlap = 0;
          op.wait_all = 1;
          foreach (live[j]) begin
            if (live[j].seq >= op.seq) break;
            if (live[j].store && !live[j].issued) begin
              op.waits = 1;
              overlap |= op.overlaps(live[j]);
            end
          end
          op.needless = op.waits && !overlap;
          n_waits += op.waits;
        end
        default: ;
      endcase
    end
  endfunction

  // PLANNING
  function void plan(longint t, ref pn_mdp_drive_t d);
    int bound = live.size();
    while (bound > 0 && live[bound-1].accept_cycle >= t - 1) bound--;
    if ($urandom_range(0, 99) < p_junk) begin
      d.squash_tag = 7'($urandom);
      d.issue_tag[0] = 7'($urandom);
      d.issue_tag[1] = 7'($urandom);
      d.vio_load_pc = {6'($urandom), $urandom};
      d.vio_store_pc = {6'($urandom), $urandom};
    end
    plan_event(t, bound, d);
    plan_issues(t, d);
    plan_violation_port(d);
    retire(t);
    if (live.size() > 0 && t - last_progress > stall_limit && !in_reset_prev)
      $fatal(1, "TEST FAILED: no issue for %0d cycles, oldest %s answered %0d ready %0d wait %0d", stall_limit,
             live[0].image(), live[0].answer_cycle, live[0].ready_at, live[0].wait_tag);
    if (live.size() == 0 || hold_stores) last_progress = t;
  endfunction

  // F of a squash from live[k]: the first store at or after it, else the
  // first store of a group still offered, else the next tag. Ops dispatched
  // after a flush and before its first store carry no tag, hence the search.
  function int tag_at(int k);
    for (int i = k; i < live.size(); i++) if (live[i].store) return live[i].tag;
    if (disp.cur != null) foreach (disp.cur.ops[i]) if (disp.cur.ops[i].store) return disp.cur.ops[i].tag;
    return disp.next_tag >= 0 ? disp.next_tag : $urandom_range(0, (1 << cfg.stag_w()) - 1);
  endfunction

  function void plan_event(longint t, int bound, ref pn_mdp_drive_t d);
    int k = -1;
    int f;
    bit flush = force_flush || (events_on && $urandom_range(0, 999) < p_flush_pm);
    bit forced = force_squash_op != null || force_squash_boundary || force_squash_tag >= 0;

    // SQUASH POINT
    if (vsq_op != null && (vsq_op.squashed || index_of(vsq_op) < 0)) vsq_op = null;
    if (vsq_op != null && vsq_due <= t) k = index_of(vsq_op);
    if (force_squash_op != null) begin
      int i = index_of(force_squash_op);
      if (i < 0 || i >= bound) sb.fail("bench: directed squash point not live or too young", force_squash_op.image());
      else if (k < 0 || i < k) k = i;
    end
    if (force_squash_boundary && (k < 0 || bound < k)) k = bound;
    if (events_on && !forced && $urandom_range(0, 999) < p_squash_pm) begin
      int i = $urandom_range(0, bound);
      if (k < 0 || i < k) k = i;
    end
    if (force_squash_tag >= 0) begin
      int i = 0;
      while (i < bound && live[i].next_tag != force_squash_tag) i++;
      if (k < 0 || i < k) k = i;
    end
    f = force_squash_tag >= 0 ? force_squash_tag : k >= 0 ? tag_at(k) : 0;
    force_squash_op = null;
    force_squash_boundary = 0;
    force_squash_tag = -1;
    force_flush = 0;

    if (flush) begin
      int fk = 0;
      while (fk < bound && live[fk].issued && !live[fk].violated) fk++;
      d.flush = 1;
      if (k >= 0 && (forced || $urandom_range(0, 99) < p_both)) begin
        d.squash_valid = 1;
        d.squash_tag = 7'(f);
        n_squash_flush++;
      end
      apply_flush(t, fk);
      return;
    end
    if (k < 0) return;
    d.squash_valid = 1;
    d.squash_tag = 7'(f);
    if (k == bound && bound < live.size()) n_squash_f_tail++;
    if (forced) n_forced_squashes++;
    else if (vsq_op != null && k == index_of(vsq_op)) n_vio_squashes++;
    else n_branch_squashes++;
    apply_squash(t, k, f);
  endfunction

  function void drop_killed(longint t);
    while (pending.size() > 0 && pending[$].accept_cycle >= t - 1) begin
      pending[$].killed = 1;
      void'(pending.pop_back());
    end
  endfunction

  function void apply_squash(longint t, int k, int f);
    pn_mdp_op gone[$];
    while (live.size() > k) begin
      pn_mdp_op op = live.pop_back();
      op.squashed = 1;
      if (op.stale && op.store) n_stale_squashes++;
      release_store(op);
      gone.push_front(op);
    end
    if (vsq_op != null && vsq_op.squashed) vsq_op = null;
    drop_killed(t);
    n_refetched_ops += gone.size();
    disp.restart(gone, f);
  endfunction

  // Every op older than the flush point has issued, so it leaves at once.
  function void apply_flush(longint t, int fk);
    pn_mdp_op gone[$];
    int f = tag_at(fk);
    while (live.size() > fk) begin
      pn_mdp_op op = live.pop_back();
      op.squashed = 1;
      release_store(op);
      gone.push_front(op);
    end
    while (live.size() > 0) retire_op(live.pop_front());
    vsq_op = null;
    drop_killed(t);
    n_flushes++;
    n_refetched_ops += gone.size();
    disp.restart(gone, $urandom_range(0, 99) < p_any_tag ? -1 : f);
  endfunction

  // Whether an op may issue in cycle t. older_done tells that every older
  // store issued before t.
  function bit can_issue(pn_mdp_op op, longint t, bit older_done);
    if (op.issued || !op.answered || op.answer_cycle >= t || op.ready_at > t) return 0;
    if (op.wait_all) return older_done;
    return op.wait_op == null || (op.wait_op.issued && op.wait_op.issue_cycle < t);
  endfunction

  // A store that the answer of cycle t or the search of cycle t may name
  function bit likely_named(pn_mdp_op store, longint t);
    int set = set_of(store.pc);
    if (set < 0) return 0;
    for (int i = live.size() - 1; i >= 0 && live[i].accept_cycle >= t - 2; i--)
      if (live[i].seq > store.seq && set_of(live[i].pc) == set) return 1;
    return 0;
  endfunction

  static function void remove(ref pn_mdp_op q[$], input pn_mdp_op op);
    for (int i = 0; i < q.size(); i++)
      if (q[i] == op) begin
        q.delete(i);
        return;
      end
  endfunction

  function void plan_issues(longint t, ref pn_mdp_drive_t d);
    pn_mdp_op cand[$];
    pn_mdp_op named[$];
    pn_mdp_op pick[$];
    bit older_done = 1;
    int port = $urandom_range(0, 1);

    // LOADS, AND THE STORES THAT MAY ISSUE
    foreach (live[i]) begin
      pn_mdp_op op = live[i];
      if (issue_on && can_issue(op, t, older_done)) begin
        if (!op.store) begin
          op.issued = 1;
          op.issue_cycle = t;
          n_load_issues++;
          last_progress = t;
        end else if (!hold_stores) cand.push_back(op);
      end
      if (op.store && !(op.issued && op.issue_cycle < t)) older_done = 0;
    end

    // FORCED ISSUES
    foreach (force_issue[k]) begin
      pn_mdp_op op = live_store(force_issue[k]);
      if (k >= 2) break;
      d.issue_valid[k] = 1;
      d.issue_tag[k] = 7'(force_issue[k]);
      if (op != null && !op.issued) begin
        pick.push_back(op);
        remove(cand, op);
      end
    end
    if (force_issue.size() > 0) begin
      force_issue.delete();
      port = 2;
    end

    // RANDOM ISSUES
    cand.shuffle();
    if ($urandom_range(0, 99) < p_named_issue) begin
      foreach (cand[i]) if (likely_named(cand[i], t)) named.push_back(cand[i]);
      if (named.size() > 0) begin
        pn_mdp_op first = named[$urandom_range(0, named.size() - 1)];
        remove(cand, first);
        cand.push_front(first);
        n_named_issues++;
      end
    end
    if (port < 2 && cand.size() > 0 && $urandom_range(0, 99) < p_issue) begin
      pick.push_back(cand[0]);
      d.issue_valid[port] = 1;
      d.issue_tag[port] = 7'(cand[0].tag);
      if (cand.size() > 1 && $urandom_range(0, 99) < p_issue2) begin
        pick.push_back(cand[1]);
        d.issue_valid[1-port] = 1;
        d.issue_tag[1-port] = 7'(cand[1].tag);
      end else if ($urandom_range(0, 999) < p_dup_pm) begin
        d.issue_valid[1-port] = 1;
        d.issue_tag[1-port] = 7'(cand[0].tag);
        n_dup_issues++;
      end
    end
    pick.sort() with (item.seq);
    foreach (pick[i]) begin
      pick[i].issued = 1;
      pick[i].issue_cycle = t;
      n_store_issues++;
      if (pick[i].stale) n_stale_issues++;
      last_progress = t;
      for (int j = live.size() - 1; j >= 0 && live[j].accept_cycle >= t - 1; j--)
        if (live[j].accept_cycle == t - 1 && live[j].seq > pick[i].seq && set_of(live[j].pc) == set_of(pick[i].pc) &&
            set_of(pick[i].pc) >= 0) begin
          n_issue_in_d1_of_set++;
          break;
        end
    end
    foreach (pick[i]) detect(pick[i], t);
  endfunction

  // MEMORY ORDER
  // The oldest younger load that issued, overlaps the store and did not get
  // its bytes from a store in between.
  function void detect(pn_mdp_op store, longint t);
    int i = index_of(store);
    pn_mdp_op between[$];
    if (i < 0) return;
    for (int j = i + 1; j < live.size(); j++) begin
      pn_mdp_op op = live[j];
      bit shadowed = 0;
      if (op.store) begin
        if (op.issued) between.push_back(op);
        continue;
      end
      if (!op.issued || !op.overlaps(store)) continue;
      foreach (between[b]) if (between[b].issue_cycle < op.issue_cycle && between[b].covers(op)) shadowed = 1;
      if (shadowed) continue;
      if (vsq_op == null || op.seq < vsq_op.seq) begin
        vsq_op = op;
        vsq_due = t + $urandom_range(vio_delay_min, vio_delay_max);
      end
      if (!op.violated) begin
        op.violated = 1;
        vq.push_back('{op.pc, store.pc});
        n_violations++;
        if (counting) counted_violations++;
      end
      return;
    end
  endfunction

  // VIOLATION PORT
  function void plan_violation_port(ref pn_mdp_drive_t d);
    if (intake && vq.size() < 2)
      vq.push_back('{intake_pc[$urandom_range(0, 7)], intake_pc[$urandom_range(8, 15)]});
    if (!vio_offer && vq.size() > 0 && (intake || $urandom_range(0, 99) >= p_vio_gap)) vio_offer = 1;
    d.vio_valid = vio_offer;
    if (vio_offer) begin
      d.vio_load_pc = vq[0].load_pc;
      d.vio_store_pc = vq[0].store_pc;
    end
  endfunction

  // RETIREMENT
  // The oldest op leaves once issued, a store one cycle later so that an
  // answer of its issue cycle can still name it. A violated load waits for
  // its squash.
  function void retire(longint t);
    while (live.size() > 0 && live[0].issued && live[0].issue_cycle < t && !live[0].violated)
      retire_op(live.pop_front());
  endfunction

  function void retire_op(pn_mdp_op op);
    release_store(op);
    if (op.store) begin
      n_retired_stores++;
      return;
    end
    n_retired_loads++;
    if (!counting && n_retired_loads > warmup) begin
      counting = 1;
      count_from_cycle = op.issue_cycle;
    end
    if (!counting) return;
    counted_loads++;
    counted_waits += op.waits;
    counted_needless += op.needless;
  endfunction
endclass
