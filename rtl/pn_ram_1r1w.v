// One-read one-write RAM with registered addresses and next-cycle read data.

module pn_ram_1r1w #(
    parameter integer DATA_W = 46,
    parameter integer ADDR_W = 5
) (
    input  wire              clk,
    input  wire              pn_ram_rd_en,
    input  wire [ADDR_W-1:0] pn_ram_rd_addr,
    output wire [DATA_W-1:0] pn_ram_rd_data,
    input  wire              pn_ram_wr_en,
    input  wire [ADDR_W-1:0] pn_ram_wr_addr,
    input  wire [DATA_W-1:0] pn_ram_wr_data,
    input  wire [DATA_W-1:0] pn_ram_wr_mask   // 1 writes the bit
);

`ifdef PN_ASAP7

  // TILES
  // Memories of 128 words or more take the 128x64 register file, smaller
  // ones the 32x46. Only one of the two tile loops below has rows.
  localparam [0:0] WIDE = (ADDR_W >= 7);
  localparam integer TILE_W = WIDE ? 64 : 46;
  localparam integer TILE_AW = WIDE ? 7 : 5;
  localparam integer COLS = (DATA_W + TILE_W - 1) / TILE_W;
  localparam integer PAD_W = COLS * TILE_W;
  localparam integer ROWS_W = (ADDR_W > TILE_AW) ? ADDR_W - TILE_AW : 0;
  localparam integer ROWS = 1 << ROWS_W;
  localparam integer SEL_W = (ROWS_W > 0) ? ROWS_W : 1;
  localparam integer NARROW_ROWS = WIDE ? 0 : ROWS;
  localparam integer WIDE_ROWS = WIDE ? ROWS : 0;

  wire [PAD_W-1:0] pn_ram_wr_pad;
  wire [PAD_W-1:0] pn_ram_wr_mask_pad;
  wire [TILE_AW-1:0] pn_ram_tile_rd_addr;
  wire [TILE_AW-1:0] pn_ram_tile_wr_addr;
  wire [SEL_W-1:0] pn_ram_rd_row;
  wire [SEL_W-1:0] pn_ram_wr_row;
  wire [ROWS*PAD_W-1:0] pn_ram_row_data_q;
  // Padding bits of the last column are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] pn_ram_rd_pad_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pn_ram_wr_pad = {{(PAD_W - DATA_W) {1'b0}}, pn_ram_wr_data};
  assign pn_ram_wr_mask_pad = {{(PAD_W - DATA_W) {1'b0}}, pn_ram_wr_mask};

  generate
    if (ADDR_W >= TILE_AW) begin : g_addr_full
      assign pn_ram_tile_rd_addr = pn_ram_rd_addr[TILE_AW-1:0];
      assign pn_ram_tile_wr_addr = pn_ram_wr_addr[TILE_AW-1:0];
    end else begin : g_addr_short
      assign pn_ram_tile_rd_addr = {{(TILE_AW - ADDR_W) {1'b0}}, pn_ram_rd_addr};
      assign pn_ram_tile_wr_addr = {{(TILE_AW - ADDR_W) {1'b0}}, pn_ram_wr_addr};
    end

    if (ROWS_W > 0) begin : g_rows
      reg [SEL_W-1:0] pn_ram_rd_row_q;

      assign pn_ram_rd_row = pn_ram_rd_addr[ADDR_W-1:ADDR_W-ROWS_W];
      assign pn_ram_wr_row = pn_ram_wr_addr[ADDR_W-1:ADDR_W-ROWS_W];

      // Only picks the row of stacked tiles, so it needs no reset.
      always @(posedge clk) begin
        if (pn_ram_rd_en) pn_ram_rd_row_q <= pn_ram_rd_row;
      end

      assign pn_ram_rd_pad_q = pn_ram_row_data_q[pn_ram_rd_row_q*PAD_W+:PAD_W];
    end else begin : g_one_row
      assign pn_ram_rd_row   = 1'b0;
      assign pn_ram_wr_row   = 1'b0;
      assign pn_ram_rd_pad_q = pn_ram_row_data_q;
    end
  endgenerate

  genvar row;
  genvar col;
  generate
    for (row = 0; row < NARROW_ROWS; row = row + 1) begin : g_row
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        fakeregfile_32x46 u_tile (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (pn_ram_rd_en && (pn_ram_rd_row == row)),
            .wen_in   (pn_ram_wr_en && (pn_ram_wr_row == row)),
            .raddr_in (pn_ram_tile_rd_addr),
            .waddr_in (pn_ram_tile_wr_addr),
            .wdata_in (pn_ram_wr_pad[col*TILE_W+:TILE_W]),
            .wmask_in (pn_ram_wr_mask_pad[col*TILE_W+:TILE_W]),
            .rdata_out(pn_ram_row_data_q[row*PAD_W+col*TILE_W+:TILE_W])
        );
      end
    end

    for (row = 0; row < WIDE_ROWS; row = row + 1) begin : g_wide_row
      for (col = 0; col < COLS; col = col + 1) begin : g_wide_col
        fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (pn_ram_rd_en && (pn_ram_rd_row == row)),
            .wen_in   (pn_ram_wr_en && (pn_ram_wr_row == row)),
            .raddr_in (pn_ram_tile_rd_addr),
            .waddr_in (pn_ram_tile_wr_addr),
            .wdata_in (pn_ram_wr_pad[col*TILE_W+:TILE_W]),
            .wmask_in (pn_ram_wr_mask_pad[col*TILE_W+:TILE_W]),
            .rdata_out(pn_ram_row_data_q[row*PAD_W+col*TILE_W+:TILE_W])
        );
      end
    end
  endgenerate

  assign pn_ram_rd_data = pn_ram_rd_pad_q[DATA_W-1:0];

`else

  localparam integer DEPTH = 1 << ADDR_W;

  reg [DATA_W-1:0] pn_ram_mem_q[0:DEPTH-1];
  reg [DATA_W-1:0] pn_ram_rd_data_q;

  always @(posedge clk) begin
    if (pn_ram_wr_en) begin
      pn_ram_mem_q[pn_ram_wr_addr] <= (pn_ram_mem_q[pn_ram_wr_addr] & ~pn_ram_wr_mask) |
          (pn_ram_wr_data & pn_ram_wr_mask);
    end
    if (pn_ram_rd_en) pn_ram_rd_data_q <= pn_ram_mem_q[pn_ram_rd_addr];
  end

  assign pn_ram_rd_data = pn_ram_rd_data_q;

`endif

endmodule
