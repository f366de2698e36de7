module pn_sum_chk #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4
) (
    clk,
    rst_n,
    pn_wgt_w_p1,
    pn_req_valid_p1,
    pn_req_svalid_p1,
    pn_rcv_kill_p1,
    pn_rcv_restore_p1,
    pn_rcv_flush_load_p1,
    pn_trk_ckpt_p1,
    pn_trn_r_next,
    pn_trn_g_next,
    pn_csr_enable,
    pn_sum_live_p1,
    pn_sum_dir_p1,
    pn_sum_y_p1,
    pn_sum_hist_p1,
    pn_sum_alt_p1,
    pn_sum_sel_p1,
    pn_sum_sr_q,
    pn_sum_hist_q
);

  `include "pn_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [2*ROWW_W-1:0] pn_wgt_w_p1;
  input logic pn_req_valid_p1;
  input logic [1:0] pn_req_svalid_p1;
  input logic pn_rcv_kill_p1;
  input logic pn_rcv_restore_p1;
  input logic pn_rcv_flush_load_p1;
  input logic [CKPT_W-1:0] pn_trk_ckpt_p1;
  input logic [SR_W-1:0] pn_trn_r_next;
  input logic [H-1:0] pn_trn_g_next;
  input logic pn_csr_enable;
  input logic [1:0] pn_sum_live_p1;
  input logic [1:0] pn_sum_dir_p1;
  input logic [2*SUM_W-1:0] pn_sum_y_p1;
  input logic [H-1:0] pn_sum_hist_p1;
  input logic [2*CKPT_W-1:0] pn_sum_alt_p1;
  input logic [2*CKPT_W-1:0] pn_sum_sel_p1;
  input logic [SR_W-1:0] pn_sum_sr_q;
  input logic [H-1:0] pn_sum_hist_q;

  // Low bit of each element
  function automatic logic [SR_W-1:0] element_lsbs();
    logic [SR_W-1:0] mask = '0;
    for (int k = 0; k < H; k++) mask[k*SUM_W] = 1'b1;
    return mask;
  endfunction

  localparam logic [SR_W-1:0] LSBS = element_lsbs();

  // SLICES
  wire [CKPT_W-1:0] state_q = {pn_sum_hist_q, pn_sum_sr_q};
  wire [CKPT_W-1:0] base = pn_rcv_restore_p1 ? pn_trk_ckpt_p1 : state_q;
  wire [CKPT_W-1:0] sel_0 = pn_sum_sel_p1[0+:CKPT_W];
  wire [CKPT_W-1:0] sel_1 = pn_sum_sel_p1[CKPT_W+:CKPT_W];
  wire [CKPT_W-1:0] alt_0 = pn_sum_alt_p1[0+:CKPT_W];
  wire [CKPT_W-1:0] alt_1 = pn_sum_alt_p1[CKPT_W+:CKPT_W];
  wire signed [SUM_W-1:0] y_0 = pn_sum_y_p1[0+:SUM_W];
  wire signed [SUM_W-1:0] y_1 = pn_sum_y_p1[SUM_W+:SUM_W];
  wire signed [SUM_W-1:0] base_top = base[(H-1)*SUM_W+:SUM_W];
  wire signed [WGT_W-1:0] bias_0 = pn_wgt_w_p1[0+:WGT_W];
  wire settled = !pn_rcv_flush_load_p1 && !pn_rcv_kill_p1;
  wire slot_0 = pn_req_valid_p1 && pn_req_svalid_p1[0];
  wire slot_1 = pn_req_valid_p1 && pn_req_svalid_p1[1];

  // RESET
  a_reset_state :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> state_q == '0);

  // INPUTS
  a_svalid_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_req_valid_p1 && pn_req_svalid_p1[1] |-> pn_req_svalid_p1[0]);

  // SLOT RESULTS
  // Weights are read only for valid slots, so each datapath check waits for
  // its slot.
  a_live_needs_block :
  assert property (@(posedge clk) disable iff (!rst_n) !pn_req_valid_p1 |-> pn_sum_live_p1 == 2'b00);

  a_live_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_sum_live_p1[0] == (pn_req_valid_p1 && pn_req_svalid_p1[0]));

  a_slot_1_after_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_sum_live_p1[1] |-> pn_sum_live_p1[0] && !pn_sum_dir_p1[0]);

  a_slot_1_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_req_valid_p1 && pn_req_svalid_p1[1] && !pn_sum_dir_p1[0] |-> pn_sum_live_p1[1]);

  a_dir_sign_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_0 |-> pn_sum_dir_p1[0] == (pn_csr_enable && !y_0[SUM_W-1]));

  a_dir_sign_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_1 |-> pn_sum_dir_p1[1] == (pn_csr_enable && !y_1[SUM_W-1]));

  a_y_0 :
  assert property (@(posedge clk) disable iff (!rst_n) slot_0 |-> y_0 == base_top + SUM_W'(bias_0));

  a_hist_before :
  assert property (@(posedge clk) disable iff (!rst_n) pn_sum_hist_p1 == base[CKPT_W-1:SR_W]);

  // CHECKPOINTS
  // Taken and not-taken sums differ by 2w + 1, which is odd, so every element
  // differs in bit 0.
  a_alt_sel_0 :
  assert property (@(posedge clk) disable iff (!rst_n) slot_0 |->
      ((alt_0[SR_W-1:0] ^ sel_0[SR_W-1:0]) & LSBS) == LSBS &&
      alt_0[CKPT_W-1:SR_W] == (sel_0[CKPT_W-1:SR_W] ^ H'(1)));

  a_alt_sel_1 :
  assert property (@(posedge clk) disable iff (!rst_n) slot_1 |->
      ((alt_1[SR_W-1:0] ^ sel_1[SR_W-1:0]) & LSBS) == LSBS &&
      alt_1[CKPT_W-1:SR_W] == (sel_1[CKPT_W-1:SR_W] ^ H'(1)));

  a_sel_hist_0 :
  assert property (@(posedge clk) disable iff (!rst_n) slot_0 |->
      sel_0[CKPT_W-1:SR_W] == {pn_sum_hist_p1[H-2:0], pn_sum_dir_p1[0]});

  a_sel_hist_1 :
  assert property (@(posedge clk) disable iff (!rst_n) slot_1 |->
      sel_1[CKPT_W-1:SR_W] == {pn_sum_hist_p1[H-3:0], 1'b0, pn_sum_dir_p1[1]});

  // STATE UPDATE
  a_flush_load :
  assert property (@(posedge clk) disable iff (!rst_n) pn_rcv_flush_load_p1 |=> state_q == $past(
      {pn_trn_g_next, pn_trn_r_next}
  ));

  a_kill_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_rcv_kill_p1 && !pn_rcv_flush_load_p1 |=> $stable(
      state_q
  ));

  a_restore_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && pn_rcv_restore_p1 && pn_sum_live_p1 == 2'b00 |=> state_q == $past(
      pn_trk_ckpt_p1
  ));

  a_hold_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && !pn_rcv_restore_p1 && pn_sum_live_p1 == 2'b00 |=> $stable(
      state_q
  ));

  a_after_slot_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && pn_sum_live_p1 == 2'b01 |=> state_q == $past(
      sel_0
  ));

  a_after_slot_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && pn_sum_live_p1[1] |=> state_q == $past(
      sel_1
  ));

  // RECURRENCE
  // Recomputed from the block's base
  function automatic logic [CKPT_W-1:0] advance(input logic [CKPT_W-1:0] state,
                                                input logic [ROWW_W-1:0] row, input logic dir);
    logic [SR_W-1:0] sr;
    logic [WGT_W-1:0] weight;
    logic [SUM_W-1:0] prior;
    for (int k = 1; k <= H; k++) begin
      weight = row[(H+1-k)*WGT_W+:WGT_W];
      if (!dir) weight = ~weight;
      prior = (k == 1) ? '0 : state[(k-2)*SUM_W+:SUM_W];
      sr[(k-1)*SUM_W+:SUM_W] = prior + {{(SUM_W - WGT_W) {weight[WGT_W-1]}}, weight};
    end
    return {state[CKPT_W-2:SR_W], dir, sr};
  endfunction

  wire [ROWW_W-1:0] row_0 = pn_wgt_w_p1[0+:ROWW_W];
  wire [ROWW_W-1:0] row_1 = pn_wgt_w_p1[ROWW_W+:ROWW_W];
  wire [CKPT_W-1:0] base_1 = advance(base, row_0, 1'b0);
  wire signed [WGT_W-1:0] bias_1 = row_1[0+:WGT_W];
  wire [CKPT_W-1:0] next_0 = advance(base, row_0, pn_sum_dir_p1[0]);
  wire [CKPT_W-1:0] next_1 = advance(base_1, row_1, pn_sum_dir_p1[1]);

  a_candidate_0 :
  assert property (@(posedge clk) disable iff (!rst_n) slot_0 |->
      sel_0 == next_0 && alt_0 == advance(base, row_0, !pn_sum_dir_p1[0]));

  a_y_1 :
  assert property (@(posedge clk) disable iff (!rst_n) pn_sum_live_p1[1] |->
      y_1 == base_1[(H-1)*SUM_W+:SUM_W] + SUM_W'(bias_1));

  a_candidate_1 :
  assert property (@(posedge clk) disable iff (!rst_n) pn_sum_live_p1[1] |->
      sel_1 == next_1 && alt_1 == advance(base_1, row_1, !pn_sum_dir_p1[1]));

  a_restore_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && pn_rcv_restore_p1 && pn_sum_live_p1 != 2'b00 |=> state_q == $past(
      pn_sum_live_p1[1] ? next_1 : next_0
  ));

endmodule

bind pn_sum pn_sum_chk #(
    .H     (H),
    .LOG2N (LOG2N),
    .RING_W(RING_W),
    .UQ_W  (UQ_W)
) u_pn_sum_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pn_wgt_w_p1         (pn_wgt_w_p1),
    .pn_req_valid_p1     (pn_req_valid_p1),
    .pn_req_svalid_p1    (pn_req_svalid_p1),
    .pn_rcv_kill_p1      (pn_rcv_kill_p1),
    .pn_rcv_restore_p1   (pn_rcv_restore_p1),
    .pn_rcv_flush_load_p1(pn_rcv_flush_load_p1),
    .pn_trk_ckpt_p1      (pn_trk_ckpt_p1),
    .pn_trn_r_next       (pn_trn_r_next),
    .pn_trn_g_next       (pn_trn_g_next),
    .pn_csr_enable       (pn_csr_enable),
    .pn_sum_live_p1      (pn_sum_live_p1),
    .pn_sum_dir_p1       (pn_sum_dir_p1),
    .pn_sum_y_p1         (pn_sum_y_p1),
    .pn_sum_hist_p1      (pn_sum_hist_p1),
    .pn_sum_alt_p1       (pn_sum_alt_p1),
    .pn_sum_sel_p1       (pn_sum_sel_p1),
    .pn_sum_sr_q         (pn_sum_sr_q),
    .pn_sum_hist_q       (pn_sum_hist_q)
);
