module pn_itp_rcv_formal_chk #(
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
    pn_ireq_slot_valid_p0,
    pn_irsp_valid_p2,
    pn_irsp_slot_valid_p2,
    pn_irsp_hit_p2,
    pn_irsp_target_p2,
    pn_irsp_tag_p2,
    pn_ires_valid,
    pn_ires_tag,
    pn_ires_target,
    pn_ires_redirect,
    pn_isqa_valid,
    pn_isqa_all,
    pn_isqa_tag,
    pn_icmt_valid,
    pn_icmt_ready,
    pn_icmt_tag,
    pn_iflush,
    pn_ircv_sph_q,
    pn_ircv_fold_q,
    pn_ircv_rollback,
    pn_ircv_keep,
    pn_ircv_room,
    pn_ircv_fix_valid,
    pn_ircv_fix_tag,
    pn_ircv_fix_chunk
);

  // verilator lint_off UNUSEDPARAM
  `include "pn_itp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer WIDEST_W = T0_W > TAB_W ? T0_W : TAB_W;
  localparam integer SWEEP_AW = WIDEST_W > 7 ? 7 : WIDEST_W;  // memories of 128 entries at most
  localparam integer SWEEP = 1 << SWEEP_AW;
  localparam integer S_W = PTR_W + 1;  // survivor counts with room for RING - 1 + 2

  input logic clk;
  input logic rst_n;
  input logic pn_ireq_valid_p0;
  input logic pn_ireq_ready_p0;
  input logic pn_ireq_slot_valid_p0;
  input logic pn_irsp_valid_p2;
  input logic pn_irsp_slot_valid_p2;
  input logic pn_irsp_hit_p2;
  input logic [TGT_W-1:0] pn_irsp_target_p2;
  input logic [TAG_W-1:0] pn_irsp_tag_p2;
  input logic [SLOTS-1:0] pn_ires_valid;
  input logic [SLOTS*TAG_W-1:0] pn_ires_tag;
  input logic [SLOTS*TGT_W-1:0] pn_ires_target;
  input logic [SLOTS-1:0] pn_ires_redirect;
  input logic pn_isqa_valid;
  input logic pn_isqa_all;
  input logic [TAG_W-1:0] pn_isqa_tag;
  input logic [SLOTS-1:0] pn_icmt_valid;
  input logic pn_icmt_ready;
  input logic [SLOTS*TAG_W-1:0] pn_icmt_tag;
  input logic pn_iflush;
  input logic [HIST_W-1:0] pn_ircv_sph_q;
  input logic [FOLD_W-1:0] pn_ircv_fold_q;
  input logic pn_ircv_rollback;
  input logic [PTR_W-1:0] pn_ircv_keep;
  input logic pn_ircv_room;
  input logic pn_ircv_fix_valid;
  input logic [TAG_W-1:0] pn_ircv_fix_tag;
  input logic [CHUNK_W-1:0] pn_ircv_fix_chunk;

  // PATH HISTORY FUNCTIONS
  function automatic logic [CHUNK_W-1:0] chunk_of(input logic [TGT_W-1:0] target);
    return target[7:0] ^ target[15:8] ^ target[23:16] ^ target[31:24] ^ {2'b00, target[37:32]};
  endfunction

  // The oldest chunk drops out.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [HIST_W-1:0] shift_in(input logic [HIST_W-1:0] history,
                                                 input logic [CHUNK_W-1:0] chunk);
    return {history[HIST_W-CHUNK_W-1:0], chunk};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Fields of w bits from bit 0 upwards, XORed
  function automatic logic [15:0] fold_to(input logic [15:0] value, input integer w);
    logic [15:0] result;
    result = '0;
    for (int b = 0; b < 16; b++) result[b%w] = result[b%w] ^ value[b];
    return result;
  endfunction

  function automatic logic [15:0] rotate_left(input logic [15:0] value, input integer w,
                                              input integer by);
    logic [15:0] result;
    result = '0;
    for (int b = 0; b < w; b++) result[(b+by)%w] = value[b];
    return result;
  endfunction

  // Index folds of T1 to TNT, then their tag folds
  function automatic logic [FOLD_W-1:0] folds_of(input logic [HIST_W-1:0] history);
    logic [FOLD_W-1:0] result;
    logic [15:0] chunk;
    logic [15:0] index_fold;
    logic [15:0] tag_fold;
    result = '0;
    for (int k = 1; k <= NT; k++) begin
      index_fold = '0;
      tag_fold   = '0;
      for (int i = 0; i < (1 << (k - 1)); i++) begin
        chunk = {8'h00, history[i*CHUNK_W+:CHUNK_W]};
        index_fold = index_fold ^ rotate_left(fold_to(chunk, TAB_W), TAB_W, i % TAB_W);
        tag_fold = tag_fold ^ rotate_left(chunk, ITAG_W, (3 * i) % ITAG_W);
      end
      result[(k-1)*TAB_W+:TAB_W] = index_fold[TAB_W-1:0];
      result[NT*TAB_W+(k-1)*ITAG_W+:ITAG_W] = tag_fold[ITAG_W-1:0];
    end
    return result;
  endfunction

  // RESET AND SWEEP
  // Two flops stand for the synchronizer. Checks start at the second edge
  // seen in reset, since a random start resets the block only at the first.
  logic seen_reset;
  logic sync_meta_q;
  logic up;
  logic [7:0] sweep_count_q;

  initial seen_reset = 1'b0;
  always @(posedge clk) if (rst_n === 1'b0) seen_reset <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q   <= 1'b0;
      up            <= 1'b0;
      sweep_count_q <= '0;
    end else begin
      sync_meta_q <= 1'b1;
      up          <= sync_meta_q;
      if (up && sweep_count_q != 8'(SWEEP)) sweep_count_q <= sweep_count_q + 1'b1;
    end
  end

  wire sweep = !up || sweep_count_q != 8'(SWEEP);

  // SHADOW STATE
  // The occ_q branches from head_q on are live. A branch allocated at the
  // last edge is answered in this cycle, and its chunk comes from the answer.
  logic [TAG_W-1:0] head_q;
  logic [PTR_W-1:0] occ_q;
  logic [RING*CHUNK_W-1:0] chunk_q;
  logic [HIST_W-1:0] cph_q;
  logic p1_valid_q;  // accepted last cycle and not flushed
  logic p1_slot_q;
  logic answer_q;  // response due now
  logic alloc_q;  // and it carries a new branch
  logic [TAG_W-1:0] alloc_tag_q;
  logic flush_q;
  logic flush_2_q;
  logic recovered_q;

  // PORT FIELDS
  logic [TAG_W-1:0] res_tag[SLOTS];
  logic [TGT_W-1:0] res_target[SLOTS];
  logic [TAG_W-1:0] cmt_tag[SLOTS];

  always_comb begin
    for (int p = 0; p < SLOTS; p++) begin
      res_tag[p]    = pn_ires_tag[p*TAG_W+:TAG_W];
      res_target[p] = pn_ires_target[p*TGT_W+:TGT_W];
      cmt_tag[p]    = pn_icmt_tag[p*TAG_W+:TAG_W];
    end
  end

  function automatic logic [TAG_W-1:0] age_of(input logic [TAG_W-1:0] tag);
    return tag - head_q;
  endfunction

  function automatic logic live(input logic [TAG_W-1:0] tag);
    return {1'b0, age_of(tag)} < occ_q;
  endfunction

  // Entries are picked by compare rather than by a part select with a
  // variable base, which the proof flow would widen to 32-bit shifts.
  function automatic logic [CHUNK_W-1:0] chunk_at(input logic [RING*CHUNK_W-1:0] chunks,
                                                  input logic [TAG_W-1:0] tag);
    logic [CHUNK_W-1:0] result;
    result = '0;
    for (int t = 0; t < RING; t++) if (TAG_W'(t) == tag) result = chunks[t*CHUNK_W+:CHUNK_W];
    return result;
  endfunction

  // CHUNKS AS THEY STAND
  wire [CHUNK_W-1:0] answer_chunk = pn_irsp_hit_p2 ? chunk_of(pn_irsp_target_p2) : '0;
  logic [RING*CHUNK_W-1:0] chunk_now;

  always_comb begin
    chunk_now = chunk_q;
    for (int t = 0; t < RING; t++) begin
      if (alloc_q && TAG_W'(t) == alloc_tag_q) chunk_now[t*CHUNK_W+:CHUNK_W] = answer_chunk;
    end
  end

  // COMMITS THAT TAKE EFFECT
  logic [SLOTS-1:0] take;
  logic [PTR_W-1:0] takes;

  always_comb begin
    take[0] = !sweep && pn_icmt_valid[0] && pn_icmt_ready && occ_q != '0 && cmt_tag[0] == head_q;
    take[1] = take[0] && pn_icmt_valid[1] && occ_q > PTR_W'(1) &&
        cmt_tag[1] == TAG_W'(head_q + 1'b1);
    takes = PTR_W'(take[0]) + PTR_W'(take[1]);
  end

  // WINNER
  // Redirects are weighed first and a squash must beat them strictly, so a
  // redirect wins on equal S.
  logic [SLOTS-1:0] res_event;
  logic sqa_event;
  logic all_event;
  logic win;
  logic win_redirect;
  logic [S_W-1:0] win_keep;
  logic [TAG_W-1:0] win_tag;
  logic [TGT_W-1:0] win_target;

  always_comb begin
    win_keep = S_W'(RING + 1);
    win_redirect = 1'b0;
    win_tag = '0;
    win_target = '0;
    for (int p = 0; p < SLOTS; p++) begin
      res_event[p] = pn_ires_valid[p] && pn_ires_redirect[p] && live(res_tag[p]);
      if (res_event[p] && S_W'(age_of(res_tag[p])) + 1'b1 < win_keep) begin
        win_keep = S_W'(age_of(res_tag[p])) + 1'b1;
        win_redirect = 1'b1;
        win_tag = res_tag[p];
        win_target = res_target[p];
      end
    end
    sqa_event = pn_isqa_valid && !pn_isqa_all && live(pn_isqa_tag);
    if (sqa_event && S_W'(age_of(pn_isqa_tag)) + 1'b1 < win_keep) begin
      win_keep = S_W'(age_of(pn_isqa_tag)) + 1'b1;
      win_redirect = 1'b0;
      win_tag = pn_isqa_tag;
    end
    all_event = pn_isqa_valid && pn_isqa_all && !sweep;
    if (all_event && S_W'(takes) < win_keep) begin
      win_keep = S_W'(takes);
      win_redirect = 1'b0;
    end
    win = |res_event || sqa_event || all_event;
  end

  wire rollback = up && (pn_iflush || win);
  wire [PTR_W-1:0] keep = pn_iflush ? takes : PTR_W'(win_keep);
  wire fix = win && win_redirect && !pn_iflush;
  wire [CHUNK_W-1:0] fix_chunk = chunk_of(win_target);
  wire room = win && !pn_iflush && !sweep && win_keep <= S_W'(takes) + S_W'(RING - 1);

  // READY
  wire [S_W-1:0] ready_need = S_W'(occ_q) + S_W'(p1_valid_q) + 1'b1;
  wire ready = (!sweep && ready_need <= S_W'(RING)) || room;

  // HISTORY ALONG THE PATH
  // CPH shifted by the chunk of each live branch, oldest first
  logic [HIST_W-1:0] path;

  always_comb begin
    path = cph_q;
    for (int a = 0; a < RING; a++) begin
      if (PTR_W'(a) < occ_q) path = shift_in(path, chunk_at(chunk_now, TAG_W'(head_q + a)));
    end
  end

  // NEXT STATE
  logic [HIST_W-1:0] cph_d;
  logic [RING*CHUNK_W-1:0] chunk_d;
  wire alloc = p1_valid_q && p1_slot_q && !rollback;

  always_comb begin
    chunk_d = chunk_now;
    for (int t = 0; t < RING; t++) begin
      if (fix && TAG_W'(t) == win_tag) chunk_d[t*CHUNK_W+:CHUNK_W] = fix_chunk;
    end
    cph_d = cph_q;
    for (int k = 0; k < SLOTS; k++) begin
      if (take[k]) cph_d = shift_in(cph_d, chunk_at(chunk_d, TAG_W'(head_q + k)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q      <= '0;
      occ_q       <= '0;
      cph_q       <= '0;
      p1_valid_q  <= 1'b0;
      answer_q    <= 1'b0;
      alloc_q     <= 1'b0;
      flush_q     <= 1'b0;
      flush_2_q   <= 1'b0;
      recovered_q <= 1'b0;
    end else if (!up) begin
      head_q      <= '0;
      occ_q       <= '0;
      cph_q       <= '0;
      p1_valid_q  <= 1'b0;
      answer_q    <= 1'b0;
      alloc_q     <= 1'b0;
      flush_q     <= 1'b0;
      flush_2_q   <= 1'b0;
      recovered_q <= 1'b0;
    end else begin
      head_q      <= head_q + TAG_W'(takes);
      occ_q       <= rollback ? keep - takes : occ_q - takes + PTR_W'(alloc);
      cph_q       <= cph_d;
      p1_valid_q  <= pn_ireq_valid_p0 && pn_ireq_ready_p0 && !pn_iflush;
      answer_q    <= p1_valid_q && !rollback;
      alloc_q     <= alloc;
      flush_q     <= pn_iflush;
      flush_2_q   <= flush_q;
      recovered_q <= (win && !pn_iflush) || flush_q;
    end
  end

  always_ff @(posedge clk) begin
    chunk_q <= chunk_d;
    if (pn_ireq_valid_p0 && pn_ireq_ready_p0) p1_slot_q <= pn_ireq_slot_valid_p0;
    if (alloc) alloc_tag_q <= TAG_W'(head_q + occ_q);
  end

  // CONDITIONS
  // Each holds in every cycle once checking has started. SPH after a flush
  // alone is of no consequence, because the next cycle reloads it.
  wire checking = seen_reset;
  wire sph_defined = !(flush_q && !flush_2_q);
  wire [FOLD_W-1:0] path_folds = folds_of(path);

  wire ok_sph_recovery = !checking || !recovered_q ||
      (pn_ircv_sph_q == path && pn_ircv_fold_q == path_folds);
  wire ok_sph_path = !checking || !sph_defined || pn_ircv_sph_q == path;
  wire ok_fold_path = !checking || !sph_defined || pn_ircv_fold_q == path_folds;
  wire ok_rollback = !checking || !up || pn_ircv_rollback == rollback;
  wire ok_keep = !checking || !rollback || pn_ircv_keep == keep;
  wire ok_fix = !checking || !up || (pn_ircv_fix_valid == fix &&
      (!fix || (pn_ircv_fix_tag == win_tag && pn_ircv_fix_chunk == fix_chunk)));
  wire ok_room = !checking || !up || pn_ircv_room == room;
  wire ok_ready = !checking || pn_ireq_ready_p0 == (up && ready);
  wire ok_response = !checking || (pn_irsp_valid_p2 == answer_q &&
      (!answer_q || pn_irsp_slot_valid_p2 == alloc_q) &&
      (!alloc_q || pn_irsp_tag_p2 == alloc_tag_q));

  // ASSERTIONS
  a_rcv_sph_recovery :
  assert property (@(posedge clk) ok_sph_recovery);

  a_rcv_sph_path :
  assert property (@(posedge clk) ok_sph_path);

  a_rcv_fold_path :
  assert property (@(posedge clk) ok_fold_path);

  a_rcv_rollback :
  assert property (@(posedge clk) ok_rollback);

  a_rcv_keep :
  assert property (@(posedge clk) ok_keep);

  a_rcv_fix :
  assert property (@(posedge clk) ok_fix);

  a_rcv_room :
  assert property (@(posedge clk) ok_room);

  a_rcv_ready :
  assert property (@(posedge clk) ok_ready);

  a_rcv_response :
  assert property (@(posedge clk) ok_response);

endmodule

bind pn_itp pn_itp_rcv_formal_chk #(
    .T0_W  (T0_W),
    .NT    (NT),
    .TAB_W (TAB_W),
    .RING_W(RING_W),
    .UQ_W  (UQ_W)
) u_itp_rcv_formal_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pn_ireq_valid_p0     (pn_ireq_valid_p0),
    .pn_ireq_ready_p0     (pn_ireq_ready_p0),
    .pn_ireq_slot_valid_p0(pn_ireq_slot_valid_p0),
    .pn_irsp_valid_p2     (pn_irsp_valid_p2),
    .pn_irsp_slot_valid_p2(pn_irsp_slot_valid_p2),
    .pn_irsp_hit_p2       (pn_irsp_hit_p2),
    .pn_irsp_target_p2    (pn_irsp_target_p2),
    .pn_irsp_tag_p2       (pn_irsp_tag_p2),
    .pn_ires_valid        (pn_ires_valid),
    .pn_ires_tag          (pn_ires_tag),
    .pn_ires_target       (pn_ires_target),
    .pn_ires_redirect     (pn_ires_redirect),
    .pn_isqa_valid        (pn_isqa_valid),
    .pn_isqa_all          (pn_isqa_all),
    .pn_isqa_tag          (pn_isqa_tag),
    .pn_icmt_valid        (pn_icmt_valid),
    .pn_icmt_ready        (pn_icmt_ready),
    .pn_icmt_tag          (pn_icmt_tag),
    .pn_iflush            (pn_iflush),
    .pn_ircv_sph_q        (pn_ircv_sph_q),
    .pn_ircv_fold_q       (pn_ircv_fold_q),
    .pn_ircv_rollback     (pn_ircv_rollback),
    .pn_ircv_keep         (pn_ircv_keep),
    .pn_ircv_room         (pn_ircv_room),
    .pn_ircv_fix_valid    (pn_ircv_fix_valid),
    .pn_ircv_fix_tag      (pn_ircv_fix_tag),
    .pn_ircv_fix_chunk    (pn_ircv_fix_chunk)
);
