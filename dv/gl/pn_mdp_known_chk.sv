module pn_mdp_known_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        pn_mreq_ready_d0,
    input logic        pn_mrsp_valid_d2,
    input logic [ 3:0] pn_mrsp_slot_valid_d2,
    input logic [ 3:0] pn_mrsp_wait_d2,
    input logic        pn_mvio_ready,
    input logic        pn_mapb_pready,
    input logic        pn_mapb_pslverr,
    input logic [27:0] pn_mrsp_tag_d2,
    input logic [31:0] pn_mapb_prdata
);

  wire [12:0] control = {
    pn_mreq_ready_d0,
    pn_mrsp_valid_d2,
    pn_mrsp_slot_valid_d2,
    pn_mrsp_wait_d2,
    pn_mvio_ready,
    pn_mapb_pready,
    pn_mapb_pslverr
  };

  wire [59:0] data = {pn_mrsp_tag_d2, pn_mapb_prdata};

  // START FROM UNKNOWN
  // The control outputs are read as they stand just before the first reset
  // reaches the registers, to show that the run began from unknown values.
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

bind pn_mdp pn_mdp_known_chk u_known_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pn_mreq_ready_d0     (pn_mreq_ready_d0),
    .pn_mrsp_valid_d2     (pn_mrsp_valid_d2),
    .pn_mrsp_slot_valid_d2(pn_mrsp_slot_valid_d2),
    .pn_mrsp_wait_d2      (pn_mrsp_wait_d2),
    .pn_mvio_ready        (pn_mvio_ready),
    .pn_mapb_pready       (pn_mapb_pready),
    .pn_mapb_pslverr      (pn_mapb_pslverr),
    .pn_mrsp_tag_d2       (pn_mrsp_tag_d2),
    .pn_mapb_prdata       (pn_mapb_prdata)
);
