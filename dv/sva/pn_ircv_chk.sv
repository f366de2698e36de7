module pn_ircv_chk #(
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
    pn_ireq_ind_p1,
    pn_iupd_cph_q,
    pn_ircv_sph_q,
    pn_ircv_fold_q,
    pn_ircv_fold_d,
    pn_ircv_rollback,
    pn_ircv_keep,
    pn_ircv_room,
    pn_ircv_fix_valid,
    pn_ircv_fix_tag,
    pn_ircv_win_res,
    pn_ircv_win_squash
);

  /* verilator lint_off UNUSEDPARAM */
  `include "pn_itp_params.vh"
  `include "pn_itp_hash.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [SLOTS-1:0] pn_ires_valid;
  input logic [SLOTS*TAG_W-1:0] pn_ires_tag;
  input logic [SLOTS-1:0] pn_ires_redirect;
  input logic pn_isqa_valid;
  input logic pn_isqa_all;
  input logic [TAG_W-1:0] pn_isqa_tag;
  input logic pn_iflush;
  input logic pn_itab_sweep;
  input logic [PTR_W-1:0] pn_itrk_head_q;
  input logic [PTR_W-1:0] pn_itrk_occ_q;
  input logic [RING-1:0] pn_itrk_live_q;
  input logic [SLOTS-1:0] pn_itrk_cmt_take;
  input logic pn_ireq_ind_p1;
  input logic [HIST_W-1:0] pn_iupd_cph_q;
  input logic [HIST_W-1:0] pn_ircv_sph_q;
  input logic [FOLD_W-1:0] pn_ircv_fold_q;
  input logic [FOLD_W-1:0] pn_ircv_fold_d;
  input logic pn_ircv_rollback;
  input logic [PTR_W-1:0] pn_ircv_keep;
  input logic pn_ircv_room;
  input logic pn_ircv_fix_valid;
  input logic [TAG_W-1:0] pn_ircv_fix_tag;
  input logic [SLOTS-1:0] pn_ircv_win_res;
  input logic pn_ircv_win_squash;

  // REFERENCE EVENTS
  int takes;
  int least;  // smallest S of the cycle
  bit any_event;
  bit redirect_least;  // a redirect holds the smallest S
  bit squash_all;
  bit squash_event;
  int squash_keep;
  int fix_age;

  always_comb begin
    takes = 0;
    for (int slot = 0; slot < SLOTS; slot++) takes += int'(pn_itrk_cmt_take[slot]);
    least = RING + 1;
    any_event = 1'b0;
    redirect_least = 1'b0;
    squash_all = pn_isqa_valid && pn_isqa_all && !pn_itab_sweep;
    squash_event = squash_all || (pn_isqa_valid && !pn_isqa_all && pn_itrk_live_q[pn_isqa_tag]);
    squash_keep = pn_isqa_all ? takes : int'(TAG_W'(pn_isqa_tag - pn_itrk_head_q[TAG_W-1:0])) + 1;
    if (squash_event) begin
      any_event = 1'b1;
      least = squash_keep;
    end
    for (int port = 0; port < SLOTS; port++) begin
      automatic logic [TAG_W-1:0] tag = pn_ires_tag[port*TAG_W+:TAG_W];
      automatic int keep = int'(TAG_W'(tag - pn_itrk_head_q[TAG_W-1:0])) + 1;
      if (pn_ires_valid[port] && pn_ires_redirect[port] && pn_itrk_live_q[tag]) begin
        any_event = 1'b1;
        if (keep <= least) begin
          least = keep;
          redirect_least = 1'b1;
        end
      end
    end
    fix_age = int'(TAG_W'(pn_ircv_fix_tag - pn_itrk_head_q[TAG_W-1:0]));
  end

  // WINNER
  a_one_winner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pn_ircv_win_res, pn_ircv_win_squash}
  ));

  a_rollback :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_rollback == (pn_iflush || any_event));

  a_smallest :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pn_iflush && any_event |-> int'(pn_ircv_keep) == least);

  a_redirect_tie :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_fix_valid == (!pn_iflush && redirect_least));

  a_fix_smallest :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_fix_valid |-> fix_age + 1 == least && pn_itrk_live_q[pn_ircv_fix_tag]);

  a_flush_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_iflush |-> pn_ircv_rollback && int'(pn_ircv_keep) == takes && !pn_ircv_fix_valid &&
      !pn_ircv_room);

  a_keep_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_rollback |-> pn_ircv_keep <= pn_itrk_occ_q);

  // ROOM
  a_room_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) pn_itab_sweep |-> !pn_ircv_room);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_room == (!pn_iflush && !pn_itab_sweep && any_event &&
                       least - takes <= RING - 1));

  // HISTORY
  a_fold_of_history :
  assert property (@(posedge clk) disable iff (!rst_n) pn_ircv_fold_q == pn_itp_fold(
      pn_ircv_sph_q
  ));

  a_fold_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> pn_ircv_fold_q == $past(
      pn_ircv_fold_d
  ));

  a_flush_load :
  assert property (@(posedge clk) disable iff (!rst_n) pn_iflush |=> ##1 pn_ircv_sph_q == $past(
      pn_iupd_cph_q
  ));

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !pn_iflush && !$past(
      pn_iflush
  ) && !any_event && !pn_ireq_ind_p1 |=> $stable(
      pn_ircv_sph_q
  ));

  // From the second edge of a reset, because a reset that is low from the
  // start without a falling edge clears the registers only at the first edge.
  a_reset_clear :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> pn_ircv_sph_q == '0 && pn_ircv_fold_q == '0);

  // COVERAGE
  c_redirect_ties_squash :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_fix_valid && squash_event && int'(pn_ircv_keep) == squash_keep);

  c_two_redirects :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_fix_valid && &(pn_ires_valid & pn_ires_redirect));

  c_squash_all_commits :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_win_squash && squash_all && takes == SLOTS);

  c_flush_over_event :
  cover property (@(posedge clk) disable iff (!rst_n) pn_iflush && any_event);

  c_no_room :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_ircv_rollback && !pn_iflush && !pn_ircv_room);

endmodule

bind pn_ircv pn_ircv_chk #(
    .T0_W  (T0_W),
    .NT    (NT),
    .TAB_W (TAB_W),
    .RING_W(RING_W),
    .UQ_W  (UQ_W)
) u_pn_ircv_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .pn_ires_valid     (pn_ires_valid),
    .pn_ires_tag       (pn_ires_tag),
    .pn_ires_redirect  (pn_ires_redirect),
    .pn_isqa_valid     (pn_isqa_valid),
    .pn_isqa_all       (pn_isqa_all),
    .pn_isqa_tag       (pn_isqa_tag),
    .pn_iflush         (pn_iflush),
    .pn_itab_sweep     (pn_itab_sweep),
    .pn_itrk_head_q    (pn_itrk_head_q),
    .pn_itrk_occ_q     (pn_itrk_occ_q),
    .pn_itrk_live_q    (pn_itrk_live_q),
    .pn_itrk_cmt_take  (pn_itrk_cmt_take),
    .pn_ireq_ind_p1    (pn_ireq_ind_p1),
    .pn_iupd_cph_q     (pn_iupd_cph_q),
    .pn_ircv_sph_q     (pn_ircv_sph_q),
    .pn_ircv_fold_q    (pn_ircv_fold_q),
    .pn_ircv_fold_d    (pn_ircv_fold_d),
    .pn_ircv_rollback  (pn_ircv_rollback),
    .pn_ircv_keep      (pn_ircv_keep),
    .pn_ircv_room      (pn_ircv_room),
    .pn_ircv_fix_valid (pn_ircv_fix_valid),
    .pn_ircv_fix_tag   (pn_ircv_fix_tag),
    .pn_ircv_win_res   (pn_ircv_win_res),
    .pn_ircv_win_squash(pn_ircv_win_squash)
);
