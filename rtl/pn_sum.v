// Partial sums, history and the two-slot prediction of one block.

module pn_sum #(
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

  // Shared sizes, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "pn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [SLOTS*ROWW_W-1:0] pn_wgt_w_p1;
  input wire pn_req_valid_p1;
  input wire [SLOTS-1:0] pn_req_svalid_p1;
  input wire pn_rcv_kill_p1;
  input wire pn_rcv_restore_p1;
  input wire pn_rcv_flush_load_p1;
  input wire [CKPT_W-1:0] pn_trk_ckpt_p1;
  input wire [SR_W-1:0] pn_trn_r_next;
  input wire [H-1:0] pn_trn_g_next;
  input wire pn_csr_enable;
  output wire [SLOTS-1:0] pn_sum_live_p1;
  output wire [SLOTS-1:0] pn_sum_dir_p1;
  output wire [SLOTS*SUM_W-1:0] pn_sum_y_p1;
  output wire [H-1:0] pn_sum_hist_p1;
  output wire [SLOTS*CKPT_W-1:0] pn_sum_alt_p1;
  output wire [SLOTS*CKPT_W-1:0] pn_sum_sel_p1;
  output reg [SR_W-1:0] pn_sum_sr_q;
  output reg [H-1:0] pn_sum_hist_q;

  localparam integer EXT_W = SUM_W - WGT_W;

  // Three-term carry-save add
  function [SUM_W-1:0] add3;
    input [SUM_W-1:0] first;
    input [SUM_W-1:0] second;
    input [SUM_W-1:0] third;
    reg [SUM_W-1:0] partial;
    reg [SUM_W-2:0] carry;
    begin
      partial = first ^ second ^ third;
      carry   = (first[SUM_W-2:0] & second[SUM_W-2:0]) | (first[SUM_W-2:0] & third[SUM_W-2:0]) |
          (second[SUM_W-2:0] & third[SUM_W-2:0]);
      add3 = partial + {carry, 1'b0};
    end
  endfunction

  // BASE STATE
  wire [SR_W-1:0] pn_sum_sr_base_p1;
  wire [H-1:0] pn_sum_hist_base_p1;

  assign pn_sum_sr_base_p1   = pn_rcv_restore_p1 ? pn_trk_ckpt_p1[SR_W-1:0] : pn_sum_sr_q;
  assign pn_sum_hist_base_p1 = pn_rcv_restore_p1 ? pn_trk_ckpt_p1[CKPT_W-1:SR_W] : pn_sum_hist_q;

  // WEIGHTS
  wire [ROWW_W-1:0] pn_sum_weights_a_p1;
  wire [ROWW_W-1:0] pn_sum_weights_b_p1;

  assign pn_sum_weights_a_p1 = pn_wgt_w_p1[0+:ROWW_W];
  assign pn_sum_weights_b_p1 = pn_wgt_w_p1[ROWW_W+:ROWW_W];

  // Sign extension, bank j at [j*SUM_W]
  wire [BANKS*SUM_W-1:0] pn_sum_plus_a_p1;
  wire [BANKS*SUM_W-1:0] pn_sum_plus_b_p1;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_ext
      wire [WGT_W-1:0] pn_sum_weight_a_p1 = pn_sum_weights_a_p1[bank*WGT_W+:WGT_W];
      wire [WGT_W-1:0] pn_sum_weight_b_p1 = pn_sum_weights_b_p1[bank*WGT_W+:WGT_W];

      assign pn_sum_plus_a_p1[bank*SUM_W+:SUM_W] = {
        {EXT_W{pn_sum_weight_a_p1[WGT_W-1]}}, pn_sum_weight_a_p1
      };
      assign pn_sum_plus_b_p1[bank*SUM_W+:SUM_W] = {
        {EXT_W{pn_sum_weight_b_p1[WGT_W-1]}}, pn_sum_weight_b_p1
      };
    end
  endgenerate

  // OUTPUTS AND DIRECTIONS
  wire [SUM_W-1:0] pn_sum_y_a_p1;
  wire [SUM_W-1:0] pn_sum_y_b_p1;
  wire pn_sum_dir_a_p1;
  wire pn_sum_dir_b_p1;

  assign pn_sum_y_a_p1 = pn_sum_sr_base_p1[(H-1)*SUM_W+:SUM_W] + pn_sum_plus_a_p1[0+:SUM_W];
  assign pn_sum_y_b_p1 = add3(
      pn_sum_sr_base_p1[(H-2)*SUM_W+:SUM_W],
      ~pn_sum_plus_a_p1[SUM_W+:SUM_W],
      pn_sum_plus_b_p1[0+:SUM_W]
  );
  assign pn_sum_dir_a_p1 = pn_csr_enable & ~pn_sum_y_a_p1[SUM_W-1];
  assign pn_sum_dir_b_p1 = pn_csr_enable & ~pn_sum_y_b_p1[SUM_W-1];

  // CANDIDATES
  // Element k of each vector is SR'[k]. Slot B starts from the state after
  // slot A not taken, because it is live only then.
  wire [SR_W-1:0] pn_sum_taken_a_p1;
  wire [SR_W-1:0] pn_sum_not_taken_a_p1;
  wire [SR_W-1:0] pn_sum_taken_b_p1;
  wire [SR_W-1:0] pn_sum_not_taken_b_p1;

  genvar k;
  generate
    for (k = 1; k <= H; k = k + 1) begin : g_cand
      localparam integer BANK_K = H + 1 - k;

      if (k == 1) begin : g_first
        assign pn_sum_taken_a_p1[0+:SUM_W]     = pn_sum_plus_a_p1[BANK_K*SUM_W+:SUM_W];
        assign pn_sum_not_taken_a_p1[0+:SUM_W] = ~pn_sum_plus_a_p1[BANK_K*SUM_W+:SUM_W];
        assign pn_sum_taken_b_p1[0+:SUM_W]     = pn_sum_plus_b_p1[BANK_K*SUM_W+:SUM_W];
        assign pn_sum_not_taken_b_p1[0+:SUM_W] = ~pn_sum_plus_b_p1[BANK_K*SUM_W+:SUM_W];
      end else if (k == 2) begin : g_second
        assign pn_sum_taken_a_p1[SUM_W+:SUM_W] = pn_sum_sr_base_p1[0+:SUM_W] +
            pn_sum_plus_a_p1[BANK_K*SUM_W+:SUM_W];
        assign pn_sum_not_taken_a_p1[SUM_W+:SUM_W] = pn_sum_sr_base_p1[0+:SUM_W] +
            ~pn_sum_plus_a_p1[BANK_K*SUM_W+:SUM_W];
        assign pn_sum_taken_b_p1[SUM_W+:SUM_W]     = ~pn_sum_plus_a_p1[(BANK_K+1)*SUM_W+:SUM_W] +
            pn_sum_plus_b_p1[BANK_K*SUM_W+:SUM_W];
        assign pn_sum_not_taken_b_p1[SUM_W+:SUM_W] = ~pn_sum_plus_a_p1[(BANK_K+1)*SUM_W+:SUM_W] +
            ~pn_sum_plus_b_p1[BANK_K*SUM_W+:SUM_W];
      end else begin : g_rest
        wire [SUM_W-1:0] pn_sum_prior_a_p1 = pn_sum_sr_base_p1[(k-2)*SUM_W+:SUM_W];
        wire [SUM_W-1:0] pn_sum_prior_b_p1 = pn_sum_sr_base_p1[(k-3)*SUM_W+:SUM_W];

        assign pn_sum_taken_a_p1[(k-1)*SUM_W+:SUM_W] = pn_sum_prior_a_p1 + pn_sum_plus_a_p1[BANK_K*SUM_W+:SUM_W];
        assign pn_sum_not_taken_a_p1[(k-1)*SUM_W+:SUM_W] = pn_sum_prior_a_p1 + ~pn_sum_plus_a_p1[BANK_K*SUM_W+:SUM_W];
        assign pn_sum_taken_b_p1[(k-1)*SUM_W+:SUM_W] = add3(
            pn_sum_prior_b_p1,
            ~pn_sum_plus_a_p1[(BANK_K+1)*SUM_W+:SUM_W],
            pn_sum_plus_b_p1[BANK_K*SUM_W+:SUM_W]
        );
        assign pn_sum_not_taken_b_p1[(k-1)*SUM_W+:SUM_W] = add3(
            pn_sum_prior_b_p1,
            ~pn_sum_plus_a_p1[(BANK_K+1)*SUM_W+:SUM_W],
            ~pn_sum_plus_b_p1[BANK_K*SUM_W+:SUM_W]
        );
      end
    end
  endgenerate

  // CHECKPOINTS
  wire [H-1:0] pn_sum_hist_a_kept_p1;
  wire [H-1:0] pn_sum_hist_a_flip_p1;
  wire [H-1:0] pn_sum_hist_b_kept_p1;
  wire [H-1:0] pn_sum_hist_b_flip_p1;
  wire [CKPT_W-1:0] pn_sum_sel_a_p1;
  wire [CKPT_W-1:0] pn_sum_sel_b_p1;

  assign pn_sum_hist_a_kept_p1 = {pn_sum_hist_base_p1[H-2:0], pn_sum_dir_a_p1};
  assign pn_sum_hist_a_flip_p1 = {pn_sum_hist_base_p1[H-2:0], ~pn_sum_dir_a_p1};
  assign pn_sum_hist_b_kept_p1 = {pn_sum_hist_base_p1[H-3:0], 1'b0, pn_sum_dir_b_p1};
  assign pn_sum_hist_b_flip_p1 = {pn_sum_hist_base_p1[H-3:0], 1'b0, ~pn_sum_dir_b_p1};

  assign pn_sum_sel_a_p1 = {
    pn_sum_hist_a_kept_p1, pn_sum_dir_a_p1 ? pn_sum_taken_a_p1 : pn_sum_not_taken_a_p1
  };
  assign pn_sum_sel_b_p1 = {
    pn_sum_hist_b_kept_p1, pn_sum_dir_b_p1 ? pn_sum_taken_b_p1 : pn_sum_not_taken_b_p1
  };

  assign pn_sum_sel_p1 = {pn_sum_sel_b_p1, pn_sum_sel_a_p1};
  assign pn_sum_alt_p1 = {
    pn_sum_hist_b_flip_p1,
    pn_sum_dir_b_p1 ? pn_sum_not_taken_b_p1 : pn_sum_taken_b_p1,
    pn_sum_hist_a_flip_p1,
    pn_sum_dir_a_p1 ? pn_sum_not_taken_a_p1 : pn_sum_taken_a_p1
  };

  // SLOT RESULTS
  assign pn_sum_live_p1 = {
    pn_req_valid_p1 & pn_req_svalid_p1[1] & ~pn_sum_dir_a_p1, pn_req_valid_p1 & pn_req_svalid_p1[0]
  };
  assign pn_sum_dir_p1 = {pn_sum_dir_b_p1, pn_sum_dir_a_p1};
  assign pn_sum_y_p1 = {pn_sum_y_b_p1, pn_sum_y_a_p1};
  assign pn_sum_hist_p1 = pn_sum_hist_base_p1;

  // STATE UPDATE
  reg [SR_W-1:0] pn_sum_sr_next;
  reg [H-1:0] pn_sum_hist_next;

  always @(*) begin
    if (pn_rcv_flush_load_p1) begin
      pn_sum_sr_next   = pn_trn_r_next;
      pn_sum_hist_next = pn_trn_g_next;
    end else if (pn_rcv_kill_p1) begin
      pn_sum_sr_next   = pn_sum_sr_q;
      pn_sum_hist_next = pn_sum_hist_q;
    end else if (pn_sum_live_p1[1]) begin
      {pn_sum_hist_next, pn_sum_sr_next} = pn_sum_sel_b_p1;
    end else if (pn_sum_live_p1[0]) begin
      {pn_sum_hist_next, pn_sum_sr_next} = pn_sum_sel_a_p1;
    end else begin
      pn_sum_sr_next   = pn_sum_sr_base_p1;
      pn_sum_hist_next = pn_sum_hist_base_p1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_sum_sr_q   <= {SR_W{1'b0}};
      pn_sum_hist_q <= {H{1'b0}};
    end else begin
      pn_sum_sr_q   <= pn_sum_sr_next;
      pn_sum_hist_q <= pn_sum_hist_next;
    end
  end

endmodule
