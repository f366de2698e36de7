module pn_wgt_formal #(
    parameter integer H      = 3,
    parameter integer LOG2N  = 3,
    parameter integer RING_W = 3,
    parameter integer UQ_W   = 2,
    parameter integer LANE_W = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] rvalid_p0,
    input wire [2*LOG2N-1:0] row_p0,
    input wire [1:0] op_valid,
    input wire [2*LOG2N-1:0] op_row,
    input wire [1:0] op_inc,
    input wire [2*UQ_W-1:0] op_entry,
    input wire [4*8-1:0] ram_idle_data,
    input wire [LOG2N-1:0] tracked_row,
    input wire [7:0] initial_value
);

  localparam integer WGT_W = 8;
  localparam integer SUB_W = 2;
  localparam integer SUBBANKS = 4;
  localparam integer SUBROW_W = LOG2N - SUB_W;
  localparam integer SUBROWS = 1 << SUBROW_W;
  localparam integer UQ = 1 << UQ_W;
  localparam integer LANE = 1 << LANE_W;
  localparam [WGT_W-1:0] WGT_MAX = 8'h7f;
  localparam [WGT_W-1:0] WGT_MIN = 8'h80;

  wire [15:0] weight_p1;
  wire [1:0] op_take;
  wire [UQ-1:0] wait_q;
  wire [1:0] take_now;
  wire [2*LANE_W-1:0] take_slot;
  wire [LANE-1:0] arrive;
  reg [UQ-1:0] op_done;  // ops that take effect this cycle
  wire [3:0] ram_ce_p0;
  wire [3:0] ram_we_p0;
  wire [4*SUBROW_W-1:0] ram_addr_p0;
  wire [31:0] ram_wdata_p0;
  wire [31:0] ram_rdata_p1;

  pn_wgt_lane #(
      .H(H),
      .LOG2N(LOG2N),
      .RING_W(RING_W),
      .UQ_W(UQ_W),
      .LANE_W(LANE_W)
  ) u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .pn_wgt_sweep_q(1'b0),
      .pn_wgt_sweep_row_q({SUBROW_W{1'b0}}),
      .pn_req_rvalid_p0(rvalid_p0),
      .pn_req_row_p0(row_p0),
      .pn_wgt_weight_p1(weight_p1),
      .pn_trn_op_valid_q(op_valid),
      .pn_trn_op_row_q(op_row),
      .pn_trn_op_inc_q(op_inc),
      .pn_trn_op_entry_q(op_entry),
      .pn_wgt_op_take(op_take),
      .pn_wgt_wait_q(wait_q),
      .pn_wgt_take_now(take_now),
      .pn_wgt_take_slot(take_slot),
      .pn_wgt_arrive(arrive),
      .pn_wgt_ram_ce_p0(ram_ce_p0),
      .pn_wgt_ram_we_p0(ram_we_p0),
      .pn_wgt_ram_addr_p0(ram_addr_p0),
      .pn_wgt_ram_wdata_p0(ram_wdata_p0),
      .pn_wgt_ram_rdata_p1(ram_rdata_p1)
  );

  // RESET
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // The clear sweep is left out, so the table starts from any contents.
  reg [LOG2N-1:0] tracked_q;
  always @(posedge clk) tracked_q <= tracked_row;
  always @(*) assume (!started || tracked_row == tracked_q);

  // SUB-BANKS
  // Read data is defined only in the cycle after a read.
  reg [WGT_W-1:0] mem_q[0:SUBBANKS-1][0:SUBROWS-1];
  reg [WGT_W-1:0] read_q[0:SUBBANKS-1];
  reg [SUBBANKS-1:0] read_valid_q;

  genvar s;
  generate
    for (s = 0; s < SUBBANKS; s = s + 1) begin : g_sub
      wire [SUBROW_W-1:0] addr = ram_addr_p0[s*SUBROW_W+:SUBROW_W];
      wire tracked_word = (tracked_row[SUB_W-1:0] == s) && (tracked_row[LOG2N-1:SUB_W] == addr);
      integer r;

      always @(posedge clk) begin
        if (!started) begin
          for (r = 0; r < SUBROWS; r = r + 1) begin
            if (tracked_row[SUB_W-1:0] == s && tracked_row[LOG2N-1:SUB_W] == r)
              mem_q[s][r] <= initial_value;
          end
        end else if (ram_ce_p0[s] && ram_we_p0[s]) begin
          mem_q[s][addr] <= ram_wdata_p0[s*WGT_W+:WGT_W];
        end
        if (ram_ce_p0[s] && !ram_we_p0[s]) read_q[s] <= mem_q[s][addr];
        read_valid_q[s] <= ram_ce_p0[s] && !ram_we_p0[s];
      end

      assign ram_rdata_p1[s*WGT_W+:WGT_W] = read_valid_q[s] ? read_q[s] :
          ram_idle_data[s*WGT_W+:WGT_W];
    end
  endgenerate

  // PREDICTION READS
  wire [LOG2N-1:0] row0 = row_p0[0+:LOG2N];
  wire [LOG2N-1:0] row1 = row_p0[LOG2N+:LOG2N];

  always @(*) begin
    assume (!(rvalid_p0[0] && rvalid_p0[1]) || row0[SUB_W-1:0] != row1[SUB_W-1:0]);
  end

  // OP STREAM
  reg [UQ_W-1:0] next_entry;
  reg [UQ-1:0] outstanding;
  reg [LOG2N-1:0] op_row_of[0:UQ-1];
  reg [UQ-1:0] op_inc_of;

  wire [UQ_W-1:0] entry0 = op_entry[0+:UQ_W];
  wire [UQ_W-1:0] entry1 = op_entry[UQ_W+:UQ_W];
  wire [UQ-1:0] taken_now = (op_take[0] ? ({{(UQ - 1) {1'b0}}, 1'b1} << entry0) : {UQ{1'b0}}) |
      (op_take[1] ? ({{(UQ - 1) {1'b0}}, 1'b1} << entry1) : {UQ{1'b0}});

  always @(*) begin
    assume (!op_valid[1] || op_valid[0]);
    assume (!op_valid[0] || entry0 == next_entry);
    assume (!op_valid[1] || entry1 == next_entry + 1'b1);
    assume (!op_valid[0] || !outstanding[entry0]);
    assume (!op_valid[1] || !outstanding[entry1]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      next_entry  <= {UQ_W{1'b0}};
      outstanding <= {UQ{1'b0}};
    end else begin
      next_entry  <= next_entry + op_take[0] + op_take[1];
      outstanding <= (outstanding | taken_now) & ~op_done;
    end
    if (op_take[0]) begin
      op_row_of[entry0] <= op_row[0+:LOG2N];
      op_inc_of[entry0] <= op_inc[0];
    end
    if (op_take[1]) begin
      op_row_of[entry1] <= op_row[LOG2N+:LOG2N];
      op_inc_of[entry1] <= op_inc[1];
    end
  end

  // TAKE EFFECT
  // Rebuilt from the lane report
  reg [UQ-1:0] deferred_q[0:LANE-1];
  reg [UQ-1:0] deferred_next[0:LANE-1];
  integer slot;

  always @(*) begin
    op_done = {UQ{1'b0}};
    for (slot = 0; slot < LANE; slot = slot + 1) deferred_next[slot] = deferred_q[slot];
    if (op_take[0] && take_now[0]) op_done = op_done | ({{(UQ - 1) {1'b0}}, 1'b1} << entry0);
    if (op_take[0] && !take_now[0])
      deferred_next[take_slot[0+:LANE_W]] = deferred_next[take_slot[0+:LANE_W]] |
          ({{(UQ - 1) {1'b0}}, 1'b1} << entry0);
    if (op_take[1] && take_now[1]) op_done = op_done | ({{(UQ - 1) {1'b0}}, 1'b1} << entry1);
    if (op_take[1] && !take_now[1])
      deferred_next[take_slot[LANE_W+:LANE_W]] = deferred_next[take_slot[LANE_W+:LANE_W]] |
          ({{(UQ - 1) {1'b0}}, 1'b1} << entry1);
    for (slot = 0; slot < LANE; slot = slot + 1) begin
      if (arrive[slot]) begin
        op_done = op_done | deferred_next[slot];
        deferred_next[slot] = {UQ{1'b0}};
      end
    end
  end

  genvar clear_slot;
  generate
    for (clear_slot = 0; clear_slot < LANE; clear_slot = clear_slot + 1) begin : g_deferred
      always @(posedge clk) begin
        if (!rst_n) deferred_q[clear_slot] <= {UQ{1'b0}};
        else deferred_q[clear_slot] <= deferred_next[clear_slot];
      end
    end
  endgenerate

  // TRACKED WEIGHT
  // Oldest ops applied first
  function automatic [WGT_W-1:0] step(input [WGT_W-1:0] value, input inc);
    if (inc) step = (value == WGT_MAX) ? value : value + 1'b1;
    else step = (value == WGT_MIN) ? value : value - 1'b1;
  endfunction

  reg [WGT_W-1:0] weight_q;
  reg [WGT_W-1:0] weight_next;
  reg [UQ_W-1:0] older;
  integer d;

  always @(*) begin
    weight_next = weight_q;
    for (d = UQ; d >= 1; d = d - 1) begin
      older = next_entry - d[UQ_W-1:0];
      if (outstanding[older] && op_done[older] && op_row_of[older] == tracked_row)
        weight_next = step(weight_next, op_inc_of[older]);
    end
    if (op_take[0] && op_done[entry0] && op_row[0+:LOG2N] == tracked_row)
      weight_next = step(weight_next, op_inc[0]);
    if (op_take[1] && op_done[entry1] && op_row[LOG2N+:LOG2N] == tracked_row)
      weight_next = step(weight_next, op_inc[1]);
  end

  always @(posedge clk) begin
    if (!started) weight_q <= initial_value;
    else weight_q <= weight_next;
  end

  // WAIT BITS
  reg [UQ-1:0] wait_expect;
  reg [UQ_W-1:0] wait_older;
  reg wait_found;
  integer wait_slot;
  integer wait_age;

  always @(*) begin
    wait_expect = {UQ{1'b0}};
    for (wait_slot = 0; wait_slot < LANE; wait_slot = wait_slot + 1) begin
      wait_found = 1'b0;
      for (wait_age = UQ; wait_age >= 1; wait_age = wait_age - 1) begin
        wait_older = next_entry - wait_age[UQ_W-1:0];
        if (!wait_found && deferred_q[wait_slot][wait_older]) begin
          wait_expect[wait_older] = 1'b1;
          wait_found = 1'b1;
        end
      end
    end
  end

  // CHECKS
  reg [1:0] read_tracked_q;
  reg [WGT_W-1:0] read_expect_q;

  always @(posedge clk) begin
    read_tracked_q <= {2{rst_n}} & rvalid_p0 & {row1 == tracked_row, row0 == tracked_row};
    read_expect_q  <= weight_q;
  end

  wire [SUB_W-1:0] tracked_sub = tracked_row[SUB_W-1:0];
  wire [SUBROW_W-1:0] tracked_addr = tracked_row[LOG2N-1:SUB_W];
  wire tracked_write = ram_ce_p0[tracked_sub] && ram_we_p0[tracked_sub] &&
      ram_addr_p0[tracked_sub*SUBROW_W+:SUBROW_W] == tracked_addr;
  wire [WGT_W-1:0] tracked_wdata = ram_wdata_p0[tracked_sub*WGT_W+:WGT_W];

  always @(*) begin
    if (rst_n) begin
      assert ((op_done & ~(outstanding | taken_now)) == {UQ{1'b0}});
      if (read_tracked_q[0]) assert (weight_p1[0+:WGT_W] == read_expect_q);
      if (read_tracked_q[1]) assert (weight_p1[WGT_W+:WGT_W] == read_expect_q);
      if (tracked_write) assert (tracked_wdata == weight_q);
      assert (wait_q == wait_expect);
    end
  end

endmodule
