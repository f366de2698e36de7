module pn_req_chk #(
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

  `include "pn_params.vh"

  input logic clk;
  input logic rst_n;
  input logic pn_req_valid_p0;
  input logic pn_req_ready_p0;
  input logic [ADDR_W-1:0] pn_req_addr_p0;
  input logic [1:0] pn_req_slot_valid_p0;
  input logic [2*OFS_W-1:0] pn_req_slot_offset_p0;
  input logic pn_rsp_valid_p2;
  input logic [1:0] pn_rsp_slot_valid_p2;
  input logic [1:0] pn_rsp_taken_p2;
  input logic [2*SUM_W-1:0] pn_rsp_y_p2;
  input logic [2*TAG_W-1:0] pn_rsp_tag_p2;
  input logic [H-1:0] pn_rsp_hist_p2;
  input logic pn_req_fire_p0;
  input logic [1:0] pn_req_rvalid_p0;
  input logic [2*LOG2N-1:0] pn_req_row_p0;
  input logic pn_req_valid_p1;
  input logic [1:0] pn_req_svalid_p1;
  input logic [2*LOG2N-1:0] pn_req_row_p1;
  input logic pn_wgt_sweep;
  input logic pn_trk_room_q;
  input logic pn_rcv_room;
  input logic pn_rcv_kill_p1;
  input logic [1:0] pn_sum_live_p1;
  input logic [1:0] pn_sum_dir_p1;
  input logic [2*SUM_W-1:0] pn_sum_y_p1;
  input logic [H-1:0] pn_sum_hist_p1;
  input logic [2*TAG_W-1:0] pn_trk_tag_p1;

  localparam integer PC_W = ADDR_W - 1;

  // Row hash, bit by bit
  function automatic logic [LOG2N-1:0] hash(input logic [PC_W:1] pc);
    logic [LOG2N-1:0] row = '0;
    for (int b = 1; b <= PC_W; b++) row[(b-1)%LOG2N] ^= pc[b];
    return row;
  endfunction

  wire [PC_W:1] pc_0 = {pn_req_addr_p0[ADDR_W-1:BLK_LSB], pn_req_slot_offset_p0[0+:OFS_W]};
  wire [PC_W:1] pc_1 = {pn_req_addr_p0[ADDR_W-1:BLK_LSB], pn_req_slot_offset_p0[OFS_W+:OFS_W]};
  wire [LOG2N-1:0] row_0 = pn_req_row_p0[0+:LOG2N];
  wire [LOG2N-1:0] row_1 = pn_req_row_p0[LOG2N+:LOG2N];
  wire [LOG2N-1:0] hash_0 = hash(pc_0);
  wire [LOG2N-1:0] hash_1 = hash(pc_1);
  wire clash = pn_req_slot_valid_p0 == 2'b11 && hash_1[SUB_W-1:0] == hash_0[SUB_W-1:0];

  // RESET
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pn_req_ready_p0 && !pn_req_fire_p0);

  a_response_zero_in_reset :
  assert property (@(posedge clk)
      !rst_n ##1 !rst_n |-> !pn_rsp_valid_p2 && pn_rsp_slot_valid_p2 == 2'b00 && pn_rsp_taken_p2 == 2'b00 &&
      pn_rsp_y_p2 == '0 && pn_rsp_tag_p2 == '0 && pn_rsp_hist_p2 == '0);

  a_ready_low_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_wgt_sweep && !pn_rcv_room |-> !pn_req_ready_p0);

  a_ready_terms :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_req_ready_p0 == ((pn_trk_room_q && !pn_wgt_sweep) || pn_rcv_room));

  // REQUEST RULES
  m_slot_order :
  assume property (@(posedge clk) disable iff (!rst_n)
      pn_req_valid_p0 && pn_req_slot_valid_p0[1] |->
      pn_req_slot_valid_p0[0] &&
      pn_req_slot_offset_p0[OFS_W+:OFS_W] > pn_req_slot_offset_p0[0+:OFS_W]);

  a_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_req_fire_p0 == (pn_req_valid_p0 && pn_req_ready_p0));

  a_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_req_rvalid_p0 == (pn_req_slot_valid_p0 & {2{pn_req_fire_p0}}));

  a_row_0 :
  assert property (@(posedge clk) disable iff (!rst_n) pn_req_rvalid_p0[0] |-> row_0 == hash_0);

  // Row hash, delivered size
  if (LOG2N == 10) begin : g_row_fields
    wire [9:0] fields_0 = pc_0[10:1] ^ pc_0[20:11] ^ pc_0[30:21] ^ {2'b00, pc_0[38:31]};

    a_row_0_fields :
    assert property (@(posedge clk) disable iff (!rst_n) pn_req_rvalid_p0[0] |-> row_0 == fields_0);
  end

  a_row_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_req_rvalid_p0[1] |-> row_1 == (clash ? hash_1 ^ LOG2N'(1) : hash_1));

  a_sub_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_req_rvalid_p0 == 2'b11 |-> row_1[SUB_W-1:0] != row_0[SUB_W-1:0]);

  // P1 STAGE
  a_p1_follows_fire :
  assert property (@(posedge clk) disable iff (!rst_n) pn_req_valid_p1 == $past(pn_req_fire_p0));

  a_p1_contents :
  assert property (@(posedge clk) disable iff (!rst_n) pn_req_fire_p0 |=> pn_req_svalid_p1 == $past(
      pn_req_slot_valid_p0
  ) && pn_req_row_p1 == $past(
      pn_req_row_p0
  ));

  // RESPONSE
  a_response_after_acceptance :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_req_fire_p0 ##1 !pn_rcv_kill_p1 |=> pn_rsp_valid_p2);

  a_response_only_after_acceptance :
  assert property (@(posedge clk) disable iff (!rst_n) pn_rsp_valid_p2 |-> $past(
      pn_req_fire_p0, 2
  ) && !$past(
      pn_rcv_kill_p1
  ));

  a_killed_not_answered :
  assert property (@(posedge clk) disable iff (!rst_n) pn_rcv_kill_p1 |=> !pn_rsp_valid_p2);

  a_slots_need_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_rsp_slot_valid_p2 != 2'b00 |-> pn_rsp_valid_p2);

  a_slot_0_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_rsp_valid_p2 |-> pn_rsp_slot_valid_p2[0] == $past(
      pn_req_svalid_p1[0]
  ));

  a_slot_1_after_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_rsp_slot_valid_p2[0] && pn_rsp_taken_p2[0] |-> !pn_rsp_slot_valid_p2[1]);

  a_slot_1_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_rsp_valid_p2 |->
      pn_rsp_slot_valid_p2[1] == ($past(
      pn_req_svalid_p1[1]
  ) && !pn_rsp_taken_p2[0]));

  a_response_hist :
  assert property (@(posedge clk) disable iff (!rst_n) pn_rsp_valid_p2 |-> pn_rsp_hist_p2 == $past(
      pn_sum_hist_p1
  ));

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    a_response_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        pn_rsp_slot_valid_p2[slot] |->
        pn_rsp_taken_p2[slot] == $past(
        pn_sum_dir_p1[slot]
    ) && pn_rsp_y_p2[slot*SUM_W+:SUM_W] == $past(
        pn_sum_y_p1[slot*SUM_W+:SUM_W]
    ) && pn_rsp_tag_p2[slot*TAG_W+:TAG_W] == $past(
        pn_trk_tag_p1[slot*TAG_W+:TAG_W]
    ));
  end

endmodule

bind pn_req pn_req_chk #(
    .H     (H),
    .LOG2N (LOG2N),
    .RING_W(RING_W),
    .UQ_W  (UQ_W)
) u_pn_req_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pn_req_valid_p0      (pn_req_valid_p0),
    .pn_req_ready_p0      (pn_req_ready_p0),
    .pn_req_addr_p0       (pn_req_addr_p0),
    .pn_req_slot_valid_p0 (pn_req_slot_valid_p0),
    .pn_req_slot_offset_p0(pn_req_slot_offset_p0),
    .pn_rsp_valid_p2      (pn_rsp_valid_p2),
    .pn_rsp_slot_valid_p2 (pn_rsp_slot_valid_p2),
    .pn_rsp_taken_p2      (pn_rsp_taken_p2),
    .pn_rsp_y_p2          (pn_rsp_y_p2),
    .pn_rsp_tag_p2        (pn_rsp_tag_p2),
    .pn_rsp_hist_p2       (pn_rsp_hist_p2),
    .pn_req_fire_p0       (pn_req_fire_p0),
    .pn_req_rvalid_p0     (pn_req_rvalid_p0),
    .pn_req_row_p0        (pn_req_row_p0),
    .pn_req_valid_p1      (pn_req_valid_p1),
    .pn_req_svalid_p1     (pn_req_svalid_p1),
    .pn_req_row_p1        (pn_req_row_p1),
    .pn_wgt_sweep         (pn_wgt_sweep),
    .pn_trk_room_q        (pn_trk_room_q),
    .pn_rcv_room          (pn_rcv_room),
    .pn_rcv_kill_p1       (pn_rcv_kill_p1),
    .pn_sum_live_p1       (pn_sum_live_p1),
    .pn_sum_dir_p1        (pn_sum_dir_p1),
    .pn_sum_y_p1          (pn_sum_y_p1),
    .pn_sum_hist_p1       (pn_sum_hist_p1),
    .pn_trk_tag_p1        (pn_trk_tag_p1)
);
