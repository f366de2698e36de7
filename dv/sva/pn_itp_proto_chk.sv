module pn_itp_proto_chk #(
    parameter integer T0_W   = 9,
    parameter integer NT     = 4,
    parameter integer TAB_W  = 8,
    parameter integer RING_W = 5,
    parameter integer UQ_W   = 3
) (
    clk,
    rst_n,
    pn_ireq_valid_p0,
    pn_ireq_ready_p0,
    pn_ireq_addr_p0,
    pn_ireq_slot_valid_p0,
    pn_ireq_slot_offset_p0,
    pn_irsp_valid_p2,
    pn_irsp_slot_valid_p2,
    pn_irsp_hit_p2,
    pn_irsp_target_p2,
    pn_irsp_strong_p2,
    pn_irsp_tag_p2,
    pn_ires_valid,
    pn_ires_tag,
    pn_ires_target,
    pn_ires_redirect,
    pn_isqa_valid,
    pn_isqa_all,
    pn_isqa_tag,
    pn_icmt_valid,
    pn_icmt_ready,
    pn_icmt_tag,
    pn_icmt_target,
    pn_iflush,
    pn_iapb_psel,
    pn_iapb_penable,
    pn_iapb_pwrite,
    pn_iapb_paddr,
    pn_iapb_pwdata,
    pn_iapb_prdata,
    pn_iapb_pready,
    pn_iapb_pslverr
);

  // verilator lint_off UNUSEDPARAM
  `include "pn_itp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SWEEP_W = (T0_W > TAB_W ? T0_W : TAB_W) > 7 ? 7 : (T0_W > TAB_W ? T0_W : TAB_W);
  localparam integer SWEEP = 1 << SWEEP_W;

  input logic clk;
  input logic rst_n;
  input logic pn_ireq_valid_p0;
  input logic pn_ireq_ready_p0;
  input logic [ADDR_W-1:0] pn_ireq_addr_p0;
  input logic pn_ireq_slot_valid_p0;
  input logic [OFS_W-1:0] pn_ireq_slot_offset_p0;
  input logic pn_irsp_valid_p2;
  input logic pn_irsp_slot_valid_p2;
  input logic pn_irsp_hit_p2;
  input logic [TGT_W-1:0] pn_irsp_target_p2;
  input logic pn_irsp_strong_p2;
  input logic [TAG_W-1:0] pn_irsp_tag_p2;
  input logic [SLOTS-1:0] pn_ires_valid;
  input logic [SLOTS*TAG_W-1:0] pn_ires_tag;
  input logic [SLOTS*TGT_W-1:0] pn_ires_target;
  input logic [SLOTS-1:0] pn_ires_redirect;
  input logic pn_isqa_valid;
  input logic pn_isqa_all;
  input logic [TAG_W-1:0] pn_isqa_tag;
  input logic [SLOTS-1:0] pn_icmt_valid;
  input logic pn_icmt_ready;
  input logic [SLOTS*TAG_W-1:0] pn_icmt_tag;
  input logic [SLOTS*TGT_W-1:0] pn_icmt_target;
  input logic pn_iflush;
  input logic pn_iapb_psel;
  input logic pn_iapb_penable;
  input logic pn_iapb_pwrite;
  input logic [APB_AW-1:0] pn_iapb_paddr;
  input logic [APB_DW-1:0] pn_iapb_pwdata;
  input logic [APB_DW-1:0] pn_iapb_prdata;
  input logic pn_iapb_pready;
  input logic pn_iapb_pslverr;

  // VIOLATIONS
  // +itp_proto_quiet counts violations without an error, for tests that
  // break the protocol on purpose and read the count.
  int errors;
  bit quiet;

  initial begin
    errors = 0;
    quiet  = $test$plusargs("itp_proto_quiet");
  end

  function automatic void violation(string what);
    errors++;
    if (!quiet) $error("itp protocol: %s", what);
  endfunction

  // RESET AND SWEEP
  // Two flops stand for the synchronizer, so the block is out of reset from
  // the second edge after rst_n rises.
  logic seen_reset;
  logic sync_1;
  logic out_of_reset;
  logic after_first;
  logic [SWEEP_W:0] sweep_count;

  // Checks start at the first edge seen in reset, because from a random start
  // the flops take a reset held from time zero only at that edge.
  initial seen_reset = 1'b0;
  always @(posedge clk) if (rst_n === 1'b0) seen_reset <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_1       <= 1'b0;
      out_of_reset <= 1'b0;
      after_first  <= 1'b0;
      sweep_count  <= '0;
    end else begin
      sync_1       <= 1'b1;
      out_of_reset <= sync_1;
      after_first  <= out_of_reset;
      if (out_of_reset && sweep_count != (SWEEP_W + 1)'(SWEEP)) sweep_count <= sweep_count + 1'b1;
    end
  end

  wire checking = seen_reset;
  wire in_reset = !out_of_reset;
  wire sweeping = out_of_reset && sweep_count != (SWEEP_W + 1)'(SWEEP);
  wire active = out_of_reset && !sweeping;
  wire sweep_last = out_of_reset && sweep_count == (SWEEP_W + 1)'(SWEEP - 1);

  // PORT FIELDS
  logic [TAG_W-1:0] res_tag[SLOTS];
  logic [TGT_W-1:0] res_target[SLOTS];
  logic [TAG_W-1:0] cmt_tag[SLOTS];
  logic [TGT_W-1:0] cmt_target[SLOTS];

  always_comb begin
    for (int p = 0; p < SLOTS; p++) begin
      res_tag[p]    = pn_ires_tag[p*TAG_W+:TAG_W];
      res_target[p] = pn_ires_target[p*TGT_W+:TGT_W];
      cmt_tag[p]    = pn_icmt_tag[p*TAG_W+:TAG_W];
      cmt_target[p] = pn_icmt_target[p*TGT_W+:TGT_W];
    end
  end

  wire fire = pn_ireq_valid_p0 && pn_ireq_ready_p0;
  wire apb_done = pn_iapb_psel && pn_iapb_penable && pn_iapb_pready;

  // PIPELINE AND RING STATE
  logic accept_p1_q;  // accepted last cycle, not killed by a flush then
  logic slot_p1_q;
  logic answer_p2_q;  // response due this cycle
  logic slot_p2_q;
  logic [TAG_W-1:0] head_q;
  logic [PTR_W-1:0] occ_q;  // live at the end of the last cycle
  logic [UQ_W+1:0] queue_q;  // Q
  logic [1:0] taken_q;  // K, commits that took effect last cycle
  logic enable_q;

  // Per tag since its allocation
  logic [RING-1:0] stale_q;  // squashed, flushed or from before the reset
  logic allocated_q;  // a branch was allocated since the reset
  logic [RING-1:0] resolved_q;
  logic [RING-1:0] fixed_q;  // a redirecting resolution was seen
  logic [TGT_W-1:0] fixed_target_q[RING];

  // THIS CYCLE
  logic join_now;
  logic [TAG_W-1:0] join_tag;
  logic [PTR_W-1:0] occ_now;  // L, live at the start of the cycle
  logic [SLOTS-1:0] take;
  logic [1:0] ncmt;
  logic [SLOTS-1:0] res_live;
  logic [SLOTS-1:0] res_event;
  logic [PTR_W:0] res_keep[SLOTS];
  logic sqa_live;
  logic sqa_event;
  logic all_event;
  logic [PTR_W:0] sqa_keep;
  logic win;
  logic win_redirect;
  logic win_all;
  logic [PTR_W:0] win_keep;
  logic [SLOTS-1:0] win_port;
  logic [RING-1:0] join_mask;
  logic [RING-1:0] squashed_mask;
  logic ready_reg;
  logic ready_room;
  logic ready_expect;
  logic cmt_ready_expect;

  function automatic logic [TAG_W-1:0] age_of(input logic [TAG_W-1:0] tag);
    return tag - head_q;
  endfunction

  function automatic logic is_live(input logic [TAG_W-1:0] tag, input logic [PTR_W-1:0] occ);
    return {1'b0, age_of(tag)} < occ;
  endfunction

  always_comb begin
    join_now = answer_p2_q && slot_p2_q;
    join_tag = head_q + occ_q[TAG_W-1:0];
    occ_now  = occ_q + PTR_W'(join_now);

    // Commit take
    take     = '0;
    if (pn_icmt_valid[0] && pn_icmt_ready && occ_now != '0 && cmt_tag[0] == head_q) take[0] = 1'b1;
    if (take[0] && pn_icmt_valid[1] && occ_now > PTR_W'(1) && cmt_tag[1] == TAG_W'(head_q + 1'b1))
      take[1] = 1'b1;
    ncmt = 2'(take[0]) + 2'(take[1]);

    // Recovery events
    for (int p = 0; p < SLOTS; p++) begin
      res_live[p]  = active && pn_ires_valid[p] && is_live(res_tag[p], occ_now);
      res_event[p] = res_live[p] && pn_ires_redirect[p];
      res_keep[p]  = (PTR_W + 1)'(age_of(res_tag[p])) + 1'b1;
    end
    sqa_live = active && pn_isqa_valid && !pn_isqa_all && is_live(pn_isqa_tag, occ_now);
    sqa_event = sqa_live;
    sqa_keep = (PTR_W + 1)'(age_of(pn_isqa_tag)) + 1'b1;
    all_event = active && pn_isqa_valid && pn_isqa_all;

    // Winner, redirects first on equal S
    win_keep = '1;
    win_port = '0;
    win_redirect = 1'b0;
    win_all = 1'b0;
    for (int p = 0; p < SLOTS; p++) begin
      if (res_event[p] && res_keep[p] < win_keep) begin
        win_keep = res_keep[p];
        win_port = SLOTS'(1) << p;
        win_redirect = 1'b1;
      end
    end
    if (sqa_event && sqa_keep < win_keep) begin
      win_keep = sqa_keep;
      win_port = '0;
      win_redirect = 1'b0;
    end
    if (all_event && (PTR_W + 1)'(ncmt) < win_keep) begin
      win_keep = (PTR_W + 1)'(ncmt);
      win_port = '0;
      win_redirect = 1'b0;
      win_all = 1'b1;
    end
    win = (|res_event || sqa_event || all_event) && !pn_iflush;

    // Readies
    ready_reg = active && (occ_now + PTR_W'(accept_p1_q) + 1'b1 <= PTR_W'(RING));
    ready_room = active && win && win_keep - (PTR_W + 1)'(ncmt) <= (PTR_W + 1)'(RING - 1);
    ready_expect = ready_reg || ready_room;
    cmt_ready_expect = active && ((UQ_W + 2)'(queue_q) + (UQ_W + 2)'(taken_q) <= (UQ_W + 2)'(UQ - 2));

    // Branches squashed at the end of the cycle
    join_mask = '0;
    if (join_now) join_mask[join_tag] = 1'b1;
    squashed_mask = '0;
    for (int age = 0; age < RING; age++) begin
      if (PTR_W'(age) < occ_now && (pn_iflush ? age >= int'(ncmt) : win && (PTR_W + 1)'(age) >= win_keep))
        squashed_mask[TAG_W'(head_q+TAG_W'(age))] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_p1_q <= 1'b0;
      slot_p1_q   <= 1'b0;
      answer_p2_q <= 1'b0;
      slot_p2_q   <= 1'b0;
      head_q      <= '0;
      occ_q       <= '0;
      queue_q     <= '0;
      taken_q     <= '0;
      enable_q    <= 1'b1;
      resolved_q  <= '0;
      fixed_q     <= '0;
      stale_q     <= '1;
      allocated_q <= 1'b0;
    end else if (out_of_reset) begin
      accept_p1_q <= fire && !pn_iflush;
      slot_p1_q   <= pn_ireq_slot_valid_p0;
      answer_p2_q <= accept_p1_q && !pn_iflush && !win;
      slot_p2_q   <= slot_p1_q;

      // Ring
      head_q      <= head_q + TAG_W'(ncmt);
      if (pn_iflush) occ_q <= '0;
      else if (win) occ_q <= PTR_W'(win_keep) - PTR_W'(ncmt);
      else occ_q <= occ_now - PTR_W'(ncmt);

      // Update queue
      queue_q <= queue_q - (UQ_W + 2)'(queue_q != '0) + (enable_q ? (UQ_W + 2)'(taken_q) : '0);
      taken_q <= ncmt;
      if (apb_done && pn_iapb_pwrite && pn_iapb_paddr == REG_CTRL) enable_q <= pn_iapb_pwdata[0];

      // Per-tag state
      if (join_now) begin
        resolved_q[join_tag] <= 1'b0;
        fixed_q[join_tag]    <= 1'b0;
        allocated_q          <= 1'b1;
      end
      stale_q <= (stale_q & ~join_mask) | squashed_mask;
      for (int p = 0; p < SLOTS; p++) begin
        if (res_live[p]) resolved_q[res_tag[p]] <= 1'b1;
        if (res_event[p]) begin
          fixed_q[res_tag[p]]        <= 1'b1;
          fixed_target_q[res_tag[p]] <= res_target[p];
        end
      end
    end
  end

  // PROTOCOL ERRORS
  logic both_ports;
  logic [SLOTS-1:0] second_res;
  logic [SLOTS-1:0] early_res;
  logic early_sqa;
  logic few_survivors;
  logic [SLOTS-1:0] commit_target;
  logic [SLOTS-1:0] stale_res;
  logic stale_sqa;
  logic [SLOTS-1:0] stale_cmt;

  always_comb begin
    both_ports = &res_live && res_tag[0] == res_tag[1];
    early_sqa  = sqa_live && join_now && pn_isqa_tag == join_tag;
    for (int p = 0; p < SLOTS; p++) begin
      early_res[p]  = res_live[p] && join_now && res_tag[p] == join_tag;
      second_res[p] = res_live[p] && !early_res[p] && resolved_q[res_tag[p]];
    end
    few_survivors = win && win_keep < (PTR_W + 1)'(ncmt);

    // Held traffic of squashed branches, or of branches from before the
    // reset once a new branch is allocated
    for (int p = 0; p < SLOTS; p++) begin
      stale_res[p] = active && allocated_q && pn_ires_valid[p] && !is_live(res_tag[p], occ_now) &&
          stale_q[res_tag[p]];
      stale_cmt[p] = active && allocated_q && pn_icmt_valid[p] && pn_icmt_ready &&
          !is_live(cmt_tag[p], occ_now) && stale_q[cmt_tag[p]];
    end
    stale_sqa = active && allocated_q && pn_isqa_valid && !pn_isqa_all &&
        !is_live(pn_isqa_tag, occ_now) && stale_q[pn_isqa_tag];
    for (int k = 0; k < SLOTS; k++) begin
      commit_target[k] = 1'b0;
      if (take[k] && !(join_now && cmt_tag[k] == join_tag) && fixed_q[cmt_tag[k]] &&
          fixed_target_q[cmt_tag[k]] != cmt_target[k])
        commit_target[k] = 1'b1;
      for (int p = 0; p < SLOTS; p++) begin
        if (take[k] && res_event[p] && res_tag[p] == cmt_tag[k] && res_target[p] != cmt_target[k])
          commit_target[k] = 1'b1;
      end
    end
  end

  a_two_ports_one_tag :
  assert property (@(posedge clk) disable iff (!rst_n) !both_ports)
  else violation($sformatf("resolutions of tag %0d on both ports", $sampled(res_tag[0])));

  a_second_resolution :
  assert property (@(posedge clk) disable iff (!rst_n) second_res == '0)
  else violation($sformatf("second resolution of a branch, ports %b", $sampled(second_res)));

  a_resolution_before_response :
  assert property (@(posedge clk) disable iff (!rst_n) early_res == '0 && !early_sqa)
  else
    violation(
        $sformatf(
        "resolution or squash-after of tag %0d in the cycle of its response", $sampled(join_tag)));

  a_survivors_cover_commits :
  assert property (@(posedge clk) disable iff (!rst_n) !few_survivors)
  else
    violation(
        $sformatf(
        "winning event keeps %0d but %0d commits take effect", $sampled(win_keep), $sampled(ncmt)));

  a_commit_target :
  assert property (@(posedge clk) disable iff (!rst_n) commit_target == '0)
  else
    violation(
        $sformatf(
        "commit target differs from its redirecting resolution, slots %b", $sampled(commit_target)
        ));

  a_stale_event :
  assert property (@(posedge clk) disable iff (!rst_n) stale_res == '0 && !stale_sqa && stale_cmt == '0)
  else
    violation($sformatf(
              "event of a squashed branch or one from before the reset: resolution %b, squash-after %b, commit %b",
              $sampled(
                  stale_res
              ),
              $sampled(
                  stale_sqa
              ),
              $sampled(
                  stale_cmt
              )
              ));

  // APB REQUESTER
  a_apb_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) pn_iapb_penable |-> pn_iapb_psel)
  else violation("PENABLE without PSEL");

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_iapb_psel && !pn_iapb_penable |=> pn_iapb_psel && pn_iapb_penable)
  else violation("APB setup phase not followed by the access phase");

  a_apb_hold_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_iapb_psel && !(pn_iapb_penable && pn_iapb_pready)
      |=> pn_iapb_psel && $stable(
      {pn_iapb_pwrite, pn_iapb_paddr}
  ) && (!pn_iapb_pwrite || $stable(
      pn_iapb_pwdata
  )))
  else violation("APB transfer changed or dropped before PREADY");

  // OUTPUTS IN RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) checking && in_reset |->
      !pn_ireq_ready_p0 && !pn_icmt_ready && !pn_iapb_pready && !pn_iapb_pslverr && !pn_irsp_valid_p2 &&
      !pn_irsp_slot_valid_p2 && !pn_irsp_hit_p2 && !pn_irsp_strong_p2 && pn_irsp_target_p2 == '0 &&
      pn_irsp_tag_p2 == '0 && pn_iapb_prdata == '0);

  // The APB slave waits one cycle after reset and never again.
  a_apb_ready :
  assert property (@(posedge clk) checking |-> pn_iapb_pready == (out_of_reset && after_first));

  // NO TRANSFER IN RESET OR SWEEP
  a_request_refused_in_sweep :
  assert property (@(posedge clk) checking && !active |-> !pn_ireq_ready_p0);

  a_commit_refused_in_sweep :
  assert property (@(posedge clk) checking && !active |-> !pn_icmt_ready);

  a_readies_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_last |=> pn_ireq_ready_p0 && pn_icmt_ready);

  // READIES
  a_request_ready :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> pn_ireq_ready_p0 == ready_expect);

  // Commit ready is registered, so it is fixed by the queue and the takes of
  // the cycles before.
  a_commit_ready :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> pn_icmt_ready == cmt_ready_expect);

  // RESPONSES
  a_response_due :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> pn_irsp_valid_p2 == answer_p2_q);

  a_response_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_irsp_valid_p2 && answer_p2_q |-> pn_irsp_slot_valid_p2 == slot_p2_q);

  a_response_tag :
  assert property (@(posedge clk) disable iff (!rst_n) pn_irsp_valid_p2 && join_now |-> pn_irsp_tag_p2 == join_tag);

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occ_now <= PTR_W'(RING));

  // APB COMPLETER
  wire apb_known = pn_iapb_paddr[1:0] == 2'b00 && (pn_iapb_paddr == REG_CTRL || pn_iapb_paddr == REG_STATUS ||
      pn_iapb_paddr == REG_CONFIG || (pn_iapb_paddr >= REG_NANS && pn_iapb_paddr <= REG_NSTALL));

  a_apb_error :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done |-> pn_iapb_pslverr == !apb_known);

  a_apb_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_done && !pn_iapb_pwrite && !apb_known |-> pn_iapb_prdata == '0);

  // MEETING POINTS
  wire [TAG_W-1:0] youngest_commit = head_q + TAG_W'(ncmt) - 1'b1;

  c_two_redirects_older_on_0 :
  cover property (@(posedge clk) disable iff (!rst_n) &res_event && res_keep[0] < res_keep[1] && win);

  c_two_redirects_older_on_1 :
  cover property (@(posedge clk) disable iff (!rst_n) &res_event && res_keep[1] < res_keep[0] && win);

  c_redirect_and_squash_one_tag :
  cover property (@(posedge clk) disable iff (!rst_n)
      |res_event && sqa_event && win && win_redirect && win_keep == sqa_keep);

  c_redirect_beats_squash :
  cover property (@(posedge clk) disable iff (!rst_n) |res_event && sqa_event && win && win_redirect && win_keep < sqa_keep);

  c_squash_beats_redirect :
  cover property (@(posedge clk) disable iff (!rst_n) |res_event && sqa_event && win && !win_redirect);

  c_squash_all_and_redirect_of_committing :
  cover property (@(posedge clk) disable iff (!rst_n)
      all_event && ncmt != '0 && win && win_redirect && res_tag[win_port[1]] == youngest_commit);

  c_squash_all_beats_redirect :
  cover property (@(posedge clk) disable iff (!rst_n) all_event && |res_event && win && win_all);

  c_squash_all_empty :
  cover property (@(posedge clk) disable iff (!rst_n) all_event && occ_now == '0 && win);

  c_squash_all_with_commits :
  cover property (@(posedge clk) disable iff (!rst_n) all_event && ncmt == 2'd2 && win);

  c_event_and_flush :
  cover property (@(posedge clk) disable iff (!rst_n) (|res_event || sqa_event || all_event) && pn_iflush);

  c_redirect_and_commit_one_branch :
  cover property (@(posedge clk) disable iff (!rst_n) win && win_redirect && (PTR_W + 1)'(ncmt) == win_keep);

  c_winner_and_request :
  cover property (@(posedge clk) disable iff (!rst_n) win && fire);

  c_winner_and_block_in_p1 :
  cover property (@(posedge clk) disable iff (!rst_n) win && accept_p1_q && slot_p1_q);

  c_flush_and_request :
  cover property (@(posedge clk) disable iff (!rst_n) pn_iflush && fire);

  c_flush_full_ring :
  cover property (@(posedge clk) disable iff (!rst_n) pn_iflush && occ_now == PTR_W'(RING));

  c_stale_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      active && pn_icmt_valid[0] && pn_icmt_ready && !take[0]);

  c_stale_resolution :
  cover property (@(posedge clk) disable iff (!rst_n) active && |pn_ires_valid && res_live == '0);

  c_stale_squash_after :
  cover property (@(posedge clk) disable iff (!rst_n) active && pn_isqa_valid && !pn_isqa_all && !sqa_live);

  c_room_over_register :
  cover property (@(posedge clk) disable iff (!rst_n) ready_room && !ready_reg && fire);

  c_full_ring_youngest_redirect :
  cover property (@(posedge clk) disable iff (!rst_n)
      win && win_redirect && occ_now == PTR_W'(RING) && win_keep == (PTR_W + 1)'(RING));

  c_apb_write_and_answer :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_done && pn_iapb_pwrite && pn_iapb_paddr == REG_NANS && pn_irsp_valid_p2 && pn_irsp_slot_valid_p2);

  c_apb_write_and_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_done && pn_iapb_pwrite && pn_iapb_paddr == REG_NCMT && take[0]);

  c_apb_write_and_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_done && pn_iapb_pwrite && pn_iapb_paddr == REG_NSTALL && pn_icmt_valid[0] && !pn_icmt_ready);

  c_apb_first_cycle :
  cover property (@(posedge clk) out_of_reset && !after_first && pn_iapb_psel && pn_iapb_penable);

  c_uq_full :
  cover property (@(posedge clk) disable iff (!rst_n) active && pn_icmt_valid[0] && !pn_icmt_ready);

endmodule

bind pn_itp pn_itp_proto_chk #(
    .T0_W  (T0_W),
    .NT    (NT),
    .TAB_W (TAB_W),
    .RING_W(RING_W),
    .UQ_W  (UQ_W)
) u_itp_proto_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pn_ireq_valid_p0      (pn_ireq_valid_p0),
    .pn_ireq_ready_p0      (pn_ireq_ready_p0),
    .pn_ireq_addr_p0       (pn_ireq_addr_p0),
    .pn_ireq_slot_valid_p0 (pn_ireq_slot_valid_p0),
    .pn_ireq_slot_offset_p0(pn_ireq_slot_offset_p0),
    .pn_irsp_valid_p2      (pn_irsp_valid_p2),
    .pn_irsp_slot_valid_p2 (pn_irsp_slot_valid_p2),
    .pn_irsp_hit_p2        (pn_irsp_hit_p2),
    .pn_irsp_target_p2     (pn_irsp_target_p2),
    .pn_irsp_strong_p2     (pn_irsp_strong_p2),
    .pn_irsp_tag_p2        (pn_irsp_tag_p2),
    .pn_ires_valid         (pn_ires_valid),
    .pn_ires_tag           (pn_ires_tag),
    .pn_ires_target        (pn_ires_target),
    .pn_ires_redirect      (pn_ires_redirect),
    .pn_isqa_valid         (pn_isqa_valid),
    .pn_isqa_all           (pn_isqa_all),
    .pn_isqa_tag           (pn_isqa_tag),
    .pn_icmt_valid         (pn_icmt_valid),
    .pn_icmt_ready         (pn_icmt_ready),
    .pn_icmt_tag           (pn_icmt_tag),
    .pn_icmt_target        (pn_icmt_target),
    .pn_iflush             (pn_iflush),
    .pn_iapb_psel          (pn_iapb_psel),
    .pn_iapb_penable       (pn_iapb_penable),
    .pn_iapb_pwrite        (pn_iapb_pwrite),
    .pn_iapb_paddr         (pn_iapb_paddr),
    .pn_iapb_pwdata        (pn_iapb_pwdata),
    .pn_iapb_prdata        (pn_iapb_prdata),
    .pn_iapb_pready        (pn_iapb_pready),
    .pn_iapb_pslverr       (pn_iapb_pslverr)
);
