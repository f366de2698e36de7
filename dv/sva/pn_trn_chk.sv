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
    pn_trk_live_q,
    pn_trn_valid_t1,
    pn_trn_push_first_t1,
    pn_trn_push_second_t1,
    pn_trn_wr_q,
    pn_trn_free_q,
    pn_trn_free_next,
    pn_trn_take_q,
    pn_trn_op_valid_q,
    pn_trn_op_entry_q,
    pn_wgt_op_take,
    pn_wgt_wait_q,
    pn_trn_uq_level_next
);

  `include "pn_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [1:0] pn_cmt_valid;
  input logic pn_cmt_ready;
  input logic [2*TAG_W-1:0] pn_cmt_tag;
  input logic pn_wgt_sweep;
  input logic [1:0] pn_trn_cmt_fire_t0;
  input logic [1:0] pn_trk_live_q;
  input logic [1:0] pn_trn_valid_t1;
  input logic pn_trn_push_first_t1;
  input logic pn_trn_push_second_t1;
  input logic [UQ_W:0] pn_trn_wr_q;
  input logic [UQ_W:0] pn_trn_free_q;
  input logic [UQ_W:0] pn_trn_free_next;
  input logic [BANKS*(UQ_W+1)-1:0] pn_trn_take_q;
  input logic [2*BANKS-1:0] pn_trn_op_valid_q;
  input logic [2*BANKS*UQ_W-1:0] pn_trn_op_entry_q;
  input logic [2*BANKS-1:0] pn_wgt_op_take;
  input logic [BANKS*UQ-1:0] pn_wgt_wait_q;
  input logic [UQ_W:0] pn_trn_uq_level_next;

  // COMMIT PORT
  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) pn_cmt_valid[1] |-> pn_cmt_valid[0]);

  a_ready_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) pn_wgt_sweep |-> !pn_cmt_ready);

  // A slot without a live tag transfers and is dropped.
  a_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_trn_cmt_fire_t0 == ({pn_cmt_valid[1] & pn_cmt_valid[0], pn_cmt_valid[0]} & {2{pn_cmt_ready}} &
      pn_trk_live_q));

  a_live_order :
  assert property (@(posedge clk) disable iff (!rst_n) pn_trk_live_q[1] |-> pn_trk_live_q[0]);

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
  wire [UQ_W:0] queue_level = pn_trn_wr_q - pn_trn_free_q;
  wire [UQ_W+2:0] level = {2'b00, queue_level};

  a_level_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> queue_level == $past(pn_trn_uq_level_next));
  wire [UQ_W+2:0] in_flight = (UQ_W + 3)'(pn_trn_valid_t1[0]) + (UQ_W + 3)'(pn_trn_valid_t1[1]) +
      (UQ_W + 3)'(pn_trn_cmt_fire_t0[0]) + (UQ_W + 3)'(pn_trn_cmt_fire_t0[1]);
  wire [UQ_W+2:0] pushes = (UQ_W + 3)'(pn_trn_push_first_t1) + (UQ_W + 3)'(pn_trn_push_second_t1);

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) level <= (UQ_W + 3)'(UQ));

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) level + in_flight <= (UQ_W + 3)'(UQ));

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) level + pushes <= (UQ_W + 3)'(UQ));

  a_push_order :
  assert property (@(posedge clk) disable iff (!rst_n) pn_trn_push_second_t1 |-> pn_trn_push_first_t1);

  a_push_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pushes <= (UQ_W + 3)'(pn_trn_valid_t1[0]) + (UQ_W + 3)'(pn_trn_valid_t1[1]));

  // OP STAGES
  // A lane's take pointer lies between the free and write pointers, and its
  // stage holds pushed ops only.
  wire [UQ_W:0] freed = pn_trn_free_next - pn_trn_free_q;

  genvar j;
  genvar q;
  generate
    for (j = 0; j < BANKS; j++) begin : g_lane
      wire [UQ_W:0] take = pn_trn_take_q[j*(UQ_W+1)+:UQ_W+1];
      wire [UQ_W:0] past = take - pn_trn_free_q;
      wire [UQ_W:0] pending = pn_trn_wr_q - take;
      wire [UQ_W:0] held = (UQ_W + 1)'(pn_trn_op_valid_q[2*j]) +
          (UQ_W + 1)'(pn_trn_op_valid_q[2*j+1]);

      a_op_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          pn_trn_op_valid_q[2*j+1] |-> pn_trn_op_valid_q[2*j]);

      a_take_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          pn_wgt_op_take[2*j+1] |-> pn_wgt_op_take[2*j]);

      a_take_valid_0 :
      assert property (@(posedge clk) disable iff (!rst_n)
          pn_wgt_op_take[2*j] |-> pn_trn_op_valid_q[2*j]);

      a_take_valid_1 :
      assert property (@(posedge clk) disable iff (!rst_n)
          pn_wgt_op_take[2*j+1] |-> pn_trn_op_valid_q[2*j+1]);

      a_entry_take :
      assert property (@(posedge clk) disable iff (!rst_n)
          pn_trn_op_entry_q[(2*j)*UQ_W+:UQ_W] == take[UQ_W-1:0]);

      a_entry_next :
      assert property (@(posedge clk) disable iff (!rst_n)
          pn_trn_op_entry_q[(2*j+1)*UQ_W+:UQ_W] == pn_trn_op_entry_q[(2*j)*UQ_W+:UQ_W] + UQ_W'(1));

      a_take_window :
      assert property (@(posedge clk) disable iff (!rst_n) past <= queue_level);

      a_stage_pushed :
      assert property (@(posedge clk) disable iff (!rst_n) held <= pending);

      // FREEING
      // Only taken ops freed
      a_free_taken :
      assert property (@(posedge clk) disable iff (!rst_n) freed <= past);

      // Waits on entries in use
      for (q = 0; q < UQ; q++) begin : g_wait
        wire [UQ_W-1:0] offset = UQ_W'(q) - pn_trn_free_q[UQ_W-1:0];

        a_wait_window :
        assert property (@(posedge clk) disable iff (!rst_n)
            pn_wgt_wait_q[j*UQ+q] |-> (UQ_W + 1)'(offset) < past);

        a_free_wait :
        assert property (@(posedge clk) disable iff (!rst_n)
            pn_wgt_wait_q[j*UQ+q] |-> (UQ_W + 1)'(offset) >= freed);
      end
    end
  endgenerate

  a_free_two :
  assert property (@(posedge clk) disable iff (!rst_n) freed <= (UQ_W + 1)'(2));

endmodule

bind pn_trn pn_trn_chk #(
    .H     (H),
    .LOG2N (LOG2N),
    .RING_W(RING_W),
    .UQ_W  (UQ_W)
) u_pn_trn_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pn_cmt_valid         (pn_cmt_valid),
    .pn_cmt_ready         (pn_cmt_ready),
    .pn_cmt_tag           (pn_cmt_tag),
    .pn_wgt_sweep         (pn_wgt_sweep),
    .pn_trn_cmt_fire_t0   (pn_trn_cmt_fire_t0),
    .pn_trk_live_q        (pn_trk_live_q),
    .pn_trn_valid_t1      (pn_trn_valid_t1),
    .pn_trn_push_first_t1 (pn_trn_push_first_t1),
    .pn_trn_push_second_t1(pn_trn_push_second_t1),
    .pn_trn_wr_q          (pn_trn_wr_q),
    .pn_trn_free_q        (pn_trn_free_q),
    .pn_trn_free_next     (pn_trn_free_next),
    .pn_trn_take_q        (pn_trn_take_q),
    .pn_trn_op_valid_q    (pn_trn_op_valid_q),
    .pn_trn_op_entry_q    (pn_trn_op_entry_q),
    .pn_wgt_op_take       (pn_wgt_op_take),
    .pn_wgt_wait_q        (pn_wgt_wait_q),
    .pn_trn_uq_level_next (pn_trn_uq_level_next)
);
