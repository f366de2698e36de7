// Pinite-ITP top level, a tagged indirect-target predictor.

module pn_itp #(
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
    pn_irsp_valid_p2,
    pn_irsp_slot_valid_p2,
    pn_irsp_hit_p2,
    pn_irsp_target_p2,
    pn_irsp_strong_p2,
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
    pn_icmt_target,
    pn_iflush,
    pn_iapb_psel,
    pn_iapb_penable,
    pn_iapb_pwrite,
    pn_iapb_paddr,
    pn_iapb_pwdata,
    pn_iapb_prdata,
    pn_iapb_pready,
    pn_iapb_pslverr
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also declares sizes that only the units use.
  `include "pn_itp_params.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // REQUEST
  input wire pn_ireq_valid_p0;
  output wire pn_ireq_ready_p0;
  input wire [ADDR_W-1:0] pn_ireq_addr_p0;
  input wire pn_ireq_slot_valid_p0;
  input wire [OFS_W-1:0] pn_ireq_slot_offset_p0;

  // RESPONSE
  output wire pn_irsp_valid_p2;
  output wire pn_irsp_slot_valid_p2;
  output wire pn_irsp_hit_p2;
  output wire [TGT_W-1:0] pn_irsp_target_p2;
  output wire pn_irsp_strong_p2;
  output wire [TAG_W-1:0] pn_irsp_tag_p2;

  // RESOLUTION AND SQUASH-AFTER
  input wire [SLOTS-1:0] pn_ires_valid;
  input wire [SLOTS*TAG_W-1:0] pn_ires_tag;
  input wire [SLOTS*TGT_W-1:0] pn_ires_target;
  input wire [SLOTS-1:0] pn_ires_redirect;
  input wire pn_isqa_valid;
  input wire pn_isqa_all;
  input wire [TAG_W-1:0] pn_isqa_tag;

  // COMMIT AND FLUSH
  input wire [SLOTS-1:0] pn_icmt_valid;
  output wire pn_icmt_ready;
  input wire [SLOTS*TAG_W-1:0] pn_icmt_tag;
  input wire [SLOTS*TGT_W-1:0] pn_icmt_target;
  input wire pn_iflush;

  // APB3
  input wire pn_iapb_psel;
  input wire pn_iapb_penable;
  input wire pn_iapb_pwrite;
  input wire [APB_AW-1:0] pn_iapb_paddr;
  input wire [APB_DW-1:0] pn_iapb_pwdata;
  output wire [APB_DW-1:0] pn_iapb_prdata;
  output wire pn_iapb_pready;
  output wire pn_iapb_pslverr;

  // RESET
  wire pn_rst_sync_n;

  pn_rst_sync u_rst_sync (
      .clk          (clk),
      .rst_n        (rst_n),
      .pn_rst_sync_n(pn_rst_sync_n)
  );

  // INTER-UNIT SIGNALS
  // request pipeline
  wire pn_ireq_fire_p0;
  wire [T0_W-1:0] pn_ireq_t0_index_p0;
  wire [NT*TAB_W-1:0] pn_ireq_index_p0;
  wire [NT*ITAG_W-1:0] pn_ireq_tag_p0;
  wire pn_ireq_ind_p1;
  wire pn_ireq_alloc_p1;
  wire [PC_W-1:0] pn_ireq_pc_p1;

  // tables
  wire pn_itab_sweep;
  wire pn_itab_hit_p1;
  wire [TGT_W-1:0] pn_itab_target_p1;
  wire pn_itab_strong_p1;
  wire [CHUNK_W-1:0] pn_itab_chunk_p1;
  wire [LVL_W-1:0] pn_itab_prov_p1;
  wire [LVL_W-1:0] pn_itab_alt_p1;
  wire [TGT_W-1:0] pn_itab_prov_target_p1;
  wire [CTR_W-1:0] pn_itab_prov_ctr_p1;
  wire [TGT_W-1:0] pn_itab_alt_target_p1;
  wire [NT-1:0] pn_itab_u;

  // tracker
  wire [TAG_W-1:0] pn_itrk_tail_q;
  wire [PTR_W-1:0] pn_itrk_head_q;
  wire [PTR_W-1:0] pn_itrk_occ_q;
  wire [PTR_W-1:0] pn_itrk_occ_d;
  wire [RING-1:0] pn_itrk_live_q;
  wire [SLOTS-1:0] pn_itrk_cmt_take;
  wire [SLOTS*CHUNK_W-1:0] pn_itrk_cmt_final;
  wire [SLOTS*CKPT_W-1:0] pn_itrk_res_ckpt;
  wire [CKPT_W-1:0] pn_itrk_sqa_ckpt;
  wire [CHUNK_W-1:0] pn_itrk_sqa_final;
  wire [3*CKPT_W-1:0] pn_itrk_old_ckpt;
  wire [SLOTS*REC_W-1:0] pn_itrk_rec_t1;
  wire [SLOTS*FOLD_W-1:0] pn_itrk_fold_t1;

  // recovery
  wire [HIST_W-1:0] pn_ircv_sph_q;
  wire [FOLD_W-1:0] pn_ircv_fold_q;
  wire [FOLD_W-1:0] pn_ircv_fold_d;
  wire pn_ircv_rollback;
  wire [PTR_W-1:0] pn_ircv_keep;
  wire pn_ircv_room;
  wire pn_ircv_fix_valid;
  wire [TAG_W-1:0] pn_ircv_fix_tag;
  wire [CHUNK_W-1:0] pn_ircv_fix_chunk;

  // training
  wire [SLOTS*TAG_W-1:0] pn_iupd_cmt_tag_t1;
  wire [HIST_W-1:0] pn_iupd_cph_q;
  wire pn_iupd_t0_we;
  wire [T0_W-1:0] pn_iupd_t0_index;
  wire [T0E_W-1:0] pn_iupd_t0_wdata;
  wire [NT*TAB_W-1:0] pn_iupd_index;
  wire [NT-1:0] pn_iupd_we;
  wire [NT*TABE_W-1:0] pn_iupd_wdata;
  wire [NT-1:0] pn_iupd_u_we;
  wire [NT-1:0] pn_iupd_u_wdata;
  wire [SLOTS-1:0] pn_iupd_misp_t1;
  wire [UQ_W:0] pn_iupd_level_q;

  // registers
  wire pn_icsr_enable;

  // REQUEST PIPELINE
  pn_ireq #(
      .T0_W  (T0_W),
      .NT    (NT),
      .TAB_W (TAB_W),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_ireq (
      .clk                   (clk),
      .rst_n                 (pn_rst_sync_n),
      .pn_ireq_valid_p0      (pn_ireq_valid_p0),
      .pn_ireq_ready_p0      (pn_ireq_ready_p0),
      .pn_ireq_addr_p0       (pn_ireq_addr_p0),
      .pn_ireq_slot_valid_p0 (pn_ireq_slot_valid_p0),
      .pn_ireq_slot_offset_p0(pn_ireq_slot_offset_p0),
      .pn_irsp_valid_p2      (pn_irsp_valid_p2),
      .pn_irsp_slot_valid_p2 (pn_irsp_slot_valid_p2),
      .pn_irsp_hit_p2        (pn_irsp_hit_p2),
      .pn_irsp_target_p2     (pn_irsp_target_p2),
      .pn_irsp_strong_p2     (pn_irsp_strong_p2),
      .pn_irsp_tag_p2        (pn_irsp_tag_p2),
      .pn_iflush             (pn_iflush),
      .pn_itab_sweep         (pn_itab_sweep),
      .pn_itrk_occ_d         (pn_itrk_occ_d),
      .pn_itrk_tail_q        (pn_itrk_tail_q),
      .pn_ircv_room          (pn_ircv_room),
      .pn_ircv_rollback      (pn_ircv_rollback),
      .pn_ircv_fold_d        (pn_ircv_fold_d),
      .pn_itab_hit_p1        (pn_itab_hit_p1),
      .pn_itab_target_p1     (pn_itab_target_p1),
      .pn_itab_strong_p1     (pn_itab_strong_p1),
      .pn_ireq_fire_p0       (pn_ireq_fire_p0),
      .pn_ireq_t0_index_p0   (pn_ireq_t0_index_p0),
      .pn_ireq_index_p0      (pn_ireq_index_p0),
      .pn_ireq_tag_p0        (pn_ireq_tag_p0),
      .pn_ireq_ind_p1        (pn_ireq_ind_p1),
      .pn_ireq_alloc_p1      (pn_ireq_alloc_p1),
      .pn_ireq_pc_p1         (pn_ireq_pc_p1)
  );

  // TABLES
  pn_itab #(
      .T0_W  (T0_W),
      .NT    (NT),
      .TAB_W (TAB_W),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_itab (
      .clk                   (clk),
      .rst_n                 (pn_rst_sync_n),
      .pn_icsr_enable        (pn_icsr_enable),
      .pn_ireq_fire_p0       (pn_ireq_fire_p0),
      .pn_ireq_t0_index_p0   (pn_ireq_t0_index_p0),
      .pn_ireq_index_p0      (pn_ireq_index_p0),
      .pn_ireq_tag_p0        (pn_ireq_tag_p0),
      .pn_iupd_t0_we         (pn_iupd_t0_we),
      .pn_iupd_t0_index      (pn_iupd_t0_index),
      .pn_iupd_t0_wdata      (pn_iupd_t0_wdata),
      .pn_iupd_index         (pn_iupd_index),
      .pn_iupd_we            (pn_iupd_we),
      .pn_iupd_wdata         (pn_iupd_wdata),
      .pn_iupd_u_we          (pn_iupd_u_we),
      .pn_iupd_u_wdata       (pn_iupd_u_wdata),
      .pn_itab_u             (pn_itab_u),
      .pn_itab_sweep         (pn_itab_sweep),
      .pn_itab_hit_p1        (pn_itab_hit_p1),
      .pn_itab_target_p1     (pn_itab_target_p1),
      .pn_itab_strong_p1     (pn_itab_strong_p1),
      .pn_itab_chunk_p1      (pn_itab_chunk_p1),
      .pn_itab_prov_p1       (pn_itab_prov_p1),
      .pn_itab_alt_p1        (pn_itab_alt_p1),
      .pn_itab_prov_target_p1(pn_itab_prov_target_p1),
      .pn_itab_prov_ctr_p1   (pn_itab_prov_ctr_p1),
      .pn_itab_alt_target_p1 (pn_itab_alt_target_p1)
  );

  // TRACKER
  pn_itrk #(
      .T0_W  (T0_W),
      .NT    (NT),
      .TAB_W (TAB_W),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_itrk (
      .clk                   (clk),
      .rst_n                 (pn_rst_sync_n),
      .pn_ireq_alloc_p1      (pn_ireq_alloc_p1),
      .pn_ireq_pc_p1         (pn_ireq_pc_p1),
      .pn_itab_hit_p1        (pn_itab_hit_p1),
      .pn_itab_chunk_p1      (pn_itab_chunk_p1),
      .pn_itab_prov_p1       (pn_itab_prov_p1),
      .pn_itab_alt_p1        (pn_itab_alt_p1),
      .pn_itab_prov_target_p1(pn_itab_prov_target_p1),
      .pn_itab_prov_ctr_p1   (pn_itab_prov_ctr_p1),
      .pn_itab_alt_target_p1 (pn_itab_alt_target_p1),
      .pn_ircv_sph_q         (pn_ircv_sph_q),
      .pn_ircv_fold_q        (pn_ircv_fold_q),
      .pn_icmt_valid         (pn_icmt_valid),
      .pn_icmt_tag           (pn_icmt_tag),
      .pn_icmt_ready         (pn_icmt_ready),
      .pn_ircv_rollback      (pn_ircv_rollback),
      .pn_ircv_keep          (pn_ircv_keep),
      .pn_ircv_fix_valid     (pn_ircv_fix_valid),
      .pn_ircv_fix_tag       (pn_ircv_fix_tag),
      .pn_ircv_fix_chunk     (pn_ircv_fix_chunk),
      .pn_ires_tag           (pn_ires_tag),
      .pn_isqa_tag           (pn_isqa_tag),
      .pn_iupd_cmt_tag_t1    (pn_iupd_cmt_tag_t1),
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
      .pn_itrk_fold_t1       (pn_itrk_fold_t1)
  );

  // RECOVERY
  pn_ircv #(
      .T0_W  (T0_W),
      .NT    (NT),
      .TAB_W (TAB_W),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_ircv (
      .clk              (clk),
      .rst_n            (pn_rst_sync_n),
      .pn_ires_valid    (pn_ires_valid),
      .pn_ires_tag      (pn_ires_tag),
      .pn_ires_target   (pn_ires_target),
      .pn_ires_redirect (pn_ires_redirect),
      .pn_isqa_valid    (pn_isqa_valid),
      .pn_isqa_all      (pn_isqa_all),
      .pn_isqa_tag      (pn_isqa_tag),
      .pn_iflush        (pn_iflush),
      .pn_itab_sweep    (pn_itab_sweep),
      .pn_itrk_head_q   (pn_itrk_head_q),
      .pn_itrk_occ_q    (pn_itrk_occ_q),
      .pn_itrk_live_q   (pn_itrk_live_q),
      .pn_itrk_cmt_take (pn_itrk_cmt_take),
      .pn_itrk_res_ckpt (pn_itrk_res_ckpt),
      .pn_itrk_sqa_ckpt (pn_itrk_sqa_ckpt),
      .pn_itrk_sqa_final(pn_itrk_sqa_final),
      .pn_itrk_old_ckpt (pn_itrk_old_ckpt),
      .pn_ireq_ind_p1   (pn_ireq_ind_p1),
      .pn_itab_chunk_p1 (pn_itab_chunk_p1),
      .pn_iupd_cph_q    (pn_iupd_cph_q),
      .pn_ircv_sph_q    (pn_ircv_sph_q),
      .pn_ircv_fold_q   (pn_ircv_fold_q),
      .pn_ircv_fold_d   (pn_ircv_fold_d),
      .pn_ircv_rollback (pn_ircv_rollback),
      .pn_ircv_keep     (pn_ircv_keep),
      .pn_ircv_room     (pn_ircv_room),
      .pn_ircv_fix_valid(pn_ircv_fix_valid),
      .pn_ircv_fix_tag  (pn_ircv_fix_tag),
      .pn_ircv_fix_chunk(pn_ircv_fix_chunk)
  );

  // TRAINING
  pn_iupd #(
      .T0_W  (T0_W),
      .NT    (NT),
      .TAB_W (TAB_W),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_iupd (
      .clk               (clk),
      .rst_n             (pn_rst_sync_n),
      .pn_icmt_valid     (pn_icmt_valid),
      .pn_icmt_ready     (pn_icmt_ready),
      .pn_icmt_target    (pn_icmt_target),
      .pn_icmt_tag       (pn_icmt_tag),
      .pn_icsr_enable    (pn_icsr_enable),
      .pn_itab_sweep     (pn_itab_sweep),
      .pn_itrk_cmt_take  (pn_itrk_cmt_take),
      .pn_itrk_cmt_final (pn_itrk_cmt_final),
      .pn_ircv_fix_valid (pn_ircv_fix_valid),
      .pn_ircv_fix_tag   (pn_ircv_fix_tag),
      .pn_ircv_fix_chunk (pn_ircv_fix_chunk),
      .pn_itrk_rec_t1    (pn_itrk_rec_t1),
      .pn_itrk_fold_t1   (pn_itrk_fold_t1),
      .pn_itab_u         (pn_itab_u),
      .pn_iupd_cmt_tag_t1(pn_iupd_cmt_tag_t1),
      .pn_iupd_cph_q     (pn_iupd_cph_q),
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

  // REGISTERS
  pn_icsr #(
      .T0_W  (T0_W),
      .NT    (NT),
      .TAB_W (TAB_W),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_icsr (
      .clk                  (clk),
      .rst_n                (pn_rst_sync_n),
      .pn_iapb_psel         (pn_iapb_psel),
      .pn_iapb_penable      (pn_iapb_penable),
      .pn_iapb_pwrite       (pn_iapb_pwrite),
      .pn_iapb_paddr        (pn_iapb_paddr),
      .pn_iapb_pwdata       (pn_iapb_pwdata),
      .pn_iapb_prdata       (pn_iapb_prdata),
      .pn_iapb_pready       (pn_iapb_pready),
      .pn_iapb_pslverr      (pn_iapb_pslverr),
      .pn_icsr_enable       (pn_icsr_enable),
      .pn_itab_sweep        (pn_itab_sweep),
      .pn_iupd_level_q      (pn_iupd_level_q),
      .pn_irsp_slot_valid_p2(pn_irsp_slot_valid_p2),
      .pn_irsp_hit_p2       (pn_irsp_hit_p2),
      .pn_itrk_cmt_take     (pn_itrk_cmt_take),
      .pn_iupd_misp_t1      (pn_iupd_misp_t1),
      .pn_icmt_valid        (pn_icmt_valid),
      .pn_icmt_ready        (pn_icmt_ready)
  );

endmodule
