// Weight store of single-port sub-banks, with one training lane a bank.

module pn_wgt #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4,
    parameter integer LANE_W = 3
) (
    clk,
    rst_n,
    pn_req_rvalid_p0,
    pn_req_row_p0,
    pn_wgt_w_p1,
    pn_wgt_sweep,
    pn_wgt_sweep_next,
    pn_trn_op_valid_q,
    pn_trn_op_row_q,
    pn_trn_op_inc_q,
    pn_trn_op_entry_q,
    pn_wgt_op_take,
    pn_wgt_wait_q,
    pn_wgt_take_now,
    pn_wgt_take_slot,
    pn_wgt_arrive
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also sizes the other units.
  `include "pn_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LANE = 1 << LANE_W;

  input wire clk;
  input wire rst_n;

  // PREDICTION READS
  input wire [SLOTS-1:0] pn_req_rvalid_p0;
  input wire [SLOTS*LOG2N-1:0] pn_req_row_p0;
  output wire [SLOTS*ROWW_W-1:0] pn_wgt_w_p1;
  output wire pn_wgt_sweep;
  output wire pn_wgt_sweep_next;

  // OP STAGES
  input wire [SLOTS*BANKS-1:0] pn_trn_op_valid_q;
  input wire [SLOTS*BANKS*LOG2N-1:0] pn_trn_op_row_q;
  input wire [SLOTS*BANKS-1:0] pn_trn_op_inc_q;
  input wire [SLOTS*BANKS*UQ_W-1:0] pn_trn_op_entry_q;
  output wire [SLOTS*BANKS-1:0] pn_wgt_op_take;
  output wire [BANKS*UQ-1:0] pn_wgt_wait_q;

  // TAKE AND ARRIVAL REPORT
  output wire [SLOTS*BANKS-1:0] pn_wgt_take_now;
  output wire [SLOTS*BANKS*LANE_W-1:0] pn_wgt_take_slot;
  output wire [BANKS*LANE-1:0] pn_wgt_arrive;

  // CLEAR SWEEP
  // The sweep starts at reset and clears one row of every sub-bank a cycle.
  reg pn_wgt_sweep_q;
  reg [SUBROW_W-1:0] pn_wgt_sweep_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_wgt_sweep_q     <= 1'b1;
      pn_wgt_sweep_row_q <= {SUBROW_W{1'b0}};
    end else if (pn_wgt_sweep_q) begin
      pn_wgt_sweep_row_q <= pn_wgt_sweep_row_q + 1'b1;
      if (&pn_wgt_sweep_row_q) pn_wgt_sweep_q <= 1'b0;
    end
  end

  assign pn_wgt_sweep = pn_wgt_sweep_q;
  assign pn_wgt_sweep_next = pn_wgt_sweep_q & ~(&pn_wgt_sweep_row_q);

  // BANKS
  genvar j;
  genvar s;

  generate
    for (j = 0; j < BANKS; j = j + 1) begin : g_bank
      wire [SUBBANKS-1:0] pn_wgt_ram_ce_p0;
      wire [SUBBANKS-1:0] pn_wgt_ram_we_p0;
      wire [SUBBANKS*SUBROW_W-1:0] pn_wgt_ram_addr_p0;
      wire [SUBBANKS*WGT_W-1:0] pn_wgt_ram_wdata_p0;
      wire [SUBBANKS*WGT_W-1:0] pn_wgt_ram_rdata_p1;
      wire [SLOTS*WGT_W-1:0] pn_wgt_weight_p1;

      pn_wgt_lane #(
          .H     (H),
          .LOG2N (LOG2N),
          .RING_W(RING_W),
          .UQ_W  (UQ_W),
          .LANE_W(LANE_W)
      ) u_lane (
          .clk                (clk),
          .rst_n              (rst_n),
          .pn_wgt_sweep_q     (pn_wgt_sweep_q),
          .pn_wgt_sweep_row_q (pn_wgt_sweep_row_q),
          .pn_req_rvalid_p0   (pn_req_rvalid_p0),
          .pn_req_row_p0      (pn_req_row_p0),
          .pn_wgt_weight_p1   (pn_wgt_weight_p1),
          .pn_trn_op_valid_q  (pn_trn_op_valid_q[SLOTS*j+:SLOTS]),
          .pn_trn_op_row_q    (pn_trn_op_row_q[SLOTS*j*LOG2N+:SLOTS*LOG2N]),
          .pn_trn_op_inc_q    (pn_trn_op_inc_q[SLOTS*j+:SLOTS]),
          .pn_trn_op_entry_q  (pn_trn_op_entry_q[SLOTS*j*UQ_W+:SLOTS*UQ_W]),
          .pn_wgt_op_take     (pn_wgt_op_take[SLOTS*j+:SLOTS]),
          .pn_wgt_wait_q      (pn_wgt_wait_q[j*UQ+:UQ]),
          .pn_wgt_take_now    (pn_wgt_take_now[SLOTS*j+:SLOTS]),
          .pn_wgt_take_slot   (pn_wgt_take_slot[SLOTS*j*LANE_W+:SLOTS*LANE_W]),
          .pn_wgt_arrive      (pn_wgt_arrive[j*LANE+:LANE]),
          .pn_wgt_ram_ce_p0   (pn_wgt_ram_ce_p0),
          .pn_wgt_ram_we_p0   (pn_wgt_ram_we_p0),
          .pn_wgt_ram_addr_p0 (pn_wgt_ram_addr_p0),
          .pn_wgt_ram_wdata_p0(pn_wgt_ram_wdata_p0),
          .pn_wgt_ram_rdata_p1(pn_wgt_ram_rdata_p1)
      );

      // sub-banks
      for (s = 0; s < SUBBANKS; s = s + 1) begin : g_sub
        pn_ram_sp #(
            .ADDR_W(SUBROW_W),
            .DATA_W(WGT_W)
        ) u_ram (
            .clk         (clk),
            .pn_ram_ce   (pn_wgt_ram_ce_p0[s]),
            .pn_ram_we   (pn_wgt_ram_we_p0[s]),
            .pn_ram_addr (pn_wgt_ram_addr_p0[s*SUBROW_W+:SUBROW_W]),
            .pn_ram_wdata(pn_wgt_ram_wdata_p0[s*WGT_W+:WGT_W]),
            .pn_ram_rdata(pn_wgt_ram_rdata_p1[s*WGT_W+:WGT_W])
        );
      end

      // weights of both reads
      assign pn_wgt_w_p1[j*WGT_W+:WGT_W]        = pn_wgt_weight_p1[0+:WGT_W];
      assign pn_wgt_w_p1[ROWW_W+j*WGT_W+:WGT_W] = pn_wgt_weight_p1[WGT_W+:WGT_W];
    end
  endgenerate

endmodule
