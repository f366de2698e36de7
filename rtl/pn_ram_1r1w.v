// One-read one-write RAM with registered address and next-cycle read data.

module pn_ram_1r1w #(
    parameter integer H       = 31,
    parameter integer LOG2N   = 10,
    parameter integer RING_W  = 6,
    parameter integer UQ_W    = 4,
    parameter integer WIDTH   = 46,
    parameter integer DEPTH_W = 5
) (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data
);

  // Shared sizes, unused by the RAM itself.
  /* verilator lint_off UNUSEDPARAM */
  `include "pn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rd_en;
  input wire [DEPTH_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;
  input wire wr_en;
  input wire [DEPTH_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;

`ifdef PN_ASAP7

  // TILES
  localparam integer TILE_W = 46;
  localparam integer TILE_AW = 5;
  localparam integer COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam integer PAD_W = COLS * TILE_W;
  localparam integer ROWS_W = (DEPTH_W > TILE_AW) ? DEPTH_W - TILE_AW : 0;
  localparam integer ROWS = 1 << ROWS_W;
  localparam integer SEL_W = (ROWS_W > 0) ? ROWS_W : 1;

  wire [PAD_W-1:0] write_data = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
  wire [TILE_AW-1:0] tile_rd_addr;
  wire [TILE_AW-1:0] tile_wr_addr;
  wire [SEL_W-1:0] rd_row;
  wire [SEL_W-1:0] wr_row;
  wire [ROWS*PAD_W-1:0] row_data;
  // Padding bits of the last column are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] read_data;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (DEPTH_W >= TILE_AW) begin : g_addr_full
      assign tile_rd_addr = rd_addr[TILE_AW-1:0];
      assign tile_wr_addr = wr_addr[TILE_AW-1:0];
    end else begin : g_addr_short
      assign tile_rd_addr = {{(TILE_AW - DEPTH_W) {1'b0}}, rd_addr};
      assign tile_wr_addr = {{(TILE_AW - DEPTH_W) {1'b0}}, wr_addr};
    end

    if (ROWS_W > 0) begin : g_rows
      reg [SEL_W-1:0] rd_row_q;

      assign rd_row = rd_addr[DEPTH_W-1:DEPTH_W-ROWS_W];
      assign wr_row = wr_addr[DEPTH_W-1:DEPTH_W-ROWS_W];

      // Only picks the row of stacked tiles, so it needs no reset.
      always @(posedge clk) begin
        if (rd_en) rd_row_q <= rd_row;
      end

      assign read_data = row_data[rd_row_q*PAD_W+:PAD_W];
    end else begin : g_one_row
      assign rd_row = 1'b0;
      assign wr_row = 1'b0;
      assign read_data = row_data;
    end
  endgenerate

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        fakeregfile_32x46 u_tile (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en && (rd_row == row)),
            .wen_in   (wr_en && (wr_row == row)),
            .raddr_in (tile_rd_addr),
            .waddr_in (tile_wr_addr),
            .wdata_in (write_data[col*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}}),
            .rdata_out(row_data[row*PAD_W+col*TILE_W+:TILE_W])
        );
      end
    end
  endgenerate

  assign rd_data = read_data[WIDTH-1:0];

`else

  localparam integer DEPTH = 1 << DEPTH_W;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] read_data;

  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
    if (rd_en) read_data <= mem[rd_addr];
  end

  assign rd_data = read_data;

`endif

endmodule
