// Single-port weight sub-bank, address registered at the edge, read data in the next cycle.

module pn_ram_sp #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4
) (
    input  wire             clk,
    input  wire             ce,
    input  wire             we,
    input  wire [LOG2N-3:0] addr,
    input  wire [      7:0] wdata,
    output wire [      7:0] rdata
);

  // verilator lint_off UNUSEDPARAM
  `include "pn_params.vh"
  // verilator lint_on UNUSEDPARAM

`ifdef PN_ASAP7
  localparam integer MACRO_AW = 9;

  fakeram_512x8 u_macro (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in({{(MACRO_AW - SUBROW_W) {1'b0}}, addr}),
      .wd_in  (wdata),
      .rd_out (rdata)
  );
`else
  reg [WGT_W-1:0] mem_q[0:SUBROWS-1];
  reg [WGT_W-1:0] rdata_q;

  always @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem_q[addr] <= wdata;
      end else begin
        rdata_q <= mem_q[addr];
      end
    end
  end

  assign rdata = rdata_q;
`endif

endmodule
