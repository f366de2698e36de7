module pn_itp_known_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        pn_ireq_ready_p0,
    input logic        pn_icmt_ready,
    input logic        pn_irsp_valid_p2,
    input logic        pn_irsp_slot_valid_p2,
    input logic        pn_iapb_pready,
    input logic        pn_iapb_pslverr,
    input logic        pn_irsp_hit_p2,
    input logic [37:0] pn_irsp_target_p2,
    input logic        pn_irsp_strong_p2,
    input logic [ 4:0] pn_irsp_tag_p2,
    input logic [31:0] pn_iapb_prdata
);

  wire [5:0] control = {
    pn_ireq_ready_p0,
    pn_icmt_ready,
    pn_irsp_valid_p2,
    pn_irsp_slot_valid_p2,
    pn_iapb_pready,
    pn_iapb_pslverr
  };

  wire [76:0] data = {
    pn_irsp_hit_p2, pn_irsp_target_p2, pn_irsp_strong_p2, pn_irsp_tag_p2, pn_iapb_prdata
  };

  // START FROM UNKNOWN
  // The outputs are taken as they stood before the first reset reached the
  // registers, which shows that the run started from unknown values.
  bit unknown_at_start;

  initial begin
    @(negedge rst_n);
    unknown_at_start = $isunknown($sampled(control));
  end

  // COUNTS
  bit          reset_seen;
  int unsigned checked;
  int unsigned unknown_data;

  // Sampled mid-cycle
  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      reset_seen <= 1'b1;
    end else if (reset_seen) begin
      checked <= checked + 1;
      if ($isunknown(data)) unknown_data <= unknown_data + 1;
    end
  end

  a_known_after_reset :
  assert property (@(negedge clk) reset_seen && rst_n === 1'b1 |-> !$isunknown(control))
  else $error("control output unknown after reset: %b", control);

  final begin
    $display(
        "known outputs: %0d cycles checked after reset, data outputs unknown in %0d of them, %s",
        checked, unknown_data,
        unknown_at_start ? "control outputs unknown before reset" : "control outputs known before reset");
    if (checked == 0) $error("known outputs: no cycle after reset was checked");
    if (!unknown_at_start)
      $error("known outputs: the control outputs were known before the first reset");
  end

endmodule

bind pn_itp pn_itp_known_chk u_known_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pn_ireq_ready_p0     (pn_ireq_ready_p0),
    .pn_icmt_ready        (pn_icmt_ready),
    .pn_irsp_valid_p2     (pn_irsp_valid_p2),
    .pn_irsp_slot_valid_p2(pn_irsp_slot_valid_p2),
    .pn_iapb_pready       (pn_iapb_pready),
    .pn_iapb_pslverr      (pn_iapb_pslverr),
    .pn_irsp_hit_p2       (pn_irsp_hit_p2),
    .pn_irsp_target_p2    (pn_irsp_target_p2),
    .pn_irsp_strong_p2    (pn_irsp_strong_p2),
    .pn_irsp_tag_p2       (pn_irsp_tag_p2),
    .pn_iapb_prdata       (pn_iapb_prdata)
);
