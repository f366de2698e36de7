module pn_mcsr_chk #(
    parameter integer SLOTS  = 4,
    parameter integer SSIT_W = 12,
    parameter integer SSID_W = 7,
    parameter integer SQ_W   = 6,
    parameter integer VQ_W   = 2
) (
    clk,
    rst_n,
    pn_mapb_psel,
    pn_mapb_penable,
    pn_mapb_pwrite,
    pn_mapb_paddr,
    pn_mapb_pwdata,
    pn_mapb_prdata,
    pn_mapb_pready,
    pn_mapb_pslverr,
    pn_mrsp_valid_d2,
    pn_mrsp_slot_valid_d2,
    pn_mrsp_wait_d2,
    pn_mreq_store_d2,
    pn_mvio_valid,
    pn_mvio_ready,
    pn_mtab_sweep_busy,
    pn_mtab_sweep_start,
    pn_mtab_sweep_done,
    pn_mtrn_level,
    pn_mcsr_enable,
    pn_mcsr_clear_req,
    pn_mcsr_count_q,
    pn_mcsr_log2_q,
    pn_mcsr_busy_d,
    pn_mcsr_level_d
);

  `include "pn_mdp_params.vh"

  localparam integer COUNTERS = 7;

  input logic clk;
  input logic rst_n;
  input logic pn_mapb_psel;
  input logic pn_mapb_penable;
  input logic pn_mapb_pwrite;
  input logic [APB_AW-1:0] pn_mapb_paddr;
  input logic [APB_DW-1:0] pn_mapb_pwdata;
  input logic [APB_DW-1:0] pn_mapb_prdata;
  input logic pn_mapb_pready;
  input logic pn_mapb_pslverr;
  input logic pn_mrsp_valid_d2;
  input logic [SLOTS-1:0] pn_mrsp_slot_valid_d2;
  input logic [SLOTS-1:0] pn_mrsp_wait_d2;
  input logic [SLOTS-1:0] pn_mreq_store_d2;
  input logic pn_mvio_valid;
  input logic pn_mvio_ready;
  input logic pn_mtab_sweep_busy;
  input logic pn_mtab_sweep_start;
  input logic pn_mtab_sweep_done;
  input logic [VQ_W:0] pn_mtrn_level;
  input logic pn_mcsr_enable;
  input logic pn_mcsr_clear_req;
  input logic [COUNTERS*APB_DW-1:0] pn_mcsr_count_q;
  input logic [LOG2_W-1:0] pn_mcsr_log2_q;
  input logic pn_mcsr_busy_d;
  input logic [VQ_W:0] pn_mcsr_level_d;

  localparam logic [31:0] CONFIG_EXPECTED = 32'(SSIT_W) << 16 | 32'(VQ_W) << 12 |
      32'(SSID_W) << 8 | 32'(SQ_W) << 4 | 32'(SLOTS);

  wire access = pn_mapb_psel && pn_mapb_penable;
  wire done = access && pn_mapb_pready;
  wire read_done = done && !pn_mapb_pwrite;
  wire write_done = done && pn_mapb_pwrite;
  wire counter_address = pn_mapb_paddr inside {[12'h010 : 12'h028]} && pn_mapb_paddr[1:0] == 2'b00;
  wire mapped = pn_mapb_paddr inside {12'h000, 12'h004, 12'h008, 12'h00C} || counter_address;
  wire [2:0] counter_index = counter_address ? 3'((pn_mapb_paddr - 12'h010) >> 2) : 3'd0;
  wire [APB_DW-1:0] selected_count = pn_mcsr_count_q[counter_index*APB_DW+:APB_DW];
  wire ctrl_write = write_done && pn_mapb_paddr == 12'h000;
  wire log2_write = write_done && pn_mapb_paddr == 12'h004;

  // Events by counter, in address order
  wire [SLOTS-1:0] answered = {SLOTS{pn_mrsp_valid_d2}} & pn_mrsp_slot_valid_d2;
  wire [COUNTERS-1:0][7:0] events = {
    8'(pn_mtab_sweep_start),
    8'(pn_mvio_valid && !pn_mvio_ready && pn_mapb_pready),
    8'(pn_mvio_valid && pn_mvio_ready),
    8'($countones(answered & pn_mreq_store_d2 & pn_mrsp_wait_d2)),
    8'($countones(answered & ~pn_mreq_store_d2 & pn_mrsp_wait_d2)),
    8'($countones(answered & pn_mreq_store_d2)),
    8'($countones(answered & ~pn_mreq_store_d2))
  };

  // CLEAR INTERVAL
  // The restart of the current cycle counts, so an interval never ends in a
  // cycle with a restart.
  longint unsigned cycle;
  longint unsigned last_restart;
  bit restarted;
  wire restart = log2_write || pn_mtab_sweep_done;
  wire interval_due = restarted && !restart && pn_mcsr_log2_q != 0 &&
      cycle - last_restart == (64'd1 << pn_mcsr_log2_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      restarted <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (restart) begin
        restarted <= 1'b1;
        last_restart <= cycle;
      end
    end
  end

  // The first edge is left out, because from a random start the flops take
  // a reset that was low before time zero only at that edge.
  bit after_first_edge;
  always @(posedge clk) after_first_edge <= 1'b1;

  // MASTER SIDE
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pn_mapb_penable |-> pn_mapb_psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_mapb_psel && !pn_mapb_penable |=> pn_mapb_psel && pn_mapb_penable);

  a_request_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_mapb_psel && !(pn_mapb_penable && pn_mapb_pready) |=>
      $stable(
      {pn_mapb_paddr, pn_mapb_pwrite}
  ) && (!pn_mapb_pwrite || $stable(
      pn_mapb_pwdata
  )));

  // READY
  a_ready_low_in_reset :
  assert property (@(posedge clk) after_first_edge && !rst_n |-> !pn_mapb_pready);

  a_ready_low_first_cycle :
  assert property (@(posedge clk) after_first_edge && rst_n && !$past(rst_n) |-> !pn_mapb_pready);

  a_ready_high_after :
  assert property (@(posedge clk) rst_n === 1'b1 && $past(rst_n) === 1'b1 |-> pn_mapb_pready);

  // RESPONSE
  a_zero_in_reset :
  assert property (@(posedge clk)
      after_first_edge && !rst_n |-> !pn_mapb_pslverr && pn_mapb_prdata == '0 &&
      pn_mcsr_enable && !pn_mcsr_clear_req);

  a_error_in_completion :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pn_mapb_pslverr |-> done);

  a_error_unmapped :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) done |-> pn_mapb_pslverr == !mapped);

  a_data_in_read_only :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_mapb_prdata != '0 |-> read_done && mapped);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {pn_mapb_prdata, pn_mapb_pready, pn_mapb_pslverr, pn_mcsr_enable, pn_mcsr_clear_req}
  ));

  // READ DATA
  // A transfer that waited after reset was captured at the start of its
  // access phase, one cycle before it completes.
  logic setup_before;
  always @(posedge clk) setup_before <= pn_mapb_psel && !pn_mapb_penable;
  wire waited = !setup_before;

  a_read_ctrl :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read_done && pn_mapb_paddr == 12'h000 |-> pn_mapb_prdata == 32'(pn_mcsr_enable));

  a_read_log2 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read_done && pn_mapb_paddr == 12'h004 |-> pn_mapb_prdata == 32'(pn_mcsr_log2_q));

  a_read_config :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read_done && pn_mapb_paddr == 12'h00C |-> pn_mapb_prdata == CONFIG_EXPECTED);

  a_read_status :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read_done && pn_mapb_paddr == 12'h008 |->
      pn_mapb_prdata == (waited ? $past(
      32'(pn_mtrn_level) << 8 | 32'(pn_mtab_sweep_busy)
  ) : (32'(pn_mtrn_level) << 8 | 32'(pn_mtab_sweep_busy))));

  a_read_counter :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read_done && counter_address |->
      pn_mapb_prdata == (waited ? $past(
      selected_count
  ) : selected_count));

  // CONTROL
  a_ctrl_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      ctrl_write |=> pn_mcsr_enable == $past(
      pn_mapb_pwdata[0]
  ));

  a_ctrl_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && !ctrl_write |=> $stable(
      pn_mcsr_enable
  ));

  a_log2_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_mcsr_log2_q == 0 || (pn_mcsr_log2_q >= LOG2_MIN && pn_mcsr_log2_q <= LOG2_MAX));

  a_log2_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      log2_write |=> pn_mcsr_log2_q == ($past(
      pn_mapb_pwdata[4:0]
  ) == 0 ? 5'd0 : $past(
      pn_mapb_pwdata[4:0]
  ) < 10 ? 5'd10 : $past(
      pn_mapb_pwdata[4:0]
  ) > 30 ? 5'd30 : $past(
      pn_mapb_pwdata[4:0]
  )));

  a_log2_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && !log2_write |=> $stable(
      pn_mcsr_log2_q
  ));

  // CLEAR REQUEST
  a_clear_only_when_due :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_mcsr_clear_req |-> interval_due || ($past(
      rst_n
  ) && $past(
      ctrl_write && pn_mapb_pwdata[1]
  )));

  a_clear_after_ctrl :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      ctrl_write && pn_mapb_pwdata[1] |=> pn_mcsr_clear_req);

  a_clear_when_due :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) interval_due |-> pn_mcsr_clear_req);

  // COUNTERS
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    localparam logic [11:0] ADDRESS = 12'h010 + 12'(4 * counter);

    a_clear :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        rst_n && write_done && pn_mapb_paddr == ADDRESS |=> pn_mcsr_count_q[counter*APB_DW+:APB_DW] == '0);

    // The sampled reset keeps out the edge that releases it.
    a_count :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        rst_n && !(write_done && pn_mapb_paddr == ADDRESS) |=> pn_mcsr_count_q[counter*APB_DW+:APB_DW] == 32'($past(
        pn_mcsr_count_q[counter*APB_DW+:APB_DW]
    ) + $past(
        events[counter]
    )));

    a_step :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n |=> 32'(pn_mcsr_count_q[counter*APB_DW+:APB_DW] - $past(
        pn_mcsr_count_q[counter*APB_DW+:APB_DW]
    )) <= SLOTS || pn_mcsr_count_q[counter*APB_DW+:APB_DW] == '0);

    c_clear_with_event :
    cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
        write_done && pn_mapb_paddr == ADDRESS && events[counter] != 0);
  end

  // STATUS LOOKAHEAD
  a_busy_follows :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> pn_mtab_sweep_busy == $past(
      pn_mcsr_busy_d
  ));

  a_level_follows :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> pn_mtrn_level == $past(
      pn_mcsr_level_d
  ));

  // COVERAGE
  c_read_error :
  cover property (@(posedge clk) read_done && pn_mapb_pslverr);
  c_back_to_back :
  cover property (@(posedge clk) done ##1 pn_mapb_psel && !pn_mapb_penable);
  c_wait_after_reset :
  cover property (@(posedge clk) access && !pn_mapb_pready && rst_n);
  c_interval :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) interval_due && !pn_mtab_sweep_busy);
  c_interval_dropped :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) interval_due && pn_mtab_sweep_busy);
  c_write_beats_interval :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      log2_write && pn_mcsr_log2_q != 0 && restarted &&
      cycle - last_restart == (64'd1 << pn_mcsr_log2_q));

endmodule

bind pn_mcsr pn_mcsr_chk #(
    .SLOTS (SLOTS),
    .SSIT_W(SSIT_W),
    .SSID_W(SSID_W),
    .SQ_W  (SQ_W),
    .VQ_W  (VQ_W)
) u_pn_mcsr_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pn_mapb_psel         (pn_mapb_psel),
    .pn_mapb_penable      (pn_mapb_penable),
    .pn_mapb_pwrite       (pn_mapb_pwrite),
    .pn_mapb_paddr        (pn_mapb_paddr),
    .pn_mapb_pwdata       (pn_mapb_pwdata),
    .pn_mapb_prdata       (pn_mapb_prdata),
    .pn_mapb_pready       (pn_mapb_pready),
    .pn_mapb_pslverr      (pn_mapb_pslverr),
    .pn_mrsp_valid_d2     (pn_mrsp_valid_d2),
    .pn_mrsp_slot_valid_d2(pn_mrsp_slot_valid_d2),
    .pn_mrsp_wait_d2      (pn_mrsp_wait_d2),
    .pn_mreq_store_d2     (pn_mreq_store_d2),
    .pn_mvio_valid        (pn_mvio_valid),
    .pn_mvio_ready        (pn_mvio_ready),
    .pn_mtab_sweep_busy   (pn_mtab_sweep_busy),
    .pn_mtab_sweep_start  (pn_mtab_sweep_start),
    .pn_mtab_sweep_done   (pn_mtab_sweep_done),
    .pn_mtrn_level        (pn_mtrn_level),
    .pn_mcsr_enable       (pn_mcsr_enable),
    .pn_mcsr_clear_req    (pn_mcsr_clear_req),
    .pn_mcsr_count_q      (pn_mcsr_count_q),
    .pn_mcsr_log2_q       (pn_mcsr_log2_q),
    .pn_mcsr_busy_d       (pn_mcsr_busy_d),
    .pn_mcsr_level_d      (pn_mcsr_level_d)
);
