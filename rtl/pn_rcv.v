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

  // Shared sizes, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "pn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [SLOTS-1:0] pn_res_valid;
  input wire [SLOTS*TAG_W-1:0] pn_res_tag;
  input wire [SLOTS-1:0] pn_res_taken;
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

  wire [TAG_W-1:0] pn_rcv_head_tag = pn_trk_head_q[TAG_W-1:0];

  // ENTRY MASKS
  // The masks use registers only, so the late resolution and squash-after
  // inputs just index into them.
  wire [ RING-1:0] pn_rcv_live_mask;
  wire [ RING-1:0] pn_rcv_room_mask;

  genvar entry;
  generate
    for (entry = 0; entry < RING; entry = entry + 1) begin : g_entry
      localparam integer TAG = entry;
      wire [TAG_W-1:0] pn_rcv_age = TAG[TAG_W-1:0] - pn_rcv_head_tag;

      assign pn_rcv_live_mask[entry] = {1'b0, pn_rcv_age} < pn_trk_occ_q;
      assign pn_rcv_room_mask[entry] = pn_rcv_age <= ROOM_AGE[TAG_W-1:0];
    end
  endgenerate

  wire [RING-1:0] pn_rcv_misp_taken = pn_rcv_live_mask & ~pn_trk_dir_q;
  wire [RING-1:0] pn_rcv_misp_not_taken = pn_rcv_live_mask & pn_trk_dir_q;

  // EVENTS
  wire [TAG_W-1:0] pn_rcv_res_tag0 = pn_res_tag[0+:TAG_W];
  wire [TAG_W-1:0] pn_rcv_res_tag1 = pn_res_tag[TAG_W+:TAG_W];
  wire pn_rcv_misp0 = pn_res_valid[0] && (pn_res_taken[0] ? pn_rcv_misp_taken[pn_rcv_res_tag0] :
      pn_rcv_misp_not_taken[pn_rcv_res_tag0]);
  wire pn_rcv_misp1 = pn_res_valid[1] && (pn_res_taken[1] ? pn_rcv_misp_taken[pn_rcv_res_tag1] :
      pn_rcv_misp_not_taken[pn_rcv_res_tag1]);
  wire pn_rcv_squash = pn_sqa_valid && pn_rcv_live_mask[pn_sqa_tag];

  // AGE ORDER
  // A tag below the head has wrapped, so it is younger than any tag that has not.
  wire pn_rcv_wrap0 = pn_rcv_res_tag0 < pn_rcv_head_tag;
  wire pn_rcv_wrap1 = pn_rcv_res_tag1 < pn_rcv_head_tag;
  wire pn_rcv_wrap_sqa = pn_sqa_tag < pn_rcv_head_tag;
  wire pn_rcv_older01 = (pn_rcv_wrap0 == pn_rcv_wrap1) ? (pn_rcv_res_tag0 < pn_rcv_res_tag1) : pn_rcv_wrap1;
  wire pn_rcv_before0 = (pn_rcv_wrap0 == pn_rcv_wrap_sqa) ? (pn_rcv_res_tag0 <= pn_sqa_tag) : pn_rcv_wrap_sqa;
  wire pn_rcv_before1 = (pn_rcv_wrap1 == pn_rcv_wrap_sqa) ? (pn_rcv_res_tag1 <= pn_sqa_tag) : pn_rcv_wrap_sqa;

  // WINNER
  // A misprediction beats a squash-after of its own tag.
  wire pn_rcv_win0 = pn_rcv_misp0 && (!pn_rcv_misp1 || pn_rcv_older01) && (!pn_rcv_squash || pn_rcv_before0);
  wire pn_rcv_win1 = pn_rcv_misp1 && (!pn_rcv_misp0 || !pn_rcv_older01) && (!pn_rcv_squash || pn_rcv_before1);
  wire pn_rcv_win_sqa = pn_rcv_squash && !pn_rcv_win0 && !pn_rcv_win1;

  wire [TAG_W-1:0] pn_rcv_winner_tag = ({TAG_W{pn_rcv_win0}} & pn_rcv_res_tag0) | ({TAG_W{pn_rcv_win1}} & pn_rcv_res_tag1) |
      ({TAG_W{pn_rcv_win_sqa}} & pn_sqa_tag);
  wire pn_rcv_winner_room = (pn_rcv_win0 && pn_rcv_room_mask[pn_rcv_res_tag0]) ||
      (pn_rcv_win1 && pn_rcv_room_mask[pn_rcv_res_tag1]) ||
      (pn_rcv_win_sqa && pn_rcv_room_mask[pn_sqa_tag]);

  // CONTROLS
  assign pn_rcv_redirect = (pn_rcv_misp0 || pn_rcv_misp1 || pn_rcv_squash) && !pn_flush;
  assign pn_rcv_redirect_tag = pn_rcv_winner_tag;
  assign pn_rcv_redirect_keep = pn_rcv_win_sqa;
  assign pn_rcv_room = pn_rcv_winner_room && !pn_flush;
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
