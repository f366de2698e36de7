module pn_bpu_formal #(
    parameter integer H      = 3,
    parameter integer LOG2N  = 3,
    parameter integer RING_W = 3,
    parameter integer UQ_W   = 2,
    parameter integer LANE_W = 1
) (
    input wire clk,
    input wire rst_n,
    input wire pn_req_valid_p0,
    input wire [38:0] pn_req_addr_p0,
    input wire [1:0] pn_req_slot_valid_p0,
    input wire [7:0] pn_req_slot_offset_p0,
    input wire [1:0] pn_res_valid,
    input wire [2*RING_W-1:0] pn_res_tag,
    input wire [1:0] pn_res_taken,
    input wire pn_sqa_valid,
    input wire [RING_W-1:0] pn_sqa_tag,
    input wire [1:0] pn_cmt_valid,
    input wire [2*RING_W-1:0] pn_cmt_tag,
    input wire [1:0] pn_cmt_taken,
    input wire pn_flush,
    input wire pn_apb_psel,
    input wire pn_apb_penable,
    input wire pn_apb_pwrite,
    input wire [11:0] pn_apb_paddr,
    input wire [31:0] pn_apb_pwdata,
    input wire [1:0] track_bank,
    input wire [LOG2N-1:0] track_row
);

  localparam integer TAG_W = RING_W;
  localparam integer RING = 1 << RING_W;
  localparam integer PTR_W = RING_W + 1;
  localparam integer BANKS = H + 1;
  localparam integer UQ = 1 << UQ_W;
  localparam integer WGT_W = 8;
  localparam integer ROWW_W = BANKS * WGT_W;

  wire pn_req_ready_p0;
  wire pn_rsp_valid_p2;
  wire [1:0] pn_rsp_slot_valid_p2;
  wire [1:0] pn_rsp_taken_p2;
  wire [27:0] pn_rsp_y_p2;
  wire [2*RING_W-1:0] pn_rsp_tag_p2;
  wire [H-1:0] pn_rsp_hist_p2;
  wire pn_cmt_ready;
  wire [31:0] pn_apb_prdata;
  wire pn_apb_pready;
  wire pn_apb_pslverr;

  pn_bpu #(
      .H(H),
      .LOG2N(LOG2N),
      .RING_W(RING_W),
      .UQ_W(UQ_W),
      .LANE_W(LANE_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .pn_req_valid_p0(pn_req_valid_p0),
      .pn_req_ready_p0(pn_req_ready_p0),
      .pn_req_addr_p0(pn_req_addr_p0),
      .pn_req_slot_valid_p0(pn_req_slot_valid_p0),
      .pn_req_slot_offset_p0(pn_req_slot_offset_p0),
      .pn_rsp_valid_p2(pn_rsp_valid_p2),
      .pn_rsp_slot_valid_p2(pn_rsp_slot_valid_p2),
      .pn_rsp_taken_p2(pn_rsp_taken_p2),
      .pn_rsp_y_p2(pn_rsp_y_p2),
      .pn_rsp_tag_p2(pn_rsp_tag_p2),
      .pn_rsp_hist_p2(pn_rsp_hist_p2),
      .pn_res_valid(pn_res_valid),
      .pn_res_tag(pn_res_tag),
      .pn_res_taken(pn_res_taken),
      .pn_sqa_valid(pn_sqa_valid),
      .pn_sqa_tag(pn_sqa_tag),
      .pn_cmt_valid(pn_cmt_valid),
      .pn_cmt_ready(pn_cmt_ready),
      .pn_cmt_tag(pn_cmt_tag),
      .pn_cmt_taken(pn_cmt_taken),
      .pn_flush(pn_flush),
      .pn_apb_psel(pn_apb_psel),
      .pn_apb_penable(pn_apb_penable),
      .pn_apb_pwrite(pn_apb_pwrite),
      .pn_apb_paddr(pn_apb_paddr),
      .pn_apb_pwdata(pn_apb_pwdata),
      .pn_apb_prdata(pn_apb_prdata),
      .pn_apb_pready(pn_apb_pready),
      .pn_apb_pslverr(pn_apb_pslverr)
  );

  // RESET
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // LIVE BRANCHES OF THE CHECKER
  wire [TAG_W-1:0] head = dut.u_pn_bpu_inv_chk.head_q;
  wire [PTR_W-1:0] occ = dut.u_pn_bpu_inv_chk.occ_q;
  wire [RING-1:0] fresh = dut.u_pn_bpu_inv_chk.fresh_q;
  wire [RING-1:0] resolved = dut.u_pn_bpu_inv_chk.resolved_q;
  wire [RING-1:0] outcome = dut.u_pn_bpu_inv_chk.outcome_q;
  wire event_found = dut.u_pn_bpu_inv_chk.event_found;
  wire [PTR_W-1:0] winner_age = dut.u_pn_bpu_inv_chk.winner_age;

  function automatic age_below(input [TAG_W-1:0] tag, input [TAG_W-1:0] base,
                               input [PTR_W-1:0] count);
    reg [TAG_W-1:0] age;
    begin
      age = tag - base;
      age_below = {1'b0, age} < count;
    end
  endfunction

  // RESOLUTIONS AND SQUASH-AFTER
  // Each live branch resolved once
  wire [TAG_W-1:0] res_tag_0 = pn_res_tag[0+:TAG_W];
  wire [TAG_W-1:0] res_tag_1 = pn_res_tag[TAG_W+:TAG_W];

  always @(*) begin
    if (pn_res_valid[0])
      assume (age_below(res_tag_0, head, occ) && !fresh[res_tag_0] && !resolved[res_tag_0]);
    if (pn_res_valid[1])
      assume (age_below(res_tag_1, head, occ) && !fresh[res_tag_1] && !resolved[res_tag_1]);
    assume (!(pn_res_valid == 2'b11 && res_tag_0 == res_tag_1));
    if (pn_sqa_valid) assume (age_below(pn_sqa_tag, head, occ) && !fresh[pn_sqa_tag]);
  end

  // COMMITS
  // A branch younger than this cycle's mispredicting resolution or
  // squash-after is on the wrong path and must not commit.
  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_commit
      wire [TAG_W-1:0] tag = pn_cmt_tag[k*TAG_W+:TAG_W];
      wire hit_0 = pn_res_valid[0] && res_tag_0 == tag;
      wire hit_1 = pn_res_valid[1] && res_tag_1 == tag;
      wire known = resolved[tag] || hit_0 || hit_1;
      wire result = hit_0 ? pn_res_taken[0] : hit_1 ? pn_res_taken[1] : outcome[tag];

      always @(*) begin
        if (pn_cmt_valid[k]) begin
          assume (tag == head + k);
          assume (occ > k);
          assume (known);
          assume (pn_cmt_taken[k] == result);
          assume (!event_found || winner_age >= k);
        end
      end
    end
  endgenerate

  always @(*) assume (!pn_cmt_valid[1] || pn_cmt_valid[0]);

  // REQUESTS
  always @(*) begin
    if (pn_req_valid_p0 && pn_req_slot_valid_p0[1])
      assume (pn_req_slot_valid_p0[0] && pn_req_slot_offset_p0[7:4] > pn_req_slot_offset_p0[3:0]);
  end

  // APB3 MASTER
  reg apb_busy_q = 1'b0;
  reg apb_write_q;
  reg [11:0] apb_addr_q;
  reg [31:0] apb_data_q;

  always @(posedge clk) begin
    apb_busy_q  <= pn_apb_psel && !(pn_apb_penable && pn_apb_pready);
    apb_write_q <= pn_apb_pwrite;
    apb_addr_q  <= pn_apb_paddr;
    apb_data_q  <= pn_apb_pwdata;
  end

  always @(*) begin
    assume (!pn_apb_penable || pn_apb_psel);
    assume (pn_apb_penable == apb_busy_q || !pn_apb_psel);
    if (apb_busy_q) begin
      assume (pn_apb_psel);
      assume (pn_apb_pwrite == apb_write_q);
      assume (pn_apb_paddr == apb_addr_q);
      assume (pn_apb_pwdata == apb_data_q);
    end
  end

  // PROPERTIES
  // Groups chosen by define
`ifdef CHECK_RECOVERY
  always @(*) begin
    assert (dut.u_pn_bpu_inv_chk.ok_sr_path);
    assert (dut.u_pn_bpu_inv_chk.ok_sg_path);
    assert (dut.u_pn_bpu_inv_chk.ok_ring_bound);
    assert (dut.u_pn_bpu_inv_chk.ok_rsp_valid);
    assert (dut.u_pn_bpu_inv_chk.ok_rsp_slots);
    assert (dut.u_pn_bpu_inv_chk.ok_rsp_hist);
    assert (dut.u_pn_bpu_inv_chk.ok_rsp_slot_0);
    assert (dut.u_pn_bpu_inv_chk.ok_rsp_slot_1);
    assert (dut.u_pn_bpu_inv_chk.ok_winner);
    assert (dut.u_pn_bpu_inv_chk.ok_winner_tag);
  end
`endif

`ifdef CHECK_TRAINING
  always @(*) begin
    assert (dut.u_pn_bpu_inv_chk.ok_take_expected);
    assert (dut.u_pn_bpu_inv_chk.ok_take_op);
    assert (dut.u_pn_bpu_inv_chk.ok_effect_expected);
    assert (dut.u_pn_bpu_inv_chk.ok_push_free);
  end
`endif

`ifdef CHECK_WEIGHTS
  always @(*) begin
    assert (dut.u_pn_bpu_inv_chk.ok_weight_read_0);
    assert (dut.u_pn_bpu_inv_chk.ok_weight_read_1);
  end
`endif

`ifdef CHECK_SATURATION
  // TRACKED WEIGHT FROM ANY START
  // The task cuts the clear sweep, so the table starts from any contents. The
  // tracked weight is learned from a read that no op can have passed.
  reg [1:0] track_bank_q;
  reg [LOG2N-1:0] track_row_q;

  always @(posedge clk) begin
    track_bank_q <= track_bank;
    track_row_q  <= track_row;
  end

  // Lane sweep inputs held low
  always @(*) begin
    assume (!dut.u_wgt.g_bank[0].u_lane.pn_wgt_sweep_q);
    assume (!dut.u_wgt.g_bank[1].u_lane.pn_wgt_sweep_q);
    assume (!dut.u_wgt.g_bank[2].u_lane.pn_wgt_sweep_q);
    assume (!dut.u_wgt.g_bank[3].u_lane.pn_wgt_sweep_q);
  end

  always @(*) begin
    assume (track_bank < BANKS);
    if (started) assume (track_bank == track_bank_q && track_row == track_row_q);
  end

  wire [UQ_W-1:0] push = dut.u_pn_bpu_inv_chk.push_q;
  wire [BANKS*UQ-1:0] effect = dut.u_pn_bpu_inv_chk.effect_bits;
  wire [UQ*BANKS*LOG2N-1:0] uq_row = dut.u_pn_bpu_inv_chk.uq_row_bits;
  wire [UQ*BANKS-1:0] uq_inc = dut.u_pn_bpu_inv_chk.uq_inc_bits;
  wire accept = pn_req_valid_p0 && pn_req_ready_p0;
  wire p1_valid = dut.u_pn_bpu_inv_chk.p1_valid_q;
  wire [1:0] p1_svalid = dut.u_pn_bpu_inv_chk.p1_svalid_q;
  wire [2*LOG2N-1:0] p1_row = dut.u_pn_bpu_inv_chk.p1_row_q;
  wire [2*ROWW_W-1:0] weights_p1 = dut.pn_wgt_w_p1;

  function automatic [WGT_W-1:0] step(input [WGT_W-1:0] value, input inc);
    if (inc) step = (value == 8'h7f) ? value : value + 1'b1;
    else step = (value == 8'h80) ? value : value - 1'b1;
  endfunction

  reg known_q;
  reg [WGT_W-1:0] value_q;
  reg touched_q;
  reg expect_known_q;
  reg [WGT_W-1:0] expect_q;
  reg [WGT_W-1:0] value_next;
  reg touched;
  integer a;

  always @(*) begin
    value_next = value_q;
    touched = 1'b0;
    for (a = 0; a < UQ; a = a + 1) begin
      if (effect[track_bank*UQ+((push+a)%UQ)] &&
          uq_row[(((push+a)%UQ)*BANKS+track_bank)*LOG2N+:LOG2N] == track_row) begin
        touched = 1'b1;
        value_next = step(value_next, uq_inc[((push+a)%UQ)*BANKS+track_bank]);
      end
    end
  end

  wire hit_0 = p1_valid && p1_svalid[0] && p1_row[0+:LOG2N] == track_row;
  wire hit_1 = p1_valid && p1_svalid[1] && p1_row[LOG2N+:LOG2N] == track_row;
  wire [WGT_W-1:0] read_0 = weights_p1[track_bank*WGT_W+:WGT_W];
  wire [WGT_W-1:0] read_1 = weights_p1[ROWW_W+track_bank*WGT_W+:WGT_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      known_q   <= 1'b0;
      touched_q <= 1'b0;
    end else begin
      touched_q <= touched;
      if (!known_q && !touched_q && !touched && (hit_0 || hit_1)) begin
        known_q <= 1'b1;
        value_q <= hit_0 ? read_0 : read_1;
      end else value_q <= value_next;
    end
    expect_known_q <= rst_n && known_q && accept;
    expect_q <= value_q;
  end

  always @(*) begin
    if (rst_n && expect_known_q) begin
      if (hit_0) assert (read_0 == expect_q);
      if (hit_1) assert (read_1 == expect_q);
    end
  end

  always @(*) begin
    if (rst_n) begin
      cover (known_q && touched && value_q == 8'h7f && value_next == 8'h7f);
      cover (known_q && touched && value_q == 8'h80 && value_next == 8'h80);
      cover (expect_known_q && (hit_0 || hit_1) && expect_q == 8'h7f);
      cover (expect_known_q && (hit_0 || hit_1) && expect_q == 8'h80);
    end
  end
`endif

  // REACHED CASES
  always @(*) begin
    if (rst_n) begin
      cover (occ == RING);
      cover (dut.u_pn_bpu_inv_chk.redirect && occ == RING);
      cover (dut.u_pn_bpu_inv_chk.redirect && !dut.u_pn_bpu_inv_chk.winner_keep);
      cover (dut.u_pn_bpu_inv_chk.redirect && dut.u_pn_bpu_inv_chk.winner_keep);
      cover (pn_flush && occ != 0);
      cover (dut.u_pn_bpu_inv_chk.trains == 2'b11);
      cover (dut.u_pn_bpu_inv_chk.pending_q[0] != 0 && dut.u_pn_bpu_inv_chk.pending_q[1] != 0 &&
             dut.u_pn_bpu_inv_chk.pending_q[2] != 0 && dut.u_pn_bpu_inv_chk.pending_q[3] != 0);
      cover (pn_cmt_valid[0] && !pn_cmt_ready && dut.u_pn_bpu_inv_chk.settled);
    end
  end

endmodule
