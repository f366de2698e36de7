// Indirect training unit with commit credits, CPH, update queue and apply stage.

module pn_iupd #(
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
    pn_icmt_target,
    pn_icmt_tag,
    pn_icsr_enable,
    pn_itab_sweep,
    pn_itrk_cmt_take,
    pn_itrk_cmt_final,
    pn_ircv_fix_valid,
    pn_ircv_fix_tag,
    pn_ircv_fix_chunk,
    pn_itrk_rec_t1,
    pn_itrk_fold_t1,
    pn_itab_u,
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
    pn_iupd_level_q
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also sizes the other units.
  `include "pn_itp_params.vh"
  `include "pn_itp_hash.vh"
  // verilator lint_on UNUSEDPARAM

  // UPDATE QUEUE ENTRY
  localparam integer UE_T0_WE = 0;  // T0 written
  localparam integer UE_T0_IDX = UE_T0_WE + 1;
  localparam integer UE_TGT = UE_T0_IDX + T0_W;  // provider or T0 target after the step
  localparam integer UE_CTR = UE_TGT + TGT_W;  // provider or T0 ctr after the step
  localparam integer UE_ACT = UE_CTR + CTR_W;  // actual target, for an allocation
  localparam integer UE_IDX = UE_ACT + TGT_W;
  localparam integer UE_TAG = UE_IDX + NT * TAB_W;
  localparam integer UE_PROV = UE_TAG + NT * ITAG_W;  // tagged provider, one-hot
  localparam integer UE_PU_WE = UE_PROV + NT;  // provider u write, one-hot
  localparam integer UE_PU_SET = UE_PU_WE + NT;
  localparam integer UE_LONGER = UE_PU_SET + 1;  // allocation candidates
  localparam integer UE_W = UE_LONGER + NT;

  localparam integer LEVEL_W = UQ_W + 1;
  localparam integer ROOM = UQ - 2;  // bound on Q + K for commit ready
  localparam [LEVEL_W-1:0] ROOM_NONE = ROOM[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] ROOM_ONE = ROOM_NONE - 1'b1;
  localparam [LEVEL_W-1:0] ROOM_TWO = ROOM_ONE - 1'b1;
  localparam [LVL_W-1:0] LVL_FIRST_TAG = 3'd2;

  input wire clk;
  input wire rst_n;

  // COMMIT PORT
  // verilator lint_off UNUSEDSIGNAL
  // The tracker forms the takes from valid, and only the bound checker reads it.
  input wire [SLOTS-1:0] pn_icmt_valid;
  // verilator lint_on UNUSEDSIGNAL
  output wire pn_icmt_ready;
  input wire [SLOTS*TGT_W-1:0] pn_icmt_target;
  input wire [SLOTS*TAG_W-1:0] pn_icmt_tag;
  input wire pn_icsr_enable;
  input wire pn_itab_sweep;

  // TRACKER AND RECOVERY
  input wire [SLOTS-1:0] pn_itrk_cmt_take;
  input wire [SLOTS*CHUNK_W-1:0] pn_itrk_cmt_final;
  input wire pn_ircv_fix_valid;
  input wire [TAG_W-1:0] pn_ircv_fix_tag;
  input wire [CHUNK_W-1:0] pn_ircv_fix_chunk;
  input wire [SLOTS*REC_W-1:0] pn_itrk_rec_t1;
  input wire [SLOTS*FOLD_W-1:0] pn_itrk_fold_t1;

  // TABLE WRITES
  input wire [NT-1:0] pn_itab_u;
  output wire [SLOTS*TAG_W-1:0] pn_iupd_cmt_tag_t1;
  output wire [HIST_W-1:0] pn_iupd_cph_q;
  output wire pn_iupd_t0_we;
  output wire [T0_W-1:0] pn_iupd_t0_index;
  output wire [T0E_W-1:0] pn_iupd_t0_wdata;
  output wire [NT*TAB_W-1:0] pn_iupd_index;
  output wire [NT-1:0] pn_iupd_we;
  output wire [NT*TABE_W-1:0] pn_iupd_wdata;
  output wire [NT-1:0] pn_iupd_u_we;
  output wire [NT-1:0] pn_iupd_u_wdata;
  output wire [SLOTS-1:0] pn_iupd_misp_t1;
  output wire [UQ_W:0] pn_iupd_level_q;

  genvar s;
  genvar b;

  // COMMITTED PATH HISTORY
  reg [HIST_W-1:0] pn_iupd_cph_r;
  wire [SLOTS*CHUNK_W-1:0] pn_iupd_chunk_t0;

  // A redirect of a committing branch wins in its commit cycle, after the
  // tracker has read the final chunk, so its corrected chunk is bypassed here.
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_chunk
      wire pn_iupd_fix_hit_t0 = pn_ircv_fix_valid & (pn_ircv_fix_tag == pn_icmt_tag[s*TAG_W+:TAG_W]);
      assign pn_iupd_chunk_t0[s*CHUNK_W+:CHUNK_W] =
          pn_iupd_fix_hit_t0 ? pn_ircv_fix_chunk : pn_itrk_cmt_final[s*CHUNK_W+:CHUNK_W];
    end
  endgenerate

  wire [HIST_W-1:0] pn_iupd_cph_one_t0 = {
    pn_iupd_cph_r[HIST_W-CHUNK_W-1:0], pn_iupd_chunk_t0[0+:CHUNK_W]
  };
  wire [HIST_W-1:0] pn_iupd_cph_two_t0 = {
    pn_iupd_cph_one_t0[HIST_W-CHUNK_W-1:0], pn_iupd_chunk_t0[CHUNK_W+:CHUNK_W]
  };
  wire [HIST_W-1:0] pn_iupd_cph_d = pn_itrk_cmt_take[1] ? pn_iupd_cph_two_t0 :
                                    pn_itrk_cmt_take[0] ? pn_iupd_cph_one_t0 : pn_iupd_cph_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_iupd_cph_r <= {HIST_W{1'b0}};
    end else begin
      pn_iupd_cph_r <= pn_iupd_cph_d;
    end
  end

  assign pn_iupd_cph_q = pn_iupd_cph_r;

  // T1 REGISTERS
  reg [SLOTS-1:0] pn_iupd_take_t1;
  reg [SLOTS*TAG_W-1:0] pn_iupd_tag_t1;
  reg [SLOTS*TGT_W-1:0] pn_iupd_actual_t1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_iupd_take_t1 <= {SLOTS{1'b0}};
      pn_iupd_tag_t1  <= {(SLOTS * TAG_W) {1'b0}};
    end else begin
      pn_iupd_take_t1 <= pn_itrk_cmt_take;
      if (pn_itrk_cmt_take[0]) begin
        pn_iupd_tag_t1 <= pn_icmt_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (pn_itrk_cmt_take[0]) begin
      pn_iupd_actual_t1 <= pn_icmt_target;
    end
  end

  assign pn_iupd_cmt_tag_t1 = pn_iupd_tag_t1;

  // UPDATE FORMATION
  wire [SLOTS*UE_W-1:0] pn_iupd_entry_t1;
  wire [SLOTS-1:0] pn_iupd_push_t1 = pn_iupd_take_t1 & {SLOTS{pn_icsr_enable}};

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_form
      wire [REC_W-1:0] pn_iupd_rec_t1 = pn_itrk_rec_t1[s*REC_W+:REC_W];
      wire [FOLD_W-1:0] pn_iupd_fold_t1 = pn_itrk_fold_t1[s*FOLD_W+:FOLD_W];
      wire [TGT_W-1:0] pn_iupd_act_t1 = pn_iupd_actual_t1[s*TGT_W+:TGT_W];

      // record fields
      wire [PC_W-1:0] pn_iupd_pc_t1 = pn_iupd_rec_t1[REC_PC+:PC_W];
      wire [LVL_W-1:0] pn_iupd_prov_t1 = pn_iupd_rec_t1[REC_PROV+:LVL_W];
      wire [LVL_W-1:0] pn_iupd_alt_t1 = pn_iupd_rec_t1[REC_ALT+:LVL_W];
      wire [TGT_W-1:0] pn_iupd_prov_tgt_t1 = pn_iupd_rec_t1[REC_PTGT+:TGT_W];
      wire [CTR_W-1:0] pn_iupd_prov_ctr_t1 = pn_iupd_rec_t1[REC_PCTR+:CTR_W];
      wire [TGT_W-1:0] pn_iupd_alt_tgt_t1 = pn_iupd_rec_t1[REC_ATGT+:TGT_W];
      wire pn_iupd_hit_t1 = pn_iupd_rec_t1[REC_HIT];

      // outcome of the lookup
      wire pn_iupd_prov_none_t1 = pn_iupd_prov_t1 == LVL_NONE;
      wire pn_iupd_prov_tagged_t1 = pn_iupd_prov_t1 >= LVL_FIRST_TAG;
      wire pn_iupd_alt_exists_t1 = pn_iupd_alt_t1 != LVL_NONE;
      wire pn_iupd_ctr_zero_t1 = pn_iupd_prov_ctr_t1 == {CTR_W{1'b0}};
      wire pn_iupd_prov_right_t1 = pn_iupd_prov_tgt_t1 == pn_iupd_act_t1;
      wire pn_iupd_alt_right_t1 = pn_iupd_alt_exists_t1 & (pn_iupd_alt_tgt_t1 == pn_iupd_act_t1);
      wire pn_iupd_used_alt_t1 = pn_iupd_prov_tagged_t1 & pn_iupd_ctr_zero_t1 & pn_iupd_alt_exists_t1;
      wire pn_iupd_answer_right_t1 =
          pn_iupd_hit_t1 & (pn_iupd_used_alt_t1 ? pn_iupd_alt_right_t1 : pn_iupd_prov_right_t1);

      assign pn_iupd_misp_t1[s] = pn_iupd_take_t1[s] & ~pn_iupd_answer_right_t1;

      // provider or T0 step
      wire [CTR_W-1:0] pn_iupd_ctr_up_t1 =
          pn_iupd_prov_ctr_t1 == CTR_MAX ? CTR_MAX : pn_iupd_prov_ctr_t1 + 1'b1;
      wire [CTR_W-1:0] pn_iupd_ctr_down_t1 =
          pn_iupd_ctr_zero_t1 ? {CTR_W{1'b0}} : pn_iupd_prov_ctr_t1 - 1'b1;
      wire pn_iupd_take_actual_t1 =
          pn_iupd_prov_none_t1 | (~pn_iupd_prov_right_t1 & pn_iupd_ctr_zero_t1);
      wire [CTR_W-1:0] pn_iupd_new_ctr_t1 =
          pn_iupd_prov_none_t1 ? {CTR_W{1'b0}} :
          pn_iupd_prov_right_t1 ? pn_iupd_ctr_up_t1 : pn_iupd_ctr_down_t1;
      wire [TGT_W-1:0] pn_iupd_new_tgt_t1 =
          pn_iupd_take_actual_t1 ? pn_iupd_act_t1 : pn_iupd_prov_tgt_t1;

      // u changes only when provider and alternate disagree on being right
      wire pn_iupd_u_change_t1 = pn_iupd_prov_right_t1 ^ pn_iupd_alt_right_t1;

      // per-table fields
      wire [NT*TAB_W-1:0] pn_iupd_idx_t1;
      wire [NT*ITAG_W-1:0] pn_iupd_tag_hash_t1;
      wire [NT-1:0] pn_iupd_prov_sel_t1;
      wire [NT-1:0] pn_iupd_longer_t1;
      wire [TAB_W-1:0] pn_iupd_pc_idx_t1 = pn_itp_pc_index(pn_iupd_pc_t1);
      wire [ITAG_W-1:0] pn_iupd_pc_tag_t1 = pn_itp_pc_tag(pn_iupd_pc_t1);

      for (b = 0; b < NT; b = b + 1) begin : g_table
        localparam [LVL_W-1:0] LVL_TABLE = b + 2;

        assign pn_iupd_idx_t1[b*TAB_W+:TAB_W] = pn_iupd_pc_idx_t1 ^ pn_iupd_fold_t1[b*TAB_W+:TAB_W];
        assign pn_iupd_tag_hash_t1[b*ITAG_W+:ITAG_W] =
            pn_iupd_pc_tag_t1 ^ pn_iupd_fold_t1[IFOLD_W+b*ITAG_W+:ITAG_W];
        assign pn_iupd_prov_sel_t1[b] = pn_iupd_prov_t1 == LVL_TABLE;
        assign pn_iupd_longer_t1[b] = ~pn_iupd_answer_right_t1 & (pn_iupd_prov_t1 < LVL_TABLE);
      end

      assign pn_iupd_entry_t1[s*UE_W+UE_T0_WE] = ~pn_iupd_prov_tagged_t1;
      assign pn_iupd_entry_t1[s*UE_W+UE_T0_IDX+:T0_W] = pn_itp_t0_index(pn_iupd_pc_t1);
      assign pn_iupd_entry_t1[s*UE_W+UE_CTR+:CTR_W] = pn_iupd_new_ctr_t1;
      assign pn_iupd_entry_t1[s*UE_W+UE_TGT+:TGT_W] = pn_iupd_new_tgt_t1;
      assign pn_iupd_entry_t1[s*UE_W+UE_ACT+:TGT_W] = pn_iupd_act_t1;
      assign pn_iupd_entry_t1[s*UE_W+UE_IDX+:NT*TAB_W] = pn_iupd_idx_t1;
      assign pn_iupd_entry_t1[s*UE_W+UE_TAG+:NT*ITAG_W] = pn_iupd_tag_hash_t1;
      assign pn_iupd_entry_t1[s*UE_W+UE_PROV+:NT] = pn_iupd_prov_sel_t1;
      assign pn_iupd_entry_t1[s*UE_W+UE_PU_WE+:NT] = pn_iupd_prov_sel_t1 & {NT{pn_iupd_u_change_t1}};
      assign pn_iupd_entry_t1[s*UE_W+UE_PU_SET] = pn_iupd_prov_right_t1;
      assign pn_iupd_entry_t1[s*UE_W+UE_LONGER+:NT] = pn_iupd_longer_t1;
    end
  endgenerate

  // UPDATE QUEUE
  reg [UQ*UE_W-1:0] pn_iupd_queue_q;
  reg [UQ_W-1:0] pn_iupd_wr_q;
  reg [UQ_W-1:0] pn_iupd_rd_q;
  reg [LEVEL_W-1:0] pn_iupd_level_r;
  reg [UE_W-1:0] pn_iupd_head_q;
  integer entry;

  // Slot 1 takes only with slot 0, so the pushes fill wr and wr + 1. Both
  // entries are free whenever a commit is in T1, which the commit credits
  // ensure, so they are written on the takes and ENABLE only moves wr.
  wire [UQ_W-1:0] pn_iupd_wr_second_t1 = pn_iupd_wr_q + 1'b1;
  wire pn_iupd_pop_a = pn_iupd_level_r != {LEVEL_W{1'b0}};
  wire [LEVEL_W-1:0] pn_iupd_pushes_t1 =
      {{(LEVEL_W - 1) {1'b0}}, pn_iupd_push_t1[0]} + {{(LEVEL_W - 1) {1'b0}}, pn_iupd_push_t1[1]};
  wire [LEVEL_W-1:0] pn_iupd_level_d =
      pn_iupd_level_r - {{(LEVEL_W - 1) {1'b0}}, pn_iupd_pop_a} + pn_iupd_pushes_t1;
  wire [UQ_W-1:0] pn_iupd_wr_d = pn_iupd_wr_q + pn_iupd_pushes_t1[UQ_W-1:0];
  wire [UQ_W-1:0] pn_iupd_rd_d = pn_iupd_rd_q + {{(UQ_W - 1) {1'b0}}, pn_iupd_pop_a};

  always @(posedge clk) begin
    for (entry = 0; entry < UQ; entry = entry + 1) begin
      if (pn_iupd_take_t1[0] && pn_iupd_wr_q == entry[UQ_W-1:0]) begin
        pn_iupd_queue_q[entry*UE_W+:UE_W] <= pn_iupd_entry_t1[0+:UE_W];
      end else if (pn_iupd_take_t1[1] && pn_iupd_wr_second_t1 == entry[UQ_W-1:0]) begin
        pn_iupd_queue_q[entry*UE_W+:UE_W] <= pn_iupd_entry_t1[UE_W+:UE_W];
      end
    end
  end

  // The oldest update is copied into a head register, so the apply stage
  // starts from flops. An update pushed into an empty queue goes there
  // directly, and the queue entry it also fills is never read. The head is
  // reset and loads only with an update, so the index that reads the u bits
  // is never unknown.
  wire pn_iupd_head_stored = pn_iupd_level_r > {{(LEVEL_W - 1) {1'b0}}, pn_iupd_pop_a};
  wire [UE_W-1:0] pn_iupd_head_d = pn_iupd_head_stored ? pn_iupd_queue_q[pn_iupd_rd_d*UE_W+:UE_W] :
                                   pn_iupd_entry_t1[0+:UE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_iupd_head_q <= {UE_W{1'b0}};
    end else if (pn_iupd_head_stored || pn_iupd_take_t1[0]) begin
      pn_iupd_head_q <= pn_iupd_head_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_iupd_wr_q    <= {UQ_W{1'b0}};
      pn_iupd_rd_q    <= {UQ_W{1'b0}};
      pn_iupd_level_r <= {LEVEL_W{1'b0}};
    end else begin
      pn_iupd_wr_q    <= pn_iupd_wr_d;
      pn_iupd_rd_q    <= pn_iupd_rd_d;
      pn_iupd_level_r <= pn_iupd_level_d;
    end
  end

  assign pn_iupd_level_q = pn_iupd_level_r;

  // COMMIT CREDITS
  // The takes arrive late, so the three room compares are formed from
  // registers and the takes only pick one.
  reg pn_iupd_ready_q;
  wire pn_iupd_room_none_t0 = pn_iupd_level_d <= ROOM_NONE;
  wire pn_iupd_room_one_t0 = pn_iupd_level_d <= ROOM_ONE;
  wire pn_iupd_room_two_t0 = pn_iupd_level_d <= ROOM_TWO;
  wire pn_iupd_ready_d = pn_itrk_cmt_take[1] ? pn_iupd_room_two_t0 :
                         pn_itrk_cmt_take[0] ? pn_iupd_room_one_t0 : pn_iupd_room_none_t0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_iupd_ready_q <= 1'b0;
    end else begin
      pn_iupd_ready_q <= pn_iupd_ready_d;
    end
  end

  assign pn_icmt_ready = pn_iupd_ready_q & ~pn_itab_sweep;

  // APPLY
  wire [NT-1:0] pn_iupd_prov_a = pn_iupd_head_q[UE_PROV+:NT];
  wire [NT-1:0] pn_iupd_pu_we_a = pn_iupd_head_q[UE_PU_WE+:NT];
  wire [NT-1:0] pn_iupd_longer_a = pn_iupd_head_q[UE_LONGER+:NT];
  wire [CTR_W+TGT_W-1:0] pn_iupd_step_a = pn_iupd_head_q[UE_TGT+:CTR_W+TGT_W];
  wire [CTR_W+TGT_W-1:0] pn_iupd_alloc_a = {{CTR_W{1'b0}}, pn_iupd_head_q[UE_ACT+:TGT_W]};

  // two shortest longer tables with u clear
  wire [NT-1:0] pn_iupd_free_a = pn_iupd_longer_a & ~pn_itab_u;
  wire [NT-1:0] pn_iupd_first_a = pn_iupd_free_a & (~pn_iupd_free_a + 1'b1);
  wire [NT-1:0] pn_iupd_rest_a = pn_iupd_free_a & ~pn_iupd_first_a;
  wire [NT-1:0] pn_iupd_second_a = pn_iupd_rest_a & (~pn_iupd_rest_a + 1'b1);
  wire [NT-1:0] pn_iupd_pick_a = pn_iupd_first_a | pn_iupd_second_a;
  wire pn_iupd_clear_a = ~|pn_iupd_free_a;
  wire [NT-1:0] pn_iupd_clear_we_a = pn_iupd_longer_a & {NT{pn_iupd_clear_a}};

  assign pn_iupd_index = pn_iupd_head_q[UE_IDX+:NT*TAB_W];
  assign pn_iupd_we = {NT{pn_iupd_pop_a}} & (pn_iupd_prov_a | pn_iupd_pick_a);
  assign pn_iupd_u_we = {NT{pn_iupd_pop_a}} & (pn_iupd_pu_we_a | pn_iupd_pick_a | pn_iupd_clear_we_a);
  assign pn_iupd_u_wdata = pn_iupd_pu_we_a & {NT{pn_iupd_head_q[UE_PU_SET]}};

  generate
    for (b = 0; b < NT; b = b + 1) begin : g_wdata
      assign pn_iupd_wdata[b*TABE_W+:TABE_W] = {
        1'b1,
        pn_iupd_head_q[UE_TAG+b*ITAG_W+:ITAG_W],
        pn_iupd_prov_a[b] ? pn_iupd_step_a : pn_iupd_alloc_a
      };
    end
  endgenerate

  assign pn_iupd_t0_we = pn_iupd_pop_a & pn_iupd_head_q[UE_T0_WE];
  assign pn_iupd_t0_index = pn_iupd_head_q[UE_T0_IDX+:T0_W];
  assign pn_iupd_t0_wdata = {1'b1, pn_iupd_step_a};

endmodule
