module pn_rcv_formal #(
    parameter integer H      = 3,
    parameter integer LOG2N  = 3,
    parameter integer RING_W = 3,
    parameter integer UQ_W   = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] pn_res_valid,
    input wire [2*RING_W-1:0] pn_res_tag,
    input wire [1:0] pn_res_taken,
    input wire pn_sqa_valid,
    input wire [RING_W-1:0] pn_sqa_tag,
    input wire pn_flush,
    input wire [RING_W:0] pn_trk_head_q,
    input wire [RING_W:0] pn_trk_occ_q,
    input wire [(1<<RING_W)-1:0] pn_trk_dir_q
);

  localparam integer TAG_W = RING_W;
  localparam integer RING = 1 << RING_W;
  localparam integer PTR_W = RING_W + 1;

  wire pn_rcv_redirect;
  wire [TAG_W-1:0] pn_rcv_redirect_tag;
  wire pn_rcv_redirect_keep;
  wire pn_rcv_room;
  wire pn_rcv_flush;
  wire pn_rcv_kill_p1;
  wire pn_rcv_restore_p1;
  wire pn_rcv_flush_load_p1;

  pn_rcv #(
      .H(H),
      .LOG2N(LOG2N),
      .RING_W(RING_W),
      .UQ_W(UQ_W)
  ) u_rcv (
      .clk(clk),
      .rst_n(rst_n),
      .pn_res_valid(pn_res_valid),
      .pn_res_tag(pn_res_tag),
      .pn_res_taken(pn_res_taken),
      .pn_sqa_valid(pn_sqa_valid),
      .pn_sqa_tag(pn_sqa_tag),
      .pn_flush(pn_flush),
      .pn_trk_head_q(pn_trk_head_q),
      .pn_trk_occ_q(pn_trk_occ_q),
      .pn_trk_dir_q(pn_trk_dir_q),
      .pn_rcv_redirect(pn_rcv_redirect),
      .pn_rcv_redirect_tag(pn_rcv_redirect_tag),
      .pn_rcv_redirect_keep(pn_rcv_redirect_keep),
      .pn_rcv_room(pn_rcv_room),
      .pn_rcv_flush(pn_rcv_flush),
      .pn_rcv_kill_p1(pn_rcv_kill_p1),
      .pn_rcv_restore_p1(pn_rcv_restore_p1),
      .pn_rcv_flush_load_p1(pn_rcv_flush_load_p1)
  );

  // RESET
  // Reset is held in the first cycle and may assert again at any time.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (started || !rst_n);

  // ENVIRONMENT
  // Tags that are not live stay allowed, because the unit must ignore them.
  wire [TAG_W-1:0] tag_0 = pn_res_tag[0+:TAG_W];
  wire [TAG_W-1:0] tag_1 = pn_res_tag[TAG_W+:TAG_W];

  always @(*) begin
    assume (pn_trk_occ_q <= RING);
    assume (!(pn_res_valid == 2'b11 && tag_0 == tag_1));
  end

  // REFERENCE WINNER
  // An age of RING means no event.
  wire [TAG_W-1:0] head_tag = pn_trk_head_q[TAG_W-1:0];
  wire [TAG_W-1:0] age_0 = tag_0 - head_tag;
  wire [TAG_W-1:0] age_1 = tag_1 - head_tag;
  wire [TAG_W-1:0] age_sqa = pn_sqa_tag - head_tag;

  wire misp_0 = pn_res_valid[0] && {1'b0, age_0} < pn_trk_occ_q &&
      pn_res_taken[0] != pn_trk_dir_q[tag_0];
  wire misp_1 = pn_res_valid[1] && {1'b0, age_1} < pn_trk_occ_q &&
      pn_res_taken[1] != pn_trk_dir_q[tag_1];
  wire sqa = pn_sqa_valid && {1'b0, age_sqa} < pn_trk_occ_q;

  wire [PTR_W-1:0] rank_0 = misp_0 ? {1'b0, age_0} : RING[PTR_W-1:0];
  wire [PTR_W-1:0] rank_1 = misp_1 ? {1'b0, age_1} : RING[PTR_W-1:0];
  wire [PTR_W-1:0] rank_sqa = sqa ? {1'b0, age_sqa} : RING[PTR_W-1:0];
  wire [PTR_W-1:0] rank_misp = (rank_1 < rank_0) ? rank_1 : rank_0;

  // A misprediction wins a tie with the squash-after of its own branch.
  wire expect_found = misp_0 || misp_1 || sqa;
  wire expect_keep = rank_sqa < rank_misp;
  wire [PTR_W-1:0] expect_age = expect_keep ? rank_sqa : rank_misp;
  wire [TAG_W-1:0] expect_tag = head_tag + expect_age[TAG_W-1:0];

  reg redirect_q;
  reg flush_q;

  always @(posedge clk) begin
    redirect_q <= rst_n && pn_rcv_redirect;
    flush_q    <= rst_n && pn_flush;
  end

  // WINNER
  always @(*) begin
    if (rst_n) begin
      assert (pn_rcv_redirect == (expect_found && !pn_flush));
      if (pn_rcv_redirect) begin
        assert (pn_rcv_redirect_tag == expect_tag);
        assert (pn_rcv_redirect_keep == expect_keep);
      end
      assert (pn_rcv_room == (pn_rcv_redirect && expect_age <= RING - 3));
      assert (pn_rcv_flush == pn_flush);
    end
  end

  // KILL AND RESTORE CONTROLS
  always @(*) begin
    if (rst_n && started) begin
      assert (pn_rcv_restore_p1 == redirect_q);
      assert (pn_rcv_flush_load_p1 == flush_q);
      assert (pn_rcv_kill_p1 == (pn_rcv_redirect || pn_flush || pn_rcv_flush_load_p1));
    end
  end

endmodule
