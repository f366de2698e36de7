module pn_itp_rcv_formal #(
    parameter integer T0_W   = 3,
    parameter integer NT     = 2,
    parameter integer TAB_W  = 3,
    parameter integer RING_W = 2,
    parameter integer UQ_W   = 2
) (
    input wire clk,
    input wire rst_n,
    input wire pn_ireq_valid_p0,
    input wire [38:0] pn_ireq_addr_p0,
    input wire pn_ireq_slot_valid_p0,
    input wire [3:0] pn_ireq_slot_offset_p0,
    input wire [1:0] pn_ires_valid,
    input wire [2*RING_W-1:0] pn_ires_tag,
    input wire [2*38-1:0] pn_ires_target,
    input wire [1:0] pn_ires_redirect,
    input wire pn_isqa_valid,
    input wire pn_isqa_all,
    input wire [RING_W-1:0] pn_isqa_tag,
    input wire [1:0] pn_icmt_valid,
    input wire [2*RING_W-1:0] pn_icmt_tag,
    input wire [2*38-1:0] pn_icmt_target,
    input wire pn_iflush,
    input wire pn_iapb_psel,
    input wire pn_iapb_penable,
    input wire pn_iapb_pwrite,
    input wire [11:0] pn_iapb_paddr,
    input wire [31:0] pn_iapb_pwdata
);

  `include "pn_itp_params.vh"

  localparam integer S_W = PTR_W + 1;
  localparam integer WIDEST_W = T0_W > TAB_W ? T0_W : TAB_W;
  localparam integer SWEEP_AW = WIDEST_W > 7 ? 7 : WIDEST_W;  // memories of 128 entries at most
  localparam integer SWEEP = 1 << SWEEP_AW;

  wire pn_ireq_ready_p0;
  wire pn_irsp_valid_p2;
  wire pn_irsp_slot_valid_p2;
  wire pn_irsp_hit_p2;
  wire [TGT_W-1:0] pn_irsp_target_p2;
  wire pn_irsp_strong_p2;
  wire [TAG_W-1:0] pn_irsp_tag_p2;
  wire pn_icmt_ready;
  wire [31:0] pn_iapb_prdata;
  wire pn_iapb_pready;
  wire pn_iapb_pslverr;

  pn_itp #(
      .T0_W  (T0_W),
      .NT    (NT),
      .TAB_W (TAB_W),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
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
      .pn_ires_valid         (pn_ires_valid),
      .pn_ires_tag           (pn_ires_tag),
      .pn_ires_target        (pn_ires_target),
      .pn_ires_redirect      (pn_ires_redirect),
      .pn_isqa_valid         (pn_isqa_valid),
      .pn_isqa_all           (pn_isqa_all),
      .pn_isqa_tag           (pn_isqa_tag),
      .pn_icmt_valid         (pn_icmt_valid),
      .pn_icmt_ready         (pn_icmt_ready),
      .pn_icmt_tag           (pn_icmt_tag),
      .pn_icmt_target        (pn_icmt_target),
      .pn_iflush             (pn_iflush),
      .pn_iapb_psel          (pn_iapb_psel),
      .pn_iapb_penable       (pn_iapb_penable),
      .pn_iapb_pwrite        (pn_iapb_pwrite),
      .pn_iapb_paddr         (pn_iapb_paddr),
      .pn_iapb_pwdata        (pn_iapb_pwdata),
      .pn_iapb_prdata        (pn_iapb_prdata),
      .pn_iapb_pready        (pn_iapb_pready),
      .pn_iapb_pslverr       (pn_iapb_pslverr)
  );

  // RESET
  // Reset is held in the first cycle and may assert again at any time.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (started || !rst_n);

  // SHADOW OF THE CHECKER
  wire up = dut.u_itp_rcv_formal_chk.up;
  wire sweep = dut.u_itp_rcv_formal_chk.sweep;
  wire [TAG_W-1:0] head = dut.u_itp_rcv_formal_chk.head_q;
  wire [PTR_W-1:0] occ = dut.u_itp_rcv_formal_chk.occ_q;
  wire alloc_now = dut.u_itp_rcv_formal_chk.alloc_q;
  wire [TAG_W-1:0] alloc_tag = dut.u_itp_rcv_formal_chk.alloc_tag_q;
  wire alloc_next = dut.u_itp_rcv_formal_chk.alloc;
  wire [PTR_W-1:0] takes = dut.u_itp_rcv_formal_chk.takes;
  wire win = dut.u_itp_rcv_formal_chk.win;
  wire win_redirect = dut.u_itp_rcv_formal_chk.win_redirect;
  wire [S_W-1:0] win_keep = dut.u_itp_rcv_formal_chk.win_keep;
  wire recovered = dut.u_itp_rcv_formal_chk.recovered_q;
  wire flush_q = dut.u_itp_rcv_formal_chk.flush_q;

  // PORT FIELDS
  wire [TAG_W-1:0] res_tag_0 = pn_ires_tag[0+:TAG_W];
  wire [TAG_W-1:0] res_tag_1 = pn_ires_tag[TAG_W+:TAG_W];
  wire [TGT_W-1:0] res_target_0 = pn_ires_target[0+:TGT_W];
  wire [TGT_W-1:0] res_target_1 = pn_ires_target[TGT_W+:TGT_W];
  wire [TAG_W-1:0] cmt_tag_0 = pn_icmt_tag[0+:TAG_W];
  wire [TAG_W-1:0] cmt_tag_1 = pn_icmt_tag[TAG_W+:TAG_W];
  wire [TGT_W-1:0] cmt_target_0 = pn_icmt_target[0+:TGT_W];
  wire [TGT_W-1:0] cmt_target_1 = pn_icmt_target[TGT_W+:TGT_W];
  wire res_live_0 = pn_ires_valid[0] && dut.u_itp_rcv_formal_chk.live(res_tag_0);
  wire res_live_1 = pn_ires_valid[1] && dut.u_itp_rcv_formal_chk.live(res_tag_1);
  wire [TAG_W-1:0] tail = head + occ[TAG_W-1:0];
  wire [TAG_W-1:0] head_next = head + 1'b1;

  // Commits that would take effect with ready high
  wire take_0 = pn_icmt_valid[0] && occ != 0 && cmt_tag_0 == head;
  wire take_1 = take_0 && pn_icmt_valid[1] && occ > 1 && cmt_tag_1 == head_next;

  // BRANCH STATE OF THE CORE
  // Each live branch is resolved once, and a commit carries the actual target
  // of its redirect.
  wire [RING-1:0] resolved;

  genvar t;
  generate
    for (t = 0; t < RING; t = t + 1) begin : g_branch
      localparam [TAG_W-1:0] TAG = t;
      reg resolved_q;
      reg redirected_q;
      reg [TGT_W-1:0] actual_q;
      wire res_0 = res_live_0 && res_tag_0 == TAG;
      wire res_1 = res_live_1 && res_tag_1 == TAG;

      always @(posedge clk) begin
        if (!up || (alloc_next && tail == TAG)) begin
          resolved_q   <= 1'b0;
          redirected_q <= 1'b0;
        end else if (res_0 || res_1) begin
          resolved_q <= 1'b1;
          if (res_0 && pn_ires_redirect[0]) begin
            redirected_q <= 1'b1;
            actual_q <= res_target_0;
          end
          if (res_1 && pn_ires_redirect[1]) begin
            redirected_q <= 1'b1;
            actual_q <= res_target_1;
          end
        end
      end

      assign resolved[t] = resolved_q;

      always @(*) begin
        if (take_0 && cmt_tag_0 == TAG && redirected_q) assume (cmt_target_0 == actual_q);
        if (take_1 && cmt_tag_1 == TAG && redirected_q) assume (cmt_target_1 == actual_q);
      end
    end
  endgenerate

  // RESOLUTIONS AND SQUASH-AFTER
  // Tags that are not live stay allowed, because the block must ignore them.
  always @(*) begin
    if (res_live_0) assume (!(alloc_now && res_tag_0 == alloc_tag) && !resolved[res_tag_0]);
    if (res_live_1) assume (!(alloc_now && res_tag_1 == alloc_tag) && !resolved[res_tag_1]);
    assume (!(pn_ires_valid == 2'b11 && res_tag_0 == res_tag_1));
  end

  // COMMITS
  // A commit that takes effect comes after the response of its branch and
  // never squashes under the winner of its cycle. Other tags stay allowed,
  // because the block must ignore them.
  always @(*) begin
    if (pn_icmt_valid[1]) assume (pn_icmt_valid[0]);
    if (take_0) assume (!(alloc_now && alloc_tag == head));
    if (take_1) assume (!(alloc_now && alloc_tag == head_next));
    if (win && !pn_iflush) assume (win_keep >= {1'b0, takes});
  end

  // A redirect in the commit cycle
  always @(*) begin
    if (pn_ires_valid[0] && pn_ires_redirect[0]) begin
      if (take_0 && cmt_tag_0 == res_tag_0) assume (cmt_target_0 == res_target_0);
      if (take_1 && cmt_tag_1 == res_tag_0) assume (cmt_target_1 == res_target_0);
    end
    if (pn_ires_valid[1] && pn_ires_redirect[1]) begin
      if (take_0 && cmt_tag_0 == res_tag_1) assume (cmt_target_0 == res_target_1);
      if (take_1 && cmt_tag_1 == res_tag_1) assume (cmt_target_1 == res_target_1);
    end
  end

  // APB3 MASTER
  reg apb_busy_q = 1'b0;
  reg apb_write_q;
  reg [11:0] apb_addr_q;
  reg [31:0] apb_data_q;

  always @(posedge clk) begin
    apb_busy_q  <= pn_iapb_psel && !(pn_iapb_penable && pn_iapb_pready);
    apb_write_q <= pn_iapb_pwrite;
    apb_addr_q  <= pn_iapb_paddr;
    apb_data_q  <= pn_iapb_pwdata;
  end

  always @(*) begin
    assume (!pn_iapb_penable || pn_iapb_psel);
    assume (pn_iapb_penable == apb_busy_q || !pn_iapb_psel);
    if (apb_busy_q) begin
      assume (pn_iapb_psel);
      assume (pn_iapb_pwrite == apb_write_q);
      assume (pn_iapb_paddr == apb_addr_q);
      assume (pn_iapb_pwdata == apb_data_q);
    end
  end

  // PROPERTIES
  always @(*) begin
    assert (dut.u_itp_rcv_formal_chk.ok_sph_recovery);
    assert (dut.u_itp_rcv_formal_chk.ok_sph_path);
    assert (dut.u_itp_rcv_formal_chk.ok_fold_path);
    assert (dut.u_itp_rcv_formal_chk.ok_rollback);
    assert (dut.u_itp_rcv_formal_chk.ok_keep);
    assert (dut.u_itp_rcv_formal_chk.ok_fix);
    assert (dut.u_itp_rcv_formal_chk.ok_room);
    assert (dut.u_itp_rcv_formal_chk.ok_ready);
    assert (dut.u_itp_rcv_formal_chk.ok_response);
  end

`ifdef INDUCTION
  // INDUCTION LEMMAS
  // Design state that the shadow stands for. The properties alone do not
  // close under induction, because states outside the window are free.
  wire checking = dut.u_itp_rcv_formal_chk.checking;
  wire [7:0] sweep_count = dut.u_itp_rcv_formal_chk.sweep_count_q;
  wire [HIST_W-1:0] cph = dut.u_itp_rcv_formal_chk.cph_q;
  wire [RING*CHUNK_W-1:0] chunk_now = dut.u_itp_rcv_formal_chk.chunk_now;
  wire p1_valid = dut.u_itp_rcv_formal_chk.p1_valid_q;
  wire p1_slot = dut.u_itp_rcv_formal_chk.p1_slot_q;
  wire answer = dut.u_itp_rcv_formal_chk.answer_q;
  wire [RING-1:0] live_mask;

  // Ring entries
  generate
    for (t = 0; t < RING; t = t + 1) begin : g_entry
      localparam [TAG_W-1:0] TAG = t;
      wire [TAG_W-1:0] age = TAG - head;
      reg [HIST_W-1:0] ckpt_hist;
      reg [CHUNK_W-1:0] older;
      integer a;

      // CPH shifted by the chunks of the older live branches
      always @(*) begin
        ckpt_hist = cph;
        for (a = 0; a < RING; a = a + 1) begin
          if (a < age) begin
            older = dut.u_itp_rcv_formal_chk.chunk_at(chunk_now, head + a[TAG_W-1:0]);
            ckpt_hist = dut.u_itp_rcv_formal_chk.shift_in(ckpt_hist, older);
          end
        end
      end

      wire [ FOLD_W-1:0] ckpt_folds = dut.u_itp_rcv_formal_chk.folds_of(ckpt_hist);
      wire [CHUNK_W-1:0] final_chunk = dut.u_itp_rcv_formal_chk.chunk_at(chunk_now, TAG);

      assign live_mask[t] = {1'b0, age} < occ;

      always @(*) begin
        if (checking && up && live_mask[t]) begin
          assert (dut.u_itrk.pn_itrk_ckpt_q[t] == {ckpt_folds, ckpt_hist});
          assert (dut.u_itrk.pn_itrk_final_q[t] == final_chunk);
        end
      end
    end
  endgenerate

  // Reset, sweep, pointers and pipeline
  always @(*) begin
    if (checking) begin
      assert (dut.u_rst_sync.pn_rst_meta_q == dut.u_itp_rcv_formal_chk.sync_meta_q);
      assert (dut.u_rst_sync.pn_rst_sync_q == up);
      assert (sweep_count <= SWEEP);
      if (!up) begin
        assert (sweep_count == 0 && head == 0 && occ == 0 && cph == 0);
        assert (!p1_valid && !answer && !alloc_now && !flush_q && !recovered);
      end else begin
        assert (dut.u_itab.pn_itab_sweep_q == sweep);
        if (sweep) assert (dut.u_itab.pn_itab_sweep_row_q == sweep_count[SWEEP_AW-1:0]);
        assert (occ <= RING);
        assert (dut.u_itrk.pn_itrk_head_q[TAG_W-1:0] == head);
        assert (dut.u_itrk.pn_itrk_occ_q == occ);
        assert (dut.u_itrk.pn_itrk_tail_q == tail);
        assert (dut.u_itrk.pn_itrk_live_q == live_mask);
        assert (dut.u_iupd.pn_iupd_cph_r == cph);
        assert (dut.u_ircv.pn_ircv_flush_q == flush_q);
        assert (dut.u_ireq.pn_ireq_valid_p1 == p1_valid);
        if (p1_valid) assert (dut.u_ireq.pn_ireq_slot_valid_p1 == p1_slot);
        if (sweep_count != 0)
          assert (dut.u_ireq.pn_ireq_ready_q == ({1'b0, occ} + p1_valid + 1'b1 <= RING));
        assert (pn_irsp_slot_valid_p2 == alloc_now);
        if (alloc_now) assert (answer && occ != 0 && alloc_tag == tail - 1'b1);
        if (sweep) assert (occ == 0 && !p1_valid && !answer);
      end
    end
  end
`endif

  // REACHED CASES
  // The fullest queue is UQ - 1, since commit ready needs Q + K <= UQ - 2.
  wire [UQ_W:0] level = dut.pn_iupd_level_q;
  wire fix = dut.u_itp_rcv_formal_chk.fix;
  wire flush_2_q = dut.u_itp_rcv_formal_chk.flush_2_q;
  reg ring_recovered_q = 1'b0;

  always @(posedge clk) begin
    if (!up) ring_recovered_q <= 1'b0;
    else if (win && !pn_iflush && occ == RING) ring_recovered_q <= 1'b1;
  end

  always @(*) begin
    if (up) begin
      // Full ring and its recoveries
      cover (occ == RING);
      cover (occ == RING && win && win_redirect && !pn_iflush);
      cover (occ == RING && win && !win_redirect && !pn_isqa_all && !pn_iflush);
      cover (occ == RING && win && pn_isqa_all && !pn_iflush && takes == 2);
      cover (occ == RING && win && !pn_iflush && win_keep == RING && takes == 0);
      cover (occ == RING && pn_iflush);

      // Redirect meets commit, two redirects
      cover (fix && takes != 0 && dut.pn_ircv_fix_tag == head + takes[TAG_W-1:0] - 1'b1);
      cover (pn_ires_valid == 2'b11 && pn_ires_redirect == 2'b11 && win && !pn_iflush && occ > 2);

      // Reload after a flush
      cover (recovered && !flush_q && flush_2_q && head != 0);

      // Fullest queue
      cover (level == (1 << UQ_W) - 1);
      cover (ring_recovered_q && level == (1 << UQ_W) - 1);
    end
  end

endmodule
