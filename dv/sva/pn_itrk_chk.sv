module pn_itrk_chk #(
    parameter integer T0_W   = 9,
    parameter integer NT     = 4,
    parameter integer TAB_W  = 8,
    parameter integer RING_W = 5,
    parameter integer UQ_W   = 3
) (
    clk,
    rst_n,
    pn_ireq_alloc_p1,
    pn_ireq_pc_p1,
    pn_itab_hit_p1,
    pn_itab_chunk_p1,
    pn_itab_prov_p1,
    pn_itab_alt_p1,
    pn_itab_prov_target_p1,
    pn_itab_prov_ctr_p1,
    pn_itab_alt_target_p1,
    pn_ircv_sph_q,
    pn_ircv_fold_q,
    pn_icmt_valid,
    pn_icmt_tag,
    pn_icmt_ready,
    pn_ircv_rollback,
    pn_ircv_keep,
    pn_ircv_fix_valid,
    pn_ircv_fix_tag,
    pn_ircv_fix_chunk,
    pn_ires_tag,
    pn_isqa_tag,
    pn_iupd_cmt_tag_t1,
    pn_itrk_tail_q,
    pn_itrk_head_q,
    pn_itrk_occ_q,
    pn_itrk_occ_d,
    pn_itrk_live_q,
    pn_itrk_cmt_take,
    pn_itrk_cmt_final,
    pn_itrk_res_ckpt,
    pn_itrk_sqa_ckpt,
    pn_itrk_sqa_final,
    pn_itrk_old_ckpt,
    pn_itrk_rec_t1,
    pn_itrk_fold_t1
);

  `include "pn_itp_params.vh"

  input logic clk;
  input logic rst_n;
  input logic pn_ireq_alloc_p1;
  input logic [PC_W-1:0] pn_ireq_pc_p1;
  input logic pn_itab_hit_p1;
  input logic [CHUNK_W-1:0] pn_itab_chunk_p1;
  input logic [LVL_W-1:0] pn_itab_prov_p1;
  input logic [LVL_W-1:0] pn_itab_alt_p1;
  input logic [TGT_W-1:0] pn_itab_prov_target_p1;
  input logic [CTR_W-1:0] pn_itab_prov_ctr_p1;
  input logic [TGT_W-1:0] pn_itab_alt_target_p1;
  input logic [HIST_W-1:0] pn_ircv_sph_q;
  input logic [FOLD_W-1:0] pn_ircv_fold_q;
  input logic [SLOTS-1:0] pn_icmt_valid;
  input logic [SLOTS*TAG_W-1:0] pn_icmt_tag;
  input logic pn_icmt_ready;
  input logic pn_ircv_rollback;
  input logic [PTR_W-1:0] pn_ircv_keep;
  input logic pn_ircv_fix_valid;
  input logic [TAG_W-1:0] pn_ircv_fix_tag;
  input logic [CHUNK_W-1:0] pn_ircv_fix_chunk;
  input logic [SLOTS*TAG_W-1:0] pn_ires_tag;
  input logic [TAG_W-1:0] pn_isqa_tag;
  input logic [SLOTS*TAG_W-1:0] pn_iupd_cmt_tag_t1;
  input logic [TAG_W-1:0] pn_itrk_tail_q;
  input logic [PTR_W-1:0] pn_itrk_head_q;
  input logic [PTR_W-1:0] pn_itrk_occ_q;
  input logic [PTR_W-1:0] pn_itrk_occ_d;
  input logic [RING-1:0] pn_itrk_live_q;
  input logic [SLOTS-1:0] pn_itrk_cmt_take;
  input logic [SLOTS*CHUNK_W-1:0] pn_itrk_cmt_final;
  input logic [SLOTS*CKPT_W-1:0] pn_itrk_res_ckpt;
  input logic [CKPT_W-1:0] pn_itrk_sqa_ckpt;
  input logic [CHUNK_W-1:0] pn_itrk_sqa_final;
  input logic [3*CKPT_W-1:0] pn_itrk_old_ckpt;
  input logic [SLOTS*REC_W-1:0] pn_itrk_rec_t1;
  input logic [SLOTS*FOLD_W-1:0] pn_itrk_fold_t1;

  // EVENTS
  wire [TAG_W-1:0] head_tag = pn_itrk_head_q[TAG_W-1:0];
  wire [TAG_W-1:0] next_tag = TAG_W'(head_tag + 1'b1);
  wire [TAG_W-1:0] commit_tag0 = pn_icmt_tag[0+:TAG_W];
  wire [TAG_W-1:0] commit_tag1 = pn_icmt_tag[TAG_W+:TAG_W];
  wire [PTR_W-1:0] takes = PTR_W'(pn_itrk_cmt_take[0]) + PTR_W'(pn_itrk_cmt_take[1]);
  wire [TAG_W-1:0] fix_age = TAG_W'(pn_ircv_fix_tag - head_tag);

  // Live tags are the occupancy count from the head, with wrap.
  function automatic logic [RING-1:0] live_mask(input logic [TAG_W-1:0] head,
                                                input logic [PTR_W-1:0] occ);
    logic [RING-1:0] mask = '0;
    for (int age = 0; age < RING; age++) begin
      if (PTR_W'(age) < occ) mask[TAG_W'(head+TAG_W'(age))] = 1'b1;
    end
    return mask;
  endfunction

  // SHADOW OF THE ENTRIES
  logic [ CKPT_W-1:0] ckpt_shadow [RING];
  logic [CHUNK_W-1:0] final_shadow[RING];
  logic [  REC_W-1:0] rec_shadow  [RING];
  logic [  REC_W-1:0] rec_alloc;

  assign rec_alloc = {
    pn_itab_hit_p1,
    pn_itab_alt_target_p1,
    pn_itab_prov_ctr_p1,
    pn_itab_prov_target_p1,
    pn_itab_alt_p1,
    pn_itab_prov_p1,
    pn_ireq_pc_p1
  };

  always_ff @(posedge clk) begin
    if (pn_ireq_alloc_p1) begin
      ckpt_shadow[pn_itrk_tail_q]  <= {pn_ircv_fold_q, pn_ircv_sph_q};
      final_shadow[pn_itrk_tail_q] <= pn_itab_chunk_p1;
      rec_shadow[pn_itrk_tail_q]   <= rec_alloc;
    end
    if (pn_ircv_fix_valid) final_shadow[pn_ircv_fix_tag] <= pn_ircv_fix_chunk;
  end

  // POINTERS
  a_occ_max :
  assert property (@(posedge clk) disable iff (!rst_n) pn_itrk_occ_q <= PTR_W'(RING));

  a_tail_is_head_plus_occ :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itrk_tail_q == TAG_W'(head_tag + pn_itrk_occ_q[TAG_W-1:0]));

  a_live_mask :
  assert property (@(posedge clk) disable iff (!rst_n) pn_itrk_live_q == live_mask(
      head_tag, pn_itrk_occ_q
  ));

  // From the second edge in reset on, because a reset that is already low when
  // simulation starts has no falling edge to clear the flops before the first.
  a_reset_empty :
  assert property (@(posedge clk)
      !rst_n ##1 !rst_n |-> pn_itrk_occ_q == '0 && pn_itrk_head_q == '0 &&
      pn_itrk_tail_q == '0 && pn_itrk_live_q == '0);

  a_occ_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> pn_itrk_occ_q == $past(
      pn_itrk_occ_d
  ));

  a_head_advance :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> pn_itrk_head_q == PTR_W'($past(
      pn_itrk_head_q
  ) + $past(
      takes
  )));

  a_ring_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pn_ircv_rollback |=> pn_itrk_occ_q == PTR_W'($past(
      pn_itrk_occ_q
  ) + $past(
      pn_ireq_alloc_p1
  ) - $past(
      takes
  )));

  a_rollback_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_rollback |=> pn_itrk_tail_q == TAG_W'($past(
      head_tag
  ) + $past(
      pn_ircv_keep[TAG_W-1:0]
  )) && pn_itrk_occ_q == PTR_W'($past(
      pn_ircv_keep
  ) - $past(
      takes
  )));

  // ALLOCATION
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ireq_alloc_p1 |-> !pn_itrk_live_q[pn_itrk_tail_q] && pn_itrk_occ_q < PTR_W'(RING));

  a_alloc_not_in_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) pn_ireq_alloc_p1 |-> !pn_ircv_rollback);

  a_alloc_becomes_live :
  assert property (@(posedge clk) disable iff (!rst_n) pn_ireq_alloc_p1 |=> pn_itrk_live_q[$past(
      pn_itrk_tail_q
  )]);

  // COMMIT
  a_take_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itrk_cmt_take[0] |-> pn_icmt_valid[0] && pn_icmt_ready &&
      pn_itrk_live_q[head_tag] && commit_tag0 == head_tag);

  a_take_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itrk_cmt_take[1] |-> pn_itrk_cmt_take[0] && pn_icmt_valid[1] &&
      pn_itrk_live_q[next_tag] && commit_tag1 == next_tag);

  a_take_oldest_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_icmt_valid[0] && pn_icmt_ready && pn_itrk_live_q[head_tag] && commit_tag0 == head_tag
      |-> pn_itrk_cmt_take[0]);

  a_take_next_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itrk_cmt_take[0] && pn_icmt_valid[1] && pn_itrk_live_q[next_tag] &&
      commit_tag1 == next_tag |-> pn_itrk_cmt_take[1]);

  // The T1 reads use one parity bank a slot, which needs consecutive tags.
  a_t1_tags :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      pn_itrk_cmt_take[0]
  ) |-> pn_iupd_cmt_tag_t1[0+:TAG_W] == $past(
      commit_tag0
  ) && ($past(
      pn_itrk_cmt_take[1]
  ) -> pn_iupd_cmt_tag_t1[TAG_W+:TAG_W] == $past(
      commit_tag1
  )));

  // ROLLBACK
  // A winning event never squashes a committing branch.
  a_keep_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_rollback |-> pn_ircv_keep >= takes && pn_ircv_keep <= pn_itrk_occ_q);

  a_fix_live_winner :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_fix_valid |-> pn_ircv_rollback && pn_itrk_live_q[pn_ircv_fix_tag] &&
      PTR_W'(fix_age) + 1'b1 == pn_ircv_keep);

  // READ PORTS
  for (genvar port = 0; port < SLOTS; port++) begin : g_port
    wire [TAG_W-1:0] res_tag = pn_ires_tag[port*TAG_W+:TAG_W];

    a_res_ckpt :
    assert property (@(posedge clk) disable iff (!rst_n)
        pn_itrk_live_q[res_tag] |-> pn_itrk_res_ckpt[port*CKPT_W+:CKPT_W] == ckpt_shadow[res_tag]);

    a_cmt_final :
    assert property (@(posedge clk) disable iff (!rst_n)
        pn_itrk_occ_q > PTR_W'(port) |->
        pn_itrk_cmt_final[port*CHUNK_W+:CHUNK_W] == final_shadow[TAG_W'(head_tag+port)]);

    a_t1_record :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        pn_itrk_cmt_take[port]
    ) |-> pn_itrk_rec_t1[port*REC_W+:REC_W] == rec_shadow[pn_iupd_cmt_tag_t1[port*TAG_W+:TAG_W]] &&
        pn_itrk_fold_t1[port*FOLD_W+:FOLD_W] ==
        ckpt_shadow[pn_iupd_cmt_tag_t1[port*TAG_W+:TAG_W]][HIST_W+:FOLD_W]);
  end

  for (genvar age = 0; age < 3; age++) begin : g_old
    a_old_ckpt :
    assert property (@(posedge clk) disable iff (!rst_n)
        pn_itrk_occ_q > PTR_W'(age) |->
        pn_itrk_old_ckpt[age*CKPT_W+:CKPT_W] == ckpt_shadow[TAG_W'(head_tag+age)]);
  end

  a_sqa_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itrk_live_q[pn_isqa_tag] |-> pn_itrk_sqa_ckpt == ckpt_shadow[pn_isqa_tag] &&
      pn_itrk_sqa_final == final_shadow[pn_isqa_tag]);

  // COVERAGE
  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) pn_itrk_occ_q == PTR_W'(RING));

  c_full_keep_all :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_itrk_occ_q == PTR_W'(RING) && pn_ircv_rollback && pn_ircv_keep == PTR_W'(RING));

  c_keep_none :
  cover property (@(posedge clk) disable iff (!rst_n) pn_ircv_rollback && pn_ircv_keep == '0);

  c_two_takes :
  cover property (@(posedge clk) disable iff (!rst_n) pn_itrk_cmt_take[1]);

  c_takes_in_rollback :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_rollback && pn_itrk_cmt_take[1] && pn_ircv_keep == takes);

  c_fix_of_committing :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_fix_valid && pn_itrk_cmt_take[0] && PTR_W'(fix_age) < takes);

  c_stale_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_icmt_valid[0] && pn_icmt_ready && !pn_itrk_live_q[commit_tag0]);

  c_head_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) pn_itrk_head_q[TAG_W] != $past(
      pn_itrk_head_q[TAG_W]
  ));

endmodule

bind pn_itrk pn_itrk_chk #(
    .T0_W  (T0_W),
    .NT    (NT),
    .TAB_W (TAB_W),
    .RING_W(RING_W),
    .UQ_W  (UQ_W)
) u_pn_itrk_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pn_ireq_alloc_p1      (pn_ireq_alloc_p1),
    .pn_ireq_pc_p1         (pn_ireq_pc_p1),
    .pn_itab_hit_p1        (pn_itab_hit_p1),
    .pn_itab_chunk_p1      (pn_itab_chunk_p1),
    .pn_itab_prov_p1       (pn_itab_prov_p1),
    .pn_itab_alt_p1        (pn_itab_alt_p1),
    .pn_itab_prov_target_p1(pn_itab_prov_target_p1),
    .pn_itab_prov_ctr_p1   (pn_itab_prov_ctr_p1),
    .pn_itab_alt_target_p1 (pn_itab_alt_target_p1),
    .pn_ircv_sph_q         (pn_ircv_sph_q),
    .pn_ircv_fold_q        (pn_ircv_fold_q),
    .pn_icmt_valid         (pn_icmt_valid),
    .pn_icmt_tag           (pn_icmt_tag),
    .pn_icmt_ready         (pn_icmt_ready),
    .pn_ircv_rollback      (pn_ircv_rollback),
    .pn_ircv_keep          (pn_ircv_keep),
    .pn_ircv_fix_valid     (pn_ircv_fix_valid),
    .pn_ircv_fix_tag       (pn_ircv_fix_tag),
    .pn_ircv_fix_chunk     (pn_ircv_fix_chunk),
    .pn_ires_tag           (pn_ires_tag),
    .pn_isqa_tag           (pn_isqa_tag),
    .pn_iupd_cmt_tag_t1    (pn_iupd_cmt_tag_t1),
    .pn_itrk_tail_q        (pn_itrk_tail_q),
    .pn_itrk_head_q        (pn_itrk_head_q),
    .pn_itrk_occ_q         (pn_itrk_occ_q),
    .pn_itrk_occ_d         (pn_itrk_occ_d),
    .pn_itrk_live_q        (pn_itrk_live_q),
    .pn_itrk_cmt_take      (pn_itrk_cmt_take),
    .pn_itrk_cmt_final     (pn_itrk_cmt_final),
    .pn_itrk_res_ckpt      (pn_itrk_res_ckpt),
    .pn_itrk_sqa_ckpt      (pn_itrk_sqa_ckpt),
    .pn_itrk_sqa_final     (pn_itrk_sqa_final),
    .pn_itrk_old_ckpt      (pn_itrk_old_ckpt),
    .pn_itrk_rec_t1        (pn_itrk_rec_t1),
    .pn_itrk_fold_t1       (pn_itrk_fold_t1)
);
