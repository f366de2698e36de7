module tb_mtrk;

  parameter integer SLOTS = 4;
  parameter integer SSIT_W = 12;
  parameter integer SSID_W = 7;
  parameter integer SQ_W = 6;
  parameter integer VQ_W = 2;
  parameter integer CYCLES = 60000;
  parameter integer NEAR_FULL = 0;  // keep the store queue at SQ stores

  /* verilator lint_off UNUSEDPARAM */
  `include "pn_mdp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAGS = 1 << STAG_W;
  localparam integer SSIDS = 1 << SSID_W;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic pn_mreq_live_d1 = 1'b0;
  logic [SLOTS-1:0] pn_mreq_slot_valid_d1 = '0;
  logic [SLOTS-1:0] pn_mreq_slot_store_d1 = '0;
  logic [SLOTS*STAG_W-1:0] pn_mreq_slot_tag_d1 = '0;
  logic [SLOTS-1:0] pn_mtab_set_d1 = '0;
  logic [SLOTS*SSID_W-1:0] pn_mtab_ssid_d1 = '0;
  logic [ISSUE-1:0] pn_missue_valid = '0;
  logic [ISSUE*STAG_W-1:0] pn_missue_tag = '0;
  logic pn_msquash_valid = 1'b0;
  logic [STAG_W-1:0] pn_msquash_tag = '0;
  logic pn_mflush = 1'b0;

  wire [SLOTS-1:0] pn_mtrk_wait_d1;
  wire [SLOTS*STAG_W-1:0] pn_mtrk_tag_d1;

  pn_mtrk #(
      .SLOTS (SLOTS),
      .SSIT_W(SSIT_W),
      .SSID_W(SSID_W),
      .SQ_W  (SQ_W),
      .VQ_W  (VQ_W)
  ) u_mtrk (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pn_mreq_live_d1      (pn_mreq_live_d1),
      .pn_mreq_slot_valid_d1(pn_mreq_slot_valid_d1),
      .pn_mreq_slot_store_d1(pn_mreq_slot_store_d1),
      .pn_mreq_slot_tag_d1  (pn_mreq_slot_tag_d1),
      .pn_mtab_set_d1       (pn_mtab_set_d1),
      .pn_mtab_ssid_d1      (pn_mtab_ssid_d1),
      .pn_missue_valid      (pn_missue_valid),
      .pn_missue_tag        (pn_missue_tag),
      .pn_msquash_valid     (pn_msquash_valid),
      .pn_msquash_tag       (pn_msquash_tag),
      .pn_mflush            (pn_mflush),
      .pn_mtrk_wait_d1      (pn_mtrk_wait_d1),
      .pn_mtrk_tag_d1       (pn_mtrk_tag_d1)
  );

  always #5 clk = ~clk;

  // RESULTS
  int errors = 0;
  int checks = 0;
  int answers = 0;
  int cycle = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // CYCLE INPUTS
  // What was driven for the cycle now ending, with the sequence numbers the
  // design never sees.
  typedef struct {
    bit valid;
    bit store;
    int tag;
    int seq;
    bit set;
    int ssid;
  } slot_t;

  slot_t group[SLOTS];
  bit group_live = 1'b0;
  bit issue_on[ISSUE];
  int issue_at[ISSUE];
  bit squash_on = 1'b0;
  int squash_at = 0;
  int squash_seq = 0;  // first squashed store in program order
  bit flush_on = 1'b0;

  // MODEL
  // The tracked stores in program order, by global sequence number. Tags only
  // name a store for an issue.
  typedef struct {
    int seq;
    int tag;
    bit set;
    int ssid;
  } tracked_t;

  tracked_t tracked[$];

  function automatic bit issued_now(int tag);
    for (int p = 0; p < ISSUE; p++) if (issue_on[p] && issue_at[p] == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Rule 1, the nearest earlier store slot of the set, then rule 2, the
  // youngest tracked store of the set that does not issue in this cycle.
  function automatic void answer(int k, output bit wait_bit, output int tag, output int source);
    wait_bit = 1'b0;
    tag = 0;
    source = 0;
    if (!group[k].valid || !group[k].set) return;
    for (int j = k - 1; j >= 0; j--) begin
      if (group[j].valid && group[j].store && group[j].set && group[j].ssid == group[k].ssid) begin
        wait_bit = 1'b1;
        tag = group[j].tag;
        source = 1;
        return;
      end
    end
    begin
      int best = -1;
      foreach (tracked[e]) begin
        if (tracked[e].set && tracked[e].ssid == group[k].ssid && !issued_now(
                tracked[e].tag
            ) && (best < 0 || tracked[e].seq > tracked[best].seq)) begin
          best = e;
        end
      end
      if (best >= 0) begin
        wait_bit = 1'b1;
        tag = tracked[best].tag;
        source = 2;
      end
    end
  endfunction

  // CORE
  // The store queue of the core in program order: dispatched, not squashed or
  // flushed, and not yet freed. A store is freed in order once it has issued.
  typedef struct {
    int seq;
    int tag;
    int entered;  // D1 cycle
    bit issued;
    int epoch;    // resets seen before its dispatch
  } store_t;

  store_t queue[$];
  int next_tag = 0;
  int next_seq = 0;
  int tail_tag = -1;  // youngest store entered, for coverage only
  int epoch = 0;

  // STIMULUS KNOBS
  int group_pct = 80;
  int valid_pct = 60;
  int store_pct = 40;
  int set_pct = 70;
  int ssid_max = 3;
  int issue_pct = 30;
  int oldest_pct = 50;
  int random_issue_pct = 10;
  int free_pct = 70;
  int squash_per_mille = 20;
  int flush_per_mille = 3;
  int reset_per_10k = 0;
  int reset_left = 0;
  bit reset_now = 1'b0;

  // covered cases
  int seen_chain = 0;
  int seen_chain_over_tracker = 0;
  int seen_tracker = 0;
  int seen_above_tail = 0;
  int seen_issue_youngest = 0;
  int seen_issue_youngest_older = 0;
  int seen_unset_ssid_match = 0;
  int seen_squash_none = 0;
  int seen_squash_all = 0;
  int seen_squash_some = 0;
  int seen_squash_issue = 0;
  int seen_squash_before_reset = 0;
  int seen_flush = 0;
  int seen_flush_squash = 0;
  int seen_reset_tracked = 0;
  int seen_full = 0;
  int seen_enter_over_issue = 0;
  int seen_issue_both_ports = 0;
  int seen_issue_untracked = 0;
  int seen_tag_wrap = 0;
  int squash_kind[4];

  function automatic int find_tracked(int tag);
    foreach (tracked[e]) if (tracked[e].tag == tag) return e;
    return -1;
  endfunction

  function automatic int find_queued(int tag);
    foreach (queue[q]) if (queue[q].tag == tag) return q;
    return -1;
  endfunction

  function automatic bit in_group(int tag);
    for (int k = 0; k < SLOTS; k++)
    if (group[k].valid && group[k].store && group[k].tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  // CHECK AND MODEL UPDATE
  task automatic check_cycle(bit in_reset);
    bit wait_bit;
    int tag;
    int source;

    // The tracker empties as soon as reset asserts.
    if (in_reset) begin
      if (tracked.size() != 0) seen_reset_tracked++;
      tracked.delete();
    end
    if (tracked.size() == SQ) seen_full++;

    checks++;
    for (int k = 0; k < SLOTS; k++) begin
      answer(k, wait_bit, tag, source);
      if (pn_mtrk_wait_d1[k] !== wait_bit ||
          pn_mtrk_tag_d1[k*STAG_W+:STAG_W] !== STAG_W'(wait_bit ? tag : 0)) begin
        fail($sformatf(
             "slot %0d wait %b tag %0d, model wait %b tag %0d (rule %0d)",
             k,
             pn_mtrk_wait_d1[k],
             pn_mtrk_tag_d1[k*STAG_W+:STAG_W],
             wait_bit,
             tag,
             source
             ));
        if (errors == 1) dump_model(k);
      end
      if (wait_bit) answers++;
      note_answer(k, source, tag);
    end

    if (in_reset) return;

    // an issue of the old store at the index of an entering one
    if (group_live) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (!group[k].valid || !group[k].store) continue;
        for (int p = 0; p < ISSUE; p++) begin
          if (issue_on[p] && issue_at[p] == (group[k].tag + SQ) % TAGS && find_tracked(
                  issue_at[p]
              ) >= 0) begin
            seen_enter_over_issue++;
          end
        end
        if (group[k].tag == 0 && tracked.size() != 0) seen_tag_wrap++;
      end
    end

    // issues, squash and flush
    for (int p = 0; p < ISSUE; p++) begin
      if (!issue_on[p]) continue;
      if (find_tracked(issue_at[p]) < 0) seen_issue_untracked++;
      if (p > 0 && issue_on[0] && issue_at[0] == issue_at[p] && find_tracked(issue_at[p]) >= 0)
        seen_issue_both_ports++;
    end
    if (flush_on) begin
      seen_flush++;
      if (squash_on) seen_flush_squash++;
      tracked.delete();
    end else begin
      if (squash_on) begin
        int removed = 0;
        for (int e = tracked.size() - 1; e >= 0; e--) begin
          if (tracked[e].seq >= squash_seq) begin
            if (issued_now(tracked[e].tag)) seen_squash_issue++;
            tracked.delete(e);
            removed++;
          end
        end
      end
      for (int p = 0; p < ISSUE; p++) begin
        int e;
        if (!issue_on[p]) continue;
        e = find_tracked(issue_at[p]);
        if (e >= 0) tracked.delete(e);
      end
    end

    // entering stores
    if (group_live) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (group[k].valid && group[k].store) begin
          tracked.push_back('{group[k].seq, group[k].tag, group[k].set, group[k].ssid});
        end
      end
    end
  endtask

  function automatic void dump_model(int k);
    $display("  slot ssid %0d set %b, tail %0d, issues %b %0d %0d", group[k].ssid, group[k].set,
             tail_tag, {issue_on[1], issue_on[0]}, issue_at[0], issue_at[ISSUE-1]);
    foreach (tracked[e]) begin
      $display("  tracked seq %0d tag %0d set %b ssid %0d", tracked[e].seq, tracked[e].tag,
               tracked[e].set, tracked[e].ssid);
    end
  endfunction

  // Coverage of the answer just checked
  function automatic void note_answer(int k, int source, int tag);
    int youngest = -1;
    if (!group[k].valid) return;
    if (!group[k].set) begin
      foreach (tracked[e])
      if (tracked[e].set && tracked[e].ssid == group[k].ssid) seen_unset_ssid_match++;
      return;
    end
    foreach (tracked[e]) begin
      if (tracked[e].set && tracked[e].ssid == group[k].ssid &&
          (youngest < 0 || tracked[e].seq > tracked[youngest].seq))
        youngest = e;
    end
    if (source == 1) begin
      seen_chain++;
      if (youngest >= 0) seen_chain_over_tracker++;
    end
    if (source == 2) begin
      seen_tracker++;
      if (tail_tag >= 0 && tag % SQ > tail_tag % SQ) seen_above_tail++;
    end
    if (source != 1 && youngest >= 0 && issued_now(tracked[youngest].tag)) begin
      seen_issue_youngest++;
      if (source == 2) seen_issue_youngest_older++;
    end
  endfunction

  // NEXT CYCLE
  // The core side: frees, issues, squash or flush, then the D1 group.
  task automatic drive_next(bit in_reset);
    bit kill;
    int first_tag;

    // core bookkeeping for the cycle now ending
    if (flush_on) begin
      queue.delete();
      next_tag = $urandom_range(0, TAGS - 1);
    end else if (squash_on) begin
      for (int q = queue.size() - 1; q >= 0; q--) if (queue[q].seq >= squash_seq) queue.delete(q);
      next_tag = squash_at;
      tail_tag = (squash_at + TAGS - 1) % TAGS;
    end else begin
      // Stores of a group lost to a reset stay in the core untracked.
      for (int k = 0; k < SLOTS; k++) begin
        if (group[k].valid && group[k].store && (group_live || in_reset)) begin
          queue.push_back('{group[k].seq, group[k].tag, cycle, 1'b0, epoch});
          next_tag = (group[k].tag + 1) % TAGS;
          if (!in_reset) tail_tag = group[k].tag;
        end
      end
    end

    // frees, in order
    while (queue.size() != 0 && queue[0].issued && $urandom_range(
        0, 99
    ) < free_pct) begin
      void'(queue.pop_front());
    end

    // issues of stores past their D1 cycle
    for (int p = 0; p < ISSUE; p++) begin
      issue_on[p] = 1'b0;
      issue_at[p] = 0;
      if ($urandom_range(0, 99) < issue_pct) begin
        int choice[$];
        foreach (queue[q]) if (!queue[q].issued && queue[q].entered <= cycle) choice.push_back(q);
        if (choice.size() != 0) begin
          // mostly old stores, as a core issues them
          int pick = choice[$urandom_range(
              0, 99
          )<oldest_pct?0 : $urandom_range(
              0, choice.size()-1
          )];
          issue_on[p] = 1'b1;
          issue_at[p] = queue[pick].tag;
          queue[pick].issued = 1'b1;
        end
      end
    end
    if (ISSUE > 1 && issue_on[0] && !issue_on[1] && $urandom_range(0, 9) == 0) begin
      issue_on[1] = 1'b1;
      issue_at[1] = issue_at[0];
    end

    // A store freed in the cycle of its issue lets the next store take its
    // index while the issue still names the old wrap.
    while (queue.size() != 0 && queue[0].issued && $urandom_range(
        0, 99
    ) < free_pct) begin
      void'(queue.pop_front());
    end

    // squash or flush
    flush_on = $urandom_range(0, 999) < flush_per_mille;
    squash_on = $urandom_range(0, 999) < squash_per_mille ||
        (flush_on && $urandom_range(0, 3) == 0);
    if (NEAR_FULL != 0 && !flush_on && !squash_on && queue.size() == SQ && $urandom_range(
            0, 999
        ) < squash_per_mille) begin
      squash_on = 1'b1;
    end
    kill = flush_on || squash_on;

    // D1 group, with consecutive store tags while the queue has room
    first_tag = next_tag;
    begin
      int tag = next_tag;
      int room = SQ - queue.size();
      bit present = !in_reset && $urandom_range(0, 99) < group_pct;
      for (int k = 0; k < SLOTS; k++) begin
        group[k].valid = present && $urandom_range(0, 99) < valid_pct;
        group[k].store = group[k].valid && room > 0 && $urandom_range(0, 99) < store_pct;
        group[k].set   = $urandom_range(0, 99) < set_pct;
        group[k].ssid  = $urandom_range(0, ssid_max);
        group[k].seq   = next_seq;
        group[k].tag   = $urandom_range(0, TAGS - 1);
        if (group[k].store) begin
          group[k].tag = tag;
          tag = (tag + 1) % TAGS;
          room--;
          next_seq++;
        end
      end
      group_live = present && !kill;
    end

    // The squashed range starts at a queued store or at the next tag, so it
    // holds at most SQ stores and takes the killed group whole.
    if (squash_on) begin
      int kind = $urandom_range(0, 3);
      int at = queue.size();  // index into the queue, its size for the next tag
      int count;
      if (kind == 1 && queue.size() != 0) at = queue.size() - 1;
      if (kind == 2) begin
        for (int q = queue.size() - 1; q >= 0; q--)
        if (!queue[q].issued && queue[q].epoch == epoch) at = q;
      end
      if (kind == 3) at = $urandom_range(0, queue.size());
      squash_kind[kind]++;
      squash_at = at == queue.size() ? first_tag : queue[at].tag;
      squash_seq = at == queue.size() ? next_seq : queue[at].seq;
      count = queue.size() - at;
      if (count == 0) seen_squash_none++;
      else if (count == SQ) seen_squash_all++;
      else seen_squash_some++;
      if (at < queue.size() && queue[at].epoch != epoch) begin
        foreach (tracked[e]) if (tracked[e].seq >= squash_seq) seen_squash_before_reset++;
      end
    end

    // random issue tags, never of a store in its D1 cycle
    for (int p = 0; p < ISSUE; p++) begin
      if (!issue_on[p] && $urandom_range(0, 99) < random_issue_pct) begin
        int tag = $urandom_range(0, TAGS - 1);
        int q = find_queued(tag);
        if (!in_group(tag) && (q < 0 || queue[q].entered <= cycle)) begin
          issue_on[p] = 1'b1;
          issue_at[p] = tag;
          if (q >= 0) queue[q].issued = 1'b1;
        end
      end
    end

    // drive
    pn_mreq_live_d1 <= group_live;
    for (int k = 0; k < SLOTS; k++) begin
      pn_mreq_slot_valid_d1[k] <= group[k].valid;
      pn_mreq_slot_store_d1[k] <= group[k].store;
      pn_mreq_slot_tag_d1[k*STAG_W+:STAG_W] <= STAG_W'(group[k].tag);
      pn_mtab_set_d1[k] <= group[k].valid && group[k].set;
      pn_mtab_ssid_d1[k*SSID_W+:SSID_W] <= SSID_W'(group[k].ssid);
      if (!group[k].valid) group[k].set = 1'b0;
    end
    for (int p = 0; p < ISSUE; p++) begin
      pn_missue_valid[p] <= issue_on[p];
      pn_missue_tag[p*STAG_W+:STAG_W] <= STAG_W'(issue_at[p]);
    end
    pn_msquash_valid <= squash_on;
    pn_msquash_tag <= STAG_W'(squash_at);
    pn_mflush <= flush_on;
  endtask

  task automatic step();
    bit in_reset = !rst_n;
    check_cycle(in_reset);
    drive_next(in_reset);
    cycle++;

    // RESET
    // Assertion is asynchronous, release at an edge as from the synchronizer.
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n <= 1'b1;
    end else if (reset_now || $urandom_range(0, 9999) < reset_per_10k) begin
      reset_now  = 1'b0;
      reset_left = $urandom_range(1, 4);
      epoch++;
      #3 rst_n = 1'b0;
    end
  endtask

  always @(posedge clk) step();

  // PHASES
  task automatic run(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic random_phase();
    group_pct = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(30, 100);
    valid_pct = $urandom_range(30, 100);
    store_pct = $urandom_range(20, 80);
    set_pct   = $urandom_range(0, 4) == 0 ? 0 : $urandom_range(40, 100);
    case ($urandom_range(
        0, 3
    ))
      0: ssid_max = 0;
      1: ssid_max = SSIDS > 2 ? 1 : SSIDS - 1;
      2: ssid_max = SSIDS > 4 ? 3 : SSIDS - 1;
      default: ssid_max = SSIDS - 1;
    endcase
    random_issue_pct = $urandom_range(0, 20);
    oldest_pct = $urandom_range(0, 100);
    if (NEAR_FULL != 0) begin
      // in order, so that the queue fills with stores that have not issued
      random_issue_pct = $urandom_range(0, 2);
      oldest_pct = $urandom_range(80, 100);
      issue_pct = $urandom_range(2, 15);
      free_pct = $urandom_range(80, 100);
      squash_per_mille = $urandom_range(0, 10);
      flush_per_mille = $urandom_range(0, 2);
    end else begin
      issue_pct = $urandom_range(5, 60);
      free_pct = $urandom_range(20, 100);
      squash_per_mille = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(5, 60);
      flush_per_mille = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 8);
    end
    reset_per_10k = $urandom_range(0, 3) == 0 ? 10 : 0;
    run($urandom_range(300, 2000));
  endtask

  initial begin
    for (int k = 0; k < SLOTS; k++) group[k] = '{1'b0, 1'b0, 0, 0, 1'b0, 0};
    for (int p = 0; p < ISSUE; p++) begin
      issue_on[p] = 1'b0;
      issue_at[p] = 0;
    end
    for (int k = 0; k < 4; k++) squash_kind[k] = 0;
    next_tag   = $urandom_range(0, TAGS - 1);
    reset_left = 3;
    #1 rst_n = 1'b0;
    run(6);

    // reset with the queue full of tracked stores
    issue_pct = 0;
    random_issue_pct = 0;
    squash_per_mille = 0;
    flush_per_mille = 0;
    group_pct = 100;
    valid_pct = 100;
    store_pct = 100;
    run(SQ / SLOTS + 8);
    reset_now = 1'b1;
    run(8);

    while (cycle < CYCLES) random_phase();

    $display("answers %0d: chain %0d (over the tracker %0d), tracker %0d (above the tail %0d)",
             answers, seen_chain, seen_chain_over_tracker, seen_tracker, seen_above_tail);
    $display("youngest issued in the search cycle %0d (older store named %0d), no set %0d",
             seen_issue_youngest, seen_issue_youngest_older, seen_unset_ssid_match);
    $display("squash: none %0d, all %0d, some %0d, with issue %0d, before reset %0d",
             seen_squash_none, seen_squash_all, seen_squash_some, seen_squash_issue,
             seen_squash_before_reset);
    $display("squash F: tail + 1 %0d, tail %0d, oldest tracked %0d, random %0d", squash_kind[0],
             squash_kind[1], squash_kind[2], squash_kind[3]);
    $display("flush %0d (with squash %0d), reset with stores %0d, SQ tracked %0d cycles",
             seen_flush, seen_flush_squash, seen_reset_tracked, seen_full);
    $display("enter over issue %0d, both ports %0d, untracked issues %0d, tag wraps %0d",
             seen_enter_over_issue, seen_issue_both_ports, seen_issue_untracked, seen_tag_wrap);

    // Every case must have been exercised, so a quiet run cannot pass.
    if (seen_chain == 0 || seen_chain_over_tracker == 0 || seen_tracker == 0 ||
        seen_above_tail == 0 || seen_issue_youngest_older == 0 || seen_unset_ssid_match == 0) begin
      fail("an answer case was not exercised");
    end
    if (seen_squash_none == 0 || seen_squash_some == 0 || seen_squash_issue == 0 ||
        seen_flush == 0 || seen_reset_tracked == 0 || seen_issue_both_ports == 0 ||
        seen_issue_untracked == 0 || seen_enter_over_issue == 0) begin
      fail("a squash, flush, reset or issue case was not exercised");
    end
    if (NEAR_FULL != 0 && (seen_full == 0 || seen_squash_all == 0)) begin
      fail("the tracker was never full");
    end

    if (errors == 0) begin
      $display("TEST PASSED: %0d cycles checked, %0d answers with a wait", checks, answers);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
