module pn_sum_formal #(
    parameter integer H      = 3,
    parameter integer LOG2N  = 3,
    parameter integer RING_W = 3,
    parameter integer UQ_W   = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [2*(H+1)*8-1:0] pn_wgt_w_p1,
    input wire pn_req_valid_p1,
    input wire [1:0] pn_req_svalid_p1,
    input wire pn_rcv_kill_p1,
    input wire pn_rcv_restore_p1,
    input wire pn_rcv_flush_load_p1,
    input wire [H*14+H-1:0] pn_trk_ckpt_p1,
    input wire [H*14-1:0] pn_trn_r_next,
    input wire [H-1:0] pn_trn_g_next,
    input wire pn_csr_enable
);

  localparam integer BANKS = H + 1;
  localparam integer WGT_W = 8;
  localparam integer SUM_W = 14;
  localparam integer SR_W = H * SUM_W;
  localparam integer CKPT_W = SR_W + H;
  localparam integer ROWW_W = BANKS * WGT_W;

  wire [1:0] pn_sum_live_p1;
  wire [1:0] pn_sum_dir_p1;
  wire [2*SUM_W-1:0] pn_sum_y_p1;
  wire [H-1:0] pn_sum_hist_p1;
  wire [2*CKPT_W-1:0] pn_sum_alt_p1;
  wire [2*CKPT_W-1:0] pn_sum_sel_p1;
  wire [SR_W-1:0] pn_sum_sr_q;
  wire [H-1:0] pn_sum_hist_q;

  pn_sum #(
      .H(H),
      .LOG2N(LOG2N),
      .RING_W(RING_W),
      .UQ_W(UQ_W)
  ) u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .pn_wgt_w_p1(pn_wgt_w_p1),
      .pn_req_valid_p1(pn_req_valid_p1),
      .pn_req_svalid_p1(pn_req_svalid_p1),
      .pn_rcv_kill_p1(pn_rcv_kill_p1),
      .pn_rcv_restore_p1(pn_rcv_restore_p1),
      .pn_rcv_flush_load_p1(pn_rcv_flush_load_p1),
      .pn_trk_ckpt_p1(pn_trk_ckpt_p1),
      .pn_trn_r_next(pn_trn_r_next),
      .pn_trn_g_next(pn_trn_g_next),
      .pn_csr_enable(pn_csr_enable),
      .pn_sum_live_p1(pn_sum_live_p1),
      .pn_sum_dir_p1(pn_sum_dir_p1),
      .pn_sum_y_p1(pn_sum_y_p1),
      .pn_sum_hist_p1(pn_sum_hist_p1),
      .pn_sum_alt_p1(pn_sum_alt_p1),
      .pn_sum_sel_p1(pn_sum_sel_p1),
      .pn_sum_sr_q(pn_sum_sr_q),
      .pn_sum_hist_q(pn_sum_hist_q)
  );

  // RESET
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // SLOT RULE
  always @(*) assume (!pn_req_valid_p1 || !pn_req_svalid_p1[1] || pn_req_svalid_p1[0]);

  // RECURRENCE
  function automatic [SUM_W-1:0] widen(input [WGT_W-1:0] weight);
    widen = {{(SUM_W - WGT_W) {weight[WGT_W-1]}}, weight};
  endfunction

  function automatic [SUM_W-1:0] element(input [SR_W-1:0] sr, input integer k);
    element = (k == 0) ? {SUM_W{1'b0}} : sr[(k-1)*SUM_W+:SUM_W];
  endfunction

  function automatic [SUM_W-1:0] output_y(input [CKPT_W-1:0] state, input [ROWW_W-1:0] row);
    output_y = element(state[SR_W-1:0], H) + widen(row[0+:WGT_W]);
  endfunction

  function automatic [CKPT_W-1:0] advance(input [CKPT_W-1:0] state, input [ROWW_W-1:0] row,
                                          input dir);
    reg [SR_W-1:0] sr;
    reg [WGT_W-1:0] weight;
    integer k;
    begin
      for (k = 1; k <= H; k = k + 1) begin
        weight = row[(H+1-k)*WGT_W+:WGT_W];
        sr[(k-1)*SUM_W+:SUM_W] = element(state[SR_W-1:0], k - 1) + widen(dir ? weight : ~weight);
      end
      advance = {state[CKPT_W-2:SR_W], dir, sr};
    end
  endfunction

  // EXPECTED
  wire [CKPT_W-1:0] state_q = {pn_sum_hist_q, pn_sum_sr_q};
  wire [CKPT_W-1:0] base = pn_rcv_restore_p1 ? pn_trk_ckpt_p1 : state_q;
  wire [ROWW_W-1:0] row_0 = pn_wgt_w_p1[0+:ROWW_W];
  wire [ROWW_W-1:0] row_1 = pn_wgt_w_p1[ROWW_W+:ROWW_W];
  wire [SUM_W-1:0] y_0 = output_y(base, row_0);
  wire dir_0 = pn_csr_enable && !y_0[SUM_W-1];
  wire [CKPT_W-1:0] kept_0 = advance(base, row_0, dir_0);
  wire [CKPT_W-1:0] flip_0 = advance(base, row_0, !dir_0);
  wire [CKPT_W-1:0] base_1 = advance(base, row_0, 1'b0);
  wire [SUM_W-1:0] y_1 = output_y(base_1, row_1);
  wire dir_1 = pn_csr_enable && !y_1[SUM_W-1];
  wire [CKPT_W-1:0] kept_1 = advance(base_1, row_1, dir_1);
  wire [CKPT_W-1:0] flip_1 = advance(base_1, row_1, !dir_1);

  wire slot_0 = pn_req_valid_p1 && pn_req_svalid_p1[0];
  wire slot_1 = slot_0 && pn_req_svalid_p1[1] && !dir_0;
  wire settled = !pn_rcv_flush_load_p1 && !pn_rcv_kill_p1;
  wire [CKPT_W-1:0] expect_next = pn_rcv_flush_load_p1 ? {pn_trn_g_next, pn_trn_r_next} :
      pn_rcv_kill_p1 ? state_q : slot_1 ? kept_1 : slot_0 ? kept_0 : base;

  reg checked_q = 1'b0;
  reg restore_idle_q;
  reg restore_live_q;
  reg [CKPT_W-1:0] ckpt_q;
  reg [CKPT_W-1:0] expect_q;

  always @(posedge clk) begin
    checked_q      <= rst_n;
    restore_idle_q <= rst_n && settled && pn_rcv_restore_p1 && !slot_0;
    restore_live_q <= rst_n && settled && pn_rcv_restore_p1 && slot_0;
    ckpt_q         <= pn_trk_ckpt_p1;
    expect_q       <= expect_next;
  end

  // SLOT RESULTS
  always @(*) begin
    if (rst_n) begin
      assert (pn_sum_live_p1 == {slot_1, slot_0});
      assert (pn_sum_hist_p1 == base[CKPT_W-1:SR_W]);
      if (slot_0) begin
        assert (pn_sum_y_p1[0+:SUM_W] == y_0);
        assert (pn_sum_dir_p1[0] == dir_0);
        assert (pn_sum_sel_p1[0+:CKPT_W] == kept_0);
        assert (pn_sum_alt_p1[0+:CKPT_W] == flip_0);
      end
      if (slot_1) begin
        assert (pn_sum_y_p1[SUM_W+:SUM_W] == y_1);
        assert (pn_sum_dir_p1[1] == dir_1);
        assert (pn_sum_sel_p1[CKPT_W+:CKPT_W] == kept_1);
        assert (pn_sum_alt_p1[CKPT_W+:CKPT_W] == flip_1);
      end
    end
  end

  // STATE AFTER THE EDGE
  always @(*) begin
    if (rst_n && checked_q) begin
      assert (state_q == expect_q);
      if (restore_idle_q) assert (state_q == ckpt_q);
    end
  end

endmodule
