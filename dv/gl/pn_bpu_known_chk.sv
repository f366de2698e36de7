module pn_bpu_known_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       pn_req_ready_p0,
    input logic       pn_cmt_ready,
    input logic       pn_rsp_valid_p2,
    input logic [1:0] pn_rsp_slot_valid_p2,
    input logic       pn_apb_pready,
    input logic       pn_apb_pslverr,
    input logic [27:0] pn_rsp_y_p2,
    input logic [31:0] pn_apb_prdata
);

  wire [6:0] control = {
    pn_req_ready_p0,
    pn_cmt_ready,
    pn_rsp_valid_p2,
    pn_rsp_slot_valid_p2,
    pn_apb_pready,
    pn_apb_pslverr
  };

  // COUNTS
  // Unknown data outputs show that the run started from unknown values.
  bit          reset_seen;
  int unsigned checked;
  int unsigned unknown_data;

  // Sampled mid-cycle
  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      reset_seen <= 1'b1;
    end else if (reset_seen) begin
      checked <= checked + 1;
      if ($isunknown({pn_rsp_y_p2, pn_apb_prdata})) unknown_data <= unknown_data + 1;
    end
  end

  a_known_after_reset :
  assert property (@(negedge clk) reset_seen && rst_n === 1'b1 |-> !$isunknown(control))
  else $error("control output unknown after reset: %b", control);

  final begin
    $display("known outputs: %0d cycles checked after reset, data outputs unknown in %0d of them",
             checked, unknown_data);
    if (checked == 0) $error("known outputs: no cycle after reset was checked");
  end

endmodule

bind pn_bpu pn_bpu_known_chk u_known_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pn_req_ready_p0     (pn_req_ready_p0),
    .pn_cmt_ready        (pn_cmt_ready),
    .pn_rsp_valid_p2     (pn_rsp_valid_p2),
    .pn_rsp_slot_valid_p2(pn_rsp_slot_valid_p2),
    .pn_apb_pready       (pn_apb_pready),
    .pn_apb_pslverr      (pn_apb_pslverr),
    .pn_rsp_y_p2         (pn_rsp_y_p2),
    .pn_apb_prdata       (pn_apb_prdata)
);
