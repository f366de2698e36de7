module pn_icsr_chk #(
    parameter integer T0_W   = 9,
    parameter integer NT     = 4,
    parameter integer TAB_W  = 8,
    parameter integer RING_W = 5,
    parameter integer UQ_W   = 3
) (
    clk,
    rst_n,
    pn_iapb_psel,
    pn_iapb_penable,
    pn_iapb_pwrite,
    pn_iapb_paddr,
    pn_iapb_pwdata,
    pn_iapb_prdata,
    pn_iapb_pready,
    pn_iapb_pslverr,
    pn_icsr_enable,
    pn_itab_sweep,
    pn_iupd_level_q,
    pn_irsp_slot_valid_p2,
    pn_irsp_hit_p2,
    pn_itrk_cmt_take,
    pn_iupd_misp_t1,
    pn_icmt_valid,
    pn_icmt_ready,
    pn_icsr_count_q,
    pn_icsr_sweep_d,
    pn_icsr_level_d
);

  `include "pn_itp_params.vh"

  localparam integer COUNTERS = 5;

  input logic clk;
  input logic rst_n;
  input logic pn_iapb_psel;
  input logic pn_iapb_penable;
  input logic pn_iapb_pwrite;
  input logic [APB_AW-1:0] pn_iapb_paddr;
  input logic [APB_DW-1:0] pn_iapb_pwdata;
  input logic [APB_DW-1:0] pn_iapb_prdata;
  input logic pn_iapb_pready;
  input logic pn_iapb_pslverr;
  input logic pn_icsr_enable;
  input logic pn_itab_sweep;
  input logic [UQ_W:0] pn_iupd_level_q;
  input logic pn_irsp_slot_valid_p2;
  input logic pn_irsp_hit_p2;
  input logic [SLOTS-1:0] pn_itrk_cmt_take;
  input logic [SLOTS-1:0] pn_iupd_misp_t1;
  input logic [SLOTS-1:0] pn_icmt_valid;
  input logic pn_icmt_ready;
  input logic [COUNTERS*APB_DW-1:0] pn_icsr_count_q;
  input logic pn_icsr_sweep_d;
  input logic [UQ_W:0] pn_icsr_level_d;

  localparam logic [31:0] CONFIG_EXPECTED = 32'(UQ_W) << 16 | 32'(RING_W) << 12 | 32'(NT) << 8 |
      32'(TAB_W) << 4 | 32'(T0_W);

  wire access = pn_iapb_psel && pn_iapb_penable;
  wire done = access && pn_iapb_pready;
  wire read_done = done && !pn_iapb_pwrite;
  wire write_done = done && pn_iapb_pwrite;
  wire mapped = pn_iapb_paddr inside {12'h000, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018,
                                      12'h01C, 12'h020};
  wire counter_address = pn_iapb_paddr inside {12'h010, 12'h014, 12'h018, 12'h01C, 12'h020};
  wire [2:0] counter_index = counter_address ? 3'((pn_iapb_paddr - 12'h010) >> 2) : 3'd0;
  wire [APB_DW-1:0] selected_count = pn_icsr_count_q[counter_index*APB_DW+:APB_DW];

  // Events by counter, in address order, two bits each. Takes and stalls
  // count one cycle after the commit cycle.
  logic [SLOTS-1:0] take_before;
  logic stall_before;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_before  <= '0;
      stall_before <= 1'b0;
    end else begin
      take_before  <= pn_itrk_cmt_take;
      stall_before <= pn_icmt_valid[0] && !pn_icmt_ready;
    end
  end

  wire [2*COUNTERS-1:0] events = {
    2'(stall_before),
    2'(pn_iupd_misp_t1[0]) + 2'(pn_iupd_misp_t1[1]),
    2'(take_before[0]) + 2'(take_before[1]),
    2'(pn_irsp_slot_valid_p2 && pn_irsp_hit_p2),
    2'(pn_irsp_slot_valid_p2)
  };

  // The first edge is left out, because from a random start the flops take
  // a reset that was low before time zero only at that edge.
  bit after_first_edge;
  always @(posedge clk) after_first_edge <= 1'b1;

  // MASTER SIDE
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pn_iapb_penable |-> pn_iapb_psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_iapb_psel && !pn_iapb_penable |=> pn_iapb_psel && pn_iapb_penable);

  a_request_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_iapb_psel && !(pn_iapb_penable && pn_iapb_pready) |=>
      $stable(
      {pn_iapb_paddr, pn_iapb_pwrite}
  ) && (!pn_iapb_pwrite || $stable(
      pn_iapb_pwdata
  )));

  // READY
  a_ready_low_in_reset :
  assert property (@(posedge clk) after_first_edge && !rst_n |-> !pn_iapb_pready);

  a_ready_low_first_cycle :
  assert property (@(posedge clk) after_first_edge && rst_n && !$past(rst_n) |-> !pn_iapb_pready);

  a_ready_high_after :
  assert property (@(posedge clk) rst_n === 1'b1 && $past(rst_n) === 1'b1 |-> pn_iapb_pready);

  // RESPONSE
  a_zero_in_reset :
  assert property (@(posedge clk)
      after_first_edge && !rst_n |-> !pn_iapb_pslverr && pn_iapb_prdata == '0 && pn_icsr_enable);

  a_error_in_completion :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pn_iapb_pslverr |-> done);

  a_error_unmapped :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) done |-> pn_iapb_pslverr == !mapped);

  a_data_in_read_only :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_iapb_prdata != '0 |-> read_done && mapped);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {pn_iapb_prdata, pn_iapb_pready, pn_iapb_pslverr, pn_icsr_enable}
  ));

  // READ DATA
  // A transfer that waited after reset was captured at the start of its
  // access phase, one cycle before it completes.
  logic setup_before;
  always @(posedge clk) setup_before <= pn_iapb_psel && !pn_iapb_penable;
  wire waited = !setup_before;

  a_read_ctrl :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read_done && pn_iapb_paddr == 12'h000 |-> pn_iapb_prdata == 32'(pn_icsr_enable));

  a_read_config :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read_done && pn_iapb_paddr == 12'h00C |-> pn_iapb_prdata == CONFIG_EXPECTED);

  a_read_status :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read_done && pn_iapb_paddr == 12'h008 && !waited |->
      pn_iapb_prdata == (32'(pn_iupd_level_q) << 8 | 32'(pn_itab_sweep)));

  a_read_counter :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read_done && counter_address |->
      pn_iapb_prdata == (waited ? $past(
      selected_count
  ) : selected_count));

  // CONTROL
  a_ctrl_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      done && pn_iapb_pwrite && pn_iapb_paddr == 12'h000 |=> pn_icsr_enable == $past(
      pn_iapb_pwdata[0]
  ));

  a_ctrl_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !(done && pn_iapb_pwrite && pn_iapb_paddr == 12'h000) |=> $stable(
      pn_icsr_enable
  ));

  // COUNTERS
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    localparam logic [11:0] ADDRESS = 12'h010 + 12'(4 * counter);

    a_clear :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        rst_n && write_done && pn_iapb_paddr == ADDRESS |=> pn_icsr_count_q[counter*APB_DW+:APB_DW] == '0);

    // The sampled reset keeps out the edge that releases it.
    a_count :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        rst_n && !(write_done && pn_iapb_paddr == ADDRESS) |=> pn_icsr_count_q[counter*APB_DW+:APB_DW] ==
        32'($past(
        pn_icsr_count_q[counter*APB_DW+:APB_DW]
    ) + $past(
        events[2*counter+:2]
    )));

    c_clear_with_event :
    cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
        write_done && pn_iapb_paddr == ADDRESS && events[2*counter+:2] != 0);
  end

  // STATUS LOOKAHEAD
  a_sweep_follows :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> pn_itab_sweep == $past(
      pn_icsr_sweep_d
  ));

  a_level_follows :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> pn_iupd_level_q == $past(
      pn_icsr_level_d
  ));

  // COVERAGE
  c_read_error :
  cover property (@(posedge clk) read_done && pn_iapb_pslverr);
  c_back_to_back :
  cover property (@(posedge clk) done ##1 pn_iapb_psel && !pn_iapb_penable);
  c_wait_after_reset :
  cover property (@(posedge clk) access && !pn_iapb_pready && rst_n);

endmodule

bind pn_icsr pn_icsr_chk #(
    .T0_W  (T0_W),
    .NT    (NT),
    .TAB_W (TAB_W),
    .RING_W(RING_W),
    .UQ_W  (UQ_W)
) u_pn_icsr_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pn_iapb_psel         (pn_iapb_psel),
    .pn_iapb_penable      (pn_iapb_penable),
    .pn_iapb_pwrite       (pn_iapb_pwrite),
    .pn_iapb_paddr        (pn_iapb_paddr),
    .pn_iapb_pwdata       (pn_iapb_pwdata),
    .pn_iapb_prdata       (pn_iapb_prdata),
    .pn_iapb_pready       (pn_iapb_pready),
    .pn_iapb_pslverr      (pn_iapb_pslverr),
    .pn_icsr_enable       (pn_icsr_enable),
    .pn_itab_sweep        (pn_itab_sweep),
    .pn_iupd_level_q      (pn_iupd_level_q),
    .pn_irsp_slot_valid_p2(pn_irsp_slot_valid_p2),
    .pn_irsp_hit_p2       (pn_irsp_hit_p2),
    .pn_itrk_cmt_take     (pn_itrk_cmt_take),
    .pn_iupd_misp_t1      (pn_iupd_misp_t1),
    .pn_icmt_valid        (pn_icmt_valid),
    .pn_icmt_ready        (pn_icmt_ready),
    .pn_icsr_count_q      (pn_icsr_count_q),
    .pn_icsr_sweep_d      (pn_icsr_sweep_d),
    .pn_icsr_level_d      (pn_icsr_level_d)
);
