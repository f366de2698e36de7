module pn_iupd_chk #(
    parameter integer T0_W   = 9,
    parameter integer NT     = 4,
    parameter integer TAB_W  = 8,
    parameter integer RING_W = 5,
    parameter integer UQ_W   = 3
) (
    clk,
    rst_n,
    pn_icmt_valid,
    pn_icmt_ready,
    pn_icmt_tag,
    pn_icsr_enable,
    pn_itab_sweep,
    pn_itrk_cmt_take,
    pn_itrk_rec_t1,
    pn_itrk_fold_t1,
    pn_itab_u,
    pn_iupd_cmt_tag_t1,
    pn_iupd_t0_we,
    pn_iupd_t0_index,
    pn_iupd_t0_wdata,
    pn_iupd_index,
    pn_iupd_we,
    pn_iupd_wdata,
    pn_iupd_u_we,
    pn_iupd_u_wdata,
    pn_iupd_misp_t1,
    pn_iupd_level_q
);

  `include "pn_itp_params.vh"
  `include "pn_itp_hash.vh"

  localparam integer SEQ_W = UQ_W + 1;  // shadow entries, twice the queue
  localparam integer DEPTH = 1 << SEQ_W;

  input logic clk;
  input logic rst_n;
  input logic [SLOTS-1:0] pn_icmt_valid;
  input logic pn_icmt_ready;
  input logic [SLOTS*TAG_W-1:0] pn_icmt_tag;
  input logic pn_icsr_enable;
  input logic pn_itab_sweep;
  input logic [SLOTS-1:0] pn_itrk_cmt_take;
  input logic [SLOTS*REC_W-1:0] pn_itrk_rec_t1;
  input logic [SLOTS*FOLD_W-1:0] pn_itrk_fold_t1;
  input logic [NT-1:0] pn_itab_u;
  input logic [SLOTS*TAG_W-1:0] pn_iupd_cmt_tag_t1;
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

  // T1 AND PUSHES
  logic [SLOTS-1:0] take_t1;
  logic [SLOTS*TAG_W-1:0] tag_t1;
  logic started;  // one edge out of reset

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_t1 <= '0;
      started <= 1'b0;
    end else begin
      take_t1 <= pn_itrk_cmt_take;
      started <= 1'b1;
      if (pn_itrk_cmt_take[0]) tag_t1 <= pn_icmt_tag;
    end
  end

  wire [SLOTS-1:0] push = take_t1 & {SLOTS{pn_icsr_enable}};
  wire [1:0] takes = 2'(pn_itrk_cmt_take[0]) + 2'(pn_itrk_cmt_take[1]);
  wire apply = pn_iupd_level_q != '0;

  // SHADOW QUEUE
  // Each pushed update keeps what its writes must show: the indices, the
  // provider and the provider's ctr before the step.
  logic [SEQ_W-1:0] pushed;
  logic [SEQ_W-1:0] applied;
  logic [T0_W-1:0] shadow_t0_index[DEPTH];
  logic [NT*TAB_W-1:0] shadow_index[DEPTH];
  logic [NT*ITAG_W-1:0] shadow_tag[DEPTH];
  logic [LVL_W-1:0] shadow_prov[DEPTH];
  logic [CTR_W-1:0] shadow_ctr[DEPTH];

  function automatic logic [NT*TAB_W-1:0] table_index(input logic [REC_W-1:0] rec,
                                                      input logic [FOLD_W-1:0] fold);
    for (int k = 0; k < NT; k++) begin
      table_index[k*TAB_W+:TAB_W] = pn_itp_pc_index(rec[REC_PC+:PC_W]) ^ fold[k*TAB_W+:TAB_W];
    end
  endfunction

  function automatic logic [NT*ITAG_W-1:0] table_tag(input logic [REC_W-1:0] rec,
                                                     input logic [FOLD_W-1:0] fold);
    for (int k = 0; k < NT; k++) begin
      table_tag[k*ITAG_W+:ITAG_W] = pn_itp_pc_tag(rec[REC_PC+:PC_W]) ^
          fold[IFOLD_W+k*ITAG_W+:ITAG_W];
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed  <= '0;
      applied <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (push[s]) begin
          automatic logic [ SEQ_W-1:0] n = pushed + SEQ_W'(s);
          automatic logic [ REC_W-1:0] rec = pn_itrk_rec_t1[s*REC_W+:REC_W];
          automatic logic [FOLD_W-1:0] fold = pn_itrk_fold_t1[s*FOLD_W+:FOLD_W];
          shadow_t0_index[n] <= pn_itp_t0_index(rec[REC_PC+:PC_W]);
          shadow_index[n] <= table_index(rec, fold);
          shadow_tag[n] <= table_tag(rec, fold);
          shadow_prov[n] <= rec[REC_PROV+:LVL_W];
          shadow_ctr[n] <= rec[REC_PCTR+:CTR_W];
        end
      end
      pushed  <= pushed + SEQ_W'(push[0]) + SEQ_W'(push[1]);
      applied <= applied + SEQ_W'(apply);
    end
  end

  // oldest update
  wire [LVL_W-1:0] head_prov = shadow_prov[applied];
  wire [NT*TAB_W-1:0] head_index = shadow_index[applied];
  wire [T0_W-1:0] head_t0_index = shadow_t0_index[applied];
  wire [CTR_W-1:0] head_ctr = shadow_ctr[applied];
  wire head_tagged = head_prov >= LVL_W'(2);
  wire [NT-1:0] head_prov_bit = head_tagged ? NT'(1) << (head_prov - LVL_W'(2)) : '0;
  wire [NT-1:0] head_shorter = head_tagged ? (NT'(1) << (head_prov - LVL_W'(2))) - 1'b1 : '0;
  wire [NT-1:0] head_longer = ~(head_shorter | head_prov_bit);
  wire [NT-1:0] allocated = pn_iupd_we & ~head_prov_bit;
  wire [NT-1:0] cleared = pn_iupd_u_we & ~head_prov_bit & ~pn_iupd_we;
  wire [CTR_W-1:0] t0_ctr = pn_iupd_t0_wdata[TGT_W+:CTR_W];
  wire [NT*ITAG_W-1:0] head_tag = shadow_tag[applied];
  logic [CTR_W-1:0] prov_ctr;
  logic [NT-1:0] tags_match;  // valid set and the branch's tag

  logic [NT-1:0] shortest_free;  // the two shortest longer tables with u clear

  always_comb begin
    automatic int found = 0;
    shortest_free = '0;
    for (int k = 0; k < NT; k++) begin
      if (head_longer[k] && !pn_itab_u[k] && found < 2) begin
        shortest_free[k] = 1'b1;
        found++;
      end
    end
  end

  always_comb begin
    prov_ctr = '0;
    for (int k = 0; k < NT; k++) begin
      if (head_prov_bit[k]) prov_ctr = pn_iupd_wdata[k*TABE_W+TGT_W+:CTR_W];
      tags_match[k] = pn_iupd_wdata[k*TABE_W+TGT_W+CTR_W+:ITAG_W+1] == {1'b1, head_tag[k*ITAG_W+:ITAG_W]};
    end
  end

  function automatic logic one_step(input logic [CTR_W-1:0] old_ctr,
                                    input logic [CTR_W-1:0] new_ctr);
    int diff = int'(new_ctr) - int'(old_ctr);
    return diff >= -1 && diff <= 1;
  endfunction

  // QUEUE
  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) pn_iupd_level_q <= (UQ_W + 1)'(UQ));

  a_no_push_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_iupd_level_q == (UQ_W + 1)'(SEQ_W'(pushed - applied)));

  a_push_into_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(pn_iupd_level_q) - int'(apply) + int'(push[0]) + int'(push[1]) <= UQ);

  a_take_order :
  assert property (@(posedge clk) disable iff (!rst_n) pn_itrk_cmt_take[1] |-> pn_itrk_cmt_take[0]);

  a_tag_t1 :
  assert property (@(posedge clk) disable iff (!rst_n) take_t1[0] |-> pn_iupd_cmt_tag_t1 == tag_t1);

  a_misp_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (pn_iupd_misp_t1 & ~take_t1) == '0);

  // APPLY ORDER
  a_no_write_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !apply |-> !pn_iupd_t0_we && pn_iupd_we == '0 && pn_iupd_u_we == '0);

  a_apply_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply |-> pn_iupd_index == head_index && (!pn_iupd_t0_we || pn_iupd_t0_index == head_t0_index));

  a_provider_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply |-> (head_tagged ? !pn_iupd_t0_we && (pn_iupd_we & head_prov_bit) != '0 : pn_iupd_t0_we));

  a_write_tags :
  assert property (@(posedge clk) disable iff (!rst_n) apply |-> (pn_iupd_we & ~tags_match) == '0);

  // WRITES OF ONE UPDATE
  // Every table gets one write at most: the provider or T0 step, and up to two
  // allocations in longer tables.
  a_shorter_untouched :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply |-> ((pn_iupd_we | pn_iupd_u_we) & head_shorter) == '0);

  a_two_allocations :
  assert property (@(posedge clk) disable iff (!rst_n) apply |-> $countones(allocated) <= 2);

  a_allocation_shortest :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply && allocated != '0 |-> allocated == shortest_free);

  a_allocation_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply |-> (allocated & (pn_itab_u | ~pn_iupd_u_we | pn_iupd_u_wdata)) == '0);

  a_clear_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply && cleared != '0 |-> allocated == '0 && (cleared & (~pn_itab_u | pn_iupd_u_wdata)) == '0);

  // SATURATION
  a_ctr_no_wrap_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) apply && head_tagged |-> one_step(
      head_ctr, prov_ctr
  ));

  a_ctr_no_wrap_t0 :
  assert property (@(posedge clk) disable iff (!rst_n) apply && head_prov == LVL_T0 |-> one_step(
      head_ctr, t0_ctr
  ));

  a_ctr_new_t0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply && head_prov == LVL_NONE |-> t0_ctr == '0);

  a_u_set_by_provider :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pn_iupd_u_we & pn_iupd_u_wdata & ~head_prov_bit) == '0);

  // COMMIT READY
  a_ready_low_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) pn_itab_sweep |-> !pn_icmt_ready);

  a_ready_formula :
  assert property (@(posedge clk) disable iff (!rst_n)
      started |-> pn_icmt_ready == (!pn_itab_sweep &&
      int'(pn_iupd_level_q) + int'($past(
      takes
  )) <= UQ - 2));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pn_icmt_ready && pn_iupd_level_q == '0);

  // COVERAGE
  // The credits keep the queue at UQ - 2 or below, but for UQ = 4, where an
  // empty queue can take two pairs in a row and reach 3.
  c_queue_deepest :
  cover property (@(posedge clk) disable iff (!rst_n) pn_iupd_level_q >= (UQ_W + 1)'(UQ - 2));

  c_credit_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_icmt_valid[0] && !pn_icmt_ready && !pn_itab_sweep);

  c_two_pushes :
  cover property (@(posedge clk) disable iff (!rst_n) push == 2'b11);

  c_allocation :
  cover property (@(posedge clk) disable iff (!rst_n) apply && allocated != '0);

  c_clear :
  cover property (@(posedge clk) disable iff (!rst_n) apply && cleared != '0);

endmodule

bind pn_iupd pn_iupd_chk #(
    .T0_W  (T0_W),
    .NT    (NT),
    .TAB_W (TAB_W),
    .RING_W(RING_W),
    .UQ_W  (UQ_W)
) u_pn_iupd_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .pn_icmt_valid     (pn_icmt_valid),
    .pn_icmt_ready     (pn_icmt_ready),
    .pn_icmt_tag       (pn_icmt_tag),
    .pn_icsr_enable    (pn_icsr_enable),
    .pn_itab_sweep     (pn_itab_sweep),
    .pn_itrk_cmt_take  (pn_itrk_cmt_take),
    .pn_itrk_rec_t1    (pn_itrk_rec_t1),
    .pn_itrk_fold_t1   (pn_itrk_fold_t1),
    .pn_itab_u         (pn_itab_u),
    .pn_iupd_cmt_tag_t1(pn_iupd_cmt_tag_t1),
    .pn_iupd_t0_we     (pn_iupd_t0_we),
    .pn_iupd_t0_index  (pn_iupd_t0_index),
    .pn_iupd_t0_wdata  (pn_iupd_t0_wdata),
    .pn_iupd_index     (pn_iupd_index),
    .pn_iupd_we        (pn_iupd_we),
    .pn_iupd_wdata     (pn_iupd_wdata),
    .pn_iupd_u_we      (pn_iupd_u_we),
    .pn_iupd_u_wdata   (pn_iupd_u_wdata),
    .pn_iupd_misp_t1   (pn_iupd_misp_t1),
    .pn_iupd_level_q   (pn_iupd_level_q)
);
