// Training unit with the commit pipeline, retired state and update queue.

module pn_trn #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4
) (
    clk,
    rst_n,
    pn_cmt_valid,
    pn_cmt_ready,
    pn_cmt_tag,
    pn_cmt_taken,
    pn_wgt_sweep,
    pn_csr_enable,
    pn_csr_theta,
    pn_trn_cmt_fire_t0,
    pn_trk_live_q,
    pn_trk_cmt_row_t1,
    pn_trk_cmt_y_t1,
    pn_trk_cmt_dir_t1,
    pn_trk_cmt_pwgt_t1,
    pn_trn_r_next,
    pn_trn_g_next,
    pn_trn_r_q,
    pn_trn_g_q,
    pn_trn_op_valid_q,
    pn_trn_op_row_q,
    pn_trn_op_inc_q,
    pn_trn_op_entry_q,
    pn_wgt_op_take,
    pn_wgt_wait_q,
    pn_trn_uq_level_next,
    pn_trn_ev_cmt,
    pn_trn_ev_misp,
    pn_trn_ev_stall
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also sizes the other units.
  `include "pn_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PATH_W = H * LOG2N;
  localparam integer UQP_W = UQ_W + 1;  // queue pointer with wrap bit
  localparam integer CNT_W = UQ_W + 2;
  localparam integer UQ_OPS_W = BANKS * OP_W;
  localparam [CNT_W-1:0] UQ_ROOM = {2'b01, {UQ_W{1'b0}}};

  input wire clk;
  input wire rst_n;

  // COMMIT PORT
  input wire [SLOTS-1:0] pn_cmt_valid;
  output wire pn_cmt_ready;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bound checker reads the tag. The tracker reads the ring at its head.
  input wire [SLOTS*TAG_W-1:0] pn_cmt_tag;
  // verilator lint_on UNUSEDSIGNAL
  input wire [SLOTS-1:0] pn_cmt_taken;
  input wire pn_wgt_sweep;
  input wire pn_csr_enable;
  input wire [THETA_W-1:0] pn_csr_theta;
  output wire [SLOTS-1:0] pn_trn_cmt_fire_t0;

  // RING DATA
  input wire [SLOTS-1:0] pn_trk_live_q;
  input wire [SLOTS*LOG2N-1:0] pn_trk_cmt_row_t1;
  input wire [SLOTS*SUM_W-1:0] pn_trk_cmt_y_t1;
  input wire [SLOTS-1:0] pn_trk_cmt_dir_t1;
  input wire [SLOTS*PWGT_W-1:0] pn_trk_cmt_pwgt_t1;

  // COMMITTED STATE
  output wire [SR_W-1:0] pn_trn_r_next;
  output wire [H-1:0] pn_trn_g_next;
  output wire [SR_W-1:0] pn_trn_r_q;
  output wire [H-1:0] pn_trn_g_q;

  // OP STAGES
  output wire [SLOTS*BANKS-1:0] pn_trn_op_valid_q;
  output wire [SLOTS*BANKS*LOG2N-1:0] pn_trn_op_row_q;
  output wire [SLOTS*BANKS-1:0] pn_trn_op_inc_q;
  output wire [SLOTS*BANKS*UQ_W-1:0] pn_trn_op_entry_q;
  input wire [SLOTS*BANKS-1:0] pn_wgt_op_take;
  input wire [BANKS*UQ-1:0] pn_wgt_wait_q;

  // EVENTS
  output wire [UQ_W:0] pn_trn_uq_level_next;
  output wire [SLOTS-1:0] pn_trn_ev_cmt;
  output wire [SLOTS-1:0] pn_trn_ev_misp;
  output wire pn_trn_ev_stall;

  genvar s;
  genvar j;
  genvar k;

  // T0
  reg pn_trn_ready_q;
  reg [SLOTS-1:0] pn_trn_valid_t1;
  reg [SLOTS-1:0] pn_trn_taken_t1;

  // Ready is gated by the sweep register, like request ready, so both rise in
  // the same cycle.
  assign pn_cmt_ready = pn_trn_ready_q & ~pn_wgt_sweep;
  assign pn_trn_cmt_fire_t0[0] = pn_cmt_valid[0] & pn_cmt_ready & pn_trk_live_q[0];
  assign pn_trn_cmt_fire_t0[1] = pn_cmt_valid[1] & pn_cmt_valid[0] & pn_cmt_ready &
                                 pn_trk_live_q[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_trn_valid_t1 <= {SLOTS{1'b0}};
      pn_trn_taken_t1 <= {SLOTS{1'b0}};
    end else begin
      pn_trn_valid_t1 <= pn_trn_cmt_fire_t0;
      pn_trn_taken_t1 <= pn_cmt_taken & pn_trn_cmt_fire_t0;
    end
  end

  // TRAINING DECISION
  wire [SLOTS-1:0] pn_trn_train_t1;
  wire [SLOTS-1:0] pn_trn_misp_t1;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_decide
      wire [SUM_W-1:0] pn_trn_y_t1 = pn_trk_cmt_y_t1[s*SUM_W+:SUM_W];
      wire [SUM_W-1:0] pn_trn_magnitude_t1 = pn_trn_y_t1[SUM_W-1] ? ~pn_trn_y_t1 + 1'b1 : pn_trn_y_t1;
      wire pn_trn_wrong_t1 = pn_trn_taken_t1[s] ^ pn_trk_cmt_dir_t1[s];
      wire pn_trn_weak_t1 = pn_trn_magnitude_t1 <= {1'b0, pn_csr_theta};

      assign pn_trn_misp_t1[s] = pn_trn_valid_t1[s] & pn_trn_wrong_t1;
      assign pn_trn_train_t1[s] = pn_trn_valid_t1[s] & pn_csr_enable & (pn_trn_wrong_t1 | pn_trn_weak_t1);
    end
  endgenerate

  // PATH AND HISTORY
  reg [PATH_W-1:0] pn_trn_path_q;
  reg [H-1:0] pn_trn_hist_q;
  wire [LOG2N-1:0] pn_trn_row0_t1 = pn_trk_cmt_row_t1[0+:LOG2N];
  wire [LOG2N-1:0] pn_trn_row1_t1 = pn_trk_cmt_row_t1[LOG2N+:LOG2N];

  // after slot 0, then after both
  wire [PATH_W-1:0] pn_trn_path1_t1 = {pn_trn_path_q[PATH_W-LOG2N-1:0], pn_trn_row0_t1};
  wire [PATH_W-1:0] pn_trn_path2_t1 = {pn_trn_path1_t1[PATH_W-LOG2N-1:0], pn_trn_row1_t1};
  wire [H-1:0] pn_trn_hist1_t1 = {pn_trn_hist_q[H-2:0], pn_trn_taken_t1[0]};
  wire [H-1:0] pn_trn_hist2_t1 = {pn_trn_hist1_t1[H-2:0], pn_trn_taken_t1[1]};

  wire [PATH_W-1:0] pn_trn_path_next = pn_trn_valid_t1[1] ? pn_trn_path2_t1 :
                                       pn_trn_valid_t1[0] ? pn_trn_path1_t1 : pn_trn_path_q;
  assign pn_trn_g_next = pn_trn_valid_t1[1] ? pn_trn_hist2_t1 :
                         pn_trn_valid_t1[0] ? pn_trn_hist1_t1 : pn_trn_hist_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_trn_path_q <= {PATH_W{1'b0}};
      pn_trn_hist_q <= {H{1'b0}};
    end else begin
      pn_trn_path_q <= pn_trn_path_next;
      pn_trn_hist_q <= pn_trn_g_next;
    end
  end

  assign pn_trn_g_q = pn_trn_hist_q;

  // UPDATE OPS
  wire [UQ_OPS_W-1:0] pn_trn_ops0_t1;
  wire [UQ_OPS_W-1:0] pn_trn_ops1_t1;

  // bias bank
  assign pn_trn_ops0_t1[0+:OP_W] = {pn_trn_row0_t1, pn_trn_taken_t1[0]};
  assign pn_trn_ops1_t1[0+:OP_W] = {pn_trn_row1_t1, pn_trn_taken_t1[1]};

  // path banks
  generate
    for (j = 1; j < BANKS; j = j + 1) begin : g_ops
      assign pn_trn_ops0_t1[j*OP_W+:OP_W] = {
        pn_trn_path_q[(j-1)*LOG2N+:LOG2N], pn_trn_hist_q[j-1] ~^ pn_trn_taken_t1[0]
      };
      assign pn_trn_ops1_t1[j*OP_W+:OP_W] = {
        pn_trn_path1_t1[(j-1)*LOG2N+:LOG2N], pn_trn_hist1_t1[j-1] ~^ pn_trn_taken_t1[1]
      };
    end
  endgenerate

  // R ADVANCE
  reg  [SR_W-1:0] pn_trn_sr_q;
  wire [SR_W-1:0] pn_trn_term0_t1;
  wire [SR_W-1:0] pn_trn_term1_t1;
  wire [SR_W-1:0] pn_trn_sr1_t1;
  wire [SR_W-1:0] pn_trn_sr2_t1;

  // Element k-1 of these vectors is R[k], which takes the weight of bank
  // H-k+1.
  generate
    for (k = 1; k <= H; k = k + 1) begin : g_terms
      wire [WGT_W-1:0] pn_trn_weight0_t1 = pn_trk_cmt_pwgt_t1[(H-k)*WGT_W+:WGT_W];
      wire [WGT_W-1:0] pn_trn_weight1_t1 = pn_trk_cmt_pwgt_t1[PWGT_W+(H-k)*WGT_W+:WGT_W];

      // A not-taken term is the ones' complement of the weight, which maps -128
      // to +127 without overflow.
      assign pn_trn_term0_t1[(k-1)*SUM_W+:SUM_W] =
          {{(SUM_W - WGT_W) {pn_trn_weight0_t1[WGT_W-1]}}, pn_trn_weight0_t1} ^ {SUM_W{~pn_trn_taken_t1[0]}};
      assign pn_trn_term1_t1[(k-1)*SUM_W+:SUM_W] =
          {{(SUM_W - WGT_W) {pn_trn_weight1_t1[WGT_W-1]}}, pn_trn_weight1_t1} ^ {SUM_W{~pn_trn_taken_t1[1]}};
    end

    // first elements
    assign pn_trn_sr1_t1[0+:SUM_W] = pn_trn_term0_t1[0+:SUM_W];
    assign pn_trn_sr2_t1[0+:SUM_W] = pn_trn_term1_t1[0+:SUM_W];
    assign pn_trn_sr2_t1[SUM_W+:SUM_W] = pn_trn_term0_t1[0+:SUM_W] + pn_trn_term1_t1[SUM_W+:SUM_W];

    // after slot 0
    for (k = 2; k <= H; k = k + 1) begin : g_sums
      assign pn_trn_sr1_t1[(k-1)*SUM_W+:SUM_W] =
          pn_trn_sr_q[(k-2)*SUM_W+:SUM_W] + pn_trn_term0_t1[(k-1)*SUM_W+:SUM_W];
    end

    // Both commits go into one three-operand add to keep a single carry chain.
    for (k = 3; k <= H; k = k + 1) begin : g_sums2
      assign pn_trn_sr2_t1[(k-1)*SUM_W+:SUM_W] =
          pn_trn_sr_q[(k-3)*SUM_W+:SUM_W] + pn_trn_term0_t1[(k-2)*SUM_W+:SUM_W] +
          pn_trn_term1_t1[(k-1)*SUM_W+:SUM_W];
    end
  endgenerate

  assign pn_trn_r_next = pn_trn_valid_t1[1] ? pn_trn_sr2_t1 :
                         pn_trn_valid_t1[0] ? pn_trn_sr1_t1 : pn_trn_sr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_trn_sr_q <= {SR_W{1'b0}};
    end else begin
      pn_trn_sr_q <= pn_trn_r_next;
    end
  end

  assign pn_trn_r_q = pn_trn_sr_q;

  // QUEUE PUSH
  reg [UQP_W-1:0] pn_trn_wr_q;
  reg [UQP_W-1:0] pn_trn_free_q;

  // older training commit first
  wire pn_trn_push_first_t1 = pn_trn_train_t1[0] | pn_trn_train_t1[1];
  wire pn_trn_push_second_t1 = pn_trn_train_t1[0] & pn_trn_train_t1[1];
  wire [UQ_OPS_W-1:0] pn_trn_ops_first_t1 = pn_trn_train_t1[0] ? pn_trn_ops0_t1 : pn_trn_ops1_t1;
  wire [UQ_W-1:0] pn_trn_wr_second_t1 = pn_trn_wr_q[UQ_W-1:0] + 1'b1;
  wire [UQ-1:0] pn_trn_write_first_t1 =
      {{(UQ - 1) {1'b0}}, pn_trn_push_first_t1} << pn_trn_wr_q[UQ_W-1:0];
  wire [UQ-1:0] pn_trn_write_second_t1 =
      {{(UQ - 1) {1'b0}}, pn_trn_push_second_t1} << pn_trn_wr_second_t1;
  wire [UQP_W-1:0] pn_trn_wr_next =
      pn_trn_wr_q + {{(UQP_W - 1) {1'b0}}, pn_trn_push_first_t1} +
      {{(UQP_W - 1) {1'b0}}, pn_trn_push_second_t1};

  // OP STAGES
  // Each lane owns one column of the queue, a take pointer and a stage of two
  // ops, which loads from registers only.
  wire [BANKS*UQP_W-1:0] pn_trn_take_q;

  generate
    for (j = 0; j < BANKS; j = j + 1) begin : g_lane
      reg [UQ*OP_W-1:0] pn_trn_column_q;
      reg [UQP_W-1:0] pn_trn_take_ptr_q;  // ops taken, op 0 sits here
      reg [UQ_W-1:0] pn_trn_entry1_q;  // queue entry of op 1
      reg [SLOTS-1:0] pn_trn_stage_valid_q;
      reg [SLOTS*OP_W-1:0] pn_trn_stage_op_q;
      integer entry;

      // column write
      always @(posedge clk) begin
        for (entry = 0; entry < UQ; entry = entry + 1) begin
          if (pn_trn_write_first_t1[entry]) begin
            pn_trn_column_q[entry*OP_W+:OP_W] <= pn_trn_ops_first_t1[j*OP_W+:OP_W];
          end else if (pn_trn_write_second_t1[entry]) begin
            pn_trn_column_q[entry*OP_W+:OP_W] <= pn_trn_ops1_t1[j*OP_W+:OP_W];
          end
        end
      end

      // stage and the next column entries
      wire pn_trn_held0_q = pn_trn_stage_valid_q[0];
      wire pn_trn_held1_q = pn_trn_stage_valid_q[1];
      wire [OP_W-1:0] pn_trn_stage0_q = pn_trn_stage_op_q[0+:OP_W];
      wire [OP_W-1:0] pn_trn_stage1_q = pn_trn_stage_op_q[OP_W+:OP_W];
      wire [UQP_W-1:0] pn_trn_pending_q = pn_trn_wr_q - pn_trn_take_ptr_q;
      wire [UQ_W-1:0] pn_trn_fetch0_q = pn_trn_held1_q ? pn_trn_entry1_q + 1'b1 :
                                        pn_trn_held0_q ? pn_trn_entry1_q : pn_trn_take_ptr_q[UQ_W-1:0];
      wire [UQ_W-1:0] pn_trn_fetch1_q = pn_trn_fetch0_q + 1'b1;
      wire [OP_W-1:0] pn_trn_column0_q = pn_trn_column_q[pn_trn_fetch0_q*OP_W+:OP_W];
      wire [OP_W-1:0] pn_trn_column1_q = pn_trn_column_q[pn_trn_fetch1_q*OP_W+:OP_W];

      // at least one to four pending
      wire pn_trn_pending1_q = pn_trn_pending_q > {UQP_W{1'b0}};
      wire pn_trn_pending2_q = pn_trn_pending_q > {{(UQP_W - 1) {1'b0}}, 1'b1};
      wire pn_trn_pending3_q = pn_trn_pending_q > {{(UQP_W - 2) {1'b0}}, 2'd2};
      wire pn_trn_pending4_q = pn_trn_pending_q > {{(UQP_W - 2) {1'b0}}, 2'd3};
      wire pn_trn_column0_valid_q = pn_trn_held1_q ? pn_trn_pending3_q :
                            pn_trn_held0_q ? pn_trn_pending2_q : pn_trn_pending1_q;
      wire pn_trn_column1_valid_q = pn_trn_held1_q ? pn_trn_pending4_q :
                            pn_trn_held0_q ? pn_trn_pending3_q : pn_trn_pending2_q;

      // pointers after one or two takes
      wire [UQP_W-1:0] pn_trn_take_ptr1_q = pn_trn_take_ptr_q + 1'b1;
      wire [UQP_W-1:0] pn_trn_take_ptr2_q = pn_trn_take_ptr_q + {{(UQP_W - 2) {1'b0}}, 2'd2};
      wire [UQ_W-1:0] pn_trn_entry2_q = pn_trn_entry1_q + 1'b1;
      wire [UQ_W-1:0] pn_trn_entry3_q = pn_trn_entry1_q + {{(UQ_W - 2) {1'b0}}, 2'd2};

      // TAKE
      // Only the one-hot slot selects and the slot mux lie after the lane's take.
      wire pn_trn_take0_q = pn_wgt_op_take[SLOTS*j];
      wire pn_trn_take1_q = pn_wgt_op_take[SLOTS*j+1];
      wire pn_trn_keep_q = ~pn_trn_take0_q;
      wire pn_trn_take_one_q = pn_trn_take0_q & ~pn_trn_take1_q;

      wire pn_trn_slot0_stage0_q = pn_trn_keep_q & pn_trn_held0_q;
      wire pn_trn_slot0_stage1_q = pn_trn_take_one_q & pn_trn_held1_q;
      wire pn_trn_slot0_column0_q = pn_trn_take1_q | (pn_trn_take0_q & ~pn_trn_held1_q) |
                                    (pn_trn_keep_q & ~pn_trn_held0_q);
      wire pn_trn_slot1_stage1_q = pn_trn_keep_q & pn_trn_held1_q;
      wire pn_trn_slot1_column0_q = (pn_trn_keep_q & pn_trn_held0_q & ~pn_trn_held1_q) |
                                    (pn_trn_take_one_q & pn_trn_held1_q);
      wire pn_trn_slot1_column1_q = pn_trn_slot0_column0_q;

      // A valid column entry makes a slot valid whatever it picks, because
      // column entry 1 is valid only with entry 0.
      wire [SLOTS-1:0] pn_trn_valid_next = {
        pn_trn_slot1_stage1_q | (pn_trn_slot1_column0_q & pn_trn_column0_valid_q) |
            pn_trn_column1_valid_q,
        pn_trn_slot0_stage0_q | pn_trn_slot0_stage1_q | pn_trn_column0_valid_q
      };
      wire [OP_W-1:0] pn_trn_op0_next = ({OP_W{pn_trn_slot0_stage0_q}} & pn_trn_stage0_q) |
                                        ({OP_W{pn_trn_slot0_stage1_q}} & pn_trn_stage1_q) |
                                        ({OP_W{pn_trn_slot0_column0_q}} & pn_trn_column0_q);
      wire [OP_W-1:0] pn_trn_op1_next = ({OP_W{pn_trn_slot1_stage1_q}} & pn_trn_stage1_q) |
                                        ({OP_W{pn_trn_slot1_column0_q}} & pn_trn_column0_q) |
                                        ({OP_W{pn_trn_slot1_column1_q}} & pn_trn_column1_q);
      wire [UQP_W-1:0] pn_trn_take_ptr_next = ({UQP_W{pn_trn_keep_q}} & pn_trn_take_ptr_q) |
                                              ({UQP_W{pn_trn_take_one_q}} & pn_trn_take_ptr1_q) |
                                              ({UQP_W{pn_trn_take1_q}} & pn_trn_take_ptr2_q);
      wire [UQ_W-1:0] pn_trn_entry1_next = ({UQ_W{pn_trn_keep_q}} & pn_trn_entry1_q) |
                                           ({UQ_W{pn_trn_take_one_q}} & pn_trn_entry2_q) |
                                           ({UQ_W{pn_trn_take1_q}} & pn_trn_entry3_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pn_trn_stage_valid_q <= {SLOTS{1'b0}};
          pn_trn_take_ptr_q <= {UQP_W{1'b0}};
          pn_trn_entry1_q <= {{(UQ_W - 1) {1'b0}}, 1'b1};
        end else begin
          pn_trn_stage_valid_q <= pn_trn_valid_next;
          pn_trn_take_ptr_q <= pn_trn_take_ptr_next;
          pn_trn_entry1_q <= pn_trn_entry1_next;
        end
      end

      // op data, qualified by the valid bits
      always @(posedge clk) begin
        pn_trn_stage_op_q <= {pn_trn_op1_next, pn_trn_op0_next};
      end

      // lane outputs
      assign pn_trn_take_q[j*UQP_W+:UQP_W] = pn_trn_take_ptr_q;
      assign pn_trn_op_valid_q[SLOTS*j+:SLOTS] = pn_trn_stage_valid_q;
      assign pn_trn_op_row_q[(SLOTS*j)*LOG2N+:LOG2N] = pn_trn_stage0_q[OP_W-1:1];
      assign pn_trn_op_row_q[(SLOTS*j+1)*LOG2N+:LOG2N] = pn_trn_stage1_q[OP_W-1:1];
      assign pn_trn_op_inc_q[SLOTS*j] = pn_trn_stage0_q[0];
      assign pn_trn_op_inc_q[SLOTS*j+1] = pn_trn_stage1_q[0];
      assign pn_trn_op_entry_q[(SLOTS*j)*UQ_W+:UQ_W] = pn_trn_take_ptr_q[UQ_W-1:0];
      assign pn_trn_op_entry_q[(SLOTS*j+1)*UQ_W+:UQ_W] = pn_trn_entry1_q;
    end
  endgenerate

  // FREEING
  // Entry f is complete when every lane took its op from f and no lane entry
  // waits with its oldest op from f. Entry f + 1 also needs every lane past it
  // and no wait from f + 1. Take pointers run at most UQ ahead of f, so an
  // equality compare is enough.
  wire [UQ-1:0] pn_trn_waiting_q;
  wire [BANKS-1:0] pn_trn_past_first_q;
  wire [BANKS-1:0] pn_trn_past_second_q;
  wire [UQP_W-1:0] pn_trn_free1_q = pn_trn_free_q + 1'b1;

  generate
    for (k = 0; k < UQ; k = k + 1) begin : g_waiting
      wire [BANKS-1:0] pn_trn_lane_wait_q;
      for (j = 0; j < BANKS; j = j + 1) begin : g_bit
        assign pn_trn_lane_wait_q[j] = pn_wgt_wait_q[j*UQ+k];
      end
      assign pn_trn_waiting_q[k] = |pn_trn_lane_wait_q;
    end

    for (j = 0; j < BANKS; j = j + 1) begin : g_past
      wire [UQP_W-1:0] pn_trn_lane_take_q = pn_trn_take_q[j*UQP_W+:UQP_W];
      assign pn_trn_past_first_q[j] = pn_trn_lane_take_q != pn_trn_free_q;
      assign pn_trn_past_second_q[j] = pn_trn_past_first_q[j] &
          (pn_trn_lane_take_q != pn_trn_free1_q);
    end
  endgenerate

  // Freeing looks at registered take pointers and wait bits only, so an entry
  // is freed the cycle after its last op took effect.
  wire pn_trn_free_first_q = (&pn_trn_past_first_q) & ~pn_trn_waiting_q[pn_trn_free_q[UQ_W-1:0]];
  wire pn_trn_free_second_q = pn_trn_free_first_q & (&pn_trn_past_second_q) &
                              ~pn_trn_waiting_q[pn_trn_free1_q[UQ_W-1:0]];
  wire [UQP_W-1:0] pn_trn_free_next =
      pn_trn_free_q + {{(UQP_W - 1) {1'b0}}, pn_trn_free_first_q} +
      {{(UQP_W - 1) {1'b0}}, pn_trn_free_second_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_trn_wr_q   <= {UQP_W{1'b0}};
      pn_trn_free_q <= {UQP_W{1'b0}};
    end else begin
      pn_trn_wr_q   <= pn_trn_wr_next;
      pn_trn_free_q <= pn_trn_free_next;
    end
  end

  // STATUS reads the level of the next cycle, which is its access cycle.
  assign pn_trn_uq_level_next = pn_trn_wr_next - pn_trn_free_next;

  // CREDITS
  // Ready for the next cycle needs room for its two commits and for the
  // commits that will then sit in T1.
  wire [CNT_W-1:0] pn_trn_room_next = UQ_ROOM - {1'b0, pn_trn_wr_next - pn_trn_free_next};
  wire [CNT_W-1:0] pn_trn_need_t0 =
      {{(CNT_W - 2) {1'b0}}, 2'd2} + {{(CNT_W - 1) {1'b0}}, pn_trn_cmt_fire_t0[0]} +
      {{(CNT_W - 1) {1'b0}}, pn_trn_cmt_fire_t0[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_trn_ready_q <= 1'b0;
    end else begin
      pn_trn_ready_q <= pn_trn_room_next >= pn_trn_need_t0;
    end
  end

  // EVENTS
  assign pn_trn_ev_cmt   = {1'b0, pn_trn_cmt_fire_t0[0]} + {1'b0, pn_trn_cmt_fire_t0[1]};
  assign pn_trn_ev_misp  = {1'b0, pn_trn_misp_t1[0]} + {1'b0, pn_trn_misp_t1[1]};
  assign pn_trn_ev_stall = pn_cmt_valid[0] & ~pn_cmt_ready;

endmodule
