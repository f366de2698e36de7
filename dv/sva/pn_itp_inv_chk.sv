module pn_itp_inv_chk #(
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
    pn_ireq_addr_p0,
    pn_ireq_slot_valid_p0,
    pn_ireq_slot_offset_p0,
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
    pn_icmt_target,
    pn_iflush,
    pn_ireq_fire_p0,
    pn_ireq_t0_index_p0,
    pn_ireq_index_p0,
    pn_ireq_tag_p0,
    pn_ireq_ind_p1,
    pn_ireq_alloc_p1,
    pn_ireq_pc_p1,
    pn_itab_sweep,
    pn_itab_hit_p1,
    pn_itab_target_p1,
    pn_itab_strong_p1,
    pn_itab_chunk_p1,
    pn_itab_prov_p1,
    pn_itab_alt_p1,
    pn_itab_prov_target_p1,
    pn_itab_prov_ctr_p1,
    pn_itab_alt_target_p1,
    pn_itab_u,
    pn_itrk_tail_q,
    pn_itrk_head_q,
    pn_itrk_occ_q,
    pn_itrk_occ_d,
    pn_itrk_live_q,
    pn_itrk_cmt_take,
    pn_itrk_cmt_final,
    pn_itrk_res_ckpt,
    pn_itrk_sqa_ckpt,
    pn_itrk_sqa_final,
    pn_itrk_old_ckpt,
    pn_itrk_rec_t1,
    pn_itrk_fold_t1,
    pn_ircv_sph_q,
    pn_ircv_fold_q,
    pn_ircv_fold_d,
    pn_ircv_rollback,
    pn_ircv_keep,
    pn_ircv_room,
    pn_ircv_fix_valid,
    pn_ircv_fix_tag,
    pn_ircv_fix_chunk,
    pn_iupd_cmt_tag_t1,
    pn_iupd_cph_q,
    pn_iupd_t0_we,
    pn_iupd_t0_index,
    pn_iupd_t0_wdata,
    pn_iupd_index,
    pn_iupd_we,
    pn_iupd_wdata,
    pn_iupd_u_we,
    pn_iupd_u_wdata,
    pn_iupd_misp_t1,
    pn_iupd_level_q,
    pn_icsr_enable
);

  // verilator lint_off UNUSEDPARAM
  `include "pn_itp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LVL_TOP = NT + 1;  // level code of TNT

  input logic clk;
  input logic rst_n;
  input logic pn_ireq_valid_p0;
  input logic pn_ireq_ready_p0;
  input logic [ADDR_W-1:0] pn_ireq_addr_p0;
  input logic pn_ireq_slot_valid_p0;
  input logic [OFS_W-1:0] pn_ireq_slot_offset_p0;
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
  input logic [SLOTS*TGT_W-1:0] pn_icmt_target;
  input logic pn_iflush;
  input logic pn_ireq_fire_p0;
  input logic [T0_W-1:0] pn_ireq_t0_index_p0;
  input logic [NT*TAB_W-1:0] pn_ireq_index_p0;
  input logic [NT*ITAG_W-1:0] pn_ireq_tag_p0;
  input logic pn_ireq_ind_p1;
  input logic pn_ireq_alloc_p1;
  input logic [PC_W-1:0] pn_ireq_pc_p1;
  input logic pn_itab_sweep;
  input logic pn_itab_hit_p1;
  input logic [TGT_W-1:0] pn_itab_target_p1;
  input logic pn_itab_strong_p1;
  input logic [CHUNK_W-1:0] pn_itab_chunk_p1;
  input logic [LVL_W-1:0] pn_itab_prov_p1;
  input logic [LVL_W-1:0] pn_itab_alt_p1;
  input logic [TGT_W-1:0] pn_itab_prov_target_p1;
  input logic [CTR_W-1:0] pn_itab_prov_ctr_p1;
  input logic [TGT_W-1:0] pn_itab_alt_target_p1;
  input logic [NT-1:0] pn_itab_u;
  input logic [TAG_W-1:0] pn_itrk_tail_q;
  input logic [PTR_W-1:0] pn_itrk_head_q;
  input logic [PTR_W-1:0] pn_itrk_occ_q;
  input logic [PTR_W-1:0] pn_itrk_occ_d;
  input logic [RING-1:0] pn_itrk_live_q;
  input logic [SLOTS-1:0] pn_itrk_cmt_take;
  input logic [SLOTS*CHUNK_W-1:0] pn_itrk_cmt_final;
  input logic [SLOTS*CKPT_W-1:0] pn_itrk_res_ckpt;
  input logic [CKPT_W-1:0] pn_itrk_sqa_ckpt;
  input logic [CHUNK_W-1:0] pn_itrk_sqa_final;
  input logic [3*CKPT_W-1:0] pn_itrk_old_ckpt;
  input logic [SLOTS*REC_W-1:0] pn_itrk_rec_t1;
  input logic [SLOTS*FOLD_W-1:0] pn_itrk_fold_t1;
  input logic [HIST_W-1:0] pn_ircv_sph_q;
  input logic [FOLD_W-1:0] pn_ircv_fold_q;
  input logic [FOLD_W-1:0] pn_ircv_fold_d;
  input logic pn_ircv_rollback;
  input logic [PTR_W-1:0] pn_ircv_keep;
  input logic pn_ircv_room;
  input logic pn_ircv_fix_valid;
  input logic [TAG_W-1:0] pn_ircv_fix_tag;
  input logic [CHUNK_W-1:0] pn_ircv_fix_chunk;
  input logic [SLOTS*TAG_W-1:0] pn_iupd_cmt_tag_t1;
  input logic [HIST_W-1:0] pn_iupd_cph_q;
  input logic pn_iupd_t0_we;
  input logic [T0_W-1:0] pn_iupd_t0_index;
  input logic [T0E_W-1:0] pn_iupd_t0_wdata;
  input logic [NT*TAB_W-1:0] pn_iupd_index;
  input logic [NT-1:0] pn_iupd_we;
  input logic [NT*TABE_W-1:0] pn_iupd_wdata;
  input logic [NT-1:0] pn_iupd_u_we;
  input logic [NT-1:0] pn_iupd_u_wdata;
  input logic [SLOTS-1:0] pn_iupd_misp_t1;
  input logic [UQ_W:0] pn_iupd_level_q;
  input logic pn_icsr_enable;

  // HASHES
  // fold_w(x) puts bit b of x on bit b mod w.
  function automatic logic [63:0] fold(input logic [63:0] value, input int value_w, input int w);
    logic [63:0] result = '0;
    for (int b = 0; b < value_w; b++) result[b%w] = result[b%w] ^ value[b];
    return result;
  endfunction

  function automatic logic [63:0] rotl(input logic [63:0] value, input int w, input int by);
    logic [63:0] result = '0;
    for (int b = 0; b < w; b++) result[(b+by)%w] = value[b];
    return result;
  endfunction

  function automatic logic [CHUNK_W-1:0] chunk_of(input logic [TGT_W-1:0] target);
    return CHUNK_W'(fold(64'(target), TGT_W, CHUNK_W));
  endfunction

  function automatic logic [HIST_W-1:0] shift(input logic [HIST_W-1:0] history,
                                              input logic [CHUNK_W-1:0] chunk);
    return {history[HIST_W-CHUNK_W-1:0], chunk};
  endfunction

  // F_k below G_k, T1 lowest
  function automatic logic [FOLD_W-1:0] folds_of(input logic [HIST_W-1:0] history);
    logic [FOLD_W-1:0] result = '0;
    for (int k = 1; k <= NT; k++) begin
      logic [63:0] index_fold = '0;
      logic [63:0] tag_fold = '0;
      for (int i = 0; i < (1 << (k - 1)); i++) begin
        logic [63:0] chunk = 64'(history[i*CHUNK_W+:CHUNK_W]);
        index_fold = index_fold ^ rotl(fold(chunk, CHUNK_W, TAB_W), TAB_W, i % TAB_W);
        tag_fold   = tag_fold ^ rotl(chunk, ITAG_W, (3 * i) % ITAG_W);
      end
      result[(k-1)*TAB_W+:TAB_W] = TAB_W'(index_fold);
      result[IFOLD_W+(k-1)*ITAG_W+:ITAG_W] = ITAG_W'(tag_fold);
    end
    return result;
  endfunction

  function automatic logic [CKPT_W-1:0] ckpt_of(input logic [HIST_W-1:0] history);
    return {folds_of(history), history};
  endfunction

  function automatic logic [T0_W-1:0] t0_index_of(input logic [PC_W-1:0] pc);
    return T0_W'(fold(64'(pc), PC_W, T0_W));
  endfunction

  function automatic logic [NT*TAB_W-1:0] index_of(input logic [PC_W-1:0] pc,
                                                   input logic [HIST_W-1:0] history);
    logic [FOLD_W-1:0] folds = folds_of(history);
    logic [TAB_W-1:0] pc_fold = TAB_W'(fold(64'(pc), PC_W, TAB_W));
    logic [NT*TAB_W-1:0] result;
    for (int k = 0; k < NT; k++) result[k*TAB_W+:TAB_W] = pc_fold ^ folds[k*TAB_W+:TAB_W];
    return result;
  endfunction

  function automatic logic [NT*ITAG_W-1:0] tag_of(input logic [PC_W-1:0] pc,
                                                  input logic [HIST_W-1:0] history);
    logic [FOLD_W-1:0] folds = folds_of(history);
    logic [ITAG_W-1:0] pc_fold = ITAG_W'(fold(64'(pc >> TAB_W), PC_W - TAB_W, ITAG_W));
    logic [NT*ITAG_W-1:0] result;
    for (int k = 0; k < NT; k++)
    result[k*ITAG_W+:ITAG_W] = pc_fold ^ folds[IFOLD_W+k*ITAG_W+:ITAG_W];
    return result;
  endfunction

  // Answered target of a record
  function automatic logic use_alt(input logic [LVL_W-1:0] prov, input logic [LVL_W-1:0] alt,
                                   input logic [CTR_W-1:0] prov_ctr);
    return prov > LVL_T0 && prov_ctr == '0 && alt != LVL_NONE;
  endfunction

  // Write data mask by table
  function automatic logic [NT*TABE_W-1:0] expand(input logic [NT-1:0] mask);
    logic [NT*TABE_W-1:0] result;
    for (int k = 0; k < NT; k++) result[k*TABE_W+:TABE_W] = {TABE_W{mask[k]}};
    return result;
  endfunction

  // FIELDS
  logic [TAG_W-1:0] res_tag[SLOTS];
  logic [TGT_W-1:0] res_target[SLOTS];
  logic [TAG_W-1:0] cmt_tag[SLOTS];
  logic [TGT_W-1:0] cmt_target[SLOTS];

  always_comb begin
    for (int p = 0; p < SLOTS; p++) begin
      res_tag[p]    = pn_ires_tag[p*TAG_W+:TAG_W];
      res_target[p] = pn_ires_target[p*TGT_W+:TGT_W];
      cmt_tag[p]    = pn_icmt_tag[p*TAG_W+:TAG_W];
      cmt_target[p] = pn_icmt_target[p*TGT_W+:TGT_W];
    end
  end

  wire [TAG_W-1:0] head_tag = pn_itrk_head_q[TAG_W-1:0];
  wire [1:0] ncmt = 2'(pn_itrk_cmt_take[0]) + 2'(pn_itrk_cmt_take[1]);
  wire active = !pn_itab_sweep;

  function automatic logic [TAG_W-1:0] age_of(input logic [TAG_W-1:0] tag);
    return tag - head_tag;
  endfunction

  function automatic logic is_live(input logic [TAG_W-1:0] tag);
    return {1'b0, age_of(tag)} < pn_itrk_occ_q;
  endfunction

  // A cycle with a $past() that reaches back into reset is not checked.
  logic [1:0] out_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_cycles <= '0;
    else if (out_cycles != 2'd3) out_cycles <= out_cycles + 1'b1;
  end
  wire past_1 = out_cycles != 2'd0;
  wire past_2 = out_cycles[1];

  // WINNER FROM THE PORTS
  logic [SLOTS-1:0] res_event;
  logic sqa_event;
  logic all_event;
  logic [PTR_W:0] win_keep;
  logic win_redirect;
  logic win_all;
  logic win_sqa;
  logic [TAG_W-1:0] win_tag;
  logic [TGT_W-1:0] win_target;
  logic win;

  always_comb begin
    win_keep = '1;
    win_redirect = 1'b0;
    win_all = 1'b0;
    win_sqa = 1'b0;
    win_tag = '0;
    win_target = '0;
    for (int p = 0; p < SLOTS; p++) begin
      res_event[p] = active && pn_ires_valid[p] && pn_ires_redirect[p] && is_live(res_tag[p]);
      if (res_event[p] && (PTR_W + 1)'(age_of(res_tag[p])) + 1'b1 < win_keep) begin
        win_keep = (PTR_W + 1)'(age_of(res_tag[p])) + 1'b1;
        win_redirect = 1'b1;
        win_tag = res_tag[p];
        win_target = res_target[p];
      end
    end
    sqa_event = active && pn_isqa_valid && !pn_isqa_all && is_live(pn_isqa_tag);
    if (sqa_event && (PTR_W + 1)'(age_of(pn_isqa_tag)) + 1'b1 < win_keep) begin
      win_keep = (PTR_W + 1)'(age_of(pn_isqa_tag)) + 1'b1;
      win_redirect = 1'b0;
      win_sqa = 1'b1;
      win_tag = pn_isqa_tag;
    end
    all_event = active && pn_isqa_valid && pn_isqa_all;
    if (all_event && (PTR_W + 1)'(ncmt) < win_keep) begin
      win_keep = (PTR_W + 1)'(ncmt);
      win_redirect = 1'b0;
      win_sqa = 1'b0;
      win_all = 1'b1;
    end
    win = (|res_event || sqa_event || all_event) && !pn_iflush;
  end

  // SHADOW OF EACH ALLOCATED BRANCH
  logic [HIST_W-1:0] ckpt_shadow[RING];
  logic [CHUNK_W-1:0] final_shadow[RING];
  logic [REC_W-1:0] rec_shadow[RING];

  wire [REC_W-1:0] rec_p1 = {
    pn_itab_hit_p1,
    pn_itab_alt_target_p1,
    pn_itab_prov_ctr_p1,
    pn_itab_prov_target_p1,
    pn_itab_alt_p1,
    pn_itab_prov_p1,
    pn_ireq_pc_p1
  };

  always_ff @(posedge clk) begin
    if (pn_ireq_alloc_p1) begin
      ckpt_shadow[pn_itrk_tail_q]  <= pn_ircv_sph_q;
      final_shadow[pn_itrk_tail_q] <= pn_itab_chunk_p1;
      rec_shadow[pn_itrk_tail_q]   <= rec_p1;
    end
    if (win && win_redirect) final_shadow[win_tag] <= chunk_of(win_target);
  end

  // EXPECTED HISTORIES
  logic [HIST_W-1:0] cph_next;
  logic [HIST_W-1:0] restore;
  logic flush_q;

  always_comb begin
    cph_next = pn_iupd_cph_q;
    for (int k = 0; k < SLOTS; k++) begin
      if (pn_itrk_cmt_take[k]) begin
        automatic logic [TAG_W-1:0] tag = head_tag + TAG_W'(k);
        automatic logic fixed = win && win_redirect && win_tag == tag;
        cph_next = shift(cph_next, fixed ? chunk_of(win_target) : final_shadow[tag]);
      end
    end
    if (win_redirect) restore = shift(ckpt_shadow[win_tag], chunk_of(win_target));
    else if (win_sqa) restore = shift(ckpt_shadow[win_tag], final_shadow[win_tag]);
    else restore = cph_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_q <= 1'b0;
    else flush_q <= pn_iflush;
  end

  // History by cycle, rules 1, 3, 4 and 5
  logic sph_known;
  logic [HIST_W-1:0] sph_expect;

  always_comb begin
    sph_known = !pn_iflush || flush_q;
    if (flush_q) sph_expect = pn_iupd_cph_q;
    else if (win) sph_expect = restore;
    else if (pn_ireq_alloc_p1) sph_expect = shift(pn_ircv_sph_q, pn_itab_chunk_p1);
    else sph_expect = pn_ircv_sph_q;
  end

  // RING
  a_occ_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pn_itrk_occ_q <= PTR_W'(RING));

  a_occ_registered :
  assert property (@(posedge clk) disable iff (!rst_n) past_1 |-> pn_itrk_occ_q == $past(
      pn_itrk_occ_d
  ));

  a_occ_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itrk_occ_d == (pn_ircv_rollback ? pn_ircv_keep - PTR_W'(ncmt) :
                        pn_itrk_occ_q + PTR_W'(pn_ireq_alloc_p1) - PTR_W'(ncmt)));

  a_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itrk_tail_q == TAG_W'(pn_itrk_head_q + pn_itrk_occ_q));

  a_head_advance :
  assert property (@(posedge clk) disable iff (!rst_n) past_1 |-> pn_itrk_head_q == PTR_W'($past(
      pn_itrk_head_q
  ) + $past(
      ncmt
  )));

  logic [RING-1:0] live_expect;
  always_comb begin
    for (int t = 0; t < RING; t++) live_expect[t] = is_live(TAG_W'(t));
  end

  a_live_mask :
  assert property (@(posedge clk) disable iff (!rst_n) pn_itrk_live_q == live_expect);

  a_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) pn_ireq_alloc_p1 == (pn_ireq_ind_p1 && !pn_ircv_rollback));

  a_ind_p1 :
  assert property (@(posedge clk) disable iff (!rst_n) past_1 |-> pn_ireq_ind_p1 == $past(
      pn_ireq_fire_p0 && pn_ireq_slot_valid_p0 && !pn_iflush
  ));

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) pn_ireq_alloc_p1 |-> pn_itrk_occ_q < PTR_W'(RING));

  logic [SLOTS-1:0] take_expect;
  always_comb begin
    take_expect[0] = active && pn_icmt_valid[0] && pn_icmt_ready && pn_itrk_occ_q != '0 && cmt_tag[0] == head_tag;
    take_expect[1] = take_expect[0] && pn_icmt_valid[1] && pn_itrk_occ_q > PTR_W'(1) &&
        cmt_tag[1] == TAG_W'(head_tag + 1'b1);
  end

  a_commit_take :
  assert property (@(posedge clk) disable iff (!rst_n) pn_itrk_cmt_take == take_expect);

  a_fire :
  assert property (@(posedge clk) disable iff (!rst_n) pn_ireq_fire_p0 == (pn_ireq_valid_p0 && pn_ireq_ready_p0));

  // RECOVERY
  a_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> pn_ircv_rollback == (win || pn_iflush));

  a_keep_covers_takes :
  assert property (@(posedge clk) disable iff (!rst_n) pn_ircv_rollback |-> pn_ircv_keep >= PTR_W'(ncmt));

  a_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && pn_ircv_rollback |-> pn_ircv_keep == (pn_iflush ? PTR_W'(ncmt) : PTR_W'(win_keep)));

  a_one_fix :
  assert property (@(posedge clk) disable iff (!rst_n) pn_ircv_fix_valid == (win && win_redirect));

  a_fix_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_fix_valid |-> pn_ircv_fix_tag == win_tag && pn_ircv_fix_chunk == chunk_of(
      win_target
  ));

  a_redirect_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_room == (win && win_keep - (PTR_W + 1)'(ncmt) <= (PTR_W + 1)'(RING - 1)));

  // CHECKPOINT READS
  logic [CKPT_W-1:0] res_ckpt[SLOTS];
  logic [CKPT_W-1:0] old_ckpt[3];
  always_comb begin
    for (int p = 0; p < SLOTS; p++) res_ckpt[p] = pn_itrk_res_ckpt[p*CKPT_W+:CKPT_W];
    for (int i = 0; i < 3; i++) old_ckpt[i] = pn_itrk_old_ckpt[i*CKPT_W+:CKPT_W];
  end

  a_res_ckpt_0 :
  assert property (@(posedge clk) disable iff (!rst_n) res_event[0] |-> res_ckpt[0] == ckpt_of(
      ckpt_shadow[res_tag[0]]
  ));

  a_res_ckpt_1 :
  assert property (@(posedge clk) disable iff (!rst_n) res_event[1] |-> res_ckpt[1] == ckpt_of(
      ckpt_shadow[res_tag[1]]
  ));

  a_sqa_ckpt :
  assert property (@(posedge clk) disable iff (!rst_n) sqa_event |-> pn_itrk_sqa_ckpt == ckpt_of(
      ckpt_shadow[pn_isqa_tag]
  ) && pn_itrk_sqa_final == final_shadow[pn_isqa_tag]);

  a_old_ckpt_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      all_event && pn_itrk_occ_q > PTR_W'(0) |-> old_ckpt[0] == ckpt_of(
      ckpt_shadow[head_tag]
  ));

  a_old_ckpt_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      all_event && pn_itrk_occ_q > PTR_W'(1) |-> old_ckpt[1] == ckpt_of(
      ckpt_shadow[TAG_W'(head_tag+1)]
  ));

  a_old_ckpt_2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      all_event && pn_itrk_occ_q > PTR_W'(2) |-> old_ckpt[2] == ckpt_of(
      ckpt_shadow[TAG_W'(head_tag+2)]
  ));

  a_commit_final_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itrk_cmt_take[0] |-> pn_itrk_cmt_final[0+:CHUNK_W] == final_shadow[head_tag]);

  a_commit_final_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itrk_cmt_take[1] |-> pn_itrk_cmt_final[CHUNK_W+:CHUNK_W] == final_shadow[TAG_W'(head_tag+1)]);

  // PATH HISTORY
  a_sph_folds :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_1 && !flush_q |-> pn_ircv_fold_q == folds_of(
      pn_ircv_sph_q
  ));

  a_sph_folds_registered :
  assert property (@(posedge clk) disable iff (!rst_n) past_1 |-> pn_ircv_fold_q == $past(
      pn_ircv_fold_d
  ));

  a_sph_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && sph_known |=> pn_ircv_sph_q == $past(
      sph_expect
  ));

  a_cph_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> pn_iupd_cph_q == $past(cph_next));

  a_chunk_p1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ireq_ind_p1 |-> pn_itab_chunk_p1 == (pn_itab_hit_p1 ? chunk_of(
      pn_itab_target_p1
  ) : '0));

  // LOOKUP
  // A block is looked up with SPH as it stands at the end of its P0 cycle,
  // which the P1 cycle holds in pn_ircv_sph_q.
  a_pc_p1 :
  assert property (@(posedge clk) disable iff (!rst_n) pn_ireq_fire_p0 |=> pn_ireq_pc_p1 == $past(
      {pn_ireq_addr_p0[ADDR_W-1:BLK_LSB], pn_ireq_slot_offset_p0}
  ));

  a_t0_index :
  assert property (@(posedge clk) disable iff (!rst_n) pn_ireq_fire_p0 && !pn_iflush |=> $past(
      pn_ireq_t0_index_p0
  ) == t0_index_of(
      pn_ireq_pc_p1
  ));

  a_index :
  assert property (@(posedge clk) disable iff (!rst_n) pn_ireq_fire_p0 && !pn_iflush |=> $past(
      pn_ireq_index_p0
  ) == index_of(
      pn_ireq_pc_p1, pn_ircv_sph_q
  ));

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) pn_ireq_fire_p0 && !pn_iflush |=> $past(
      pn_ireq_tag_p0
  ) == tag_of(
      pn_ireq_pc_p1, pn_ircv_sph_q
  ));

  a_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ireq_ind_p1 |-> pn_itab_hit_p1 == (pn_icsr_enable && pn_itab_prov_p1 != LVL_NONE));

  a_answer_without_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ireq_ind_p1 && !pn_itab_hit_p1 |-> pn_itab_target_p1 == '0 && !pn_itab_strong_p1);

  a_answer_used_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ireq_ind_p1 && pn_itab_hit_p1 |-> pn_itab_target_p1 == (use_alt(
      pn_itab_prov_p1, pn_itab_alt_p1, pn_itab_prov_ctr_p1
  ) ? pn_itab_alt_target_p1 : pn_itab_prov_target_p1));

  a_answer_strong :
  assert property (@(posedge clk) disable iff (!rst_n) pn_ireq_ind_p1 && pn_itab_hit_p1 && !use_alt(
      pn_itab_prov_p1, pn_itab_alt_p1, pn_itab_prov_ctr_p1
  ) |-> pn_itab_strong_p1 == (pn_itab_prov_ctr_p1 == CTR_MAX));

  a_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ireq_ind_p1 |-> pn_itab_prov_p1 <= LVL_W'(LVL_TOP) &&
      (pn_itab_prov_p1 <= LVL_T0 ? pn_itab_alt_p1 == LVL_NONE : pn_itab_alt_p1 < pn_itab_prov_p1));

  // UPDATE QUEUE
  wire apply = pn_iupd_t0_we || |pn_iupd_we;

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pn_iupd_level_q <= (UQ_W + 1)'(UQ));

  // One push for each commit that took effect two cycles before, when ENABLE
  // is set in its T1 cycle, and one apply in every cycle the queue holds one.
  a_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_2 |-> pn_iupd_level_q == (UQ_W + 1)'($past(
      pn_iupd_level_q
  ) - ($past(
      pn_iupd_level_q
  ) != '0) + ($past(
      pn_icsr_enable
  ) ? (UQ_W + 1)'($past(
      ncmt, 2
  )) : '0)));

  a_apply_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) apply == (pn_iupd_level_q != '0));

  a_no_write_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itab_sweep |-> !apply && pn_iupd_u_we == '0 && !pn_ireq_fire_p0 && pn_itrk_cmt_take == '0);

  a_cmt_tags_t1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itrk_cmt_take[0] |=> pn_iupd_cmt_tag_t1[0+:TAG_W] == $past(
      head_tag
  ) && (!$past(
      pn_itrk_cmt_take[1]
  ) || pn_iupd_cmt_tag_t1[TAG_W+:TAG_W] == TAG_W'($past(
      head_tag
  ) + 1'b1)));

  // Records read at T1, taken at T0 so that a later allocation cannot hide a
  // wrong read.
  logic [REC_W-1:0] rec_expect[SLOTS];
  logic [HIST_W-1:0] ckpt_expect[SLOTS];
  logic [TGT_W-1:0] actual_expect[SLOTS];

  always_ff @(posedge clk) begin
    for (int k = 0; k < SLOTS; k++) begin
      rec_expect[k]    <= rec_shadow[TAG_W'(head_tag+k)];
      ckpt_expect[k]   <= ckpt_shadow[TAG_W'(head_tag+k)];
      actual_expect[k] <= cmt_target[k];
    end
  end

  function automatic logic missed(input logic [REC_W-1:0] rec, input logic [TGT_W-1:0] actual);
    logic [TGT_W-1:0] answer;
    answer = use_alt(rec[REC_PROV+:LVL_W], rec[REC_ALT+:LVL_W], rec[REC_PCTR+:CTR_W]) ?
        rec[REC_ATGT+:TGT_W] : rec[REC_PTGT+:TGT_W];
    return !rec[REC_HIT] || answer != actual;
  endfunction

  a_record_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itrk_cmt_take[0] |=> pn_itrk_rec_t1[0+:REC_W] == rec_expect[0] &&
      pn_itrk_fold_t1[0+:FOLD_W] == folds_of(
      ckpt_expect[0]
  ));

  a_record_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itrk_cmt_take[1] |=> pn_itrk_rec_t1[REC_W+:REC_W] == rec_expect[1] &&
      pn_itrk_fold_t1[FOLD_W+:FOLD_W] == folds_of(
      ckpt_expect[1]
  ));

  a_misp_0 :
  assert property (@(posedge clk) disable iff (!rst_n) past_1 |-> pn_iupd_misp_t1[0] == ($past(
      pn_itrk_cmt_take[0]
  ) && missed(
      rec_expect[0], actual_expect[0]
  )));

  a_misp_1 :
  assert property (@(posedge clk) disable iff (!rst_n) past_1 |-> pn_iupd_misp_t1[1] == ($past(
      pn_itrk_cmt_take[1]
  ) && missed(
      rec_expect[1], actual_expect[1]
  )));

  // SHADOW QUEUE OF UPDATES
  typedef struct packed {
    logic [REC_W-1:0]  rec;
    logic [HIST_W-1:0] ckpt;
    logic [TGT_W-1:0]  actual;
  } update_t;

  update_t queue[$];
  update_t head_update;  // head at the start of the cycle
  logic head_known;
  int queue_size;
  logic [1:0] take_t1;
  int pushes;
  int applies;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) take_t1 <= '0;
    else take_t1 <= pn_itrk_cmt_take;
  end

  // Pushes at the end of T1, applies in the cycle the queue head is written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue.delete();
      pushes  = 0;
      applies = 0;
    end else begin : step
      if (apply && queue.size() != 0) begin
        void'(queue.pop_front());
        applies++;
      end
      if (pn_icsr_enable) begin
        for (int k = 0; k < SLOTS; k++) begin
          if (take_t1[k]) begin
            queue.push_back('{rec: rec_expect[k], ckpt: ckpt_expect[k], actual: actual_expect[k]
                            });
            pushes++;
          end
        end
      end
    end
    queue_size  <= queue.size();
    head_known  <= queue.size() != 0;
    head_update <= queue.size() != 0 ? queue[0] : '0;
  end

  a_apply_has_update :
  assert property (@(posedge clk) disable iff (!rst_n) apply |-> head_known);

  a_no_update_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_2 |-> int'(pn_iupd_level_q) == queue_size);

  // TRAINING
  // Expected writes of the update at the queue head, from its record, its
  // actual target and the u bits read now.
  logic exp_t0_we;
  logic [T0E_W-1:0] exp_t0_wdata;
  logic [NT-1:0] exp_we;
  logic [NT*TABE_W-1:0] exp_wdata;
  logic [NT-1:0] exp_u_we;
  logic [NT-1:0] exp_u_wdata;
  logic [NT-1:0] u_free;  // provider u may keep its value
  logic [NT*TAB_W-1:0] exp_index;
  logic [NT*ITAG_W-1:0] exp_tag;
  logic [T0_W-1:0] exp_t0_index;

  always_comb begin
    automatic logic [LVL_W-1:0] prov = head_update.rec[REC_PROV+:LVL_W];
    automatic logic [LVL_W-1:0] alt = head_update.rec[REC_ALT+:LVL_W];
    automatic logic [CTR_W-1:0] ctr = head_update.rec[REC_PCTR+:CTR_W];
    automatic logic [TGT_W-1:0] prov_target = head_update.rec[REC_PTGT+:TGT_W];
    automatic logic [TGT_W-1:0] alt_target = head_update.rec[REC_ATGT+:TGT_W];
    automatic logic [PC_W-1:0] pc = head_update.rec[REC_PC+:PC_W];
    automatic logic [TGT_W-1:0] actual = head_update.actual;
    automatic logic right = prov_target == actual;
    automatic logic alt_right = alt != LVL_NONE && alt_target == actual;
    automatic logic [CTR_W-1:0] ctr_next;
    automatic logic [TGT_W-1:0] target_next;
    automatic int first;
    automatic int placed;

    exp_index = index_of(pc, head_update.ckpt);
    exp_tag = tag_of(pc, head_update.ckpt);
    exp_t0_index = t0_index_of(pc);

    if (right) ctr_next = ctr == CTR_MAX ? ctr : ctr + 1'b1;
    else ctr_next = ctr == '0 ? ctr : ctr - 1'b1;
    target_next = !right && ctr == '0 ? actual : prov_target;

    exp_t0_we = prov <= LVL_T0;
    exp_t0_wdata = prov == LVL_NONE ? {1'b1, {CTR_W{1'b0}}, actual} : {1'b1, ctr_next, target_next};
    exp_we = '0;
    exp_wdata = '0;
    exp_u_we = '0;
    exp_u_wdata = '0;
    u_free = '0;

    // Provider
    if (prov > LVL_T0) begin
      automatic int k = int'(prov) - 2;
      exp_we[k] = 1'b1;
      exp_wdata[k*TABE_W+:TABE_W] = {1'b1, exp_tag[k*ITAG_W+:ITAG_W], ctr_next, target_next};
      if (right && !alt_right) begin
        exp_u_we[k] = 1'b1;
        exp_u_wdata[k] = 1'b1;
      end else if (!right && alt_right) begin
        exp_u_we[k] = 1'b1;
        exp_u_wdata[k] = 1'b0;
      end else begin
        u_free[k] = 1'b1;
      end
    end

    // Allocation in the two shortest longer tables with u clear
    if (missed(head_update.rec, actual) && int'(prov) != LVL_TOP) begin
      first  = prov > LVL_T0 ? int'(prov) - 1 : 0;
      placed = 0;
      for (int j = 0; j < NT; j++) begin
        if (j >= first && placed < 2 && !pn_itab_u[j]) begin
          placed++;
          exp_we[j] = 1'b1;
          exp_wdata[j*TABE_W+:TABE_W] = {1'b1, exp_tag[j*ITAG_W+:ITAG_W], {CTR_W{1'b0}}, actual};
          exp_u_we[j] = 1'b1;
          exp_u_wdata[j] = 1'b0;
        end
      end
      if (placed == 0) begin
        for (int j = 0; j < NT; j++) begin
          if (j >= first) begin
            exp_u_we[j] = 1'b1;
            exp_u_wdata[j] = 1'b0;
          end
        end
      end
    end
  end

  a_apply_index :
  assert property (@(posedge clk) disable iff (!rst_n) apply && head_known |-> pn_iupd_index == exp_index);

  a_apply_t0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply && head_known |-> pn_iupd_t0_we == exp_t0_we &&
      (!exp_t0_we || (pn_iupd_t0_index == exp_t0_index && pn_iupd_t0_wdata == exp_t0_wdata)));

  a_apply_tables :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply && head_known |-> pn_iupd_we == exp_we && (pn_iupd_wdata & expand(
      exp_we
  )) == exp_wdata);

  a_apply_u :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply && head_known |-> (pn_iupd_u_we & ~u_free) == exp_u_we &&
      ((pn_iupd_u_wdata & exp_u_we) == exp_u_wdata) &&
      ((pn_iupd_u_we & u_free & (pn_iupd_u_wdata ^ pn_itab_u)) == '0));

  a_u_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !apply |-> pn_iupd_u_we == '0);

  // Counters written by one step at most, so they never wrap.
  logic [CTR_W-1:0] written_ctr;
  always_comb begin
    automatic logic [LVL_W-1:0] prov = head_update.rec[REC_PROV+:LVL_W];
    if (prov > LVL_T0) written_ctr = pn_iupd_wdata[(int'(prov)-2)*TABE_W+TGT_W+:CTR_W];
    else written_ctr = pn_iupd_t0_wdata[TGT_W+:CTR_W];
  end

  a_ctr_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply && head_known && head_update.rec[REC_PROV+:LVL_W] != LVL_NONE |->
      !(head_update.rec[REC_PCTR+:CTR_W] == CTR_MAX && written_ctr == '0) &&
      !(head_update.rec[REC_PCTR+:CTR_W] == '0 && written_ctr == CTR_MAX));

  // COVERAGE
  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) pn_itrk_occ_q == PTR_W'(RING));

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) pn_iupd_level_q == (UQ_W + 1)'(UQ - 1));

  c_lookup_meets_t0_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_ireq_fire_p0 && pn_iupd_t0_we && pn_iupd_t0_index == pn_ireq_t0_index_p0);

  c_lookup_meets_tagged_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_ireq_fire_p0 && pn_iupd_we[0] && pn_iupd_index[0+:TAB_W] == pn_ireq_index_p0[0+:TAB_W]);

  c_allocation_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) apply && head_known && exp_u_we != '0 && !(|(exp_we & exp_u_we)));

  c_allocation_longest :
  cover property (@(posedge clk) disable iff (!rst_n) apply && pn_iupd_we[NT-1] && exp_u_we[NT-1]);

  c_ctr_saturates :
  cover property (@(posedge clk) disable iff (!rst_n)
      apply && head_known && head_update.rec[REC_PCTR+:CTR_W] == CTR_MAX && written_ctr == CTR_MAX);

  c_ctr_floor :
  cover property (@(posedge clk) disable iff (!rst_n)
      apply && head_known && head_update.rec[REC_PCTR+:CTR_W] == '0 && written_ctr == '0 &&
      head_update.rec[REC_PROV+:LVL_W] != LVL_NONE);

  c_u_set :
  cover property (@(posedge clk) disable iff (!rst_n) apply && |(pn_iupd_u_we & pn_iupd_u_wdata));

  c_alternate_used :
  cover property (@(posedge clk) disable iff (!rst_n) pn_ireq_ind_p1 && pn_itab_hit_p1 && use_alt(
      pn_itab_prov_p1, pn_itab_alt_p1, pn_itab_prov_ctr_p1
  ));

  c_fix_and_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_fix_valid && pn_itrk_cmt_take[0] && (pn_ircv_fix_tag == head_tag ||
      (pn_itrk_cmt_take[1] && pn_ircv_fix_tag == TAG_W'(head_tag + 1'b1))));

  c_squash_all_restore :
  cover property (@(posedge clk) disable iff (!rst_n) win && win_all && pn_itrk_occ_q > PTR_W'(ncmt));

  c_squash_after_restore :
  cover property (@(posedge clk) disable iff (!rst_n) win && win_sqa);

  c_flush_then_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) flush_q && pn_ireq_fire_p0);

  c_back_to_back_indirect :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_ireq_alloc_p1 && pn_ireq_fire_p0 && pn_ireq_slot_valid_p0);

endmodule

bind pn_itp pn_itp_inv_chk #(
    .T0_W  (T0_W),
    .NT    (NT),
    .TAB_W (TAB_W),
    .RING_W(RING_W),
    .UQ_W  (UQ_W)
) u_itp_inv_chk (
    .clk                   (clk),
    .rst_n                 (pn_rst_sync_n),
    .pn_ireq_valid_p0      (pn_ireq_valid_p0),
    .pn_ireq_ready_p0      (pn_ireq_ready_p0),
    .pn_ireq_addr_p0       (pn_ireq_addr_p0),
    .pn_ireq_slot_valid_p0 (pn_ireq_slot_valid_p0),
    .pn_ireq_slot_offset_p0(pn_ireq_slot_offset_p0),
    .pn_ires_valid         (pn_ires_valid),
    .pn_ires_tag           (pn_ires_tag),
    .pn_ires_target        (pn_ires_target),
    .pn_ires_redirect      (pn_ires_redirect),
    .pn_isqa_valid         (pn_isqa_valid),
    .pn_isqa_all           (pn_isqa_all),
    .pn_isqa_tag           (pn_isqa_tag),
    .pn_icmt_valid         (pn_icmt_valid),
    .pn_icmt_ready         (pn_icmt_ready),
    .pn_icmt_tag           (pn_icmt_tag),
    .pn_icmt_target        (pn_icmt_target),
    .pn_iflush             (pn_iflush),
    .pn_ireq_fire_p0       (pn_ireq_fire_p0),
    .pn_ireq_t0_index_p0   (pn_ireq_t0_index_p0),
    .pn_ireq_index_p0      (pn_ireq_index_p0),
    .pn_ireq_tag_p0        (pn_ireq_tag_p0),
    .pn_ireq_ind_p1        (pn_ireq_ind_p1),
    .pn_ireq_alloc_p1      (pn_ireq_alloc_p1),
    .pn_ireq_pc_p1         (pn_ireq_pc_p1),
    .pn_itab_sweep         (pn_itab_sweep),
    .pn_itab_hit_p1        (pn_itab_hit_p1),
    .pn_itab_target_p1     (pn_itab_target_p1),
    .pn_itab_strong_p1     (pn_itab_strong_p1),
    .pn_itab_chunk_p1      (pn_itab_chunk_p1),
    .pn_itab_prov_p1       (pn_itab_prov_p1),
    .pn_itab_alt_p1        (pn_itab_alt_p1),
    .pn_itab_prov_target_p1(pn_itab_prov_target_p1),
    .pn_itab_prov_ctr_p1   (pn_itab_prov_ctr_p1),
    .pn_itab_alt_target_p1 (pn_itab_alt_target_p1),
    .pn_itab_u             (pn_itab_u),
    .pn_itrk_tail_q        (pn_itrk_tail_q),
    .pn_itrk_head_q        (pn_itrk_head_q),
    .pn_itrk_occ_q         (pn_itrk_occ_q),
    .pn_itrk_occ_d         (pn_itrk_occ_d),
    .pn_itrk_live_q        (pn_itrk_live_q),
    .pn_itrk_cmt_take      (pn_itrk_cmt_take),
    .pn_itrk_cmt_final     (pn_itrk_cmt_final),
    .pn_itrk_res_ckpt      (pn_itrk_res_ckpt),
    .pn_itrk_sqa_ckpt      (pn_itrk_sqa_ckpt),
    .pn_itrk_sqa_final     (pn_itrk_sqa_final),
    .pn_itrk_old_ckpt      (pn_itrk_old_ckpt),
    .pn_itrk_rec_t1        (pn_itrk_rec_t1),
    .pn_itrk_fold_t1       (pn_itrk_fold_t1),
    .pn_ircv_sph_q         (pn_ircv_sph_q),
    .pn_ircv_fold_q        (pn_ircv_fold_q),
    .pn_ircv_fold_d        (pn_ircv_fold_d),
    .pn_ircv_rollback      (pn_ircv_rollback),
    .pn_ircv_keep          (pn_ircv_keep),
    .pn_ircv_room          (pn_ircv_room),
    .pn_ircv_fix_valid     (pn_ircv_fix_valid),
    .pn_ircv_fix_tag       (pn_ircv_fix_tag),
    .pn_ircv_fix_chunk     (pn_ircv_fix_chunk),
    .pn_iupd_cmt_tag_t1    (pn_iupd_cmt_tag_t1),
    .pn_iupd_cph_q         (pn_iupd_cph_q),
    .pn_iupd_t0_we         (pn_iupd_t0_we),
    .pn_iupd_t0_index      (pn_iupd_t0_index),
    .pn_iupd_t0_wdata      (pn_iupd_t0_wdata),
    .pn_iupd_index         (pn_iupd_index),
    .pn_iupd_we            (pn_iupd_we),
    .pn_iupd_wdata         (pn_iupd_wdata),
    .pn_iupd_u_we          (pn_iupd_u_we),
    .pn_iupd_u_wdata       (pn_iupd_u_wdata),
    .pn_iupd_misp_t1       (pn_iupd_misp_t1),
    .pn_iupd_level_q       (pn_iupd_level_q),
    .pn_icsr_enable        (pn_icsr_enable)
);
