module tb_trk;

  parameter integer H = 31;
  parameter integer LOG2N = 10;
  parameter integer RING_W = 6;
  parameter integer UQ_W = 4;
  parameter integer CYCLES = 30000;
  parameter integer LATENCY = 45;

  localparam integer SUM_W = 14;
  localparam integer WGT_W = 8;
  localparam integer BANKS = H + 1;
  localparam integer CKPT_W = H * SUM_W + H;
  localparam integer ROWW_W = BANKS * WGT_W;
  localparam integer PWGT_W = H * WGT_W;
  localparam integer TAG_W = RING_W;
  localparam integer RING = 1 << RING_W;
  localparam integer PTR_W = RING_W + 1;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic pn_req_fire_p0 = 1'b0;
  logic pn_req_valid_p1 = 1'b0;
  logic [2*LOG2N-1:0] pn_req_row_p1 = '0;
  logic [1:0] pn_sum_live_p1 = '0;
  logic [1:0] pn_sum_dir_p1 = '0;
  logic [2*SUM_W-1:0] pn_sum_y_p1 = '0;
  logic [2*CKPT_W-1:0] pn_sum_alt_p1 = '0;
  logic [2*CKPT_W-1:0] pn_sum_sel_p1 = '0;
  logic [2*ROWW_W-1:0] pn_wgt_w_p1 = '0;
  logic [1:0] pn_trn_cmt_fire_t0 = '0;
  logic [1:0] pn_res_valid = '0;
  logic [2*TAG_W-1:0] pn_res_tag = '0;
  logic [1:0] pn_res_taken = '0;
  logic pn_sqa_valid = 1'b0;
  logic [TAG_W-1:0] pn_sqa_tag = '0;
  logic pn_flush = 1'b0;

  wire pn_rcv_redirect;
  wire [TAG_W-1:0] pn_rcv_redirect_tag;
  wire pn_rcv_redirect_keep;
  wire pn_rcv_room;
  wire pn_rcv_flush;
  wire pn_rcv_kill_p1;
  wire pn_rcv_restore_p1;
  wire pn_rcv_flush_load_p1;
  wire [2*TAG_W-1:0] pn_trk_tag_p1;
  wire pn_trk_room_q;
  wire [1:0] pn_trk_live_q;
  wire [PTR_W-1:0] pn_trk_head_q;
  wire [PTR_W-1:0] pn_trk_occ_q;
  wire [RING-1:0] pn_trk_dir_q;
  wire [CKPT_W-1:0] pn_trk_ckpt_p1;
  wire [2*LOG2N-1:0] pn_trk_cmt_row_t1;
  wire [2*SUM_W-1:0] pn_trk_cmt_y_t1;
  wire [1:0] pn_trk_cmt_dir_t1;
  wire [2*PWGT_W-1:0] pn_trk_cmt_pwgt_t1;

  pn_rcv #(
      .H     (H),
      .LOG2N (LOG2N),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_rcv (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pn_res_valid        (pn_res_valid),
      .pn_res_tag          (pn_res_tag),
      .pn_res_taken        (pn_res_taken),
      .pn_sqa_valid        (pn_sqa_valid),
      .pn_sqa_tag          (pn_sqa_tag),
      .pn_flush            (pn_flush),
      .pn_trk_head_q       (pn_trk_head_q),
      .pn_trk_occ_q        (pn_trk_occ_q),
      .pn_trk_dir_q        (pn_trk_dir_q),
      .pn_rcv_redirect     (pn_rcv_redirect),
      .pn_rcv_redirect_tag (pn_rcv_redirect_tag),
      .pn_rcv_redirect_keep(pn_rcv_redirect_keep),
      .pn_rcv_room         (pn_rcv_room),
      .pn_rcv_flush        (pn_rcv_flush),
      .pn_rcv_kill_p1      (pn_rcv_kill_p1),
      .pn_rcv_restore_p1   (pn_rcv_restore_p1),
      .pn_rcv_flush_load_p1(pn_rcv_flush_load_p1)
  );

  pn_trk #(
      .H     (H),
      .LOG2N (LOG2N),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_trk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pn_req_fire_p0      (pn_req_fire_p0),
      .pn_req_valid_p1     (pn_req_valid_p1),
      .pn_req_row_p1       (pn_req_row_p1),
      .pn_rcv_kill_p1      (pn_rcv_kill_p1),
      .pn_sum_live_p1      (pn_sum_live_p1),
      .pn_sum_dir_p1       (pn_sum_dir_p1),
      .pn_sum_y_p1         (pn_sum_y_p1),
      .pn_sum_alt_p1       (pn_sum_alt_p1),
      .pn_sum_sel_p1       (pn_sum_sel_p1),
      .pn_wgt_w_p1         (pn_wgt_w_p1),
      .pn_trn_cmt_fire_t0  (pn_trn_cmt_fire_t0),
      .pn_rcv_redirect     (pn_rcv_redirect),
      .pn_rcv_redirect_tag (pn_rcv_redirect_tag),
      .pn_rcv_redirect_keep(pn_rcv_redirect_keep),
      .pn_rcv_flush        (pn_rcv_flush),
      .pn_trk_tag_p1       (pn_trk_tag_p1),
      .pn_trk_room_q       (pn_trk_room_q),
      .pn_trk_live_q       (pn_trk_live_q),
      .pn_trk_head_q       (pn_trk_head_q),
      .pn_trk_occ_q        (pn_trk_occ_q),
      .pn_trk_dir_q        (pn_trk_dir_q),
      .pn_trk_ckpt_p1      (pn_trk_ckpt_p1),
      .pn_trk_cmt_row_t1   (pn_trk_cmt_row_t1),
      .pn_trk_cmt_y_t1     (pn_trk_cmt_y_t1),
      .pn_trk_cmt_dir_t1   (pn_trk_cmt_dir_t1),
      .pn_trk_cmt_pwgt_t1  (pn_trk_cmt_pwgt_t1)
  );

  always #5 clk = ~clk;

  // MODEL
  int cycle = 0;
  int errors = 0;
  int checks = 0;
  int live_q[$];  // tags, oldest first
  int head_ptr = 0;
  int tail_ptr = 0;
  bit dir_m[RING];
  bit resolved_m[RING];
  bit flipped_m[RING];  // misprediction has won
  int alloc_m[RING];
  logic [CKPT_W-1:0] alt_m[RING];
  logic [CKPT_W-1:0] sel_m[RING];
  logic [PWGT_W-1:0] pwgt_m[RING];
  logic [LOG2N-1:0] row_m[RING];
  logic [SUM_W-1:0] y_m[RING];

  bit p1_next = 1'b0;
  bit flush_prev = 1'b0;
  bit redirect_prev = 1'b0;
  logic [CKPT_W-1:0] ckpt_expect;
  bit [1:0] commit_prev = 2'b00;
  logic [2*LOG2N-1:0] row_expect;
  logic [2*SUM_W-1:0] y_expect;
  logic [1:0] dir_expect;
  logic [2*PWGT_W-1:0] pwgt_expect;

  // KNOBS
  int fetch_pct = 90;
  int two_pct = 30;
  int empty_pct = 5;
  int commit_pct = 50;
  int res_pct = 40;
  int misp_pct = 15;
  int sqa_pct = 3;
  int flush_per_mille = 3;
  bit steady = 1'b0;  // fixed latency back end, no mispredictions
  int pattern = 0;
  int due_m[RING];
  int want_cycles = 0;
  int stall_cycles = 0;
  int forced_res = -1;
  int forced_sqa = -1;
  bit forced_flush = 1'b0;
  int redirects = 0;
  int keeps = 0;
  int flushes = 0;
  int full_cycles = 0;
  int seen_two_misp = 0;
  int seen_misp_over_sqa = 0;
  int seen_sqa_after_misp = 0;
  int seen_full_redirect = 0;
  int seen_resolve_commit = 0;
  int seen_winner_commit = 0;
  int seen_flush_over_redirect = 0;
  int seen_one_live_after_redirect = 0;
  int seen_live_after_flush = 0;
  int seen_live_after_reset = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic expect_bit(input string what, input logic seen, input logic expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s seen %b expected %b", what, seen, expected));
  endtask

  task automatic expect_int(input string what, input int seen, input int expected);
    checks++;
    if (seen != expected) fail($sformatf("%s seen %0d expected %0d", what, seen, expected));
  endtask

  function automatic logic [CKPT_W-1:0] random_ckpt();
    logic [CKPT_W+31:0] value;
    for (int i = 0; i < CKPT_W; i += 32) value[i+:32] = $urandom;
    return value[CKPT_W-1:0];
  endfunction

  function automatic logic [ROWW_W-1:0] random_row_weights();
    logic [ROWW_W+31:0] value;
    for (int i = 0; i < ROWW_W; i += 32) value[i+:32] = $urandom;
    return value[ROWW_W-1:0];
  endfunction

  function automatic int position(input int tag);
    foreach (live_q[i]) if (live_q[i] == tag) return i;
    return -1;
  endfunction

  // CYCLE
  task automatic step();
    int candidates[$];
    int winner = -1;
    int winner_tag;
    bit winner_keep = 1'b0;
    int limit;
    int commits = 0;
    bit want;
    bit redirect_expect;
    bit kill_expect;
    int tag;

    @(negedge clk);
    cycle++;

    // block in P1
    pn_req_valid_p1 = p1_next;
    pn_sum_live_p1  = 2'b00;
    pn_sum_dir_p1   = 2'b00;
    if (p1_next) begin
      if (steady) begin
        pn_sum_live_p1 = (pattern % 10 == 0 || pattern % 10 == 3 || pattern % 10 == 6) ? 2'b11 : 2'b01;
        pattern++;
      end else if ($urandom % 100 < empty_pct) begin
        pn_sum_live_p1 = 2'b00;
      end else if ($urandom % 100 < two_pct) begin
        pn_sum_live_p1 = 2'b11;
      end else begin
        pn_sum_live_p1 = 2'b01;
      end
      pn_sum_dir_p1[1] = $urandom;
      pn_sum_dir_p1[0] = pn_sum_live_p1[1] ? 1'b0 : 1'($urandom);
    end
    pn_req_row_p1 = $urandom;
    pn_sum_y_p1   = $urandom;
    pn_sum_alt_p1 = {random_ckpt(), random_ckpt()};
    pn_sum_sel_p1 = {random_ckpt(), random_ckpt()};
    pn_wgt_w_p1   = {random_row_weights(), random_row_weights()};

    // resolutions, squash-after and flush
    pn_res_valid  = 2'b00;
    pn_res_tag    = '0;
    pn_res_taken  = 2'b00;
    pn_sqa_valid  = 1'b0;
    pn_flush      = forced_flush;
    forced_flush  = 1'b0;
    foreach (live_q[i]) begin
      if (!resolved_m[live_q[i]] && alloc_m[live_q[i]] <= cycle - 2)
        candidates.push_back(live_q[i]);
    end
    if (steady) begin
      for (int slot = 0; slot < 2 && slot < live_q.size(); slot++) begin
        tag = live_q[slot];
        if (due_m[tag] <= cycle && !resolved_m[tag]) begin
          pn_res_valid[slot] = 1'b1;
          pn_res_tag[slot*TAG_W+:TAG_W] = TAG_W'(tag);
          pn_res_taken[slot] = dir_m[tag];
        end
      end
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (candidates.size() > 0 && $urandom % 100 < res_pct) begin
          int pick = $urandom % candidates.size();
          tag = candidates[pick];
          candidates.delete(pick);
          pn_res_valid[port] = 1'b1;
          pn_res_tag[port*TAG_W+:TAG_W] = TAG_W'(tag);
          pn_res_taken[port] = dir_m[tag] ^ ($urandom % 100 < misp_pct);
        end
      end
      if (live_q.size() > 0 && $urandom % 100 < sqa_pct) begin
        tag = live_q[$urandom%live_q.size()];
        if (alloc_m[tag] <= cycle - 2) begin
          pn_sqa_valid = 1'b1;
          pn_sqa_tag   = TAG_W'(tag);
        end
      end
      if ($urandom % 1000 < flush_per_mille) pn_flush = 1'b1;
    end
    if (forced_res >= 0) begin
      pn_res_valid = 2'b01;
      pn_res_tag[0+:TAG_W] = TAG_W'(forced_res);
      pn_res_taken[0] = !dir_m[forced_res];
      forced_res = -1;
    end
    if (forced_sqa >= 0) begin
      pn_sqa_valid = 1'b1;
      pn_sqa_tag   = TAG_W'(forced_sqa);
      forced_sqa   = -1;
    end

    // reference winner
    foreach (live_q[i]) begin
      bit misp = 1'b0;
      for (int port = 0; port < 2; port++) begin
        if (pn_res_valid[port] && pn_res_tag[port*TAG_W+:TAG_W] == TAG_W'(live_q[i]) &&
            pn_res_taken[port] != dir_m[live_q[i]])
          misp = 1'b1;
      end
      if (winner < 0 && (misp || (pn_sqa_valid && pn_sqa_tag == TAG_W'(live_q[i])))) begin
        winner = i;
        winner_keep = !misp;
      end
    end

    // commits that survive this cycle
    limit = (winner < 0) ? live_q.size() : winner + 1;
    for (int slot = 0; slot < 2 && slot < limit; slot++) begin
      bit resolved_now;
      tag = live_q[slot];
      resolved_now = resolved_m[tag] ||
          (pn_res_valid[0] && pn_res_tag[0+:TAG_W] == TAG_W'(tag)) ||
          (pn_res_valid[1] && pn_res_tag[TAG_W+:TAG_W] == TAG_W'(tag));
      if (commits == slot && resolved_now && (steady ? due_m[tag] <= cycle : $urandom % 100 < commit_pct))
        commits++;
    end
    pn_trn_cmt_fire_t0 = (commits == 2) ? 2'b11 : (commits == 1) ? 2'b01 : 2'b00;

    // coverage of the meeting points
    if (pn_res_valid == 2'b11 && position(
            int'(pn_res_tag[0+:TAG_W])
        ) >= 0 && position(
            int'(pn_res_tag[TAG_W+:TAG_W])
        ) >= 0 && pn_res_taken[0] != dir_m[pn_res_tag[0+:TAG_W]] &&
            pn_res_taken[1] != dir_m[pn_res_tag[TAG_W+:TAG_W]])
      seen_two_misp++;
    if (winner >= 0 && !winner_keep && pn_sqa_valid && pn_sqa_tag == TAG_W'(live_q[winner]))
      seen_misp_over_sqa++;
    if (winner >= 0 && winner_keep && flipped_m[live_q[winner]]) seen_sqa_after_misp++;
    if (winner >= 0 && live_q.size() == RING) seen_full_redirect++;
    if (commits > 0 && !resolved_m[live_q[0]]) seen_resolve_commit++;
    if (winner >= 0 && commits == winner + 1) seen_winner_commit++;
    if (winner >= 0 && pn_flush) seen_flush_over_redirect++;

    // request port and ready
    want = steady || ($urandom % 100 < fetch_pct);
    #1;
    pn_req_fire_p0 = want && (pn_trk_room_q || pn_rcv_room);
    if (want) want_cycles++;
    if (want && !pn_req_fire_p0) stall_cycles++;
    #1;

    // recovery outputs
    redirect_expect = (winner >= 0) && !pn_flush;
    kill_expect = redirect_expect || pn_flush || flush_prev;
    expect_bit("redirect", pn_rcv_redirect, redirect_expect);
    if (redirect_expect) begin
      expect_int("redirect tag", int'(pn_rcv_redirect_tag), live_q[winner]);
      expect_bit("redirect keep", pn_rcv_redirect_keep, winner_keep);
    end
    expect_bit("room", pn_rcv_room, redirect_expect && winner <= RING - 3);
    expect_bit("kill", pn_rcv_kill_p1, kill_expect);
    expect_bit("flush", pn_rcv_flush, pn_flush);
    expect_bit("restore", pn_rcv_restore_p1, redirect_prev);
    expect_bit("flush load", pn_rcv_flush_load_p1, flush_prev);

    // ring state
    expect_int("occupancy", int'(pn_trk_occ_q), live_q.size());
    expect_bit("live flag 0", pn_trk_live_q[0], live_q.size() >= 1);
    expect_bit("live flag 1", pn_trk_live_q[1], live_q.size() >= 2);
    if (redirect_prev && live_q.size() == 1) seen_one_live_after_redirect++;
    if (flush_prev && live_q.size() == 0 && commit_prev != 2'b00) seen_live_after_flush++;
    expect_int("head", int'(pn_trk_head_q), head_ptr);
    expect_bit("room register", pn_trk_room_q,
               live_q.size() + (pn_req_valid_p1 ? 2 : 0) + 2 <= RING);
    foreach (live_q[i]) expect_bit("direction", pn_trk_dir_q[live_q[i]], dir_m[live_q[i]]);
    if (redirect_prev) begin
      checks++;
      if (pn_trk_ckpt_p1 !== ckpt_expect) fail("restored checkpoint");
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (commit_prev[slot]) begin
        checks++;
        if (pn_trk_cmt_row_t1[slot*LOG2N+:LOG2N] !== row_expect[slot*LOG2N+:LOG2N] ||
            pn_trk_cmt_y_t1[slot*SUM_W+:SUM_W] !== y_expect[slot*SUM_W+:SUM_W] ||
            pn_trk_cmt_dir_t1[slot] !== dir_expect[slot] ||
            pn_trk_cmt_pwgt_t1[slot*PWGT_W+:PWGT_W] !== pwgt_expect[slot*PWGT_W+:PWGT_W])
          fail($sformatf("commit data of slot %0d", slot));
      end
    end
    if (pn_req_valid_p1 && !kill_expect) begin
      if (pn_sum_live_p1[0]) expect_int("tag 0", int'(pn_trk_tag_p1[0+:TAG_W]), tail_ptr % RING);
      if (pn_sum_live_p1[1])
        expect_int("tag 1", int'(pn_trk_tag_p1[TAG_W+:TAG_W]), (tail_ptr + 1) % RING);
    end
    if (live_q.size() == RING) full_cycles++;

    // end of the cycle
    if (winner >= 0) winner_tag = live_q[winner];
    commit_prev = pn_trn_cmt_fire_t0;
    for (int slot = 0; slot < commits; slot++) begin
      tag = live_q[0];
      row_expect[slot*LOG2N+:LOG2N] = row_m[tag];
      y_expect[slot*SUM_W+:SUM_W] = y_m[tag];
      dir_expect[slot] = dir_m[tag];
      pwgt_expect[slot*PWGT_W+:PWGT_W] = pwgt_m[tag];
      void'(live_q.pop_front());
      head_ptr = (head_ptr + 1) % (2 * RING);
    end
    if (pn_flush) begin
      flushes++;
      live_q.delete();
    end else if (winner >= 0) begin
      redirects++;
      if (winner_keep) keeps++;
      ckpt_expect = (winner_keep && !flipped_m[winner_tag]) ? sel_m[winner_tag] : alt_m[winner_tag];
      if (!winner_keep) flipped_m[winner_tag] = 1'b1;
      while (live_q.size() > winner - commits + 1) void'(live_q.pop_back());
    end
    tail_ptr = (head_ptr + live_q.size()) % (2 * RING);
    for (int port = 0; port < 2; port++) begin
      if (pn_res_valid[port] && position(int'(pn_res_tag[port*TAG_W+:TAG_W])) >= 0)
        resolved_m[pn_res_tag[port*TAG_W+:TAG_W]] = 1'b1;
    end
    if (pn_req_valid_p1 && !kill_expect) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (pn_sum_live_p1[slot]) begin
          tag = tail_ptr % RING;
          if (position(tag) >= 0) fail("allocation into a live entry");
          live_q.push_back(tag);
          dir_m[tag] = pn_sum_dir_p1[slot];
          resolved_m[tag] = 1'b0;
          flipped_m[tag] = 1'b0;
          alloc_m[tag] = cycle;
          due_m[tag] = cycle + LATENCY;
          alt_m[tag] = pn_sum_alt_p1[slot*CKPT_W+:CKPT_W];
          sel_m[tag] = pn_sum_sel_p1[slot*CKPT_W+:CKPT_W];
          pwgt_m[tag] = pn_wgt_w_p1[slot*ROWW_W+WGT_W+:PWGT_W];
          row_m[tag] = pn_req_row_p1[slot*LOG2N+:LOG2N];
          y_m[tag] = pn_sum_y_p1[slot*SUM_W+:SUM_W];
          tail_ptr = (tail_ptr + 1) % (2 * RING);
        end
      end
    end
    if (live_q.size() > RING) fail("ring overflow");
    flush_prev = pn_flush;
    redirect_prev = redirect_expect;
    p1_next = pn_req_fire_p0;
  endtask

  task automatic fill_ring();
    int budget = 4 * RING;
    fetch_pct = 100;
    two_pct = 100;
    empty_pct = 0;
    commit_pct = 0;
    res_pct = 0;
    sqa_pct = 0;
    flush_per_mille = 0;
    // Two-branch blocks fill the ring exactly only from an even occupancy.
    forced_flush = 1'b1;
    step();
    while (live_q.size() < RING && budget > 0) begin
      step();
      budget--;
    end
    if (live_q.size() != RING) fail("ring did not fill");
    step();
    step();
    expect_bit("ready with the ring full", pn_trk_room_q, 1'b0);
  endtask

  // Squash-after, restore checked next cycle
  task automatic squash_after(input int tag, input bit flipped);
    logic [CKPT_W-1:0] expected = flipped ? alt_m[tag] : sel_m[tag];
    expect_bit("checkpoints differ", alt_m[tag] !== sel_m[tag], 1'b1);
    expect_int("squash-after tag live", position(tag) >= 0, 1);
    forced_sqa = tag;
    step();
    step();
    checks++;
    if (pn_trk_ckpt_p1 !== expected) fail($sformatf("squash-after of %0d restored data", tag));
  endtask

  task automatic mispredict_then_squash_after();
    int branch;
    int older;
    int found;
    int budget = 4 * RING;
    fetch_pct = 100;
    two_pct = 0;
    empty_pct = 0;
    commit_pct = 0;
    res_pct = 0;
    sqa_pct = 0;
    flush_per_mille = 0;
    forced_flush = 1'b1;
    step();
    while (live_q.size() < 4 && budget > 0) begin
      step();
      budget--;
    end
    step();
    step();
    if (live_q.size() < 4) fail("ring did not reach four branches");
    older = live_q[1];
    branch = live_q[2];

    // misprediction of t, then squash-afters
    forced_res = branch;
    step();
    expect_int("youngest after the misprediction", live_q[live_q.size()-1], branch);
    repeat (3) step();
    squash_after(branch, 1'b1);
    repeat (2) step();
    squash_after(branch, 1'b1);

    // tag reuse after older misprediction
    forced_res = older;
    step();
    budget = 4 * RING;
    found  = position(branch);
    while (found < 0 && budget > 0) begin
      step();
      found = position(branch);
      budget--;
    end
    if (found < 0) fail("tag not allocated again");
    step();
    step();
    squash_after(branch, 1'b0);
  endtask

  // Reset with branches live
  task automatic reset_ring(input int cycles);
    int budget = 4 * RING;
    while (live_q.size() < 3 && budget > 0) begin
      step();
      budget--;
    end
    if (live_q.size() < 3) fail("ring did not reach three branches before reset");
    @(negedge clk);
    cycle++;
    rst_n = 1'b0;
    pn_req_fire_p0 = 1'b0;
    pn_req_valid_p1 = 1'b0;
    pn_sum_live_p1 = 2'b00;
    pn_trn_cmt_fire_t0 = 2'b00;
    pn_res_valid = 2'b00;
    pn_sqa_valid = 1'b0;
    pn_flush = 1'b0;
    #1;
    expect_int("occupancy in reset", int'(pn_trk_occ_q), 0);
    expect_bit("live flags in reset", pn_trk_live_q == 2'b00, 1'b1);
    repeat (cycles) @(negedge clk);
    cycle += cycles;
    expect_bit("live flags in reset", pn_trk_live_q == 2'b00, 1'b1);
    rst_n = 1'b1;
    live_q.delete();
    head_ptr = 0;
    tail_ptr = 0;
    p1_next = 1'b0;
    flush_prev = 1'b0;
    redirect_prev = 1'b0;
    commit_prev = 2'b00;

    // first allocations after reset
    budget = 4 * RING;
    while (live_q.size() < 2 && budget > 0) begin
      step();
      budget--;
    end
    step();
    if (live_q.size() > 0) seen_live_after_reset++;
  endtask

  // SEQUENCE
  initial begin
    // Events during reset
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    pn_flush = 1'b1;
    pn_res_valid = 2'b11;
    pn_sqa_valid = 1'b1;
    @(negedge clk);
    expect_int("occupancy in reset", int'(pn_trk_occ_q), 0);
    expect_bit("live flags in reset", pn_trk_live_q == 2'b00, 1'b1);
    expect_bit("redirect in reset", pn_rcv_redirect, 1'b0);
    pn_flush = 1'b0;
    pn_res_valid = 2'b00;
    pn_sqa_valid = 1'b0;
    rst_n = 1'b1;
    @(negedge clk);
    pn_res_valid = 2'b11;
    pn_sqa_valid = 1'b1;
    #1;
    expect_bit("redirect with the ring empty", pn_rcv_redirect, 1'b0);
    expect_bit("live flags with the ring empty", pn_trk_live_q == 2'b00, 1'b1);
    pn_res_valid = 2'b00;
    pn_sqa_valid = 1'b0;

    // random traffic
    repeat (CYCLES) step();
    $display("random: %0d redirects (%0d squash-after), %0d flushes, %0d cycles full", redirects,
             keeps, flushes, full_cycles);

    // dense resolution traffic
    res_pct  = 80;
    misp_pct = 50;
    sqa_pct  = 25;
    repeat (CYCLES / 3) step();
    res_pct = 40;
    misp_pct = 15;
    sqa_pct = 3;

    // slow back end
    commit_pct = 12;
    repeat (CYCLES / 3) step();
    $display("slow back end: %0d cycles full", full_cycles);
    expect_bit("ring seen full", full_cycles > 0, 1'b1);

    // full ring recoveries
    fill_ring();
    forced_res = live_q[0];
    step();
    expect_int("occupancy after the oldest", live_q.size(), 1);
    expect_bit("ready after redirect of the oldest", pn_req_fire_p0, 1'b1);
    fill_ring();
    forced_res = live_q[RING-1];
    step();
    expect_int("occupancy after the youngest", live_q.size(), RING);
    fill_ring();
    forced_flush = 1'b1;
    step();
    step();
    expect_bit("ready after a flush with the ring full", pn_trk_room_q, 1'b1);

    // squash-after of a redirected branch
    mispredict_then_squash_after();

    // Fixed-latency back end at 1.3 branches a cycle must never see ready low.
    forced_flush = 1'b1;
    step();
    step();
    steady = 1'b1;
    want_cycles = 0;
    stall_cycles = 0;
    repeat (4000) step();
    $display("steady: %0d stalls in %0d cycles", stall_cycles, want_cycles);
    expect_int("stalls at the fixed latency", stall_cycles, 0);
    steady = 1'b0;

    // random traffic again, with resets
    fetch_pct = 90;
    two_pct = 30;
    empty_pct = 5;
    commit_pct = 50;
    res_pct = 40;
    sqa_pct = 3;
    flush_per_mille = 3;
    repeat (CYCLES / 6) step();
    reset_ring(2);
    repeat (CYCLES / 6) step();
    reset_ring(1);
    repeat (100) step();

    $display("seen: %0d double mispredictions, %0d mispredictions over a squash-after,",
             seen_two_misp, seen_misp_over_sqa);
    $display("      %0d squash-afters after a misprediction of the same branch",
             seen_sqa_after_misp);
    $display("      %0d redirects with the ring full, %0d resolutions with their commit,",
             seen_full_redirect, seen_resolve_commit);
    $display("      %0d winners retired at the redirect, %0d flushes over a redirect",
             seen_winner_commit, seen_flush_over_redirect);
    $display("      %0d single live tags after a redirect, %0d flushes with a commit,",
             seen_one_live_after_redirect, seen_live_after_flush);
    $display("      %0d resets with branches live", seen_live_after_reset);
    expect_bit("double mispredictions seen", seen_two_misp > 0, 1'b1);
    expect_bit("misprediction over squash-after seen", seen_misp_over_sqa > 0, 1'b1);
    expect_bit("squash-after after a misprediction seen", seen_sqa_after_misp > 0, 1'b1);
    expect_bit("redirect with the ring full seen", seen_full_redirect > 0, 1'b1);
    expect_bit("resolution with commit seen", seen_resolve_commit > 0, 1'b1);
    expect_bit("winner retired at the redirect seen", seen_winner_commit > 0, 1'b1);
    expect_bit("flush over redirect seen", seen_flush_over_redirect > 0, 1'b1);
    expect_bit("one live tag after a redirect seen", seen_one_live_after_redirect > 0, 1'b1);
    expect_bit("flush with a commit seen", seen_live_after_flush > 0, 1'b1);
    expect_bit("allocation after a reset seen", seen_live_after_reset == 2, 1'b1);

    if (errors == 0) begin
      $display("TEST PASSED: %0d checks, %0d redirects, %0d flushes", checks, redirects, flushes);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
