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

  // The shared include declares sizes that only some units use.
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
  input wire [1:0] pn_req_slot_valid_p0;
  input wire [2*OFS_W-1:0] pn_req_slot_offset_p0;

  // RESPONSE PORT
  output reg pn_rsp_valid_p2;
  output reg [1:0] pn_rsp_slot_valid_p2;
  output reg [1:0] pn_rsp_taken_p2;
  output reg [2*SUM_W-1:0] pn_rsp_y_p2;
  output reg [2*TAG_W-1:0] pn_rsp_tag_p2;
  output reg [H-1:0] pn_rsp_hist_p2;

  // PIPELINE
  output wire pn_req_fire_p0;
  output wire [1:0] pn_req_rvalid_p0;
  output wire [2*LOG2N-1:0] pn_req_row_p0;
  output reg pn_req_valid_p1;
  output reg [1:0] pn_req_svalid_p1;
  output reg [2*LOG2N-1:0] pn_req_row_p1;

  // FROM OTHER UNITS
  input wire pn_wgt_sweep;
  input wire pn_trk_room_q;
  input wire pn_rcv_room;
  input wire pn_rcv_kill_p1;
  input wire [1:0] pn_sum_live_p1;
  input wire [1:0] pn_sum_dir_p1;
  input wire [2*SUM_W-1:0] pn_sum_y_p1;
  input wire [H-1:0] pn_sum_hist_p1;
  input wire [2*TAG_W-1:0] pn_trk_tag_p1;

  // XOR fold of PC[38:1] into LOG2N-bit fields, the last one zero-extended
  function [LOG2N-1:0] fold;
    input [PC_W-1:0] pc;
    integer field;
    integer bit_index;
    begin
      fold = {LOG2N{1'b0}};
      for (field = 0; field * LOG2N < PC_W; field = field + 1) begin
        for (bit_index = 0; bit_index < LOG2N; bit_index = bit_index + 1) begin
          if (field * LOG2N + bit_index < PC_W) begin
            fold[bit_index] = fold[bit_index] ^ pc[field*LOG2N+bit_index];
          end
        end
      end
    end
  endfunction

  // READY
  // The sweep flag is high from reset until the table is clear, so it also
  // holds ready low in reset. The redirect term comes straight from the
  // resolution ports, so a corrected block offered with the ring full is taken
  // in the redirect cycle.
  wire ring_ready;

  assign ring_ready      = pn_trk_room_q & ~pn_wgt_sweep;
  assign pn_req_ready_p0 = ring_ready | pn_rcv_room;
  assign pn_req_fire_p0  = pn_req_valid_p0 & pn_req_ready_p0;

  // ROW HASH
  wire [LOG2N-1:0] row_0;
  wire [LOG2N-1:0] row_1;
  wire [LOG2N-1:0] row_1_moved;
  wire both_slots;

  assign row_0 = fold({pn_req_addr_p0[ADDR_W-1:BLK_LSB], pn_req_slot_offset_p0[0+:OFS_W]});
  assign row_1 = fold({pn_req_addr_p0[ADDR_W-1:BLK_LSB], pn_req_slot_offset_p0[OFS_W+:OFS_W]});
  assign both_slots = &pn_req_slot_valid_p0;

  // Sub-bank clash
  assign row_1_moved = (both_slots && row_1[SUB_W-1:0] == row_0[SUB_W-1:0]) ?
      {row_1[LOG2N-1:1], ~row_1[0]} : row_1;

  assign pn_req_row_p0 = {row_1_moved, row_0};
  // Reads follow acceptance, redirect term included. A refused block must not
  // read, because a block held at a full ring would keep its sub-banks busy and
  // starve the lanes that drain the ring.
  assign pn_req_rvalid_p0 = pn_req_slot_valid_p0 & {2{pn_req_fire_p0}};

  // P1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_req_valid_p1  <= 1'b0;
      pn_req_svalid_p1 <= 2'b00;
      pn_req_row_p1    <= {2 * LOG2N{1'b0}};
    end else begin
      pn_req_valid_p1 <= pn_req_fire_p0;
      if (pn_req_fire_p0) begin
        pn_req_svalid_p1 <= pn_req_slot_valid_p0;
        pn_req_row_p1    <= pn_req_row_p0;
      end
    end
  end

  // RESPONSE
  wire answer_p1;

  assign answer_p1 = pn_req_valid_p1 & ~pn_rcv_kill_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_rsp_valid_p2      <= 1'b0;
      pn_rsp_slot_valid_p2 <= 2'b00;
      pn_rsp_taken_p2      <= 2'b00;
      pn_rsp_y_p2          <= {2 * SUM_W{1'b0}};
      pn_rsp_tag_p2        <= {2 * TAG_W{1'b0}};
      pn_rsp_hist_p2       <= {H{1'b0}};
    end else begin
      pn_rsp_valid_p2      <= answer_p1;
      pn_rsp_slot_valid_p2 <= pn_sum_live_p1 & {2{answer_p1}};
      if (answer_p1) begin
        pn_rsp_taken_p2 <= pn_sum_dir_p1;
        pn_rsp_y_p2     <= pn_sum_y_p1;
        pn_rsp_tag_p2   <= pn_trk_tag_p1;
        pn_rsp_hist_p2  <= pn_sum_hist_p1;
      end
    end
  end

endmodule
