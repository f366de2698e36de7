// Store-set training with the violation queue, the merge rule and the masked table writes.

module pn_mtrn #(
    parameter integer SLOTS  = 4,
    parameter integer SSIT_W = 12,
    parameter integer SSID_W = 7,
    parameter integer SQ_W   = 6,
    parameter integer VQ_W   = 2
) (
    clk,
    rst_n,
    pn_mvio_valid,
    pn_mvio_ready,
    pn_mvio_load_pc,
    pn_mvio_store_pc,
    pn_mcsr_enable,
    pn_mtab_sweep_busy,
    pn_mtrn_rd_en,
    pn_mtrn_rd_word,
    pn_mtab_rd_data,
    pn_mtrn_wr_en,
    pn_mtrn_wr_word,
    pn_mtrn_wr_data,
    pn_mtrn_wr_mask,
    pn_mtrn_idle,
    pn_mtrn_level
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also sizes the dispatch side, which this unit does not use.
  `include "pn_mdp_params.vh"
  `include "pn_mdp_hash.vh"
  // verilator lint_on UNUSEDPARAM

  // QUEUE ENTRY
  localparam integer VE_LOAD = 0;  // load index
  localparam integer VE_STORE = VE_LOAD + SSIT_W;  // store index
  localparam integer VE_SSID = VE_STORE + SSIT_W;  // new SSID of the load
  localparam integer VE_W = VE_SSID + SSID_W;

  localparam integer LEVEL_W = VQ_W + 1;
  localparam [LEVEL_W-1:0] LEVEL_FULL = VQ[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] LEVEL_ONE_LEFT = LEVEL_FULL - 1'b1;

  input wire clk;
  input wire rst_n;

  // VIOLATION PORT
  input wire pn_mvio_valid;
  output wire pn_mvio_ready;
  input wire [PC_W-1:0] pn_mvio_load_pc;
  input wire [PC_W-1:0] pn_mvio_store_pc;
  input wire pn_mcsr_enable;
  input wire pn_mtab_sweep_busy;

  // TRAINING COPY
  output wire pn_mtrn_rd_en;
  output wire [WORD_AW-1:0] pn_mtrn_rd_word;
  input wire [WORD_W-1:0] pn_mtab_rd_data;
  output wire pn_mtrn_wr_en;
  output wire [WORD_AW-1:0] pn_mtrn_wr_word;
  output wire [WORD_W-1:0] pn_mtrn_wr_data;
  output wire [WORD_W-1:0] pn_mtrn_wr_mask;
  output wire pn_mtrn_idle;
  output wire [VQ_W:0] pn_mtrn_level;

  genvar k;

  // ACCEPTANCE
  reg pn_mtrn_ready_q;
  reg [LEVEL_W-1:0] pn_mtrn_level_q;
  reg pn_mtrn_valid_s1;
  wire pn_mtrn_push_a = pn_mvio_valid & pn_mtrn_ready_q & pn_mcsr_enable;
  wire [VE_W-1:0] pn_mtrn_entry_a = {
    pn_mdp_new_ssid(pn_mvio_load_pc), pn_mdp_index(pn_mvio_store_pc), pn_mdp_index(pn_mvio_load_pc)
  };

  // START
  wire pn_mtrn_start_s0 =
      (pn_mtrn_level_q != {LEVEL_W{1'b0}}) & ~pn_mtrn_valid_s1 & ~pn_mtab_sweep_busy;

  // VIOLATION QUEUE
  // A shift register, so the head that addresses the read in s comes straight
  // from flops. A push lands at the first free entry after the pop.
  reg [VQ*VE_W-1:0] pn_mtrn_queue_q;
  wire [LEVEL_W-1:0] pn_mtrn_pop_count = {{(LEVEL_W - 1) {1'b0}}, pn_mtrn_start_s0};
  wire [LEVEL_W-1:0] pn_mtrn_push_count = {{(LEVEL_W - 1) {1'b0}}, pn_mtrn_push_a};
  wire [LEVEL_W-1:0] pn_mtrn_level_pop = pn_mtrn_level_q - pn_mtrn_pop_count;
  wire [LEVEL_W-1:0] pn_mtrn_level_d = pn_mtrn_level_pop + pn_mtrn_push_count;

  generate
    for (k = 0; k < VQ; k = k + 1) begin : g_queue
      localparam [LEVEL_W-1:0] POS = k;
      wire pn_mtrn_fill_a = pn_mtrn_push_a & (pn_mtrn_level_pop == POS);
      wire [VE_W-1:0] pn_mtrn_next_a;

      if (k == VQ - 1) begin : g_last
        assign pn_mtrn_next_a = pn_mtrn_queue_q[k*VE_W+:VE_W];
      end else begin : g_inner
        assign pn_mtrn_next_a = pn_mtrn_queue_q[(k+1)*VE_W+:VE_W];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pn_mtrn_queue_q[k*VE_W+:VE_W] <= {VE_W{1'b0}};
        end else if (pn_mtrn_fill_a) begin
          pn_mtrn_queue_q[k*VE_W+:VE_W] <= pn_mtrn_entry_a;
        end else if (pn_mtrn_start_s0) begin
          pn_mtrn_queue_q[k*VE_W+:VE_W] <= pn_mtrn_next_a;
        end
      end
    end
  endgenerate

  // The late valid only picks one of two compares formed from registers.
  wire pn_mtrn_room_none = pn_mtrn_level_pop != LEVEL_FULL;
  wire pn_mtrn_room_one = pn_mtrn_level_pop < LEVEL_ONE_LEFT;
  wire pn_mtrn_ready_d = pn_mtrn_push_a ? pn_mtrn_room_one : pn_mtrn_room_none;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mtrn_ready_q <= 1'b0;
      pn_mtrn_level_q <= {LEVEL_W{1'b0}};
    end else begin
      pn_mtrn_ready_q <= pn_mtrn_ready_d;
      pn_mtrn_level_q <= pn_mtrn_level_d;
    end
  end

  assign pn_mvio_ready = pn_mtrn_ready_q;
  assign pn_mtrn_level = pn_mtrn_level_q;

  // PIPELINE
  reg pn_mtrn_valid_s2;
  reg pn_mtrn_valid_s3;
  reg pn_mtrn_valid_s4;
  reg [SSIT_W-1:0] pn_mtrn_load_s1;
  reg [SSIT_W-1:0] pn_mtrn_store_s1;
  reg [SSID_W-1:0] pn_mtrn_ssid_s1;
  reg [SSIT_W-1:0] pn_mtrn_load_s2;
  reg [SSIT_W-1:0] pn_mtrn_store_s2;
  reg [SSID_W-1:0] pn_mtrn_ssid_s2;
  wire [VE_W-1:0] pn_mtrn_head_s0 = pn_mtrn_queue_q[0+:VE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mtrn_valid_s1 <= 1'b0;
      pn_mtrn_valid_s2 <= 1'b0;
      pn_mtrn_valid_s3 <= 1'b0;
      pn_mtrn_valid_s4 <= 1'b0;
      pn_mtrn_load_s1  <= {SSIT_W{1'b0}};
      pn_mtrn_store_s1 <= {SSIT_W{1'b0}};
    end else begin
      pn_mtrn_valid_s1 <= pn_mtrn_start_s0;
      pn_mtrn_valid_s2 <= pn_mtrn_valid_s1;
      pn_mtrn_valid_s3 <= pn_mtrn_valid_s2;
      pn_mtrn_valid_s4 <= pn_mtrn_valid_s3;
      if (pn_mtrn_start_s0) begin
        pn_mtrn_load_s1  <= pn_mtrn_head_s0[VE_LOAD+:SSIT_W];
        pn_mtrn_store_s1 <= pn_mtrn_head_s0[VE_STORE+:SSIT_W];
      end
    end
  end

  always @(posedge clk) begin
    if (pn_mtrn_start_s0) begin
      pn_mtrn_ssid_s1 <= pn_mtrn_head_s0[VE_SSID+:SSID_W];
    end
    if (pn_mtrn_valid_s1) begin
      pn_mtrn_load_s2  <= pn_mtrn_load_s1;
      pn_mtrn_store_s2 <= pn_mtrn_store_s1;
      pn_mtrn_ssid_s2  <= pn_mtrn_ssid_s1;
    end
  end

  assign pn_mtrn_idle = ~(pn_mtrn_start_s0 | pn_mtrn_valid_s1 | pn_mtrn_valid_s2 |
                          pn_mtrn_valid_s3 | pn_mtrn_valid_s4);

  // READS
  // L's word in s, S's word in s + 1. Both read addresses are reset flops.
  assign pn_mtrn_rd_en = pn_mtrn_start_s0 | pn_mtrn_valid_s1;
  assign pn_mtrn_rd_word = pn_mtrn_valid_s1 ? pn_mtrn_store_s1[SSIT_W-1:LANE_W] :
                           pn_mtrn_head_s0[VE_LOAD+LANE_W+:WORD_AW];

  // WRITE HISTORY
  // The write of this cycle comes from the output registers, and the write of
  // the previous cycle is kept beside it. A word read in cycle r arrives in
  // r + 1 and may be stale or unknown for writes made in r, r + 1 and r + 2,
  // so each word is replaced by the newest of these that hits it.
  reg pn_mtrn_wr_en_q;
  reg [WORD_AW-1:0] pn_mtrn_wr_word_q;
  reg [WORD_W-1:0] pn_mtrn_wr_data_q;
  reg [WORD_W-1:0] pn_mtrn_wr_mask_q;
  reg pn_mtrn_prev_en_q;
  reg [WORD_AW-1:0] pn_mtrn_prev_word_q;
  reg [WORD_W-1:0] pn_mtrn_prev_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mtrn_prev_en_q   <= 1'b0;
      pn_mtrn_prev_word_q <= {WORD_AW{1'b0}};
    end else begin
      pn_mtrn_prev_en_q <= pn_mtrn_wr_en_q;
      if (pn_mtrn_wr_en_q) begin
        pn_mtrn_prev_word_q <= pn_mtrn_wr_word_q;
      end
    end
  end

  always @(posedge clk) begin
    if (pn_mtrn_wr_en_q) begin
      pn_mtrn_prev_data_q <= pn_mtrn_wr_data_q;
    end
  end

  // L WORD
  wire [WORD_AW-1:0] pn_mtrn_load_word_s1 = pn_mtrn_load_s1[SSIT_W-1:LANE_W];
  wire pn_mtrn_load_now_s1 = pn_mtrn_wr_en_q & (pn_mtrn_wr_word_q == pn_mtrn_load_word_s1);
  wire pn_mtrn_load_prev_s1 = pn_mtrn_prev_en_q & (pn_mtrn_prev_word_q == pn_mtrn_load_word_s1);
  reg [WORD_W-1:0] pn_mtrn_load_data_s2;

  always @(posedge clk) begin
    if (pn_mtrn_valid_s1) begin
      pn_mtrn_load_data_s2 <= pn_mtrn_load_now_s1 ? pn_mtrn_wr_data_q :
                              pn_mtrn_load_prev_s1 ? pn_mtrn_prev_data_q : pn_mtab_rd_data;
    end
  end

  wire [WORD_AW-1:0] pn_mtrn_load_word_s2 = pn_mtrn_load_s2[SSIT_W-1:LANE_W];
  wire pn_mtrn_load_now_s2 = pn_mtrn_wr_en_q & (pn_mtrn_wr_word_q == pn_mtrn_load_word_s2);
  wire [WORD_W-1:0] pn_mtrn_load_line_s2 =
      pn_mtrn_load_now_s2 ? pn_mtrn_wr_data_q : pn_mtrn_load_data_s2;

  // S WORD
  wire [WORD_AW-1:0] pn_mtrn_store_word_s2 = pn_mtrn_store_s2[SSIT_W-1:LANE_W];
  wire pn_mtrn_store_now_s2 = pn_mtrn_wr_en_q & (pn_mtrn_wr_word_q == pn_mtrn_store_word_s2);
  wire pn_mtrn_store_prev_s2 = pn_mtrn_prev_en_q & (pn_mtrn_prev_word_q == pn_mtrn_store_word_s2);
  wire [WORD_W-1:0] pn_mtrn_store_line_s2 =
      pn_mtrn_store_now_s2 ? pn_mtrn_wr_data_q :
      pn_mtrn_store_prev_s2 ? pn_mtrn_prev_data_q : pn_mtab_rd_data;

  // MERGE
  wire [LANE_W-1:0] pn_mtrn_load_lane_s2 = pn_mtrn_load_s2[LANE_W-1:0];
  wire [LANE_W-1:0] pn_mtrn_store_lane_s2 = pn_mtrn_store_s2[LANE_W-1:0];
  wire [ENTRY_W-1:0] pn_mtrn_load_entry_s2 =
      pn_mtrn_load_line_s2[pn_mtrn_load_lane_s2*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] pn_mtrn_store_entry_s2 =
      pn_mtrn_store_line_s2[pn_mtrn_store_lane_s2*ENTRY_W+:ENTRY_W];
  wire pn_mtrn_load_set_s2 = pn_mtrn_load_entry_s2[ENTRY_W-1];
  wire pn_mtrn_store_set_s2 = pn_mtrn_store_entry_s2[ENTRY_W-1];
  wire [SSID_W-1:0] pn_mtrn_load_id_s2 = pn_mtrn_load_entry_s2[SSID_W-1:0];
  wire [SSID_W-1:0] pn_mtrn_store_id_s2 = pn_mtrn_store_entry_s2[SSID_W-1:0];
  wire pn_mtrn_same_index_s2 = pn_mtrn_load_s2 == pn_mtrn_store_s2;
  wire pn_mtrn_same_word_s2 = pn_mtrn_load_word_s2 == pn_mtrn_store_word_s2;

  // The entry with the larger SSID takes the smaller. An invalid entry always
  // changes, to the other entry or, when both are invalid, to the new SSID.
  wire pn_mtrn_load_change_s2 =
      ~pn_mtrn_load_set_s2 | (pn_mtrn_store_set_s2 & (pn_mtrn_load_id_s2 > pn_mtrn_store_id_s2));
  wire pn_mtrn_store_change_s2 = ~pn_mtrn_same_index_s2 & (~pn_mtrn_store_set_s2 |
      (pn_mtrn_load_set_s2 & (pn_mtrn_store_id_s2 > pn_mtrn_load_id_s2)));
  wire [ENTRY_W-1:0] pn_mtrn_load_new_s2 = {
    1'b1, pn_mtrn_store_set_s2 ? pn_mtrn_store_id_s2 : pn_mtrn_ssid_s2
  };
  wire [ENTRY_W-1:0] pn_mtrn_store_new_s2 = {
    1'b1, pn_mtrn_load_set_s2 ? pn_mtrn_load_id_s2 : pn_mtrn_ssid_s2
  };

  // NEW WORDS
  wire [WORD_W-1:0] pn_mtrn_store_lanes_s2;
  wire [WORD_W-1:0] pn_mtrn_load_mask_s2;
  wire [WORD_W-1:0] pn_mtrn_load_put_s2;
  wire [WORD_W-1:0] pn_mtrn_store_put_s2;

  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_lane
      localparam [LANE_W-1:0] LANE = k;
      wire pn_mtrn_load_hit_s2 = pn_mtrn_load_change_s2 & (pn_mtrn_load_lane_s2 == LANE);
      wire pn_mtrn_store_hit_s2 = pn_mtrn_store_change_s2 & (pn_mtrn_store_lane_s2 == LANE);
      wire pn_mtrn_both_hit_s2 = pn_mtrn_store_hit_s2 & pn_mtrn_same_word_s2;

      assign pn_mtrn_store_lanes_s2[k*ENTRY_W+:ENTRY_W] = {ENTRY_W{pn_mtrn_store_hit_s2}};
      assign pn_mtrn_load_mask_s2[k*ENTRY_W+:ENTRY_W] =
          {ENTRY_W{pn_mtrn_load_hit_s2 | pn_mtrn_both_hit_s2}};
      assign pn_mtrn_load_put_s2[k*ENTRY_W+:ENTRY_W] =
          pn_mtrn_both_hit_s2 ? pn_mtrn_store_new_s2 :
          pn_mtrn_load_hit_s2 ? pn_mtrn_load_new_s2 :
          pn_mtrn_load_line_s2[k*ENTRY_W+:ENTRY_W];
      assign pn_mtrn_store_put_s2[k*ENTRY_W+:ENTRY_W] =
          pn_mtrn_store_hit_s2 ? pn_mtrn_store_new_s2 :
          pn_mtrn_store_line_s2[k*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  // WRITE PLAN
  // The first write takes the load's word when the load changes, else the
  // store's. The store's word is held for s + 4 when both change apart.
  wire pn_mtrn_any_change_s2 = pn_mtrn_load_change_s2 | pn_mtrn_store_change_s2;
  wire pn_mtrn_second_s2 = pn_mtrn_load_change_s2 & pn_mtrn_store_change_s2 & ~pn_mtrn_same_word_s2;
  wire [WORD_AW-1:0] pn_mtrn_first_word_s2 =
      pn_mtrn_load_change_s2 ? pn_mtrn_load_word_s2 : pn_mtrn_store_word_s2;
  wire [WORD_W-1:0] pn_mtrn_first_data_s2 =
      pn_mtrn_load_change_s2 ? pn_mtrn_load_put_s2 : pn_mtrn_store_put_s2;
  wire [WORD_W-1:0] pn_mtrn_first_mask_s2 =
      pn_mtrn_load_change_s2 ? pn_mtrn_load_mask_s2 : pn_mtrn_store_lanes_s2;

  reg pn_mtrn_second_s3;
  reg [WORD_AW-1:0] pn_mtrn_second_word_s3;
  reg [WORD_W-1:0] pn_mtrn_second_data_s3;
  reg [WORD_W-1:0] pn_mtrn_second_mask_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mtrn_second_s3 <= 1'b0;
    end else begin
      pn_mtrn_second_s3 <= pn_mtrn_valid_s2 & pn_mtrn_second_s2;
    end
  end

  always @(posedge clk) begin
    if (pn_mtrn_valid_s2) begin
      pn_mtrn_second_word_s3 <= pn_mtrn_store_word_s2;
      pn_mtrn_second_data_s3 <= pn_mtrn_store_put_s2;
      pn_mtrn_second_mask_s3 <= pn_mtrn_store_lanes_s2;
    end
  end

  // WRITES
  // The stages s + 2 and s + 3 never hold a violation together, so the output
  // registers load the first write of one or the second write of the other.
  wire pn_mtrn_first_s2 = pn_mtrn_valid_s2 & pn_mtrn_any_change_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mtrn_wr_en_q   <= 1'b0;
      pn_mtrn_wr_word_q <= {WORD_AW{1'b0}};
      pn_mtrn_wr_data_q <= {WORD_W{1'b0}};
      pn_mtrn_wr_mask_q <= {WORD_W{1'b0}};
    end else begin
      pn_mtrn_wr_en_q <= pn_mtrn_first_s2 | pn_mtrn_second_s3;
      if (pn_mtrn_first_s2) begin
        pn_mtrn_wr_word_q <= pn_mtrn_first_word_s2;
        pn_mtrn_wr_data_q <= pn_mtrn_first_data_s2;
        pn_mtrn_wr_mask_q <= pn_mtrn_first_mask_s2;
      end else if (pn_mtrn_second_s3) begin
        pn_mtrn_wr_word_q <= pn_mtrn_second_word_s3;
        pn_mtrn_wr_data_q <= pn_mtrn_second_data_s3;
        pn_mtrn_wr_mask_q <= pn_mtrn_second_mask_s3;
      end
    end
  end

  assign pn_mtrn_wr_en   = pn_mtrn_wr_en_q;
  assign pn_mtrn_wr_word = pn_mtrn_wr_word_q;
  assign pn_mtrn_wr_data = pn_mtrn_wr_data_q;
  assign pn_mtrn_wr_mask = pn_mtrn_wr_mask_q;

endmodule
