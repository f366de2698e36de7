// Reset synchronizer: asynchronous assertion, release through two flops

module pn_rst_sync #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4
) (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  // The shared include declares sizes this wrapper has no use for.
  /* verilator lint_off UNUSEDPARAM */
  `include "pn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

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

  assign rst_sync_n = pn_rst_sync_q;

endmodule
