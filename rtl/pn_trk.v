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
    pn_trk_head_q,
    pn_trk_occ_q,
    pn_trk_dir_q,
    pn_trk_ckpt_p1,
    pn_trk_cmt_row_t1,
    pn_trk_cmt_y_t1,
    pn_trk_cmt_dir_t1,
    pn_trk_cmt_pwgt_t1
);

  // Shared sizes, most of them unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire pn_req_fire_p0;
  input wire pn_req_valid_p1;
  input wire [2*LOG2N-1:0] pn_req_row_p1;
  input wire pn_rcv_kill_p1;
  input wire [1:0] pn_sum_live_p1;
  input wire [1:0] pn_sum_dir_p1;
  input wire [2*SUM_W-1:0] pn_sum_y_p1;
  input wire [2*CKPT_W-1:0] pn_sum_alt_p1;
  input wire [2*CKPT_W-1:0] pn_sum_sel_p1;
  // The bias weights of bank 0 are not kept.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2*ROWW_W-1:0] pn_wgt_w_p1;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] pn_trn_cmt_fire_t0;
  input wire pn_rcv_redirect;
  input wire [TAG_W-1:0] pn_rcv_redirect_tag;
  input wire pn_rcv_redirect_keep;
  input wire pn_rcv_flush;
  output wire [2*TAG_W-1:0] pn_trk_tag_p1;
  output reg pn_trk_room_q;
  output reg [PTR_W-1:0] pn_trk_head_q;
  output reg [PTR_W-1:0] pn_trk_occ_q;
  output reg [RING-1:0] pn_trk_dir_q;
  output wire [CKPT_W-1:0] pn_trk_ckpt_p1;
  output reg [2*LOG2N-1:0] pn_trk_cmt_row_t1;
  output reg [2*SUM_W-1:0] pn_trk_cmt_y_t1;
  output reg [1:0] pn_trk_cmt_dir_t1;
  output wire [2*PWGT_W-1:0] pn_trk_cmt_pwgt_t1;

  localparam integer INDEX_W = RING_W - 1;  // entry index inside a parity bank
  localparam integer ROOM_IDLE = RING - 2;
  localparam integer ROOM_FIRE = RING - 4;

  reg [PTR_W-1:0] pn_trk_tail_q;
  reg [LOG2N-1:0] pn_trk_row_q[0:RING-1];
  reg [SUM_W-1:0] pn_trk_y_q[0:RING-1];
  reg [RING-1:0] pn_trk_flipped_q;  // misprediction of the entry has won

  // ALLOCATION
  wire [1:0] alloc_p1 = pn_sum_live_p1 & {2{pn_req_valid_p1 & ~pn_rcv_kill_p1}};
  wire [TAG_W-1:0] tag0_p1 = pn_trk_tail_q[TAG_W-1:0];
  wire [TAG_W-1:0] tag1_p1 = tag0_p1 + 1'b1;
  wire [PTR_W-1:0] alloc_count_p1 = {{(PTR_W - 1) {1'b0}}, alloc_p1[0]} +
      {{(PTR_W - 1) {1'b0}}, alloc_p1[1]};

  assign pn_trk_tag_p1 = {tag1_p1, tag0_p1};

  // Slot 0 lands in the bank of the tail, slot 1 in the other one.
  wire [1:0] bank_we_p1;
  wire [2*INDEX_W-1:0] bank_index_p1;
  wire [2*LOG2N-1:0] bank_row_p1;
  wire [2*SUM_W-1:0] bank_y_p1;
  wire [1:0] bank_dir_p1;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank_p1
      localparam [0:0] PARITY = bank;
      wire slot0 = (tag0_p1[0] == PARITY);

      assign bank_we_p1[bank] = slot0 ? alloc_p1[0] : alloc_p1[1];
      assign bank_index_p1[bank*INDEX_W+:INDEX_W] = slot0 ? tag0_p1[TAG_W-1:1] : tag1_p1[TAG_W-1:1];
      assign bank_row_p1[bank*LOG2N+:LOG2N] = slot0 ? pn_req_row_p1[0+:LOG2N] :
          pn_req_row_p1[LOG2N+:LOG2N];
      assign bank_y_p1[bank*SUM_W+:SUM_W] = slot0 ? pn_sum_y_p1[0+:SUM_W] : pn_sum_y_p1[SUM_W+:SUM_W];
      assign bank_dir_p1[bank] = slot0 ? pn_sum_dir_p1[0] : pn_sum_dir_p1[1];
    end
  endgenerate

  // ENTRY FLOPS
  genvar entry;
  generate
    for (entry = 0; entry < RING; entry = entry + 1) begin : g_entry
      localparam integer BANK = entry % 2;
      localparam integer INDEX = entry / 2;
      localparam integer TAG = entry;
      wire write = bank_we_p1[BANK] && (bank_index_p1[BANK*INDEX_W+:INDEX_W] == INDEX[INDEX_W-1:0]);
      wire flip = pn_rcv_redirect && !pn_rcv_redirect_keep &&
          (pn_rcv_redirect_tag == TAG[TAG_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pn_trk_dir_q[entry] <= 1'b0;
        end else if (write) begin
          pn_trk_dir_q[entry] <= bank_dir_p1[BANK];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pn_trk_flipped_q[entry] <= 1'b0;
        end else if (write) begin
          pn_trk_flipped_q[entry] <= 1'b0;
        end else if (flip) begin
          pn_trk_flipped_q[entry] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (write) begin
          pn_trk_row_q[entry] <= bank_row_p1[BANK*LOG2N+:LOG2N];
          pn_trk_y_q[entry]   <= bank_y_p1[BANK*SUM_W+:SUM_W];
        end
      end
    end
  endgenerate

  // POINTERS
  wire [PTR_W-1:0] commit_count_t0 = {{(PTR_W - 1) {1'b0}}, pn_trn_cmt_fire_t0[0]} +
      {{(PTR_W - 1) {1'b0}}, pn_trn_cmt_fire_t0[1]};
  wire [PTR_W-1:0] head_next = pn_trk_head_q + commit_count_t0;
  wire [TAG_W-1:0] winner_age = pn_rcv_redirect_tag - pn_trk_head_q[TAG_W-1:0];
  wire [PTR_W-1:0] winner_span = {1'b0, winner_age} + 1'b1;
  reg [PTR_W-1:0] tail_next;
  reg [PTR_W-1:0] occ_next;

  always @(*) begin
    if (pn_rcv_flush) begin
      tail_next = head_next;
      occ_next  = {PTR_W{1'b0}};
    end else if (pn_rcv_redirect) begin
      tail_next = pn_trk_head_q + winner_span;
      occ_next  = winner_span - commit_count_t0;
    end else begin
      tail_next = pn_trk_tail_q + alloc_count_p1;
      occ_next  = pn_trk_occ_q + alloc_count_p1 - commit_count_t0;
    end
  end

  // Room for two more branches beyond those allocated and the block accepted now.
  wire room_next = occ_next <= (pn_req_fire_p0 ? ROOM_FIRE[PTR_W-1:0] : ROOM_IDLE[PTR_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_trk_head_q <= {PTR_W{1'b0}};
      pn_trk_tail_q <= {PTR_W{1'b0}};
      pn_trk_occ_q  <= {PTR_W{1'b0}};
      pn_trk_room_q <= 1'b0;
    end else begin
      pn_trk_head_q <= head_next;
      pn_trk_tail_q <= tail_next;
      pn_trk_occ_q  <= occ_next;
      pn_trk_room_q <= room_next;
    end
  end

  // P2 WRITE DATA
  reg [1:0] pn_trk_wr_valid_p2;
  reg [TAG_W-1:0] pn_trk_wr_tag_p2;
  reg [2*CKPT_W-1:0] pn_trk_alt_p2;
  reg [2*CKPT_W-1:0] pn_trk_sel_p2;
  reg [2*PWGT_W-1:0] pn_trk_pwgt_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_trk_wr_valid_p2 <= 2'b00;
      pn_trk_wr_tag_p2   <= {TAG_W{1'b0}};
    end else begin
      pn_trk_wr_valid_p2 <= alloc_p1;
      pn_trk_wr_tag_p2   <= tag0_p1;
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot_p2
      always @(posedge clk) begin
        if (alloc_p1[slot]) begin
          pn_trk_alt_p2[slot*CKPT_W+:CKPT_W]  <= pn_sum_alt_p1[slot*CKPT_W+:CKPT_W];
          pn_trk_sel_p2[slot*CKPT_W+:CKPT_W]  <= pn_sum_sel_p1[slot*CKPT_W+:CKPT_W];
          pn_trk_pwgt_p2[slot*PWGT_W+:PWGT_W] <= pn_wgt_w_p1[slot*ROWW_W+WGT_W+:PWGT_W];
        end
      end
    end
  endgenerate

  wire [INDEX_W-1:0] wr_index0_p2 = pn_trk_wr_tag_p2[TAG_W-1:1];
  wire [INDEX_W-1:0] wr_index1_p2 = wr_index0_p2 + {{(INDEX_W - 1) {1'b0}}, pn_trk_wr_tag_p2[0]};

  // COMMIT READ
  wire [TAG_W-1:0] head_tag0 = pn_trk_head_q[TAG_W-1:0];
  wire [TAG_W-1:0] head_tag1 = head_tag0 + 1'b1;
  reg pn_trk_cmt_swap_t1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_trk_cmt_swap_t1 <= 1'b0;
      pn_trk_cmt_row_t1  <= {2 * LOG2N{1'b0}};
      pn_trk_cmt_y_t1    <= {2 * SUM_W{1'b0}};
      pn_trk_cmt_dir_t1  <= 2'b00;
    end else if (pn_trn_cmt_fire_t0[0]) begin
      pn_trk_cmt_swap_t1 <= head_tag0[0];
      pn_trk_cmt_row_t1  <= {pn_trk_row_q[head_tag1], pn_trk_row_q[head_tag0]};
      pn_trk_cmt_y_t1    <= {pn_trk_y_q[head_tag1], pn_trk_y_q[head_tag0]};
      pn_trk_cmt_dir_t1  <= {pn_trk_dir_q[head_tag1], pn_trk_dir_q[head_tag0]};
    end
  end

  // RECOVERY READ
  // A squash-after reads both RAMs and its flag only steers the registered
  // picks, so the flag lookup stays off the path to the read enables.
  wire [INDEX_W-1:0] ckpt_index = pn_rcv_redirect_tag[TAG_W-1:1];
  wire [1:0] ckpt_bank = {pn_rcv_redirect_tag[0], ~pn_rcv_redirect_tag[0]};
  wire [1:0] alt_read = ckpt_bank & {2{pn_rcv_redirect}};
  wire [1:0] sel_read = ckpt_bank & {2{pn_rcv_redirect & pn_rcv_redirect_keep}};
  wire keep_sel = pn_rcv_redirect_keep & ~pn_trk_flipped_q[pn_rcv_redirect_tag];
  reg [1:0] pn_trk_alt_pick_p1;
  reg [1:0] pn_trk_sel_pick_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_trk_alt_pick_p1 <= 2'b00;
      pn_trk_sel_pick_p1 <= 2'b00;
    end else begin
      pn_trk_alt_pick_p1 <= alt_read & {2{~keep_sel}};
      pn_trk_sel_pick_p1 <= sel_read & {2{keep_sel}};
    end
  end

  // RING RAMS
  wire [2*CKPT_W-1:0] alt_data_p1;
  wire [2*CKPT_W-1:0] sel_data_p1;
  wire [2*PWGT_W-1:0] pwgt_data_t1;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank_ram
      localparam [0:0] PARITY = bank;
      wire wr_slot0 = (pn_trk_wr_tag_p2[0] == PARITY);
      wire wr_en = wr_slot0 ? pn_trk_wr_valid_p2[0] : pn_trk_wr_valid_p2[1];
      wire [INDEX_W-1:0] wr_index = wr_slot0 ? wr_index0_p2 : wr_index1_p2;
      wire [CKPT_W-1:0] wr_alt = wr_slot0 ? pn_trk_alt_p2[0+:CKPT_W] : pn_trk_alt_p2[CKPT_W+:CKPT_W];
      wire [CKPT_W-1:0] wr_sel = wr_slot0 ? pn_trk_sel_p2[0+:CKPT_W] : pn_trk_sel_p2[CKPT_W+:CKPT_W];
      wire [PWGT_W-1:0] wr_pwgt = wr_slot0 ? pn_trk_pwgt_p2[0+:PWGT_W] :
          pn_trk_pwgt_p2[PWGT_W+:PWGT_W];

      wire cmt_slot0 = (head_tag0[0] == PARITY);
      wire cmt_read = cmt_slot0 ? pn_trn_cmt_fire_t0[0] : pn_trn_cmt_fire_t0[1];
      wire [INDEX_W-1:0] cmt_index = cmt_slot0 ? head_tag0[TAG_W-1:1] : head_tag1[TAG_W-1:1];

      pn_ram_1r1w #(
          .DATA_W(CKPT_W),
          .ADDR_W(INDEX_W)
      ) u_alt (
          .clk           (clk),
          .pn_ram_rd_en  (alt_read[bank]),
          .pn_ram_rd_addr(ckpt_index),
          .pn_ram_rd_data(alt_data_p1[bank*CKPT_W+:CKPT_W]),
          .pn_ram_wr_en  (wr_en),
          .pn_ram_wr_addr(wr_index),
          .pn_ram_wr_data(wr_alt)
      );

      pn_ram_1r1w #(
          .DATA_W(CKPT_W),
          .ADDR_W(INDEX_W)
      ) u_sel (
          .clk           (clk),
          .pn_ram_rd_en  (sel_read[bank]),
          .pn_ram_rd_addr(ckpt_index),
          .pn_ram_rd_data(sel_data_p1[bank*CKPT_W+:CKPT_W]),
          .pn_ram_wr_en  (wr_en),
          .pn_ram_wr_addr(wr_index),
          .pn_ram_wr_data(wr_sel)
      );

      pn_ram_1r1w #(
          .DATA_W(PWGT_W),
          .ADDR_W(INDEX_W)
      ) u_pwgt (
          .clk           (clk),
          .pn_ram_rd_en  (cmt_read),
          .pn_ram_rd_addr(cmt_index),
          .pn_ram_rd_data(pwgt_data_t1[bank*PWGT_W+:PWGT_W]),
          .pn_ram_wr_en  (wr_en),
          .pn_ram_wr_addr(wr_index),
          .pn_ram_wr_data(wr_pwgt)
      );
    end
  endgenerate

  // RESTORE DATA
  // One AND-OR level with one-hot registered picks, because this feeds the P1 adders.
  assign pn_trk_ckpt_p1 = ({CKPT_W{pn_trk_alt_pick_p1[0]}} & alt_data_p1[0+:CKPT_W]) |
      ({CKPT_W{pn_trk_alt_pick_p1[1]}} & alt_data_p1[CKPT_W+:CKPT_W]) |
      ({CKPT_W{pn_trk_sel_pick_p1[0]}} & sel_data_p1[0+:CKPT_W]) |
      ({CKPT_W{pn_trk_sel_pick_p1[1]}} & sel_data_p1[CKPT_W+:CKPT_W]);

  assign pn_trk_cmt_pwgt_t1 = pn_trk_cmt_swap_t1 ?
      {pwgt_data_t1[0+:PWGT_W], pwgt_data_t1[PWGT_W+:PWGT_W]} : pwgt_data_t1;

endmodule
