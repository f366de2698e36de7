// Speculative path history and its folds, with the recovery winner select.

module pn_ircv #(
    parameter integer T0_W   = 9,
    parameter integer NT     = 4,
    parameter integer TAB_W  = 8,
    parameter integer RING_W = 5,
    parameter integer UQ_W   = 3
) (
    clk,
    rst_n,
    pn_ires_valid,
    pn_ires_tag,
    pn_ires_target,
    pn_ires_redirect,
    pn_isqa_valid,
    pn_isqa_all,
    pn_isqa_tag,
    pn_iflush,
    pn_itab_sweep,
    pn_itrk_head_q,
    pn_itrk_occ_q,
    pn_itrk_live_q,
    pn_itrk_cmt_take,
    pn_itrk_res_ckpt,
    pn_itrk_sqa_ckpt,
    pn_itrk_sqa_final,
    pn_itrk_old_ckpt,
    pn_ireq_ind_p1,
    pn_itab_chunk_p1,
    pn_iupd_cph_q,
    pn_ircv_sph_q,
    pn_ircv_fold_q,
    pn_ircv_fold_d,
    pn_ircv_rollback,
    pn_ircv_keep,
    pn_ircv_room,
    pn_ircv_fix_valid,
    pn_ircv_fix_tag,
    pn_ircv_fix_chunk
);

  // Only some of the shared sizes and hashes are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pn_itp_params.vh"
  `include "pn_itp_hash.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OLD_N = SLOTS + 1;  // oldest entries read for squash-all
  localparam [FOLD_W-1:0] NO_FOLD = {FOLD_W{1'b0}};
  localparam [HIST_W-1:0] NO_HIST = {HIST_W{1'b0}};
  localparam [CHUNK_W-1:0] NO_CHUNK = {CHUNK_W{1'b0}};

  input wire clk;
  input wire rst_n;

  // RESOLUTION, SQUASH-AFTER AND FLUSH
  input wire [SLOTS-1:0] pn_ires_valid;
  input wire [SLOTS*TAG_W-1:0] pn_ires_tag;
  input wire [SLOTS*TGT_W-1:0] pn_ires_target;
  input wire [SLOTS-1:0] pn_ires_redirect;
  input wire pn_isqa_valid;
  input wire pn_isqa_all;
  input wire [TAG_W-1:0] pn_isqa_tag;
  input wire pn_iflush;
  input wire pn_itab_sweep;

  // RING
  // The age is taken modulo RING, so the wrap bit of the head is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PTR_W-1:0] pn_itrk_head_q;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PTR_W-1:0] pn_itrk_occ_q;
  input wire [RING-1:0] pn_itrk_live_q;
  input wire [SLOTS-1:0] pn_itrk_cmt_take;
  input wire [SLOTS*CKPT_W-1:0] pn_itrk_res_ckpt;
  input wire [CKPT_W-1:0] pn_itrk_sqa_ckpt;
  input wire [CHUNK_W-1:0] pn_itrk_sqa_final;
  input wire [OLD_N*CKPT_W-1:0] pn_itrk_old_ckpt;

  // LOOKUP AND COMMITTED HISTORY
  input wire pn_ireq_ind_p1;
  input wire [CHUNK_W-1:0] pn_itab_chunk_p1;
  input wire [HIST_W-1:0] pn_iupd_cph_q;

  // HISTORY AND RECOVERY
  output reg [HIST_W-1:0] pn_ircv_sph_q;
  output reg [FOLD_W-1:0] pn_ircv_fold_q;
  output wire [FOLD_W-1:0] pn_ircv_fold_d;
  output wire pn_ircv_rollback;
  output wire [PTR_W-1:0] pn_ircv_keep;
  output wire pn_ircv_room;
  output wire pn_ircv_fix_valid;
  output wire [TAG_W-1:0] pn_ircv_fix_tag;
  output wire [CHUNK_W-1:0] pn_ircv_fix_chunk;

  reg pn_ircv_flush_q;

  // AGE ORDER
  // Ages are compared without subtracting the head, to keep the late tags off
  // an adder: a tag below the head has wrapped and is younger than any tag
  // that has not.
  wire [TAG_W-1:0] pn_ircv_head_tag = pn_itrk_head_q[TAG_W-1:0];
  wire [TAG_W-1:0] pn_ircv_last_tag = pn_ircv_head_tag - 1'b1;  // age RING - 1

  function automatic pn_ircv_no_younger;
    input [TAG_W-1:0] tag;
    input [TAG_W-1:0] than;
    input [TAG_W-1:0] head;
    reg tag_wrap;
    reg than_wrap;
    begin
      tag_wrap = tag < head;
      than_wrap = than < head;
      pn_ircv_no_younger = (tag_wrap == than_wrap) ? (tag <= than) : than_wrap;
    end
  endfunction

  // COMMITS OF THE CYCLE
  reg [PTR_W-1:0] pn_ircv_takes;
  integer take;

  always @(*) begin
    pn_ircv_takes = {PTR_W{1'b0}};
    for (take = 0; take < SLOTS; take = take + 1) begin
      pn_ircv_takes = pn_ircv_takes + {{(PTR_W - 1) {1'b0}}, pn_itrk_cmt_take[take]};
    end
  end

  // SQUASH EVENTS
  wire [TAG_W-1:0] pn_ircv_sqa_age = pn_isqa_tag - pn_ircv_head_tag;
  wire pn_ircv_sqa_event = pn_isqa_valid && !pn_isqa_all && pn_itrk_live_q[pn_isqa_tag];
  wire pn_ircv_all_event = pn_isqa_valid && pn_isqa_all && !pn_itab_sweep;
  wire pn_ircv_squash_event = pn_ircv_sqa_event || pn_ircv_all_event;
  wire [PTR_W-1:0] pn_ircv_sqa_keep = {1'b0, pn_ircv_sqa_age} + 1'b1;
  wire [PTR_W-1:0] pn_ircv_squash_keep = pn_isqa_all ? pn_ircv_takes : pn_ircv_sqa_keep;
  wire pn_ircv_squash_room = pn_isqa_all || (pn_isqa_tag != pn_ircv_last_tag);

  wire [HIST_W-1:0] pn_ircv_sqa_hist = {pn_itrk_sqa_ckpt[HIST_W-CHUNK_W-1:0], pn_itrk_sqa_final};
  wire [FOLD_W-1:0] pn_ircv_sqa_fold = pn_itp_fold_shift(
      pn_itrk_sqa_ckpt[HIST_W+:FOLD_W], pn_itrk_sqa_ckpt[HIST_W-1:0], pn_itrk_sqa_final
  );

  // RESOLUTION EVENTS
  wire [SLOTS-1:0] pn_ircv_res_event;
  wire [SLOTS*PTR_W-1:0] pn_ircv_res_keep;
  wire [SLOTS-1:0] pn_ircv_res_room;
  wire [SLOTS-1:0] pn_ircv_res_first;  // beats the squash event
  wire [SLOTS*CHUNK_W-1:0] pn_ircv_res_chunk;
  wire [SLOTS*HIST_W-1:0] pn_ircv_res_hist;
  wire [SLOTS*FOLD_W-1:0] pn_ircv_res_fold;

  genvar port;
  genvar slot;
  generate
    for (port = 0; port < SLOTS; port = port + 1) begin : g_res
      wire [TAG_W-1:0] pn_ircv_tag = pn_ires_tag[port*TAG_W+:TAG_W];
      wire [TAG_W-1:0] pn_ircv_age = pn_ircv_tag - pn_ircv_head_tag;
      wire [HIST_W-1:0] pn_ircv_ckpt_hist = pn_itrk_res_ckpt[port*CKPT_W+:HIST_W];
      wire [FOLD_W-1:0] pn_ircv_ckpt_fold = pn_itrk_res_ckpt[port*CKPT_W+HIST_W+:FOLD_W];
      wire [CHUNK_W-1:0] pn_ircv_chunk = pn_itp_chunk(pn_ires_target[port*TGT_W+:TGT_W]);
      wire [SLOTS-1:0] pn_ircv_committing;
      wire pn_ircv_before_all = |pn_ircv_committing;  // S <= takes
      wire pn_ircv_before_sqa = pn_ircv_no_younger(pn_ircv_tag, pn_isqa_tag, pn_ircv_head_tag);

      // The checkpoint folds are rotated with the outgoing chunks taken out
      // while the winner is selected, and the target chunk goes in last.
      wire [FOLD_W-1:0] pn_ircv_base = pn_itp_fold_shift(
          pn_ircv_ckpt_fold, pn_ircv_ckpt_hist, NO_CHUNK
      );
      wire [FOLD_W-1:0] pn_ircv_placed = pn_itp_fold_shift(NO_FOLD, NO_HIST, pn_ircv_chunk);

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_take
        localparam [TAG_W-1:0] AGE = slot;
        assign pn_ircv_committing[slot] = pn_itrk_cmt_take[slot] &&
            (pn_ircv_tag == pn_ircv_head_tag + AGE);
      end

      assign pn_ircv_res_event[port] = pn_ires_valid[port] && pn_ires_redirect[port] &&
          pn_itrk_live_q[pn_ircv_tag];
      assign pn_ircv_res_keep[port*PTR_W+:PTR_W] = {1'b0, pn_ircv_age} + 1'b1;
      assign pn_ircv_res_room[port] = pn_ircv_tag != pn_ircv_last_tag;
      assign pn_ircv_res_first[port] = !pn_ircv_squash_event ||
          (pn_isqa_all ? pn_ircv_before_all : pn_ircv_before_sqa);
      assign pn_ircv_res_chunk[port*CHUNK_W+:CHUNK_W] = pn_ircv_chunk;
      assign pn_ircv_res_hist[port*HIST_W+:HIST_W] = {
        pn_ircv_ckpt_hist[HIST_W-CHUNK_W-1:0], pn_ircv_chunk
      };
      assign pn_ircv_res_fold[port*FOLD_W+:FOLD_W] = pn_ircv_base ^ pn_ircv_placed;
    end
  endgenerate

  // WINNER
  // Two redirects tie only on one tag, a protocol error, and port 0 then wins.
  reg [SLOTS-1:0] pn_ircv_win_res;
  reg pn_ircv_win_squash;
  integer mine;
  integer other;

  always @(*) begin
    pn_ircv_win_squash = pn_ircv_squash_event && ~|(pn_ircv_res_event & pn_ircv_res_first);
    for (mine = 0; mine < SLOTS; mine = mine + 1) begin
      pn_ircv_win_res[mine] = pn_ircv_res_event[mine] && pn_ircv_res_first[mine];
      for (other = 0; other < SLOTS; other = other + 1) begin
        if (other < mine && pn_ircv_res_event[other] && pn_ircv_no_younger(
                pn_ires_tag[other*TAG_W+:TAG_W], pn_ires_tag[mine*TAG_W+:TAG_W], pn_ircv_head_tag
            )) begin
          pn_ircv_win_res[mine] = 1'b0;
        end
        if (other > mine && pn_ircv_res_event[other] && !pn_ircv_no_younger(
                pn_ires_tag[mine*TAG_W+:TAG_W], pn_ires_tag[other*TAG_W+:TAG_W], pn_ircv_head_tag
            )) begin
          pn_ircv_win_res[mine] = 1'b0;
        end
      end
    end
  end

  wire pn_ircv_win = (|pn_ircv_win_res) || pn_ircv_win_squash;

  // ROLLBACK
  reg [PTR_W-1:0] pn_ircv_win_keep;
  reg pn_ircv_win_room;
  reg [TAG_W-1:0] pn_ircv_win_tag;
  reg [CHUNK_W-1:0] pn_ircv_win_chunk;
  integer winner;

  always @(*) begin
    pn_ircv_win_keep  = {PTR_W{pn_ircv_win_squash}} & pn_ircv_squash_keep;
    pn_ircv_win_room  = pn_ircv_win_squash && pn_ircv_squash_room;
    pn_ircv_win_tag   = {TAG_W{1'b0}};
    pn_ircv_win_chunk = {CHUNK_W{1'b0}};
    for (winner = 0; winner < SLOTS; winner = winner + 1) begin
      pn_ircv_win_keep = pn_ircv_win_keep |
          ({PTR_W{pn_ircv_win_res[winner]}} & pn_ircv_res_keep[winner*PTR_W+:PTR_W]);
      pn_ircv_win_room = pn_ircv_win_room || (pn_ircv_win_res[winner] && pn_ircv_res_room[winner]);
      pn_ircv_win_tag = pn_ircv_win_tag |
          ({TAG_W{pn_ircv_win_res[winner]}} & pn_ires_tag[winner*TAG_W+:TAG_W]);
      pn_ircv_win_chunk = pn_ircv_win_chunk |
          ({CHUNK_W{pn_ircv_win_res[winner]}} & pn_ircv_res_chunk[winner*CHUNK_W+:CHUNK_W]);
    end
  end

  // A commit of the cycle frees an entry, which leaves room even when the
  // youngest branch of a full ring survives.
  wire pn_ircv_freed = |pn_itrk_cmt_take;

  assign pn_ircv_rollback = pn_iflush || pn_ircv_win;
  assign pn_ircv_keep = pn_iflush ? pn_ircv_takes : pn_ircv_win_keep;
  assign pn_ircv_room = pn_ircv_win && (pn_ircv_win_room || pn_ircv_freed) && !pn_iflush &&
      !pn_itab_sweep;
  assign pn_ircv_fix_valid = (|pn_ircv_win_res) && !pn_iflush;
  assign pn_ircv_fix_tag = pn_ircv_win_tag;
  assign pn_ircv_fix_chunk = pn_ircv_win_chunk;

  // SQUASH-ALL SOURCE
  // The oldest entry that does not commit, or SPH when every live entry commits
  wire [OLD_N-1:0] pn_ircv_old_pick;

  genvar oldest;
  generate
    for (oldest = 0; oldest < OLD_N; oldest = oldest + 1) begin : g_old
      localparam [PTR_W-1:0] TAKES = oldest;
      assign pn_ircv_old_pick[oldest] = (pn_ircv_takes == TAKES) && (pn_itrk_occ_q > TAKES);
    end
  endgenerate

  wire pn_ircv_old_none = ~|pn_ircv_old_pick;

  // NEXT HISTORY SELECT
  // First that applies: registered flush, flush, winner, shift, hold
  wire pn_ircv_steer = !pn_ircv_flush_q && !pn_iflush;
  wire [SLOTS-1:0] pn_ircv_sel_res = {SLOTS{pn_ircv_steer}} & pn_ircv_win_res;
  wire pn_ircv_sel_sqa = pn_ircv_steer && pn_ircv_win_squash && !pn_isqa_all;
  wire pn_ircv_sel_all = pn_ircv_steer && pn_ircv_win_squash && pn_isqa_all;
  wire [OLD_N-1:0] pn_ircv_sel_old = {OLD_N{pn_ircv_sel_all}} & pn_ircv_old_pick;
  wire pn_ircv_sel_shift = pn_ircv_steer && !pn_ircv_win && pn_ireq_ind_p1;
  wire pn_ircv_sel_cph = pn_ircv_flush_q;
  wire pn_ircv_sel_hold = !pn_ircv_flush_q && (pn_iflush || (!pn_ircv_win && !pn_ireq_ind_p1) ||
      (pn_ircv_win_squash && pn_isqa_all && pn_ircv_old_none));

  // SHIFT BY THE CHUNK OF P1
  // Everything but the chunk comes from registers, so the late chunk meets
  // one XOR and the final select.
  wire [FOLD_W-1:0] pn_ircv_shift_base = pn_itp_fold_shift(pn_ircv_fold_q, pn_ircv_sph_q, NO_CHUNK);
  wire [FOLD_W-1:0] pn_ircv_shift_fold = pn_ircv_shift_base ^ pn_itp_fold_shift(
      NO_FOLD, NO_HIST, pn_itab_chunk_p1
  );
  wire [HIST_W-1:0] pn_ircv_shift_hist = {pn_ircv_sph_q[HIST_W-CHUNK_W-1:0], pn_itab_chunk_p1};

  wire [FOLD_W-1:0] pn_ircv_cph_fold = pn_itp_fold(pn_iupd_cph_q);

  // FINAL SELECT
  reg [HIST_W-1:0] pn_ircv_sph_d;
  reg [FOLD_W-1:0] pn_ircv_fold_next;
  integer source;

  always @(*) begin
    pn_ircv_sph_d = ({HIST_W{pn_ircv_sel_cph}} & pn_iupd_cph_q) |
        ({HIST_W{pn_ircv_sel_hold}} & pn_ircv_sph_q) |
        ({HIST_W{pn_ircv_sel_sqa}} & pn_ircv_sqa_hist) |
        ({HIST_W{pn_ircv_sel_shift}} & pn_ircv_shift_hist);
    pn_ircv_fold_next = ({FOLD_W{pn_ircv_sel_cph}} & pn_ircv_cph_fold) |
        ({FOLD_W{pn_ircv_sel_hold}} & pn_ircv_fold_q) |
        ({FOLD_W{pn_ircv_sel_sqa}} & pn_ircv_sqa_fold) |
        ({FOLD_W{pn_ircv_sel_shift}} & pn_ircv_shift_fold);
    for (source = 0; source < SLOTS; source = source + 1) begin
      pn_ircv_sph_d = pn_ircv_sph_d |
          ({HIST_W{pn_ircv_sel_res[source]}} & pn_ircv_res_hist[source*HIST_W+:HIST_W]);
      pn_ircv_fold_next = pn_ircv_fold_next |
          ({FOLD_W{pn_ircv_sel_res[source]}} & pn_ircv_res_fold[source*FOLD_W+:FOLD_W]);
    end
    for (source = 0; source < OLD_N; source = source + 1) begin
      pn_ircv_sph_d = pn_ircv_sph_d |
          ({HIST_W{pn_ircv_sel_old[source]}} & pn_itrk_old_ckpt[source*CKPT_W+:HIST_W]);
      pn_ircv_fold_next = pn_ircv_fold_next |
          ({FOLD_W{pn_ircv_sel_old[source]}} & pn_itrk_old_ckpt[source*CKPT_W+HIST_W+:FOLD_W]);
    end
  end

  assign pn_ircv_fold_d = pn_ircv_fold_next;

  // REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_ircv_sph_q   <= {HIST_W{1'b0}};
      pn_ircv_fold_q  <= {FOLD_W{1'b0}};
      pn_ircv_flush_q <= 1'b0;
    end else begin
      pn_ircv_sph_q   <= pn_ircv_sph_d;
      pn_ircv_fold_q  <= pn_ircv_fold_next;
      pn_ircv_flush_q <= pn_iflush;
    end
  end

endmodule
