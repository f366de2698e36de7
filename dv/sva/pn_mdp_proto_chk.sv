module pn_mdp_proto_chk #(
    parameter integer SLOTS  = 4,
    parameter integer SSIT_W = 12,
    parameter integer SSID_W = 7,
    parameter integer SQ_W   = 6,
    parameter integer VQ_W   = 2
) (
    clk,
    rst_n,
    pn_mreq_valid_d0,
    pn_mreq_ready_d0,
    pn_mreq_slot_valid_d0,
    pn_mreq_slot_store_d0,
    pn_mreq_slot_pc_d0,
    pn_mreq_slot_tag_d0,
    pn_mrsp_valid_d2,
    pn_mrsp_slot_valid_d2,
    pn_mrsp_wait_d2,
    pn_mrsp_tag_d2,
    pn_missue_valid,
    pn_missue_tag,
    pn_msquash_valid,
    pn_msquash_tag,
    pn_mflush,
    pn_mvio_valid,
    pn_mvio_ready,
    pn_mvio_load_pc,
    pn_mvio_store_pc,
    pn_mapb_psel,
    pn_mapb_penable,
    pn_mapb_pwrite,
    pn_mapb_paddr,
    pn_mapb_pwdata,
    pn_mapb_prdata,
    pn_mapb_pready,
    pn_mapb_pslverr
);

  // verilator lint_off UNUSEDPARAM
  `include "pn_mdp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer TAGS = 1 << STAG_W;

  // verilator lint_off UNUSEDSIGNAL
  input logic clk;
  input logic rst_n;
  input logic pn_mreq_valid_d0;
  input logic pn_mreq_ready_d0;
  input logic [SLOTS-1:0] pn_mreq_slot_valid_d0;
  input logic [SLOTS-1:0] pn_mreq_slot_store_d0;
  input logic [SLOTS*PC_W-1:0] pn_mreq_slot_pc_d0;
  input logic [SLOTS*STAG_W-1:0] pn_mreq_slot_tag_d0;
  input logic pn_mrsp_valid_d2;
  input logic [SLOTS-1:0] pn_mrsp_slot_valid_d2;
  input logic [SLOTS-1:0] pn_mrsp_wait_d2;
  input logic [SLOTS*STAG_W-1:0] pn_mrsp_tag_d2;
  input logic [ISSUE-1:0] pn_missue_valid;
  input logic [ISSUE*STAG_W-1:0] pn_missue_tag;
  input logic pn_msquash_valid;
  input logic [STAG_W-1:0] pn_msquash_tag;
  input logic pn_mflush;
  input logic pn_mvio_valid;
  input logic pn_mvio_ready;
  input logic [PC_W-1:0] pn_mvio_load_pc;
  input logic [PC_W-1:0] pn_mvio_store_pc;
  input logic pn_mapb_psel;
  input logic pn_mapb_penable;
  input logic pn_mapb_pwrite;
  input logic [APB_AW-1:0] pn_mapb_paddr;
  input logic [APB_DW-1:0] pn_mapb_pwdata;
  input logic [APB_DW-1:0] pn_mapb_prdata;
  input logic pn_mapb_pready;
  input logic pn_mapb_pslverr;
  // verilator lint_on UNUSEDSIGNAL

  // VIOLATIONS
  // +mdp_proto_quiet counts violations without an error, for tests that
  // break the protocol on purpose and read the count.
  int errors;
  bit quiet;

  initial begin
    errors = 0;
    quiet  = $test$plusargs("mdp_proto_quiet");
  end

  function automatic void violation(string what);
    errors++;
    if (!quiet) $error("mdp protocol: %s", what);
  endfunction

  // RESET
  // Two flops stand for the synchronizer. Cycle 0, the first with the
  // readies high, follows the first cycle out of reset.
  logic seen_reset;
  logic sync_1;
  logic out_of_reset;
  logic after_first;
  logic after_second;
  logic [WORD_AW:0] sweep_count;

  // Checks start at the first edge seen in reset, because from a random start
  // the flops take a reset held from time zero only at that edge.
  initial seen_reset = 1'b0;
  always @(posedge clk) if (rst_n === 1'b0) seen_reset <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_1       <= 1'b0;
      out_of_reset <= 1'b0;
      after_first  <= 1'b0;
      after_second <= 1'b0;
      sweep_count  <= '0;
    end else begin
      sync_1       <= 1'b1;
      out_of_reset <= sync_1;
      after_first  <= out_of_reset;
      after_second <= after_first;
      if (after_first && sweep_count != (WORD_AW + 1)'(WORDS)) sweep_count <= sweep_count + 1'b1;
    end
  end

  wire checking = seen_reset;
  wire up = after_first;
  wire reset_sweep = after_first && sweep_count != (WORD_AW + 1)'(WORDS);

  // PORT FIELDS
  logic [STAG_W-1:0] slot_tag[SLOTS];
  logic [STAG_W-1:0] rsp_tag[SLOTS];
  logic [STAG_W-1:0] issue_tag[ISSUE];

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      slot_tag[k] = pn_mreq_slot_tag_d0[k*STAG_W+:STAG_W];
      rsp_tag[k]  = pn_mrsp_tag_d2[k*STAG_W+:STAG_W];
    end
    for (int p = 0; p < ISSUE; p++) issue_tag[p] = pn_missue_tag[p*STAG_W+:STAG_W];
  end

  wire fire = pn_mreq_valid_d0 && pn_mreq_ready_d0;
  wire kill = pn_msquash_valid || pn_mflush;
  wire apb_done = pn_mapb_psel && pn_mapb_penable && pn_mapb_pready;
  wire ctrl_write = apb_done && pn_mapb_pwrite && pn_mapb_paddr == REG_CTRL;

  // SHADOW STATE
  logic d1_q;  // group accepted last cycle
  logic [SLOTS-1:0] d1_valid_q;
  logic [SLOTS-1:0] d1_store_q;
  logic [STAG_W-1:0] d1_tag_q[SLOTS];
  logic d1_no_set_q;  // accepted with ENABLE 0 or in the reset sweep
  logic d2_q;  // answer due this cycle
  logic [SLOTS-1:0] d2_valid_q;
  logic [SLOTS-1:0] d2_store_q;
  logic [STAG_W-1:0] d2_tag_q[SLOTS];
  logic d2_no_set_q;
  logic [TAGS-1:0] d2_named_q;  // tracked in its D1 cycle and not issued then
  logic [TAGS-1:0] trk_q;
  logic [STAG_W-1:0] tail_q;
  logic tail_set_q;
  logic [TAGS-1:0] gone_q;  // issued, squashed or flushed since its dispatch
  logic enable_q;

  // THIS CYCLE
  logic [TAGS-1:0] issue_mask;
  logic [TAGS-1:0] d0_mask;
  logic [TAGS-1:0] d1_mask;
  logic [STAG_W-1:0] squash_count;
  logic [TAGS-1:0] squash_mask;
  logic [STAG_W-1:0] first_tag;
  logic first_found;
  logic [STAG_W-1:0] chain_tail;
  logic chain_set;
  logic [SLOTS-1:0] tag_gap;
  logic [SLOTS-1:0] over_tracked;
  logic [ISSUE-1:0] early_issue;
  logic [ISSUE-1:0] stale_issue;
  logic squash_over_sq;
  logic squash_young;
  logic [SLOTS-1:0] tag_without_wait;
  logic [SLOTS-1:0] named_bad;
  logic [SLOTS-1:0] named_in_group;
  logic [TAGS-1:0] trk_d;
  logic [TAGS-1:0] gone_d;

  wire live_d1 = d1_q && !kill;

  always_comb begin
    issue_mask = '0;
    for (int p = 0; p < ISSUE; p++) if (pn_missue_valid[p]) issue_mask[issue_tag[p]] = 1'b1;
    d0_mask = '0;
    d1_mask = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (fire && pn_mreq_slot_valid_d0[k] && pn_mreq_slot_store_d0[k]) d0_mask[slot_tag[k]] = 1'b1;
      if (d1_q && d1_valid_q[k] && d1_store_q[k]) d1_mask[d1_tag_q[k]] = 1'b1;
    end

    // Squash range from F to the tail
    squash_count = tail_set_q ? STAG_W'(tail_q + 1'b1 - pn_msquash_tag) : '0;
    squash_mask  = '0;
    for (int t = 0; t < TAGS; t++)
      if (STAG_W'(STAG_W'(t) - pn_msquash_tag) < squash_count) squash_mask[t] = 1'b1;
    squash_over_sq = out_of_reset && pn_msquash_valid && !pn_mflush && squash_count > STAG_W'(SQ);

    // F against the first store of the group in D1
    first_tag   = '0;
    first_found = 1'b0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      if (d1_valid_q[k] && d1_store_q[k]) begin
        first_tag   = d1_tag_q[k];
        first_found = 1'b1;
      end
    end
    squash_young = out_of_reset && d1_q && pn_msquash_valid && !pn_mflush && first_found &&
        STAG_W'(first_tag - pn_msquash_tag) >= STAG_W'(SQ);

    // Stores entering the tracker
    chain_tail = tail_q;
    chain_set = tail_set_q;
    tag_gap = '0;
    over_tracked = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (out_of_reset && live_d1 && d1_valid_q[k] && d1_store_q[k]) begin
        if (chain_set && d1_tag_q[k] != STAG_W'(chain_tail + 1'b1)) tag_gap[k] = 1'b1;
        if (trk_q[d1_tag_q[k]] || trk_q[d1_tag_q[k]^STAG_W'(SQ)]) over_tracked[k] = 1'b1;
        chain_tail = d1_tag_q[k];
        chain_set  = 1'b1;
      end
    end

    // Issues
    for (int p = 0; p < ISSUE; p++) begin
      early_issue[p] = out_of_reset && pn_missue_valid[p] && (d0_mask[issue_tag[p]] || d1_mask[issue_tag[p]]);
      stale_issue[p] = out_of_reset && pn_missue_valid[p] && gone_q[issue_tag[p]];
    end

    // Answer fields
    for (int k = 0; k < SLOTS; k++) begin
      tag_without_wait[k] = !pn_mrsp_wait_d2[k] && rsp_tag[k] != '0;
      named_in_group[k] = 1'b0;
      for (int j = 0; j < k; j++)
        if (d2_valid_q[j] && d2_store_q[j] && d2_tag_q[j] == rsp_tag[k]) named_in_group[k] = 1'b1;
      named_bad[k] = d2_q && pn_mrsp_wait_d2[k] && !named_in_group[k] && !d2_named_q[rsp_tag[k]];
    end

    // Next tracker and stale tags
    trk_d = trk_q & ~issue_mask;
    if (pn_mflush) trk_d = '0;
    else if (pn_msquash_valid) trk_d = trk_d & ~squash_mask;
    if (live_d1) trk_d = trk_d | d1_mask;
    gone_d = gone_q | issue_mask;
    if (pn_mflush) gone_d = gone_d | trk_q;
    else if (pn_msquash_valid) gone_d = gone_d | squash_mask;
    if (d1_q && kill) gone_d = gone_d | d1_mask;
    gone_d = gone_d & ~d0_mask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_q        <= 1'b0;
      d1_valid_q  <= '0;
      d1_store_q  <= '0;
      d1_no_set_q <= 1'b0;
      d2_q        <= 1'b0;
      d2_valid_q  <= '0;
      d2_store_q  <= '0;
      d2_no_set_q <= 1'b0;
      d2_named_q  <= '0;
      trk_q       <= '0;
      tail_q      <= '0;
      tail_set_q  <= 1'b0;
      gone_q      <= '0;
      enable_q    <= 1'b1;
      for (int k = 0; k < SLOTS; k++) begin
        d1_tag_q[k] <= '0;
        d2_tag_q[k] <= '0;
      end
    end else if (!out_of_reset) begin
      d1_q <= 1'b0;
      d2_q <= 1'b0;
    end else begin
      d1_q        <= fire;
      d1_valid_q  <= pn_mreq_slot_valid_d0;
      d1_store_q  <= pn_mreq_slot_store_d0;
      d1_no_set_q <= !enable_q || reset_sweep;
      d2_q        <= live_d1;
      d2_valid_q  <= d1_valid_q;
      d2_store_q  <= d1_store_q;
      d2_no_set_q <= d1_no_set_q;
      d2_named_q  <= trk_q & ~issue_mask;
      for (int k = 0; k < SLOTS; k++) begin
        d1_tag_q[k] <= slot_tag[k];
        d2_tag_q[k] <= d1_tag_q[k];
      end
      trk_q  <= trk_d;
      gone_q <= gone_d;
      if (pn_mflush) tail_set_q <= 1'b0;
      else if (pn_msquash_valid) begin
        tail_q     <= STAG_W'(pn_msquash_tag - 1'b1);
        tail_set_q <= 1'b1;
      end
      if (live_d1) begin
        tail_q     <= chain_tail;
        tail_set_q <= chain_set;
      end
      if (ctrl_write) enable_q <= pn_mapb_pwdata[0];
    end
  end

  // PROTOCOL ERRORS
  a_store_tags_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) tag_gap == '0)
  else
    violation(
        $sformatf(
        "store tag not the previous plus one, slots %b, tail %0d", $sampled(tag_gap), $sampled(tail_q)));

  a_store_over_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) over_tracked == '0)
  else violation($sformatf("store enters over a tracked store, slots %b", $sampled(over_tracked)));

  a_squash_count :
  assert property (@(posedge clk) disable iff (!rst_n) !squash_over_sq)
  else
    violation(
        $sformatf(
        "squash of %0d stores, F %0d tail %0d", $sampled(squash_count), $sampled(pn_msquash_tag), $sampled(tail_q)));

  a_squash_older_than_d1 :
  assert property (@(posedge clk) disable iff (!rst_n) !squash_young)
  else
    violation(
        $sformatf(
        "squash F %0d younger than the first store %0d of the group in D1", $sampled(pn_msquash_tag), $sampled(first_tag)
        ));

  a_issue_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n) early_issue == '0)
  else violation($sformatf("store issue before its answer cycle, ports %b", $sampled(early_issue)));

  a_issue_once :
  assert property (@(posedge clk) disable iff (!rst_n) stale_issue == '0)
  else violation($sformatf("issue of a store already issued, squashed or flushed, ports %b", $sampled(stale_issue)));

  // APB REQUESTER
  a_apb_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) pn_mapb_penable |-> pn_mapb_psel)
  else violation("PENABLE without PSEL");

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mapb_psel && !pn_mapb_penable |=> pn_mapb_psel && pn_mapb_penable)
  else violation("APB setup phase not followed by the access phase");

  a_apb_hold_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mapb_psel && !(pn_mapb_penable && pn_mapb_pready)
      |=> pn_mapb_psel && $stable(
      {pn_mapb_pwrite, pn_mapb_paddr}
  ) && (!pn_mapb_pwrite || $stable(
      pn_mapb_pwdata
  )))
  else violation("APB transfer changed or dropped before PREADY");

  // OUTPUTS IN RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) checking && !out_of_reset |->
      !pn_mreq_ready_d0 && !pn_mvio_ready && !pn_mapb_pready && !pn_mapb_pslverr && pn_mapb_prdata == '0 &&
      !pn_mrsp_valid_d2 && pn_mrsp_slot_valid_d2 == '0 && pn_mrsp_wait_d2 == '0 && pn_mrsp_tag_d2 == '0);

  // READIES
  a_dispatch_ready :
  assert property (@(posedge clk) checking |-> pn_mreq_ready_d0 == up);

  a_apb_ready :
  assert property (@(posedge clk) checking |-> pn_mapb_pready == up);

  a_violation_ready_low_first :
  assert property (@(posedge clk) checking && !up |-> !pn_mvio_ready);

  // The queue is empty after reset.
  a_violation_ready_cycle_0 :
  assert property (@(posedge clk) checking && up && !after_second |-> pn_mvio_ready);

  // ANSWERS
  a_answer_due :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> pn_mrsp_valid_d2 == d2_q);

  a_answer_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      checking |-> pn_mrsp_slot_valid_d2 == (d2_q ? d2_valid_q : '0));

  a_wait_in_valid_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (pn_mrsp_wait_d2 & ~pn_mrsp_slot_valid_d2) == '0);

  a_tag_only_with_wait :
  assert property (@(posedge clk) disable iff (!rst_n) tag_without_wait == '0);

  a_wait_names_older_store :
  assert property (@(posedge clk) disable iff (!rst_n) named_bad == '0);

  a_no_wait_without_sets :
  assert property (@(posedge clk) disable iff (!rst_n) d2_q && d2_no_set_q |-> pn_mrsp_wait_d2 == '0);

  // APB COMPLETER
  wire apb_known = pn_mapb_paddr[1:0] == 2'b00 && pn_mapb_paddr <= REG_NSWEEP;

  a_apb_error :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done |-> pn_mapb_pslverr == !apb_known);

  a_apb_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_done && !pn_mapb_pwrite && !apb_known |-> pn_mapb_prdata == '0);

  a_apb_config :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_done && !pn_mapb_pwrite && pn_mapb_paddr == REG_CONFIG |->
      pn_mapb_prdata == {11'b0, 5'(SSIT_W), 4'(VQ_W), 4'(SSID_W), 4'(SQ_W), 4'(SLOTS)});

  // MEETING POINTS
  c_squash_nothing_with_d1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      up && pn_msquash_valid && !pn_mflush && tail_set_q && squash_count == '0 && d1_q);

  c_squash_and_group :
  cover property (@(posedge clk) disable iff (!rst_n) up && pn_msquash_valid && fire && d1_q);

  c_squash_and_flush :
  cover property (@(posedge clk) disable iff (!rst_n) up && pn_msquash_valid && pn_mflush);

  c_flush_and_group :
  cover property (@(posedge clk) disable iff (!rst_n) up && pn_mflush && fire && d1_q);

  c_issue_one_tag_both_ports :
  cover property (@(posedge clk) disable iff (!rst_n)
      up && &pn_missue_valid && issue_tag[0] == issue_tag[ISSUE-1] && trk_q[issue_tag[0]]);

  c_issue_and_squash_of_one_store :
  cover property (@(posedge clk) disable iff (!rst_n)
      up && pn_msquash_valid && !pn_mflush && pn_missue_valid[0] && trk_q[issue_tag[0]] &&
      squash_mask[issue_tag[0]]);

  c_issue_in_answer_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_mrsp_valid_d2 && pn_mrsp_wait_d2[0] && pn_missue_valid[0] && issue_tag[0] == rsp_tag[0]);

  c_wait_in_group :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_mrsp_valid_d2 && pn_mrsp_wait_d2[SLOTS-1] && named_in_group[SLOTS-1]);

  c_tracker_full :
  cover property (@(posedge clk) disable iff (!rst_n) up && $countones(trk_q) == SQ);

  c_violation_refused :
  cover property (@(posedge clk) disable iff (!rst_n) up && pn_mvio_valid && !pn_mvio_ready);

  c_apb_first_cycle :
  cover property (@(posedge clk) out_of_reset && !up && pn_mapb_psel && pn_mapb_penable);

endmodule

bind pn_mdp pn_mdp_proto_chk #(
    .SLOTS (SLOTS),
    .SSIT_W(SSIT_W),
    .SSID_W(SSID_W),
    .SQ_W  (SQ_W),
    .VQ_W  (VQ_W)
) u_mdp_proto_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pn_mreq_valid_d0     (pn_mreq_valid_d0),
    .pn_mreq_ready_d0     (pn_mreq_ready_d0),
    .pn_mreq_slot_valid_d0(pn_mreq_slot_valid_d0),
    .pn_mreq_slot_store_d0(pn_mreq_slot_store_d0),
    .pn_mreq_slot_pc_d0   (pn_mreq_slot_pc_d0),
    .pn_mreq_slot_tag_d0  (pn_mreq_slot_tag_d0),
    .pn_mrsp_valid_d2     (pn_mrsp_valid_d2),
    .pn_mrsp_slot_valid_d2(pn_mrsp_slot_valid_d2),
    .pn_mrsp_wait_d2      (pn_mrsp_wait_d2),
    .pn_mrsp_tag_d2       (pn_mrsp_tag_d2),
    .pn_missue_valid      (pn_missue_valid),
    .pn_missue_tag        (pn_missue_tag),
    .pn_msquash_valid     (pn_msquash_valid),
    .pn_msquash_tag       (pn_msquash_tag),
    .pn_mflush            (pn_mflush),
    .pn_mvio_valid        (pn_mvio_valid),
    .pn_mvio_ready        (pn_mvio_ready),
    .pn_mvio_load_pc      (pn_mvio_load_pc),
    .pn_mvio_store_pc     (pn_mvio_store_pc),
    .pn_mapb_psel         (pn_mapb_psel),
    .pn_mapb_penable      (pn_mapb_penable),
    .pn_mapb_pwrite       (pn_mapb_pwrite),
    .pn_mapb_paddr        (pn_mapb_paddr),
    .pn_mapb_pwdata       (pn_mapb_pwdata),
    .pn_mapb_prdata       (pn_mapb_prdata),
    .pn_mapb_pready       (pn_mapb_pready),
    .pn_mapb_pslverr      (pn_mapb_pslverr)
);
