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

  // The shared include declares sizes that only some units use.
  /* verilator lint_off UNUSEDPARAM */
  `include "pn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [2*ROWW_W-1:0] pn_wgt_w_p1;
  input wire pn_req_valid_p1;
  input wire [1:0] pn_req_svalid_p1;
  input wire pn_rcv_kill_p1;
  input wire pn_rcv_restore_p1;
  input wire pn_rcv_flush_load_p1;
  input wire [CKPT_W-1:0] pn_trk_ckpt_p1;
  input wire [SR_W-1:0] pn_trn_r_next;
  input wire [H-1:0] pn_trn_g_next;
  input wire pn_csr_enable;
  output wire [1:0] pn_sum_live_p1;
  output wire [1:0] pn_sum_dir_p1;
  output wire [2*SUM_W-1:0] pn_sum_y_p1;
  output wire [H-1:0] pn_sum_hist_p1;
  output wire [2*CKPT_W-1:0] pn_sum_alt_p1;
  output wire [2*CKPT_W-1:0] pn_sum_sel_p1;
  output reg [SR_W-1:0] pn_sum_sr_q;
  output reg [H-1:0] pn_sum_hist_q;

  localparam integer EXT_W = SUM_W - WGT_W;

  // Carry-save reduction then a single carry-propagate adder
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
  wire [SR_W-1:0] sr_base;
  wire [H-1:0] hist_base;

  assign sr_base   = pn_rcv_restore_p1 ? pn_trk_ckpt_p1[SR_W-1:0] : pn_sum_sr_q;
  assign hist_base = pn_rcv_restore_p1 ? pn_trk_ckpt_p1[CKPT_W-1:SR_W] : pn_sum_hist_q;

  // WEIGHTS
  wire [ROWW_W-1:0] weights_a;
  wire [ROWW_W-1:0] weights_b;

  assign weights_a = pn_wgt_w_p1[0+:ROWW_W];
  assign weights_b = pn_wgt_w_p1[ROWW_W+:ROWW_W];

  // Sign-extended weights, bank j at [j*SUM_W]
  wire [BANKS*SUM_W-1:0] plus_a;
  wire [BANKS*SUM_W-1:0] plus_b;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_ext
      wire [WGT_W-1:0] weight_a = weights_a[bank*WGT_W+:WGT_W];
      wire [WGT_W-1:0] weight_b = weights_b[bank*WGT_W+:WGT_W];

      assign plus_a[bank*SUM_W+:SUM_W] = {{EXT_W{weight_a[WGT_W-1]}}, weight_a};
      assign plus_b[bank*SUM_W+:SUM_W] = {{EXT_W{weight_b[WGT_W-1]}}, weight_b};
    end
  endgenerate

  // OUTPUTS Y AND D
  wire [SUM_W-1:0] y_a;
  wire [SUM_W-1:0] y_b;
  wire dir_a;
  wire dir_b;

  assign y_a   = sr_base[(H-1)*SUM_W+:SUM_W] + plus_a[0+:SUM_W];
  assign y_b   = add3(sr_base[(H-2)*SUM_W+:SUM_W], ~plus_a[SUM_W+:SUM_W], plus_b[0+:SUM_W]);
  assign dir_a = pn_csr_enable & ~y_a[SUM_W-1];
  assign dir_b = pn_csr_enable & ~y_b[SUM_W-1];

  // CANDIDATES
  // Element k of each vector is SR'[k], and slot B starts from slot A not taken.
  wire [SR_W-1:0] taken_a;
  wire [SR_W-1:0] not_taken_a;
  wire [SR_W-1:0] taken_b;
  wire [SR_W-1:0] not_taken_b;

  genvar k;
  generate
    for (k = 1; k <= H; k = k + 1) begin : g_cand
      localparam integer BANK_K = H + 1 - k;

      if (k == 1) begin : g_first
        assign taken_a[0+:SUM_W]     = plus_a[BANK_K*SUM_W+:SUM_W];
        assign not_taken_a[0+:SUM_W] = ~plus_a[BANK_K*SUM_W+:SUM_W];
        assign taken_b[0+:SUM_W]     = plus_b[BANK_K*SUM_W+:SUM_W];
        assign not_taken_b[0+:SUM_W] = ~plus_b[BANK_K*SUM_W+:SUM_W];
      end else if (k == 2) begin : g_second
        assign taken_a[SUM_W+:SUM_W] = sr_base[0+:SUM_W] + plus_a[BANK_K*SUM_W+:SUM_W];
        assign not_taken_a[SUM_W+:SUM_W] = sr_base[0+:SUM_W] + ~plus_a[BANK_K*SUM_W+:SUM_W];
        assign taken_b[SUM_W+:SUM_W]     = ~plus_a[(BANK_K+1)*SUM_W+:SUM_W] +
            plus_b[BANK_K*SUM_W+:SUM_W];
        assign not_taken_b[SUM_W+:SUM_W] = ~plus_a[(BANK_K+1)*SUM_W+:SUM_W] +
            ~plus_b[BANK_K*SUM_W+:SUM_W];
      end else begin : g_rest
        wire [SUM_W-1:0] prior_a = sr_base[(k-2)*SUM_W+:SUM_W];
        wire [SUM_W-1:0] prior_b = sr_base[(k-3)*SUM_W+:SUM_W];

        assign taken_a[(k-1)*SUM_W+:SUM_W] = prior_a + plus_a[BANK_K*SUM_W+:SUM_W];
        assign not_taken_a[(k-1)*SUM_W+:SUM_W] = prior_a + ~plus_a[BANK_K*SUM_W+:SUM_W];
        assign taken_b[(k-1)*SUM_W+:SUM_W] = add3(
            prior_b, ~plus_a[(BANK_K+1)*SUM_W+:SUM_W], plus_b[BANK_K*SUM_W+:SUM_W]
        );
        assign not_taken_b[(k-1)*SUM_W+:SUM_W] = add3(
            prior_b, ~plus_a[(BANK_K+1)*SUM_W+:SUM_W], ~plus_b[BANK_K*SUM_W+:SUM_W]
        );
      end
    end
  endgenerate

  // CHECKPOINTS
  wire [H-1:0] hist_a_kept;
  wire [H-1:0] hist_a_flip;
  wire [H-1:0] hist_b_kept;
  wire [H-1:0] hist_b_flip;
  wire [CKPT_W-1:0] sel_a;
  wire [CKPT_W-1:0] sel_b;

  assign hist_a_kept = {hist_base[H-2:0], dir_a};
  assign hist_a_flip = {hist_base[H-2:0], ~dir_a};
  assign hist_b_kept = {hist_base[H-3:0], 1'b0, dir_b};
  assign hist_b_flip = {hist_base[H-3:0], 1'b0, ~dir_b};

  assign sel_a = {hist_a_kept, dir_a ? taken_a : not_taken_a};
  assign sel_b = {hist_b_kept, dir_b ? taken_b : not_taken_b};

  assign pn_sum_sel_p1 = {sel_b, sel_a};
  assign pn_sum_alt_p1 = {
    hist_b_flip, dir_b ? not_taken_b : taken_b, hist_a_flip, dir_a ? not_taken_a : taken_a
  };

  // SLOT RESULTS
  assign pn_sum_live_p1 = {
    pn_req_valid_p1 & pn_req_svalid_p1[1] & ~dir_a, pn_req_valid_p1 & pn_req_svalid_p1[0]
  };
  assign pn_sum_dir_p1 = {dir_b, dir_a};
  assign pn_sum_y_p1 = {y_b, y_a};
  assign pn_sum_hist_p1 = hist_base;

  // STATE UPDATE
  reg [SR_W-1:0] sr_next;
  reg [H-1:0] hist_next;

  always @(*) begin
    if (pn_rcv_flush_load_p1) begin
      sr_next   = pn_trn_r_next;
      hist_next = pn_trn_g_next;
    end else if (pn_rcv_kill_p1) begin
      sr_next   = pn_sum_sr_q;
      hist_next = pn_sum_hist_q;
    end else if (pn_sum_live_p1[1]) begin
      {hist_next, sr_next} = sel_b;
    end else if (pn_sum_live_p1[0]) begin
      {hist_next, sr_next} = sel_a;
    end else begin
      sr_next   = sr_base;
      hist_next = hist_base;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_sum_sr_q   <= {SR_W{1'b0}};
      pn_sum_hist_q <= {H{1'b0}};
    end else begin
      pn_sum_sr_q   <= sr_next;
      pn_sum_hist_q <= hist_next;
    end
  end

endmodule
