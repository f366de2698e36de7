module pn_trk_formal #(
    parameter integer H      = 3,
    parameter integer LOG2N  = 3,
    parameter integer RING_W = 3,
    parameter integer UQ_W   = 2
) (
    input wire clk,
    input wire rst_n,
    input wire pn_req_fire_p0,
    input wire [2*LOG2N-1:0] pn_req_row_p1,
    input wire [1:0] pn_sum_live_p1,
    input wire [1:0] pn_sum_dir_p1,
    input wire [2*14-1:0] pn_sum_y_p1,
    input wire [2*(H*14+H)-1:0] pn_sum_alt_p1,
    input wire [2*(H*14+H)-1:0] pn_sum_sel_p1,
    input wire [2*(H+1)*8-1:0] pn_wgt_w_p1,
    input wire [1:0] pn_trn_cmt_fire_t0,
    input wire pn_rcv_redirect,
    input wire [RING_W-1:0] pn_rcv_redirect_tag,
    input wire pn_rcv_redirect_keep,
    input wire pn_rcv_flush,
    input wire [RING_W-1:0] tracked_tag
);

  localparam integer SUM_W = 14;
  localparam integer CKPT_W = H * SUM_W + H;
  localparam integer TAG_W = RING_W;
  localparam integer RING = 1 << RING_W;
  localparam integer PTR_W = RING_W + 1;

  wire [2*TAG_W-1:0] pn_trk_tag_p1;
  wire pn_trk_room_q;
  wire [1:0] pn_trk_live_q;
  wire [PTR_W-1:0] pn_trk_head_q;
  wire [PTR_W-1:0] pn_trk_occ_q;
  wire [RING-1:0] pn_trk_dir_q;
  wire [CKPT_W-1:0] pn_trk_ckpt_p1;
  wire [2*LOG2N-1:0] pn_trk_cmt_row_t1;
  wire [2*SUM_W-1:0] pn_trk_cmt_y_t1;
  wire [1:0] pn_trk_cmt_dir_t1;
  wire [2*H*8-1:0] pn_trk_cmt_pwgt_t1;

  // REQUEST AND RECOVERY CONTROLS
  reg pn_req_valid_p1;
  reg flush_load_p1;
  wire pn_rcv_kill_p1 = pn_rcv_redirect || pn_rcv_flush || flush_load_p1;

  pn_trk #(
      .H(H),
      .LOG2N(LOG2N),
      .RING_W(RING_W),
      .UQ_W(UQ_W)
  ) u_trk (
      .clk(clk),
      .rst_n(rst_n),
      .pn_req_fire_p0(pn_req_fire_p0),
      .pn_req_valid_p1(pn_req_valid_p1),
      .pn_req_row_p1(pn_req_row_p1),
      .pn_rcv_kill_p1(pn_rcv_kill_p1),
      .pn_sum_live_p1(pn_sum_live_p1),
      .pn_sum_dir_p1(pn_sum_dir_p1),
      .pn_sum_y_p1(pn_sum_y_p1),
      .pn_sum_alt_p1(pn_sum_alt_p1),
      .pn_sum_sel_p1(pn_sum_sel_p1),
      .pn_wgt_w_p1(pn_wgt_w_p1),
      .pn_trn_cmt_fire_t0(pn_trn_cmt_fire_t0),
      .pn_rcv_redirect(pn_rcv_redirect),
      .pn_rcv_redirect_tag(pn_rcv_redirect_tag),
      .pn_rcv_redirect_keep(pn_rcv_redirect_keep),
      .pn_rcv_flush(pn_rcv_flush),
      .pn_trk_tag_p1(pn_trk_tag_p1),
      .pn_trk_room_q(pn_trk_room_q),
      .pn_trk_live_q(pn_trk_live_q),
      .pn_trk_head_q(pn_trk_head_q),
      .pn_trk_occ_q(pn_trk_occ_q),
      .pn_trk_dir_q(pn_trk_dir_q),
      .pn_trk_ckpt_p1(pn_trk_ckpt_p1),
      .pn_trk_cmt_row_t1(pn_trk_cmt_row_t1),
      .pn_trk_cmt_y_t1(pn_trk_cmt_y_t1),
      .pn_trk_cmt_dir_t1(pn_trk_cmt_dir_t1),
      .pn_trk_cmt_pwgt_t1(pn_trk_cmt_pwgt_t1)
  );

  // RESET
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  always @(posedge clk) begin
    if (!rst_n) begin
      pn_req_valid_p1 <= 1'b0;
      flush_load_p1   <= 1'b0;
    end else begin
      pn_req_valid_p1 <= pn_req_fire_p0;
      flush_load_p1   <= pn_rcv_flush;
    end
  end

  // RING MODEL
  reg [PTR_W-1:0] head_model;
  reg [PTR_W-1:0] live_model;
  wire [PTR_W-1:0] tail_model = head_model + live_model;
  wire [TAG_W-1:0] head_tag = head_model[TAG_W-1:0];
  wire [TAG_W-1:0] winner_age = pn_rcv_redirect_tag - head_tag;
  wire [1:0] alloc = pn_sum_live_p1 & {2{pn_req_valid_p1 && !pn_rcv_kill_p1}};
  wire [PTR_W-1:0] allocs = alloc[0] + alloc[1];
  wire [PTR_W-1:0] commits = pn_trn_cmt_fire_t0[0] + pn_trn_cmt_fire_t0[1];
  wire ready = pn_trk_room_q || (pn_rcv_redirect && winner_age <= RING - 3);

  always @(posedge clk) begin
    if (!rst_n) begin
      head_model <= {PTR_W{1'b0}};
      live_model <= {PTR_W{1'b0}};
    end else begin
      head_model <= head_model + commits;
      if (pn_rcv_flush) live_model <= {PTR_W{1'b0}};
      else if (pn_rcv_redirect) live_model <= {1'b0, winner_age} + 1'b1 - commits;
      else live_model <= live_model + allocs - commits;
    end
  end

  function automatic is_live(input [TAG_W-1:0] tag, input [TAG_W-1:0] head,
                             input [PTR_W-1:0] count);
    reg [TAG_W-1:0] age;
    begin
      age = tag - head;
      is_live = {1'b0, age} < count;
    end
  endfunction

  // ENVIRONMENT
  reg [1:0] alloc_p2;
  reg [TAG_W-1:0] tag_p2;

  always @(posedge clk) begin
    if (!rst_n) alloc_p2 <= 2'b00;
    else alloc_p2 <= alloc;
    tag_p2 <= pn_trk_tag_p1[0+:TAG_W];
  end

  always @(*) begin
    assume (!pn_req_fire_p0 || (rst_n && ready));
    assume (!pn_sum_live_p1[1] || pn_sum_live_p1[0]);
    assume (pn_req_valid_p1 || pn_sum_live_p1 == 2'b00);
    assume (!pn_rcv_redirect || !pn_rcv_flush);
    assume (!pn_rcv_redirect || is_live(pn_rcv_redirect_tag, head_tag, live_model));
    assume (!pn_rcv_redirect || !(alloc_p2[0] && pn_rcv_redirect_tag == tag_p2));
    assume (!pn_rcv_redirect || !(alloc_p2[1] && pn_rcv_redirect_tag == tag_p2 + 1'b1));
    assume (!pn_trn_cmt_fire_t0[1] || pn_trn_cmt_fire_t0[0]);
    assume (commits <= live_model);
    assume (!pn_rcv_redirect || commits <= {1'b0, winner_age} + 1'b1);
    assume (rst_n || (pn_trn_cmt_fire_t0 == 2'b00 && !pn_rcv_redirect && !pn_rcv_flush));
  end

  // TRACKED ENTRY
  reg [CKPT_W-1:0] alt_shadow;
  reg [CKPT_W-1:0] sel_shadow;
  reg flipped_shadow;
  reg allocated;

  reg [TAG_W-1:0] tracked_q;

  always @(posedge clk) tracked_q <= tracked_tag;
  always @(*) assume (!started || tracked_tag == tracked_q);

  always @(posedge clk) begin
    if (alloc[0] && pn_trk_tag_p1[0+:TAG_W] == tracked_tag) begin
      alt_shadow <= pn_sum_alt_p1[0+:CKPT_W];
      sel_shadow <= pn_sum_sel_p1[0+:CKPT_W];
    end else if (alloc[1] && pn_trk_tag_p1[TAG_W+:TAG_W] == tracked_tag) begin
      alt_shadow <= pn_sum_alt_p1[CKPT_W+:CKPT_W];
      sel_shadow <= pn_sum_sel_p1[CKPT_W+:CKPT_W];
    end
  end

  wire tracked_alloc = (alloc[0] && pn_trk_tag_p1[0+:TAG_W] == tracked_tag) ||
      (alloc[1] && pn_trk_tag_p1[TAG_W+:TAG_W] == tracked_tag);
  wire tracked_redirect = pn_rcv_redirect && pn_rcv_redirect_tag == tracked_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      flipped_shadow <= 1'b0;
      allocated <= 1'b0;
    end else if (tracked_alloc) begin
      flipped_shadow <= 1'b0;
      allocated <= 1'b1;
    end else if (tracked_redirect && !pn_rcv_redirect_keep) begin
      flipped_shadow <= 1'b1;
    end
  end

  reg check_q = 1'b0;
  reg [CKPT_W-1:0] ckpt_expect;

  always @(posedge clk) begin
    check_q <= rst_n && tracked_redirect;
    ckpt_expect <= (pn_rcv_redirect_keep && !flipped_shadow) ? sel_shadow : alt_shadow;
  end

  // RESTORE DATA
  always @(*) begin
    if (rst_n && tracked_redirect) assert (allocated);
    if (rst_n && check_q) assert (pn_trk_ckpt_p1 == ckpt_expect);
  end

  // OCCUPANCY AND POINTERS
  always @(*) begin
    if (rst_n) begin
      assert (live_model <= RING);
      assert (pn_trk_occ_q == live_model);
      assert (pn_trk_head_q == head_model);
      assert (pn_trk_live_q == {live_model >= 2, live_model != 0});
      if (alloc[0]) begin
        assert (pn_trk_tag_p1[0+:TAG_W] == tail_model[TAG_W-1:0]);
        assert (live_model + allocs <= RING);
      end
      if (alloc[1]) assert (pn_trk_tag_p1[TAG_W+:TAG_W] == tail_model[TAG_W-1:0] + 1'b1);
    end
  end

endmodule
