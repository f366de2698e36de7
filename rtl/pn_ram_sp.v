// Single-port RAM with registered address and next-cycle read data.

module pn_ram_sp #(
    parameter integer ADDR_W = 8,
    parameter integer DATA_W = 8
) (
    input  wire              clk,
    input  wire              pn_ram_ce,
    input  wire              pn_ram_we,
    input  wire [ADDR_W-1:0] pn_ram_addr,
    input  wire [DATA_W-1:0] pn_ram_wdata,
    output wire [DATA_W-1:0] pn_ram_rdata
);

`ifdef PN_ASAP7
  // The macro is 512 words of 8 bits, so ADDR_W must be at most 9 and DATA_W 8.
  localparam integer MACRO_AW = 9;

  fakeram_512x8 u_macro (
      .clk    (clk),
      .ce_in  (pn_ram_ce),
      .we_in  (pn_ram_we),
      .addr_in({{(MACRO_AW - ADDR_W) {1'b0}}, pn_ram_addr}),
      .wd_in  (pn_ram_wdata),
      .rd_out (pn_ram_rdata)
  );
`else
  localparam integer DEPTH = 1 << ADDR_W;

  reg [DATA_W-1:0] pn_ram_mem_q  [0:DEPTH-1];
  reg [DATA_W-1:0] pn_ram_rdata_q;

  always @(posedge clk) begin
    if (pn_ram_ce) begin
      if (pn_ram_we) begin
        pn_ram_mem_q[pn_ram_addr] <= pn_ram_wdata;
      end else begin
        pn_ram_rdata_q <= pn_ram_mem_q[pn_ram_addr];
      end
    end
  end

  assign pn_ram_rdata = pn_ram_rdata_q;
`endif

endmodule
