// Request port, row hash, P1 stage and the response registers.

module pn_req #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4
) (
    clk,
    rst_n,
    pn_req_valid_p0,
    pn_req_ready_p0,
    pn_req_addr_p0,
    pn_req_slot_valid_p0,
    pn_req_slot_offset_p0,
    pn_rsp_valid_p2,
    pn_rsp_slot_valid_p2,
    pn_rsp_taken_p2,
    pn_rsp_y_p2,
    pn_rsp_tag_p2,
    pn_rsp_hist_p2,
    pn_req_fire_p0,
    pn_req_rvalid_p0,
    pn_req_row_p0,
    pn_req_valid_p1,
    pn_req_svalid_p1,
    pn_req_row_p1,
    pn_wgt_sweep,
    pn_trk_room_q,
    pn_rcv_room,
    pn_rcv_kill_p1,
    pn_sum_live_p1,
    pn_sum_dir_p1,
    pn_sum_y_p1,
    pn_sum_hist_p1,
    pn_trk_tag_p1
);

  // Only some of the shared sizes are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PC_W = ADDR_W - 1;  // PC[38:1]

  input wire clk;
  input wire rst_n;

  // REQUEST PORT
  input wire pn_req_valid_p0;
  output wire pn_req_ready_p0;
  // Byte address bits below the fetch block are not part of any PC.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ADDR_W-1:0] pn_req_addr_p0;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLOTS-1:0] pn_req_slot_valid_p0;
  input wire [SLOTS*OFS_W-1:0] pn_req_slot_offset_p0;

  // RESPONSE PORT
  output reg pn_rsp_valid_p2;
  output reg [SLOTS-1:0] pn_rsp_slot_valid_p2;
  output reg [SLOTS-1:0] pn_rsp_taken_p2;
  output reg [SLOTS*SUM_W-1:0] pn_rsp_y_p2;
  output reg [SLOTS*TAG_W-1:0] pn_rsp_tag_p2;
  output reg [H-1:0] pn_rsp_hist_p2;

  // PIPELINE
  output wire pn_req_fire_p0;
  output wire [SLOTS-1:0] pn_req_rvalid_p0;
  output wire [SLOTS*LOG2N-1:0] pn_req_row_p0;
  output reg pn_req_valid_p1;
  output reg [SLOTS-1:0] pn_req_svalid_p1;
  output reg [SLOTS*LOG2N-1:0] pn_req_row_p1;

  // FROM OTHER UNITS
  input wire pn_wgt_sweep;
  input wire pn_trk_room_q;
  input wire pn_rcv_room;
  input wire pn_rcv_kill_p1;
  input wire [SLOTS-1:0] pn_sum_live_p1;
  input wire [SLOTS-1:0] pn_sum_dir_p1;
  input wire [SLOTS*SUM_W-1:0] pn_sum_y_p1;
  input wire [H-1:0] pn_sum_hist_p1;
  input wire [SLOTS*TAG_W-1:0] pn_trk_tag_p1;

  // XOR fold of the PC fields
  function [LOG2N-1:0] pn_req_fold;
    input [PC_W-1:0] pc;
    integer field;
    integer bit_index;
    begin
      pn_req_fold = {LOG2N{1'b0}};
      for (field = 0; field * LOG2N < PC_W; field = field + 1) begin
        for (bit_index = 0; bit_index < LOG2N; bit_index = bit_index + 1) begin
          if (field * LOG2N + bit_index < PC_W) begin
            pn_req_fold[bit_index] = pn_req_fold[bit_index] ^ pc[field*LOG2N+bit_index];
          end
        end
      end
    end
  endfunction

  // READY
  // The sweep flag is high from reset until the table is clear, so it also
  // holds ready low in reset. The redirect term comes straight from the
  // resolution ports to let a corrected block offered at a full ring be taken
  // in the redirect cycle.
  wire pn_req_ring_ready_p0;

  assign pn_req_ring_ready_p0 = pn_trk_room_q & ~pn_wgt_sweep;
  assign pn_req_ready_p0      = pn_req_ring_ready_p0 | pn_rcv_room;
  assign pn_req_fire_p0       = pn_req_valid_p0 & pn_req_ready_p0;

  // ROW HASH
  wire [LOG2N-1:0] pn_req_row0_p0;
  wire [LOG2N-1:0] pn_req_row1_p0;
  wire [LOG2N-1:0] pn_req_row1_moved_p0;
  wire pn_req_both_slots_p0;

  assign pn_req_row0_p0 = pn_req_fold(
      {pn_req_addr_p0[ADDR_W-1:BLK_LSB], pn_req_slot_offset_p0[0+:OFS_W]}
  );
  assign pn_req_row1_p0 = pn_req_fold(
      {pn_req_addr_p0[ADDR_W-1:BLK_LSB], pn_req_slot_offset_p0[OFS_W+:OFS_W]}
  );
  assign pn_req_both_slots_p0 = &pn_req_slot_valid_p0;

  // Sub-bank clash
  assign pn_req_row1_moved_p0 =
      (pn_req_both_slots_p0 && pn_req_row1_p0[SUB_W-1:0] == pn_req_row0_p0[SUB_W-1:0]) ?
      {pn_req_row1_p0[LOG2N-1:1], ~pn_req_row1_p0[0]} : pn_req_row1_p0;

  assign pn_req_row_p0 = {pn_req_row1_moved_p0, pn_req_row0_p0};

  // Sub-bank reads
  // Only an accepted block reads, redirect term included. A block held at a
  // full ring would otherwise keep its sub-banks busy and starve the lanes
  // that drain the ring.
  assign pn_req_rvalid_p0 = pn_req_slot_valid_p0 & {SLOTS{pn_req_fire_p0}};

  // P1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_req_valid_p1  <= 1'b0;
      pn_req_svalid_p1 <= {SLOTS{1'b0}};
      pn_req_row_p1    <= {SLOTS * LOG2N{1'b0}};
    end else begin
      pn_req_valid_p1 <= pn_req_fire_p0;
      if (pn_req_fire_p0) begin
        pn_req_svalid_p1 <= pn_req_slot_valid_p0;
        pn_req_row_p1    <= pn_req_row_p0;
      end
    end
  end

  // RESPONSE
  wire pn_req_answer_p1;

  assign pn_req_answer_p1 = pn_req_valid_p1 & ~pn_rcv_kill_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_rsp_valid_p2      <= 1'b0;
      pn_rsp_slot_valid_p2 <= {SLOTS{1'b0}};
      pn_rsp_taken_p2      <= {SLOTS{1'b0}};
      pn_rsp_y_p2          <= {SLOTS * SUM_W{1'b0}};
      pn_rsp_tag_p2        <= {SLOTS * TAG_W{1'b0}};
      pn_rsp_hist_p2       <= {H{1'b0}};
    end else begin
      pn_rsp_valid_p2      <= pn_req_answer_p1;
      pn_rsp_slot_valid_p2 <= pn_sum_live_p1 & {SLOTS{pn_req_answer_p1}};
      if (pn_req_answer_p1) begin
        pn_rsp_taken_p2 <= pn_sum_dir_p1;
        pn_rsp_y_p2     <= pn_sum_y_p1;
        pn_rsp_tag_p2   <= pn_trk_tag_p1;
        pn_rsp_hist_p2  <= pn_sum_hist_p1;
      end
    end
  end

endmodule
