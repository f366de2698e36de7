// Pinite-BPU top level, a path-based neural branch direction predictor.

module pn_bpu #(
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
    pn_cmt_tag,
    pn_cmt_taken,
    pn_flush,
    pn_apb_psel,
    pn_apb_penable,
    pn_apb_pwrite,
    pn_apb_paddr,
    pn_apb_pwdata,
    pn_apb_prdata,
    pn_apb_pready,
    pn_apb_pslverr
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also declares sizes that only the units use.
  `include "pn_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LANE = 1 << LANE_W;

  input wire clk;
  input wire rst_n;

  // REQUEST
  input wire pn_req_valid_p0;
  output wire pn_req_ready_p0;
  input wire [ADDR_W-1:0] pn_req_addr_p0;
  input wire [SLOTS-1:0] pn_req_slot_valid_p0;
  input wire [SLOTS*OFS_W-1:0] pn_req_slot_offset_p0;

  // RESPONSE
  output wire pn_rsp_valid_p2;
  output wire [SLOTS-1:0] pn_rsp_slot_valid_p2;
  output wire [SLOTS-1:0] pn_rsp_taken_p2;
  output wire [SLOTS*SUM_W-1:0] pn_rsp_y_p2;
  output wire [SLOTS*TAG_W-1:0] pn_rsp_tag_p2;
  output wire [HIST_W-1:0] pn_rsp_hist_p2;

  // RESOLUTION AND SQUASH-AFTER
  input wire [SLOTS-1:0] pn_res_valid;
  input wire [SLOTS*TAG_W-1:0] pn_res_tag;
  input wire [SLOTS-1:0] pn_res_taken;
  input wire pn_sqa_valid;
  input wire [TAG_W-1:0] pn_sqa_tag;

  // COMMIT AND FLUSH
  input wire [SLOTS-1:0] pn_cmt_valid;
  output wire pn_cmt_ready;
  input wire [SLOTS*TAG_W-1:0] pn_cmt_tag;
  input wire [SLOTS-1:0] pn_cmt_taken;
  input wire pn_flush;

  // APB3
  input wire pn_apb_psel;
  input wire pn_apb_penable;
  input wire pn_apb_pwrite;
  input wire [APB_AW-1:0] pn_apb_paddr;
  input wire [APB_DW-1:0] pn_apb_pwdata;
  output wire [APB_DW-1:0] pn_apb_prdata;
  output wire pn_apb_pready;
  output wire pn_apb_pslverr;

  // RESET
  wire pn_rst_sync_n;

  pn_rst_sync u_rst_sync (
      .clk          (clk),
      .rst_n        (rst_n),
      .pn_rst_sync_n(pn_rst_sync_n)
  );

  // INTER-UNIT SIGNALS
  // request pipeline
  wire pn_req_fire_p0;
  wire [SLOTS-1:0] pn_req_rvalid_p0;
  wire [SLOTS*LOG2N-1:0] pn_req_row_p0;
  wire pn_req_valid_p1;
  wire [SLOTS-1:0] pn_req_svalid_p1;
  wire [SLOTS*LOG2N-1:0] pn_req_row_p1;

  // weight store
  wire [SLOTS*ROWW_W-1:0] pn_wgt_w_p1;
  wire pn_wgt_sweep;
  wire pn_wgt_sweep_next;
  wire [SLOTS*BANKS-1:0] pn_wgt_op_take;
  wire [BANKS*UQ-1:0] pn_wgt_wait_q;

  // partial sums
  wire [SLOTS-1:0] pn_sum_live_p1;
  wire [SLOTS-1:0] pn_sum_dir_p1;
  wire [SLOTS*SUM_W-1:0] pn_sum_y_p1;
  wire [H-1:0] pn_sum_hist_p1;
  wire [SLOTS*CKPT_W-1:0] pn_sum_alt_p1;
  wire [SLOTS*CKPT_W-1:0] pn_sum_sel_p1;

  // branch tracker
  wire [SLOTS*TAG_W-1:0] pn_trk_tag_p1;
  wire pn_trk_room_q;
  wire [SLOTS-1:0] pn_trk_live_q;
  wire [PTR_W-1:0] pn_trk_head_q;
  wire [PTR_W-1:0] pn_trk_occ_q;
  wire [RING-1:0] pn_trk_dir_q;
  wire [CKPT_W-1:0] pn_trk_ckpt_p1;
  wire [SLOTS*LOG2N-1:0] pn_trk_cmt_row_t1;
  wire [SLOTS*SUM_W-1:0] pn_trk_cmt_y_t1;
  wire [SLOTS-1:0] pn_trk_cmt_dir_t1;
  wire [SLOTS*PWGT_W-1:0] pn_trk_cmt_pwgt_t1;

  // recovery
  wire pn_rcv_redirect;
  wire [TAG_W-1:0] pn_rcv_redirect_tag;
  wire pn_rcv_redirect_keep;
  wire pn_rcv_room;
  wire pn_rcv_flush;
  wire pn_rcv_kill_p1;
  wire pn_rcv_restore_p1;
  wire pn_rcv_flush_load_p1;

  // training
  wire [SLOTS-1:0] pn_trn_cmt_fire_t0;
  wire [SR_W-1:0] pn_trn_r_next;
  wire [H-1:0] pn_trn_g_next;
  wire [SLOTS*BANKS-1:0] pn_trn_op_valid_q;
  wire [SLOTS*BANKS*LOG2N-1:0] pn_trn_op_row_q;
  wire [SLOTS*BANKS-1:0] pn_trn_op_inc_q;
  wire [SLOTS*BANKS*UQ_W-1:0] pn_trn_op_entry_q;
  wire [UQ_W:0] pn_trn_uq_level_next;
  wire [SLOTS-1:0] pn_trn_ev_cmt;
  wire [SLOTS-1:0] pn_trn_ev_misp;
  wire pn_trn_ev_stall;

  // registers
  wire pn_csr_enable;
  wire [THETA_W-1:0] pn_csr_theta;

  // The SR, SG, R and G registers leave their units for the testbench only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SR_W-1:0] pn_sum_sr_q;
  wire [H-1:0] pn_sum_hist_q;
  wire [SR_W-1:0] pn_trn_r_q;
  wire [H-1:0] pn_trn_g_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // REQUEST PIPELINE
  pn_req #(
      .H     (H),
      .LOG2N (LOG2N),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_req (
      .clk                  (clk),
      .rst_n                (pn_rst_sync_n),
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
      .pn_req_fire_p0       (pn_req_fire_p0),
      .pn_req_rvalid_p0     (pn_req_rvalid_p0),
      .pn_req_row_p0        (pn_req_row_p0),
      .pn_req_valid_p1      (pn_req_valid_p1),
      .pn_req_svalid_p1     (pn_req_svalid_p1),
      .pn_req_row_p1        (pn_req_row_p1),
      .pn_wgt_sweep         (pn_wgt_sweep),
      .pn_trk_room_q        (pn_trk_room_q),
      .pn_rcv_room          (pn_rcv_room),
      .pn_rcv_kill_p1       (pn_rcv_kill_p1),
      .pn_sum_live_p1       (pn_sum_live_p1),
      .pn_sum_dir_p1        (pn_sum_dir_p1),
      .pn_sum_y_p1          (pn_sum_y_p1),
      .pn_sum_hist_p1       (pn_sum_hist_p1),
      .pn_trk_tag_p1        (pn_trk_tag_p1)
  );

  // WEIGHT STORE
  // The take and arrival report goes only to the testbench's bound monitor.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOTS*BANKS-1:0] pn_wgt_take_now;
  wire [SLOTS*BANKS*LANE_W-1:0] pn_wgt_take_slot;
  wire [BANKS*LANE-1:0] pn_wgt_arrive;
  /* verilator lint_on UNUSEDSIGNAL */

  pn_wgt #(
      .H     (H),
      .LOG2N (LOG2N),
      .RING_W(RING_W),
      .UQ_W  (UQ_W),
      .LANE_W(LANE_W)
  ) u_wgt (
      .clk              (clk),
      .rst_n            (pn_rst_sync_n),
      .pn_req_rvalid_p0 (pn_req_rvalid_p0),
      .pn_req_row_p0    (pn_req_row_p0),
      .pn_wgt_w_p1      (pn_wgt_w_p1),
      .pn_wgt_sweep     (pn_wgt_sweep),
      .pn_wgt_sweep_next(pn_wgt_sweep_next),
      .pn_trn_op_valid_q(pn_trn_op_valid_q),
      .pn_trn_op_row_q  (pn_trn_op_row_q),
      .pn_trn_op_inc_q  (pn_trn_op_inc_q),
      .pn_trn_op_entry_q(pn_trn_op_entry_q),
      .pn_wgt_op_take   (pn_wgt_op_take),
      .pn_wgt_wait_q    (pn_wgt_wait_q),
      .pn_wgt_take_now  (pn_wgt_take_now),
      .pn_wgt_take_slot (pn_wgt_take_slot),
      .pn_wgt_arrive    (pn_wgt_arrive)
  );

  // PARTIAL SUMS
  pn_sum #(
      .H     (H),
      .LOG2N (LOG2N),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_sum (
      .clk                 (clk),
      .rst_n               (pn_rst_sync_n),
      .pn_wgt_w_p1         (pn_wgt_w_p1),
      .pn_req_valid_p1     (pn_req_valid_p1),
      .pn_req_svalid_p1    (pn_req_svalid_p1),
      .pn_rcv_kill_p1      (pn_rcv_kill_p1),
      .pn_rcv_restore_p1   (pn_rcv_restore_p1),
      .pn_rcv_flush_load_p1(pn_rcv_flush_load_p1),
      .pn_trk_ckpt_p1      (pn_trk_ckpt_p1),
      .pn_trn_r_next       (pn_trn_r_next),
      .pn_trn_g_next       (pn_trn_g_next),
      .pn_csr_enable       (pn_csr_enable),
      .pn_sum_live_p1      (pn_sum_live_p1),
      .pn_sum_dir_p1       (pn_sum_dir_p1),
      .pn_sum_y_p1         (pn_sum_y_p1),
      .pn_sum_hist_p1      (pn_sum_hist_p1),
      .pn_sum_alt_p1       (pn_sum_alt_p1),
      .pn_sum_sel_p1       (pn_sum_sel_p1),
      .pn_sum_sr_q         (pn_sum_sr_q),
      .pn_sum_hist_q       (pn_sum_hist_q)
  );

  // BRANCH TRACKER
  pn_trk #(
      .H     (H),
      .LOG2N (LOG2N),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_trk (
      .clk                 (clk),
      .rst_n               (pn_rst_sync_n),
      .pn_req_fire_p0      (pn_req_fire_p0),
      .pn_req_valid_p1     (pn_req_valid_p1),
      .pn_req_row_p1       (pn_req_row_p1),
      .pn_rcv_kill_p1      (pn_rcv_kill_p1),
      .pn_sum_live_p1      (pn_sum_live_p1),
      .pn_sum_dir_p1       (pn_sum_dir_p1),
      .pn_sum_y_p1         (pn_sum_y_p1),
      .pn_sum_alt_p1       (pn_sum_alt_p1),
      .pn_sum_sel_p1       (pn_sum_sel_p1),
      .pn_wgt_w_p1         (pn_wgt_w_p1),
      .pn_trn_cmt_fire_t0  (pn_trn_cmt_fire_t0),
      .pn_rcv_redirect     (pn_rcv_redirect),
      .pn_rcv_redirect_tag (pn_rcv_redirect_tag),
      .pn_rcv_redirect_keep(pn_rcv_redirect_keep),
      .pn_rcv_flush        (pn_rcv_flush),
      .pn_trk_tag_p1       (pn_trk_tag_p1),
      .pn_trk_room_q       (pn_trk_room_q),
      .pn_trk_live_q       (pn_trk_live_q),
      .pn_trk_head_q       (pn_trk_head_q),
      .pn_trk_occ_q        (pn_trk_occ_q),
      .pn_trk_dir_q        (pn_trk_dir_q),
      .pn_trk_ckpt_p1      (pn_trk_ckpt_p1),
      .pn_trk_cmt_row_t1   (pn_trk_cmt_row_t1),
      .pn_trk_cmt_y_t1     (pn_trk_cmt_y_t1),
      .pn_trk_cmt_dir_t1   (pn_trk_cmt_dir_t1),
      .pn_trk_cmt_pwgt_t1  (pn_trk_cmt_pwgt_t1)
  );

  // RECOVERY
  pn_rcv #(
      .H     (H),
      .LOG2N (LOG2N),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_rcv (
      .clk                 (clk),
      .rst_n               (pn_rst_sync_n),
      .pn_res_valid        (pn_res_valid),
      .pn_res_tag          (pn_res_tag),
      .pn_res_taken        (pn_res_taken),
      .pn_sqa_valid        (pn_sqa_valid),
      .pn_sqa_tag          (pn_sqa_tag),
      .pn_flush            (pn_flush),
      .pn_trk_head_q       (pn_trk_head_q),
      .pn_trk_occ_q        (pn_trk_occ_q),
      .pn_trk_dir_q        (pn_trk_dir_q),
      .pn_rcv_redirect     (pn_rcv_redirect),
      .pn_rcv_redirect_tag (pn_rcv_redirect_tag),
      .pn_rcv_redirect_keep(pn_rcv_redirect_keep),
      .pn_rcv_room         (pn_rcv_room),
      .pn_rcv_flush        (pn_rcv_flush),
      .pn_rcv_kill_p1      (pn_rcv_kill_p1),
      .pn_rcv_restore_p1   (pn_rcv_restore_p1),
      .pn_rcv_flush_load_p1(pn_rcv_flush_load_p1)
  );

  // TRAINING
  pn_trn #(
      .H     (H),
      .LOG2N (LOG2N),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_trn (
      .clk                 (clk),
      .rst_n               (pn_rst_sync_n),
      .pn_cmt_valid        (pn_cmt_valid),
      .pn_cmt_ready        (pn_cmt_ready),
      .pn_cmt_tag          (pn_cmt_tag),
      .pn_cmt_taken        (pn_cmt_taken),
      .pn_wgt_sweep        (pn_wgt_sweep),
      .pn_csr_enable       (pn_csr_enable),
      .pn_csr_theta        (pn_csr_theta),
      .pn_trn_cmt_fire_t0  (pn_trn_cmt_fire_t0),
      .pn_trk_live_q       (pn_trk_live_q),
      .pn_trk_cmt_row_t1   (pn_trk_cmt_row_t1),
      .pn_trk_cmt_y_t1     (pn_trk_cmt_y_t1),
      .pn_trk_cmt_dir_t1   (pn_trk_cmt_dir_t1),
      .pn_trk_cmt_pwgt_t1  (pn_trk_cmt_pwgt_t1),
      .pn_trn_r_next       (pn_trn_r_next),
      .pn_trn_g_next       (pn_trn_g_next),
      .pn_trn_r_q          (pn_trn_r_q),
      .pn_trn_g_q          (pn_trn_g_q),
      .pn_trn_op_valid_q   (pn_trn_op_valid_q),
      .pn_trn_op_row_q     (pn_trn_op_row_q),
      .pn_trn_op_inc_q     (pn_trn_op_inc_q),
      .pn_trn_op_entry_q   (pn_trn_op_entry_q),
      .pn_wgt_op_take      (pn_wgt_op_take),
      .pn_wgt_wait_q       (pn_wgt_wait_q),
      .pn_trn_uq_level_next(pn_trn_uq_level_next),
      .pn_trn_ev_cmt       (pn_trn_ev_cmt),
      .pn_trn_ev_misp      (pn_trn_ev_misp),
      .pn_trn_ev_stall     (pn_trn_ev_stall)
  );

  // REGISTERS
  pn_csr #(
      .H     (H),
      .LOG2N (LOG2N),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_csr (
      .clk                 (clk),
      .rst_n               (pn_rst_sync_n),
      .pn_apb_psel         (pn_apb_psel),
      .pn_apb_penable      (pn_apb_penable),
      .pn_apb_pwrite       (pn_apb_pwrite),
      .pn_apb_paddr        (pn_apb_paddr),
      .pn_apb_pwdata       (pn_apb_pwdata),
      .pn_apb_prdata       (pn_apb_prdata),
      .pn_apb_pready       (pn_apb_pready),
      .pn_apb_pslverr      (pn_apb_pslverr),
      .pn_csr_enable       (pn_csr_enable),
      .pn_csr_theta        (pn_csr_theta),
      .pn_wgt_sweep_next   (pn_wgt_sweep_next),
      .pn_trn_uq_level_next(pn_trn_uq_level_next),
      .pn_rsp_slot_valid_p2(pn_rsp_slot_valid_p2),
      .pn_trn_ev_cmt       (pn_trn_ev_cmt),
      .pn_trn_ev_misp      (pn_trn_ev_misp),
      .pn_trn_ev_stall     (pn_trn_ev_stall)
  );

endmodule
