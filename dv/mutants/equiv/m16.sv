module m16_miter #(
    parameter integer H      = 3,
    parameter integer LOG2N  = 3,
    parameter integer RING_W = 3,
    parameter integer UQ_W   = 2
) (
    input wire clk,
  input wire [1:0] pn_cmt_valid,
  input wire [2*RING_W-1:0] pn_cmt_tag,
  input wire [1:0] pn_cmt_taken,
    input wire pn_wgt_sweep,
    input wire pn_csr_enable,
  input wire [12:0] pn_csr_theta,
  input wire [2*LOG2N-1:0] pn_trk_cmt_row_t1,
  input wire [2*14-1:0] pn_trk_cmt_y_t1,
  input wire [1:0] pn_trk_cmt_dir_t1,
  input wire [2*H*8-1:0] pn_trk_cmt_pwgt_t1,
  input wire [2*(H+1)-1:0] pn_wgt_op_take,
  input wire [(H+1)*(1<<UQ_W)-1:0] pn_wgt_wait_q,
  input wire [RING_W:0] ring_occupancy
);

  // RESET
  reg started = 1'b0;
  wire rst_n = started;
  always @(posedge clk) started <= 1'b1;

  // RING OCCUPANCY
  // Blocks allocate at most two tags a cycle and recoveries only squash, so
  // the next occupancy is any value up to two above what the commits leave.
  localparam integer RING = 1 << RING_W;
  reg [RING_W:0] occupancy_q;
  wire [1:0] pn_trk_live_q = {occupancy_q >= 2, occupancy_q != 0};
  wire [1:0] kept_pn_trn_cmt_fire_t0;
  wire [RING_W:0] retired = kept_pn_trn_cmt_fire_t0[0] + kept_pn_trn_cmt_fire_t0[1];

  always @(*) begin
    assume (ring_occupancy <= RING);
    assume (ring_occupancy <= occupancy_q - retired + 2);
  end

  always @(posedge clk) begin
    if (!rst_n) occupancy_q <= {(RING_W + 1) {1'b0}};
    else occupancy_q <= ring_occupancy;
  end

  wire kept_pn_cmt_ready;
  wire [H*14-1:0] kept_pn_trn_r_next;
  wire [H-1:0] kept_pn_trn_g_next;
  wire [H*14-1:0] kept_pn_trn_r_q;
  wire [H-1:0] kept_pn_trn_g_q;
  wire [2*(H+1)-1:0] kept_pn_trn_op_valid_q;
  wire [2*(H+1)*LOG2N-1:0] kept_pn_trn_op_row_q;
  wire [2*(H+1)-1:0] kept_pn_trn_op_inc_q;
  wire [2*(H+1)*UQ_W-1:0] kept_pn_trn_op_entry_q;
  wire [UQ_W:0] kept_pn_trn_uq_level_next;
  wire [1:0] kept_pn_trn_ev_cmt;
  wire [1:0] kept_pn_trn_ev_misp;
  wire kept_pn_trn_ev_stall;

  wire mutant_pn_cmt_ready;
  wire [1:0] mutant_pn_trn_cmt_fire_t0;
  wire [H*14-1:0] mutant_pn_trn_r_next;
  wire [H-1:0] mutant_pn_trn_g_next;
  wire [H*14-1:0] mutant_pn_trn_r_q;
  wire [H-1:0] mutant_pn_trn_g_q;
  wire [2*(H+1)-1:0] mutant_pn_trn_op_valid_q;
  wire [2*(H+1)*LOG2N-1:0] mutant_pn_trn_op_row_q;
  wire [2*(H+1)-1:0] mutant_pn_trn_op_inc_q;
  wire [2*(H+1)*UQ_W-1:0] mutant_pn_trn_op_entry_q;
  wire [UQ_W:0] mutant_pn_trn_uq_level_next;
  wire [1:0] mutant_pn_trn_ev_cmt;
  wire [1:0] mutant_pn_trn_ev_misp;
  wire mutant_pn_trn_ev_stall;

  pn_trn #(
      .H(H),
      .LOG2N(LOG2N),
      .RING_W(RING_W),
      .UQ_W(UQ_W)
  ) u_kept (
      .clk(clk),
      .rst_n(rst_n),
      .pn_cmt_valid(pn_cmt_valid),
      .pn_cmt_tag(pn_cmt_tag),
      .pn_cmt_taken(pn_cmt_taken),
      .pn_wgt_sweep(pn_wgt_sweep),
      .pn_csr_enable(pn_csr_enable),
      .pn_csr_theta(pn_csr_theta),
      .pn_trk_live_q(pn_trk_live_q),
      .pn_trk_cmt_row_t1(pn_trk_cmt_row_t1),
      .pn_trk_cmt_y_t1(pn_trk_cmt_y_t1),
      .pn_trk_cmt_dir_t1(pn_trk_cmt_dir_t1),
      .pn_trk_cmt_pwgt_t1(pn_trk_cmt_pwgt_t1),
      .pn_wgt_op_take(pn_wgt_op_take),
      .pn_wgt_wait_q(pn_wgt_wait_q),
      .pn_cmt_ready(kept_pn_cmt_ready),
      .pn_trn_cmt_fire_t0(kept_pn_trn_cmt_fire_t0),
      .pn_trn_r_next(kept_pn_trn_r_next),
      .pn_trn_g_next(kept_pn_trn_g_next),
      .pn_trn_r_q(kept_pn_trn_r_q),
      .pn_trn_g_q(kept_pn_trn_g_q),
      .pn_trn_op_valid_q(kept_pn_trn_op_valid_q),
      .pn_trn_op_row_q(kept_pn_trn_op_row_q),
      .pn_trn_op_inc_q(kept_pn_trn_op_inc_q),
      .pn_trn_op_entry_q(kept_pn_trn_op_entry_q),
      .pn_trn_uq_level_next(kept_pn_trn_uq_level_next),
      .pn_trn_ev_cmt(kept_pn_trn_ev_cmt),
      .pn_trn_ev_misp(kept_pn_trn_ev_misp),
      .pn_trn_ev_stall(kept_pn_trn_ev_stall)
  );

  pn_trn_mutant #(
      .H(H),
      .LOG2N(LOG2N),
      .RING_W(RING_W),
      .UQ_W(UQ_W)
  ) u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .pn_cmt_valid(pn_cmt_valid),
      .pn_cmt_tag(pn_cmt_tag),
      .pn_cmt_taken(pn_cmt_taken),
      .pn_wgt_sweep(pn_wgt_sweep),
      .pn_csr_enable(pn_csr_enable),
      .pn_csr_theta(pn_csr_theta),
      .pn_trk_live_q(pn_trk_live_q),
      .pn_trk_cmt_row_t1(pn_trk_cmt_row_t1),
      .pn_trk_cmt_y_t1(pn_trk_cmt_y_t1),
      .pn_trk_cmt_dir_t1(pn_trk_cmt_dir_t1),
      .pn_trk_cmt_pwgt_t1(pn_trk_cmt_pwgt_t1),
      .pn_wgt_op_take(pn_wgt_op_take),
      .pn_wgt_wait_q(pn_wgt_wait_q),
      .pn_cmt_ready(mutant_pn_cmt_ready),
      .pn_trn_cmt_fire_t0(mutant_pn_trn_cmt_fire_t0),
      .pn_trn_r_next(mutant_pn_trn_r_next),
      .pn_trn_g_next(mutant_pn_trn_g_next),
      .pn_trn_r_q(mutant_pn_trn_r_q),
      .pn_trn_g_q(mutant_pn_trn_g_q),
      .pn_trn_op_valid_q(mutant_pn_trn_op_valid_q),
      .pn_trn_op_row_q(mutant_pn_trn_op_row_q),
      .pn_trn_op_inc_q(mutant_pn_trn_op_inc_q),
      .pn_trn_op_entry_q(mutant_pn_trn_op_entry_q),
      .pn_trn_uq_level_next(mutant_pn_trn_uq_level_next),
      .pn_trn_ev_cmt(mutant_pn_trn_ev_cmt),
      .pn_trn_ev_misp(mutant_pn_trn_ev_misp),
      .pn_trn_ev_stall(mutant_pn_trn_ev_stall)
  );

  // OUTPUTS
  always @(*) begin
    if (rst_n) begin
      assert (kept_pn_cmt_ready == mutant_pn_cmt_ready);
      assert (kept_pn_trn_cmt_fire_t0 == mutant_pn_trn_cmt_fire_t0);
      assert (kept_pn_trn_r_next == mutant_pn_trn_r_next);
      assert (kept_pn_trn_g_next == mutant_pn_trn_g_next);
      assert (kept_pn_trn_r_q == mutant_pn_trn_r_q);
      assert (kept_pn_trn_g_q == mutant_pn_trn_g_q);
      assert (kept_pn_trn_op_valid_q == mutant_pn_trn_op_valid_q);
      assert (kept_pn_trn_op_row_q == mutant_pn_trn_op_row_q);
      assert (kept_pn_trn_op_inc_q == mutant_pn_trn_op_inc_q);
      assert (kept_pn_trn_op_entry_q == mutant_pn_trn_op_entry_q);
      assert (kept_pn_trn_uq_level_next == mutant_pn_trn_uq_level_next);
      assert (kept_pn_trn_ev_cmt == mutant_pn_trn_ev_cmt);
      assert (kept_pn_trn_ev_misp == mutant_pn_trn_ev_misp);
      assert (kept_pn_trn_ev_stall == mutant_pn_trn_ev_stall);
    end
  end

  // STATE
  // The op columns and stage ops are not reset, so both copies start with the
  // same contents.
  always @(*) begin
    if (!rst_n) begin
      assume (u_kept.g_lane[0].pn_trn_column_q == u_mutant.g_lane[0].pn_trn_column_q);
      assume (u_kept.g_lane[0].pn_trn_stage_op_q == u_mutant.g_lane[0].pn_trn_stage_op_q);
      assume (u_kept.g_lane[1].pn_trn_column_q == u_mutant.g_lane[1].pn_trn_column_q);
      assume (u_kept.g_lane[1].pn_trn_stage_op_q == u_mutant.g_lane[1].pn_trn_stage_op_q);
      assume (u_kept.g_lane[2].pn_trn_column_q == u_mutant.g_lane[2].pn_trn_column_q);
      assume (u_kept.g_lane[2].pn_trn_stage_op_q == u_mutant.g_lane[2].pn_trn_stage_op_q);
      assume (u_kept.g_lane[3].pn_trn_column_q == u_mutant.g_lane[3].pn_trn_column_q);
      assume (u_kept.g_lane[3].pn_trn_stage_op_q == u_mutant.g_lane[3].pn_trn_stage_op_q);
    end else begin
      assert (u_kept.pn_trn_ready_q == u_mutant.pn_trn_ready_q);
      assert (u_kept.pn_trn_valid_t1 == u_mutant.pn_trn_valid_t1);
      assert (u_kept.pn_trn_path_q == u_mutant.pn_trn_path_q);
      assert (u_kept.pn_trn_hist_q == u_mutant.pn_trn_hist_q);
      assert (u_kept.pn_trn_sr_q == u_mutant.pn_trn_sr_q);
      assert (u_kept.pn_trn_wr_q == u_mutant.pn_trn_wr_q);
      assert (u_kept.pn_trn_free_q == u_mutant.pn_trn_free_q);
      assert (u_kept.g_lane[0].pn_trn_column_q == u_mutant.g_lane[0].pn_trn_column_q);
      assert (u_kept.g_lane[0].pn_trn_take_ptr_q == u_mutant.g_lane[0].pn_trn_take_ptr_q);
      assert (u_kept.g_lane[0].pn_trn_entry1_q == u_mutant.g_lane[0].pn_trn_entry1_q);
      assert (u_kept.g_lane[0].pn_trn_stage_valid_q == u_mutant.g_lane[0].pn_trn_stage_valid_q);
      assert (u_kept.g_lane[0].pn_trn_stage_op_q == u_mutant.g_lane[0].pn_trn_stage_op_q);
      assert (u_kept.g_lane[1].pn_trn_column_q == u_mutant.g_lane[1].pn_trn_column_q);
      assert (u_kept.g_lane[1].pn_trn_take_ptr_q == u_mutant.g_lane[1].pn_trn_take_ptr_q);
      assert (u_kept.g_lane[1].pn_trn_entry1_q == u_mutant.g_lane[1].pn_trn_entry1_q);
      assert (u_kept.g_lane[1].pn_trn_stage_valid_q == u_mutant.g_lane[1].pn_trn_stage_valid_q);
      assert (u_kept.g_lane[1].pn_trn_stage_op_q == u_mutant.g_lane[1].pn_trn_stage_op_q);
      assert (u_kept.g_lane[2].pn_trn_column_q == u_mutant.g_lane[2].pn_trn_column_q);
      assert (u_kept.g_lane[2].pn_trn_take_ptr_q == u_mutant.g_lane[2].pn_trn_take_ptr_q);
      assert (u_kept.g_lane[2].pn_trn_entry1_q == u_mutant.g_lane[2].pn_trn_entry1_q);
      assert (u_kept.g_lane[2].pn_trn_stage_valid_q == u_mutant.g_lane[2].pn_trn_stage_valid_q);
      assert (u_kept.g_lane[2].pn_trn_stage_op_q == u_mutant.g_lane[2].pn_trn_stage_op_q);
      assert (u_kept.g_lane[3].pn_trn_column_q == u_mutant.g_lane[3].pn_trn_column_q);
      assert (u_kept.g_lane[3].pn_trn_take_ptr_q == u_mutant.g_lane[3].pn_trn_take_ptr_q);
      assert (u_kept.g_lane[3].pn_trn_entry1_q == u_mutant.g_lane[3].pn_trn_entry1_q);
      assert (u_kept.g_lane[3].pn_trn_stage_valid_q == u_mutant.g_lane[3].pn_trn_stage_valid_q);
      assert (u_kept.g_lane[3].pn_trn_stage_op_q == u_mutant.g_lane[3].pn_trn_stage_op_q);
      assert (u_kept.pn_trn_taken_t1 == (u_mutant.pn_trn_taken_t1 & u_mutant.pn_trn_valid_t1));
    end
  end

endmodule
