module pn_mtrn_chk #(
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
    pn_mcsr_enable,
    pn_mtab_sweep_busy,
    pn_mtrn_rd_en,
    pn_mtrn_wr_en,
    pn_mtrn_wr_data,
    pn_mtrn_wr_mask,
    pn_mtrn_idle,
    pn_mtrn_level,
    pn_mtrn_valid_s1,
    pn_mtrn_valid_s2,
    pn_mtrn_load_set_s2,
    pn_mtrn_store_set_s2,
    pn_mtrn_load_id_s2,
    pn_mtrn_store_id_s2,
    pn_mtrn_same_index_s2,
    pn_mtrn_same_word_s2,
    pn_mtrn_load_now_s1,
    pn_mtrn_load_prev_s1,
    pn_mtrn_load_now_s2,
    pn_mtrn_store_now_s2,
    pn_mtrn_store_prev_s2
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also sizes the dispatch side and the registers.
  `include "pn_mdp_params.vh"
  // verilator lint_on UNUSEDPARAM

  input logic clk;
  input logic rst_n;
  input logic pn_mvio_valid;
  input logic pn_mvio_ready;
  input logic pn_mcsr_enable;
  input logic pn_mtab_sweep_busy;
  input logic pn_mtrn_rd_en;
  input logic pn_mtrn_wr_en;
  input logic [WORD_W-1:0] pn_mtrn_wr_data;
  input logic [WORD_W-1:0] pn_mtrn_wr_mask;
  input logic pn_mtrn_idle;
  input logic [VQ_W:0] pn_mtrn_level;

  // merge and forwarding, for the covers
  input logic pn_mtrn_valid_s1;
  input logic pn_mtrn_valid_s2;
  input logic pn_mtrn_load_set_s2;
  input logic pn_mtrn_store_set_s2;
  input logic [SSID_W-1:0] pn_mtrn_load_id_s2;
  input logic [SSID_W-1:0] pn_mtrn_store_id_s2;
  input logic pn_mtrn_same_index_s2;
  input logic pn_mtrn_same_word_s2;
  input logic pn_mtrn_load_now_s1;
  input logic pn_mtrn_load_prev_s1;
  input logic pn_mtrn_load_now_s2;
  input logic pn_mtrn_store_now_s2;
  input logic pn_mtrn_store_prev_s2;

  // STARTS
  // A start is seen one cycle late, in the drop of the level that the pushes
  // do not explain. started[k] marks a start k cycles ago.
  wire push = pn_mvio_valid && pn_mvio_ready && pn_mcsr_enable;
  logic [VQ_W:0] level_past;
  logic push_past;
  logic busy_past;
  logic idle_past;
  logic rd_en_past;
  logic out_of_reset;  // one edge out of reset
  logic running;  // the sweep has started
  logic [5:2] started_q;

  wire [5:1] started = {started_q, int'(level_past) + int'(push_past) - int'(pn_mtrn_level) == 1};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_past <= '0;
      push_past <= 1'b0;
      busy_past <= 1'b0;
      idle_past <= 1'b1;
      rd_en_past <= 1'b0;
      out_of_reset <= 1'b0;
      running <= 1'b0;
      started_q <= '0;
    end else begin
      level_past <= pn_mtrn_level;
      push_past <= push;
      busy_past <= pn_mtab_sweep_busy;
      idle_past <= pn_mtrn_idle;
      rd_en_past <= pn_mtrn_rd_en;
      out_of_reset <= 1'b1;
      running <= pn_mtab_sweep_busy && (running || pn_mtrn_idle);
      started_q <= started[4:1];
    end
  end

  // LANES OF A WRITE
  logic lanes_whole;
  logic lanes_valid;
  int   lanes;

  always_comb begin
    lanes_whole = 1'b1;
    lanes_valid = 1'b1;
    lanes = 0;
    for (int k = 0; k < LANES; k++) begin
      if (pn_mtrn_wr_mask[k*ENTRY_W+:ENTRY_W] == '1) begin
        lanes++;
        if (!pn_mtrn_wr_data[k*ENTRY_W+ENTRY_W-1]) lanes_valid = 1'b0;
      end else if (pn_mtrn_wr_mask[k*ENTRY_W+:ENTRY_W] != '0) begin
        lanes_whole = 1'b0;
      end
    end
  end

  // QUEUE
  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) pn_mtrn_level <= (VQ_W + 1)'(VQ));

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(level_past) + int'(push_past) - int'(pn_mtrn_level) inside {0, 1});

  a_no_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n) started[1] |-> level_past != '0);

  a_push_into_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> pn_mtrn_level < (VQ_W + 1)'(VQ));

  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mvio_ready == (out_of_reset && pn_mtrn_level < (VQ_W + 1)'(VQ)));

  // A flop that starts with its reset already low sees no edge on it, and
  // simulation clears it only at the first clock edge.
  bit after_first_edge;
  always @(posedge clk) after_first_edge <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk)
      after_first_edge && !rst_n |-> !pn_mvio_ready && !pn_mtrn_wr_en && pn_mtrn_level == '0);

  // STARTS AND OCCUPANCY
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) started[1] |-> !started[2]);

  a_start_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) started[1] |-> !busy_past);

  a_idle_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset |-> idle_past == (started == '0));

  a_read_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && rd_en_past |-> started[1] || started[2]);

  // WRITES
  a_idle_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) pn_mtrn_idle |-> !pn_mtrn_wr_en);

  a_no_write_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> !pn_mtrn_wr_en);

  a_write_slots :
  assert property (@(posedge clk) disable iff (!rst_n) pn_mtrn_wr_en |-> started[3] || started[4]);

  a_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) pn_mtrn_wr_en && started[4] |-> $past(
      pn_mtrn_wr_en
  ));

  a_mask_whole_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_mtrn_wr_en |-> lanes_whole && lanes inside {1, 2});

  a_written_lanes_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pn_mtrn_wr_en |-> lanes_valid);

  // COVERAGE
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) pn_mtrn_level == (VQ_W + 1)'(VQ));

  c_ready_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && pn_mvio_valid && !pn_mvio_ready);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) started[1] && started[3] && started[5]);

  c_held_by_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) pn_mtab_sweep_busy && pn_mtrn_level != '0);

  c_two_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) pn_mtrn_wr_en && lanes == 2);

  c_merge_new :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_mtrn_valid_s2 && !pn_mtrn_same_index_s2 && !pn_mtrn_load_set_s2 && !pn_mtrn_store_set_s2);

  c_merge_copy_load :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_mtrn_valid_s2 && pn_mtrn_load_set_s2 && !pn_mtrn_store_set_s2);

  c_merge_copy_store :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_mtrn_valid_s2 && !pn_mtrn_load_set_s2 && pn_mtrn_store_set_s2);

  c_merge_load_larger :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_mtrn_valid_s2 && pn_mtrn_load_set_s2 && pn_mtrn_store_set_s2 &&
      pn_mtrn_load_id_s2 > pn_mtrn_store_id_s2);

  c_merge_store_larger :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_mtrn_valid_s2 && pn_mtrn_load_set_s2 && pn_mtrn_store_set_s2 &&
      pn_mtrn_load_id_s2 < pn_mtrn_store_id_s2);

  c_merge_same_set :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_mtrn_valid_s2 && !pn_mtrn_same_index_s2 && pn_mtrn_load_set_s2 && pn_mtrn_store_set_s2 &&
      pn_mtrn_load_id_s2 == pn_mtrn_store_id_s2);

  c_same_word :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_mtrn_valid_s2 && pn_mtrn_same_word_s2 && !pn_mtrn_same_index_s2);

  c_same_index_new :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_mtrn_valid_s2 && pn_mtrn_same_index_s2 && !pn_mtrn_load_set_s2);

  c_same_index_set :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_mtrn_valid_s2 && pn_mtrn_same_index_s2 && pn_mtrn_load_set_s2);

  // A write in s is the second write of the violation before the previous
  // one when it started in s - 4.
  c_forward_before :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_mtrn_valid_s1 && pn_mtrn_load_prev_s1 && started[5]);

  c_forward_load_s1 :
  cover property (@(posedge clk) disable iff (!rst_n) pn_mtrn_valid_s1 && pn_mtrn_load_now_s1);

  c_forward_load_merge :
  cover property (@(posedge clk) disable iff (!rst_n) pn_mtrn_valid_s2 && pn_mtrn_load_now_s2);

  c_forward_store_prev :
  cover property (@(posedge clk) disable iff (!rst_n) pn_mtrn_valid_s2 && pn_mtrn_store_prev_s2);

  c_forward_store_merge :
  cover property (@(posedge clk) disable iff (!rst_n) pn_mtrn_valid_s2 && pn_mtrn_store_now_s2);

endmodule

bind pn_mtrn pn_mtrn_chk #(
    .SLOTS (SLOTS),
    .SSIT_W(SSIT_W),
    .SSID_W(SSID_W),
    .SQ_W  (SQ_W),
    .VQ_W  (VQ_W)
) u_pn_mtrn_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pn_mvio_valid        (pn_mvio_valid),
    .pn_mvio_ready        (pn_mvio_ready),
    .pn_mcsr_enable       (pn_mcsr_enable),
    .pn_mtab_sweep_busy   (pn_mtab_sweep_busy),
    .pn_mtrn_rd_en        (pn_mtrn_rd_en),
    .pn_mtrn_wr_en        (pn_mtrn_wr_en),
    .pn_mtrn_wr_data      (pn_mtrn_wr_data),
    .pn_mtrn_wr_mask      (pn_mtrn_wr_mask),
    .pn_mtrn_idle         (pn_mtrn_idle),
    .pn_mtrn_level        (pn_mtrn_level),
    .pn_mtrn_valid_s1     (pn_mtrn_valid_s1),
    .pn_mtrn_valid_s2     (pn_mtrn_valid_s2),
    .pn_mtrn_load_set_s2  (pn_mtrn_load_set_s2),
    .pn_mtrn_store_set_s2 (pn_mtrn_store_set_s2),
    .pn_mtrn_load_id_s2   (pn_mtrn_load_id_s2),
    .pn_mtrn_store_id_s2  (pn_mtrn_store_id_s2),
    .pn_mtrn_same_index_s2(pn_mtrn_same_index_s2),
    .pn_mtrn_same_word_s2 (pn_mtrn_same_word_s2),
    .pn_mtrn_load_now_s1  (pn_mtrn_load_now_s1),
    .pn_mtrn_load_prev_s1 (pn_mtrn_load_prev_s1),
    .pn_mtrn_load_now_s2  (pn_mtrn_load_now_s2),
    .pn_mtrn_store_now_s2 (pn_mtrn_store_now_s2),
    .pn_mtrn_store_prev_s2(pn_mtrn_store_prev_s2)
);
