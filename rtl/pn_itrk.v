// Ring of in-flight indirect branches with their checkpoints, final chunks and records.

module pn_itrk #(
    parameter integer T0_W   = 9,
    parameter integer NT     = 4,
    parameter integer TAB_W  = 8,
    parameter integer RING_W = 5,
    parameter integer UQ_W   = 3
) (
    clk,
    rst_n,
    pn_ireq_alloc_p1,
    pn_ireq_pc_p1,
    pn_itab_hit_p1,
    pn_itab_chunk_p1,
    pn_itab_prov_p1,
    pn_itab_alt_p1,
    pn_itab_prov_target_p1,
    pn_itab_prov_ctr_p1,
    pn_itab_alt_target_p1,
    pn_ircv_sph_q,
    pn_ircv_fold_q,
    pn_icmt_valid,
    pn_icmt_tag,
    pn_icmt_ready,
    pn_ircv_rollback,
    pn_ircv_keep,
    pn_ircv_fix_valid,
    pn_ircv_fix_tag,
    pn_ircv_fix_chunk,
    pn_ires_tag,
    pn_isqa_tag,
    pn_iupd_cmt_tag_t1,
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
    pn_itrk_fold_t1
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also declares sizes that only the other units use.
  `include "pn_itp_params.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // ALLOCATION
  input wire pn_ireq_alloc_p1;
  input wire [PC_W-1:0] pn_ireq_pc_p1;
  input wire pn_itab_hit_p1;
  input wire [CHUNK_W-1:0] pn_itab_chunk_p1;
  input wire [LVL_W-1:0] pn_itab_prov_p1;
  input wire [LVL_W-1:0] pn_itab_alt_p1;
  input wire [TGT_W-1:0] pn_itab_prov_target_p1;
  input wire [CTR_W-1:0] pn_itab_prov_ctr_p1;
  input wire [TGT_W-1:0] pn_itab_alt_target_p1;
  input wire [HIST_W-1:0] pn_ircv_sph_q;
  input wire [FOLD_W-1:0] pn_ircv_fold_q;

  // COMMIT
  input wire [SLOTS-1:0] pn_icmt_valid;
  input wire [SLOTS*TAG_W-1:0] pn_icmt_tag;
  input wire pn_icmt_ready;

  // ROLLBACK AND FIX
  input wire pn_ircv_rollback;
  input wire [PTR_W-1:0] pn_ircv_keep;
  input wire pn_ircv_fix_valid;
  input wire [TAG_W-1:0] pn_ircv_fix_tag;
  input wire [CHUNK_W-1:0] pn_ircv_fix_chunk;

  // READ TAGS
  input wire [SLOTS*TAG_W-1:0] pn_ires_tag;
  input wire [TAG_W-1:0] pn_isqa_tag;
  // The parity of the slot 1 tag is implied by slot 0.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLOTS*TAG_W-1:0] pn_iupd_cmt_tag_t1;
  /* verilator lint_on UNUSEDSIGNAL */

  // RING STATE
  output reg [TAG_W-1:0] pn_itrk_tail_q;
  output reg [PTR_W-1:0] pn_itrk_head_q;
  output reg [PTR_W-1:0] pn_itrk_occ_q;
  output reg [PTR_W-1:0] pn_itrk_occ_d;
  output reg [RING-1:0] pn_itrk_live_q;
  output wire [SLOTS-1:0] pn_itrk_cmt_take;

  // READ PORTS
  output wire [SLOTS*CHUNK_W-1:0] pn_itrk_cmt_final;
  output wire [SLOTS*CKPT_W-1:0] pn_itrk_res_ckpt;
  output wire [CKPT_W-1:0] pn_itrk_sqa_ckpt;
  output wire [CHUNK_W-1:0] pn_itrk_sqa_final;
  output wire [3*CKPT_W-1:0] pn_itrk_old_ckpt;
  output wire [SLOTS*REC_W-1:0] pn_itrk_rec_t1;
  output wire [SLOTS*FOLD_W-1:0] pn_itrk_fold_t1;

  localparam integer INDEX_W = RING_W - 1;  // entry inside a parity bank
  localparam integer BANK_N = RING / 2;
  localparam integer OLD_N = 3;  // squash-all candidates

  // ENTRY STORAGE
  reg [CKPT_W-1:0] pn_itrk_ckpt_q[0:RING-1];
  reg [CHUNK_W-1:0] pn_itrk_final_q[0:RING-1];

  // COMMIT TAKE
  wire [TAG_W-1:0] pn_itrk_head_tag_t0 = pn_itrk_head_q[TAG_W-1:0];
  wire [TAG_W-1:0] pn_itrk_next_tag_t0 = pn_itrk_head_tag_t0 + 1'b1;
  wire pn_itrk_one_live_t0 = (pn_itrk_occ_q != {PTR_W{1'b0}});
  wire pn_itrk_two_live_t0 = (pn_itrk_occ_q[PTR_W-1:1] != {(PTR_W - 1) {1'b0}});

  assign pn_itrk_cmt_take[0] = pn_icmt_valid[0] & pn_icmt_ready & pn_itrk_one_live_t0 &
      (pn_icmt_tag[0+:TAG_W] == pn_itrk_head_tag_t0);
  assign pn_itrk_cmt_take[1] = pn_itrk_cmt_take[0] & pn_icmt_valid[1] & pn_itrk_two_live_t0 &
      (pn_icmt_tag[TAG_W+:TAG_W] == pn_itrk_next_tag_t0);

  // Slot 1 takes only with slot 0, so the count is {take 1, take 0 alone}.
  wire [PTR_W-1:0] pn_itrk_cmt_count_t0 = {
    {(PTR_W - 2) {1'b0}}, pn_itrk_cmt_take[1], pn_itrk_cmt_take[0] & ~pn_itrk_cmt_take[1]
  };

  // POINTERS
  wire [PTR_W-1:0] pn_itrk_head_d = pn_itrk_head_q + pn_itrk_cmt_count_t0;
  wire [PTR_W-1:0] pn_itrk_alloc_count_p1 = {{(PTR_W - 1) {1'b0}}, pn_ireq_alloc_p1};
  wire [TAG_W-1:0] pn_itrk_rollback_tail = pn_itrk_head_tag_t0 + pn_ircv_keep[TAG_W-1:0];
  wire [TAG_W-1:0] pn_itrk_alloc_tail_p1 = pn_itrk_tail_q + pn_itrk_alloc_count_p1[TAG_W-1:0];
  reg [TAG_W-1:0] pn_itrk_tail_d;

  always @(*) begin
    if (pn_ircv_rollback) begin
      pn_itrk_tail_d = pn_itrk_rollback_tail;
      pn_itrk_occ_d  = pn_ircv_keep - pn_itrk_cmt_count_t0;
    end else begin
      pn_itrk_tail_d = pn_itrk_alloc_tail_p1;
      pn_itrk_occ_d  = pn_itrk_occ_q + pn_itrk_alloc_count_p1 - pn_itrk_cmt_count_t0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_itrk_head_q <= {PTR_W{1'b0}};
      pn_itrk_tail_q <= {TAG_W{1'b0}};
      pn_itrk_occ_q  <= {PTR_W{1'b0}};
    end else begin
      pn_itrk_head_q <= pn_itrk_head_d;
      pn_itrk_tail_q <= pn_itrk_tail_d;
      pn_itrk_occ_q  <= pn_itrk_occ_d;
    end
  end

  // ENTRIES
  // The age of each entry comes from the head register alone, so the rollback
  // reaches the live bits through one compare with the survivor count.
  genvar entry;
  generate
    for (entry = 0; entry < RING; entry = entry + 1) begin : g_entry
      localparam integer TAG = entry;
      wire [TAG_W-1:0] pn_itrk_age = TAG[TAG_W-1:0] - pn_itrk_head_tag_t0;
      wire pn_itrk_write_p1 = pn_ireq_alloc_p1 & (pn_itrk_tail_q == TAG[TAG_W-1:0]);
      wire pn_itrk_retire_t0 = (pn_itrk_cmt_take[0] & (pn_itrk_age == {TAG_W{1'b0}})) |
          (pn_itrk_cmt_take[1] & (pn_itrk_age == {{(TAG_W - 1) {1'b0}}, 1'b1}));
      wire pn_itrk_squash = pn_ircv_rollback & ({1'b0, pn_itrk_age} >= pn_ircv_keep);
      wire pn_itrk_fix = pn_ircv_fix_valid & (pn_ircv_fix_tag == TAG[TAG_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pn_itrk_live_q[entry] <= 1'b0;
        end else begin
          pn_itrk_live_q[entry] <= pn_itrk_write_p1 |
              (pn_itrk_live_q[entry] & ~pn_itrk_retire_t0 & ~pn_itrk_squash);
        end
      end

      always @(posedge clk) begin
        if (pn_itrk_write_p1) begin
          pn_itrk_ckpt_q[entry] <= {pn_ircv_fold_q, pn_ircv_sph_q};
        end
      end

      // A fix comes only with a rollback, which holds allocation off.
      always @(posedge clk) begin
        if (pn_itrk_fix) begin
          pn_itrk_final_q[entry] <= pn_ircv_fix_chunk;
        end else if (pn_itrk_write_p1) begin
          pn_itrk_final_q[entry] <= pn_itab_chunk_p1;
        end
      end
    end
  endgenerate

  // PREDICTION RECORD
  wire [REC_W-1:0] pn_itrk_rec_p1;

  assign pn_itrk_rec_p1[REC_PC+:PC_W]    = pn_ireq_pc_p1;
  assign pn_itrk_rec_p1[REC_PROV+:LVL_W] = pn_itab_prov_p1;
  assign pn_itrk_rec_p1[REC_ALT+:LVL_W]  = pn_itab_alt_p1;
  assign pn_itrk_rec_p1[REC_PTGT+:TGT_W] = pn_itab_prov_target_p1;
  assign pn_itrk_rec_p1[REC_PCTR+:CTR_W] = pn_itab_prov_ctr_p1;
  assign pn_itrk_rec_p1[REC_ATGT+:TGT_W] = pn_itab_alt_target_p1;
  assign pn_itrk_rec_p1[REC_HIT]         = pn_itab_hit_p1;

  // T1 READ
  // Two commits of one cycle have consecutive tags, so each parity bank has
  // one read port and slot 0 picks its bank by the parity of its tag.
  wire pn_itrk_parity0_t1 = pn_iupd_cmt_tag_t1[0];
  wire [INDEX_W-1:0] pn_itrk_index0_t1 = pn_iupd_cmt_tag_t1[1+:INDEX_W];
  wire [INDEX_W-1:0] pn_itrk_index1_t1 = pn_iupd_cmt_tag_t1[TAG_W+1+:INDEX_W];
  wire [SLOTS*REC_W-1:0] pn_itrk_bank_rec_t1;
  wire [SLOTS*FOLD_W-1:0] pn_itrk_bank_fold_t1;

  genvar bank;
  genvar index;
  generate
    for (bank = 0; bank < SLOTS; bank = bank + 1) begin : g_bank
      localparam [0:0] PARITY = bank;
      reg [REC_W-1:0] pn_itrk_rec_q[0:BANK_N-1];
      wire [INDEX_W-1:0] pn_itrk_index_t1 = (pn_itrk_parity0_t1 == PARITY) ?
          pn_itrk_index0_t1 : pn_itrk_index1_t1;
      wire [TAG_W-1:0] pn_itrk_entry_t1 = {pn_itrk_index_t1, PARITY};
      wire [FOLD_W-1:0] pn_itrk_entry_fold_t1 = pn_itrk_ckpt_q[pn_itrk_entry_t1][CKPT_W-1:HIST_W];

      for (index = 0; index < BANK_N; index = index + 1) begin : g_index
        localparam integer TAG = index * SLOTS + bank;
        wire pn_itrk_write_p1 = pn_ireq_alloc_p1 & (pn_itrk_tail_q == TAG[TAG_W-1:0]);

        always @(posedge clk) begin
          if (pn_itrk_write_p1) begin
            pn_itrk_rec_q[index] <= pn_itrk_rec_p1;
          end
        end
      end

      assign pn_itrk_bank_rec_t1[bank*REC_W+:REC_W] = pn_itrk_rec_q[pn_itrk_index_t1];
      assign pn_itrk_bank_fold_t1[bank*FOLD_W+:FOLD_W] = pn_itrk_entry_fold_t1;
    end
  endgenerate

  // Banks back to slot order
  assign pn_itrk_rec_t1 = pn_itrk_parity0_t1 ?
      {pn_itrk_bank_rec_t1[0+:REC_W], pn_itrk_bank_rec_t1[REC_W+:REC_W]} : pn_itrk_bank_rec_t1;
  assign pn_itrk_fold_t1 = pn_itrk_parity0_t1 ?
      {pn_itrk_bank_fold_t1[0+:FOLD_W], pn_itrk_bank_fold_t1[FOLD_W+:FOLD_W]} :
      pn_itrk_bank_fold_t1;

  // RECOVERY READS
  // These reads start the restore path to the memory addresses, so each is a
  // plain select of flops by its input tag.
  genvar port;
  generate
    for (port = 0; port < SLOTS; port = port + 1) begin : g_res
      wire [TAG_W-1:0] pn_itrk_res_tag = pn_ires_tag[port*TAG_W+:TAG_W];

      assign pn_itrk_res_ckpt[port*CKPT_W+:CKPT_W] = pn_itrk_ckpt_q[pn_itrk_res_tag];
    end
  endgenerate

  assign pn_itrk_sqa_ckpt  = pn_itrk_ckpt_q[pn_isqa_tag];
  assign pn_itrk_sqa_final = pn_itrk_final_q[pn_isqa_tag];

  // OLDEST ENTRIES
  genvar age;
  generate
    for (age = 0; age < OLD_N; age = age + 1) begin : g_old
      localparam integer AGE = age;
      wire [TAG_W-1:0] pn_itrk_old_tag = pn_itrk_head_tag_t0 + AGE[TAG_W-1:0];

      assign pn_itrk_old_ckpt[age*CKPT_W+:CKPT_W] = pn_itrk_ckpt_q[pn_itrk_old_tag];
    end
  endgenerate

  assign pn_itrk_cmt_final = {
    pn_itrk_final_q[pn_itrk_next_tag_t0], pn_itrk_final_q[pn_itrk_head_tag_t0]
  };

endmodule
