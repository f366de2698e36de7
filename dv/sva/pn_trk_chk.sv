module pn_trk_chk #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4
) (
    clk,
    rst_n,
    pn_req_fire_p0,
    pn_req_valid_p1,
    pn_req_row_p1,
    pn_rcv_kill_p1,
    pn_sum_live_p1,
    pn_sum_dir_p1,
    pn_sum_y_p1,
    pn_sum_alt_p1,
    pn_sum_sel_p1,
    pn_wgt_w_p1,
    pn_trn_cmt_fire_t0,
    pn_rcv_redirect,
    pn_rcv_redirect_tag,
    pn_rcv_redirect_keep,
    pn_rcv_flush,
    pn_trk_tag_p1,
    pn_trk_room_q,
    pn_trk_live_q,
    pn_trk_head_q,
    pn_trk_occ_q,
    pn_trk_dir_q,
    pn_trk_ckpt_p1,
    pn_trk_cmt_row_t1,
    pn_trk_cmt_y_t1,
    pn_trk_cmt_dir_t1,
    pn_trk_cmt_pwgt_t1,
    pn_trk_tail_q,
    pn_trk_wr_valid_p2,
    pn_trk_wr_tag_p2
);

  `include "pn_params.vh"

  input logic clk;
  input logic rst_n;
  input logic pn_req_fire_p0;
  input logic pn_req_valid_p1;
  input logic [2*LOG2N-1:0] pn_req_row_p1;
  input logic pn_rcv_kill_p1;
  input logic [1:0] pn_sum_live_p1;
  input logic [1:0] pn_sum_dir_p1;
  input logic [2*SUM_W-1:0] pn_sum_y_p1;
  input logic [2*CKPT_W-1:0] pn_sum_alt_p1;
  input logic [2*CKPT_W-1:0] pn_sum_sel_p1;
  input logic [2*ROWW_W-1:0] pn_wgt_w_p1;
  input logic [1:0] pn_trn_cmt_fire_t0;
  input logic pn_rcv_redirect;
  input logic [TAG_W-1:0] pn_rcv_redirect_tag;
  input logic pn_rcv_redirect_keep;
  input logic pn_rcv_flush;
  input logic [2*TAG_W-1:0] pn_trk_tag_p1;
  input logic pn_trk_room_q;
  input logic [1:0] pn_trk_live_q;
  input logic [PTR_W-1:0] pn_trk_head_q;
  input logic [PTR_W-1:0] pn_trk_occ_q;
  input logic [RING-1:0] pn_trk_dir_q;
  input logic [CKPT_W-1:0] pn_trk_ckpt_p1;
  input logic [2*LOG2N-1:0] pn_trk_cmt_row_t1;
  input logic [2*SUM_W-1:0] pn_trk_cmt_y_t1;
  input logic [1:0] pn_trk_cmt_dir_t1;
  input logic [2*PWGT_W-1:0] pn_trk_cmt_pwgt_t1;
  input logic [PTR_W-1:0] pn_trk_tail_q;
  input logic [1:0] pn_trk_wr_valid_p2;
  input logic [TAG_W-1:0] pn_trk_wr_tag_p2;

  // EVENTS
  wire [1:0] alloc = pn_sum_live_p1 & {2{pn_req_valid_p1 && !pn_rcv_kill_p1}};
  wire [TAG_W-1:0] head_tag = pn_trk_head_q[TAG_W-1:0];
  wire [TAG_W-1:0] winner_age = pn_rcv_redirect_tag - head_tag;
  wire [TAG_W-1:0] alloc_tag0 = pn_trk_tag_p1[0+:TAG_W];
  wire [TAG_W-1:0] alloc_tag1 = pn_trk_tag_p1[TAG_W+:TAG_W];
  wire [TAG_W-1:0] write_tag1 = pn_trk_wr_tag_p2 + 1'b1;
  wire [PTR_W-1:0] commits = PTR_W'(pn_trn_cmt_fire_t0[0]) + PTR_W'(pn_trn_cmt_fire_t0[1]);

  function automatic logic live(input logic [TAG_W-1:0] tag, input logic [TAG_W-1:0] head,
                                input logic [PTR_W-1:0] occ);
    return PTR_W'(TAG_W'(tag - head)) < occ;
  endfunction

  // SHADOW OF THE ALLOCATED DATA
  logic [CKPT_W-1:0] alt_shadow[RING];
  logic [CKPT_W-1:0] sel_shadow[RING];
  logic [PWGT_W-1:0] pwgt_shadow[RING];
  logic [LOG2N-1:0] row_shadow[RING];
  logic [SUM_W-1:0] y_shadow[RING];
  logic [RING-1:0] dir_shadow;
  logic [RING-1:0] flipped_shadow;  // misprediction of the branch has won

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (alloc[slot]) begin
        automatic logic [TAG_W-1:0] tag = pn_trk_tag_p1[slot*TAG_W+:TAG_W];
        alt_shadow[tag]  <= pn_sum_alt_p1[slot*CKPT_W+:CKPT_W];
        sel_shadow[tag]  <= pn_sum_sel_p1[slot*CKPT_W+:CKPT_W];
        pwgt_shadow[tag] <= pn_wgt_w_p1[slot*ROWW_W+WGT_W+:PWGT_W];
        row_shadow[tag]  <= pn_req_row_p1[slot*LOG2N+:LOG2N];
        y_shadow[tag]    <= pn_sum_y_p1[slot*SUM_W+:SUM_W];
        dir_shadow[tag]  <= pn_sum_dir_p1[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flipped_shadow <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        if (alloc[slot]) flipped_shadow[pn_trk_tag_p1[slot*TAG_W+:TAG_W]] <= 1'b0;
      end
      if (pn_rcv_redirect && !pn_rcv_redirect_keep) flipped_shadow[pn_rcv_redirect_tag] <= 1'b1;
    end
  end

  // A squash-after restores the surviving direction, flipped once a
  // misprediction of the same branch has won.
  wire restore_sel = pn_rcv_redirect_keep && !flipped_shadow[pn_rcv_redirect_tag];

  // Expected data is taken when the read is addressed, so a later reuse of
  // the entry cannot hide a wrong read.
  logic [CKPT_W-1:0] ckpt_expect;
  logic [2*PWGT_W-1:0] pwgt_expect;
  logic [2*LOG2N-1:0] row_expect;
  logic [2*SUM_W-1:0] y_expect;
  logic [1:0] dir_expect;

  always_ff @(posedge clk) begin
    if (pn_rcv_redirect) begin
      ckpt_expect <= restore_sel ? sel_shadow[pn_rcv_redirect_tag] : alt_shadow[pn_rcv_redirect_tag];
    end
    if (pn_trn_cmt_fire_t0[0]) begin
      for (int slot = 0; slot < 2; slot++) begin
        automatic logic [TAG_W-1:0] tag = head_tag + TAG_W'(slot);
        pwgt_expect[slot*PWGT_W+:PWGT_W] <= pwgt_shadow[tag];
        row_expect[slot*LOG2N+:LOG2N]    <= row_shadow[tag];
        y_expect[slot*SUM_W+:SUM_W]      <= y_shadow[tag];
        dir_expect[slot]                 <= dir_shadow[tag];
      end
    end
  end

  // POINTERS
  a_occ_max :
  assert property (@(posedge clk) disable iff (!rst_n) pn_trk_occ_q <= PTR_W'(RING));

  a_tail_is_head_plus_occ :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_trk_tail_q == PTR_W'(pn_trk_head_q + pn_trk_occ_q));

  a_reset_empty :
  assert property (@(posedge clk)
      !rst_n ##1 !rst_n |-> pn_trk_occ_q == '0 && pn_trk_head_q == '0 && pn_trk_tail_q == '0 && !pn_trk_room_q &&
      pn_trk_live_q == '0);

  a_head_advance :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> pn_trk_head_q == PTR_W'($past(
      pn_trk_head_q
  ) + $past(
      commits
  )));

  // ALLOCATION
  a_alloc_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) alloc[1] |-> alloc[0]);

  a_alloc_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc[0] |-> alloc_tag0 == pn_trk_tail_q[TAG_W-1:0] && alloc_tag1 == TAG_W'(alloc_tag0 + 1'b1));

  a_alloc_free_entry_0 :
  assert property (@(posedge clk) disable iff (!rst_n) alloc[0] |-> !live(
      alloc_tag0, head_tag, pn_trk_occ_q
  ));

  a_alloc_free_entry_1 :
  assert property (@(posedge clk) disable iff (!rst_n) alloc[1] |-> !live(
      alloc_tag1, head_tag, pn_trk_occ_q
  ));

  a_alloc_grows_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pn_rcv_redirect && !pn_rcv_flush |=>
      pn_trk_occ_q == PTR_W'($past(
      pn_trk_occ_q
  ) + $past(
      alloc[0]
  ) + $past(
      alloc[1]
  ) - $past(
      commits
  )));

  a_alloc_dir :
  assert property (@(posedge clk) disable iff (!rst_n) alloc[0] |=> pn_trk_dir_q[$past(
      alloc_tag0
  )] == $past(
      pn_sum_dir_p1[0]
  ));

  // A full ring must hold ready low for the blocks already in P0 and P1.
  a_room_blocks_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_trk_room_q |-> pn_trk_occ_q + PTR_W'(alloc[0]) + PTR_W'(alloc[1]) <= PTR_W'(RING - 2));

  // COMMIT
  a_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_trn_cmt_fire_t0[1] |-> pn_trn_cmt_fire_t0[0]);

  a_commit_live :
  assert property (@(posedge clk) disable iff (!rst_n) commits <= pn_trk_occ_q);

  // LIVE FLAGS
  a_live_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_trk_live_q == {pn_trk_occ_q >= PTR_W'(2), pn_trk_occ_q != '0});

  a_commit_needs_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pn_trn_cmt_fire_t0 & ~pn_trk_live_q) == 2'b00);

  a_commit_survives_redirect :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_rcv_redirect |-> commits <= PTR_W'(winner_age) + 1'b1);

  a_commit_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_trn_cmt_fire_t0[0] |=> pn_trk_cmt_row_t1[0+:LOG2N] == row_expect[0+:LOG2N] &&
      pn_trk_cmt_y_t1[0+:SUM_W] == y_expect[0+:SUM_W] && pn_trk_cmt_dir_t1[0] == dir_expect[0] &&
      pn_trk_cmt_pwgt_t1[0+:PWGT_W] == pwgt_expect[0+:PWGT_W]);

  a_commit_row_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_trn_cmt_fire_t0[1] |=> pn_trk_cmt_row_t1[LOG2N+:LOG2N] == row_expect[LOG2N+:LOG2N] &&
      pn_trk_cmt_y_t1[SUM_W+:SUM_W] == y_expect[SUM_W+:SUM_W] && pn_trk_cmt_dir_t1[1] == dir_expect[1] &&
      pn_trk_cmt_pwgt_t1[PWGT_W+:PWGT_W] == pwgt_expect[PWGT_W+:PWGT_W]);

  // RAM SPACING
  // A read must never meet the write of the same entry, because the macro's
  // collision result is undefined.
  a_ckpt_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_rcv_redirect |->
      !(pn_trk_wr_valid_p2[0] && pn_rcv_redirect_tag == pn_trk_wr_tag_p2) &&
      !(pn_trk_wr_valid_p2[1] && pn_rcv_redirect_tag == write_tag1));

  a_pwgt_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_trn_cmt_fire_t0[0] |->
      !(pn_trk_wr_valid_p2[0] && head_tag == pn_trk_wr_tag_p2) &&
      !(pn_trk_wr_valid_p2[1] && head_tag == write_tag1) &&
      !(pn_trn_cmt_fire_t0[1] && pn_trk_wr_valid_p2[0] && TAG_W'(head_tag + 1'b1) == pn_trk_wr_tag_p2) &&
      !(pn_trn_cmt_fire_t0[1] && pn_trk_wr_valid_p2[1] && TAG_W'(head_tag + 1'b1) == write_tag1));

  // RECOVERY
  a_redirect_live :
  assert property (@(posedge clk) disable iff (!rst_n) pn_rcv_redirect |-> live(
      pn_rcv_redirect_tag, head_tag, pn_trk_occ_q
  ));

  a_redirect_kills_p1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_rcv_redirect || pn_rcv_flush |-> alloc == 2'b00);

  a_redirect_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_rcv_redirect && !pn_rcv_flush |=>
      pn_trk_tail_q[TAG_W-1:0] == TAG_W'($past(
      pn_rcv_redirect_tag
  ) + 1'b1) && pn_trk_occ_q == PTR_W'($past(
      winner_age
  ) + 1'b1 - $past(
      commits
  )));

  a_restore_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_rcv_redirect |=> pn_trk_ckpt_p1 == ckpt_expect);

  // FLUSH
  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_rcv_flush |=> pn_trk_occ_q == '0 && pn_trk_tail_q == pn_trk_head_q && pn_trk_room_q);

  // COVERAGE
  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) pn_trk_occ_q == PTR_W'(RING));

  c_full_redirect_oldest :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_trk_occ_q == PTR_W'(RING) && pn_rcv_redirect && winner_age == '0);

  c_full_redirect_youngest :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_trk_occ_q == PTR_W'(RING) && pn_rcv_redirect && winner_age == TAG_W'(RING - 1));

  c_full_flush :
  cover property (@(posedge clk) disable iff (!rst_n) pn_trk_occ_q == PTR_W'(RING) && pn_rcv_flush);

  c_redirect_keep :
  cover property (@(posedge clk) disable iff (!rst_n) pn_rcv_redirect && pn_rcv_redirect_keep);

  c_redirect_keep_flipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_rcv_redirect && pn_rcv_redirect_keep && flipped_shadow[pn_rcv_redirect_tag]);

endmodule

bind pn_trk pn_trk_chk #(
    .H     (H),
    .LOG2N (LOG2N),
    .RING_W(RING_W),
    .UQ_W  (UQ_W)
) u_pn_trk_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pn_req_fire_p0      (pn_req_fire_p0),
    .pn_req_valid_p1     (pn_req_valid_p1),
    .pn_req_row_p1       (pn_req_row_p1),
    .pn_rcv_kill_p1      (pn_rcv_kill_p1),
    .pn_sum_live_p1      (pn_sum_live_p1),
    .pn_sum_dir_p1       (pn_sum_dir_p1),
    .pn_sum_y_p1         (pn_sum_y_p1),
    .pn_sum_alt_p1       (pn_sum_alt_p1),
    .pn_sum_sel_p1       (pn_sum_sel_p1),
    .pn_wgt_w_p1         (pn_wgt_w_p1),
    .pn_trn_cmt_fire_t0  (pn_trn_cmt_fire_t0),
    .pn_rcv_redirect     (pn_rcv_redirect),
    .pn_rcv_redirect_tag (pn_rcv_redirect_tag),
    .pn_rcv_redirect_keep(pn_rcv_redirect_keep),
    .pn_rcv_flush        (pn_rcv_flush),
    .pn_trk_tag_p1       (pn_trk_tag_p1),
    .pn_trk_room_q       (pn_trk_room_q),
    .pn_trk_live_q       (pn_trk_live_q),
    .pn_trk_head_q       (pn_trk_head_q),
    .pn_trk_occ_q        (pn_trk_occ_q),
    .pn_trk_dir_q        (pn_trk_dir_q),
    .pn_trk_ckpt_p1      (pn_trk_ckpt_p1),
    .pn_trk_cmt_row_t1   (pn_trk_cmt_row_t1),
    .pn_trk_cmt_y_t1     (pn_trk_cmt_y_t1),
    .pn_trk_cmt_dir_t1   (pn_trk_cmt_dir_t1),
    .pn_trk_cmt_pwgt_t1  (pn_trk_cmt_pwgt_t1),
    .pn_trk_tail_q       (pn_trk_tail_q),
    .pn_trk_wr_valid_p2  (pn_trk_wr_valid_p2),
    .pn_trk_wr_tag_p2    (pn_trk_wr_tag_p2)
);
