// Assertions on the training unit, bound into every pn_trn.

module pn_trn_chk #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4
) (
    clk,
    rst_n,
    pn_cmt_valid,
    pn_cmt_ready,
    pn_cmt_tag,
    pn_wgt_sweep,
    pn_trn_cmt_fire_t0,
    pn_trn_valid_t1,
    pn_trn_push_a_t1,
    pn_trn_push_b_t1,
    pn_trn_wr_q,
    pn_trn_op_valid,
    pn_trn_op_entry,
    pn_wgt_op_take,
    pn_wgt_op_done,
    pn_trn_uq_level
);

  `include "pn_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [1:0] pn_cmt_valid;
  input logic pn_cmt_ready;
  input logic [2*TAG_W-1:0] pn_cmt_tag;
  input logic pn_wgt_sweep;
  input logic [1:0] pn_trn_cmt_fire_t0;
  input logic [1:0] pn_trn_valid_t1;
  input logic pn_trn_push_a_t1;
  input logic pn_trn_push_b_t1;
  input logic [UQ_W-1:0] pn_trn_wr_q;  // entry bits of the write pointer
  input logic [2*BANKS-1:0] pn_trn_op_valid;
  input logic [2*BANKS*UQ_W-1:0] pn_trn_op_entry;
  input logic [2*BANKS-1:0] pn_wgt_op_take;
  input logic [BANKS*UQ-1:0] pn_wgt_op_done;
  input logic [UQ_W:0] pn_trn_uq_level;

  // COMMIT PORT
  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) pn_cmt_valid[1] |-> pn_cmt_valid[0]);

  a_ready_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) pn_wgt_sweep |-> !pn_cmt_ready);

  a_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_trn_cmt_fire_t0 == ({pn_cmt_valid[1] & pn_cmt_valid[0], pn_cmt_valid[0]} & {2{pn_cmt_ready}}));

  // Committed tags are consecutive, because squashed tags are reused at once.
  logic [TAG_W-1:0] next_tag;
  wire  [TAG_W-1:0] tag_0 = pn_cmt_tag[0+:TAG_W];
  wire  [TAG_W-1:0] tag_1 = pn_cmt_tag[TAG_W+:TAG_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_tag <= '0;
    else if (pn_trn_cmt_fire_t0[1]) next_tag <= next_tag + TAG_W'(2);
    else if (pn_trn_cmt_fire_t0[0]) next_tag <= next_tag + TAG_W'(1);
  end

  a_tag_0 :
  assert property (@(posedge clk) disable iff (!rst_n) pn_trn_cmt_fire_t0[0] |-> tag_0 == next_tag);

  a_tag_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_trn_cmt_fire_t0[1] |-> tag_1 == next_tag + TAG_W'(1));

  // CREDITS
  wire [UQ_W+2:0] level = {2'b00, pn_trn_uq_level};
  wire [UQ_W+2:0] in_flight = (UQ_W + 3)'(pn_trn_valid_t1[0]) + (UQ_W + 3)'(pn_trn_valid_t1[1]) +
      (UQ_W + 3)'(pn_trn_cmt_fire_t0[0]) + (UQ_W + 3)'(pn_trn_cmt_fire_t0[1]);
  wire [UQ_W+2:0] pushes = (UQ_W + 3)'(pn_trn_push_a_t1) + (UQ_W + 3)'(pn_trn_push_b_t1);

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) level <= (UQ_W + 3)'(UQ));

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) level + in_flight <= (UQ_W + 3)'(UQ));

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) level + pushes <= (UQ_W + 3)'(UQ));

  a_push_order :
  assert property (@(posedge clk) disable iff (!rst_n) pn_trn_push_b_t1 |-> pn_trn_push_a_t1);

  a_push_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pushes <= (UQ_W + 3)'(pn_trn_valid_t1[0]) + (UQ_W + 3)'(pn_trn_valid_t1[1]));

  // OP STREAMS
  genvar j;
  generate
    for (j = 0; j < BANKS; j++) begin : g_lane
      a_op_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          pn_trn_op_valid[2*j+1] |-> pn_trn_op_valid[2*j]);

      a_take_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          pn_wgt_op_take[2*j+1] |-> pn_wgt_op_take[2*j]);

      a_take_valid_0 :
      assert property (@(posedge clk) disable iff (!rst_n)
          pn_wgt_op_take[2*j] |-> pn_trn_op_valid[2*j]);

      a_take_valid_1 :
      assert property (@(posedge clk) disable iff (!rst_n)
          pn_wgt_op_take[2*j+1] |-> pn_trn_op_valid[2*j+1]);

      a_entry_next :
      assert property (@(posedge clk) disable iff (!rst_n)
          pn_trn_op_entry[(2*j+1)*UQ_W+:UQ_W] == pn_trn_op_entry[(2*j)*UQ_W+:UQ_W] + UQ_W'(1));
    end
  endgenerate

  // TAKE-EFFECT REPORTS
  // One report is owed per lane for every push; it clears when the report arrives.
  logic [BANKS*UQ-1:0] owed;
  logic [UQ-1:0] push_entries;
  logic [BANKS*UQ-1:0] push_mask;

  always_comb begin
    push_entries = '0;
    if (pn_trn_push_a_t1) push_entries[pn_trn_wr_q] = 1'b1;
    if (pn_trn_push_b_t1) push_entries[pn_trn_wr_q+UQ_W'(1)] = 1'b1;
    push_mask = {BANKS{push_entries}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owed <= '0;
    else owed <= (owed & ~pn_wgt_op_done) | push_mask;
  end

  a_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) (pn_wgt_op_done & ~owed) == '0);

  a_push_settled :
  assert property (@(posedge clk) disable iff (!rst_n) (push_mask & owed) == '0);

endmodule

bind pn_trn pn_trn_chk #(
    .H     (H),
    .LOG2N (LOG2N),
    .RING_W(RING_W),
    .UQ_W  (UQ_W)
) u_pn_trn_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .pn_cmt_valid      (pn_cmt_valid),
    .pn_cmt_ready      (pn_cmt_ready),
    .pn_cmt_tag        (pn_cmt_tag),
    .pn_wgt_sweep      (pn_wgt_sweep),
    .pn_trn_cmt_fire_t0(pn_trn_cmt_fire_t0),
    .pn_trn_valid_t1   (pn_trn_valid_t1),
    .pn_trn_push_a_t1  (pn_trn_push_a_t1),
    .pn_trn_push_b_t1  (pn_trn_push_b_t1),
    .pn_trn_wr_q       (pn_trn_wr_q[UQ_W-1:0]),
    .pn_trn_op_valid   (pn_trn_op_valid),
    .pn_trn_op_entry   (pn_trn_op_entry),
    .pn_wgt_op_take    (pn_wgt_op_take),
    .pn_wgt_op_done    (pn_wgt_op_done),
    .pn_trn_uq_level   (pn_trn_uq_level)
);
