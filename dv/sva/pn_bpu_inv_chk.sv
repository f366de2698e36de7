module pn_bpu_inv_chk #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4,
    parameter integer LANE_W = 3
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
    pn_res_valid,
    pn_res_tag,
    pn_res_taken,
    pn_sqa_valid,
    pn_sqa_tag,
    pn_cmt_valid,
    pn_cmt_ready,
    pn_cmt_taken,
    pn_flush,
    pn_apb_psel,
    pn_apb_penable,
    pn_apb_pwrite,
    pn_apb_paddr,
    pn_apb_pwdata,
    pn_apb_pready,
    pn_wgt_w_p1,
    pn_sum_sr_q,
    pn_sum_hist_q,
    pn_rcv_redirect,
    pn_rcv_redirect_tag,
    pn_rcv_redirect_keep,
    pn_trn_op_row_q,
    pn_trn_op_inc_q,
    pn_trn_op_entry_q,
    pn_wgt_op_take,
    pn_wgt_take_now,
    pn_wgt_take_slot,
    pn_wgt_arrive
);

  // verilator lint_off UNUSEDPARAM
  `include "pn_params.vh"
  // verilator lint_on UNUSEDPARAM

  // Every taken op must take effect within this many cycles without an
  // accepted block.
  localparam integer EFFECT_BOUND = 96;
  localparam integer QUIET_W = 8;
  localparam integer LANE = 1 << LANE_W;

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
  input logic [1:0] pn_res_valid;
  input logic [2*TAG_W-1:0] pn_res_tag;
  input logic [1:0] pn_res_taken;
  input logic pn_sqa_valid;
  input logic [TAG_W-1:0] pn_sqa_tag;
  input logic [1:0] pn_cmt_valid;
  input logic pn_cmt_ready;
  input logic [1:0] pn_cmt_taken;
  input logic pn_flush;
  input logic pn_apb_psel;
  input logic pn_apb_penable;
  input logic pn_apb_pwrite;
  input logic [APB_AW-1:0] pn_apb_paddr;
  input logic [31:0] pn_apb_pwdata;
  input logic pn_apb_pready;
  input logic [2*ROWW_W-1:0] pn_wgt_w_p1;
  input logic [SR_W-1:0] pn_sum_sr_q;
  input logic [H-1:0] pn_sum_hist_q;
  input logic pn_rcv_redirect;
  input logic [TAG_W-1:0] pn_rcv_redirect_tag;
  input logic pn_rcv_redirect_keep;
  input logic [2*BANKS*LOG2N-1:0] pn_trn_op_row_q;
  input logic [2*BANKS-1:0] pn_trn_op_inc_q;
  input logic [2*BANKS*UQ_W-1:0] pn_trn_op_entry_q;
  input logic [2*BANKS-1:0] pn_wgt_op_take;
  input logic [2*BANKS-1:0] pn_wgt_take_now;
  input logic [2*BANKS*LANE_W-1:0] pn_wgt_take_slot;
  input logic [BANKS*LANE-1:0] pn_wgt_arrive;

  localparam logic [WGT_W-1:0] WGT_MAX = {1'b0, {(WGT_W - 1) {1'b1}}};
  localparam logic [WGT_W-1:0] WGT_MIN = {1'b1, {(WGT_W - 1) {1'b0}}};

  // ALGORITHM
  function automatic logic [SUM_W-1:0] widen(input logic [WGT_W-1:0] weight);
    return {{(SUM_W - WGT_W) {weight[WGT_W-1]}}, weight};
  endfunction

  // Prediction step of the recurrence
  function automatic logic [CKPT_W-1:0] advance(input logic [CKPT_W-1:0] state,
                                                input logic [ROWW_W-1:0] row, input logic dir);
    logic [SR_W-1:0] sr;
    logic [WGT_W-1:0] weight;
    logic [SUM_W-1:0] lower;
    for (int k = 1; k <= H; k++) begin
      weight = row[(H+1-k)*WGT_W+:WGT_W];
      lower = (k == 1) ? '0 : state[(k-2)*SUM_W+:SUM_W];
      sr[(k-1)*SUM_W+:SUM_W] = lower + widen(dir ? weight : ~weight);
    end
    return {state[CKPT_W-2:SR_W], dir, sr};
  endfunction

  function automatic logic [SUM_W-1:0] output_y(input logic [CKPT_W-1:0] state,
                                                input logic [ROWW_W-1:0] row);
    return state[(H-1)*SUM_W+:SUM_W] + widen(row[0+:WGT_W]);
  endfunction

  function automatic logic [SUM_W-1:0] magnitude(input logic [SUM_W-1:0] y);
    return y[SUM_W-1] ? ~y + 1'b1 : y;
  endfunction

  function automatic logic [WGT_W-1:0] step(input logic [WGT_W-1:0] value, input logic inc);
    if (inc) return (value == WGT_MAX) ? value : value + 1'b1;
    return (value == WGT_MIN) ? value : value - 1'b1;
  endfunction

  // Row hash of PC fields
  function automatic logic [LOG2N-1:0] row_hash(input logic [ADDR_W-1:0] addr,
                                                input logic [OFS_W-1:0] offset);
    logic [ADDR_W-1:0] pc;
    logic [LOG2N-1:0] row;
    pc  = {addr[ADDR_W-1:BLK_LSB], offset, 1'b0};
    row = '0;
    for (int b = 1; b < ADDR_W; b++) row[(b-1)%LOG2N] = row[(b-1)%LOG2N] ^ pc[b];
    return row;
  endfunction

  // REGISTERS AS WRITTEN ON APB
  logic enable_q;
  logic [THETA_W-1:0] theta_q;
  wire apb_write = pn_apb_psel && pn_apb_penable && pn_apb_pready && pn_apb_pwrite;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
      theta_q  <= THETA_W'(THETA_RST);
    end else if (apb_write) begin
      if (pn_apb_paddr == REG_CTRL) enable_q <= pn_apb_pwdata[0];
      if (pn_apb_paddr == REG_THETA) theta_q <= pn_apb_pwdata[THETA_W-1:0];
    end
  end

  // LIVE BRANCHES
  // Entries by tag
  logic [TAG_W-1:0] head_q;
  logic [PTR_W-1:0] occ_q;
  logic [RING-1:0] fresh_q;  // allocated at the last edge, response this cycle
  logic [RING-1:0] resolved_q;
  logic [RING-1:0] outcome_q;
  logic [RING-1:0] dir_q;
  logic [RING-1:0] path_q;
  logic [ROWW_W-1:0] weights_q[RING];
  logic [SUM_W-1:0] y_q[RING];
  logic [LOG2N-1:0] row_q[RING];

  // Retired R, G and path
  logic [SR_W-1:0] r_q;
  logic [H-1:0] g_q;
  logic [LOG2N-1:0] cpath_q[H];

  function automatic logic is_live(input logic [TAG_W-1:0] tag, input logic [TAG_W-1:0] head,
                                   input logic [PTR_W-1:0] occ);
    logic [TAG_W-1:0] age = tag - head;
    return {1'b0, age} < occ;
  endfunction

  // SURVIVING PATH STATE
  // R and G carried through the live branches with the weights each read and
  // the direction its path keeps. Unrolled, SR[k] after m branches is
  // R[k-m] (zero for k <= m) plus the weight of bank H+1-k+t read by the
  // branch t places before the youngest, for t below min(k, m).
  logic [CKPT_W-1:0] walk;

  always_comb begin
    for (int k = 1; k <= H; k++) begin
      automatic logic [SUM_W-1:0] sum = '0;
      for (int m = 0; m < k; m++) begin
        if (occ_q == PTR_W'(m)) sum = r_q[(k-m-1)*SUM_W+:SUM_W];
      end
      for (int t = 0; t < k; t++) begin
        automatic logic [TAG_W-1:0] tag = head_q + occ_q[TAG_W-1:0] - TAG_W'(t + 1);
        automatic logic [WGT_W-1:0] weight = weights_q[tag][(H+1-k+t)*WGT_W+:WGT_W];
        if (PTR_W'(t) < occ_q) sum = sum + widen(path_q[tag] ? weight : ~weight);
      end
      walk[(k-1)*SUM_W+:SUM_W] = sum;
    end
    for (int b = 0; b < H; b++) begin
      automatic logic [TAG_W-1:0] tag = head_q + occ_q[TAG_W-1:0] - TAG_W'(b + 1);
      walk[SR_W+b] = path_q[tag];
      for (int m = 0; m <= b; m++) begin
        if (occ_q == PTR_W'(m)) walk[SR_W+b] = g_q[b-m];
      end
    end
  end

  // EVENTS OF THE CYCLE
  logic misp_found;
  logic [PTR_W-1:0] misp_age;
  logic sqa_live;
  logic [PTR_W-1:0] sqa_age;

  always_comb begin
    misp_found = 1'b0;
    misp_age   = PTR_W'(RING);
    for (int p = 0; p < 2; p++) begin
      automatic logic [TAG_W-1:0] tag = pn_res_tag[p*TAG_W+:TAG_W];
      automatic logic [TAG_W-1:0] age = tag - head_q;
      if (pn_res_valid[p] && is_live(tag, head_q, occ_q) && pn_res_taken[p] != dir_q[tag] &&
          {1'b0, age} < misp_age) begin
        misp_found = 1'b1;
        misp_age   = {1'b0, age};
      end
    end
    sqa_live = pn_sqa_valid && is_live(pn_sqa_tag, head_q, occ_q);
    sqa_age  = {1'b0, pn_sqa_tag - head_q};
  end

  // A misprediction wins a tie with the squash-after of its own branch.
  wire event_found = misp_found || sqa_live;
  wire winner_keep = sqa_live && (!misp_found || sqa_age < misp_age);
  wire [PTR_W-1:0] winner_age = winner_keep ? sqa_age : misp_age;
  wire [TAG_W-1:0] winner_tag = head_q + winner_age[TAG_W-1:0];
  wire redirect = event_found && !pn_flush;

  // A commit slot takes effect only with a tag live for it.
  wire [1:0] commit = {
    pn_cmt_valid[1] && pn_cmt_valid[0] && occ_q > PTR_W'(1), pn_cmt_valid[0] && occ_q != '0
  } & {2{pn_cmt_ready}};
  wire [PTR_W-1:0] commits = PTR_W'(commit[0]) + PTR_W'(commit[1]);
  wire [TAG_W-1:0] commit_tag_0 = head_q;
  wire [TAG_W-1:0] commit_tag_1 = head_q + 1'b1;

  // REQUEST PIPELINE
  wire accept = pn_req_valid_p0 && pn_req_ready_p0;
  logic [LOG2N-1:0] row_p0[2];

  always_comb begin
    row_p0[0] = row_hash(pn_req_addr_p0, pn_req_slot_offset_p0[0+:OFS_W]);
    row_p0[1] = row_hash(pn_req_addr_p0, pn_req_slot_offset_p0[OFS_W+:OFS_W]);
    if (pn_req_slot_valid_p0 == 2'b11 && row_p0[1][SUB_W-1:0] == row_p0[0][SUB_W-1:0])
      row_p0[1] = row_p0[1] ^ 1'b1;
  end

  logic p1_valid_q;
  logic p1_flushed_q;  // accepted in a flush cycle
  logic [1:0] p1_svalid_q;
  logic [1:0][LOG2N-1:0] p1_row_q;
  logic [2*ROWW_W-1:0] p1_expect_q;
  logic redirect_q;
  logic flush_q;

  // Prediction in P1
  wire p1_killed = p1_flushed_q || redirect || pn_flush;
  wire [ROWW_W-1:0] p1_w_0 = pn_wgt_w_p1[0+:ROWW_W];
  wire [ROWW_W-1:0] p1_w_1 = pn_wgt_w_p1[ROWW_W+:ROWW_W];
  wire [SUM_W-1:0] p1_y_0 = output_y(walk, p1_w_0);
  wire p1_d_0 = enable_q && !p1_y_0[SUM_W-1];
  wire [CKPT_W-1:0] p1_base_1 = advance(walk, p1_w_0, 1'b0);
  wire [SUM_W-1:0] p1_y_1 = output_y(p1_base_1, p1_w_1);
  wire p1_d_1 = enable_q && !p1_y_1[SUM_W-1];
  wire p1_live_0 = p1_valid_q && !p1_killed && p1_svalid_q[0];
  wire p1_live_1 = p1_live_0 && p1_svalid_q[1] && !p1_d_0;
  wire [TAG_W-1:0] p1_tag_0 = head_q + occ_q[TAG_W-1:0];
  wire [TAG_W-1:0] p1_tag_1 = p1_tag_0 + 1'b1;
  wire [PTR_W-1:0] allocs = PTR_W'(p1_live_0) + PTR_W'(p1_live_1);

  // Expected response in P2
  logic p2_valid_q;
  logic [1:0] p2_live_q;
  logic [1:0] p2_dir_q;
  logic [2*SUM_W-1:0] p2_y_q;
  logic [2*TAG_W-1:0] p2_tag_q;
  logic [H-1:0] p2_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q   <= 1'b0;
      p1_flushed_q <= 1'b0;
      p2_valid_q   <= 1'b0;
      redirect_q   <= 1'b0;
      flush_q      <= 1'b0;
    end else begin
      p1_valid_q   <= accept;
      p1_flushed_q <= accept && pn_flush;
      p2_valid_q   <= p1_valid_q && !p1_killed;
      redirect_q   <= redirect;
      flush_q      <= pn_flush;
    end
  end

  always_ff @(posedge clk) begin
    p1_svalid_q    <= pn_req_slot_valid_p0;
    p1_row_q[0]    <= row_p0[0];
    p1_row_q[1]    <= row_p0[1];
    p2_live_q      <= {p1_live_1, p1_live_0};
    p2_dir_q       <= {p1_d_1, p1_d_0};
    p2_y_q         <= {p1_y_1, p1_y_0};
    p2_tag_q       <= {p1_tag_1, p1_tag_0};
    p2_hist_q      <= walk[CKPT_W-1:SR_W];
  end

  // RING UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      occ_q   <= '0;
      fresh_q <= '0;
    end else begin
      head_q  <= head_q + commits[TAG_W-1:0];
      fresh_q <= '0;
      if (pn_flush) occ_q <= '0;
      else if (redirect) occ_q <= winner_age + 1'b1 - commits;
      else begin
        occ_q <= occ_q + allocs - commits;
        if (p1_live_0) fresh_q[p1_tag_0] <= 1'b1;
        if (p1_live_1) fresh_q[p1_tag_1] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (pn_res_valid[p] && is_live(pn_res_tag[p*TAG_W+:TAG_W], head_q, occ_q)) begin
        resolved_q[pn_res_tag[p*TAG_W+:TAG_W]] <= 1'b1;
        outcome_q[pn_res_tag[p*TAG_W+:TAG_W]]  <= pn_res_taken[p];
      end
    end
    if (redirect && !winner_keep) path_q[winner_tag] <= !dir_q[winner_tag];
    if (p1_live_0) begin
      weights_q[p1_tag_0]  <= p1_w_0;
      y_q[p1_tag_0]        <= p1_y_0;
      row_q[p1_tag_0]      <= p1_row_q[0];
      dir_q[p1_tag_0]      <= p1_d_0;
      path_q[p1_tag_0]     <= p1_d_0;
      resolved_q[p1_tag_0] <= 1'b0;
    end
    if (p1_live_1) begin
      weights_q[p1_tag_1]  <= p1_w_1;
      y_q[p1_tag_1]        <= p1_y_1;
      row_q[p1_tag_1]      <= p1_row_q[1];
      dir_q[p1_tag_1]      <= p1_d_1;
      path_q[p1_tag_1]     <= p1_d_1;
      resolved_q[p1_tag_1] <= 1'b0;
    end
  end

  // COMMITS
  wire [CKPT_W-1:0] r_after_0 = advance({g_q, r_q}, weights_q[commit_tag_0], pn_cmt_taken[0]);
  wire [CKPT_W-1:0] r_after_1 = advance(r_after_0, weights_q[commit_tag_1], pn_cmt_taken[1]);

  // Training ops of each commit
  logic [LOG2N-1:0] op_row_t0[2][BANKS];
  logic [BANKS-1:0] op_inc_t0[2];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      automatic logic [TAG_W-1:0] tag = k ? commit_tag_1 : commit_tag_0;
      automatic logic taken = pn_cmt_taken[k];
      op_row_t0[k][0] = row_q[tag];
      op_inc_t0[k][0] = taken;
      for (int j = 1; j <= H; j++) begin
        if (k == 0) begin
          op_row_t0[k][j] = cpath_q[j-1];
          op_inc_t0[k][j] = g_q[j-1] == taken;
        end else begin
          op_row_t0[k][j] = (j == 1) ? row_q[commit_tag_0] : cpath_q[j-2];
          op_inc_t0[k][j] = ((j == 1) ? pn_cmt_taken[0] : g_q[j-2]) == taken;
        end
      end
    end
  end

  logic [1:0] t1_fire_q;
  logic [1:0] t1_taken_q;
  logic [1:0] t1_dir_q;
  logic [SUM_W-1:0] t1_y_q[2];
  logic [LOG2N-1:0] t1_row_q[2][BANKS];
  logic [BANKS-1:0] t1_inc_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_q       <= '0;
      g_q       <= '0;
      t1_fire_q <= '0;
      for (int j = 0; j < H; j++) cpath_q[j] <= '0;
    end else begin
      t1_fire_q <= commit;
      if (commit[1]) {g_q, r_q} <= r_after_1;
      else if (commit[0]) {g_q, r_q} <= r_after_0;
      for (int j = 0; j < H; j++) begin
        if (commit[1]) cpath_q[j] <= (j == 0) ? row_q[commit_tag_1] :
            (j == 1) ? row_q[commit_tag_0] : cpath_q[j-2];
        else if (commit[0]) cpath_q[j] <= (j == 0) ? row_q[commit_tag_0] : cpath_q[j-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    t1_taken_q <= pn_cmt_taken;
    t1_dir_q   <= {dir_q[commit_tag_1], dir_q[commit_tag_0]};
    for (int k = 0; k < 2; k++) begin
      t1_y_q[k]   <= y_q[k ? commit_tag_1 : commit_tag_0];
      t1_inc_q[k] <= op_inc_t0[k];
      for (int j = 0; j < BANKS; j++) t1_row_q[k][j] <= op_row_t0[k][j];
    end
  end

  // Training decision in T1
  logic [1:0] trains;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      trains[k] = t1_fire_q[k] && enable_q &&
          (t1_taken_q[k] != t1_dir_q[k] || magnitude(t1_y_q[k]) <= {1'b0, theta_q});
    end
  end

  // UPDATE QUEUE
  // Entry n mod UQ holds the n-th update.
  logic [UQ_W-1:0] push_q;
  logic [BANKS-1:0] untaken_q[UQ];
  logic [BANKS-1:0] pending_q[UQ];
  logic [LOG2N-1:0] uq_row_q[UQ][BANKS];
  logic [BANKS-1:0] uq_inc_q[UQ];

  wire [UQ_W-1:0] push_entry_0 = push_q;
  wire [UQ_W-1:0] push_entry_1 = push_q + UQ_W'(trains[0]);

  // TAKE-EFFECT REPORT
  // An op taken on a held weight takes effect at once. A deferred op joins a
  // lane entry and takes effect in the first cycle, from its take on, in
  // which that entry's old value arrives.
  logic [UQ-1:0] effect[BANKS];
  logic [UQ-1:0] taken_now[BANKS];
  logic [UQ-1:0] joined[BANKS][LANE];
  logic [UQ-1:0] deferred_q[BANKS][LANE];

  always_comb begin
    for (int j = 0; j < BANKS; j++) begin
      effect[j] = '0;
      taken_now[j] = '0;
      for (int e = 0; e < LANE; e++) joined[j][e] = '0;
      for (int k = 0; k < 2; k++) begin
        if (pn_wgt_op_take[2*j+k]) begin
          automatic logic [UQ_W-1:0] q = pn_trn_op_entry_q[(2*j+k)*UQ_W+:UQ_W];
          taken_now[j][q] = 1'b1;
          if (pn_wgt_take_now[2*j+k]) effect[j][q] = 1'b1;
          else joined[j][pn_wgt_take_slot[(2*j+k)*LANE_W+:LANE_W]][q] = 1'b1;
        end
      end
      for (int e = 0; e < LANE; e++) begin
        if (pn_wgt_arrive[j*LANE+e]) effect[j] = effect[j] | deferred_q[j][e] | joined[j][e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < BANKS; j++) for (int e = 0; e < LANE; e++) deferred_q[j][e] <= '0;
    end else begin
      for (int j = 0; j < BANKS; j++) begin
        for (int e = 0; e < LANE; e++) begin
          if (pn_wgt_arrive[j*LANE+e]) deferred_q[j][e] <= '0;
          else deferred_q[j][e] <= deferred_q[j][e] | joined[j][e];
        end
      end
    end
  end

  // Lane errors
  logic [BANKS-1:0] take_unexpected;
  logic [BANKS-1:0] take_mismatch;
  logic [BANKS-1:0] effect_unexpected;
  logic [1:0] push_lost;

  always_comb begin
    for (int j = 0; j < BANKS; j++) begin
      take_unexpected[j] = 1'b0;
      take_mismatch[j] = 1'b0;
      effect_unexpected[j] = 1'b0;
      for (int k = 0; k < 2; k++) begin
        automatic logic [UQ_W-1:0] q = pn_trn_op_entry_q[(2*j+k)*UQ_W+:UQ_W];
        if (pn_wgt_op_take[2*j+k]) begin
          if (!untaken_q[q][j]) take_unexpected[j] = 1'b1;
          if (pn_trn_op_row_q[(2*j+k)*LOG2N+:LOG2N] != uq_row_q[q][j] ||
              pn_trn_op_inc_q[2*j+k] != uq_inc_q[q][j])
            take_mismatch[j] = 1'b1;
        end
      end
      if (pn_wgt_op_take[2*j+1] && pn_trn_op_entry_q[(2*j+1)*UQ_W+:UQ_W] ==
          pn_trn_op_entry_q[(2*j)*UQ_W+:UQ_W])
        take_unexpected[j] = 1'b1;
      for (int q = 0; q < UQ; q++) begin
        if (effect[j][q] && !(pending_q[q][j] && (!untaken_q[q][j] || taken_now[j][q])))
          effect_unexpected[j] = 1'b1;
      end
    end
    for (int k = 0; k < 2; k++) begin
      automatic logic [UQ_W-1:0] e = k ? push_entry_1 : push_entry_0;
      automatic logic [BANKS-1:0] left = pending_q[e];
      for (int j = 0; j < BANKS; j++) if (effect[j][e]) left[j] = 1'b0;
      push_lost[k] = trains[k] && left != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= '0;
      for (int q = 0; q < UQ; q++) begin
        untaken_q[q] <= '0;
        pending_q[q] <= '0;
      end
    end else begin
      push_q <= push_q + UQ_W'(trains[0]) + UQ_W'(trains[1]);
      for (int q = 0; q < UQ; q++) begin
        for (int j = 0; j < BANKS; j++) begin
          if (taken_now[j][q]) untaken_q[q][j] <= 1'b0;
          if (effect[j][q]) pending_q[q][j] <= 1'b0;
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (trains[k]) begin
          automatic logic [UQ_W-1:0] e = k ? push_entry_1 : push_entry_0;
          untaken_q[e] <= '1;
          pending_q[e] <= '1;
          uq_inc_q[e]  <= t1_inc_q[k];
          for (int j = 0; j < BANKS; j++) uq_row_q[e][j] <= t1_row_q[k][j];
        end
      end
    end
  end

  // WEIGHT TABLE
  // Every op takes effect as one saturating step, oldest update first. A
  // block reads the table as it stood at the start of its acceptance cycle.
  logic [WGT_W-1:0] table_q[BANKS][NROWS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < BANKS; j++) for (int r = 0; r < NROWS; r++) table_q[j][r] <= '0;
    end else begin
      for (int j = 0; j < BANKS; j++) begin
        automatic logic [WGT_W-1:0] value[UQ];
        for (int a = 0; a < UQ; a++) begin
          automatic logic [UQ_W-1:0] q = push_q + UQ_W'(a);
          value[a] = table_q[j][uq_row_q[q][j]];
          for (int b = 0; b < a; b++) begin
            automatic logic [UQ_W-1:0] p = push_q + UQ_W'(b);
            if (effect[j][p] && uq_row_q[p][j] == uq_row_q[q][j]) value[a] = value[b];
          end
          value[a] = step(value[a], uq_inc_q[q][j]);
        end
        for (int a = 0; a < UQ; a++) begin
          automatic logic [UQ_W-1:0] q = push_q + UQ_W'(a);
          if (effect[j][q]) table_q[j][uq_row_q[q][j]] <= value[a];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      for (int j = 0; j < BANKS; j++) p1_expect_q[s*ROWW_W+j*WGT_W+:WGT_W] <= table_q[j][row_p0[s]];
    end
  end

  // Packed copies for the proofs
  logic [BANKS*UQ-1:0] effect_bits;
  logic [UQ*BANKS*LOG2N-1:0] uq_row_bits;
  logic [UQ*BANKS-1:0] uq_inc_bits;

  always_comb begin
    for (int q = 0; q < UQ; q++) begin
      for (int j = 0; j < BANKS; j++) begin
        effect_bits[j*UQ+q] = effect[j][q];
        uq_row_bits[(q*BANKS+j)*LOG2N+:LOG2N] = uq_row_q[q][j];
        uq_inc_bits[q*BANKS+j] = uq_inc_q[q][j];
      end
    end
  end

  // Quiet cycles per pending op
  logic [QUIET_W-1:0] quiet_q[UQ][BANKS];
  logic effect_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < UQ; q++) for (int j = 0; j < BANKS; j++) quiet_q[q][j] <= '0;
    end else begin
      for (int q = 0; q < UQ; q++) begin
        for (int j = 0; j < BANKS; j++) begin
          if (!pending_q[q][j] || accept) quiet_q[q][j] <= '0;
          else if (quiet_q[q][j] != '1) quiet_q[q][j] <= quiet_q[q][j] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    effect_late = 1'b0;
    for (int q = 0; q < UQ; q++)
      for (int j = 0; j < BANKS; j++)
        if (quiet_q[q][j] >= QUIET_W'(EFFECT_BOUND)) effect_late = 1'b1;
  end

  // CONDITIONS
  // Each condition holds in every cycle, and its assertion checks it at the
  // following edge.
  wire settled = !redirect_q && !flush_q;

  // SR and SG are checked only in cycles that do not follow a redirect or a
  // flush, because they settle two cycles after each.
  wire ok_sr_path = !rst_n || !settled || pn_sum_sr_q == walk[SR_W-1:0];
  wire ok_sg_path = !rst_n || !settled || pn_sum_hist_q == walk[CKPT_W-1:SR_W];
  wire ok_ring_bound = !rst_n || occ_q <= PTR_W'(RING);

  // Predictions from the same state
  wire ok_rsp_valid = !rst_n || pn_rsp_valid_p2 == p2_valid_q;
  wire ok_rsp_slots = !rst_n || !p2_valid_q || pn_rsp_slot_valid_p2 == p2_live_q;
  wire ok_rsp_hist = !rst_n || !p2_valid_q || pn_rsp_hist_p2 == p2_hist_q;
  wire ok_rsp_slot_0 = !rst_n || !p2_valid_q || !p2_live_q[0] ||
      {pn_rsp_taken_p2[0], pn_rsp_y_p2[0+:SUM_W], pn_rsp_tag_p2[0+:TAG_W]} ==
      {p2_dir_q[0], p2_y_q[0+:SUM_W], p2_tag_q[0+:TAG_W]};
  wire ok_rsp_slot_1 = !rst_n || !p2_valid_q || !p2_live_q[1] ||
      {pn_rsp_taken_p2[1], pn_rsp_y_p2[SUM_W+:SUM_W], pn_rsp_tag_p2[TAG_W+:TAG_W]} ==
      {p2_dir_q[1], p2_y_q[SUM_W+:SUM_W], p2_tag_q[TAG_W+:TAG_W]};

  // Recovery winner
  wire ok_winner = !rst_n || pn_rcv_redirect == redirect;
  wire ok_winner_tag = !rst_n || !redirect ||
      {pn_rcv_redirect_tag, pn_rcv_redirect_keep} == {winner_tag, winner_keep};

  // Each commit trains once
  wire ok_take_expected = !rst_n || take_unexpected == '0;
  wire ok_take_op = !rst_n || take_mismatch == '0;
  wire ok_effect_expected = !rst_n || effect_unexpected == '0;
  wire ok_push_free = !rst_n || push_lost == 2'b00;
  wire ok_effect_bound = !rst_n || !effect_late;

  // Weight reads match the table
  wire ok_weight_read_0 = !rst_n || !p1_valid_q || !p1_svalid_q[0] ||
      p1_w_0 == p1_expect_q[0+:ROWW_W];
  wire ok_weight_read_1 = !rst_n || !p1_valid_q || !p1_svalid_q[1] ||
      p1_w_1 == p1_expect_q[ROWW_W+:ROWW_W];

  // RECOVERY
  a_sr_path :
  assert property (@(posedge clk) ok_sr_path);

  a_sg_path :
  assert property (@(posedge clk) ok_sg_path);

  a_ring_bound :
  assert property (@(posedge clk) ok_ring_bound);

  a_rsp_valid :
  assert property (@(posedge clk) ok_rsp_valid);

  a_rsp_slots :
  assert property (@(posedge clk) ok_rsp_slots);

  a_rsp_hist :
  assert property (@(posedge clk) ok_rsp_hist);

  a_rsp_slot_0 :
  assert property (@(posedge clk) ok_rsp_slot_0);

  a_rsp_slot_1 :
  assert property (@(posedge clk) ok_rsp_slot_1);

  a_winner :
  assert property (@(posedge clk) ok_winner);

  a_winner_tag :
  assert property (@(posedge clk) ok_winner_tag);

  // TRAINING
  a_take_expected :
  assert property (@(posedge clk) ok_take_expected);

  a_take_op :
  assert property (@(posedge clk) ok_take_op);

  a_effect_expected :
  assert property (@(posedge clk) ok_effect_expected);

  a_push_free :
  assert property (@(posedge clk) ok_push_free);

  a_effect_bound :
  assert property (@(posedge clk) ok_effect_bound);

  // WEIGHTS
  a_weight_read_0 :
  assert property (@(posedge clk) ok_weight_read_0);

  a_weight_read_1 :
  assert property (@(posedge clk) ok_weight_read_1);

endmodule

bind pn_bpu pn_bpu_inv_chk #(
    .H     (H),
    .LOG2N (LOG2N),
    .RING_W(RING_W),
    .UQ_W  (UQ_W),
    .LANE_W(LANE_W)
) u_pn_bpu_inv_chk (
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
    .pn_res_valid         (pn_res_valid),
    .pn_res_tag           (pn_res_tag),
    .pn_res_taken         (pn_res_taken),
    .pn_sqa_valid         (pn_sqa_valid),
    .pn_sqa_tag           (pn_sqa_tag),
    .pn_cmt_valid         (pn_cmt_valid),
    .pn_cmt_ready         (pn_cmt_ready),
    .pn_cmt_taken         (pn_cmt_taken),
    .pn_flush             (pn_flush),
    .pn_apb_psel          (pn_apb_psel),
    .pn_apb_penable       (pn_apb_penable),
    .pn_apb_pwrite        (pn_apb_pwrite),
    .pn_apb_paddr         (pn_apb_paddr),
    .pn_apb_pwdata        (pn_apb_pwdata),
    .pn_apb_pready        (pn_apb_pready),
    .pn_wgt_w_p1          (pn_wgt_w_p1),
    .pn_sum_sr_q          (pn_sum_sr_q),
    .pn_sum_hist_q        (pn_sum_hist_q),
    .pn_rcv_redirect      (pn_rcv_redirect),
    .pn_rcv_redirect_tag  (pn_rcv_redirect_tag),
    .pn_rcv_redirect_keep (pn_rcv_redirect_keep),
    .pn_trn_op_row_q      (pn_trn_op_row_q),
    .pn_trn_op_inc_q      (pn_trn_op_inc_q),
    .pn_trn_op_entry_q    (pn_trn_op_entry_q),
    .pn_wgt_op_take       (pn_wgt_op_take),
    .pn_wgt_take_now      (pn_wgt_take_now),
    .pn_wgt_take_slot     (pn_wgt_take_slot),
    .pn_wgt_arrive        (pn_wgt_arrive)
);
