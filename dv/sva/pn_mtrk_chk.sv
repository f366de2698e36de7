module pn_mtrk_chk #(
    parameter integer SLOTS  = 4,
    parameter integer SSIT_W = 12,
    parameter integer SSID_W = 7,
    parameter integer SQ_W   = 6,
    parameter integer VQ_W   = 2
) (
    clk,
    rst_n,
    pn_mreq_live_d1,
    pn_mreq_slot_valid_d1,
    pn_mreq_slot_store_d1,
    pn_mreq_slot_tag_d1,
    pn_mtab_set_d1,
    pn_mtab_ssid_d1,
    pn_missue_valid,
    pn_missue_tag,
    pn_msquash_valid,
    pn_msquash_tag,
    pn_mflush,
    pn_mtrk_wait_d1,
    pn_mtrk_tag_d1,
    pn_mtrk_tracked_q,
    pn_mtrk_wrap_q,
    pn_mtrk_set_q,
    pn_mtrk_ssid_q,
    pn_mtrk_tail_q,
    pn_mtrk_tail_le_q,
    pn_mtrk_issue_hit,
    pn_mtrk_drop
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also sizes the table, the queue and the registers.
  `include "pn_mdp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer TAGS = 1 << STAG_W;

  input logic clk;
  input logic rst_n;
  input logic pn_mreq_live_d1;
  input logic [SLOTS-1:0] pn_mreq_slot_valid_d1;
  input logic [SLOTS-1:0] pn_mreq_slot_store_d1;
  input logic [SLOTS*STAG_W-1:0] pn_mreq_slot_tag_d1;
  input logic [SLOTS-1:0] pn_mtab_set_d1;
  input logic [SLOTS*SSID_W-1:0] pn_mtab_ssid_d1;
  input logic [ISSUE-1:0] pn_missue_valid;
  input logic [ISSUE*STAG_W-1:0] pn_missue_tag;
  input logic pn_msquash_valid;
  input logic [STAG_W-1:0] pn_msquash_tag;
  input logic pn_mflush;
  input logic [SLOTS-1:0] pn_mtrk_wait_d1;
  input logic [SLOTS*STAG_W-1:0] pn_mtrk_tag_d1;
  input logic [SQ-1:0] pn_mtrk_tracked_q;
  input logic [SQ-1:0] pn_mtrk_wrap_q;
  input logic [SQ-1:0] pn_mtrk_set_q;
  input logic [SQ*SSID_W-1:0] pn_mtrk_ssid_q;
  input logic [STAG_W-1:0] pn_mtrk_tail_q;
  input logic [SQ-1:0] pn_mtrk_tail_le_q;
  input logic [SQ-1:0] pn_mtrk_issue_hit;
  input logic [SQ-1:0] pn_mtrk_drop;

  typedef logic [STAG_W-1:0] tag_t;
  typedef logic [SSID_W-1:0] ssid_t;

  function automatic tag_t slot_tag(int k);
    return pn_mreq_slot_tag_d1[k*STAG_W+:STAG_W];
  endfunction

  function automatic ssid_t slot_ssid(int k);
    return pn_mtab_ssid_d1[k*SSID_W+:SSID_W];
  endfunction

  // SHADOW
  // The tracker kept by tag arithmetic from the ports alone.
  logic [SQ-1:0] shadow_tracked;
  tag_t shadow_tag[SQ];
  logic [SQ-1:0] shadow_set;
  ssid_t shadow_ssid[SQ];
  tag_t shadow_tail;
  logic shadow_tail_set;
  longint entered;
  longint left;

  // THIS CYCLE
  logic [SQ-1:0] issued;  // tracked and named by an issue
  logic [SQ-1:0] squashed;  // tracked and in the squashed range
  logic [SQ-1:0] leaving;
  logic [SQ-1:0] entering;
  logic [SQ-1:0] over_tracked;
  tag_t squash_count;
  tag_t tail_after_group;
  int tracked_count;
  int entering_count;
  int leaving_count;

  always_comb begin
    issued = '0;
    squashed = '0;
    entering = '0;
    over_tracked = '0;
    tail_after_group = shadow_tail;
    squash_count = shadow_tail_set ? tag_t'(shadow_tail + 1'b1 - pn_msquash_tag) : '0;
    for (int i = 0; i < SQ; i++) begin
      for (int p = 0; p < ISSUE; p++) begin
        if (pn_missue_valid[p] && shadow_tracked[i] &&
            shadow_tag[i] == pn_missue_tag[p*STAG_W+:STAG_W]) begin
          issued[i] = 1'b1;
        end
      end
      if (pn_msquash_valid && shadow_tracked[i] &&
          tag_t'(shadow_tag[i] - pn_msquash_tag) < squash_count) begin
        squashed[i] = 1'b1;
      end
    end
    for (int k = 0; k < SLOTS; k++) begin
      if (pn_mreq_live_d1 && pn_mreq_slot_valid_d1[k] && pn_mreq_slot_store_d1[k]) begin
        entering[slot_tag(k) [SQ_W-1:0]] = 1'b1;
        if (shadow_tracked[slot_tag(k) [SQ_W-1:0]] && !issued[slot_tag(k) [SQ_W-1:0]]) begin
          over_tracked[slot_tag(k) [SQ_W-1:0]] = 1'b1;
        end
        tail_after_group = slot_tag(k);
      end
    end
    leaving = pn_mflush ? shadow_tracked : (issued | squashed);
    tracked_count = $countones(shadow_tracked);
    entering_count = $countones(entering);
    leaving_count = $countones(leaving);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_tracked  <= '0;
      shadow_tail_set <= 1'b0;
      shadow_tail     <= '0;
      entered         <= 0;
      left            <= 0;
    end else begin
      shadow_tracked <= (shadow_tracked & ~leaving) | entering;
      entered <= entered + longint'(entering_count);
      left <= left + longint'(leaving_count);
      if (pn_mflush) begin
        shadow_tail_set <= 1'b0;
      end else if (pn_msquash_valid) begin
        shadow_tail     <= tag_t'(pn_msquash_tag - 1'b1);
        shadow_tail_set <= 1'b1;
      end else if (entering != '0) begin
        shadow_tail     <= tail_after_group;
        shadow_tail_set <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < SLOTS; k++) begin
      if (pn_mreq_live_d1 && pn_mreq_slot_valid_d1[k] && pn_mreq_slot_store_d1[k]) begin
        shadow_tag[slot_tag(k) [SQ_W-1:0]]  <= slot_tag(k);
        shadow_set[slot_tag(k) [SQ_W-1:0]]  <= pn_mtab_set_d1[k];
        shadow_ssid[slot_tag(k) [SQ_W-1:0]] <= slot_ssid(k);
      end
    end
  end

  // REFERENCE ANSWER
  // Age is the distance back from the tail, so the youngest candidate has the
  // smallest age.
  logic [SLOTS-1:0] chain_hit;
  tag_t chain_tag[SLOTS];
  logic [SLOTS-1:0] tracker_hit;
  tag_t tracker_tag[SLOTS];
  logic [SLOTS-1:0] youngest_issued;  // an issue removed the youngest candidate
  logic [SLOTS-1:0] named_ok;
  logic [SLOTS-1:0] named_older;
  logic [SLOTS-1:0] above_tail;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      int   best_age;
      int   all_age;
      tag_t named;
      named = pn_mtrk_tag_d1[k*STAG_W+:STAG_W];
      chain_hit[k] = 1'b0;
      chain_tag[k] = '0;
      for (int j = 0; j < k; j++) begin
        if (pn_mreq_slot_valid_d1[j] && pn_mreq_slot_store_d1[j] && pn_mtab_set_d1[j] && slot_ssid(
                j
            ) == slot_ssid(
                k
            )) begin
          chain_hit[k] = 1'b1;
          chain_tag[k] = slot_tag(j);
        end
      end
      tracker_hit[k] = 1'b0;
      tracker_tag[k] = '0;
      best_age = TAGS;
      all_age = TAGS;
      for (int i = 0; i < SQ; i++) begin
        int age;
        age = int'(tag_t'(shadow_tail - shadow_tag[i]));
        if (shadow_tracked[i] && shadow_set[i] && shadow_ssid[i] == slot_ssid(k)) begin
          if (age < all_age) all_age = age;
          if (!issued[i] && age < best_age) begin
            best_age = age;
            tracker_hit[k] = 1'b1;
            tracker_tag[k] = shadow_tag[i];
          end
        end
      end
      youngest_issued[k] = all_age < best_age;
      above_tail[k] = tracker_hit[k] && tracker_tag[k][SQ_W-1:0] > shadow_tail[SQ_W-1:0];

      // The named store, checked on its own
      named_ok[k] = 1'b0;
      for (int j = 0; j < k; j++) begin
        if (pn_mreq_slot_valid_d1[j] && pn_mreq_slot_store_d1[j] && pn_mtab_set_d1[j] && slot_ssid(
                j
            ) == slot_ssid(
                k
            ) && slot_tag(
                j
            ) == named) begin
          named_ok[k] = 1'b1;
        end
      end
      if (shadow_tracked[named[SQ_W-1:0]] && shadow_tag[named[SQ_W-1:0]] == named &&
          shadow_set[named[SQ_W-1:0]] && shadow_ssid[named[SQ_W-1:0]] == slot_ssid(
              k
          ) && !issued[named[SQ_W-1:0]]) begin
        named_ok[k] = 1'b1;
      end
      named_older[k] = !pn_mreq_slot_store_d1[k] ||
          (tag_t'(slot_tag(k) - named) != '0 && tag_t'(slot_tag(k) - named) <= tag_t'(SQ));
    end
  end

  // RESET
  // From the second edge in reset on, because a reset that is already low when
  // simulation starts has no falling edge to clear the flops before the first.
  a_reset_empty :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> pn_mtrk_tracked_q == '0);

  // The SSID, set and wrap fields start unknown, and no answer may depend on
  // them while their entry is untracked.
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      pn_mtrk_tracked_q
  ) && !$isunknown(
      pn_mtrk_tail_q
  ) && !$isunknown(
      pn_mtrk_wait_d1
  ) && !$isunknown(
      pn_mtrk_tag_d1
  ));

  // PROTOCOL OF THE CORE
  a_store_over_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) over_tracked == '0)
  else $error("store enters over tracked entries %b", $sampled(over_tracked));

  a_squash_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_msquash_valid && !pn_mflush && shadow_tail_set |-> squash_count <= tag_t'(SQ))
  else $error("squash of %0d stores", $sampled(squash_count));

  // ENTRIES
  a_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) pn_mtrk_tracked_q == shadow_tracked)
  else $error("tracked %h, shadow %h", $sampled(pn_mtrk_tracked_q), $sampled(shadow_tracked));

  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n) entered == left + longint'($countones(
      pn_mtrk_tracked_q
  )));

  a_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_tail_set |-> pn_mtrk_tail_q == shadow_tail);

  // A squash driven in the last cycle of reset takes no effect.
  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  a_tail_after_squash :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && pn_msquash_valid && !pn_mflush |=> pn_mtrk_tail_q == tag_t'($past(
      pn_msquash_tag
  ) - 1'b1));

  a_tail_thermometer :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mtrk_tail_le_q == SQ'({SQ{1'b1}} >> (SQ - 1 - int'(pn_mtrk_tail_q[SQ_W-1:0]))));

  a_issue_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pn_mtrk_issue_hit & pn_mtrk_tracked_q) == issued);

  a_drop_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pn_mflush |-> (pn_mtrk_drop & pn_mtrk_tracked_q) == squashed);

  generate
    for (genvar i = 0; i < SQ; i++) begin : g_entry
      a_fields :
      assert property (@(posedge clk) disable iff (!rst_n)
          pn_mtrk_tracked_q[i] |-> pn_mtrk_wrap_q[i] == shadow_tag[i][SQ_W] &&
          pn_mtrk_set_q[i] == shadow_set[i] &&
          pn_mtrk_ssid_q[i*SSID_W+:SSID_W] == shadow_ssid[i]);

      a_leaves_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          leaving[i] && !entering[i] |=> !pn_mtrk_tracked_q[i]);
    end
  endgenerate

  // ANSWERS
  generate
    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      a_wait_needs_set :
      assert property (@(posedge clk) disable iff (!rst_n)
          pn_mtrk_wait_d1[k] |-> pn_mreq_slot_valid_d1[k] && pn_mtab_set_d1[k]);

      a_tag_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          !pn_mtrk_wait_d1[k] |-> pn_mtrk_tag_d1[k*STAG_W+:STAG_W] == '0);

      a_named_tracked :
      assert property (@(posedge clk) disable iff (!rst_n) pn_mtrk_wait_d1[k] |-> named_ok[k]);

      a_named_older :
      assert property (@(posedge clk) disable iff (!rst_n) pn_mtrk_wait_d1[k] |-> named_older[k]);

      a_answer :
      assert property (@(posedge clk) disable iff (!rst_n)
          pn_mreq_slot_valid_d1[k] && pn_mtab_set_d1[k] |->
          pn_mtrk_wait_d1[k] == (chain_hit[k] || tracker_hit[k]) &&
          pn_mtrk_tag_d1[k*STAG_W+:STAG_W] == (chain_hit[k] ? chain_tag[k] : tracker_tag[k]));

      c_chain :
      cover property (@(posedge clk) disable iff (!rst_n)
          pn_mtrk_wait_d1[k] && chain_hit[k] && tracker_hit[k]);

      c_issue_youngest :
      cover property (@(posedge clk) disable iff (!rst_n)
          pn_mtrk_wait_d1[k] && !chain_hit[k] && youngest_issued[k]);

      c_above_tail :
      cover property (@(posedge clk) disable iff (!rst_n)
          pn_mtrk_wait_d1[k] && !chain_hit[k] && above_tail[k]);
    end
  endgenerate

  // COVERAGE
  c_tail_wraps :
  cover property (@(posedge clk) disable iff (!rst_n)
      shadow_tail_set && entering[0] && shadow_tail[SQ_W-1:0] == SQ_W'(SQ - 1) &&
      tracked_count != 0);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) tracked_count == SQ);

  c_squash_none :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_msquash_valid && !pn_mflush && shadow_tail_set && squash_count == '0 &&
      tracked_count != 0);

  c_squash_all :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_msquash_valid && !pn_mflush && shadow_tail_set && squash_count == tag_t'(SQ));

  c_squash_and_issue :
  cover property (@(posedge clk) disable iff (!rst_n) (issued & squashed) != '0);

  c_enter_over_issue :
  cover property (@(posedge clk) disable iff (!rst_n) (entering & issued) != '0);

  c_flush_and_squash :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_mflush && pn_msquash_valid && tracked_count != 0);

endmodule

bind pn_mtrk pn_mtrk_chk #(
    .SLOTS (SLOTS),
    .SSIT_W(SSIT_W),
    .SSID_W(SSID_W),
    .SQ_W  (SQ_W),
    .VQ_W  (VQ_W)
) u_pn_mtrk_chk (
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
    .pn_mtrk_tag_d1       (pn_mtrk_tag_d1),
    .pn_mtrk_tracked_q    (pn_mtrk_tracked_q),
    .pn_mtrk_wrap_q       (pn_mtrk_wrap_q),
    .pn_mtrk_set_q        (pn_mtrk_set_q),
    .pn_mtrk_ssid_q       (pn_mtrk_ssid_q),
    .pn_mtrk_tail_q       (pn_mtrk_tail_q),
    .pn_mtrk_tail_le_q    (pn_mtrk_tail_le_q),
    .pn_mtrk_issue_hit    (pn_mtrk_issue_hit),
    .pn_mtrk_drop         (pn_mtrk_drop)
);
