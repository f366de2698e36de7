module tb_ram;

  parameter integer CYCLES = 20000;

  localparam integer DATA_W = 70;  // two columns of the wide tile
  localparam integer ADDR_W = 8;  // two rows of the wide tile
  localparam integer DEPTH = 1 << ADDR_W;

  logic clk = 1'b0;
  logic rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  wire [DATA_W-1:0] rd_data;
  logic wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [DATA_W-1:0] wr_data = '0;

  pn_ram_1r1w #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk           (clk),
      .pn_ram_rd_en  (rd_en),
      .pn_ram_rd_addr(rd_addr),
      .pn_ram_rd_data(rd_data),
      .pn_ram_wr_en  (wr_en),
      .pn_ram_wr_addr(wr_addr),
      .pn_ram_wr_data(wr_data),
      .pn_ram_wr_mask({DATA_W{1'b1}})
  );

  always #5 clk = ~clk;

  logic [DATA_W-1:0] mirror[DEPTH];
  logic [DATA_W-1:0] expected;
  bit written[DEPTH];
  bit pending = 1'b0;
  bit known = 1'b0;
  int checks = 0;
  int errors = 0;
  int rows_read[2];

  function automatic logic [DATA_W-1:0] random_word();
    return {6'($urandom), 32'($urandom), 32'($urandom)};
  endfunction

  initial begin
    // fill every word once
    for (int i = 0; i < DEPTH; i++) begin
      @(negedge clk);
      wr_en = 1'b1;
      wr_addr = ADDR_W'(i);
      wr_data = random_word();
      mirror[i] = wr_data;
    end

    // random reads and writes, never of one word at one edge
    for (int i = 0; i < CYCLES; i++) begin
      @(negedge clk);
      if (pending) begin
        checks++;
        if (rd_data !== expected) begin
          errors++;
          if (errors <= 20) $error("read %0d seen %h expected %h", i, rd_data, expected);
        end
      end
      rd_en   = $urandom_range(3) != 0;
      rd_addr = ADDR_W'($urandom);
      wr_en   = $urandom_range(1);
      wr_addr = ADDR_W'($urandom);
      if (wr_en && rd_en && wr_addr == rd_addr) wr_addr = wr_addr + 1'b1;
      wr_data = random_word();
      #1;
      // A read without enable keeps the last word.
      if (rd_en) begin
        expected = mirror[rd_addr];
        pending  = 1'b1;
        rows_read[rd_addr[ADDR_W-1]]++;
      end
      if (wr_en) mirror[wr_addr] = wr_data;
    end

`ifdef PN_ASAP7
    // The last row and column must be a wide tile.
    known = (u_ram.g_wide_row[1].g_wide_col[1].u_tile.mem[0] !== 64'bx);
    if (!known) begin
      errors++;
      $error("wide tile of row 1, column 1 holds no data");
    end
`endif

    if (rows_read[0] == 0 || rows_read[1] == 0) begin
      errors++;
      $error("both rows must be read");
    end
    if (errors == 0) begin
      $display("TEST PASSED: %0d reads checked", checks);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
