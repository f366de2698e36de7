// Pinite-MDP top level, a store-set memory-dependence predictor.

module pn_mdp #(
    parameter integer SLOTS  = 4,
    parameter integer SSIT_W = 12,
    parameter integer SSID_W = 7,
    parameter integer SQ_W   = 6,
    parameter integer VQ_W   = 2
) (
    clk,
    rst_n,
    pn_mreq_valid_d0,
    pn_mreq_ready_d0,
    pn_mreq_slot_valid_d0,
    pn_mreq_slot_store_d0,
    pn_mreq_slot_pc_d0,
    pn_mreq_slot_tag_d0,
    pn_mrsp_valid_d2,
    pn_mrsp_slot_valid_d2,
    pn_mrsp_wait_d2,
    pn_mrsp_tag_d2,
    pn_missue_valid,
    pn_missue_tag,
    pn_msquash_valid,
    pn_msquash_tag,
    pn_mflush,
    pn_mvio_valid,
    pn_mvio_ready,
    pn_mvio_load_pc,
    pn_mvio_store_pc,
    pn_mapb_psel,
    pn_mapb_penable,
    pn_mapb_pwrite,
    pn_mapb_paddr,
    pn_mapb_pwdata,
    pn_mapb_prdata,
    pn_mapb_pready,
    pn_mapb_pslverr
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also declares sizes that only the units use.
  `include "pn_mdp_params.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // DISPATCH
  input wire pn_mreq_valid_d0;
  output wire pn_mreq_ready_d0;
  input wire [SLOTS-1:0] pn_mreq_slot_valid_d0;
  input wire [SLOTS-1:0] pn_mreq_slot_store_d0;
  input wire [SLOTS*PC_W-1:0] pn_mreq_slot_pc_d0;
  input wire [SLOTS*STAG_W-1:0] pn_mreq_slot_tag_d0;

  // RESPONSE
  output wire pn_mrsp_valid_d2;
  output wire [SLOTS-1:0] pn_mrsp_slot_valid_d2;
  output wire [SLOTS-1:0] pn_mrsp_wait_d2;
  output wire [SLOTS*STAG_W-1:0] pn_mrsp_tag_d2;

  // STORE ISSUE, SQUASH AND FLUSH
  input wire [ISSUE-1:0] pn_missue_valid;
  input wire [ISSUE*STAG_W-1:0] pn_missue_tag;
  input wire pn_msquash_valid;
  input wire [STAG_W-1:0] pn_msquash_tag;
  input wire pn_mflush;

  // VIOLATION
  input wire pn_mvio_valid;
  output wire pn_mvio_ready;
  input wire [PC_W-1:0] pn_mvio_load_pc;
  input wire [PC_W-1:0] pn_mvio_store_pc;

  // APB3
  input wire pn_mapb_psel;
  input wire pn_mapb_penable;
  input wire pn_mapb_pwrite;
  input wire [APB_AW-1:0] pn_mapb_paddr;
  input wire [APB_DW-1:0] pn_mapb_pwdata;
  output wire [APB_DW-1:0] pn_mapb_prdata;
  output wire pn_mapb_pready;
  output wire pn_mapb_pslverr;

  // RESET
  wire pn_rst_sync_n;

  pn_rst_sync u_rst_sync (
      .clk          (clk),
      .rst_n        (rst_n),
      .pn_rst_sync_n(pn_rst_sync_n)
  );

  // INTER-UNIT SIGNALS
  // dispatch pipeline
  wire [SLOTS-1:0] pn_mreq_rd_en_d0;
  wire [SLOTS*SSIT_W-1:0] pn_mreq_index_d0;
  wire pn_mreq_live_d1;
  wire [SLOTS-1:0] pn_mreq_slot_valid_d1;
  wire [SLOTS-1:0] pn_mreq_slot_store_d1;
  wire [SLOTS*STAG_W-1:0] pn_mreq_slot_tag_d1;
  wire [SLOTS-1:0] pn_mreq_store_d2;

  // store set table
  wire [SLOTS-1:0] pn_mtab_set_d1;
  wire [SLOTS*SSID_W-1:0] pn_mtab_ssid_d1;
  wire [WORD_W-1:0] pn_mtab_rd_data;
  wire pn_mtab_sweep_busy;
  wire pn_mtab_sweep_start;
  wire pn_mtab_sweep_done;

  // store tracker
  wire [SLOTS-1:0] pn_mtrk_wait_d1;
  wire [SLOTS*STAG_W-1:0] pn_mtrk_tag_d1;

  // training
  wire pn_mtrn_rd_en;
  wire [WORD_AW-1:0] pn_mtrn_rd_word;
  wire pn_mtrn_wr_en;
  wire [WORD_AW-1:0] pn_mtrn_wr_word;
  wire [WORD_W-1:0] pn_mtrn_wr_data;
  wire [WORD_W-1:0] pn_mtrn_wr_mask;
  wire pn_mtrn_idle;
  wire [VQ_W:0] pn_mtrn_level;

  // registers
  wire pn_mcsr_enable;
  wire pn_mcsr_clear_req;

  // DISPATCH PIPELINE
  pn_mreq #(
      .SLOTS (SLOTS),
      .SSIT_W(SSIT_W),
      .SSID_W(SSID_W),
      .SQ_W  (SQ_W),
      .VQ_W  (VQ_W)
  ) u_mreq (
      .clk                  (clk),
      .rst_n                (pn_rst_sync_n),
      .pn_mreq_valid_d0     (pn_mreq_valid_d0),
      .pn_mreq_ready_d0     (pn_mreq_ready_d0),
      .pn_mreq_slot_valid_d0(pn_mreq_slot_valid_d0),
      .pn_mreq_slot_store_d0(pn_mreq_slot_store_d0),
      .pn_mreq_slot_pc_d0   (pn_mreq_slot_pc_d0),
      .pn_mreq_slot_tag_d0  (pn_mreq_slot_tag_d0),
      .pn_msquash_valid     (pn_msquash_valid),
      .pn_mflush            (pn_mflush),
      .pn_mtrk_wait_d1      (pn_mtrk_wait_d1),
      .pn_mtrk_tag_d1       (pn_mtrk_tag_d1),
      .pn_mrsp_valid_d2     (pn_mrsp_valid_d2),
      .pn_mrsp_slot_valid_d2(pn_mrsp_slot_valid_d2),
      .pn_mrsp_wait_d2      (pn_mrsp_wait_d2),
      .pn_mrsp_tag_d2       (pn_mrsp_tag_d2),
      .pn_mreq_rd_en_d0     (pn_mreq_rd_en_d0),
      .pn_mreq_index_d0     (pn_mreq_index_d0),
      .pn_mreq_live_d1      (pn_mreq_live_d1),
      .pn_mreq_slot_valid_d1(pn_mreq_slot_valid_d1),
      .pn_mreq_slot_store_d1(pn_mreq_slot_store_d1),
      .pn_mreq_slot_tag_d1  (pn_mreq_slot_tag_d1),
      .pn_mreq_store_d2     (pn_mreq_store_d2)
  );

  // STORE SET TABLE
  pn_mtab #(
      .SLOTS (SLOTS),
      .SSIT_W(SSIT_W),
      .SSID_W(SSID_W),
      .SQ_W  (SQ_W),
      .VQ_W  (VQ_W)
  ) u_mtab (
      .clk                (clk),
      .rst_n              (pn_rst_sync_n),
      .pn_mcsr_enable     (pn_mcsr_enable),
      .pn_mcsr_clear_req  (pn_mcsr_clear_req),
      .pn_mreq_rd_en_d0   (pn_mreq_rd_en_d0),
      .pn_mreq_index_d0   (pn_mreq_index_d0),
      .pn_mtab_set_d1     (pn_mtab_set_d1),
      .pn_mtab_ssid_d1    (pn_mtab_ssid_d1),
      .pn_mtrn_rd_en      (pn_mtrn_rd_en),
      .pn_mtrn_rd_word    (pn_mtrn_rd_word),
      .pn_mtab_rd_data    (pn_mtab_rd_data),
      .pn_mtrn_wr_en      (pn_mtrn_wr_en),
      .pn_mtrn_wr_word    (pn_mtrn_wr_word),
      .pn_mtrn_wr_data    (pn_mtrn_wr_data),
      .pn_mtrn_wr_mask    (pn_mtrn_wr_mask),
      .pn_mtrn_idle       (pn_mtrn_idle),
      .pn_mtab_sweep_busy (pn_mtab_sweep_busy),
      .pn_mtab_sweep_start(pn_mtab_sweep_start),
      .pn_mtab_sweep_done (pn_mtab_sweep_done)
  );

  // STORE TRACKER
  pn_mtrk #(
      .SLOTS (SLOTS),
      .SSIT_W(SSIT_W),
      .SSID_W(SSID_W),
      .SQ_W  (SQ_W),
      .VQ_W  (VQ_W)
  ) u_mtrk (
      .clk                  (clk),
      .rst_n                (pn_rst_sync_n),
      .pn_mreq_live_d1      (pn_mreq_live_d1),
      .pn_mreq_slot_valid_d1(pn_mreq_slot_valid_d1),
      .pn_mreq_slot_store_d1(pn_mreq_slot_store_d1),
      .pn_mreq_slot_tag_d1  (pn_mreq_slot_tag_d1),
      .pn_mtab_set_d1       (pn_mtab_set_d1),
      .pn_mtab_ssid_d1      (pn_mtab_ssid_d1),
      .pn_missue_valid      (pn_missue_valid),
      .pn_missue_tag        (pn_missue_tag),
      .pn_msquash_valid     (pn_msquash_valid),
      .pn_msquash_tag       (pn_msquash_tag),
      .pn_mflush            (pn_mflush),
      .pn_mtrk_wait_d1      (pn_mtrk_wait_d1),
      .pn_mtrk_tag_d1       (pn_mtrk_tag_d1)
  );

  // TRAINING
  pn_mtrn #(
      .SLOTS (SLOTS),
      .SSIT_W(SSIT_W),
      .SSID_W(SSID_W),
      .SQ_W  (SQ_W),
      .VQ_W  (VQ_W)
  ) u_mtrn (
      .clk               (clk),
      .rst_n             (pn_rst_sync_n),
      .pn_mvio_valid     (pn_mvio_valid),
      .pn_mvio_ready     (pn_mvio_ready),
      .pn_mvio_load_pc   (pn_mvio_load_pc),
      .pn_mvio_store_pc  (pn_mvio_store_pc),
      .pn_mcsr_enable    (pn_mcsr_enable),
      .pn_mtab_sweep_busy(pn_mtab_sweep_busy),
      .pn_mtrn_rd_en     (pn_mtrn_rd_en),
      .pn_mtrn_rd_word   (pn_mtrn_rd_word),
      .pn_mtab_rd_data   (pn_mtab_rd_data),
      .pn_mtrn_wr_en     (pn_mtrn_wr_en),
      .pn_mtrn_wr_word   (pn_mtrn_wr_word),
      .pn_mtrn_wr_data   (pn_mtrn_wr_data),
      .pn_mtrn_wr_mask   (pn_mtrn_wr_mask),
      .pn_mtrn_idle      (pn_mtrn_idle),
      .pn_mtrn_level     (pn_mtrn_level)
  );

  // REGISTERS
  pn_mcsr #(
      .SLOTS (SLOTS),
      .SSIT_W(SSIT_W),
      .SSID_W(SSID_W),
      .SQ_W  (SQ_W),
      .VQ_W  (VQ_W)
  ) u_mcsr (
      .clk                  (clk),
      .rst_n                (pn_rst_sync_n),
      .pn_mapb_psel         (pn_mapb_psel),
      .pn_mapb_penable      (pn_mapb_penable),
      .pn_mapb_pwrite       (pn_mapb_pwrite),
      .pn_mapb_paddr        (pn_mapb_paddr),
      .pn_mapb_pwdata       (pn_mapb_pwdata),
      .pn_mapb_prdata       (pn_mapb_prdata),
      .pn_mapb_pready       (pn_mapb_pready),
      .pn_mapb_pslverr      (pn_mapb_pslverr),
      .pn_mrsp_valid_d2     (pn_mrsp_valid_d2),
      .pn_mrsp_slot_valid_d2(pn_mrsp_slot_valid_d2),
      .pn_mrsp_wait_d2      (pn_mrsp_wait_d2),
      .pn_mreq_store_d2     (pn_mreq_store_d2),
      .pn_mvio_valid        (pn_mvio_valid),
      .pn_mvio_ready        (pn_mvio_ready),
      .pn_mtab_sweep_busy   (pn_mtab_sweep_busy),
      .pn_mtab_sweep_start  (pn_mtab_sweep_start),
      .pn_mtab_sweep_done   (pn_mtab_sweep_done),
      .pn_mtrn_level        (pn_mtrn_level),
      .pn_mcsr_enable       (pn_mcsr_enable),
      .pn_mcsr_clear_req    (pn_mcsr_clear_req)
  );

endmodule
