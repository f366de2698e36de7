module pn_mdp_formal #(
    parameter integer SLOTS  = 2,
    parameter integer SSIT_W = 4,
    parameter integer SSID_W = 2,
    parameter integer SQ_W   = 2,
    parameter integer VQ_W   = 2
) (
    input wire clk,
    input wire rst_n,
    input wire pn_mreq_valid_d0,
    input wire [SLOTS-1:0] pn_mreq_slot_valid_d0,
    input wire [SLOTS-1:0] pn_mreq_slot_store_d0,
    input wire [SLOTS*38-1:0] pn_mreq_slot_pc_d0,
    input wire [SLOTS*(SQ_W+1)-1:0] pn_mreq_slot_tag_d0,
    input wire [1:0] pn_missue_valid,
    input wire [2*(SQ_W+1)-1:0] pn_missue_tag,
    input wire pn_msquash_valid,
    input wire [SQ_W:0] pn_msquash_tag,
    input wire pn_mflush,
    input wire pn_mvio_valid,
    input wire [37:0] pn_mvio_load_pc,
    input wire [37:0] pn_mvio_store_pc,
    input wire pn_mapb_psel,
    input wire pn_mapb_penable,
    input wire pn_mapb_pwrite,
    input wire [11:0] pn_mapb_paddr,
    input wire [31:0] pn_mapb_pwdata
);

  `include "pn_mdp_params.vh"

  localparam integer TAGS = 1 << STAG_W;

  wire pn_mreq_ready_d0;
  wire pn_mrsp_valid_d2;
  wire [SLOTS-1:0] pn_mrsp_slot_valid_d2;
  wire [SLOTS-1:0] pn_mrsp_wait_d2;
  wire [SLOTS*STAG_W-1:0] pn_mrsp_tag_d2;
  wire pn_mvio_ready;
  wire [APB_DW-1:0] pn_mapb_prdata;
  wire pn_mapb_pready;
  wire pn_mapb_pslverr;

  pn_mdp #(
      .SLOTS (SLOTS),
      .SSIT_W(SSIT_W),
      .SSID_W(SSID_W),
      .SQ_W  (SQ_W),
      .VQ_W  (VQ_W)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pn_mreq_valid_d0     (pn_mreq_valid_d0),
      .pn_mreq_ready_d0     (pn_mreq_ready_d0),
      .pn_mreq_slot_valid_d0(pn_mreq_slot_valid_d0),
      .pn_mreq_slot_store_d0(pn_mreq_slot_store_d0),
      .pn_mreq_slot_pc_d0   (pn_mreq_slot_pc_d0),
      .pn_mreq_slot_tag_d0  (pn_mreq_slot_tag_d0),
      .pn_mrsp_valid_d2     (pn_mrsp_valid_d2),
      .pn_mrsp_slot_valid_d2(pn_mrsp_slot_valid_d2),
      .pn_mrsp_wait_d2      (pn_mrsp_wait_d2),
      .pn_mrsp_tag_d2       (pn_mrsp_tag_d2),
      .pn_missue_valid      (pn_missue_valid),
      .pn_missue_tag        (pn_missue_tag),
      .pn_msquash_valid     (pn_msquash_valid),
      .pn_msquash_tag       (pn_msquash_tag),
      .pn_mflush            (pn_mflush),
      .pn_mvio_valid        (pn_mvio_valid),
      .pn_mvio_ready        (pn_mvio_ready),
      .pn_mvio_load_pc      (pn_mvio_load_pc),
      .pn_mvio_store_pc     (pn_mvio_store_pc),
      .pn_mapb_psel         (pn_mapb_psel),
      .pn_mapb_penable      (pn_mapb_penable),
      .pn_mapb_pwrite       (pn_mapb_pwrite),
      .pn_mapb_paddr        (pn_mapb_paddr),
      .pn_mapb_pwdata       (pn_mapb_pwdata),
      .pn_mapb_prdata       (pn_mapb_prdata),
      .pn_mapb_pready       (pn_mapb_pready),
      .pn_mapb_pslverr      (pn_mapb_pslverr)
  );

  // RESET
  // Reset is held in the first cycle and may assert again at any time.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (started || !rst_n);

  wire up = dut.pn_rst_sync_n;

  // SHADOW OF THE CHECKER
  wire [TAGS-1:0] trk = dut.u_mdp_inv_chk.trk_q;
  wire [STAG_W-1:0] tail = dut.u_mdp_inv_chk.tail_q;
  wire tail_set = dut.u_mdp_inv_chk.tail_set_q;
  wire d1 = dut.u_mdp_inv_chk.d1_q;
  wire [SLOTS-1:0] d1_valid = dut.u_mdp_inv_chk.d1_valid_q;
  wire [SLOTS-1:0] d1_store = dut.u_mdp_inv_chk.d1_store_q;
  wire live_d1 = dut.u_mdp_inv_chk.live_d1;
  wire fire = dut.u_mdp_inv_chk.fire;
  wire [STAG_W-1:0] squash_count = dut.u_mdp_inv_chk.squash_count;
  wire [TAGS-1:0] squash_mask = dut.u_mdp_inv_chk.squash_mask;
  wire [TAGS-1:0] issue_mask = dut.u_mdp_inv_chk.issue_mask;
  reg [STAG_W-1:0] d1_tag[SLOTS];
  reg [STAG_W-1:0] d0_tag[SLOTS];
  reg [STAG_W-1:0] issue_tag[2];

  integer k;
  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      d1_tag[k] = dut.u_mdp_inv_chk.d1_tag_q[k];
      d0_tag[k] = pn_mreq_slot_tag_d0[k*STAG_W+:STAG_W];
    end
    issue_tag[0] = pn_missue_tag[0+:STAG_W];
    issue_tag[1] = pn_missue_tag[STAG_W+:STAG_W];
  end

  // STORE TAGS
  // Consecutive from the tail, and never onto an entry still tracked.
  reg [STAG_W-1:0] chain_tail;
  reg chain_set;
  reg tags_ok;

  always @(*) begin
    chain_tail = tail;
    chain_set = tail_set;
    tags_ok = 1'b1;
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (live_d1 && d1_valid[k] && d1_store[k]) begin
        if (chain_set && d1_tag[k] != chain_tail + 1'b1) tags_ok = 1'b0;
        if (trk[d1_tag[k]] || trk[d1_tag[k]^SQ[STAG_W-1:0]]) tags_ok = 1'b0;
        chain_tail = d1_tag[k];
        chain_set  = 1'b1;
      end
    end
    if (up) assume (tags_ok);
  end

  // SQUASHES
  // At most SQ stores, and F no younger than the first store in D1.
  reg [STAG_W-1:0] first_tag;
  reg first_found;

  always @(*) begin
    first_tag   = 0;
    first_found = 1'b0;
    for (k = SLOTS - 1; k >= 0; k = k - 1) begin
      if (d1_valid[k] && d1_store[k]) begin
        first_tag   = d1_tag[k];
        first_found = 1'b1;
      end
    end
    if (up && pn_msquash_valid && !pn_mflush) begin
      assume (squash_count <= SQ);
      if (d1 && first_found) assume (STAG_W'(first_tag - pn_msquash_tag) < SQ);
    end
  end

  // ISSUES
  // Only after the answer cycle begins, and once.
  reg [TAGS-1:0] gone_q = 0;
  reg [TAGS-1:0] gone_d;
  reg [TAGS-1:0] d0_mask;
  reg [TAGS-1:0] d1_mask;
  integer p;

  always @(*) begin
    d0_mask = 0;
    d1_mask = 0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (fire && pn_mreq_slot_valid_d0[k] && pn_mreq_slot_store_d0[k]) d0_mask[d0_tag[k]] = 1'b1;
      if (d1 && d1_valid[k] && d1_store[k]) d1_mask[d1_tag[k]] = 1'b1;
    end
    for (p = 0; p < 2; p = p + 1) begin
      if (up && pn_missue_valid[p]) begin
        assume (!d0_mask[issue_tag[p]] && !d1_mask[issue_tag[p]] && !gone_q[issue_tag[p]]);
      end
    end
    gone_d = gone_q | issue_mask;
    if (pn_mflush) gone_d = gone_d | trk;
    else if (pn_msquash_valid) gone_d = gone_d | squash_mask;
    if (d1 && (pn_msquash_valid || pn_mflush)) gone_d = gone_d | d1_mask;
    gone_d = gone_d & ~d0_mask;
  end

  always @(posedge clk) begin
    if (!up) gone_q <= 0;
    else gone_q <= gone_d;
  end

`ifdef ANY_READS
  // MEMORY READS
  // The copies' read data are cut. Each read returns the word as written,
  // except a read of a word written in the same cycle, which returns any
  // value.
  localparam integer WORDS_N = 1 << WORD_AW;
  reg [WORD_W-1:0] memory[WORDS_N];
  reg [WORD_W-1:0] read_q[COPIES];
  (* anyseq *) reg [COPIES*WORD_W-1:0] any_word;
  wire wr_en = dut.u_mtab.pn_mtab_wr_en;
  wire [WORD_AW-1:0] wr_word = dut.u_mtab.pn_mtab_wr_word;
  wire [WORD_W-1:0] wr_data = dut.u_mtab.pn_mtab_wr_data;
  wire [WORD_W-1:0] wr_mask = dut.u_mtab.pn_mtab_wr_mask;
  wire [COPIES-1:0] rd_en = dut.u_mtab.pn_mtab_copy_rd_en;
  wire [COPIES*WORD_AW-1:0] rd_word = dut.u_mtab.pn_mtab_copy_rd_word;
  wire [COPIES*WORD_W-1:0] rd_data = dut.u_mtab.pn_mtab_copy_data;
  integer c;

  always @(posedge clk) begin
    for (c = 0; c < COPIES; c = c + 1) begin
      if (rd_en[c]) begin
        read_q[c] <= (wr_en && wr_word == rd_word[c*WORD_AW+:WORD_AW]) ?
            any_word[c*WORD_W+:WORD_W] : memory[rd_word[c*WORD_AW+:WORD_AW]];
      end
    end
    if (wr_en) memory[wr_word] <= (memory[wr_word] & ~wr_mask) | (wr_data & wr_mask);
  end

  always @(*) begin
    for (c = 0; c < COPIES; c = c + 1) assume (rd_data[c*WORD_W+:WORD_W] == read_q[c]);
  end
`endif

  // PROPERTIES
  always @(*) begin
`ifdef CHECK_ANSWERS
    assert (dut.u_mdp_inv_chk.ok_answer);
    assert (dut.u_mdp_inv_chk.ok_tracker);
    assert (dut.u_mdp_inv_chk.ok_window);
    assert (dut.u_mdp_inv_chk.ok_tail);
`endif
`ifdef CHECK_SCHEDULE
    assert (dut.u_mdp_inv_chk.ok_ready);
    assert (dut.u_mdp_inv_chk.ok_level);
    assert (dut.u_mdp_inv_chk.ok_start);
    assert (dut.u_mdp_inv_chk.ok_read);
`endif
`ifdef CHECK_WRITES
    assert (dut.u_mdp_inv_chk.ok_write);
`endif
`ifdef CHECK_SWEPT
    assert (dut.u_mdp_inv_chk.ok_swept);
`endif
`ifdef CHECK_LOOKUP
    assert (dut.u_mdp_inv_chk.ok_lookup);
`endif
  end

  // REACHED CASES
  wire [VQ_W:0] level = dut.u_mdp_inv_chk.vq_level_q;
  wire [4:1] stage = dut.u_mdp_inv_chk.stage_q;
  wire vio_start = dut.u_mdp_inv_chk.vio_start;
  wire write_en = dut.u_mdp_inv_chk.write_en;
  wire [WORD_AW-1:0] write_word = dut.u_mdp_inv_chk.write_word;
  wire sweep_running = dut.u_mdp_inv_chk.sweep_running_q;
  wire [SLOTS-1:0] rd_en_d0 = dut.pn_mreq_rd_en_d0;
  reg wrapped_q = 1'b0;
  reg trained_q = 1'b0;
  reg [SLOTS-1:0] byp_hit;

  always @(posedge clk) begin
    if (!up) wrapped_q <= 1'b0;
    else if (trk[TAGS-1:SQ] != 0) wrapped_q <= 1'b1;
    if (!up) trained_q <= 1'b0;
    else if (stage[4]) trained_q <= 1'b1;
  end

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      byp_hit[k] = rd_en_d0[k] && write_en && dut.u_mdp_inv_chk.look &&
          write_word == dut.pn_mreq_index_d0[k*SSIT_W+LANE_W+:WORD_AW];
    end
  end

  always @(*) begin
    if (up) begin
`ifdef COVER_ANSWERS
      // Full tracker, squashes, wrap and issue races
      cover (trk[SQ-1:0] == {SQ{1'b1}} && pn_msquash_valid && !pn_mflush && squash_count == SQ);
      cover (wrapped_q && (trk & ~(trk >> SQ) & {SQ{1'b1}}) == {SQ{1'b1}} && live_d1 &&
             dut.pn_mrsp_wait_d2 != 0);
      cover ((issue_mask & squash_mask & trk) != 0 && pn_msquash_valid && !pn_mflush);
      cover (live_d1 && (issue_mask & trk) != 0 && dut.u_mdp_inv_chk.expect_wait != 0);
      cover (live_d1 && dut.u_mdp_inv_chk.expect_wait[SLOTS-1] &&
             dut.u_mdp_inv_chk.expect_tag[SLOTS-1] == d1_tag[0] && d1_store[0]);
`endif
`ifdef COVER_TRAINING
      // Full queue, back-to-back starts, two-word writes, sweeps and training
      cover (level == VQ && !pn_mvio_ready);
      cover (level == VQ && vio_start && stage[2]);
      cover (stage[4] && dut.u_mdp_inv_chk.second_en_q[4] && vio_start);
      cover (dut.pn_mcsr_clear_req && stage != 0 && level != 0);
      cover (dut.u_mdp_inv_chk.sweep_done_q && level != 0 && trained_q);
`endif
`ifdef COVER_LOOKUP
      // Lookups meeting the write of their own cycle and of the next
      cover (byp_hit != 0 && !sweep_running && dut.u_mdp_inv_chk.write_data != 0);
      cover (dut.u_mdp_inv_chk.d1_q && write_en && dut.u_mdp_inv_chk.look_set_q != 0);
`endif
    end
  end

endmodule
