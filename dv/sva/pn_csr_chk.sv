module pn_csr_chk #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4
) (
    input logic          clk,
    input logic          rst_n,
    input logic          pn_apb_psel,
    input logic          pn_apb_penable,
    input logic          pn_apb_pwrite,
    input logic [  11:0] pn_apb_paddr,
    input logic [  31:0] pn_apb_pwdata,
    input logic [  31:0] pn_apb_prdata,
    input logic          pn_apb_pready,
    input logic          pn_apb_pslverr,
    input logic          pn_wgt_sweep_next,
    input logic [UQ_W:0] pn_trn_uq_level_next
);

  // MASTER SIDE
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pn_apb_penable |-> pn_apb_psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_apb_psel && !pn_apb_penable |=> pn_apb_psel && pn_apb_penable);

  a_request_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_apb_psel && !(pn_apb_penable && pn_apb_pready)
      |=> $stable(
      {pn_apb_paddr, pn_apb_pwrite}
  ) && (!pn_apb_pwrite || $stable(
      pn_apb_pwdata
  )));

  // SLAVE SIDE
  a_ready_outside_reset :
  assert property (@(posedge clk) rst_n === 1'b1 ##1 rst_n === 1'b1 |-> pn_apb_pready);

  // The first edge is left out, because from a random start the flops take
  // a reset that was low before time zero only at that edge.
  bit after_first_edge;
  always @(posedge clk) after_first_edge <= 1'b1;

  a_ready_low_in_reset :
  assert property (@(posedge clk) after_first_edge && !rst_n |-> !pn_apb_pready);

  // Outputs in reset
  a_zero_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pn_apb_pslverr && pn_apb_prdata == '0);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_apb_pslverr |-> pn_apb_psel && pn_apb_penable);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_apb_psel && pn_apb_penable && pn_apb_pslverr |-> pn_apb_prdata == '0);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {pn_apb_prdata, pn_apb_pready, pn_apb_pslverr}
  ));

  // STATUS
  // The response is loaded in the cycle before the access cycle, from the
  // values its sources will hold in the access cycle.
  wire [31:0] status_next = {{(23 - UQ_W) {1'b0}}, pn_trn_uq_level_next, 7'b0, pn_wgt_sweep_next};

  a_status_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pn_apb_psel && pn_apb_penable && pn_apb_pready && !pn_apb_pwrite && pn_apb_paddr == 12'h008
      |-> pn_apb_prdata == $past(
      status_next
  ));

  c_read_error :
  cover property (@(posedge clk) pn_apb_psel && pn_apb_penable && !pn_apb_pwrite && pn_apb_pslverr);
  c_back_to_back :
  cover property (@(posedge clk) pn_apb_psel && pn_apb_penable ##1 pn_apb_psel && !pn_apb_penable);

endmodule

bind pn_csr pn_csr_chk #(
    .H(H),
    .LOG2N(LOG2N),
    .RING_W(RING_W),
    .UQ_W(UQ_W)
) u_pn_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pn_apb_psel(pn_apb_psel),
    .pn_apb_penable(pn_apb_penable),
    .pn_apb_pwrite(pn_apb_pwrite),
    .pn_apb_paddr(pn_apb_paddr),
    .pn_apb_pwdata(pn_apb_pwdata),
    .pn_apb_prdata(pn_apb_prdata),
    .pn_apb_pready(pn_apb_pready),
    .pn_apb_pslverr(pn_apb_pslverr),
    .pn_wgt_sweep_next(pn_wgt_sweep_next),
    .pn_trn_uq_level_next(pn_trn_uq_level_next)
);
