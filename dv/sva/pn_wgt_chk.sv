// TAKE EFFECT PER LANE
module pn_wgt_effect #(
    parameter integer BANKS  = 32,
    parameter integer UQ_W   = 4,
    parameter integer LANE_W = 3
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [                    2*BANKS-1:0] take,
    input  logic [                    2*BANKS-1:0] take_now,
    input  logic [             2*BANKS*LANE_W-1:0] take_slot,
    input  logic [               2*BANKS*UQ_W-1:0] take_entry,
    input  logic [          BANKS*(1<<LANE_W)-1:0] arrive,
    output logic [            BANKS*(1<<UQ_W)-1:0] effect,
    output logic [BANKS*(1<<LANE_W)*(1<<UQ_W)-1:0] deferred_q
);
  localparam integer UQ = 1 << UQ_W;
  localparam integer LANE = 1 << LANE_W;

  logic [BANKS*LANE*UQ-1:0] deferred_next;

  always_comb begin
    effect = '0;
    deferred_next = deferred_q;
    for (int j = 0; j < BANKS; j++) begin
      for (int k = 0; k < 2; k++) begin
        if (take[2*j+k]) begin
          automatic int q = int'(take_entry[(2*j+k)*UQ_W+:UQ_W]);
          automatic int e = int'(take_slot[(2*j+k)*LANE_W+:LANE_W]);
          if (take_now[2*j+k]) effect[j*UQ+q] = 1'b1;
          else deferred_next[(j*LANE+e)*UQ+q] = 1'b1;
        end
      end
      for (int e = 0; e < LANE; e++) begin
        if (arrive[j*LANE+e]) begin
          effect[j*UQ+:UQ] = effect[j*UQ+:UQ] | deferred_next[(j*LANE+e)*UQ+:UQ];
          deferred_next[(j*LANE+e)*UQ+:UQ] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) deferred_q <= '0;
    else deferred_q <= deferred_next;
  end
endmodule

module pn_wgt_chk #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4,
    parameter integer LANE_W = 3
) (
    clk,
    rst_n,
    pn_req_rvalid_p0,
    pn_wgt_sweep,
    pn_wgt_sweep_next,
    pn_trn_op_valid_q,
    pn_trn_op_row_q,
    pn_trn_op_entry_q,
    pn_wgt_op_take,
    pn_wgt_wait_q,
    pn_wgt_take_now,
    pn_wgt_take_slot,
    pn_wgt_arrive
);

  // verilator lint_off UNUSEDPARAM
  `include "pn_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LANE = 1 << LANE_W;

  // Every taken op must take effect within this many quiet cycles.
  localparam integer REPORT_BOUND = 96;
  localparam integer AGE_W = 8;

  input logic clk;
  input logic rst_n;
  input logic [1:0] pn_req_rvalid_p0;
  input logic pn_wgt_sweep;
  input logic pn_wgt_sweep_next;
  input logic [2*BANKS-1:0] pn_trn_op_valid_q;
  input logic [2*BANKS*LOG2N-1:0] pn_trn_op_row_q;
  input logic [2*BANKS*UQ_W-1:0] pn_trn_op_entry_q;
  input logic [2*BANKS-1:0] pn_wgt_op_take;
  input logic [BANKS*UQ-1:0] pn_wgt_wait_q;
  input logic [2*BANKS-1:0] pn_wgt_take_now;
  input logic [2*BANKS*LANE_W-1:0] pn_wgt_take_slot;
  input logic [BANKS*LANE-1:0] pn_wgt_arrive;

  // CLEAR SWEEP
  logic [SUBROW_W:0] sweep_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_cycles <= '0;
    else if (pn_wgt_sweep) sweep_cycles <= sweep_cycles + 1'b1;
  end

  a_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_wgt_sweep && sweep_cycles == (SUBROW_W + 1)'(SUBROWS - 1) |=> !pn_wgt_sweep);

  a_sweep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pn_wgt_sweep |-> sweep_cycles == (SUBROW_W + 1)'(SUBROWS));

  a_sweep_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> pn_wgt_sweep == $past(
      pn_wgt_sweep_next
  ));

  a_sweep_once :
  assert property (@(posedge clk) disable iff (!rst_n) !pn_wgt_sweep |=> !pn_wgt_sweep);

  a_no_take_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) pn_wgt_sweep |-> pn_wgt_op_take == '0);

  // TAKE EFFECT
  logic [BANKS*UQ-1:0] effect;
  logic [BANKS*LANE*UQ-1:0] deferred_q;

  pn_wgt_effect #(
      .BANKS (BANKS),
      .UQ_W  (UQ_W),
      .LANE_W(LANE_W)
  ) u_effect (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (pn_wgt_op_take),
      .take_now  (pn_wgt_take_now),
      .take_slot (pn_wgt_take_slot),
      .take_entry(pn_trn_op_entry_q),
      .arrive    (pn_wgt_arrive),
      .effect    (effect),
      .deferred_q(deferred_q)
  );

  // LANES
  wire quiet = (pn_req_rvalid_p0 == 2'b00);

  genvar j;
  generate
    for (j = 0; j < BANKS; j = j + 1) begin : g_lane
      wire [1:0] take = pn_wgt_op_take[2*j+:2];
      wire [1:0] offered = pn_trn_op_valid_q[2*j+:2];
      wire [UQ-1:0] done = effect[j*UQ+:UQ];
      wire [UQ_W-1:0] entry0 = pn_trn_op_entry_q[(2*j)*UQ_W+:UQ_W];
      wire [UQ_W-1:0] entry1 = pn_trn_op_entry_q[(2*j+1)*UQ_W+:UQ_W];
      wire [LOG2N-1:0] row0 = pn_trn_op_row_q[(2*j)*LOG2N+:LOG2N];
      wire [LOG2N-1:0] row1 = pn_trn_op_row_q[(2*j+1)*LOG2N+:LOG2N];
      wire [UQ-1:0] taken_now = (take[0] ? (UQ'(1) << entry0) : '0) |
          (take[1] ? (UQ'(1) << entry1) : '0);

      logic [UQ-1:0] outstanding;
      logic [LOG2N-1:0] op_row[UQ];
      logic [31:0] op_order[UQ];
      logic [31:0] takes;
      logic [AGE_W-1:0] age[UQ];
      logic order_broken;
      logic too_old;
      logic [UQ-1:0] wait_expect;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          outstanding <= '0;
          takes <= '0;
          for (int q = 0; q < UQ; q++) age[q] <= '0;
        end else begin
          outstanding <= (outstanding | taken_now) & ~done;
          takes <= takes + 32'(take[0]) + 32'(take[1]);
          if (take[0]) begin
            op_row[entry0]   <= row0;
            op_order[entry0] <= takes;
          end
          if (take[1]) begin
            op_row[entry1]   <= row1;
            op_order[entry1] <= takes + 1;
          end
          for (int q = 0; q < UQ; q++) begin
            if (!outstanding[q] || !quiet) age[q] <= '0;
            else if (age[q] != '1) age[q] <= age[q] + 1'b1;
          end
        end
      end

      // Commit order per weight
      always_comb begin
        order_broken = 1'b0;
        too_old = 1'b0;
        for (int q = 0; q < UQ; q++) begin
          if (outstanding[q] && age[q] >= AGE_W'(REPORT_BOUND)) too_old = 1'b1;
          for (int p = 0; p < UQ; p++) begin
            if (done[q] && outstanding[q] && outstanding[p] && !done[p] && p != q &&
                op_row[p] == op_row[q] && op_order[p] < op_order[q])
              order_broken = 1'b1;
          end
          if (done[q] && taken_now[q] && outstanding != '0) begin
            for (int p = 0; p < UQ; p++) begin
              if (outstanding[p] && !done[p] && op_row[p] == (q == entry1 && take[1] ? row1 : row0))
                order_broken = 1'b1;
            end
          end
        end
      end

      // The wait bits name the oldest deferred op of every lane entry. Ages
      // count back from the lane's next op, modulo UQ entries.
      always_comb begin
        wait_expect = '0;
        for (int e = 0; e < LANE; e++) begin
          automatic logic found = 1'b0;
          for (int d = UQ; d >= 1; d--) begin
            automatic logic [UQ_W-1:0] older = takes[UQ_W-1:0] - UQ_W'(d);
            if (!found && deferred_q[(j*LANE+e)*UQ+older]) begin
              wait_expect[older] = 1'b1;
              found = 1'b1;
            end
          end
        end
      end

      a_take_pair :
      assert property (@(posedge clk) disable iff (!rst_n) take[1] |-> take[0]);

      a_take_offered :
      assert property (@(posedge clk) disable iff (!rst_n) (take & ~offered) == 2'b00);

      a_take_new :
      assert property (@(posedge clk) disable iff (!rst_n) (taken_now & outstanding) == '0);

      a_done_taken :
      assert property (@(posedge clk) disable iff (!rst_n)
          (done & ~(outstanding | taken_now)) == '0);

      a_done_bound :
      assert property (@(posedge clk) disable iff (!rst_n) !too_old);

      a_weight_order :
      assert property (@(posedge clk) disable iff (!rst_n) !order_broken);

      a_wait_bits :
      assert property (@(posedge clk) disable iff (!rst_n) pn_wgt_wait_q[j*UQ+:UQ] == wait_expect);
    end
  endgenerate

endmodule

bind pn_wgt pn_wgt_chk #(
    .H     (H),
    .LOG2N (LOG2N),
    .RING_W(RING_W),
    .UQ_W  (UQ_W),
    .LANE_W(LANE_W)
) u_pn_wgt_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .pn_req_rvalid_p0 (pn_req_rvalid_p0),
    .pn_wgt_sweep     (pn_wgt_sweep),
    .pn_wgt_sweep_next(pn_wgt_sweep_next),
    .pn_trn_op_valid_q(pn_trn_op_valid_q),
    .pn_trn_op_row_q  (pn_trn_op_row_q),
    .pn_trn_op_entry_q(pn_trn_op_entry_q),
    .pn_wgt_op_take   (pn_wgt_op_take),
    .pn_wgt_wait_q    (pn_wgt_wait_q),
    .pn_wgt_take_now  (pn_wgt_take_now),
    .pn_wgt_take_slot (pn_wgt_take_slot),
    .pn_wgt_arrive    (pn_wgt_arrive)
);

// LANE INVARIANTS

module pn_wgt_lane_chk #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4,
    parameter integer LANE_W = 3
) (
    clk,
    rst_n,
    pn_wgt_valid_q,
    pn_wgt_known_q,
    pn_wgt_row_q,
    pn_wgt_count_q,
    pn_wgt_arrive,
    pn_wgt_ram_ce_p0,
    pn_wgt_ram_we_p0,
    pn_wgt_sweep_q
);

  // verilator lint_off UNUSEDPARAM
  `include "pn_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LANE = 1 << LANE_W;
  localparam integer COUNT_W = UQ_W + 1;

  input logic clk;
  input logic rst_n;
  input logic [LANE-1:0] pn_wgt_valid_q;
  input logic [LANE-1:0] pn_wgt_known_q;
  input logic [LANE*LOG2N-1:0] pn_wgt_row_q;
  input logic [LANE*COUNT_W-1:0] pn_wgt_count_q;
  input logic [LANE-1:0] pn_wgt_arrive;
  input logic [SUBBANKS-1:0] pn_wgt_ram_ce_p0;
  input logic [SUBBANKS-1:0] pn_wgt_ram_we_p0;
  input logic pn_wgt_sweep_q;

  logic rows_repeat;
  logic count_over;
  logic [SUBBANKS-1:0] arrivals_repeat;

  always_comb begin
    rows_repeat = 1'b0;
    count_over = 1'b0;
    arrivals_repeat = '0;
    for (int e = 0; e < LANE; e++) begin
      if (pn_wgt_valid_q[e] && !pn_wgt_known_q[e] &&
          pn_wgt_count_q[e*COUNT_W+:COUNT_W] > COUNT_W'(UQ))
        count_over = 1'b1;
      for (int f = e + 1; f < LANE; f++) begin
        if (pn_wgt_valid_q[e] && pn_wgt_valid_q[f] &&
            pn_wgt_row_q[e*LOG2N+:LOG2N] == pn_wgt_row_q[f*LOG2N+:LOG2N])
          rows_repeat = 1'b1;
        if (pn_wgt_arrive[e] && pn_wgt_arrive[f] &&
            pn_wgt_row_q[e*LOG2N+:SUB_W] == pn_wgt_row_q[f*LOG2N+:SUB_W])
          arrivals_repeat[pn_wgt_row_q[e*LOG2N+:SUB_W]] = 1'b1;
      end
    end
  end

  a_rows_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !rows_repeat);

  a_one_arrival_per_sub_bank :
  assert property (@(posedge clk) disable iff (!rst_n) arrivals_repeat == '0);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) !count_over);

  a_arrive_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pn_wgt_arrive & ~(pn_wgt_valid_q & ~pn_wgt_known_q)) == '0);

  a_sweep_writes_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_wgt_sweep_q |-> (&pn_wgt_ram_ce_p0 && &pn_wgt_ram_we_p0));

  a_sweep_lane_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pn_wgt_sweep_q |-> pn_wgt_valid_q == '0);

endmodule

bind pn_wgt_lane pn_wgt_lane_chk #(
    .H     (H),
    .LOG2N (LOG2N),
    .RING_W(RING_W),
    .UQ_W  (UQ_W),
    .LANE_W(LANE_W)
) u_pn_wgt_lane_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pn_wgt_valid_q  (pn_wgt_valid_q),
    .pn_wgt_known_q  (pn_wgt_known_q),
    .pn_wgt_row_q    (pn_wgt_row_q),
    .pn_wgt_count_q  (pn_wgt_count_q),
    .pn_wgt_arrive   (pn_wgt_arrive),
    .pn_wgt_ram_ce_p0(pn_wgt_ram_ce_p0),
    .pn_wgt_ram_we_p0(pn_wgt_ram_we_p0),
    .pn_wgt_sweep_q  (pn_wgt_sweep_q)
);

// WEIGHT VALUES

module pn_wgt_value_chk #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4,
    parameter integer LANE_W = 3
) (
    clk,
    rst_n,
    pn_req_rvalid_p0,
    pn_req_row_p0,
    pn_wgt_w_p1,
    pn_wgt_sweep,
    pn_trn_op_row_q,
    pn_trn_op_inc_q,
    pn_trn_op_entry_q,
    pn_wgt_op_take,
    pn_wgt_take_now,
    pn_wgt_take_slot,
    pn_wgt_arrive
);

  // verilator lint_off UNUSEDPARAM
  `include "pn_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LANE = 1 << LANE_W;

  input logic clk;
  input logic rst_n;
  input logic [1:0] pn_req_rvalid_p0;
  input logic [2*LOG2N-1:0] pn_req_row_p0;
  input logic [2*ROWW_W-1:0] pn_wgt_w_p1;
  input logic pn_wgt_sweep;
  input logic [2*BANKS*LOG2N-1:0] pn_trn_op_row_q;
  input logic [2*BANKS-1:0] pn_trn_op_inc_q;
  input logic [2*BANKS*UQ_W-1:0] pn_trn_op_entry_q;
  input logic [2*BANKS-1:0] pn_wgt_op_take;
  input logic [2*BANKS-1:0] pn_wgt_take_now;
  input logic [2*BANKS*LANE_W-1:0] pn_wgt_take_slot;
  input logic [BANKS*LANE-1:0] pn_wgt_arrive;

  localparam logic [WGT_W-1:0] WGT_MAX = {1'b0, {(WGT_W - 1) {1'b1}}};
  localparam logic [WGT_W-1:0] WGT_MIN = {1'b1, {(WGT_W - 1) {1'b0}}};

  function automatic logic [WGT_W-1:0] step(input logic [WGT_W-1:0] value, input logic inc);
    if (inc) return (value == WGT_MAX) ? value : value + 1'b1;
    return (value == WGT_MIN) ? value : value - 1'b1;
  endfunction

  logic [BANKS*UQ-1:0] effect;
  // verilator lint_off UNUSEDSIGNAL
  logic [BANKS*LANE*UQ-1:0] deferred_q;
  // verilator lint_on UNUSEDSIGNAL

  pn_wgt_effect #(
      .BANKS (BANKS),
      .UQ_W  (UQ_W),
      .LANE_W(LANE_W)
  ) u_effect (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (pn_wgt_op_take),
      .take_now  (pn_wgt_take_now),
      .take_slot (pn_wgt_take_slot),
      .take_entry(pn_trn_op_entry_q),
      .arrive    (pn_wgt_arrive),
      .effect    (effect),
      .deferred_q(deferred_q)
  );

  // EXPECTED TABLE
  // Oldest ops applied first
  localparam integer APPLIES = UQ + 2;

  logic [WGT_W-1:0] table_q[BANKS][NROWS];
  logic [UQ_W-1:0] next_entry[BANKS];
  logic [UQ-1:0] outstanding[BANKS];
  logic [LOG2N-1:0] op_row[BANKS][UQ];
  logic [UQ-1:0] op_inc[BANKS];
  logic [1:0] read_q;
  logic [2*ROWW_W-1:0] expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
      for (int b = 0; b < BANKS; b++) begin
        next_entry[b]  <= '0;
        outstanding[b] <= '0;
        for (int r = 0; r < NROWS; r++) table_q[b][r] <= '0;
      end
    end else begin
      // Reads before this cycle's ops
      read_q <= pn_req_rvalid_p0;
      for (int s = 0; s < 2; s++) begin
        for (int b = 0; b < BANKS; b++) begin
          expect_q[s*ROWW_W+b*WGT_W+:WGT_W] <= table_q[b][pn_req_row_p0[s*LOG2N+:LOG2N]];
        end
      end

      for (int b = 0; b < BANKS; b++) begin
        automatic logic [UQ-1:0] done = effect[b*UQ+:UQ];
        automatic logic [1:0] take = pn_wgt_op_take[2*b+:2];
        automatic logic [UQ_W-1:0] entry0 = pn_trn_op_entry_q[(2*b)*UQ_W+:UQ_W];
        automatic logic [UQ_W-1:0] entry1 = pn_trn_op_entry_q[(2*b+1)*UQ_W+:UQ_W];
        automatic logic [LOG2N-1:0] row0 = pn_trn_op_row_q[(2*b)*LOG2N+:LOG2N];
        automatic logic [LOG2N-1:0] row1 = pn_trn_op_row_q[(2*b+1)*LOG2N+:LOG2N];
        automatic logic [APPLIES-1:0] apply = '0;
        automatic logic [LOG2N-1:0] row[APPLIES];
        automatic logic [APPLIES-1:0] inc;
        automatic logic [WGT_W-1:0] value[APPLIES];

        // Ops taking effect, oldest first
        for (int d = UQ; d >= 1; d--) begin
          automatic logic [UQ_W-1:0] older = next_entry[b] - UQ_W'(d);
          apply[UQ-d] = outstanding[b][older] && done[older];
          row[UQ-d]   = op_row[b][older];
          inc[UQ-d]   = op_inc[b][older];
        end
        apply[UQ] = take[0] && done[entry0];
        row[UQ] = row0;
        inc[UQ] = pn_trn_op_inc_q[2*b];
        apply[UQ+1] = take[1] && done[entry1];
        row[UQ+1] = row1;
        inc[UQ+1] = pn_trn_op_inc_q[2*b+1];

        // Latest value of each row
        for (int k = 0; k < APPLIES; k++) begin
          value[k] = table_q[b][row[k]];
          for (int m = 0; m < k; m++) begin
            if (apply[m] && row[m] == row[k]) value[k] = value[m];
          end
          value[k] = step(value[k], inc[k]);
        end

        if (pn_wgt_sweep) begin
          for (int r = 0; r < NROWS; r++) table_q[b][r] <= '0;
        end else begin
          for (int k = 0; k < APPLIES; k++) begin
            if (apply[k]) table_q[b][row[k]] <= value[k];
          end
        end

        next_entry[b] <= next_entry[b] + UQ_W'(take[0]) + UQ_W'(take[1]);
        outstanding[b] <= (outstanding[b] | (take[0] ? UQ'(1) << entry0 : '0) |
                           (take[1] ? UQ'(1) << entry1 : '0)) & ~done;
        if (take[0]) begin
          op_row[b][entry0] <= row0;
          op_inc[b][entry0] <= pn_trn_op_inc_q[2*b];
        end
        if (take[1]) begin
          op_row[b][entry1] <= row1;
          op_inc[b][entry1] <= pn_trn_op_inc_q[2*b+1];
        end
      end
    end
  end

  a_weight_value_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q[0] |-> pn_wgt_w_p1[0+:ROWW_W] == expect_q[0+:ROWW_W]);

  a_weight_value_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q[1] |-> pn_wgt_w_p1[ROWW_W+:ROWW_W] == expect_q[ROWW_W+:ROWW_W]);

endmodule

bind pn_wgt pn_wgt_value_chk #(
    .H     (H),
    .LOG2N (LOG2N),
    .RING_W(RING_W),
    .UQ_W  (UQ_W),
    .LANE_W(LANE_W)
) u_pn_wgt_value_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .pn_req_rvalid_p0 (pn_req_rvalid_p0),
    .pn_req_row_p0    (pn_req_row_p0),
    .pn_wgt_w_p1      (pn_wgt_w_p1),
    .pn_wgt_sweep     (pn_wgt_sweep),
    .pn_trn_op_row_q  (pn_trn_op_row_q),
    .pn_trn_op_inc_q  (pn_trn_op_inc_q),
    .pn_trn_op_entry_q(pn_trn_op_entry_q),
    .pn_wgt_op_take   (pn_wgt_op_take),
    .pn_wgt_take_now  (pn_wgt_take_now),
    .pn_wgt_take_slot (pn_wgt_take_slot),
    .pn_wgt_arrive    (pn_wgt_arrive)
);
