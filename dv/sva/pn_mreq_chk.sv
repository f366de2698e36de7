module pn_mreq_chk #(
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
    pn_mreq_store_d2,
    pn_mreq_valid_d1
);

  `include "pn_mdp_params.vh"

  input logic clk;
  input logic rst_n;
  input logic pn_mreq_valid_d0;
  input logic pn_mreq_ready_d0;
  input logic [SLOTS-1:0] pn_mreq_slot_valid_d0;
  input logic [SLOTS-1:0] pn_mreq_slot_store_d0;
  input logic [SLOTS*PC_W-1:0] pn_mreq_slot_pc_d0;
  input logic [SLOTS*STAG_W-1:0] pn_mreq_slot_tag_d0;
  input logic pn_msquash_valid;
  input logic pn_mflush;
  input logic [SLOTS-1:0] pn_mtrk_wait_d1;
  input logic [SLOTS*STAG_W-1:0] pn_mtrk_tag_d1;
  input logic pn_mrsp_valid_d2;
  input logic [SLOTS-1:0] pn_mrsp_slot_valid_d2;
  input logic [SLOTS-1:0] pn_mrsp_wait_d2;
  input logic [SLOTS*STAG_W-1:0] pn_mrsp_tag_d2;
  input logic [SLOTS-1:0] pn_mreq_rd_en_d0;
  input logic [SLOTS*SSIT_W-1:0] pn_mreq_index_d0;
  input logic pn_mreq_live_d1;
  input logic [SLOTS-1:0] pn_mreq_slot_valid_d1;
  input logic [SLOTS-1:0] pn_mreq_slot_store_d1;
  input logic [SLOTS*STAG_W-1:0] pn_mreq_slot_tag_d1;
  input logic [SLOTS-1:0] pn_mreq_store_d2;
  input logic pn_mreq_valid_d1;

  // XOR of the SSIT_W-bit fields of a PC, cut from bit 0 upwards
  function automatic logic [SSIT_W-1:0] fold(input logic [PC_W-1:0] pc);
    logic [63:0] rest = 64'(pc);
    logic [SSIT_W-1:0] result = '0;
    while (rest != 0) begin
      result ^= SSIT_W'(rest);
      rest = rest >> SSIT_W;
    end
    return result;
  endfunction

  wire fire = pn_mreq_valid_d0 && pn_mreq_ready_d0;
  wire kill = pn_msquash_valid || pn_mflush;

  // The first edge is left out, because from a random start the flops take
  // a reset that was low before time zero only at that edge.
  bit  after_first_edge;
  always @(posedge clk) after_first_edge <= 1'b1;

  // RESET
  a_zero_in_reset :
  assert property (@(posedge clk)
      after_first_edge && !rst_n |-> !pn_mreq_ready_d0 && pn_mreq_rd_en_d0 == '0 &&
      !pn_mreq_live_d1 && !pn_mrsp_valid_d2 && pn_mrsp_slot_valid_d2 == '0 &&
      pn_mrsp_wait_d2 == '0 && pn_mrsp_tag_d2 == '0 && pn_mreq_store_d2 == '0);

  // READY
  a_ready_low_first_cycle :
  assert property (@(posedge clk) after_first_edge && rst_n && !$past(rst_n) |-> !pn_mreq_ready_d0);

  a_ready_high_after :
  assert property (@(posedge clk) rst_n === 1'b1 && $past(rst_n) === 1'b1 |-> pn_mreq_ready_d0);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {
        pn_mreq_ready_d0,
        pn_mreq_rd_en_d0,
        pn_mreq_live_d1,
        pn_mreq_slot_valid_d1,
        pn_mreq_slot_store_d1,
        pn_mrsp_valid_d2,
        pn_mrsp_slot_valid_d2,
        pn_mrsp_wait_d2,
        pn_mrsp_tag_d2,
        pn_mreq_store_d2
      }
  ));

  // D0
  a_read_enables :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_mreq_rd_en_d0 == ({SLOTS{fire}} & pn_mreq_slot_valid_d0));

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    a_index :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        pn_mreq_rd_en_d0[k] |-> pn_mreq_index_d0[k*SSIT_W+:SSIT_W] ==
        fold(
        pn_mreq_slot_pc_d0[k*PC_W+:PC_W]
    ));

    a_tag_carried :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        fire |=> pn_mreq_slot_tag_d1[k*STAG_W+:STAG_W] == $past(
        pn_mreq_slot_tag_d0[k*STAG_W+:STAG_W]
    ));

    a_wait_tag :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        pn_mrsp_wait_d2[k] |-> pn_mrsp_tag_d2[k*STAG_W+:STAG_W] == $past(
        pn_mtrk_tag_d1[k*STAG_W+:STAG_W]
    ));

    a_no_wait_tag_zero :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        !pn_mrsp_wait_d2[k] |-> pn_mrsp_tag_d2[k*STAG_W+:STAG_W] == '0);
  end

  // D1
  a_d1_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> pn_mreq_valid_d1 == $past(
      fire
  ));

  a_d1_slots :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> pn_mreq_slot_valid_d1 == $past(
      pn_mreq_rd_en_d0
  ) && pn_mreq_slot_store_d1 == $past(
      pn_mreq_rd_en_d0 & pn_mreq_slot_store_d0
  ));

  a_live :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_mreq_live_d1 == (pn_mreq_valid_d1 && !kill));

  // ANSWER
  a_answer_after_acceptance :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) fire ##1 !kill |=> pn_mrsp_valid_d2);

  a_answer_only_after_acceptance :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pn_mrsp_valid_d2 |-> $past(
      fire, 2
  ) && !$past(
      kill
  ) && $past(
      rst_n
  ));

  a_kill :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) kill |=> !pn_mrsp_valid_d2);

  a_answer_slots :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> pn_mrsp_slot_valid_d2 == $past(
      {SLOTS{pn_mreq_live_d1}} & pn_mreq_slot_valid_d1
  ));

  a_answer_wait :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> pn_mrsp_wait_d2 == (pn_mrsp_slot_valid_d2 & $past(
      pn_mtrk_wait_d1
  )));

  a_answer_store :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> pn_mreq_store_d2 == (pn_mrsp_slot_valid_d2 & $past(
      pn_mreq_slot_store_d1
  )));

  a_zero_without_answer :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !pn_mrsp_valid_d2 |-> pn_mrsp_slot_valid_d2 == '0 && pn_mrsp_wait_d2 == '0 &&
      pn_mrsp_tag_d2 == '0 && pn_mreq_store_d2 == '0);

  a_zero_without_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (pn_mrsp_wait_d2 & ~pn_mrsp_slot_valid_d2) == '0 &&
      (pn_mreq_store_d2 & ~pn_mrsp_slot_valid_d2) == '0);

  // COVERAGE
  c_squash_kill :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) pn_mreq_valid_d1 && pn_msquash_valid);
  c_flush_kill :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) pn_mreq_valid_d1 && pn_mflush);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) fire ##1 fire ##1 fire);
  c_full_wait :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) &pn_mrsp_wait_d2);

endmodule

bind pn_mreq pn_mreq_chk #(
    .SLOTS (SLOTS),
    .SSIT_W(SSIT_W),
    .SSID_W(SSID_W),
    .SQ_W  (SQ_W),
    .VQ_W  (VQ_W)
) u_pn_mreq_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pn_mreq_valid_d0     (pn_mreq_valid_d0),
    .pn_mreq_ready_d0     (pn_mreq_ready_d0),
    .pn_mreq_slot_valid_d0(pn_mreq_slot_valid_d0),
    .pn_mreq_slot_store_d0(pn_mreq_slot_store_d0),
    .pn_mreq_slot_pc_d0   (pn_mreq_slot_pc_d0),
    .pn_mreq_slot_tag_d0  (pn_mreq_slot_tag_d0),
    .pn_msquash_valid     (pn_msquash_valid),
    .pn_mflush            (pn_mflush),
    .pn_mtrk_wait_d1      (pn_mtrk_wait_d1),
    .pn_mtrk_tag_d1       (pn_mtrk_tag_d1),
    .pn_mrsp_valid_d2     (pn_mrsp_valid_d2),
    .pn_mrsp_slot_valid_d2(pn_mrsp_slot_valid_d2),
    .pn_mrsp_wait_d2      (pn_mrsp_wait_d2),
    .pn_mrsp_tag_d2       (pn_mrsp_tag_d2),
    .pn_mreq_rd_en_d0     (pn_mreq_rd_en_d0),
    .pn_mreq_index_d0     (pn_mreq_index_d0),
    .pn_mreq_live_d1      (pn_mreq_live_d1),
    .pn_mreq_slot_valid_d1(pn_mreq_slot_valid_d1),
    .pn_mreq_slot_store_d1(pn_mreq_slot_store_d1),
    .pn_mreq_slot_tag_d1  (pn_mreq_slot_tag_d1),
    .pn_mreq_store_d2     (pn_mreq_store_d2),
    .pn_mreq_valid_d1     (pn_mreq_valid_d1)
);
