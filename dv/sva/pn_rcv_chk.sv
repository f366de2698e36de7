module pn_rcv_chk #(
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

  `include "pn_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [1:0] pn_res_valid;
  input logic [2*TAG_W-1:0] pn_res_tag;
  input logic [1:0] pn_res_taken;
  input logic pn_sqa_valid;
  input logic [TAG_W-1:0] pn_sqa_tag;
  input logic pn_flush;
  input logic [PTR_W-1:0] pn_trk_head_q;
  input logic [PTR_W-1:0] pn_trk_occ_q;
  input logic [RING-1:0] pn_trk_dir_q;
  input logic pn_rcv_redirect;
  input logic [TAG_W-1:0] pn_rcv_redirect_tag;
  input logic pn_rcv_redirect_keep;
  input logic pn_rcv_room;
  input logic pn_rcv_flush;
  input logic pn_rcv_kill_p1;
  input logic pn_rcv_restore_p1;
  input logic pn_rcv_flush_load_p1;

  // REFERENCE WINNER
  // First event from the head
  logic expect_found;
  logic [TAG_W-1:0] expect_tag;
  logic expect_keep;
  int expect_age;

  always_comb begin
    expect_found = 1'b0;
    expect_tag   = '0;
    expect_keep  = 1'b0;
    expect_age   = 0;
    for (int age = 0; age < RING; age++) begin
      automatic logic [TAG_W-1:0] tag = TAG_W'(pn_trk_head_q + PTR_W'(age));
      automatic logic misp = 1'b0;
      for (int port = 0; port < 2; port++) begin
        if (pn_res_valid[port] && pn_res_tag[port*TAG_W+:TAG_W] == tag &&
            pn_res_taken[port] != pn_trk_dir_q[tag])
          misp = 1'b1;
      end
      if (!expect_found && age < int'(pn_trk_occ_q)) begin
        if (misp || (pn_sqa_valid && pn_sqa_tag == tag)) begin
          expect_found = 1'b1;
          expect_tag   = tag;
          expect_keep  = !misp;
          expect_age   = age;
        end
      end
    end
  end

  // WINNER
  a_redirect :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_rcv_redirect == (expect_found && !pn_flush));

  a_redirect_winner :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_rcv_redirect |-> pn_rcv_redirect_tag == expect_tag && pn_rcv_redirect_keep == expect_keep);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_rcv_room == (pn_rcv_redirect && expect_age <= RING - 3));

  a_empty_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) pn_trk_occ_q == '0 |-> !pn_rcv_redirect);

  // CONTROLS
  a_flush_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pn_rcv_flush == pn_flush);

  a_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_rcv_kill_p1 == (pn_rcv_redirect || pn_flush || pn_rcv_flush_load_p1));

  a_restore :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> pn_rcv_restore_p1 == $past(
      pn_rcv_redirect
  ));

  a_flush_load :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> pn_rcv_flush_load_p1 == $past(
      pn_flush
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pn_rcv_restore_p1 && !pn_rcv_flush_load_p1);

  // COVERAGE
  c_two_misp :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_rcv_redirect && pn_res_valid == 2'b11 &&
      pn_res_taken[0] != pn_trk_dir_q[pn_res_tag[0+:TAG_W]] &&
      pn_res_taken[1] != pn_trk_dir_q[pn_res_tag[TAG_W+:TAG_W]]);

  c_misp_beats_sqa :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_rcv_redirect && !pn_rcv_redirect_keep && pn_sqa_valid && pn_sqa_tag == pn_rcv_redirect_tag);

  c_flush_over_redirect :
  cover property (@(posedge clk) disable iff (!rst_n) pn_flush && expect_found);

endmodule

bind pn_rcv pn_rcv_chk #(
    .H     (H),
    .LOG2N (LOG2N),
    .RING_W(RING_W),
    .UQ_W  (UQ_W)
) u_pn_rcv_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pn_res_valid        (pn_res_valid),
    .pn_res_tag          (pn_res_tag),
    .pn_res_taken        (pn_res_taken),
    .pn_sqa_valid        (pn_sqa_valid),
    .pn_sqa_tag          (pn_sqa_tag),
    .pn_flush            (pn_flush),
    .pn_trk_head_q       (pn_trk_head_q),
    .pn_trk_occ_q        (pn_trk_occ_q),
    .pn_trk_dir_q        (pn_trk_dir_q),
    .pn_rcv_redirect     (pn_rcv_redirect),
    .pn_rcv_redirect_tag (pn_rcv_redirect_tag),
    .pn_rcv_redirect_keep(pn_rcv_redirect_keep),
    .pn_rcv_room         (pn_rcv_room),
    .pn_rcv_flush        (pn_rcv_flush),
    .pn_rcv_kill_p1      (pn_rcv_kill_p1),
    .pn_rcv_restore_p1   (pn_rcv_restore_p1),
    .pn_rcv_flush_load_p1(pn_rcv_flush_load_p1)
);
