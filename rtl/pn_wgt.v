// Weight store: banks of single-port sub-banks with one training lane each.

module pn_wgt #(
    parameter integer H            = 31,
    parameter integer LOG2N        = 10,
    parameter integer RING_W       = 6,
    parameter integer UQ_W         = 4,
    parameter integer LANE_ENTRIES = 16
) (
    input wire clk,
    input wire rst_n,

    // PREDICTION READS
    input  wire [          1:0] pn_req_rvalid_p0,
    input  wire [  2*LOG2N-1:0] pn_req_row_p0,
    output wire [2*(H+1)*8-1:0] pn_wgt_w_p1,
    output wire                 pn_wgt_sweep,

    // TRAINING OPS
    input  wire [        2*(H+1)-1:0] pn_trn_op_valid,
    input  wire [  2*(H+1)*LOG2N-1:0] pn_trn_op_row,
    input  wire [        2*(H+1)-1:0] pn_trn_op_inc,
    input  wire [   2*(H+1)*UQ_W-1:0] pn_trn_op_entry,
    output wire [        2*(H+1)-1:0] pn_wgt_op_take,
    output wire [(H+1)*(1<<UQ_W)-1:0] pn_wgt_op_done
);

  // verilator lint_off UNUSEDPARAM
  `include "pn_params.vh"
  // verilator lint_on UNUSEDPARAM

  // CLEAR SWEEP
  reg                sweep_q;
  reg [SUBROW_W-1:0] sweep_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q     <= 1'b1;
      sweep_row_q <= {SUBROW_W{1'b0}};
    end else if (sweep_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (&sweep_row_q) sweep_q <= 1'b0;
    end
  end

  assign pn_wgt_sweep = sweep_q;

  // BANKS
  genvar j;
  genvar s;

  generate
    for (j = 0; j < BANKS; j = j + 1) begin : g_bank
      wire [         SUBBANKS-1:0] ram_ce_p0;
      wire [         SUBBANKS-1:0] ram_we_p0;
      wire [SUBBANKS*SUBROW_W-1:0] ram_addr_p0;
      wire [   SUBBANKS*WGT_W-1:0] ram_wdata_p0;
      wire [   SUBBANKS*WGT_W-1:0] ram_rdata_p1;
      wire [          2*WGT_W-1:0] weight_p1;

      pn_wgt_lane #(
          .H           (H),
          .LOG2N       (LOG2N),
          .RING_W      (RING_W),
          .UQ_W        (UQ_W),
          .LANE_ENTRIES(LANE_ENTRIES)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .sweep_q     (sweep_q),
          .sweep_row_q (sweep_row_q),
          .rvalid_p0   (pn_req_rvalid_p0),
          .row_p0      (pn_req_row_p0),
          .weight_p1   (weight_p1),
          .op_valid    (pn_trn_op_valid[2*j+:2]),
          .op_row      (pn_trn_op_row[2*j*LOG2N+:2*LOG2N]),
          .op_inc      (pn_trn_op_inc[2*j+:2]),
          .op_entry    (pn_trn_op_entry[2*j*UQ_W+:2*UQ_W]),
          .op_take     (pn_wgt_op_take[2*j+:2]),
          .op_done     (pn_wgt_op_done[j*UQ+:UQ]),
          .ram_ce_p0   (ram_ce_p0),
          .ram_we_p0   (ram_we_p0),
          .ram_addr_p0 (ram_addr_p0),
          .ram_wdata_p0(ram_wdata_p0),
          .ram_rdata_p1(ram_rdata_p1)
      );

      for (s = 0; s < SUBBANKS; s = s + 1) begin : g_sub
        pn_ram_sp #(
            .H     (H),
            .LOG2N (LOG2N),
            .RING_W(RING_W),
            .UQ_W  (UQ_W)
        ) u_ram (
            .clk  (clk),
            .ce   (ram_ce_p0[s]),
            .we   (ram_we_p0[s]),
            .addr (ram_addr_p0[s*SUBROW_W+:SUBROW_W]),
            .wdata(ram_wdata_p0[s*WGT_W+:WGT_W]),
            .rdata(ram_rdata_p1[s*WGT_W+:WGT_W])
        );
      end

      assign pn_wgt_w_p1[j*WGT_W+:WGT_W]        = weight_p1[0+:WGT_W];
      assign pn_wgt_w_p1[ROWW_W+j*WGT_W+:WGT_W] = weight_p1[WGT_W+:WGT_W];
    end
  endgenerate

endmodule
