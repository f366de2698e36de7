// Recovery winner select with kill, restore and flush controls.

module pn_rcv #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4
) (
    clk,
    rst_n,
    pn_res_valid,
    pn_res_tag,
    pn_res_taken,
    pn_sqa_valid,
    pn_sqa_tag,
    pn_flush,
    pn_trk_head_q,
    pn_trk_occ_q,
    pn_trk_dir_q,
    pn_rcv_redirect,
    pn_rcv_redirect_tag,
    pn_rcv_redirect_keep,
    pn_rcv_room,
    pn_rcv_flush,
    pn_rcv_kill_p1,
    pn_rcv_restore_p1,
    pn_rcv_flush_load_p1
);

  // Shared sizes, most of them unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [1:0] pn_res_valid;
  input wire [2*TAG_W-1:0] pn_res_tag;
  input wire [1:0] pn_res_taken;
  input wire pn_sqa_valid;
  input wire [TAG_W-1:0] pn_sqa_tag;
  input wire pn_flush;
  // Only the tag bits of the head take part in the age.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PTR_W-1:0] pn_trk_head_q;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PTR_W-1:0] pn_trk_occ_q;
  input wire [RING-1:0] pn_trk_dir_q;
  output wire pn_rcv_redirect;
  output wire [TAG_W-1:0] pn_rcv_redirect_tag;
  output wire pn_rcv_redirect_keep;
  output wire pn_rcv_room;
  output wire pn_rcv_flush;
  output wire pn_rcv_kill_p1;
  output reg pn_rcv_restore_p1;
  output reg pn_rcv_flush_load_p1;

  localparam integer ROOM_AGE = RING - 3;

  wire [TAG_W-1:0] head_tag = pn_trk_head_q[TAG_W-1:0];

  // ENTRY MASKS
  // Built from registers only, so the late port inputs just select from them.
  wire [ RING-1:0] live_mask;
  wire [ RING-1:0] room_mask;

  genvar entry;
  generate
    for (entry = 0; entry < RING; entry = entry + 1) begin : g_entry
      localparam integer TAG = entry;
      wire [TAG_W-1:0] age = TAG[TAG_W-1:0] - head_tag;

      assign live_mask[entry] = {1'b0, age} < pn_trk_occ_q;
      assign room_mask[entry] = age <= ROOM_AGE[TAG_W-1:0];
    end
  endgenerate

  wire [RING-1:0] misp_taken = live_mask & ~pn_trk_dir_q;
  wire [RING-1:0] misp_not_taken = live_mask & pn_trk_dir_q;

  // EVENTS
  wire [TAG_W-1:0] res_tag0 = pn_res_tag[0+:TAG_W];
  wire [TAG_W-1:0] res_tag1 = pn_res_tag[TAG_W+:TAG_W];
  wire misp0 = pn_res_valid[0] && (pn_res_taken[0] ? misp_taken[res_tag0] : misp_not_taken[res_tag0]);
  wire misp1 = pn_res_valid[1] && (pn_res_taken[1] ? misp_taken[res_tag1] : misp_not_taken[res_tag1]);
  wire squash = pn_sqa_valid && live_mask[pn_sqa_tag];

  // AGE ORDER
  // A tag below the head has wrapped, so it is younger than any tag that has not.
  wire wrap0 = res_tag0 < head_tag;
  wire wrap1 = res_tag1 < head_tag;
  wire wrap_sqa = pn_sqa_tag < head_tag;
  wire older01 = (wrap0 == wrap1) ? (res_tag0 < res_tag1) : wrap1;
  wire before0 = (wrap0 == wrap_sqa) ? (res_tag0 <= pn_sqa_tag) : wrap_sqa;
  wire before1 = (wrap1 == wrap_sqa) ? (res_tag1 <= pn_sqa_tag) : wrap_sqa;

  // WINNER
  // A misprediction beats a squash-after of its own tag.
  wire win0 = misp0 && (!misp1 || older01) && (!squash || before0);
  wire win1 = misp1 && (!misp0 || !older01) && (!squash || before1);
  wire win_sqa = squash && !win0 && !win1;

  wire [TAG_W-1:0] winner_tag = ({TAG_W{win0}} & res_tag0) | ({TAG_W{win1}} & res_tag1) |
      ({TAG_W{win_sqa}} & pn_sqa_tag);
  wire winner_room = (win0 && room_mask[res_tag0]) || (win1 && room_mask[res_tag1]) ||
      (win_sqa && room_mask[pn_sqa_tag]);

  // CONTROLS
  assign pn_rcv_redirect = (misp0 || misp1 || squash) && !pn_flush;
  assign pn_rcv_redirect_tag = winner_tag;
  assign pn_rcv_redirect_keep = win_sqa;
  assign pn_rcv_room = winner_room && !pn_flush;
  assign pn_rcv_flush = pn_flush;
  assign pn_rcv_kill_p1 = pn_rcv_redirect || pn_flush || pn_rcv_flush_load_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_rcv_restore_p1    <= 1'b0;
      pn_rcv_flush_load_p1 <= 1'b0;
    end else begin
      pn_rcv_restore_p1    <= pn_rcv_redirect;
      pn_rcv_flush_load_p1 <= pn_flush;
    end
  end

endmodule
