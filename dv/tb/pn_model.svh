class pn_entry;
  int        tag;
  int        row;
  int        y;
  bit        d;
  bit        path_dir;                  // d, flipped once its misprediction won
  int        wread[];                   // banks 0..H as read
  int        sr_before[];
  bit [30:0] sg_before;
endclass

class pn_update;
  longint seq;
  longint push_cycle;                   // cycle its commit was accepted
  longint done_cycle = -1;              // report cycle of its last op
  int     row[];
  bit     inc[];
  bit     pending[];
  int     left;
endclass

class pn_pending_block;
  longint    cycle;
  bit [1:0]  slot_valid;
  int        row[2];
  int        w0[];
  int        w1[];
  bit        enable;
endclass

typedef struct {
  bit        valid;
  bit [1:0]  answered;
  bit [1:0]  taken;
  int        y[2];
  int        tag[2];
  bit [30:0] hist;
  longint    accept_cycle;
} pn_expect_rsp_t;

class pn_model;
  pn_cfg           cfg;
  pn_scoreboard    sb;

  // TABLE AND SPECULATIVE STATE
  int              wt[][];              // [bank][row]
  int              sr[];                // SR[0..H], SR[0] stays zero
  bit [30:0]       sg;
  int              r[];
  bit [30:0]       g;
  int              path[];              // path[1..H]
  bit [30:0]       hist_mask;
  bit [447:0]      sr_mask;

  // RING
  pn_entry         ring_q[$];           // oldest first
  int              head_tag;
  int              next_tag;

  // UPDATE QUEUE
  pn_update        uq_arr[];
  pn_update        staged_q[$];         // trained commits before the end of their T1
  longint          pushed;              // updates in the queue since reset
  longint          trained;             // updates pushed or staged since reset
  longint          oldest_seq;
  longint          free_next;           // oldest update whose entry is not freed
  int              level_now;           // UQ_LEVEL of this cycle and the last
  int              level_last;

  // COMMIT READY
  bit              cmt_ready_prev;
  int              cmt_ready_slack = 1;
  longint          freed_at[longint];   // free cycle by update number, recent ones only
  int              commits_now;         // commit slots that took effect this cycle
  longint          last_ignored_cycle = -1;
  int              ncmt_at[longint];    // commits accepted in a cycle, recent cycles only
  longint          trained_end[longint]; // trained at the end of a cycle, recent cycles only

  // REGISTERS
  bit              enable;
  int              theta;
  bit [31:0]       counter[4];          // NPRED, NCMT, NMISP, NSTALL
  longint          counter_event[4];
  bit              counter_cleared[4];
  longint          counter_cleared_at[4];
  int              nmisp_carry;
  int              nmisp_pending_prev;
  int              misp_commits_now;

  // PIPELINE
  pn_pending_block pend;
  pn_expect_rsp_t  exp_cur;
  pn_expect_rsp_t  exp_next;
  bit              in_reset_prev = 1;
  longint          sweep_first;
  longint          ready_from;

  // OBSERVATION HISTORY
  bit [447:0]      sr_end_prev;
  bit [30:0]       sg_end_prev;
  bit              event_prev = 1;
  bit [447:0]      r_end[2];
  bit [30:0]       g_end[2];
  bit              obs_valid[2];
  bit              rows_reported_prev[int];
  bit              rows_reported_now[int];

  // RECOVERY MEASUREMENT
  int              redirects;
  int              corrected_presented;
  int              corrected_accepted;
  int              corrected_answered;
  int              bubbles;
  int              exempt_ring_full;
  int              exempt_killed;
  longint          corrected_watch = -1;

  // EVENTS OF THE LAST CYCLE
  bit              last_redirect;
  bit              last_redirect_req;
  int              last_winner_tag;
  bit              last_winner_keep;
  bit              prev_redirect;
  bit              flush_prev;
  bit              prev_redirect_noreq;
  int              prev_winner_tag;
  pn_update        last_update;
  bit              last_flush;
  longint          last_event_cycle;
  int              obs_checks_sr;
  int              obs_checks_r;
  bit              check_sr_obs = 1;
  bit              check_r_obs = 1;
  bit              apb_done_prev;

  function new(pn_cfg cfg, pn_scoreboard sb);
    this.cfg = cfg;
    this.sb = sb;
    wt = new[cfg.banks];
    foreach (wt[j]) wt[j] = new[cfg.nrows];
    uq_arr = new[cfg.uq];
    hist_mask = (31'h1 << cfg.h) - 1;
    if (cfg.h == 31) hist_mask = '1;
    sr_mask = 0;
    for (int k = 0; k < cfg.h * 14; k++) sr_mask[k] = 1;
    reset_state();
  endfunction

  function void reset_state();
    foreach (wt[j, i]) wt[j][i] = 0;
    sr = new[cfg.h + 1];
    r = new[cfg.h + 1];
    path = new[cfg.h + 1];
    sg = 0;
    g = 0;
    ring_q.delete();
    head_tag = 0;
    next_tag = 0;
    foreach (uq_arr[q]) uq_arr[q] = null;
    staged_q.delete();
    pushed = 0;
    trained = 0;
    oldest_seq = 0;
    free_next = 0;
    level_now = 0;
    level_last = 0;
    commits_now = 0;
    cmt_ready_prev = 0;
    freed_at.delete();
    ncmt_at.delete();
    trained_end.delete();
    enable = 1;
    theta = cfg.theta_reset;
    foreach (counter[k]) counter[k] = 0;
    foreach (counter_event[k]) counter_event[k] = -10;
    nmisp_carry = 0;
    nmisp_pending_prev = 0;
    foreach (counter_cleared[k]) counter_cleared[k] = 0;
    foreach (counter_cleared_at[k]) counter_cleared_at[k] = -10;
    pend = null;
    exp_cur = '{default: 0};
    exp_next = '{default: 0};
    sr_end_prev = 0;
    sg_end_prev = 0;
    event_prev = 1;
    obs_valid[0] = 0;
    obs_valid[1] = 0;
    rows_reported_prev.delete();
    rows_reported_now.delete();
    corrected_watch = -1;
    last_update = null;
    last_redirect = 0;
    apb_done_prev = 0;
  endfunction

  // ALGORITHM
  function void advance(ref int s[], ref bit [30:0] h, input int wr[], input bit dir);
    int ns[] = new[cfg.h + 1];
    ns[0] = 0;
    for (int j = 1; j <= cfg.h; j++) ns[cfg.h-j+1] = s[cfg.h-j] + (dir ? wr[j] : ones_neg(wr[j]));
    s = ns;
    h = ((h << 1) | 31'(dir)) & hist_mask;
  endfunction

  function bit [447:0] pack_sr(int s[]);
    bit [447:0] v = 0;
    for (int k = 1; k <= cfg.h; k++) v[(k-1)*14+:14] = 14'(s[k]);
    return v;
  endfunction

  function int live_count();
    return ring_q.size();
  endfunction

  function int age_of(int tag);
    int age = (tag - head_tag) & (cfg.ring - 1);
    return (age < ring_q.size()) ? age : -1;
  endfunction

  function bit live_range_wrapped();
    return head_tag + ring_q.size() > cfg.ring;
  endfunction

  // Queue entry of an update
  function int entry_index(longint seq);
    return int'(seq & longint'(cfg.uq - 1));
  endfunction

  // Queue occupancy
  function int update_level();
    return int'(trained - oldest_seq);
  endfunction

  // CYCLE
  function void step(pn_sample_t s);
    longint c = s.cycle;
    bit sweeping;
    bit accepted;
    int ncmt;
    int w_idx = -1;
    bit w_keep;
    bit event_now;
    int need;
    bit [1:0] res_misp;
    int res_idx[2];
    int live_start;

    sb.cycle = c;
    misp_commits_now = 0;
    commits_now = 0;
    prev_redirect = last_redirect;
    prev_winner_tag = last_winner_tag;
    prev_redirect_noreq = last_redirect && !last_redirect_req;
    last_redirect = 0;
    last_flush = 0;

    if (s.in_reset) begin
      reset_state();
      in_reset_prev = 1;
      // The first cycle is skipped, because from a random start the
      // synchronized reset can be low before the first edge.
      if (c > 0) check_reset_outputs(s);
      return;
    end
    if (in_reset_prev) begin
      sweep_first = c;
      ready_from = c + cfg.sweep_cycles;
      in_reset_prev = 0;
    end
    sweeping = c < ready_from;
    level_last = level_now;
    level_now = status_level();

    // The first cycle out of reset has one APB wait state.
    sb.check(s.pready == (c != sweep_first), "pn_apb_pready wrong outside reset");
    if (s.psel && s.penable && c == sweep_first) sb.hit("apb_first_cycle_after_reset");
    if (s.psel && !s.penable && apb_done_prev) sb.hit("apb_back_to_back");
    apb_done_prev = s.psel && s.penable && s.pready;
    if (s.psel && s.penable && s.pready) begin
      if (c == ready_from) sb.hit("apb_first_cycle_after_sweep");
      apb_access(s);
    end

    check_response(s);

    // Request and commit handshakes
    accepted = s.req_valid && s.req_ready;
    live_start = ring_q.size();
    ncmt = 0;
    if (s.cmt_ready && s.cmt_valid[0]) ncmt = s.cmt_valid[1] ? 2 : 1;
    if (sweeping) begin
      sb.check(!s.req_ready, "pn_req_ready_p0 high during the clear sweep");
      sb.check(!s.cmt_ready, "pn_cmt_ready high during the clear sweep");
      if (c == ready_from - 1) sb.hit("sweep_last_cycle");
      if (c == sweep_first && s.req_valid) sb.hit("request_first_after_reset");
      if (s.cmt_valid[0]) sb.hit("commit_presented_in_sweep");
      accepted = 0;
      ncmt = 0;
    end else begin
      need = ring_q.size() + (pend != null ? 2 : 0) + 2;
      if (need <= cfg.ring)
        sb.check(s.req_ready, "pn_req_ready_p0 low with room in the ring",
                 $sformatf("live=%0d p1=%0d", ring_q.size(), pend != null));
      if (c > ready_from && !s.cmt_ready) begin
        if (room_certain(c, cmt_ready_slack))
          sb.fail("pn_cmt_ready low although two more commits cannot overflow the update queue",
                  $sformatf("level %0d, %0d updates staged", update_level(), staged_q.size()));
        else if (room_certain(c, 0)) sb.hit("cmt_ready_low_within_slack");
        else sb.hit("cmt_ready_low_without_room");
      end
      if (c == ready_from) begin
        sb.check(s.req_ready, "pn_req_ready_p0 low in the cycle after the sweep");
        sb.check(s.cmt_ready, "pn_cmt_ready low in the cycle after the sweep");
        if (s.req_valid) sb.hit("request_first_after_sweep");
      end
    end

    // A commit slot without a live tag at the start of the cycle is ignored.
    if (ncmt > live_start) begin
      sb.hit(live_start == 0 ? "commit_ignored_no_live_tag" : "commit_slot1_ignored");
      if (c == ready_from) sb.hit("commit_ignored_after_sweep");
      last_ignored_cycle = c;
      ncmt = live_start;
    end
    commits_now = ncmt;
    if (accepted) begin
      pn_block chk = new();
      chk.slot_valid = s.req_slot_valid;
      chk.offset[0] = s.req_slot_offset[3:0];
      chk.offset[1] = s.req_slot_offset[7:4];
      if (!chk.legal()) sb.fail("request breaks the slot rules", chk.image());
    end

    // Recovery winner
    res_misp = 0;
    if (!sweeping) begin
      for (int p = 0; p < 2; p++) begin
        res_idx[p] = -1;
        if (!s.res_valid[p]) continue;
        res_idx[p] = age_of(int'(s.res_tag[p]));
        if (res_idx[p] < 0) begin
          sb.hit("resolution_not_live");
          continue;
        end
        if (s.res_taken[p] != ring_q[res_idx[p]].d) begin
          res_misp[p] = 1;
          if (!s.flush && (w_idx < 0 || res_idx[p] < w_idx)) begin
            w_idx = res_idx[p];
            w_keep = 0;
          end
        end
      end
      if (s.sqa_valid) begin
        int idx = age_of(int'(s.sqa_tag));
        if (idx < 0) sb.hit("squash_after_not_live");
        else if (!s.flush && (w_idx < 0 || idx < w_idx)) begin
          w_idx = idx;
          w_keep = 1;
        end
        if (idx >= 0 && idx < ncmt) sb.hit(idx == 0 ? "squash_after_commit_same_cycle" : "squash_after_commit_slot1");
        if (idx >= 0 && res_misp != 0) begin
          for (int p = 0; p < 2; p++)
            if (res_misp[p] && res_idx[p] == idx) sb.hit("squash_after_with_misp_same");
            else if (res_misp[p] && res_idx[p] < idx) sb.hit("squash_after_with_misp_older");
            else if (res_misp[p]) sb.hit("squash_after_with_misp_younger");
        end
      end
      cover_resolutions(s, res_idx, res_misp, ncmt);
    end

    event_now = 0;
    if (sweeping) begin
      if (pend != null) sb.fail("model: block accepted during the sweep");
    end else if (s.flush) begin
      event_now = 1;
      last_flush = 1;
      last_event_cycle = c;
      if (pend != null) sb.hit("flush_kills_p1");
      if (accepted) sb.hit("flush_kills_request");
      if (w_idx >= 0 || s.sqa_valid || s.res_valid != 0) sb.hit("flush_with_redirect");
      if (s.req_valid && !s.req_ready && ring_q.size() >= cfg.ring - 3) sb.hit("flush_ring_full");
      if (ncmt == 2) sb.hit("flush_with_two_commits");
      if (update_level() >= cfg.uq - 1) sb.hit("flush_update_queue_full");
      pend = null;
      do_commits(s, c, ncmt);
      ring_q.delete();
      next_tag = head_tag;
      sr = r;
      sg = g;
      track_corrected(1);
    end else if (w_idx >= 0) begin
      event_now = 1;
      last_redirect = 1;
      last_winner_tag = ring_q[w_idx].tag;
      last_winner_keep = w_keep;
      last_redirect_req = s.req_valid;
      last_event_cycle = c;
      if (prev_redirect && !w_keep && age_of(prev_winner_tag) > w_idx) sb.hit("misp_older_after_younger");
      sb.hit(w_keep ? "redirect_squash_after" : "redirect_mispredict");
      if (!enable) sb.hit("redirect_disabled");
      redirect_measure(s, w_idx, accepted);
      if (pend != null) sb.hit("redirect_kills_p1");
      if (!s.req_valid) sb.hit("redirect_no_request");
      if (ring_q.size() >= cfg.ring - 1) sb.hit("redirect_ring_full");
      if (ring_q.size() >= cfg.ring - 1 && w_idx <= cfg.ring - 3 && accepted) sb.hit("redirect_ring_full_accepted");
      if (ring_q.size() >= cfg.ring - 1 && w_idx == cfg.ring - 3 && accepted) sb.hit("redirect_ring_full_age_limit");
      if (ring_q.size() >= cfg.ring - 1 && w_idx > cfg.ring - 3 && s.req_valid) sb.hit("redirect_ring_full_age_over");
      pend = null;
      ring_q = ring_q[0:w_idx];
      next_tag = cfg.tag_add(head_tag, w_idx + 1);
      restore(w_idx, w_keep);
      do_commits(s, c, ncmt);
    end else begin
      track_corrected(0);
      do_commits(s, c, ncmt);
      if (pend != null) predict(pend);
    end

    if (accepted && flush_prev) sb.hit("request_after_flush");
    flush_prev = s.flush && !sweeping;
    if (accepted && !s.flush) pend = capture(s, c, event_now);
    else pend = null;

    apply_reports(s, c);
    free_entries(c);
    if (cmt_ready_prev) check_ready_room(c);
    install_updates(c);
    cmt_ready_prev = !sweeping && s.cmt_ready;
    ncmt_at[c] = ncmt;
    trained_end[c] = trained;
    if (ncmt_at.exists(c - 16)) ncmt_at.delete(c - 16);
    if (trained_end.exists(c - 16)) trained_end.delete(c - 16);
    count_events(s, c, ncmt);
    observe_state(s, event_now);
    exp_cur = exp_next;
    exp_next = '{default: 0};
  endfunction

  // RESPONSE
  function void check_reset_outputs(pn_sample_t s);
    sb.check(!s.req_ready && !s.cmt_ready && !s.pready, "ready high in reset",
             $sformatf("req %b cmt %b apb %b", s.req_ready, s.cmt_ready, s.pready));
    sb.check(!s.rsp_valid && s.rsp_slot_valid == 0 && s.rsp_taken == 0 && s.rsp_y == 0 &&
             s.rsp_tag == 0 && s.rsp_hist == 0, "response register not zero in reset");
    sb.check(s.prdata == 0 && !s.pslverr, "APB output not zero in reset");
  endfunction

  function void check_response(pn_sample_t s);
    if (!exp_cur.valid) begin
      sb.check(!s.rsp_valid, "unexpected response");
      return;
    end
    sb.check(s.rsp_valid, "missing response", $sformatf("block accepted in %0d", exp_cur.accept_cycle));
    if (!s.rsp_valid) return;
    sb.check(s.rsp_slot_valid == exp_cur.answered, "pn_rsp_slot_valid_p2",
             $sformatf("seen %b expected %b", s.rsp_slot_valid, exp_cur.answered));
    sb.check(s.rsp_hist == exp_cur.hist, "pn_rsp_hist_p2",
             $sformatf("seen %h expected %h", s.rsp_hist, exp_cur.hist));
    for (int k = 0; k < 2; k++) begin
      if (!exp_cur.answered[k]) continue;
      sb.check(s.rsp_taken[k] == exp_cur.taken[k], "pn_rsp_taken_p2",
               $sformatf("slot %0d seen %b expected %b", k, s.rsp_taken[k], exp_cur.taken[k]));
      sb.check(sext14(s.rsp_y[k*14+:14]) == exp_cur.y[k], "pn_rsp_y_p2",
               $sformatf("slot %0d seen %0d expected %0d", k, sext14(s.rsp_y[k*14+:14]), exp_cur.y[k]));
      sb.check(int'(s.rsp_tag[k]) == exp_cur.tag[k], "pn_rsp_tag_p2",
               $sformatf("slot %0d seen %0d expected %0d", k, s.rsp_tag[k], exp_cur.tag[k]));
    end
  endfunction

  // PREDICTION
  function pn_pending_block capture(pn_sample_t s, longint c, bit redirect_now);
    pn_pending_block p = new();
    p.cycle = c;
    p.slot_valid = s.req_slot_valid;
    cfg.block_rows(s.req_addr, s.req_slot_valid, s.req_slot_offset, p.row[0], p.row[1]);
    p.w0 = new[cfg.banks];
    p.w1 = new[cfg.banks];
    for (int j = 0; j < cfg.banks; j++) begin
      p.w0[j] = wt[j][p.row[0]];
      p.w1[j] = wt[j][p.row[1]];
    end
    p.enable = enable;
    if (prev_redirect_noreq && s.req_slot_valid == 0) sb.hit("zero_slot_after_redirect_no_request");
    for (int k = 0; k < 2; k++) begin
      if (!p.slot_valid[k]) continue;
      if (rows_reported_prev.exists(p.row[k]) || rows_reported_now.exists(p.row[k])) begin
        sb.hit("request_row_in_training_window");
        if (redirect_now) sb.hit("redirect_request_training_same_row");
      end
    end
    if (s.req_slot_valid == 2'b11) begin
      int r0;
      int r1;
      cfg.block_rows(s.req_addr, 2'b01, s.req_slot_offset, r0, r1);
      r1 = cfg.pc_row({s.req_addr[38:5], s.req_slot_offset[7:4], 1'b0});
      if ((r0 & 3) == (r1 & 3)) sb.hit("slot1_sub_bank_moved");
    end
    return p;
  endfunction

  function void predict(pn_pending_block p);
    pn_expect_rsp_t e = '{default: 0};
    e.valid = 1;
    e.hist = sg;
    e.accept_cycle = p.cycle;
    for (int k = 0; k < 2; k++) begin
      pn_entry n;
      int wr[];
      if (!p.slot_valid[k]) break;
      if (k == 1 && e.taken[0]) begin
        sb.hit("slot0_taken_slot1_dropped");
        break;
      end
      wr = k ? p.w1 : p.w0;
      n = new();
      n.tag = next_tag;
      n.row = p.row[k];
      n.y = sr[cfg.h] + wr[0];
      n.d = p.enable ? (n.y >= 0) : 1'b0;
      n.path_dir = n.d;
      n.wread = wr;
      n.sr_before = sr;
      n.sg_before = sg;
      if (n.y == 0) sb.hit(p.enable ? "y_zero_taken" : "y_zero_disabled");
      if (!p.enable) sb.hit("predict_disabled");
      if (!n.d) for (int j = 1; j <= cfg.h; j++) if (wr[j] == -128) begin
        sb.hit("neg_of_min_weight");
        break;
      end
      if (n.d) for (int j = 1; j <= cfg.h; j++) if (wr[j] == 127) begin
        sb.hit("max_weight_added");
        break;
      end
      ring_q.push_back(n);
      if (ring_q.size() > cfg.ring)
        sb.fail("ring overflow: a block was accepted without room", $sformatf("live=%0d", ring_q.size()));
      if (ring_q.size() == cfg.ring) sb.hit("ring_full");
      advance(sr, sg, wr, n.d);
      next_tag = cfg.tag_add(next_tag, 1);
      e.answered[k] = 1;
      e.taken[k] = n.d;
      e.y[k] = n.y;
      e.tag[k] = n.tag;
    end
    if (p.slot_valid == 0) sb.hit("block_no_slot");
    if (e.answered == 2'b11) sb.hit("block_two_answered");
    exp_next = e;
  endfunction

  // RESTORE AND COMMIT
  function void restore(int w_idx, bit keep);
    int s[] = r;
    bit [30:0] h = g;
    int cs[];
    bit [30:0] ch;
    bit dir;
    for (int k = 0; k <= w_idx; k++) begin
      dir = ring_q[k].path_dir;
      if (k == w_idx) begin
        dir = keep ? ring_q[k].path_dir : !ring_q[k].d;
        if (keep && ring_q[k].path_dir != ring_q[k].d) sb.hit("squash_after_of_redirected_branch");
      end
      advance(s, h, ring_q[k].wread, dir);
    end
    ring_q[w_idx].path_dir = dir;
    cs = ring_q[w_idx].sr_before;
    ch = ring_q[w_idx].sg_before;
    advance(cs, ch, ring_q[w_idx].wread, dir);
    sb.check(pack_sr(cs) == pack_sr(s) && ch == h, "model: checkpoint disagrees with the surviving path");
    sr = s;
    sg = h;
  endfunction

  function void do_commits(pn_sample_t s, longint c, int n);
    for (int k = 0; k < n; k++) begin
      pn_entry e;
      bit o = s.cmt_taken[k];
      bit train;
      int absy;
      if (ring_q.size() == 0) begin
        sb.fail("commit with no live branch");
        return;
      end
      e = ring_q[0];
      if (int'(s.cmt_tag[k]) != e.tag) begin
        sb.fail("commit tag is not the oldest live", $sformatf("seen %0d expected %0d", s.cmt_tag[k], e.tag));
        return;
      end
      absy = e.y < 0 ? -e.y : e.y;
      train = enable && (o != e.d || absy <= theta);
      if (enable && o == e.d && absy == theta) sb.hit("train_y_equals_theta");
      if (enable && o == e.d && absy == theta + 1) sb.hit("no_train_y_theta_plus_one");
      if (!enable) sb.hit("commit_disabled");
      if (train) push_update(e, o, c);
      if (o != e.d) begin
        nmisp_carry++;
        misp_commits_now++;
      end
      for (int j = cfg.h; j >= 2; j--) path[j] = path[j-1];
      path[1] = e.row;
      advance(r, g, e.wread, o);
      void'(ring_q.pop_front());
      head_tag = cfg.tag_add(head_tag, 1);
    end
  endfunction

  // TRAINING
  // The update is staged here and enters the queue at the end of its T1 cycle.
  function void push_update(pn_entry e, bit o, longint c);
    pn_update u = new();
    u.seq = trained;
    u.push_cycle = c;
    u.row = new[cfg.banks];
    u.inc = new[cfg.banks];
    u.pending = new[cfg.banks];
    u.row[0] = e.row;
    u.inc[0] = o;
    for (int j = 1; j <= cfg.h; j++) begin
      u.row[j] = path[j];
      u.inc[j] = (g[j-1] == o);
    end
    foreach (u.pending[j]) u.pending[j] = 1;
    u.left = cfg.banks;
    if (last_update != null && last_update.row[0] == u.row[0] && c - last_update.push_cycle <= 1)
      sb.hit(last_update.inc[0] == u.inc[0] ? "same_weight_back_to_back" : "same_weight_back_to_back_opposite");
    last_update = u;
    staged_q.push_back(u);
    trained++;
    if (update_level() == cfg.uq) sb.hit("update_queue_full");
  endfunction

  // An entry is free once every op of its update has taken effect, so an
  // update may take an entry whose last op is reported in its own T1 cycle.
  function void install_updates(longint c);
    while (staged_q.size() > 0 && staged_q[0].push_cycle < c) begin
      pn_update u = staged_q.pop_front();
      int q = entry_index(u.seq);
      if (uq_arr[q] != null && uq_arr[q].left > 0)
        sb.fail("update queue overflow: an update was pushed onto a busy entry", $sformatf("entry %0d", q));
      uq_arr[q] = u;
      pushed++;
    end
  endfunction

  function bit freed_by(longint seq, longint limit);
    if (seq < 0) return 1;
    if (freed_at.exists(seq)) return freed_at[seq] <= limit;
    return seq < free_next;
  endfunction

  // Entries are freed in queue order, at most two a cycle, from the cycle
  // after the report of their last op.
  function void free_entries(longint c);
    int n = 0;
    longint old_seq;
    while (n < 2 && free_next < pushed) begin
      pn_update u = uq_arr[entry_index(free_next)];
      if (u.left > 0 || u.done_cycle >= c) break;
      freed_at[free_next] = c;
      if (c > u.done_cycle + 1) sb.hit("uq_free_delayed");
      free_next++;
      n++;
    end
    if (n == 2) sb.hit("uq_two_freed_one_cycle");
    while (freed_at.first(old_seq) && old_seq < free_next - 4 * cfg.uq) freed_at.delete(old_seq);
  endfunction

  // UQ_LEVEL as read in this cycle: pushes and frees up to the previous cycle
  function int status_level();
    return int'(pushed - free_next);
  endfunction

  // Ready was high in cycle c - 1, so two commits accepted then, both
  // training, must find their entries free at the end of their T1 cycle c.
  function void check_ready_room(longint c);
    longint first = trained_end.exists(c - 2) ? trained_end[c - 2] : 0;
    for (longint seq = first; seq < first + 2; seq++) begin
      sb.check(freed_by(seq - cfg.uq, c), "pn_cmt_ready high although two more commits could overflow the update queue",
               $sformatf("entry %0d holds update %0d", entry_index(seq), seq - cfg.uq));
      if (seq >= cfg.uq && freed_at.exists(seq - cfg.uq) && freed_at[seq - cfg.uq] >= c - 3)
        sb.hit("cmt_ready_on_recent_free");
    end
  endfunction

  // Whether every entry that the commits of cycles c - 1 - slack to c - 1, and
  // two more, could take was free by the end of cycle c - 1 - slack. Commits
  // after that cycle count as trained.
  function bit room_certain(longint c, int slack);
    longint limit = c - 1 - slack;
    longint first = trained_end.exists(limit - 1) ? trained_end[limit - 1] : 0;
    int     more = 2;
    for (longint t = limit; t < c; t++) if (ncmt_at.exists(t)) more += ncmt_at[t];
    for (longint seq = first; seq < first + more; seq++) if (!freed_by(seq - cfg.uq, limit)) return 0;
    return 1;
  endfunction

  // Take-effect reports, oldest first
  function void apply_reports(pn_sample_t s, longint c);
    bit [1023:0] left_bits;
    int per_weight[string];
    rows_reported_prev = rows_reported_now;
    rows_reported_now.delete();
    if (s.op_done == 0) return;
    left_bits = s.op_done;
    for (longint seq = oldest_seq; seq < pushed; seq++) begin
      int q = entry_index(seq);
      pn_update u = uq_arr[q];
      for (int j = 0; j < cfg.banks; j++) begin
        int bitpos = j * cfg.uq + q;
        string key;
        if (!left_bits[bitpos]) continue;
        left_bits[bitpos] = 0;
        sb.check(u.pending[j], "op reported twice", $sformatf("bank %0d entry %0d", j, q));
        if (!u.pending[j]) continue;
        sb.check(c >= u.push_cycle + 2, "op reported before the cycle after its T1",
                 $sformatf("bank %0d entry %0d commit %0d", j, q, u.push_cycle));
        for (longint older = oldest_seq; older < seq; older++) begin
          pn_update o = uq_arr[entry_index(older)];
          if (o.pending[j] && o.row[j] == u.row[j])
            sb.fail("op reported ahead of an older op on the same weight",
                    $sformatf("bank %0d row %0d entries %0d/%0d", j, u.row[j], entry_index(older), q));
        end
        key = $sformatf("%0d/%0d", j, u.row[j]);
        if (per_weight.exists(key)) begin
          sb.hit("two_ops_one_weight_one_cycle");
          if (per_weight[key] != int'(u.inc[j])) sb.hit("opposite_ops_one_weight_one_cycle");
        end
        per_weight[key] = u.inc[j];
        if (u.inc[j] && wt[j][u.row[j]] == 127) sb.hit("saturate_at_max");
        if (!u.inc[j] && wt[j][u.row[j]] == -128) sb.hit("saturate_at_min");
        wt[j][u.row[j]] = sat_step(wt[j][u.row[j]], u.inc[j]);
        rows_reported_now[u.row[j]] = 1;
        u.pending[j] = 0;
        u.left--;
        if (u.left == 0) u.done_cycle = c;
      end
    end
    if (left_bits != 0)
      sb.fail("op reported that was never pushed, or in its own T1 cycle", $sformatf("bits %h", left_bits));
    while (oldest_seq < pushed && uq_arr[entry_index(oldest_seq)].left == 0) oldest_seq++;
  endfunction

  // COUNTERS AND OBSERVED STATE
  function void count_events(pn_sample_t s, longint c, int ncmt);
    int ev[4];
    ev[0] = exp_cur.valid ? int'(exp_cur.answered[0]) + int'(exp_cur.answered[1]) : 0;
    ev[1] = ncmt;
    ev[2] = nmisp_pending_prev;
    ev[3] = (s.cmt_valid[0] && !s.cmt_ready) ? 1 : 0;
    nmisp_pending_prev = nmisp_carry;
    nmisp_carry = 0;
    if (ev[3]) sb.hit("retire_stall");
    for (int k = 0; k < 4; k++) begin
      if (counter_cleared[k]) begin
        counter[k] = 0;
        if (ev[k] != 0) sb.hit("counter_event_lost_to_write");
      end else counter[k] += 32'(ev[k]);
      if (ev[k] != 0) counter_event[k] = c;
      counter_cleared[k] = 0;
    end
  endfunction

  function void observe_state(pn_sample_t s, bit event_now);
    if (!event_prev && check_sr_obs) begin
      sb.check((s.sr_q & sr_mask) == sr_end_prev, "pn_sum_sr_q differs from the model's SR");
      sb.check((s.hist_q & hist_mask) == sg_end_prev, "pn_sum_hist_q differs from the model's SG",
               $sformatf("seen %h expected %h", s.hist_q & hist_mask, sg_end_prev));
      obs_checks_sr++;
      if (last_event_cycle == s.cycle - 2) sb.hit("sr_checked_after_recovery");
    end
    if (obs_valid[1] && check_r_obs) begin
      sb.check((s.r_q & sr_mask) == r_end[1], "pn_trn_r_q differs from the model's R");
      sb.check((s.g_q & hist_mask) == g_end[1], "pn_trn_g_q differs from the model's G");
      obs_checks_r++;
    end
    sr_end_prev = pack_sr(sr);
    sg_end_prev = sg;
    event_prev = event_now;
    r_end[1] = r_end[0];
    g_end[1] = g_end[0];
    obs_valid[1] = obs_valid[0];
    r_end[0] = pack_sr(r);
    g_end[0] = g;
    obs_valid[0] = 1;
  endfunction

  // RECOVERY MEASUREMENT
  function void redirect_measure(pn_sample_t s, int age, bit accepted);
    track_corrected(1);
    redirects++;
    if (age <= cfg.ring - 3) sb.check(s.req_ready, "pn_req_ready_p0 low in a redirect cycle with room",
                                      $sformatf("winner age %0d", age));
    if (!s.req_valid) return;
    corrected_presented++;
    if (accepted) begin
      corrected_accepted++;
      corrected_watch = s.cycle;
    end else if (age > cfg.ring - 3) exempt_ring_full++;
    else bubbles++;
  endfunction

  // Corrected block outcome
  function void track_corrected(bit killed);
    if (corrected_watch < 0) return;
    if (killed) exempt_killed++;
    else corrected_answered++;
    corrected_watch = -1;
  endfunction

  // REGISTERS
  function void apb_access(pn_sample_t s);
    bit [11:0] a = s.paddr;
    bit ok = (a[1:0] == 0) && (a <= REG_NSTALL);
    bit [31:0] expect_data;
    if (!ok) begin
      sb.check(s.pslverr, "PSLVERR low for a bad address", $sformatf("addr %h", a));
      if (!s.pwrite) sb.check(s.prdata == 0, "read of a bad address not zero");
      sb.hit(s.pwrite ? "apb_bad_write" : "apb_bad_read");
      return;
    end
    sb.check(!s.pslverr, "PSLVERR high for a register", $sformatf("addr %h", a));
    if (!s.pwrite) begin
      case (a)
        REG_CTRL: expect_data = {31'b0, enable};
        REG_THETA: expect_data = 32'(theta);
        REG_STATUS: begin
          bit busy = s.cycle < ready_from;
          int level = level_now;
          expect_data = {19'b0, 5'(level), 7'b0, busy};
          if (busy) sb.hit("status_read_in_sweep");
          if (s.cycle == ready_from - 1) sb.hit("status_read_last_sweep_cycle");
          if (s.cycle == ready_from) sb.hit("status_read_first_after_sweep");
          if (level > 0) sb.hit("status_read_uq_busy");
          if (level != level_last) sb.hit("status_read_uq_changed");
        end
        REG_CONFIG: expect_data = {8'(cfg.uq_w), 8'(cfg.ring_w), 8'(cfg.log2n), 8'(cfg.h)};
        // A counter reads as it stood at the start of the access phase,
        // without the events of this cycle.
        default: begin
          int k = (a - REG_NPRED) >> 2;
          expect_data = counter[k];
          sb.hit(s.cycle == counter_event[k] + 1 ? "counter_read_event_last_cycle" : "counter_read_quiet");
          if (counter_cleared_at[k] == s.cycle - 2) sb.hit("counter_read_back_to_back_with_write");
        end
      endcase
      sb.check(s.prdata == expect_data, "APB read data",
               $sformatf("addr %h seen %h expected %h", a, s.prdata, expect_data));
      return;
    end
    case (a)
      REG_CTRL: begin
        if (enable != s.pwdata[0]) sb.hit("enable_changed");
        enable = s.pwdata[0];
      end
      REG_THETA: begin
        if (theta != int'(s.pwdata[12:0])) sb.hit("theta_changed");
        if (s.cmt_valid[0] && s.cmt_ready) sb.hit("commit_in_theta_write_cycle");
        theta = int'(s.pwdata[12:0]);
      end
      REG_STATUS, REG_CONFIG: sb.hit("apb_read_only_write");
      default: begin
        counter_cleared[(a - REG_NPRED) >> 2] = 1;
        counter_cleared_at[(a - REG_NPRED) >> 2] = s.cycle;
      end
    endcase
  endfunction

  // DRAIN AND COVERAGE
  // Ops not yet reported
  function int pending_ops();
    int n = 0;
    for (longint seq = oldest_seq; seq < pushed; seq++) n += uq_arr[entry_index(seq)].left;
    foreach (staged_q[k]) n += staged_q[k].left;
    return n;
  endfunction

  function void cover_resolutions(pn_sample_t s, int res_idx[2], bit [1:0] res_misp, int ncmt);
    if (res_misp == 2'b11) begin
      sb.hit(res_idx[0] < res_idx[1] ? "dual_misp_older_port0" : "dual_misp_older_port1");
      if (live_range_wrapped()) sb.hit(res_idx[0] < res_idx[1] ? "dual_misp_wrapped_port0" : "dual_misp_wrapped_port1");
    end
    for (int p = 0; p < 2; p++) begin
      if (!s.res_valid[p] || res_idx[p] < 0) continue;
      if (res_idx[p] < ncmt) sb.hit(res_misp[p] ? "resolve_commit_same_cycle_misp" : "resolve_commit_same_cycle");
    end
  endfunction
endclass
