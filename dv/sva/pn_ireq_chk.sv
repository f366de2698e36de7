module pn_ireq_chk #(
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
    pn_ireq_pc_p1,
    pn_ireq_ready_q,
    pn_ireq_valid_p1,
    pn_ireq_slot_valid_p1
);

  `include "pn_itp_params.vh"

  input logic clk;
  input logic rst_n;
  input logic pn_ireq_valid_p0;
  input logic pn_ireq_ready_p0;
  input logic [ADDR_W-1:0] pn_ireq_addr_p0;
  input logic pn_ireq_slot_valid_p0;
  input logic [OFS_W-1:0] pn_ireq_slot_offset_p0;
  input logic pn_irsp_valid_p2;
  input logic pn_irsp_slot_valid_p2;
  input logic pn_irsp_hit_p2;
  input logic [TGT_W-1:0] pn_irsp_target_p2;
  input logic pn_irsp_strong_p2;
  input logic [TAG_W-1:0] pn_irsp_tag_p2;
  input logic pn_iflush;
  input logic pn_itab_sweep;
  input logic [PTR_W-1:0] pn_itrk_occ_d;
  input logic [TAG_W-1:0] pn_itrk_tail_q;
  input logic pn_ircv_room;
  input logic pn_ircv_rollback;
  input logic [FOLD_W-1:0] pn_ircv_fold_d;
  input logic pn_itab_hit_p1;
  input logic [TGT_W-1:0] pn_itab_target_p1;
  input logic pn_itab_strong_p1;
  input logic pn_ireq_fire_p0;
  input logic [T0_W-1:0] pn_ireq_t0_index_p0;
  input logic [NT*TAB_W-1:0] pn_ireq_index_p0;
  input logic [NT*ITAG_W-1:0] pn_ireq_tag_p0;
  input logic pn_ireq_ind_p1;
  input logic pn_ireq_alloc_p1;
  input logic [PC_W-1:0] pn_ireq_pc_p1;
  input logic pn_ireq_ready_q;
  input logic pn_ireq_valid_p1;
  input logic pn_ireq_slot_valid_p1;

  // XOR of the w-bit fields of x, cut from bit 0 upwards
  function automatic logic [63:0] fold(input logic [63:0] x, input int width);
    logic [63:0] mask = (64'd1 << width) - 64'd1;
    logic [63:0] result = '0;
    for (int field = 0; field * width < 64; field++) result ^= (x >> (field * width)) & mask;
    return result;
  endfunction

  wire [PC_W-1:0] pc = {pn_ireq_addr_p0[ADDR_W-1:BLK_LSB], pn_ireq_slot_offset_p0};
  wire [63:0] pc_wide = 64'(pc);
  wire enter = pn_ireq_fire_p0 && !pn_iflush;

  // The first edge is left out, because from a random start the flops take
  // a reset that was low before time zero only at that edge.
  bit after_first_edge;
  always @(posedge clk) after_first_edge <= 1'b1;

  // RESET AND SWEEP
  a_ready_low_in_reset :
  assert property (@(posedge clk) after_first_edge && !rst_n |-> !pn_ireq_ready_p0 && !pn_ireq_fire_p0);

  a_response_zero_in_reset :
  assert property (@(posedge clk)
      after_first_edge && !rst_n |-> !pn_irsp_valid_p2 && !pn_irsp_slot_valid_p2 &&
      !pn_irsp_hit_p2 && pn_irsp_target_p2 == '0 && !pn_irsp_strong_p2 && pn_irsp_tag_p2 == '0);

  a_ready_low_in_sweep :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pn_itab_sweep |-> !pn_ireq_ready_p0);

  // READY
  a_ready_terms :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_ireq_ready_p0 == ((pn_ireq_ready_q && !pn_itab_sweep) || pn_ircv_room));

  a_ready_register :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> pn_ireq_ready_q == ($past(
      int'(pn_itrk_occ_d) + int'(enter)
  ) + 1 <= RING));

  a_fire :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_ireq_fire_p0 == (pn_ireq_valid_p0 && pn_ireq_ready_p0));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {pn_ireq_ready_p0, pn_ireq_fire_p0, pn_irsp_valid_p2, pn_irsp_slot_valid_p2}
  ));

  // LOOKUP ADDRESSES
  a_t0_index :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_ireq_fire_p0 |-> pn_ireq_t0_index_p0 == T0_W'(fold(
      pc_wide, T0_W
  )));

  for (genvar k = 0; k < NT; k++) begin : g_table
    a_index :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        pn_ireq_fire_p0 |-> pn_ireq_index_p0[k*TAB_W+:TAB_W] ==
        (TAB_W'(fold(
        pc_wide, TAB_W
    )) ^ pn_ircv_fold_d[k*TAB_W+:TAB_W]));

    a_tag :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        pn_ireq_fire_p0 |-> pn_ireq_tag_p0[k*ITAG_W+:ITAG_W] ==
        (ITAG_W'(fold(
        pc_wide >> TAB_W, ITAG_W
    )) ^ pn_ircv_fold_d[IFOLD_W+k*ITAG_W+:ITAG_W]));
  end

  // P1
  a_p1_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> pn_ireq_valid_p1 == $past(
      enter
  ));

  a_p1_contents :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) enter |=> pn_ireq_pc_p1 == $past(
      pc
  ) && pn_ireq_slot_valid_p1 == $past(
      pn_ireq_slot_valid_p0
  ));

  a_indirect :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_ireq_ind_p1 == (pn_ireq_valid_p1 && pn_ireq_slot_valid_p1));

  a_alloc :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_ireq_alloc_p1 == (pn_ireq_ind_p1 && !pn_ircv_rollback));

  // RESPONSE
  a_response_after_acceptance :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      enter ##1 !pn_ircv_rollback |=> pn_irsp_valid_p2);

  a_response_only_after_acceptance :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pn_irsp_valid_p2 |-> $past(
      enter, 2
  ) && !$past(
      pn_ircv_rollback
  ));

  a_flush_kills_new_block :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_ireq_fire_p0 && pn_iflush |=> !pn_ireq_valid_p1 ##1 !pn_irsp_valid_p2);

  a_rollback_kills_p1 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_ircv_rollback |=> !pn_irsp_valid_p2);

  a_slot_needs_response :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_irsp_slot_valid_p2 |-> pn_irsp_valid_p2);

  a_slot_answered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> pn_irsp_slot_valid_p2 == $past(
      pn_ireq_alloc_p1
  ));

  a_slot_fields :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_irsp_slot_valid_p2 |-> pn_irsp_hit_p2 == $past(
      pn_itab_hit_p1
  ) && pn_irsp_target_p2 == $past(
      pn_itab_target_p1
  ) && pn_irsp_strong_p2 == $past(
      pn_itab_strong_p1
  ) && pn_irsp_tag_p2 == $past(
      pn_itrk_tail_q
  ));

  a_no_slot_fields_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !pn_irsp_slot_valid_p2 |-> !pn_irsp_hit_p2 && pn_irsp_target_p2 == '0 && !pn_irsp_strong_p2);

  // COVERAGE
  c_rollback_term_only :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_ireq_fire_p0 && !pn_ireq_ready_q && pn_ircv_room);
  c_flush_kill :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) pn_ireq_fire_p0 && pn_iflush);
  c_rollback_kill :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) pn_ireq_ind_p1 && pn_ircv_rollback);
  c_ring_full :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_ireq_valid_p0 && !pn_ireq_ready_p0 && !pn_itab_sweep);

endmodule

bind pn_ireq pn_ireq_chk #(
    .T0_W  (T0_W),
    .NT    (NT),
    .TAB_W (TAB_W),
    .RING_W(RING_W),
    .UQ_W  (UQ_W)
) u_pn_ireq_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pn_ireq_valid_p0      (pn_ireq_valid_p0),
    .pn_ireq_ready_p0      (pn_ireq_ready_p0),
    .pn_ireq_addr_p0       (pn_ireq_addr_p0),
    .pn_ireq_slot_valid_p0 (pn_ireq_slot_valid_p0),
    .pn_ireq_slot_offset_p0(pn_ireq_slot_offset_p0),
    .pn_irsp_valid_p2      (pn_irsp_valid_p2),
    .pn_irsp_slot_valid_p2 (pn_irsp_slot_valid_p2),
    .pn_irsp_hit_p2        (pn_irsp_hit_p2),
    .pn_irsp_target_p2     (pn_irsp_target_p2),
    .pn_irsp_strong_p2     (pn_irsp_strong_p2),
    .pn_irsp_tag_p2        (pn_irsp_tag_p2),
    .pn_iflush             (pn_iflush),
    .pn_itab_sweep         (pn_itab_sweep),
    .pn_itrk_occ_d         (pn_itrk_occ_d),
    .pn_itrk_tail_q        (pn_itrk_tail_q),
    .pn_ircv_room          (pn_ircv_room),
    .pn_ircv_rollback      (pn_ircv_rollback),
    .pn_ircv_fold_d        (pn_ircv_fold_d),
    .pn_itab_hit_p1        (pn_itab_hit_p1),
    .pn_itab_target_p1     (pn_itab_target_p1),
    .pn_itab_strong_p1     (pn_itab_strong_p1),
    .pn_ireq_fire_p0       (pn_ireq_fire_p0),
    .pn_ireq_t0_index_p0   (pn_ireq_t0_index_p0),
    .pn_ireq_index_p0      (pn_ireq_index_p0),
    .pn_ireq_tag_p0        (pn_ireq_tag_p0),
    .pn_ireq_ind_p1        (pn_ireq_ind_p1),
    .pn_ireq_alloc_p1      (pn_ireq_alloc_p1),
    .pn_ireq_pc_p1         (pn_ireq_pc_p1),
    .pn_ireq_ready_q       (pn_ireq_ready_q),
    .pn_ireq_valid_p1      (pn_ireq_valid_p1),
    .pn_ireq_slot_valid_p1 (pn_ireq_slot_valid_p1)
);
