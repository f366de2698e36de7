// Dispatch port, SSIT indices, D1 registers and the answer registers.

module pn_mreq #(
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
    pn_msquash_valid,
    pn_mflush,
    pn_mtrk_wait_d1,
    pn_mtrk_tag_d1,
    pn_mrsp_valid_d2,
    pn_mrsp_slot_valid_d2,
    pn_mrsp_wait_d2,
    pn_mrsp_tag_d2,
    pn_mreq_rd_en_d0,
    pn_mreq_index_d0,
    pn_mreq_live_d1,
    pn_mreq_slot_valid_d1,
    pn_mreq_slot_store_d1,
    pn_mreq_slot_tag_d1,
    pn_mreq_store_d2
);

  // verilator lint_off UNUSEDPARAM
  // The shared includes also size and hash for the other units.
  `include "pn_mdp_params.vh"
  `include "pn_mdp_hash.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // DISPATCH
  input wire pn_mreq_valid_d0;
  output wire pn_mreq_ready_d0;
  input wire [SLOTS-1:0] pn_mreq_slot_valid_d0;
  input wire [SLOTS-1:0] pn_mreq_slot_store_d0;
  input wire [SLOTS*PC_W-1:0] pn_mreq_slot_pc_d0;
  input wire [SLOTS*STAG_W-1:0] pn_mreq_slot_tag_d0;

  // KILLS
  input wire pn_msquash_valid;
  input wire pn_mflush;

  // TRACKER ANSWER
  input wire [SLOTS-1:0] pn_mtrk_wait_d1;
  input wire [SLOTS*STAG_W-1:0] pn_mtrk_tag_d1;

  // RESPONSE
  output reg pn_mrsp_valid_d2;
  output reg [SLOTS-1:0] pn_mrsp_slot_valid_d2;
  output reg [SLOTS-1:0] pn_mrsp_wait_d2;
  output reg [SLOTS*STAG_W-1:0] pn_mrsp_tag_d2;

  // PIPELINE
  output wire [SLOTS-1:0] pn_mreq_rd_en_d0;
  output wire [SLOTS*SSIT_W-1:0] pn_mreq_index_d0;
  output wire pn_mreq_live_d1;
  output reg [SLOTS-1:0] pn_mreq_slot_valid_d1;
  output reg [SLOTS-1:0] pn_mreq_slot_store_d1;
  output reg [SLOTS*STAG_W-1:0] pn_mreq_slot_tag_d1;
  output reg [SLOTS-1:0] pn_mreq_store_d2;

  // READY
  // The block never refuses a group. Ready only marks the cycles out of reset.
  reg  pn_mreq_ready_q;
  wire pn_mreq_fire_d0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mreq_ready_q <= 1'b0;
    end else begin
      pn_mreq_ready_q <= 1'b1;
    end
  end

  assign pn_mreq_ready_d0 = pn_mreq_ready_q;
  assign pn_mreq_fire_d0  = pn_mreq_valid_d0 & pn_mreq_ready_q;

  // D0 INDICES AND READS
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_index
      assign pn_mreq_index_d0[slot*SSIT_W+:SSIT_W] = pn_mdp_index(
          pn_mreq_slot_pc_d0[slot*PC_W+:PC_W]
      );
    end
  endgenerate

  assign pn_mreq_rd_en_d0 = {SLOTS{pn_mreq_fire_d0}} & pn_mreq_slot_valid_d0;

  // D1
  // Slot bits are zero without a group. Tags are data and load only with one.
  reg pn_mreq_valid_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mreq_valid_d1      <= 1'b0;
      pn_mreq_slot_valid_d1 <= {SLOTS{1'b0}};
      pn_mreq_slot_store_d1 <= {SLOTS{1'b0}};
      pn_mreq_slot_tag_d1   <= {(SLOTS * STAG_W) {1'b0}};
    end else begin
      pn_mreq_valid_d1      <= pn_mreq_fire_d0;
      pn_mreq_slot_valid_d1 <= pn_mreq_rd_en_d0;
      pn_mreq_slot_store_d1 <= pn_mreq_rd_en_d0 & pn_mreq_slot_store_d0;
      if (pn_mreq_fire_d0) begin
        pn_mreq_slot_tag_d1 <= pn_mreq_slot_tag_d0;
      end
    end
  end

  assign pn_mreq_live_d1 = pn_mreq_valid_d1 & ~pn_msquash_valid & ~pn_mflush;

  // D2 ANSWER
  // Every field is forced to zero outside an answered slot, so the counters
  // and the core can take the fields as they are.
  wire [SLOTS-1:0] pn_mreq_answer_d1 = {SLOTS{pn_mreq_live_d1}} & pn_mreq_slot_valid_d1;
  wire [SLOTS-1:0] pn_mreq_wait_d1 = pn_mreq_answer_d1 & pn_mtrk_wait_d1;
  wire [SLOTS*STAG_W-1:0] pn_mreq_tag_d1;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_tag
      assign pn_mreq_tag_d1[slot*STAG_W+:STAG_W] =
          pn_mtrk_tag_d1[slot*STAG_W+:STAG_W] & {STAG_W{pn_mreq_wait_d1[slot]}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mrsp_valid_d2      <= 1'b0;
      pn_mrsp_slot_valid_d2 <= {SLOTS{1'b0}};
      pn_mrsp_wait_d2       <= {SLOTS{1'b0}};
      pn_mrsp_tag_d2        <= {(SLOTS * STAG_W) {1'b0}};
      pn_mreq_store_d2      <= {SLOTS{1'b0}};
    end else begin
      pn_mrsp_valid_d2      <= pn_mreq_live_d1;
      pn_mrsp_slot_valid_d2 <= pn_mreq_answer_d1;
      pn_mrsp_wait_d2       <= pn_mreq_wait_d1;
      pn_mrsp_tag_d2        <= pn_mreq_tag_d1;
      pn_mreq_store_d2      <= pn_mreq_answer_d1 & pn_mreq_slot_store_d1;
    end
  end

endmodule
