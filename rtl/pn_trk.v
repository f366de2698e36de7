// Branch ring with tags, per-entry state and the checkpoint RAMs.

module pn_trk #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4
) (
    clk,
    rst_n,
    pn_req_fire_p0,
    pn_req_valid_p1,
    pn_req_row_p1,
    pn_rcv_kill_p1,
    pn_sum_live_p1,
    pn_sum_dir_p1,
    pn_sum_y_p1,
    pn_sum_alt_p1,
    pn_sum_sel_p1,
    pn_wgt_w_p1,
    pn_trn_cmt_fire_t0,
    pn_rcv_redirect,
    pn_rcv_redirect_tag,
    pn_rcv_redirect_keep,
    pn_rcv_flush,
    pn_trk_tag_p1,
    pn_trk_room_q,
    pn_trk_live_q,
    pn_trk_head_q,
    pn_trk_occ_q,
    pn_trk_dir_q,
    pn_trk_ckpt_p1,
    pn_trk_cmt_row_t1,
    pn_trk_cmt_y_t1,
    pn_trk_cmt_dir_t1,
    pn_trk_cmt_pwgt_t1
);

  // Only some of the shared sizes are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire pn_req_fire_p0;
  input wire pn_req_valid_p1;
  input wire [SLOTS*LOG2N-1:0] pn_req_row_p1;
  input wire pn_rcv_kill_p1;
  input wire [SLOTS-1:0] pn_sum_live_p1;
  input wire [SLOTS-1:0] pn_sum_dir_p1;
  input wire [SLOTS*SUM_W-1:0] pn_sum_y_p1;
  input wire [SLOTS*CKPT_W-1:0] pn_sum_alt_p1;
  input wire [SLOTS*CKPT_W-1:0] pn_sum_sel_p1;
  // The bias weights of bank 0 are not kept.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLOTS*ROWW_W-1:0] pn_wgt_w_p1;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLOTS-1:0] pn_trn_cmt_fire_t0;
  input wire pn_rcv_redirect;
  input wire [TAG_W-1:0] pn_rcv_redirect_tag;
  input wire pn_rcv_redirect_keep;
  input wire pn_rcv_flush;
  output wire [SLOTS*TAG_W-1:0] pn_trk_tag_p1;
  output reg pn_trk_room_q;
  output reg [SLOTS-1:0] pn_trk_live_q;  // at least one, at least two tags live
  output reg [PTR_W-1:0] pn_trk_head_q;
  output reg [PTR_W-1:0] pn_trk_occ_q;
  output reg [RING-1:0] pn_trk_dir_q;
  output wire [CKPT_W-1:0] pn_trk_ckpt_p1;
  output reg [SLOTS*LOG2N-1:0] pn_trk_cmt_row_t1;
  output reg [SLOTS*SUM_W-1:0] pn_trk_cmt_y_t1;
  output reg [SLOTS-1:0] pn_trk_cmt_dir_t1;
  output wire [SLOTS*PWGT_W-1:0] pn_trk_cmt_pwgt_t1;

  localparam integer INDEX_W = RING_W - 1;  // entry index inside a parity bank
  localparam integer ROOM_IDLE = RING - 2;
  localparam integer ROOM_FIRE = RING - 4;

  reg [PTR_W-1:0] pn_trk_tail_q;
  reg [LOG2N-1:0] pn_trk_row_q[0:RING-1];
  reg [SUM_W-1:0] pn_trk_y_q[0:RING-1];
  reg [RING-1:0] pn_trk_flipped_q;  // misprediction of the entry has won

  // ALLOCATION
  wire [SLOTS-1:0] pn_trk_alloc_p1 = pn_sum_live_p1 & {SLOTS{pn_req_valid_p1 & ~pn_rcv_kill_p1}};
  wire [TAG_W-1:0] pn_trk_tag0_p1 = pn_trk_tail_q[TAG_W-1:0];
  wire [TAG_W-1:0] pn_trk_tag1_p1 = pn_trk_tag0_p1 + 1'b1;
  wire [PTR_W-1:0] pn_trk_alloc_count_p1 = {{(PTR_W - 1) {1'b0}}, pn_trk_alloc_p1[0]} +
      {{(PTR_W - 1) {1'b0}}, pn_trk_alloc_p1[1]};

  assign pn_trk_tag_p1 = {pn_trk_tag1_p1, pn_trk_tag0_p1};

  // Slot to bank steering
  wire [SLOTS-1:0] pn_trk_bank_we_p1;
  wire [SLOTS*INDEX_W-1:0] pn_trk_bank_index_p1;
  wire [SLOTS*LOG2N-1:0] pn_trk_bank_row_p1;
  wire [SLOTS*SUM_W-1:0] pn_trk_bank_y_p1;
  wire [SLOTS-1:0] pn_trk_bank_dir_p1;

  genvar bank;
  generate
    for (bank = 0; bank < SLOTS; bank = bank + 1) begin : g_bank_p1
      localparam [0:0] PARITY = bank;
      wire pn_trk_slot0_p1 = (pn_trk_tag0_p1[0] == PARITY);

      assign pn_trk_bank_we_p1[bank] = pn_trk_slot0_p1 ? pn_trk_alloc_p1[0] : pn_trk_alloc_p1[1];
      assign pn_trk_bank_index_p1[bank*INDEX_W+:INDEX_W] = pn_trk_slot0_p1 ?
          pn_trk_tag0_p1[TAG_W-1:1] : pn_trk_tag1_p1[TAG_W-1:1];
      assign pn_trk_bank_row_p1[bank*LOG2N+:LOG2N] = pn_trk_slot0_p1 ? pn_req_row_p1[0+:LOG2N] :
          pn_req_row_p1[LOG2N+:LOG2N];
      assign pn_trk_bank_y_p1[bank*SUM_W+:SUM_W] = pn_trk_slot0_p1 ? pn_sum_y_p1[0+:SUM_W] :
          pn_sum_y_p1[SUM_W+:SUM_W];
      assign pn_trk_bank_dir_p1[bank] = pn_trk_slot0_p1 ? pn_sum_dir_p1[0] : pn_sum_dir_p1[1];
    end
  endgenerate

  // ENTRY FLOPS
  genvar entry;
  generate
    for (entry = 0; entry < RING; entry = entry + 1) begin : g_entry
      localparam integer BANK = entry % SLOTS;
      localparam integer INDEX = entry / SLOTS;
      localparam integer TAG = entry;
      wire pn_trk_write_p1 = pn_trk_bank_we_p1[BANK] &&
          (pn_trk_bank_index_p1[BANK*INDEX_W+:INDEX_W] == INDEX[INDEX_W-1:0]);
      wire pn_trk_flip_p0 = pn_rcv_redirect && !pn_rcv_redirect_keep &&
          (pn_rcv_redirect_tag == TAG[TAG_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pn_trk_dir_q[entry] <= 1'b0;
        end else if (pn_trk_write_p1) begin
          pn_trk_dir_q[entry] <= pn_trk_bank_dir_p1[BANK];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pn_trk_flipped_q[entry] <= 1'b0;
        end else if (pn_trk_write_p1) begin
          pn_trk_flipped_q[entry] <= 1'b0;
        end else if (pn_trk_flip_p0) begin
          pn_trk_flipped_q[entry] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (pn_trk_write_p1) begin
          pn_trk_row_q[entry] <= pn_trk_bank_row_p1[BANK*LOG2N+:LOG2N];
          pn_trk_y_q[entry]   <= pn_trk_bank_y_p1[BANK*SUM_W+:SUM_W];
        end
      end
    end
  endgenerate

  // POINTERS
  wire [PTR_W-1:0] pn_trk_commit_count_t0 = {{(PTR_W - 1) {1'b0}}, pn_trn_cmt_fire_t0[0]} +
      {{(PTR_W - 1) {1'b0}}, pn_trn_cmt_fire_t0[1]};
  wire [PTR_W-1:0] pn_trk_head_d = pn_trk_head_q + pn_trk_commit_count_t0;
  wire [TAG_W-1:0] pn_trk_winner_age_p0 = pn_rcv_redirect_tag - pn_trk_head_q[TAG_W-1:0];
  wire [PTR_W-1:0] pn_trk_winner_span_p0 = {1'b0, pn_trk_winner_age_p0} + 1'b1;
  reg [PTR_W-1:0] pn_trk_tail_d;
  reg [PTR_W-1:0] pn_trk_occ_d;

  always @(*) begin
    if (pn_rcv_flush) begin
      pn_trk_tail_d = pn_trk_head_d;
      pn_trk_occ_d  = {PTR_W{1'b0}};
    end else if (pn_rcv_redirect) begin
      pn_trk_tail_d = pn_trk_head_q + pn_trk_winner_span_p0;
      pn_trk_occ_d  = pn_trk_winner_span_p0 - pn_trk_commit_count_t0;
    end else begin
      pn_trk_tail_d = pn_trk_tail_q + pn_trk_alloc_count_p1;
      pn_trk_occ_d  = pn_trk_occ_q + pn_trk_alloc_count_p1 - pn_trk_commit_count_t0;
    end
  end

  // The room flag leaves two entries for the next block beyond those
  // allocated, and two more for a block accepted in this cycle.
  wire pn_trk_room_d = pn_trk_occ_d <=
      (pn_req_fire_p0 ? ROOM_FIRE[PTR_W-1:0] : ROOM_IDLE[PTR_W-1:0]);

  // A commit slot fires only on a live tag, so a commit held across a reset
  // cannot retire from an empty ring.
  wire [SLOTS-1:0] pn_trk_live_d = {
    pn_trk_occ_d > {{(PTR_W - 1) {1'b0}}, 1'b1}, pn_trk_occ_d != {PTR_W{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_trk_head_q <= {PTR_W{1'b0}};
      pn_trk_tail_q <= {PTR_W{1'b0}};
      pn_trk_occ_q  <= {PTR_W{1'b0}};
      pn_trk_room_q <= 1'b0;
      pn_trk_live_q <= {SLOTS{1'b0}};
    end else begin
      pn_trk_head_q <= pn_trk_head_d;
      pn_trk_tail_q <= pn_trk_tail_d;
      pn_trk_occ_q  <= pn_trk_occ_d;
      pn_trk_room_q <= pn_trk_room_d;
      pn_trk_live_q <= pn_trk_live_d;
    end
  end

  // P2 WRITE DATA
  reg [SLOTS-1:0] pn_trk_wr_valid_p2;
  reg [TAG_W-1:0] pn_trk_wr_tag_p2;
  reg [SLOTS*CKPT_W-1:0] pn_trk_alt_p2;
  reg [SLOTS*CKPT_W-1:0] pn_trk_sel_p2;
  reg [SLOTS*PWGT_W-1:0] pn_trk_pwgt_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_trk_wr_valid_p2 <= {SLOTS{1'b0}};
      pn_trk_wr_tag_p2   <= {TAG_W{1'b0}};
    end else begin
      pn_trk_wr_valid_p2 <= pn_trk_alloc_p1;
      pn_trk_wr_tag_p2   <= pn_trk_tag0_p1;
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot_p2
      always @(posedge clk) begin
        if (pn_trk_alloc_p1[slot]) begin
          pn_trk_alt_p2[slot*CKPT_W+:CKPT_W]  <= pn_sum_alt_p1[slot*CKPT_W+:CKPT_W];
          pn_trk_sel_p2[slot*CKPT_W+:CKPT_W]  <= pn_sum_sel_p1[slot*CKPT_W+:CKPT_W];
          pn_trk_pwgt_p2[slot*PWGT_W+:PWGT_W] <= pn_wgt_w_p1[slot*ROWW_W+WGT_W+:PWGT_W];
        end
      end
    end
  endgenerate

  // Bank entry of each slot
  wire [INDEX_W-1:0] pn_trk_wr_index0_p2 = pn_trk_wr_tag_p2[TAG_W-1:1];
  wire [INDEX_W-1:0] pn_trk_wr_index1_p2 = pn_trk_wr_index0_p2 +
      {{(INDEX_W - 1) {1'b0}}, pn_trk_wr_tag_p2[0]};

  // COMMIT READ
  wire [TAG_W-1:0] pn_trk_head_tag0_t0 = pn_trk_head_q[TAG_W-1:0];
  wire [TAG_W-1:0] pn_trk_head_tag1_t0 = pn_trk_head_tag0_t0 + 1'b1;
  reg pn_trk_cmt_swap_t1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_trk_cmt_swap_t1 <= 1'b0;
      pn_trk_cmt_row_t1  <= {SLOTS * LOG2N{1'b0}};
      pn_trk_cmt_y_t1    <= {SLOTS * SUM_W{1'b0}};
      pn_trk_cmt_dir_t1  <= {SLOTS{1'b0}};
    end else if (pn_trn_cmt_fire_t0[0]) begin
      pn_trk_cmt_swap_t1 <= pn_trk_head_tag0_t0[0];
      pn_trk_cmt_row_t1  <= {pn_trk_row_q[pn_trk_head_tag1_t0], pn_trk_row_q[pn_trk_head_tag0_t0]};
      pn_trk_cmt_y_t1    <= {pn_trk_y_q[pn_trk_head_tag1_t0], pn_trk_y_q[pn_trk_head_tag0_t0]};
      pn_trk_cmt_dir_t1  <= {pn_trk_dir_q[pn_trk_head_tag1_t0], pn_trk_dir_q[pn_trk_head_tag0_t0]};
    end
  end

  // RECOVERY READ
  // A squash-after reads both RAMs and its flag only steers the registered
  // picks, which keeps the flag lookup off the path to the read enables.
  wire [INDEX_W-1:0] pn_trk_ckpt_index_p0 = pn_rcv_redirect_tag[TAG_W-1:1];
  wire [SLOTS-1:0] pn_trk_ckpt_bank_p0 = {pn_rcv_redirect_tag[0], ~pn_rcv_redirect_tag[0]};
  wire [SLOTS-1:0] pn_trk_alt_read_p0 = pn_trk_ckpt_bank_p0 & {SLOTS{pn_rcv_redirect}};
  wire [SLOTS-1:0] pn_trk_sel_read_p0 = pn_trk_ckpt_bank_p0 &
      {SLOTS{pn_rcv_redirect & pn_rcv_redirect_keep}};
  wire pn_trk_keep_sel_p0 = pn_rcv_redirect_keep & ~pn_trk_flipped_q[pn_rcv_redirect_tag];
  reg [SLOTS-1:0] pn_trk_alt_pick_p1;
  reg [SLOTS-1:0] pn_trk_sel_pick_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_trk_alt_pick_p1 <= {SLOTS{1'b0}};
      pn_trk_sel_pick_p1 <= {SLOTS{1'b0}};
    end else begin
      pn_trk_alt_pick_p1 <= pn_trk_alt_read_p0 & {SLOTS{~pn_trk_keep_sel_p0}};
      pn_trk_sel_pick_p1 <= pn_trk_sel_read_p0 & {SLOTS{pn_trk_keep_sel_p0}};
    end
  end

  // RING RAMS
  wire [SLOTS*CKPT_W-1:0] pn_trk_alt_data_p1;
  wire [SLOTS*CKPT_W-1:0] pn_trk_sel_data_p1;
  wire [SLOTS*PWGT_W-1:0] pn_trk_pwgt_data_t1;

  generate
    for (bank = 0; bank < SLOTS; bank = bank + 1) begin : g_bank_ram
      localparam [0:0] PARITY = bank;

      // Write port
      wire pn_trk_wr_slot0_p2 = (pn_trk_wr_tag_p2[0] == PARITY);
      wire pn_trk_wr_en_p2 = pn_trk_wr_slot0_p2 ? pn_trk_wr_valid_p2[0] : pn_trk_wr_valid_p2[1];
      wire [INDEX_W-1:0] pn_trk_wr_index_p2 = pn_trk_wr_slot0_p2 ? pn_trk_wr_index0_p2 :
          pn_trk_wr_index1_p2;
      wire [CKPT_W-1:0] pn_trk_wr_alt_p2 = pn_trk_wr_slot0_p2 ? pn_trk_alt_p2[0+:CKPT_W] :
          pn_trk_alt_p2[CKPT_W+:CKPT_W];
      wire [CKPT_W-1:0] pn_trk_wr_sel_p2 = pn_trk_wr_slot0_p2 ? pn_trk_sel_p2[0+:CKPT_W] :
          pn_trk_sel_p2[CKPT_W+:CKPT_W];
      wire [PWGT_W-1:0] pn_trk_wr_pwgt_p2 = pn_trk_wr_slot0_p2 ? pn_trk_pwgt_p2[0+:PWGT_W] :
          pn_trk_pwgt_p2[PWGT_W+:PWGT_W];

      // Commit read port
      wire pn_trk_cmt_slot0_t0 = (pn_trk_head_tag0_t0[0] == PARITY);
      wire pn_trk_cmt_read_t0 = pn_trk_cmt_slot0_t0 ? pn_trn_cmt_fire_t0[0] : pn_trn_cmt_fire_t0[1];
      wire [INDEX_W-1:0] pn_trk_cmt_index_t0 = pn_trk_cmt_slot0_t0 ?
          pn_trk_head_tag0_t0[TAG_W-1:1] : pn_trk_head_tag1_t0[TAG_W-1:1];

      pn_ram_1r1w #(
          .DATA_W(CKPT_W),
          .ADDR_W(INDEX_W)
      ) u_alt (
          .clk           (clk),
          .pn_ram_rd_en  (pn_trk_alt_read_p0[bank]),
          .pn_ram_rd_addr(pn_trk_ckpt_index_p0),
          .pn_ram_rd_data(pn_trk_alt_data_p1[bank*CKPT_W+:CKPT_W]),
          .pn_ram_wr_en  (pn_trk_wr_en_p2),
          .pn_ram_wr_addr(pn_trk_wr_index_p2),
          .pn_ram_wr_data(pn_trk_wr_alt_p2),
          .pn_ram_wr_mask({CKPT_W{1'b1}})
      );

      pn_ram_1r1w #(
          .DATA_W(CKPT_W),
          .ADDR_W(INDEX_W)
      ) u_sel (
          .clk           (clk),
          .pn_ram_rd_en  (pn_trk_sel_read_p0[bank]),
          .pn_ram_rd_addr(pn_trk_ckpt_index_p0),
          .pn_ram_rd_data(pn_trk_sel_data_p1[bank*CKPT_W+:CKPT_W]),
          .pn_ram_wr_en  (pn_trk_wr_en_p2),
          .pn_ram_wr_addr(pn_trk_wr_index_p2),
          .pn_ram_wr_data(pn_trk_wr_sel_p2),
          .pn_ram_wr_mask({CKPT_W{1'b1}})
      );

      pn_ram_1r1w #(
          .DATA_W(PWGT_W),
          .ADDR_W(INDEX_W)
      ) u_pwgt (
          .clk           (clk),
          .pn_ram_rd_en  (pn_trk_cmt_read_t0),
          .pn_ram_rd_addr(pn_trk_cmt_index_t0),
          .pn_ram_rd_data(pn_trk_pwgt_data_t1[bank*PWGT_W+:PWGT_W]),
          .pn_ram_wr_en  (pn_trk_wr_en_p2),
          .pn_ram_wr_addr(pn_trk_wr_index_p2),
          .pn_ram_wr_data(pn_trk_wr_pwgt_p2),
          .pn_ram_wr_mask({PWGT_W{1'b1}})
      );
    end
  endgenerate

  // RESTORE DATA
  // The picks are one-hot registers and the select is one AND-OR level,
  // because this data feeds the P1 adders.
  assign pn_trk_ckpt_p1 = ({CKPT_W{pn_trk_alt_pick_p1[0]}} & pn_trk_alt_data_p1[0+:CKPT_W]) |
      ({CKPT_W{pn_trk_alt_pick_p1[1]}} & pn_trk_alt_data_p1[CKPT_W+:CKPT_W]) |
      ({CKPT_W{pn_trk_sel_pick_p1[0]}} & pn_trk_sel_data_p1[0+:CKPT_W]) |
      ({CKPT_W{pn_trk_sel_pick_p1[1]}} & pn_trk_sel_data_p1[CKPT_W+:CKPT_W]);

  // Commit data in slot order
  assign pn_trk_cmt_pwgt_t1 = pn_trk_cmt_swap_t1 ?
      {pn_trk_pwgt_data_t1[0+:PWGT_W], pn_trk_pwgt_data_t1[PWGT_W+:PWGT_W]} : pn_trk_pwgt_data_t1;

endmodule
