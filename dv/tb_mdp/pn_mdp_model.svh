// RECORDS
typedef struct {
  bit        valid;
  bit        store;
  bit [37:0] pc;
  int        tag;
  int        index;
  bit        has_set;
  int        ssid;
} pn_mdp_slot_t;

typedef struct {
  int     tag;
  bit     has_set;
  int     ssid;
  longint seq;                          // order of entry, for youngest
} pn_mdp_store_t;

typedef struct {
  bit [37:0] load_pc;
  bit [37:0] store_pc;
  longint    accept_cycle;
} pn_mdp_vio_t;

typedef enum int {
  MDP_CNT_NLOAD,
  MDP_CNT_NSTORE,
  MDP_CNT_NLOAD_WAIT,
  MDP_CNT_NSTORE_WAIT,
  MDP_CNT_NVIOL,
  MDP_CNT_NVSTALL,
  MDP_CNT_NSWEEP
} pn_mdp_cnt_e;

class pn_mdp_group;
  longint       accept_cycle;
  pn_mdp_slot_t slot[4];
  bit [3:0]     wait_bits;
  int           wait_tag[4];
  int           rule[4];                // 0 no wait, 1 slot before it, 2 tracker
endclass

// A training write waiting for its cycle
class pn_mdp_pending_write;
  longint        cycle;
  pn_mdp_write_t wr;
  string         why;
endclass

class pn_mdp_model;
  pn_mdp_cfg           cfg;
  pn_mdp_sb            sb;

  // The first sample with rst_n high is the cycle in which it rose. The
  // synchronizer releases the block at the end of the next one, and one more
  // cycle with the readies low precedes cycle 0.
  int                  reset_lag = 3;
  bit                  stop_on_protocol = 1;

  // TABLE
  int                  ssit[];          // {valid, SSID} as lookups see it
  int                  trained[];       // with every started violation applied

  // DISPATCH PIPELINE
  pn_mdp_group         d1;              // accepted in the last cycle
  pn_mdp_group         d2;              // answered in this cycle

  // TRACKER
  pn_mdp_store_t       trk[$];
  bit                  tail_set;
  int                  tail;
  longint              seq;

  // TRAINING
  pn_mdp_vio_t         vq[$];
  longint              last_start;
  pn_mdp_pending_write trn_wr[$];

  // SWEEP
  bit                  sweep_pending;
  bit                  sweep_running;
  longint              sweep_p;         // start cycle, writes follow it
  bit                  have_b_sweep;
  longint              b_sweep;         // last write of the last sweep
  bit                  have_b_log2;
  longint              b_log2;          // last CLEAR_LOG2 write
  longint              clear_req_at;

  // REGISTERS
  bit                  enable;
  int                  log2_n;
  bit [31:0]           counter[7];
  int                  counter_inc[7];
  bit                  apb_wait;
  bit [31:0]           apb_snap;

  // RESET
  bit                  in_reset_prev = 1;
  longint              cycle0;
  longint              t;               // block cycle of the last step, 0 is cycle 0

  // STATISTICS
  longint              n_groups;
  longint              n_answers;
  longint              n_killed;        // by a squash or flush in D1
  longint              n_loads;
  longint              n_stores;
  longint              n_load_waits;
  longint              n_store_waits;
  longint              n_vio_accepted;  // transfers, dropped ones included
  longint              n_vio_dropped;
  longint              n_trained;
  longint              n_sweeps;
  longint              n_refused;
  longint              n_protocol;

  function new(pn_mdp_cfg cfg, pn_mdp_sb sb);
    this.cfg = cfg;
    this.sb = sb;
    ssit = new[1 << cfg.ssit_w];
    trained = new[1 << cfg.ssit_w];
    reset_state();
  endfunction

  function void reset_state();
    foreach (ssit[i]) ssit[i] = 0;
    foreach (trained[i]) trained[i] = 0;
    d1 = null;
    d2 = null;
    trk.delete();
    tail_set = 0;
    tail = 0;
    vq.delete();
    last_start = -100;
    trn_wr.delete();
    sweep_pending = 0;
    sweep_running = 1;
    sweep_p = -1;
    have_b_sweep = 0;
    have_b_log2 = 0;
    clear_req_at = -100;
    enable = 1;
    log2_n = 20;
    foreach (counter[k]) counter[k] = 0;
    foreach (counter_inc[k]) counter_inc[k] = 0;
    apb_wait = 0;
  endfunction

  function void clear_stats();
    n_groups = 0;
    n_answers = 0;
    n_killed = 0;
    n_loads = 0;
    n_stores = 0;
    n_load_waits = 0;
    n_store_waits = 0;
    n_vio_accepted = 0;
    n_vio_dropped = 0;
    n_trained = 0;
    n_sweeps = 0;
    n_refused = 0;
  endfunction

  // STATE FOR TESTS
  function int vq_level();
    return vq.size();
  endfunction

  function bit sweep_busy();
    return sweep_pending || sweep_running;
  endfunction

  function bit tracked(int tag);
    foreach (trk[i]) if (trk[i].tag == tag) return 1;
    return 0;
  endfunction

  function int ssit_entry(int index);
    return ssit[index];
  endfunction

  function int tracked_count();
    return trk.size();
  endfunction

  // HASHES AND FIELDS
  function int index_of(bit [37:0] pc);
    int v = 0;
    for (int b = 0; b < 38; b++) if (pc[b]) v ^= 1 << (b % cfg.ssit_w);
    return v;
  endfunction

  function int new_ssid(bit [37:0] pc);
    int v = 0;
    for (int b = 0; b < 38; b++) if (pc[b]) v ^= 1 << (b % cfg.ssid_w);
    return v;
  endfunction

  function int tag_mod(int v);
    return v & ((1 << cfg.stag_w()) - 1);
  endfunction

  function int make_entry(bit valid, int ssid);
    return (int'(valid) << cfg.ssid_w) | ssid;
  endfunction

  function bit entry_valid(int e);
    return e[cfg.ssid_w];
  endfunction

  function int entry_ssid(int e);
    return e & ((1 << cfg.ssid_w) - 1);
  endfunction

  function bit [63:0] lane_mask(int lane);
    bit [63:0] ones = (64'd1 << cfg.entry_w()) - 64'd1;
    return ones << (lane * cfg.entry_w());
  endfunction

  function bit [63:0] word_mask();
    bit [63:0] m = 0;
    for (int lane = 0; lane < 8; lane++) m |= lane_mask(lane);
    return m;
  endfunction

  function bit [63:0] word_of(ref int tab[], input int word);
    bit [63:0] d = 0;
    for (int lane = 0; lane < 8; lane++) d |= 64'(tab[word*8+lane]) << (lane * cfg.entry_w());
    return d;
  endfunction

  function void protocol(string what, string detail = "");
    n_protocol++;
    sb.hit("protocol_error");
    if (stop_on_protocol) sb.fail({"protocol: ", what}, detail);
  endfunction

  // CYCLE
  function void step(pn_mdp_sample_t s);
    bit busy;
    bit exp_req_ready;
    bit exp_vio_ready;
    bit exp_pready;
    bit accepted;
    bit vio_taken;
    bit sweep_wr;
    bit req_clear;
    bit req_interval;
    bit log2_write;
    pn_mdp_write_t want;
    string why;
    pn_mdp_group g;
    pn_mdp_group next_d2;
    int issue_tag[$];

    sb.cycle = s.cycle;
    if (s.in_reset) begin
      if (d1 != null || d2 != null) sb.hit("reset_loses_groups");
      if (vq.size() > 0) sb.hit("reset_loses_violations");
      reset_state();
      in_reset_prev = 1;
      // The first sample of a run can come before the reset reaches the flops.
      if (s.cycle > 0) check_quiet(s, "in reset");
      return;
    end
    if (in_reset_prev) begin
      cycle0 = s.cycle + reset_lag;
      in_reset_prev = 0;
    end
    t = s.cycle - cycle0;
    if (s.in.req_valid && !s.req_ready) n_refused++;
    if (t < -1) begin
      check_quiet(s, "before the synchronized reset is released");
      return;
    end

    // START OF THE CYCLE
    busy = sweep_pending || sweep_running;
    exp_req_ready = t >= 0;
    exp_vio_ready = t >= 0 && vq.size() < cfg.vq();
    exp_pready = t >= 0;
    apb_access(s, exp_pready, busy);

    // READIES
    sb.n_ready++;
    sb.check(s.req_ready == exp_req_ready, "pn_mreq_ready_d0",
             $sformatf("seen %b expected %b (block cycle %0d)", s.req_ready, exp_req_ready, t));
    sb.check(s.vio_ready == exp_vio_ready, "pn_mvio_ready",
             $sformatf("seen %b expected %b (queue %0d, block cycle %0d)", s.vio_ready, exp_vio_ready, vq.size(), t));
    sb.check(s.pready == exp_pready, "pn_mapb_pready",
             $sformatf("seen %b expected %b (block cycle %0d)", s.pready, exp_pready, t));

    // ANSWER
    check_answer(s);

    // TABLE WRITE
    sweep_wr = sweep_running && t > sweep_p && t <= sweep_p + cfg.words();
    want = '0;
    why = "";
    if (trn_wr.size() > 0 && trn_wr[0].cycle < t) begin
      sb.fail("model: training write left behind", $sformatf("due in %0d", trn_wr[0].cycle));
      void'(trn_wr.pop_front());
    end
    if (sweep_wr) begin
      want.en = 1;
      want.word = 9'(t - sweep_p - 1);
      want.mask = word_mask();
      why = $sformatf("sweep started in %0d", sweep_p);
      if (t == sweep_p + 1) begin
        counter_event(MDP_CNT_NSWEEP);
        n_sweeps++;
        sb.hit(sweep_p < 0 ? "sweep_after_reset" : "sweep");
      end
      if (trn_wr.size() > 0 && trn_wr[0].cycle == t) sb.fail("model: training write during a sweep");
    end else if (trn_wr.size() > 0 && trn_wr[0].cycle == t) begin
      pn_mdp_pending_write w = trn_wr.pop_front();
      want = w.wr;
      why = w.why;
    end
    check_write(s, want, why);
    apply_write(want, sweep_wr);

    // D1: SEARCH OF THE GROUP ACCEPTED LAST CYCLE
    for (int p = 0; p < 2; p++) if (s.in.issue_valid[p]) issue_tag.push_back(tag_mod(s.in.issue_tag[p]));
    next_d2 = null;
    if (d1 != null) begin
      if (s.in.flush || s.in.squash_valid) begin
        n_killed++;
        sb.hit(s.in.flush ? "flush_kills_d1" : "squash_kills_d1");
        if (s.in.squash_valid && !s.in.flush) check_squash_tag(d1, tag_mod(s.in.squash_tag));
      end else begin
        search(d1, issue_tag);
        next_d2 = d1;
      end
    end

    // D0: LOOKUP
    accepted = exp_req_ready && s.in.req_valid;
    g = null;
    if (accepted) begin
      g = lookup(s, t, sweep_wr, want);
      n_groups++;
      if (s.in.squash_valid || s.in.flush) sb.hit("group_after_squash_or_flush_same_cycle");
    end

    // TRACKER, END OF THE CYCLE
    update_tracker(s, issue_tag, next_d2, g);
    d2 = next_d2;
    d1 = g;

    // VIOLATIONS
    vio_taken = exp_vio_ready && s.in.vio_valid;
    // No counter moves before cycle 0.
    if (s.in.vio_valid && !exp_vio_ready && t >= 0) begin
      counter_event(MDP_CNT_NVSTALL);
      sb.hit("violation_stall");
    end
    if (!busy && vq.size() > 0 && vq[0].accept_cycle < t && last_start <= t - 2) begin
      start_violation(vq.pop_front(), t);
    end else if (busy && vq.size() > 0 && vq[0].accept_cycle < t) sb.hit("violation_held_by_sweep");
    if (vio_taken) begin
      counter_event(MDP_CNT_NVIOL);
      n_vio_accepted++;
      if (enable) begin
        pn_mdp_vio_t v;
        v.load_pc = s.in.vio_load_pc;
        v.store_pc = s.in.vio_store_pc;
        v.accept_cycle = t;
        vq.push_back(v);
        if (vq.size() == cfg.vq()) sb.hit("violation_queue_full");
      end else begin
        n_vio_dropped++;
        sb.hit("violation_dropped_disabled");
      end
    end

    // SWEEP
    if (sweep_pending && last_start + 4 < t) begin
      sweep_pending = 0;
      sweep_running = 1;
      sweep_p = t;
      if (last_start + 4 == t - 1) sb.hit("sweep_waited_for_training");
    end
    log2_write = exp_pready && s.in.psel && s.in.penable && s.in.pwrite && s.in.paddr == MDP_CLEAR_LOG2;
    req_clear = clear_req_at == t;
    req_interval = 0;
    if (log2_n > 0 && (have_b_sweep || have_b_log2)) begin
      longint b = have_b_sweep ? b_sweep : b_log2;
      if (have_b_log2 && b_log2 > b) b = b_log2;
      req_interval = t == b + (longint'(1) << log2_n);
    end
    if (req_interval && log2_write) begin
      sb.hit("interval_request_lost_to_log2_write");
      req_interval = 0;
    end
    if (req_interval) sb.hit("interval_request");
    if (req_clear || req_interval) begin
      if (busy) sb.hit("sweep_request_dropped");
      else begin
        sweep_pending = 1;
        if (last_start + 4 >= t + 1) sb.hit("sweep_request_with_training");
        if (vq.size() > 0) sb.hit("sweep_request_with_queued_violations");
      end
    end
    if (sweep_running && t == sweep_p + cfg.words()) begin
      sweep_running = 0;
      have_b_sweep = 1;
      b_sweep = t;
    end

    // REGISTERS, END OF THE CYCLE
    apb_commit(s, exp_pready);
  endfunction

  // OUTPUTS IN RESET
  function void check_quiet(pn_mdp_sample_t s, string when);
    sb.check(!s.req_ready && !s.vio_ready && !s.pready, {"ready high ", when},
             $sformatf("request %b violation %b APB %b", s.req_ready, s.vio_ready, s.pready));
    sb.check(!s.rsp_valid && s.rsp_slot_valid == 0 && s.rsp_wait == 0 && s.rsp_tag == 0, {"answer not low ", when},
             $sformatf("valid %b slots %b wait %b tags %h", s.rsp_valid, s.rsp_slot_valid, s.rsp_wait, s.rsp_tag));
    sb.check(s.prdata == 0 && !s.pslverr, {"APB output not low ", when}, $sformatf("prdata %h pslverr %b", s.prdata, s.pslverr));
    sb.check(!s.wr.en, {"table write ", when}, $sformatf("word %0d", s.wr.word));
  endfunction

  // LOOKUP IN D0
  function pn_mdp_group lookup(pn_mdp_sample_t s, longint c, bit sweep_wr, pn_mdp_write_t wr);
    pn_mdp_group g = new();
    g.accept_cycle = c;
    for (int k = 0; k < 4; k++) begin
      pn_mdp_slot_t sl;
      sl = '{default: 0};
      if (k < cfg.slots && s.in.slot_valid[k]) begin
        int e;
        sl.valid = 1;
        sl.store = s.in.slot_store[k];
        sl.pc = s.in.slot_pc[k];
        sl.tag = sl.store ? tag_mod(s.in.slot_tag[k]) : 0;
        sl.index = index_of(sl.pc);
        e = ssit[sl.index];
        sl.has_set = enable && !sweep_wr && entry_valid(e);
        sl.ssid = sl.has_set ? entry_ssid(e) : 0;
        if (entry_valid(e) && !enable) sb.hit("lookup_disabled");
        if (sweep_wr) sb.hit("lookup_during_sweep");
        if (wr.en && !sweep_wr && int'(wr.word) == sl.index >> 3) sb.hit("lookup_sees_write_same_cycle");
        if (trn_wr.size() > 0 && trn_wr[0].cycle == c + 1 && int'(trn_wr[0].wr.word) == sl.index >> 3)
          sb.hit("lookup_before_write_next_cycle");
      end
      g.slot[k] = sl;
      g.wait_tag[k] = 0;
      g.rule[k] = 0;
    end
    g.wait_bits = 0;
    return g;
  endfunction

  // SEARCH IN D1
  function bit issued(int tag, int issue_tag[$]);
    foreach (issue_tag[i]) if (issue_tag[i] == tag) return 1;
    return 0;
  endfunction

  function void search(pn_mdp_group g, int issue_tag[$]);
    for (int k = 0; k < cfg.slots; k++) begin
      int x;
      int chain = -1;
      int best = -1;
      bit excluded = 0;
      if (!g.slot[k].valid || !g.slot[k].has_set) continue;
      x = g.slot[k].ssid;
      for (int j = k - 1; j >= 0 && chain < 0; j--)
        if (g.slot[j].valid && g.slot[j].store && g.slot[j].has_set && g.slot[j].ssid == x) chain = j;
      if (chain >= 0) begin
        g.wait_bits[k] = 1;
        g.wait_tag[k] = g.slot[chain].tag;
        g.rule[k] = 1;
        sb.hit(g.slot[k].store ? "store_waits_in_group" : "load_waits_in_group");
        continue;
      end
      foreach (trk[i]) begin
        if (!trk[i].has_set || trk[i].ssid != x) continue;
        if (issued(trk[i].tag, issue_tag)) begin
          excluded = 1;
          continue;
        end
        if (best < 0 || trk[i].seq > trk[best].seq) best = i;
      end
      if (excluded) sb.hit("issue_left_out_of_search");
      if (best >= 0) begin
        g.wait_bits[k] = 1;
        g.wait_tag[k] = trk[best].tag;
        g.rule[k] = 2;
        sb.hit(g.slot[k].store ? "store_waits_tracked" : "load_waits_tracked");
      end
    end
  endfunction

  // ANSWER IN D2
  function void check_answer(pn_mdp_sample_t s);
    bit            exp_valid = 0;
    bit [3:0]      exp_slots = 0;
    bit [3:0]      exp_wait = 0;
    bit [3:0][6:0] exp_tag = 0;
    string         detail;
    sb.n_rsp++;
    if (d2 != null) begin
      exp_valid = 1;
      exp_wait = d2.wait_bits;
      for (int k = 0; k < cfg.slots; k++) begin
        if (!d2.slot[k].valid) continue;
        exp_slots[k] = 1;
        exp_tag[k] = 7'(d2.wait_tag[k]);
        if (d2.slot[k].store) begin
          n_stores++;
          counter_event(MDP_CNT_NSTORE);
          if (d2.wait_bits[k]) begin
            n_store_waits++;
            counter_event(MDP_CNT_NSTORE_WAIT);
          end
        end else begin
          n_loads++;
          counter_event(MDP_CNT_NLOAD);
          if (d2.wait_bits[k]) begin
            n_load_waits++;
            counter_event(MDP_CNT_NLOAD_WAIT);
          end
        end
      end
      n_answers++;
    end
    sb.check(s.rsp_valid == exp_valid, exp_valid ? "answer missing" : "answer without a group",
             d2 != null ? $sformatf("group accepted in %0d", d2.accept_cycle) : "");
    if (s.rsp_valid != exp_valid && exp_valid) return;
    detail = $sformatf("seen slots %b wait %b tags %h, expected slots %b wait %b tags %h", s.rsp_slot_valid,
                       s.rsp_wait, s.rsp_tag, exp_slots, exp_wait, exp_tag);
    if (d2 != null) begin
      detail = {detail, $sformatf(" (accepted in %0d;", d2.accept_cycle)};
      for (int k = 0; k < cfg.slots; k++)
        if (d2.slot[k].valid)
          detail = {detail, $sformatf(" slot %0d %s pc %h set %0d:%0d rule %0d", k, d2.slot[k].store ? "store" : "load",
                                      d2.slot[k].pc, d2.slot[k].has_set, d2.slot[k].ssid, d2.rule[k])};
      detail = {detail, ")"};
      sb.n_slots += $countones(exp_slots);
    end
    sb.check(s.rsp_slot_valid == exp_slots && s.rsp_wait == exp_wait && s.rsp_tag == exp_tag, "answer fields", detail);
  endfunction

  // TRACKER
  function void check_squash_tag(pn_mdp_group g, int f);
    for (int k = 0; k < cfg.slots; k++) begin
      if (!g.slot[k].valid || !g.slot[k].store) continue;
      if (tag_mod(g.slot[k].tag - f) >= cfg.sq())
        protocol("squash younger than the group in D1", $sformatf("F %0d, first store tag %0d", f, g.slot[k].tag));
      return;
    end
  endfunction

  function void update_tracker(pn_mdp_sample_t s, int issue_tag[$], pn_mdp_group live_d1, pn_mdp_group d0);
    pn_mdp_store_t at_start[$] = trk;

    // Issues of the stores that are not answered yet
    foreach (issue_tag[i]) begin
      for (int k = 0; k < cfg.slots; k++) begin
        if (d1 != null && d1.slot[k].valid && d1.slot[k].store && d1.slot[k].tag == issue_tag[i] && !tracked(issue_tag[i]))
          protocol("issue in the D1 cycle of its store", $sformatf("tag %0d", issue_tag[i]));
        if (d0 != null && d0.slot[k].valid && d0.slot[k].store && d0.slot[k].tag == issue_tag[i] && !tracked(issue_tag[i]))
          protocol("issue in the dispatch cycle of its store", $sformatf("tag %0d", issue_tag[i]));
      end
    end

    // Issues
    if (issue_tag.size() == 2 && issue_tag[0] == issue_tag[1]) sb.hit("issue_one_tag_both_ports");
    foreach (issue_tag[i]) begin
      int hit_at = -1;
      foreach (trk[j]) if (trk[j].tag == issue_tag[i]) hit_at = j;
      if (hit_at >= 0) trk.delete(hit_at);
      else if (!(i == 1 && issue_tag[0] == issue_tag[1])) sb.hit("issue_untracked");
    end

    // Flush and squash
    if (s.in.flush) begin
      if (s.in.squash_valid) sb.hit("squash_and_flush");
      if (trk.size() > 0) sb.hit("flush_with_stores");
      trk.delete();
      tail_set = 0;
    end else if (s.in.squash_valid) begin
      int f = tag_mod(s.in.squash_tag);
      int n = tail_set ? tag_mod(tail + 1 - f) : 0;
      int removed = 0;
      if (n > cfg.sq()) protocol("squash count above SQ", $sformatf("F %0d tail %0d", f, tail));
      for (int j = trk.size() - 1; j >= 0; j--) begin
        if (tag_mod(trk[j].tag - f) < n) begin
          trk.delete(j);
          removed++;
        end
      end
      foreach (issue_tag[i]) if (tag_mod(issue_tag[i] - f) < n) sb.hit("issue_and_squash_of_one_store");
      if (removed > 0 && issue_tag.size() > 0) sb.hit("squash_with_issues");
      sb.hit(n == 0 ? "squash_nothing" : (removed > 0 ? "squash_removes" : "squash_removes_none_tracked"));
      if (n == cfg.sq()) sb.hit("squash_whole_queue");
      tail = tag_mod(f - 1);
      tail_set = 1;
    end

    // Stores of the group in D1
    if (live_d1 == null) return;
    for (int k = 0; k < cfg.slots; k++) begin
      pn_mdp_store_t st;
      if (!live_d1.slot[k].valid || !live_d1.slot[k].store) continue;
      st.tag = live_d1.slot[k].tag;
      st.has_set = live_d1.slot[k].has_set;
      st.ssid = live_d1.slot[k].ssid;
      st.seq = seq++;
      if (tail_set && st.tag != tag_mod(tail + 1))
        protocol("store tag not consecutive", $sformatf("tag %0d after %0d", st.tag, tail));
      foreach (at_start[j])
        if ((at_start[j].tag & (cfg.sq() - 1)) == (st.tag & (cfg.sq() - 1)))
          protocol("store enters over a tracked store", $sformatf("tag %0d over %0d", st.tag, at_start[j].tag));
      trk.push_back(st);
      at_start.push_back(st);
      tail = st.tag;
      tail_set = 1;
      if (st.tag == 0 && trk.size() > 1) sb.hit("tag_wrap_tracked");
    end
    if (trk.size() == cfg.sq()) sb.hit("tracker_full");
  endfunction

  // TRAINING
  function void start_violation(pn_mdp_vio_t v, longint s);
    int li = index_of(v.load_pc);
    int si = index_of(v.store_pc);
    int el = trained[li];
    int es = trained[si];
    bit chg_l = 0;
    bit chg_s = 0;
    string why;
    if (s == v.accept_cycle + 1) sb.hit("violation_starts_at_once");
    if (s == last_start + 2) sb.hit("violation_back_to_back");
    foreach (trn_wr[i])
      if (int'(trn_wr[i].wr.word) == li >> 3 || int'(trn_wr[i].wr.word) == si >> 3) sb.hit("violation_sees_write_in_flight");
    if (li == si) begin
      if (!entry_valid(el)) begin
        trained[li] = make_entry(1, new_ssid(v.load_pc));
        chg_l = 1;
        sb.hit("train_same_index_new");
      end else sb.hit("train_same_index_kept");
    end else if (!entry_valid(el) && !entry_valid(es)) begin
      trained[li] = make_entry(1, new_ssid(v.load_pc));
      trained[si] = trained[li];
      chg_l = 1;
      chg_s = 1;
      sb.hit("train_new_set");
    end else if (entry_valid(el) && !entry_valid(es)) begin
      trained[si] = el;
      chg_s = 1;
      sb.hit("train_copy_to_store");
    end else if (!entry_valid(el) && entry_valid(es)) begin
      trained[li] = es;
      chg_l = 1;
      sb.hit("train_copy_to_load");
    end else if (entry_ssid(el) > entry_ssid(es)) begin
      trained[li] = es;
      chg_l = 1;
      sb.hit("train_load_takes_smaller");
    end else if (entry_ssid(el) < entry_ssid(es)) begin
      trained[si] = el;
      chg_s = 1;
      sb.hit("train_store_takes_smaller");
    end else sb.hit("train_same_set");

    why = $sformatf("violation L %h S %h accepted in %0d, started in %0d", v.load_pc, v.store_pc, v.accept_cycle, s);
    if (chg_l && chg_s && (li >> 3) == (si >> 3)) begin
      schedule(s + 3, li >> 3, lane_mask(li & 7) | lane_mask(si & 7), why);
      sb.hit("train_two_entries_one_word");
    end else begin
      if (chg_l) schedule(s + 3, li >> 3, lane_mask(li & 7), why);
      if (chg_s) schedule(chg_l ? s + 4 : s + 3, si >> 3, lane_mask(si & 7), why);
      if (chg_l && chg_s) sb.hit("train_two_words");
    end
    last_start = s;
    n_trained++;
  endfunction

  function void schedule(longint c, int word, bit [63:0] mask, string why);
    pn_mdp_pending_write w = new();
    w.cycle = c;
    w.wr.en = 1;
    w.wr.word = 9'(word);
    w.wr.mask = mask;
    w.wr.data = word_of(trained, word);
    w.why = why;
    trn_wr.push_back(w);
  endfunction

  function void check_write(pn_mdp_sample_t s, pn_mdp_write_t want, string why);
    sb.n_write++;
    sb.check(s.wr.en == want.en, "table write enable",
             $sformatf("seen %b expected %b%s", s.wr.en, want.en, want.en ? {" (", why, ")"} : ""));
    if (!want.en || !s.wr.en) return;
    sb.n_write_made++;
    sb.check(s.wr.word == want.word && s.wr.mask == want.mask && s.wr.data == want.data, "table write",
             $sformatf("seen word %0d mask %h data %h, expected word %0d mask %h data %h (%s)", s.wr.word, s.wr.mask,
                       s.wr.data, want.word, want.mask, want.data, why));
  endfunction

  function void apply_write(pn_mdp_write_t w, bit sweep_wr);
    if (!w.en) return;
    for (int lane = 0; lane < 8; lane++) begin
      int i = int'(w.word) * 8 + lane;
      if ((w.mask & lane_mask(lane)) == 0) continue;
      ssit[i] = int'((w.data >> (lane * cfg.entry_w())) & ((64'd1 << cfg.entry_w()) - 64'd1));
      if (sweep_wr) trained[i] = ssit[i];
    end
  endfunction

  // REGISTERS
  function void counter_event(pn_mdp_cnt_e k);
    counter_inc[k]++;
  endfunction

  static function bit reg_ok(bit [11:0] a);
    return a[1:0] == 2'b00 && a <= MDP_NSWEEP;
  endfunction

  function bit [31:0] config_word();
    return {11'b0, 5'(cfg.ssit_w), 4'(cfg.vq_w), 4'(cfg.ssid_w), 4'(cfg.sq_w), 4'(cfg.slots)};
  endfunction

  function bit [31:0] read_value(bit [11:0] a, bit busy);
    if (!reg_ok(a)) return 0;
    case (a)
      MDP_CTRL: return {31'b0, enable};
      MDP_CLEAR_LOG2: return 32'(log2_n);
      MDP_STATUS: return {21'b0, 3'(vq.size()), 7'b0, busy};
      MDP_CONFIG: return config_word();
      default: return counter[(a-MDP_NLOAD)>>2];
    endcase
  endfunction

  // Read data and error, from the registers at the start of the access phase
  function void apb_access(pn_mdp_sample_t s, bit exp_pready, bit busy);
    bit [11:0] a = s.in.paddr;
    if (!(s.in.psel && s.in.penable)) return;
    if (!apb_wait) apb_snap = read_value(a, busy);
    if (!exp_pready) begin
      apb_wait = 1;
      sb.hit("apb_wait_state");
      return;
    end
    if (apb_wait) sb.hit("apb_access_after_wait_state");
    apb_wait = 0;
    sb.n_reg++;
    if (!reg_ok(a)) begin
      sb.check(s.pslverr, "PSLVERR low for a bad address", $sformatf("addr %h", a));
      if (!s.in.pwrite) sb.check(s.prdata == 0, "read of a bad address not zero", $sformatf("addr %h data %h", a, s.prdata));
      sb.hit(s.in.pwrite ? "apb_bad_write" : "apb_bad_read");
      return;
    end
    sb.check(!s.pslverr, "PSLVERR high for a register", $sformatf("addr %h", a));
    if (s.in.pwrite) return;
    sb.check(s.prdata == apb_snap, "APB read data", $sformatf("addr %h seen %h expected %h", a, s.prdata, apb_snap));
    if (a == MDP_STATUS) sb.hit(apb_snap[0] ? "status_read_busy" : "status_read_idle");
    if (a == MDP_STATUS && apb_snap[10:8] != 0) sb.hit("status_read_queue_level");
    if (a >= MDP_NLOAD && apb_snap != 0) sb.hit("counter_read_nonzero");
  endfunction

  function void apb_commit(pn_mdp_sample_t s, bit exp_pready);
    bit [11:0] a = s.in.paddr;
    bit wr = exp_pready && s.in.psel && s.in.penable && s.in.pwrite && reg_ok(a);
    for (int k = 0; k < 7; k++) begin
      if (wr && a == MDP_NLOAD + 12'(4 * k)) begin
        if (counter_inc[k] != 0) sb.hit("counter_increment_lost_to_write");
        counter[k] = 0;
      end else counter[k] += 32'(counter_inc[k]);
      counter_inc[k] = 0;
    end
    if (!wr) return;
    case (a)
      MDP_CTRL: begin
        if (enable != s.in.pwdata[0]) sb.hit(s.in.pwdata[0] ? "enable_set" : "enable_cleared");
        enable = s.in.pwdata[0];
        if (s.in.pwdata[1]) begin
          clear_req_at = t + 1;
          sb.hit("ctrl_clear");
        end
      end
      MDP_CLEAR_LOG2: begin
        int n = s.in.pwdata[4:0];
        if (n >= 1 && n < 10) begin
          n = 10;
          sb.hit("clear_log2_raised");
        end else if (n > 30) begin
          n = 30;
          sb.hit("clear_log2_lowered");
        end
        log2_n = n;
        have_b_log2 = 1;
        b_log2 = t;
      end
      MDP_STATUS, MDP_CONFIG: sb.hit("apb_read_only_write");
      default: ;
    endcase
  endfunction
endclass
