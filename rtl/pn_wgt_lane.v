// Training lane of one weight bank, with its write-back buffer and forwarding.

module pn_wgt_lane #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4,
    parameter integer LANE_W = 3
) (
    clk,
    rst_n,
    pn_wgt_sweep_q,
    pn_wgt_sweep_row_q,
    pn_req_rvalid_p0,
    pn_req_row_p0,
    pn_wgt_weight_p1,
    pn_trn_op_valid_q,
    pn_trn_op_row_q,
    pn_trn_op_inc_q,
    pn_trn_op_entry_q,
    pn_wgt_op_take,
    pn_wgt_wait_q,
    pn_wgt_take_now,
    pn_wgt_take_slot,
    pn_wgt_arrive,
    pn_wgt_ram_ce_p0,
    pn_wgt_ram_we_p0,
    pn_wgt_ram_addr_p0,
    pn_wgt_ram_wdata_p0,
    pn_wgt_ram_rdata_p1
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also sizes the other units.
  `include "pn_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LANE = 1 << LANE_W;
  localparam integer COUNT_W = UQ_W + 1;  // deferred ops of one weight, 0..UQ
  localparam integer WIDE_W = WGT_W + 2;  // settle sum before the clamp
  localparam integer SELECT_W = SUBBANKS + 1;  // sub-bank outputs, then the lane
  localparam [WGT_W-1:0] WGT_MAX = {1'b0, {(WGT_W - 1) {1'b1}}};
  localparam [WGT_W-1:0] WGT_MIN = {1'b1, {(WGT_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;

  // CLEAR SWEEP
  input wire pn_wgt_sweep_q;
  input wire [SUBROW_W-1:0] pn_wgt_sweep_row_q;

  // PREDICTION READS
  input wire [SLOTS-1:0] pn_req_rvalid_p0;
  input wire [SLOTS*LOG2N-1:0] pn_req_row_p0;
  output wire [SLOTS*WGT_W-1:0] pn_wgt_weight_p1;

  // OP STAGE
  input wire [SLOTS-1:0] pn_trn_op_valid_q;
  input wire [SLOTS*LOG2N-1:0] pn_trn_op_row_q;
  input wire [SLOTS-1:0] pn_trn_op_inc_q;
  input wire [SLOTS*UQ_W-1:0] pn_trn_op_entry_q;
  output wire [SLOTS-1:0] pn_wgt_op_take;
  output wire [UQ-1:0] pn_wgt_wait_q;

  // TAKE AND ARRIVAL REPORT
  output wire [SLOTS-1:0] pn_wgt_take_now;
  output wire [SLOTS*LANE_W-1:0] pn_wgt_take_slot;
  output wire [LANE-1:0] pn_wgt_arrive;

  // SUB-BANKS
  output reg [SUBBANKS-1:0] pn_wgt_ram_ce_p0;
  output reg [SUBBANKS-1:0] pn_wgt_ram_we_p0;
  output reg [SUBBANKS*SUBROW_W-1:0] pn_wgt_ram_addr_p0;
  output reg [SUBBANKS*WGT_W-1:0] pn_wgt_ram_wdata_p0;
  input wire [SUBBANKS*WGT_W-1:0] pn_wgt_ram_rdata_p1;

  // FUNCTIONS
  // one saturating step
  function [WGT_W-1:0] step;
    input [WGT_W-1:0] value;
    input inc;
    begin
      if (inc) step = (value == WGT_MAX) ? value : value + 1'b1;
      else step = (value == WGT_MIN) ? value : value - 1'b1;
    end
  endfunction

  // saturating add of a count
  function [WGT_W-1:0] settle;
    input [WGT_W-1:0] value;
    input inc;
    input [COUNT_W-1:0] count;
    reg [WIDE_W-1:0] wide;
    reg [WIDE_W-1:0] delta;
    begin
      delta = {{(WIDE_W - COUNT_W) {1'b0}}, count};
      wide  = {{(WIDE_W - WGT_W) {value[WGT_W-1]}}, value};
      wide  = inc ? wide + delta : wide - delta;
      if (!wide[WIDE_W-1] && wide[WIDE_W-2:WGT_W-1] != 0) settle = WGT_MAX;
      else if (wide[WIDE_W-1] && wide[WIDE_W-2:WGT_W-1] != {(WIDE_W - WGT_W) {1'b1}})
        settle = WGT_MIN;
      else settle = wide[WGT_W-1:0];
    end
  endfunction

  // Each bit tests the bits below it with its own OR, which keeps the search a
  // tree rather than a ripple.
  function [LANE-1:0] lowest;
    input [LANE-1:0] bits;
    integer k;
    begin
      for (k = 0; k < LANE; k = k + 1) begin
        lowest[k] = bits[k] & ~|(bits & ~({LANE{1'b1}} << k));
      end
    end
  endfunction

  function [LANE-1:0] highest;
    input [LANE-1:0] bits;
    integer k;
    begin
      for (k = 0; k < LANE; k = k + 1) begin
        highest[k] = bits[k] & ~|(bits & ({{(LANE - 1) {1'b1}}, 1'b0} << k));
      end
    end
  endfunction

  // first from the pointer, wrapping
  function [LANE-1:0] first_from;
    input [LANE-1:0] bits;
    input [LANE-1:0] upper;
    begin
      first_from = (|(bits & upper)) ? lowest(bits & upper) : lowest(bits);
    end
  endfunction

  // last below the pointer, wrapping
  function [LANE-1:0] last_before;
    input [LANE-1:0] bits;
    input [LANE-1:0] upper;
    begin
      last_before = (|(bits & ~upper)) ? highest(bits & ~upper) : highest(bits);
    end
  endfunction

  // two bits set, as a tree
  function two_or_more;
    input [LANE-1:0] bits;
    reg [LANE-1:0] any;
    reg [LANE-1:0] two;
    integer width;
    integer k;
    begin
      any = bits;
      two = {LANE{1'b0}};
      for (width = LANE; width > 1; width = width / 2) begin
        for (k = 0; k < width / 2; k = k + 1) begin
          two[k] = two[2*k] | two[2*k+1] | (any[2*k] & any[2*k+1]);
          any[k] = any[2*k] | any[2*k+1];
        end
      end
      two_or_more = two[0];
    end
  endfunction

  function [LANE_W-1:0] encode;
    input [LANE-1:0] onehot;
    integer k;
    begin
      encode = {LANE_W{1'b0}};
      for (k = 0; k < LANE; k = k + 1) begin
        if (onehot[k]) encode = encode | k[LANE_W-1:0];
      end
    end
  endfunction

  function [LANE-1:0] decode;
    input [LANE_W-1:0] index;
    begin
      decode = {{(LANE - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // ENTRY STATE
  reg [LANE-1:0] pn_wgt_valid_q;
  reg [LANE-1:0] pn_wgt_known_q;  // value held
  reg [LANE-1:0] pn_wgt_dirty_q;
  reg [LANE-1:0] pn_wgt_arrive_q;  // old value on the sub-bank output this cycle
  reg [LANE-1:0] pn_wgt_recent_q;  // replacement bits
  reg [LANE-1:0] pn_wgt_sign_q;  // sign of the deferred ops of a waiting entry
  reg [LANE*LOG2N-1:0] pn_wgt_row_q;
  reg [LANE*WGT_W-1:0] pn_wgt_value_q;
  reg [LANE*COUNT_W-1:0] pn_wgt_count_q;
  reg [LANE*UQ_W-1:0] pn_wgt_first_q;  // queue entry of the oldest deferred op
  reg [LANE_W-1:0] pn_wgt_victim_ptr_q;

  // SUB-BANK STATE
  reg [SUBBANKS-1:0] pn_wgt_want_write_q;
  reg [SUBBANKS*LANE-1:0] pn_wgt_want_entry_q;  // one-hot, zero for no access
  reg [SUBBANKS-1:0] pn_wgt_cover_valid_q;  // a held row whose prediction reads the lane serves
  reg [SUBBANKS*LANE_W-1:0] pn_wgt_cover_entry_q;
  reg [SUBBANKS*SUBROW_W-1:0] pn_wgt_cover_row_q;

  // FORWARDING
  reg [SLOTS*WGT_W-1:0] pn_wgt_forward_q;
  reg [SLOTS*SELECT_W-1:0] pn_wgt_read_select_q;

  integer e;
  integer b;
  integer s;

  wire [LANE-1:0] pn_wgt_waiting_q = pn_wgt_valid_q & ~pn_wgt_known_q;
  wire [LANE-1:0] pn_wgt_held_q = pn_wgt_valid_q & pn_wgt_known_q;
  wire [LANE-1:0] pn_wgt_free_q = ~pn_wgt_valid_q | (pn_wgt_known_q & ~pn_wgt_dirty_q);
  wire [LANE-1:0] pn_wgt_arrive_now_q = pn_wgt_arrive_q & pn_wgt_waiting_q;

  reg [LANE-1:0] pn_wgt_empty_q;  // count is zero
  reg [SUBBANKS*LANE-1:0] pn_wgt_on_sub_q;  // bit b*LANE+e: entry e is in sub-bank b
  reg [UQ-1:0] pn_wgt_wait_bits_q;
  integer q;

  always @* begin
    for (e = 0; e < LANE; e = e + 1) begin
      pn_wgt_empty_q[e] = (pn_wgt_count_q[e*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}});
      for (b = 0; b < SUBBANKS; b = b + 1) begin
        pn_wgt_on_sub_q[b*LANE+e] = (pn_wgt_row_q[e*LOG2N+:SUB_W] == b[SUB_W-1:0]);
      end
    end
    for (q = 0; q < UQ; q = q + 1) begin
      pn_wgt_wait_bits_q[q] = 1'b0;
      for (e = 0; e < LANE; e = e + 1) begin
        pn_wgt_wait_bits_q[q] = pn_wgt_wait_bits_q[q] | (pn_wgt_waiting_q[e] & ~pn_wgt_empty_q[e] &
            (pn_wgt_first_q[e*UQ_W+:UQ_W] == q[UQ_W-1:0]));
      end
    end
  end

  assign pn_wgt_wait_q = pn_wgt_wait_bits_q;
  assign pn_wgt_arrive = pn_wgt_arrive_now_q;

  // PREDICTION MATCH
  wire [LOG2N-1:0] pn_wgt_row0_p0 = pn_req_row_p0[0+:LOG2N];
  wire [LOG2N-1:0] pn_wgt_row1_p0 = pn_req_row_p0[LOG2N+:LOG2N];

  reg [LANE-1:0] pn_wgt_match0_p0;
  reg [LANE-1:0] pn_wgt_match1_p0;
  reg [SLOTS-1:0] pn_wgt_forward_hit_p0;
  reg [SLOTS*WGT_W-1:0] pn_wgt_forward_p0;
  reg [LANE-1:0] pn_wgt_ride_p0;

  always @* begin
    pn_wgt_forward_p0 = {(SLOTS * WGT_W) {1'b0}};
    for (e = 0; e < LANE; e = e + 1) begin
      pn_wgt_match0_p0[e] = pn_req_rvalid_p0[0] & pn_wgt_valid_q[e] &
          (pn_wgt_row_q[e*LOG2N+:LOG2N] == pn_wgt_row0_p0);
      pn_wgt_match1_p0[e] = pn_req_rvalid_p0[1] & pn_wgt_valid_q[e] &
          (pn_wgt_row_q[e*LOG2N+:LOG2N] == pn_wgt_row1_p0);
      pn_wgt_forward_p0[0+:WGT_W] = pn_wgt_forward_p0[0+:WGT_W] |
          (pn_wgt_value_q[e*WGT_W+:WGT_W] & {WGT_W{pn_wgt_match0_p0[e] & pn_wgt_known_q[e]}});
      pn_wgt_forward_p0[WGT_W+:WGT_W] = pn_wgt_forward_p0[WGT_W+:WGT_W] |
          (pn_wgt_value_q[e*WGT_W+:WGT_W] & {WGT_W{pn_wgt_match1_p0[e] & pn_wgt_known_q[e]}});
    end
    pn_wgt_forward_hit_p0[0] = |(pn_wgt_match0_p0 & pn_wgt_known_q);
    pn_wgt_forward_hit_p0[1] = |(pn_wgt_match1_p0 & pn_wgt_known_q);
    pn_wgt_ride_p0 = (pn_wgt_match0_p0 | pn_wgt_match1_p0) & pn_wgt_waiting_q;
  end

  // OP MATCH
  wire [LOG2N-1:0] pn_wgt_op_row0_q = pn_trn_op_row_q[0+:LOG2N];
  wire [LOG2N-1:0] pn_wgt_op_row1_q = pn_trn_op_row_q[LOG2N+:LOG2N];
  wire [UQ_W-1:0] pn_wgt_op_entry0_q = pn_trn_op_entry_q[0+:UQ_W];
  wire [UQ_W-1:0] pn_wgt_op_entry1_q = pn_trn_op_entry_q[UQ_W+:UQ_W];
  wire pn_wgt_inc0_q = pn_trn_op_inc_q[0];
  wire pn_wgt_inc1_q = pn_trn_op_inc_q[1];

  // Op valid qualifies the matches to keep an empty op stage from spreading
  // unknowns.
  reg [LANE-1:0] pn_wgt_op_match0_q;
  reg [LANE-1:0] pn_wgt_op_match1_q;

  always @* begin
    for (e = 0; e < LANE; e = e + 1) begin
      pn_wgt_op_match0_q[e] = pn_trn_op_valid_q[0] & pn_wgt_valid_q[e] &
          (pn_wgt_row_q[e*LOG2N+:LOG2N] == pn_wgt_op_row0_q);
      pn_wgt_op_match1_q[e] = pn_trn_op_valid_q[1] & pn_wgt_valid_q[e] &
          (pn_wgt_row_q[e*LOG2N+:LOG2N] == pn_wgt_op_row1_q);
    end
  end

  // entries from the pointer up
  wire [LANE-1:0] pn_wgt_upper_q = {LANE{1'b1}} << pn_wgt_victim_ptr_q;

  // A waiting entry accepts an op of its own sign, or any op while it holds
  // none.
  wire [LANE-1:0] pn_wgt_accept0_q = pn_wgt_waiting_q &
      (pn_wgt_empty_q | (pn_wgt_inc0_q ? pn_wgt_sign_q : ~pn_wgt_sign_q));
  wire [LANE-1:0] pn_wgt_accept1_q = pn_wgt_waiting_q &
      (pn_wgt_empty_q | (pn_wgt_inc1_q ? pn_wgt_sign_q : ~pn_wgt_sign_q));

  wire pn_wgt_hit0_q = |pn_wgt_op_match0_q;
  wire pn_wgt_hit1_q = |pn_wgt_op_match1_q;
  wire pn_wgt_held0_q = |(pn_wgt_op_match0_q & pn_wgt_known_q);
  wire pn_wgt_held1_q = |(pn_wgt_op_match1_q & pn_wgt_known_q);
  wire pn_wgt_joinable0_q = |(pn_wgt_op_match0_q & pn_wgt_accept0_q);
  wire pn_wgt_joinable1_q = |(pn_wgt_op_match1_q & pn_wgt_accept1_q);
  wire pn_wgt_same_row_q = (pn_wgt_op_row1_q == pn_wgt_op_row0_q);

  // VICTIM CANDIDATES
  // Both candidates come from registers alone, and the three searches run side
  // by side. Candidate 0 is the first free entry from the pointer up, taken
  // from the entries not recently used where there are any. Candidate 1 is the
  // last free entry before the pointer, or the first from the pointer up when
  // that is candidate 0. A free entry may still hold an op's row as a clean
  // weight, and the ops then pass it over. The entry of op 1's row is replaced
  // only when no other entry is free, and op 1 then waits.
  wire [LANE-1:0] pn_wgt_stale_q = pn_wgt_free_q & ~pn_wgt_recent_q;
  wire [LANE-1:0] pn_wgt_pool0_q = (|pn_wgt_stale_q) ? pn_wgt_stale_q : pn_wgt_free_q;
  wire [LANE-1:0] pn_wgt_candidate0_q = first_from(pn_wgt_pool0_q, pn_wgt_upper_q);
  wire [LANE-1:0] pn_wgt_first_free_q = first_from(pn_wgt_free_q, pn_wgt_upper_q);
  wire [LANE-1:0] pn_wgt_last_free_q = last_before(pn_wgt_free_q, pn_wgt_upper_q);
  wire [LANE-1:0] pn_wgt_candidate1_q = (|(pn_wgt_last_free_q & pn_wgt_candidate0_q)) ?
      pn_wgt_first_free_q : pn_wgt_last_free_q;
  wire pn_wgt_any_free_q = |pn_wgt_free_q;
  wire pn_wgt_two_free_q = two_or_more(pn_wgt_free_q);
  wire pn_wgt_candidate0_op0_q = |(pn_wgt_candidate0_q & pn_wgt_op_match0_q);
  wire pn_wgt_candidate0_op1_q = |(pn_wgt_candidate0_q & pn_wgt_op_match1_q);

  // OP TAKE
  wire pn_wgt_take0_q = pn_trn_op_valid_q[0] & ~pn_wgt_sweep_q &
      (pn_wgt_held0_q | pn_wgt_joinable0_q | (~pn_wgt_hit0_q & pn_wgt_any_free_q));
  wire pn_wgt_alloc0_q = pn_wgt_take0_q & ~pn_wgt_hit0_q;
  wire pn_wgt_room1_q = pn_wgt_alloc0_q ? pn_wgt_two_free_q :
      pn_wgt_any_free_q & (~pn_wgt_candidate0_op0_q | pn_wgt_two_free_q);
  wire pn_wgt_take1_q = pn_trn_op_valid_q[1] & pn_wgt_take0_q &
      ~(pn_wgt_alloc0_q & pn_wgt_candidate0_op1_q & ~pn_wgt_two_free_q) &
      (pn_wgt_same_row_q ? (pn_wgt_held0_q | (pn_wgt_inc1_q == pn_wgt_inc0_q)) :
      (pn_wgt_held1_q | pn_wgt_joinable1_q | (~pn_wgt_hit1_q & pn_wgt_room1_q)));
  wire pn_wgt_alloc1_q = pn_wgt_take1_q & ~pn_wgt_same_row_q & ~pn_wgt_hit1_q;

  wire [LANE-1:0] pn_wgt_victim0_q =
      (pn_wgt_candidate0_op1_q & pn_wgt_two_free_q) ? pn_wgt_candidate1_q : pn_wgt_candidate0_q;
  wire [LANE-1:0] pn_wgt_victim1_q =
      (pn_wgt_alloc0_q | pn_wgt_candidate0_op0_q) ? pn_wgt_candidate1_q : pn_wgt_candidate0_q;
  wire [LANE-1:0] pn_wgt_alloc0_sel_q = {LANE{pn_wgt_alloc0_q}} & pn_wgt_victim0_q;
  wire [LANE-1:0] pn_wgt_alloc1_sel_q = {LANE{pn_wgt_alloc1_q}} & pn_wgt_victim1_q;

  // held weights step, waiting ones count
  wire [LANE-1:0] pn_wgt_apply0_q = {LANE{pn_wgt_take0_q}} & pn_wgt_op_match0_q & pn_wgt_known_q;
  wire [LANE-1:0] pn_wgt_apply1_q = {LANE{pn_wgt_take1_q}} & pn_wgt_op_match1_q & pn_wgt_known_q;
  wire [LANE-1:0] pn_wgt_join0_q = {LANE{pn_wgt_take0_q}} & pn_wgt_op_match0_q & pn_wgt_waiting_q;
  wire [LANE-1:0] pn_wgt_join1_q = {LANE{pn_wgt_take1_q}} & pn_wgt_op_match1_q & pn_wgt_waiting_q;

  assign pn_wgt_op_take = {pn_wgt_take1_q, pn_wgt_take0_q};

  // TAKE REPORT
  wire [LANE-1:0] pn_wgt_target0_q = pn_wgt_hit0_q ? pn_wgt_op_match0_q : pn_wgt_victim0_q;
  wire [LANE-1:0] pn_wgt_target1_q = pn_wgt_same_row_q ? pn_wgt_target0_q :
      pn_wgt_hit1_q ? pn_wgt_op_match1_q : pn_wgt_victim1_q;

  assign pn_wgt_take_now  = {pn_wgt_take1_q & pn_wgt_held1_q, pn_wgt_take0_q & pn_wgt_held0_q};
  assign pn_wgt_take_slot = {encode(pn_wgt_target1_q), encode(pn_wgt_target0_q)};

  // COUNT UNITS
  // joined counts plus the ops
  reg [COUNT_W-1:0] pn_wgt_count_in0_q;
  reg [COUNT_W-1:0] pn_wgt_count_in1_q;

  always @* begin
    pn_wgt_count_in0_q = {COUNT_W{1'b0}};
    pn_wgt_count_in1_q = {COUNT_W{1'b0}};
    for (e = 0; e < LANE; e = e + 1) begin
      pn_wgt_count_in0_q = pn_wgt_count_in0_q | (pn_wgt_count_q[e*COUNT_W+:COUNT_W] &
          {COUNT_W{pn_wgt_op_match0_q[e]}});
      pn_wgt_count_in1_q = pn_wgt_count_in1_q | (pn_wgt_count_q[e*COUNT_W+:COUNT_W] &
          {COUNT_W{pn_wgt_op_match1_q[e]}});
    end
  end

  wire pn_wgt_join_both_q = pn_wgt_take1_q & pn_wgt_same_row_q;
  wire [COUNT_W-1:0] pn_wgt_count0_q = pn_wgt_count_in0_q +
      {{(COUNT_W - 2) {1'b0}}, pn_wgt_join_both_q, ~pn_wgt_join_both_q};
  wire [COUNT_W-1:0] pn_wgt_count1_q = pn_wgt_count_in1_q + {{(COUNT_W - 1) {1'b0}}, 1'b1};

  // STEP UNITS
  reg [WGT_W-1:0] pn_wgt_step_in0_q;
  reg [WGT_W-1:0] pn_wgt_step_in1_q;

  always @* begin
    pn_wgt_step_in0_q = {WGT_W{1'b0}};
    pn_wgt_step_in1_q = {WGT_W{1'b0}};
    for (e = 0; e < LANE; e = e + 1) begin
      pn_wgt_step_in0_q = pn_wgt_step_in0_q | (pn_wgt_value_q[e*WGT_W+:WGT_W] &
          {WGT_W{pn_wgt_op_match0_q[e] & pn_wgt_known_q[e]}});
      pn_wgt_step_in1_q = pn_wgt_step_in1_q | (pn_wgt_value_q[e*WGT_W+:WGT_W] &
          {WGT_W{pn_wgt_op_match1_q[e] & pn_wgt_known_q[e]}});
    end
  end

  wire [WGT_W-1:0] pn_wgt_step0_q = step(pn_wgt_step_in0_q, pn_wgt_inc0_q);
  // unit 1 continues from unit 0 on one weight
  wire [WGT_W-1:0] pn_wgt_step_base1_q = pn_wgt_same_row_q ? pn_wgt_step0_q : pn_wgt_step_in1_q;
  wire [WGT_W-1:0] pn_wgt_step1_q = step(pn_wgt_step_base1_q, pn_wgt_inc1_q);

  // SETTLE UNITS
  // One entry at most arrives on a sub-bank, because rows in a lane are
  // distinct. An op deferred into an entry whose value arrives in the same
  // cycle is counted at once.
  wire pn_wgt_join_arrive0_q = pn_wgt_take0_q & |(pn_wgt_op_match0_q & pn_wgt_arrive_now_q);
  wire pn_wgt_join_arrive1_q = pn_wgt_take1_q & |(pn_wgt_op_match1_q & pn_wgt_arrive_now_q);

  reg [SUBBANKS*WGT_W-1:0] pn_wgt_settled_p1;
  reg [SUBBANKS-1:0] pn_wgt_changed_p1;
  reg [SUBBANKS*LANE-1:0] pn_wgt_arrive_sub_q;  // bit b*LANE+e: entry e arrives on sub-bank b
  reg [COUNT_W-1:0] pn_wgt_settle_base_p1;
  reg [COUNT_W-1:0] pn_wgt_settle_count_p1;
  reg pn_wgt_settle_sign_p1;
  reg [SLOTS-1:0] pn_wgt_settle_join_p1;
  reg [WGT_W-1:0] pn_wgt_old_p1;

  always @* begin
    for (b = 0; b < SUBBANKS; b = b + 1) begin
      pn_wgt_arrive_sub_q[b*LANE+:LANE] = pn_wgt_arrive_now_q & pn_wgt_on_sub_q[b*LANE+:LANE];
      pn_wgt_settle_base_p1 = {COUNT_W{1'b0}};
      for (e = 0; e < LANE; e = e + 1) begin
        pn_wgt_settle_base_p1 = pn_wgt_settle_base_p1 |
            (pn_wgt_count_q[e*COUNT_W+:COUNT_W] & {COUNT_W{pn_wgt_arrive_sub_q[b*LANE+e]}});
      end
      pn_wgt_settle_join_p1 = {
        pn_wgt_join_arrive1_q & (pn_wgt_op_row1_q[SUB_W-1:0] == b[SUB_W-1:0]),
        pn_wgt_join_arrive0_q & (pn_wgt_op_row0_q[SUB_W-1:0] == b[SUB_W-1:0])
      };
      pn_wgt_settle_count_p1 = pn_wgt_settle_base_p1 +
          {{(COUNT_W - 1) {1'b0}}, pn_wgt_settle_join_p1[0]} +
          {{(COUNT_W - 1) {1'b0}}, pn_wgt_settle_join_p1[1]};

      // sign of the first joining op
      if (pn_wgt_settle_base_p1 == {COUNT_W{1'b0}})
        pn_wgt_settle_sign_p1 = pn_wgt_settle_join_p1[0] ? pn_wgt_inc0_q : pn_wgt_inc1_q;
      else pn_wgt_settle_sign_p1 = |(pn_wgt_arrive_sub_q[b*LANE+:LANE] & pn_wgt_sign_q);

      pn_wgt_old_p1 = pn_wgt_ram_rdata_p1[b*WGT_W+:WGT_W];
      pn_wgt_settled_p1[b*WGT_W+:WGT_W] =
          settle(pn_wgt_old_p1, pn_wgt_settle_sign_p1, pn_wgt_settle_count_p1);
      pn_wgt_changed_p1[b] = (pn_wgt_settle_count_p1 != {COUNT_W{1'b0}}) &
          (pn_wgt_old_p1 != (pn_wgt_settle_sign_p1 ? WGT_MAX : WGT_MIN));
    end
  end

  // SUB-BANK ACCESS
  reg [SUBBANKS-1:0] pn_wgt_use0_p0;
  reg [SUBBANKS-1:0] pn_wgt_use1_p0;
  reg [SUBBANKS-1:0] pn_wgt_busy_p0;
  reg [SUBBANKS-1:0] pn_wgt_covered_p0;
  reg [SUBBANKS-1:0] pn_wgt_want_live_p0;
  reg [SUBBANKS-1:0] pn_wgt_lane_go_p0;
  reg [SUBBANKS-1:0] pn_wgt_merged_p0;
  reg [SUBBANKS-1:0] pn_wgt_in_place_p0;
  reg [SUBBANKS-1:0] pn_wgt_served_p0;
  reg [LANE-1:0] pn_wgt_written_p0;
  reg [LANE-1:0] pn_wgt_issued_p0;
  reg [LANE-1:0] pn_wgt_want_onehot_q;
  reg [SUBROW_W-1:0] pn_wgt_want_row_sel_q;
  reg [SUBROW_W-1:0] pn_wgt_predict_p0;

  always @* begin
    pn_wgt_written_p0 = {LANE{1'b0}};
    pn_wgt_issued_p0  = {LANE{1'b0}};
    for (b = 0; b < SUBBANKS; b = b + 1) begin
      pn_wgt_want_onehot_q  = pn_wgt_want_entry_q[b*LANE+:LANE];
      pn_wgt_want_row_sel_q = {SUBROW_W{1'b0}};
      for (e = 0; e < LANE; e = e + 1) begin
        pn_wgt_want_row_sel_q = pn_wgt_want_row_sel_q |
            (pn_wgt_row_q[e*LOG2N+SUB_W+:SUBROW_W] & {SUBROW_W{pn_wgt_want_onehot_q[e]}});
      end
      pn_wgt_use0_p0[b] = pn_req_rvalid_p0[0] & (pn_wgt_row0_p0[SUB_W-1:0] == b[SUB_W-1:0]);
      pn_wgt_use1_p0[b] = pn_req_rvalid_p0[1] & (pn_wgt_row1_p0[SUB_W-1:0] == b[SUB_W-1:0]);
      pn_wgt_busy_p0[b] = pn_wgt_use0_p0[b] | pn_wgt_use1_p0[b];
      pn_wgt_predict_p0 = pn_wgt_use0_p0[b] ? pn_wgt_row0_p0[LOG2N-1:SUB_W] :
          pn_wgt_row1_p0[LOG2N-1:SUB_W];

      // A prediction read of the cover row is served from the lane, so the
      // sub-bank is free for the lane's own access.
      pn_wgt_covered_p0[b] = pn_wgt_busy_p0[b] & pn_wgt_cover_valid_q[b] &
          (pn_wgt_predict_p0 == pn_wgt_cover_row_q[b*SUBROW_W+:SUBROW_W]);
      pn_wgt_want_live_p0[b] = (pn_wgt_want_write_q[b] ?
          |(pn_wgt_want_onehot_q & pn_wgt_dirty_q) :
          |(pn_wgt_want_onehot_q & pn_wgt_waiting_q & ~pn_wgt_arrive_q));
      pn_wgt_lane_go_p0[b] = pn_wgt_want_live_p0[b] & ~pn_wgt_sweep_q &
          (~pn_wgt_busy_p0[b] | pn_wgt_covered_p0[b]);
      // A write-back replaces a prediction read of its own row, and a read
      // rides one.
      pn_wgt_merged_p0[b] = pn_wgt_want_live_p0[b] & ~pn_wgt_sweep_q & pn_wgt_busy_p0[b] &
          (pn_wgt_predict_p0 == pn_wgt_want_row_sel_q);
      pn_wgt_in_place_p0[b] = pn_wgt_merged_p0[b] & pn_wgt_want_write_q[b];
      pn_wgt_served_p0[b] = pn_wgt_lane_go_p0[b] | pn_wgt_merged_p0[b];

      pn_wgt_ram_ce_p0[b] = pn_wgt_sweep_q | pn_wgt_busy_p0[b] | pn_wgt_lane_go_p0[b];
      pn_wgt_ram_we_p0[b] = pn_wgt_sweep_q | (pn_wgt_lane_go_p0[b] & pn_wgt_want_write_q[b]) |
          pn_wgt_in_place_p0[b];
      pn_wgt_ram_addr_p0[b*SUBROW_W+:SUBROW_W] = pn_wgt_sweep_q ? pn_wgt_sweep_row_q :
          pn_wgt_lane_go_p0[b] ? pn_wgt_want_row_sel_q : pn_wgt_predict_p0;
      pn_wgt_ram_wdata_p0[b*WGT_W+:WGT_W] = {WGT_W{1'b0}};
      for (e = 0; e < LANE; e = e + 1) begin
        pn_wgt_ram_wdata_p0[b*WGT_W+:WGT_W] = pn_wgt_ram_wdata_p0[b*WGT_W+:WGT_W] |
            (pn_wgt_value_q[e*WGT_W+:WGT_W] & {WGT_W{pn_wgt_want_onehot_q[e] & ~pn_wgt_sweep_q}});
      end

      if (pn_wgt_served_p0[b] & pn_wgt_want_write_q[b])
        pn_wgt_written_p0 = pn_wgt_written_p0 | pn_wgt_want_onehot_q;
      if (pn_wgt_lane_go_p0[b] & ~pn_wgt_want_write_q[b])
        pn_wgt_issued_p0 = pn_wgt_issued_p0 | pn_wgt_want_onehot_q;
    end
  end

  // COVER FILL
  // A lane access blocked by prediction reads of a row the lane does not hold
  // loads that row into a free entry from the read itself. The row then becomes
  // the sub-bank's cover, and its next prediction read frees the sub-bank.
  wire [SUBBANKS-1:0] pn_wgt_blocked_p0 = pn_wgt_want_live_p0 & pn_wgt_busy_p0 & ~pn_wgt_served_p0;
  wire pn_wgt_fill0_p0 = |(pn_wgt_blocked_p0 & pn_wgt_use0_p0) & ~|pn_wgt_match0_p0;
  wire pn_wgt_fill1_p0 = |(pn_wgt_blocked_p0 & pn_wgt_use1_p0) & ~|pn_wgt_match1_p0;
  wire pn_wgt_fill_p0 = (pn_wgt_fill0_p0 | pn_wgt_fill1_p0) & ~pn_wgt_alloc0_q &
      ~pn_wgt_alloc1_q & pn_wgt_any_free_q & ~pn_wgt_candidate0_op0_q & ~pn_wgt_candidate0_op1_q &
      ~pn_wgt_sweep_q;
  wire [LOG2N-1:0] pn_wgt_fill_row_p0 = pn_wgt_fill0_p0 ? pn_wgt_row0_p0 : pn_wgt_row1_p0;
  wire [LANE-1:0] pn_wgt_fill_sel_p0 = {LANE{pn_wgt_fill_p0}} & pn_wgt_candidate0_q;
  wire [LANE-1:0] pn_wgt_claim_p0 = pn_wgt_alloc0_sel_q | pn_wgt_alloc1_sel_q | pn_wgt_fill_sel_p0;

  // NEXT WANTS
  // The access served this cycle and the reads that ride a prediction read are
  // passed over, because their entries change state only at the edge.
  reg [SUBBANKS-1:0] pn_wgt_want_write_next;
  reg [SUBBANKS*LANE-1:0] pn_wgt_want_entry_next;
  reg [LANE-1:0] pn_wgt_reads_p0;
  reg [LANE-1:0] pn_wgt_writes_p0;
  reg [LANE-1:0] pn_wgt_pick_p0;

  always @* begin
    for (b = 0; b < SUBBANKS; b = b + 1) begin
      pn_wgt_reads_p0 = pn_wgt_waiting_q & ~pn_wgt_arrive_q & ~pn_wgt_ride_p0 & ~pn_wgt_issued_p0 &
          pn_wgt_on_sub_q[b*LANE+:LANE];
      pn_wgt_writes_p0 = pn_wgt_dirty_q & ~pn_wgt_written_p0 & pn_wgt_on_sub_q[b*LANE+:LANE];
      pn_wgt_want_write_next[b] = ~|pn_wgt_reads_p0;
      pn_wgt_pick_p0 = lowest(pn_wgt_want_write_next[b] ? pn_wgt_writes_p0 : pn_wgt_reads_p0);
      pn_wgt_want_entry_next[b*LANE+:LANE] = pn_wgt_pick_p0;
    end
  end

  // ENTRY UPDATE
  // An entry allocated on the row of this cycle's prediction read takes its
  // old value from that read.
  wire pn_wgt_alloc_ride0_p0 =
      (pn_req_rvalid_p0[0] & (pn_wgt_op_row0_q == pn_wgt_row0_p0)) |
      (pn_req_rvalid_p0[1] & (pn_wgt_op_row0_q == pn_wgt_row1_p0));
  wire pn_wgt_alloc_ride1_p0 =
      (pn_req_rvalid_p0[0] & (pn_wgt_op_row1_q == pn_wgt_row0_p0)) |
      (pn_req_rvalid_p0[1] & (pn_wgt_op_row1_q == pn_wgt_row1_p0));

  // One row source serves op 0 allocation and a fill, which never fall in the
  // same cycle.
  wire [LOG2N-1:0] pn_wgt_claim_row_p0 = pn_wgt_alloc0_q ? pn_wgt_op_row0_q : pn_wgt_fill_row_p0;
  wire [LANE-1:0] pn_wgt_row_sel0_p0 = pn_wgt_alloc0_sel_q | pn_wgt_fill_sel_p0;

  // fields from the first claiming or joining op
  wire [LANE-1:0] pn_wgt_by_op0_q = pn_wgt_alloc0_sel_q | pn_wgt_join0_q;
  wire [LANE-1:0] pn_wgt_by_op1_q = (pn_wgt_alloc1_sel_q | pn_wgt_join1_q) & ~pn_wgt_join0_q;
  wire [LANE-1:0] pn_wgt_new_first0_q = pn_wgt_alloc0_sel_q | (pn_wgt_join0_q & pn_wgt_empty_q);
  wire [LANE-1:0] pn_wgt_new_first1_q = pn_wgt_alloc1_sel_q |
      (pn_wgt_join1_q & ~pn_wgt_join0_q & pn_wgt_empty_q);

  genvar g;

  generate
    for (g = 0; g < LANE; g = g + 1) begin : g_entry
      wire pn_wgt_keep_row_p0 = ~pn_wgt_row_sel0_p0[g] & ~pn_wgt_alloc1_sel_q[g];
      wire pn_wgt_keep_count_p0 = ~pn_wgt_by_op0_q[g] & ~pn_wgt_by_op1_q[g] & ~pn_wgt_fill_sel_p0[g];
      wire pn_wgt_keep_first_q = ~pn_wgt_new_first0_q[g] & ~pn_wgt_new_first1_q[g];
      wire pn_wgt_keep_value_p1 = ~pn_wgt_arrive_now_q[g] & ~pn_wgt_apply0_q[g] &
          ~pn_wgt_apply1_q[g];
      wire pn_wgt_step0_sel_q = pn_wgt_apply0_q[g] & ~pn_wgt_apply1_q[g];
      reg [WGT_W-1:0] pn_wgt_value_next;
      reg pn_wgt_changed_next;
      integer sub;

      always @* begin
        pn_wgt_value_next = (pn_wgt_value_q[g*WGT_W+:WGT_W] & {WGT_W{pn_wgt_keep_value_p1}}) |
            (pn_wgt_step0_q & {WGT_W{pn_wgt_step0_sel_q}}) |
            (pn_wgt_step1_q & {WGT_W{pn_wgt_apply1_q[g]}});
        pn_wgt_changed_next = 1'b0;
        for (sub = 0; sub < SUBBANKS; sub = sub + 1) begin
          pn_wgt_changed_next = pn_wgt_changed_next |
              (pn_wgt_changed_p1[sub] & pn_wgt_arrive_sub_q[sub*LANE+g]);
          pn_wgt_value_next = pn_wgt_value_next | (pn_wgt_settled_p1[sub*WGT_W+:WGT_W] &
              {WGT_W{pn_wgt_arrive_sub_q[sub*LANE+g]}});
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pn_wgt_valid_q[g] <= 1'b0;
          pn_wgt_known_q[g] <= 1'b0;
          pn_wgt_dirty_q[g] <= 1'b0;
        end else if (pn_wgt_claim_p0[g]) begin
          pn_wgt_valid_q[g] <= 1'b1;
          pn_wgt_known_q[g] <= 1'b0;
          pn_wgt_dirty_q[g] <= 1'b0;
        end else if (pn_wgt_arrive_now_q[g]) begin
          pn_wgt_known_q[g] <= 1'b1;
          pn_wgt_dirty_q[g] <= pn_wgt_changed_next;
        end else if (pn_wgt_held_q[g]) begin
          pn_wgt_dirty_q[g] <= (pn_wgt_dirty_q[g] & ~pn_wgt_written_p0[g]) |
              pn_wgt_apply0_q[g] | pn_wgt_apply1_q[g];
        end
      end

      // These fields have no reset, because allocation writes them before any
      // use.
      always @(posedge clk) begin
        pn_wgt_row_q[g*LOG2N+:LOG2N] <=
            (pn_wgt_claim_row_p0 & {LOG2N{pn_wgt_row_sel0_p0[g]}}) |
            (pn_wgt_op_row1_q & {LOG2N{pn_wgt_alloc1_sel_q[g]}}) |
            (pn_wgt_row_q[g*LOG2N+:LOG2N] & {LOG2N{pn_wgt_keep_row_p0}});
        pn_wgt_count_q[g*COUNT_W+:COUNT_W] <=
            (pn_wgt_count0_q & {COUNT_W{pn_wgt_by_op0_q[g]}}) |
            (pn_wgt_count1_q & {COUNT_W{pn_wgt_by_op1_q[g]}}) |
            (pn_wgt_count_q[g*COUNT_W+:COUNT_W] & {COUNT_W{pn_wgt_keep_count_p0}});
        pn_wgt_sign_q[g] <= (pn_wgt_inc0_q & pn_wgt_new_first0_q[g]) |
            (pn_wgt_inc1_q & pn_wgt_new_first1_q[g]) | (pn_wgt_sign_q[g] & pn_wgt_keep_first_q);
        pn_wgt_first_q[g*UQ_W+:UQ_W] <=
            (pn_wgt_op_entry0_q & {UQ_W{pn_wgt_new_first0_q[g]}}) |
            (pn_wgt_op_entry1_q & {UQ_W{pn_wgt_new_first1_q[g]}}) |
            (pn_wgt_first_q[g*UQ_W+:UQ_W] & {UQ_W{pn_wgt_keep_first_q}});
        pn_wgt_value_q[g*WGT_W+:WGT_W] <= pn_wgt_value_next;
      end
    end
  endgenerate

  // REPLACEMENT AND ARRIVAL
  wire [LANE-1:0] pn_wgt_touched_p0 = ((pn_wgt_match0_p0 | pn_wgt_match1_p0) & pn_wgt_known_q) |
      pn_wgt_apply0_q | pn_wgt_apply1_q | pn_wgt_join0_q | pn_wgt_join1_q | pn_wgt_claim_p0;
  wire pn_wgt_age_out_p0 = (pn_wgt_alloc0_q | pn_wgt_fill_p0) & ~|pn_wgt_stale_q;
  wire [LANE-1:0] pn_wgt_recent_next = (pn_wgt_recent_q & ~{LANE{pn_wgt_age_out_p0}}) |
      pn_wgt_touched_p0;
  wire [LANE-1:0] pn_wgt_arrive_next = pn_wgt_ride_p0 | pn_wgt_issued_p0 | pn_wgt_fill_sel_p0 |
      (pn_wgt_alloc0_sel_q & {LANE{pn_wgt_alloc_ride0_p0}}) |
      (pn_wgt_alloc1_sel_q & {LANE{pn_wgt_alloc_ride1_p0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_wgt_arrive_q     <= {LANE{1'b0}};
      pn_wgt_recent_q     <= {LANE{1'b0}};
      pn_wgt_victim_ptr_q <= {LANE_W{1'b0}};
    end else begin
      pn_wgt_arrive_q <= pn_wgt_arrive_next;
      pn_wgt_recent_q <= pn_wgt_recent_next;
      if (pn_wgt_alloc1_q) pn_wgt_victim_ptr_q <= encode(pn_wgt_victim1_q) + 1'b1;
      else if (pn_wgt_alloc0_q) pn_wgt_victim_ptr_q <= encode(pn_wgt_victim0_q) + 1'b1;
      else if (pn_wgt_fill_p0) pn_wgt_victim_ptr_q <= encode(pn_wgt_candidate0_q) + 1'b1;
    end
  end

  // WANT REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_wgt_want_write_q <= {SUBBANKS{1'b0}};
      pn_wgt_want_entry_q <= {(SUBBANKS * LANE) {1'b0}};
    end else begin
      pn_wgt_want_write_q <= pn_wgt_want_write_next;
      pn_wgt_want_entry_q <= pn_wgt_want_entry_next;
    end
  end

  // COVER REGISTERS
  // A cover is dropped when its entry is given another row, and is not set on
  // an entry that is given another row in the same cycle.
  reg [SUBBANKS-1:0] pn_wgt_cover_set_p0;
  reg [SUBBANKS-1:0] pn_wgt_cover_lost_p0;
  reg [SUBBANKS-1:0] pn_wgt_cover_hit_p0;

  always @* begin
    for (b = 0; b < SUBBANKS; b = b + 1) begin
      pn_wgt_cover_lost_p0[b] = |(pn_wgt_claim_p0 & decode(pn_wgt_cover_entry_q[b*LANE_W+:LANE_W]));
      pn_wgt_cover_hit_p0[b] = (pn_wgt_use0_p0[b] & pn_wgt_forward_hit_p0[0]) |
          (pn_wgt_use1_p0[b] & pn_wgt_forward_hit_p0[1]);
      pn_wgt_cover_set_p0[b] =
          (pn_wgt_use0_p0[b] & |(pn_wgt_match0_p0 & pn_wgt_known_q & ~pn_wgt_claim_p0)) |
          (pn_wgt_use1_p0[b] & |(pn_wgt_match1_p0 & pn_wgt_known_q & ~pn_wgt_claim_p0));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_wgt_cover_valid_q <= {SUBBANKS{1'b0}};
    end else begin
      pn_wgt_cover_valid_q <= (pn_wgt_cover_valid_q & ~pn_wgt_cover_lost_p0 & ~pn_wgt_cover_hit_p0) |
          pn_wgt_cover_set_p0;
    end
  end

  // Entry and row load on every forward hit of the sub-bank, and only the
  // valid bit waits for the claim check. This keeps the claim off their
  // enables.
  always @(posedge clk) begin
    for (b = 0; b < SUBBANKS; b = b + 1) begin
      if (pn_wgt_cover_hit_p0[b]) begin
        if (pn_wgt_use0_p0[b]) begin
          pn_wgt_cover_entry_q[b*LANE_W+:LANE_W]   <= encode(pn_wgt_match0_p0);
          pn_wgt_cover_row_q[b*SUBROW_W+:SUBROW_W] <= pn_wgt_row0_p0[LOG2N-1:SUB_W];
        end else begin
          pn_wgt_cover_entry_q[b*LANE_W+:LANE_W]   <= encode(pn_wgt_match1_p0);
          pn_wgt_cover_row_q[b*SUBROW_W+:SUBROW_W] <= pn_wgt_row1_p0[LOG2N-1:SUB_W];
        end
      end
    end
  end

  // FORWARDING REGISTERS
  // The weight select is kept one-hot, which leaves a single AND-OR level
  // after the macros in P1.
  wire [SUBBANKS-1:0] pn_wgt_sub0_p0 = {{(SUBBANKS - 1) {1'b0}}, 1'b1} << pn_wgt_row0_p0[SUB_W-1:0];
  wire [SUBBANKS-1:0] pn_wgt_sub1_p0 = {{(SUBBANKS - 1) {1'b0}}, 1'b1} << pn_wgt_row1_p0[SUB_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_wgt_read_select_q <= {(SLOTS * SELECT_W) {1'b0}};
    end else begin
      pn_wgt_read_select_q <= {
        pn_wgt_forward_hit_p0[1],
        pn_wgt_sub1_p0 & {SUBBANKS{~pn_wgt_forward_hit_p0[1]}},
        pn_wgt_forward_hit_p0[0],
        pn_wgt_sub0_p0 & {SUBBANKS{~pn_wgt_forward_hit_p0[0]}}
      };
    end
  end

  always @(posedge clk) begin
    pn_wgt_forward_q <= pn_wgt_forward_p0;
  end

  // PREDICTION WEIGHTS
  reg [SLOTS*WGT_W-1:0] pn_wgt_weight_sel_p1;

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      pn_wgt_weight_sel_p1[s*WGT_W+:WGT_W] = pn_wgt_forward_q[s*WGT_W+:WGT_W] &
          {WGT_W{pn_wgt_read_select_q[s*SELECT_W+SUBBANKS]}};
      for (b = 0; b < SUBBANKS; b = b + 1) begin
        pn_wgt_weight_sel_p1[s*WGT_W+:WGT_W] = pn_wgt_weight_sel_p1[s*WGT_W+:WGT_W] |
            (pn_wgt_ram_rdata_p1[b*WGT_W+:WGT_W] & {WGT_W{pn_wgt_read_select_q[s*SELECT_W+b]}});
      end
    end
  end

  assign pn_wgt_weight_p1 = pn_wgt_weight_sel_p1;

endmodule
