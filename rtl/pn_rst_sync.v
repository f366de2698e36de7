// Reset synchronizer with asynchronous assertion and two-flop release.

module pn_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire pn_rst_sync_n
);

  reg pn_rst_meta_q;
  reg pn_rst_sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_rst_meta_q <= 1'b0;
      pn_rst_sync_q <= 1'b0;
    end else begin
      pn_rst_meta_q <= 1'b1;
      pn_rst_sync_q <= pn_rst_meta_q;
    end
  end

  assign pn_rst_sync_n = pn_rst_sync_q;

endmodule
