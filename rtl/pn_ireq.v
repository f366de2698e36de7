// Request port, lookup addresses, P1 and P2 stages and the response registers.

module pn_ireq #(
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
    pn_iflush,
    pn_itab_sweep,
    pn_itrk_occ_d,
    pn_itrk_tail_q,
    pn_ircv_room,
    pn_ircv_rollback,
    pn_ircv_fold_d,
    pn_itab_hit_p1,
    pn_itab_target_p1,
    pn_itab_strong_p1,
    pn_ireq_fire_p0,
    pn_ireq_t0_index_p0,
    pn_ireq_index_p0,
    pn_ireq_tag_p0,
    pn_ireq_ind_p1,
    pn_ireq_alloc_p1,
    pn_ireq_pc_p1
);

  // verilator lint_off UNUSEDPARAM
  // The shared includes also size and hash for the other units.
  `include "pn_itp_params.vh"
  `include "pn_itp_hash.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // REQUEST
  input wire pn_ireq_valid_p0;
  output wire pn_ireq_ready_p0;
  // Bits below the fetch block are not part of the PC.
  // verilator lint_off UNUSEDSIGNAL
  input wire [ADDR_W-1:0] pn_ireq_addr_p0;
  // verilator lint_on UNUSEDSIGNAL
  input wire pn_ireq_slot_valid_p0;
  input wire [OFS_W-1:0] pn_ireq_slot_offset_p0;

  // RESPONSE
  output reg pn_irsp_valid_p2;
  output reg pn_irsp_slot_valid_p2;
  output reg pn_irsp_hit_p2;
  output reg [TGT_W-1:0] pn_irsp_target_p2;
  output reg pn_irsp_strong_p2;
  output reg [TAG_W-1:0] pn_irsp_tag_p2;

  // FROM OTHER UNITS
  input wire pn_iflush;
  input wire pn_itab_sweep;
  input wire [PTR_W-1:0] pn_itrk_occ_d;
  input wire [TAG_W-1:0] pn_itrk_tail_q;
  input wire pn_ircv_room;
  input wire pn_ircv_rollback;
  input wire [FOLD_W-1:0] pn_ircv_fold_d;
  input wire pn_itab_hit_p1;
  input wire [TGT_W-1:0] pn_itab_target_p1;
  input wire pn_itab_strong_p1;

  // PIPELINE
  output wire pn_ireq_fire_p0;
  output wire [T0_W-1:0] pn_ireq_t0_index_p0;
  output wire [NT*TAB_W-1:0] pn_ireq_index_p0;
  output wire [NT*ITAG_W-1:0] pn_ireq_tag_p0;
  output wire pn_ireq_ind_p1;
  output wire pn_ireq_alloc_p1;
  output reg [PC_W-1:0] pn_ireq_pc_p1;

  localparam [PTR_W-1:0] ROOM_ONE = {1'b0, {RING_W{1'b1}}};  // RING - 1
  localparam [PTR_W-1:0] ROOM_TWO = {1'b0, {(RING_W - 1) {1'b1}}, 1'b0};  // RING - 2

  // READY
  // The ring check is registered. Only the rollback term is formed in the
  // cycle, which gives the one input-to-output path of the request port.
  reg  pn_ireq_ready_q;
  wire pn_ireq_enter_p0;
  wire pn_ireq_ready_d;

  assign pn_ireq_ready_p0 = (pn_ireq_ready_q & ~pn_itab_sweep) | pn_ircv_room;
  assign pn_ireq_fire_p0 = pn_ireq_valid_p0 & pn_ireq_ready_p0;
  assign pn_ireq_enter_p0 = pn_ireq_fire_p0 & ~pn_iflush;

  // Both comparisons are ready before the late fire term picks one.
  assign pn_ireq_ready_d = pn_ireq_enter_p0 ? (pn_itrk_occ_d <= ROOM_TWO) :
                                              (pn_itrk_occ_d <= ROOM_ONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_ireq_ready_q <= 1'b0;
    end else begin
      pn_ireq_ready_q <= pn_ireq_ready_d;
    end
  end

  // LOOKUP ADDRESSES
  // The history folds arrive after the PC folds, so they go through the last
  // XOR level alone.
  wire [  PC_W-1:0] pn_ireq_pc_p0;
  wire [ TAB_W-1:0] pn_ireq_pc_index_p0;
  wire [ITAG_W-1:0] pn_ireq_pc_tag_p0;

  assign pn_ireq_pc_p0 = {pn_ireq_addr_p0[ADDR_W-1:BLK_LSB], pn_ireq_slot_offset_p0};
  assign pn_ireq_pc_index_p0 = pn_itp_pc_index(pn_ireq_pc_p0);
  assign pn_ireq_pc_tag_p0 = pn_itp_pc_tag(pn_ireq_pc_p0);

  assign pn_ireq_t0_index_p0 = pn_itp_t0_index(pn_ireq_pc_p0);
  assign pn_ireq_index_p0 = {NT{pn_ireq_pc_index_p0}} ^ pn_ircv_fold_d[IFOLD_W-1:0];
  assign pn_ireq_tag_p0 = {NT{pn_ireq_pc_tag_p0}} ^ pn_ircv_fold_d[FOLD_W-1:IFOLD_W];

  // P1
  reg pn_ireq_valid_p1;
  reg pn_ireq_slot_valid_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_ireq_valid_p1      <= 1'b0;
      pn_ireq_slot_valid_p1 <= 1'b0;
      pn_ireq_pc_p1         <= {PC_W{1'b0}};
    end else begin
      pn_ireq_valid_p1 <= pn_ireq_enter_p0;
      if (pn_ireq_fire_p0) begin
        pn_ireq_slot_valid_p1 <= pn_ireq_slot_valid_p0;
        pn_ireq_pc_p1         <= pn_ireq_pc_p0;
      end
    end
  end

  assign pn_ireq_ind_p1   = pn_ireq_valid_p1 & pn_ireq_slot_valid_p1;
  assign pn_ireq_alloc_p1 = pn_ireq_ind_p1 & ~pn_ircv_rollback;

  // RESPONSE
  // Slot fields are zero without an answered slot, so the event counters
  // take them as they are.
  wire pn_ireq_answer_p1;

  assign pn_ireq_answer_p1 = pn_ireq_valid_p1 & ~pn_ircv_rollback;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_irsp_valid_p2      <= 1'b0;
      pn_irsp_slot_valid_p2 <= 1'b0;
      pn_irsp_hit_p2        <= 1'b0;
      pn_irsp_target_p2     <= {TGT_W{1'b0}};
      pn_irsp_strong_p2     <= 1'b0;
      pn_irsp_tag_p2        <= {TAG_W{1'b0}};
    end else begin
      pn_irsp_valid_p2      <= pn_ireq_answer_p1;
      pn_irsp_slot_valid_p2 <= pn_ireq_alloc_p1;
      pn_irsp_hit_p2        <= pn_ireq_alloc_p1 & pn_itab_hit_p1;
      pn_irsp_target_p2     <= pn_itab_target_p1 & {TGT_W{pn_ireq_alloc_p1}};
      pn_irsp_strong_p2     <= pn_ireq_alloc_p1 & pn_itab_strong_p1;
      if (pn_ireq_alloc_p1) begin
        pn_irsp_tag_p2 <= pn_itrk_tail_q;
      end
    end
  end

endmodule
