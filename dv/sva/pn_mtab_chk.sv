module pn_mtab_chk #(
    parameter integer SLOTS  = 4,
    parameter integer SSIT_W = 12,
    parameter integer SSID_W = 7,
    parameter integer SQ_W   = 6,
    parameter integer VQ_W   = 2
) (
    clk,
    rst_n,
    pn_mcsr_enable,
    pn_mcsr_clear_req,
    pn_mreq_rd_en_d0,
    pn_mreq_index_d0,
    pn_mtab_set_d1,
    pn_mtab_ssid_d1,
    pn_mtrn_rd_en,
    pn_mtrn_wr_en,
    pn_mtrn_wr_word,
    pn_mtrn_wr_data,
    pn_mtrn_wr_mask,
    pn_mtrn_idle,
    pn_mtab_sweep_busy,
    pn_mtab_sweep_start,
    pn_mtab_sweep_done,
    pn_mtab_pending_q,
    pn_mtab_running_q,
    pn_mtab_wr_en,
    pn_mtab_wr_word,
    pn_mtab_wr_data,
    pn_mtab_wr_mask
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also sizes the other units.
  `include "pn_mdp_params.vh"
  // verilator lint_on UNUSEDPARAM

  input logic clk;
  input logic rst_n;
  input logic pn_mcsr_enable;
  input logic pn_mcsr_clear_req;
  input logic [SLOTS-1:0] pn_mreq_rd_en_d0;
  input logic [SLOTS*SSIT_W-1:0] pn_mreq_index_d0;
  input logic [SLOTS-1:0] pn_mtab_set_d1;
  input logic [SLOTS*SSID_W-1:0] pn_mtab_ssid_d1;
  input logic pn_mtrn_rd_en;
  input logic pn_mtrn_wr_en;
  input logic [WORD_AW-1:0] pn_mtrn_wr_word;
  input logic [WORD_W-1:0] pn_mtrn_wr_data;
  input logic [WORD_W-1:0] pn_mtrn_wr_mask;
  input logic pn_mtrn_idle;
  input logic pn_mtab_sweep_busy;
  input logic pn_mtab_sweep_start;
  input logic pn_mtab_sweep_done;
  input logic pn_mtab_pending_q;
  input logic pn_mtab_running_q;
  input logic pn_mtab_wr_en;
  input logic [WORD_AW-1:0] pn_mtab_wr_word;
  input logic [WORD_W-1:0] pn_mtab_wr_data;
  input logic [WORD_W-1:0] pn_mtab_wr_mask;

  localparam [WORD_AW-1:0] LAST_WORD = WORD_AW'(WORDS - 1);

  // Invalid entries of a training word
  function automatic logic invalid_entries_zero(input logic [WORD_W-1:0] word);
    for (int lane = 0; lane < LANES; lane++) begin
      if (!word[lane*ENTRY_W+ENTRY_W-1] && word[lane*ENTRY_W+:SSID_W] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  wire training_word_ok = invalid_entries_zero(pn_mtrn_wr_data);

  // Previous cycle
  logic running_before;
  logic go_before;
  logic done_before;
  logic busy_before;
  logic [WORD_AW-1:0] word_before;

  always_ff @(posedge clk) begin
    running_before <= pn_mtab_running_q;
    go_before <= pn_mtab_pending_q && pn_mtrn_idle;
    done_before <= pn_mtab_sweep_done;
    busy_before <= pn_mtab_sweep_busy;
    word_before <= pn_mtab_wr_word;
  end

  // TRAINING INTERFACE
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) pn_mtrn_idle |-> !pn_mtrn_rd_en && !pn_mtrn_wr_en);

  a_no_start_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mtrn_idle ##1 pn_mtab_sweep_busy |-> pn_mtrn_idle);

  a_training_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mtrn_wr_en |-> pn_mtrn_wr_mask != '0 && training_word_ok);

  // WRITE PORT
  a_writes_never_meet :
  assert property (@(posedge clk) disable iff (!rst_n) pn_mtab_running_q |-> !pn_mtrn_wr_en);

  a_no_training_read_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) pn_mtab_running_q |-> !pn_mtrn_rd_en);

  a_training_write_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pn_mtab_running_q |-> pn_mtab_wr_en == pn_mtrn_wr_en &&
      (!pn_mtrn_wr_en || pn_mtab_wr_word == pn_mtrn_wr_word && pn_mtab_wr_data == pn_mtrn_wr_data &&
       pn_mtab_wr_mask == pn_mtrn_wr_mask));

  // SWEEP
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mtab_sweep_busy == (pn_mtab_pending_q || pn_mtab_running_q));

  // A reset that is low from time 0 has no falling edge and clears the
  // flops only at the first clock edge.
  a_pending_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> pn_mtab_pending_q && !pn_mtab_running_q);

  a_reset_sweep_first_write :
  assert property (@(posedge clk) !rst_n ##1 rst_n && pn_mtrn_idle |=> pn_mtab_sweep_start);

  a_sweep_writes_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mtab_running_q |-> pn_mtab_wr_en && pn_mtab_wr_data == '0 && pn_mtab_wr_mask == '1);

  a_sweep_starts_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mtab_running_q && !running_before |-> pn_mtab_sweep_start && go_before);

  a_start_at_word_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mtab_sweep_start |-> pn_mtab_running_q && pn_mtab_wr_word == '0);

  a_sweep_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mtab_running_q && !pn_mtab_sweep_done |=> pn_mtab_running_q &&
      pn_mtab_wr_word == word_before + 1'b1);

  a_done_at_last_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mtab_sweep_done |-> pn_mtab_running_q && pn_mtab_wr_word == LAST_WORD);

  a_sweep_ends :
  assert property (@(posedge clk) disable iff (!rst_n) pn_mtab_sweep_done |=> !pn_mtab_running_q);

  a_busy_start_to_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mtab_running_q || pn_mtab_sweep_start || pn_mtab_sweep_done |-> pn_mtab_sweep_busy);

  a_busy_falls_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_before && !pn_mtab_sweep_busy |-> done_before);

  a_request_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mcsr_clear_req && !pn_mtab_sweep_busy |=> pn_mtab_pending_q);

  a_request_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mcsr_clear_req && pn_mtab_running_q |=> !pn_mtab_pending_q);

  // LOOKUP
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pn_mtab_set_d1, pn_mtab_ssid_d1, pn_mtab_sweep_busy, pn_mtab_sweep_start, pn_mtab_sweep_done}
  ));

  a_lookup_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pn_mcsr_enable || pn_mtab_running_q |=> pn_mtab_set_d1 == '0 && pn_mtab_ssid_d1 == '0);

  a_unread_no_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mreq_rd_en_d0 == '0 |=> pn_mtab_set_d1 == '0);

  // COVERAGE
  c_bypass_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_mreq_rd_en_d0[0] && pn_mcsr_enable && pn_mtrn_wr_en &&
      pn_mtrn_wr_word == pn_mreq_index_d0[LANE_W+:WORD_AW]);

  c_bypass_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_mreq_rd_en_d0[SLOTS-1] && pn_mcsr_enable && pn_mtrn_wr_en &&
      pn_mtrn_wr_word == pn_mreq_index_d0[(SLOTS-1)*SSIT_W+LANE_W+:WORD_AW]);

  c_request_while_pending :
  cover property (@(posedge clk) disable iff (!rst_n) pn_mcsr_clear_req && pn_mtab_pending_q);

  c_request_while_running :
  cover property (@(posedge clk) disable iff (!rst_n) pn_mcsr_clear_req && pn_mtab_running_q);

  c_sweep_waits_for_training :
  cover property (@(posedge clk) disable iff (!rst_n) pn_mtab_pending_q && !pn_mtrn_idle);

endmodule

bind pn_mtab pn_mtab_chk #(
    .SLOTS (SLOTS),
    .SSIT_W(SSIT_W),
    .SSID_W(SSID_W),
    .SQ_W  (SQ_W),
    .VQ_W  (VQ_W)
) u_pn_mtab_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .pn_mcsr_enable     (pn_mcsr_enable),
    .pn_mcsr_clear_req  (pn_mcsr_clear_req),
    .pn_mreq_rd_en_d0   (pn_mreq_rd_en_d0),
    .pn_mreq_index_d0   (pn_mreq_index_d0),
    .pn_mtab_set_d1     (pn_mtab_set_d1),
    .pn_mtab_ssid_d1    (pn_mtab_ssid_d1),
    .pn_mtrn_rd_en      (pn_mtrn_rd_en),
    .pn_mtrn_wr_en      (pn_mtrn_wr_en),
    .pn_mtrn_wr_word    (pn_mtrn_wr_word),
    .pn_mtrn_wr_data    (pn_mtrn_wr_data),
    .pn_mtrn_wr_mask    (pn_mtrn_wr_mask),
    .pn_mtrn_idle       (pn_mtrn_idle),
    .pn_mtab_sweep_busy (pn_mtab_sweep_busy),
    .pn_mtab_sweep_start(pn_mtab_sweep_start),
    .pn_mtab_sweep_done (pn_mtab_sweep_done),
    .pn_mtab_pending_q  (pn_mtab_pending_q),
    .pn_mtab_running_q  (pn_mtab_running_q),
    .pn_mtab_wr_en      (pn_mtab_wr_en),
    .pn_mtab_wr_word    (pn_mtab_wr_word),
    .pn_mtab_wr_data    (pn_mtab_wr_data),
    .pn_mtab_wr_mask    (pn_mtab_wr_mask)
);
