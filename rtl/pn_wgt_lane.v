// Training lane of one weight bank: write-back buffer, forwarding and sub-bank access.

module pn_wgt_lane #(
    parameter integer H            = 31,
    parameter integer LOG2N        = 10,
    parameter integer RING_W       = 6,
    parameter integer UQ_W         = 4,
    parameter integer LANE_ENTRIES = 16
) (
    input wire clk,
    input wire rst_n,

    // CLEAR SWEEP
    input wire             sweep_q,
    input wire [LOG2N-3:0] sweep_row_q,

    // PREDICTION READS
    input  wire [        1:0] rvalid_p0,
    input  wire [2*LOG2N-1:0] row_p0,
    output wire [       15:0] weight_p1,

    // TRAINING OPS
    input  wire [          1:0] op_valid,
    input  wire [  2*LOG2N-1:0] op_row,
    input  wire [          1:0] op_inc,
    input  wire [   2*UQ_W-1:0] op_entry,
    output wire [          1:0] op_take,
    output wire [(1<<UQ_W)-1:0] op_done,

    // SUB-BANKS
    output reg  [            3:0] ram_ce_p0,
    output reg  [            3:0] ram_we_p0,
    output reg  [4*(LOG2N-2)-1:0] ram_addr_p0,
    output reg  [           31:0] ram_wdata_p0,
    input  wire [           31:0] ram_rdata_p1
);

  // verilator lint_off UNUSEDPARAM
  `include "pn_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ENTRY_W = (LANE_ENTRIES > 1) ? $clog2(LANE_ENTRIES) : 1;
  localparam integer COUNT_W = UQ_W + 1;
  localparam [WGT_W-1:0] WGT_MAX = {1'b0, {(WGT_W - 1) {1'b1}}};
  localparam [WGT_W-1:0] WGT_MIN = {1'b1, {(WGT_W - 1) {1'b0}}};
  localparam integer WIDE_W = ((COUNT_W > WGT_W) ? COUNT_W : WGT_W) + 2;

  function [WGT_W-1:0] step;
    input [WGT_W-1:0] value;
    input inc;
    begin
      if (inc) step = (value == WGT_MAX) ? value : value + 1'b1;
      else step = (value == WGT_MIN) ? value : value - 1'b1;
    end
  endfunction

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

  // lowest set bit
  // Each bit tests the bits below it with its own OR, so the search is a tree, not a ripple.
  function [LANE_ENTRIES-1:0] lowest;
    input [LANE_ENTRIES-1:0] bits;
    integer k;
    reg [LANE_ENTRIES-1:0] below;
    begin
      for (k = 0; k < LANE_ENTRIES; k = k + 1) begin
        below = ~({LANE_ENTRIES{1'b1}} << k);
        lowest[k] = bits[k] & ~|(bits & below);
      end
    end
  endfunction

  // highest set bit
  function [LANE_ENTRIES-1:0] highest;
    input [LANE_ENTRIES-1:0] bits;
    integer k;
    reg [LANE_ENTRIES-1:0] above;
    begin
      for (k = 0; k < LANE_ENTRIES; k = k + 1) begin
        above = {{(LANE_ENTRIES - 1) {1'b1}}, 1'b0} << k;
        highest[k] = bits[k] & ~|(bits & above);
      end
    end
  endfunction

  function [ENTRY_W-1:0] encode;
    input [LANE_ENTRIES-1:0] onehot;
    integer k;
    begin
      encode = {ENTRY_W{1'b0}};
      for (k = 0; k < LANE_ENTRIES; k = k + 1) begin
        if (onehot[k]) encode = encode | k[ENTRY_W-1:0];
      end
    end
  endfunction

  // ENTRY STATE
  reg [LANE_ENTRIES-1:0] valid_q;
  reg [LANE_ENTRIES-1:0] known_q;  // value held
  reg [LANE_ENTRIES-1:0] dirty_q;
  reg [LANE_ENTRIES-1:0] sign_q;  // sign of the merged ops of a waiting entry
  reg [LANE_ENTRIES-1:0] arrive_q;  // old value on the sub-bank output this cycle
  reg [LOG2N-1:0] row_q[0:LANE_ENTRIES-1];
  reg [WGT_W-1:0] value_q[0:LANE_ENTRIES-1];
  reg [COUNT_W-1:0] count_q[0:LANE_ENTRIES-1];
  reg [UQ-1:0] pending_q[0:LANE_ENTRIES-1];
  reg [LANE_ENTRIES-1:0] recent_q;  // touched since the replacement bits last cleared
  reg [ENTRY_W-1:0] victim_ptr_q;

  // SUB-BANK WANTS
  reg [SUBBANKS-1:0] want_valid_q;
  reg [SUBBANKS-1:0] want_write_q;
  reg [ENTRY_W-1:0] want_entry_q[0:SUBBANKS-1];
  reg [SUBROW_W-1:0] want_row_q[0:SUBBANKS-1];
  reg [SUBBANKS-1:0] cover_valid_q;  // a held row whose prediction reads the lane serves
  reg [ENTRY_W-1:0] cover_entry_q[0:SUBBANKS-1];
  reg [SUBROW_W-1:0] cover_row_q[0:SUBBANKS-1];

  // FORWARDING
  reg [WGT_W-1:0] forward_value_q[0:1];
  reg [SUBBANKS:0] read_select_q[0:1];  // sub-banks, then the lane

  wire [LOG2N-1:0] row0_p0 = row_p0[0+:LOG2N];
  wire [LOG2N-1:0] row1_p0 = row_p0[LOG2N+:LOG2N];
  wire [LOG2N-1:0] op_row0 = op_row[0+:LOG2N];
  wire [LOG2N-1:0] op_row1 = op_row[LOG2N+:LOG2N];
  wire [UQ_W-1:0] op_entry0 = op_entry[0+:UQ_W];
  wire [UQ_W-1:0] op_entry1 = op_entry[UQ_W+:UQ_W];

  wire [LANE_ENTRIES-1:0] waiting_q = valid_q & ~known_q;
  wire [LANE_ENTRIES-1:0] arrive_now = arrive_q & waiting_q;

  integer e;
  integer b;

  // PREDICTION MATCH
  reg [LANE_ENTRIES-1:0] match0_p0;
  reg [LANE_ENTRIES-1:0] match1_p0;
  reg [LANE_ENTRIES-1:0] ride_p0;
  reg [1:0] forward_hit_p0;
  reg [WGT_W-1:0] forward0_p0;
  reg [WGT_W-1:0] forward1_p0;
  reg [ENTRY_W-1:0] hit_entry0_p0;
  reg [ENTRY_W-1:0] hit_entry1_p0;

  always @* begin
    forward0_p0   = {WGT_W{1'b0}};
    forward1_p0   = {WGT_W{1'b0}};
    hit_entry0_p0 = {ENTRY_W{1'b0}};
    hit_entry1_p0 = {ENTRY_W{1'b0}};
    for (e = 0; e < LANE_ENTRIES; e = e + 1) begin
      match0_p0[e] = rvalid_p0[0] & valid_q[e] & (row_q[e] == row0_p0);
      match1_p0[e] = rvalid_p0[1] & valid_q[e] & (row_q[e] == row1_p0);
      if (match0_p0[e] & known_q[e]) begin
        forward0_p0   = forward0_p0 | value_q[e];
        hit_entry0_p0 = hit_entry0_p0 | e[ENTRY_W-1:0];
      end
      if (match1_p0[e] & known_q[e]) begin
        forward1_p0   = forward1_p0 | value_q[e];
        hit_entry1_p0 = hit_entry1_p0 | e[ENTRY_W-1:0];
      end
    end
    forward_hit_p0[0] = |(match0_p0 & known_q);
    forward_hit_p0[1] = |(match1_p0 & known_q);
    ride_p0 = (match0_p0 | match1_p0) & waiting_q;
  end

  // SUB-BANK ACCESS
  // The cover entry must still hold its row; the check uses registers only.
  reg [SUBBANKS-1:0] cover_live;

  always @* begin
    for (b = 0; b < SUBBANKS; b = b + 1) begin
      cover_live[b] = cover_valid_q[b] & known_q[cover_entry_q[b]] &
          (row_q[cover_entry_q[b]] == {cover_row_q[b], b[SUB_W-1:0]});
    end
  end

  reg [SUBBANKS-1:0] busy_p0;
  reg [SUBBANKS-1:0] want_live_p0;
  reg [SUBBANKS-1:0] lane_go_p0;
  reg [SUBBANKS-1:0] in_place_p0;
  reg [SUBBANKS-1:0] served_p0;
  reg [SUBROW_W-1:0] predict_row_p0[0:SUBBANKS-1];
  reg [LANE_ENTRIES-1:0] write_done_p0;
  reg [LANE_ENTRIES-1:0] read_issue_p0;
  reg [SUBBANKS-1:0] use0_p0;
  reg [SUBBANKS-1:0] use1_p0;
  reg [SUBBANKS-1:0] covered_p0;
  reg same_row;

  always @* begin
    write_done_p0 = {LANE_ENTRIES{1'b0}};
    read_issue_p0 = {LANE_ENTRIES{1'b0}};
    for (b = 0; b < SUBBANKS; b = b + 1) begin
      use0_p0[b] = rvalid_p0[0] & (row0_p0[SUB_W-1:0] == b[SUB_W-1:0]);
      use1_p0[b] = rvalid_p0[1] & (row1_p0[SUB_W-1:0] == b[SUB_W-1:0]);
      busy_p0[b] = use0_p0[b] | use1_p0[b];
      predict_row_p0[b] = use0_p0[b] ? row0_p0[LOG2N-1:SUB_W] : row1_p0[LOG2N-1:SUB_W];
      same_row = (predict_row_p0[b] == want_row_q[b]);

      // A prediction read of the cover row is served from the lane, so the
      // sub-bank is free for the lane's own access.
      covered_p0[b] = busy_p0[b] & cover_live[b] & (predict_row_p0[b] == cover_row_q[b]);
      want_live_p0[b] = want_valid_q[b] & (want_write_q[b] ? dirty_q[want_entry_q[b]] :
                                           waiting_q[want_entry_q[b]] & ~arrive_q[want_entry_q[b]]);
      lane_go_p0[b] = want_live_p0[b] & (~busy_p0[b] | covered_p0[b]) & ~sweep_q;
      in_place_p0[b] = want_live_p0[b] & want_write_q[b] & busy_p0[b] & same_row & ~sweep_q;
      served_p0[b] = want_live_p0[b] & (~busy_p0[b] | covered_p0[b] | same_row);

      ram_ce_p0[b] = sweep_q | busy_p0[b] | lane_go_p0[b];
      ram_we_p0[b] = sweep_q | (lane_go_p0[b] & want_write_q[b]) | in_place_p0[b];
      ram_addr_p0[b*SUBROW_W+:SUBROW_W] = sweep_q ? sweep_row_q :
                                          lane_go_p0[b] ? want_row_q[b] : predict_row_p0[b];
      ram_wdata_p0[b*WGT_W+:WGT_W] = sweep_q ? {WGT_W{1'b0}} : value_q[want_entry_q[b]];

      if ((lane_go_p0[b] & want_write_q[b]) | in_place_p0[b]) write_done_p0[want_entry_q[b]] = 1'b1;
      if (lane_go_p0[b] & ~want_write_q[b]) read_issue_p0[want_entry_q[b]] = 1'b1;
    end
  end

  // OP MATCH
  reg [LANE_ENTRIES-1:0] op_match0;
  reg [LANE_ENTRIES-1:0] op_match1;
  reg [LANE_ENTRIES-1:0] free_base;
  reg [LANE_ENTRIES-1:0] free_entries;
  reg [LANE_ENTRIES-1:0] stale0;
  reg [LANE_ENTRIES-1:0] pool0;
  reg [LANE_ENTRIES-1:0] upper;  // entries at or above the replacement pointer
  reg [LANE_ENTRIES-1:0] victim0_onehot;
  reg [LANE_ENTRIES-1:0] victim1_onehot;
  reg found0;
  reg found1;
  reg [ENTRY_W-1:0] victim0;
  reg [ENTRY_W-1:0] victim1;

  // Op 0 takes the first free entry from the pointer up and op 1 the last one
  // below it, so the two searches run side by side and differ whenever two
  // entries are free.
  always @* begin
    for (e = 0; e < LANE_ENTRIES; e = e + 1) begin
      op_match0[e] = valid_q[e] & op_valid[0] & (row_q[e] == op_row0);
      op_match1[e] = valid_q[e] & op_valid[1] & (row_q[e] == op_row1);
      upper[e] = (e >= victim_ptr_q);
    end

    // The entry of op 1 is replaced only when no other is free, and op 1 then waits.
    free_base = (~valid_q | (known_q & ~dirty_q)) & ~op_match0;
    free_entries = free_base & ~op_match1;
    stale0 = free_entries & ~recent_q;
    pool0 = (|stale0) ? stale0 : (|free_entries) ? free_entries : free_base;

    victim0_onehot = (|(pool0 & upper)) ? lowest(pool0 & upper) : lowest(pool0);
    victim1_onehot = (|(free_entries & ~upper)) ? highest(free_entries & ~upper) :
        highest(free_entries);
    found0 = |pool0;
    found1 = |free_entries & (victim1_onehot != victim0_onehot);
    victim0 = encode(victim0_onehot);
    victim1 = encode(victim1_onehot);
  end

  // OP TAKE
  wire hit0 = |op_match0;
  wire held0 = |(op_match0 & known_q);
  wire wait_ok0 = |(op_match0 & waiting_q & (op_inc[0] ? sign_q : ~sign_q));
  wire hit1 = |op_match1;
  wire held1 = |(op_match1 & known_q);
  wire wait_ok1 = |(op_match1 & waiting_q & (op_inc[1] ? sign_q : ~sign_q));
  wire same_row01 = (op_row1 == op_row0);

  wire take0 = op_valid[0] & ~sweep_q & (held0 | wait_ok0 | (~hit0 & found0));
  wire alloc0 = take0 & ~hit0;
  wire take1 = op_valid[1] & take0 & ~(alloc0 & op_match1[victim0]) &
      (same_row01 ? (held0 | (op_inc[1] == op_inc[0])) :
                    (held1 | wait_ok1 | (~hit1 & (alloc0 ? found1 : found0))));
  wire alloc1 = take1 & ~same_row01 & ~hit1;
  wire merge_new = take1 & same_row01 & alloc0;  // op 1 joins the entry op 0 allocates
  wire [ENTRY_W-1:0] victim_op1 = alloc0 ? victim1 : victim0;

  assign op_take = {take1, take0};

  wire [LANE_ENTRIES-1:0] alloc0_sel = {LANE_ENTRIES{alloc0}} & victim0_onehot;
  wire [LANE_ENTRIES-1:0] alloc1_sel = {LANE_ENTRIES{alloc1}} &
      (alloc0 ? victim1_onehot : victim0_onehot);

  // COVER FILL
  // A lane access blocked by prediction reads of a row the lane does not hold
  // loads that row into a free entry from the read itself. The row then becomes
  // the sub-bank's cover, and its next prediction read frees the sub-bank.
  wire [SUBBANKS-1:0] blocked_p0 = want_live_p0 & busy_p0 & ~served_p0;
  wire fill0_p0 = |(blocked_p0 & use0_p0) & ~|match0_p0;
  wire fill1_p0 = |(blocked_p0 & use1_p0) & ~|match1_p0;
  wire fill_p0 = (fill0_p0 | fill1_p0) & ~alloc0 & ~alloc1 & (|free_entries) & ~sweep_q;
  wire [LOG2N-1:0] fill_row_p0 = fill0_p0 ? row0_p0 : row1_p0;
  wire [LANE_ENTRIES-1:0] fill_sel = {LANE_ENTRIES{fill_p0}} & victim0_onehot;
  wire [LANE_ENTRIES-1:0] apply0 = {LANE_ENTRIES{take0}} & op_match0;
  wire [LANE_ENTRIES-1:0] apply1 = {LANE_ENTRIES{take1}} & op_match1;

  wire [UQ-1:0] entry0_onehot = {{(UQ - 1) {1'b0}}, 1'b1} << op_entry0;
  wire [UQ-1:0] entry1_onehot = {{(UQ - 1) {1'b0}}, 1'b1} << op_entry1;

  // OLD VALUE ARRIVAL
  reg [COUNT_W-1:0] merged[0:LANE_ENTRIES-1];
  reg [WGT_W-1:0] arrive_data[0:LANE_ENTRIES-1];
  reg [WGT_W-1:0] settled[0:LANE_ENTRIES-1];

  always @* begin
    for (e = 0; e < LANE_ENTRIES; e = e + 1) begin
      merged[e] = {{(COUNT_W - 1) {1'b0}}, apply0[e]} + {{(COUNT_W - 1) {1'b0}}, apply1[e]};
      arrive_data[e] = ram_rdata_p1[row_q[e][SUB_W-1:0]*WGT_W+:WGT_W];
      settled[e] = settle(arrive_data[e], sign_q[e], count_q[e] + merged[e]);
    end
  end

  // TAKE-EFFECT REPORT
  reg [UQ-1:0] done;

  always @* begin
    done = {UQ{1'b0}};
    if (take0 & held0) done = done | entry0_onehot;
    if (take1 & held1) done = done | entry1_onehot;
    for (e = 0; e < LANE_ENTRIES; e = e + 1) begin
      if (arrive_now[e])
        done = done | pending_q[e] | (apply0[e] ? entry0_onehot : {UQ{1'b0}}) |
          (apply1[e] ? entry1_onehot : {UQ{1'b0}});
    end
  end

  assign op_done = done;

  // NEXT WANTS
  reg [LANE_ENTRIES-1:0] read_wanted;
  reg [LANE_ENTRIES-1:0] write_wanted;
  reg [LANE_ENTRIES-1:0] first_onehot;
  reg [LANE_ENTRIES-1:0] second_onehot;
  reg [SUBBANKS-1:0] want_valid_d;
  reg [SUBBANKS-1:0] want_write_d;
  reg [ENTRY_W-1:0] want_entry_d[0:SUBBANKS-1];
  reg [SUBROW_W-1:0] want_row_d[0:SUBBANKS-1];
  reg [ENTRY_W-1:0] first_entry;
  reg [ENTRY_W-1:0] second_entry;
  reg [SUBROW_W-1:0] first_row;
  reg [SUBROW_W-1:0] second_row;
  reg found_first;
  reg found_second;
  reg first_write;
  reg second_write;
  reg skip_first;

  always @* begin
    for (b = 0; b < SUBBANKS; b = b + 1) begin
      for (e = 0; e < LANE_ENTRIES; e = e + 1) begin
        read_wanted[e]  = waiting_q[e] & ~arrive_q[e] & (row_q[e][SUB_W-1:0] == b[SUB_W-1:0]);
        write_wanted[e] = dirty_q[e] & (row_q[e][SUB_W-1:0] == b[SUB_W-1:0]);
      end

      // reads ahead of write-backs
      first_write = ~|read_wanted;
      first_onehot = lowest(first_write ? write_wanted : read_wanted);
      second_write = ~|(read_wanted & ~first_onehot);
      second_onehot =
          lowest(second_write ? write_wanted & ~first_onehot : read_wanted & ~first_onehot);
      found_first = |first_onehot;
      found_second = |second_onehot;
      first_entry = encode(first_onehot);
      second_entry = encode(second_onehot);
      first_row = {SUBROW_W{1'b0}};
      second_row = {SUBROW_W{1'b0}};
      for (e = 0; e < LANE_ENTRIES; e = e + 1) begin
        if (first_onehot[e]) first_row = first_row | row_q[e][LOG2N-1:SUB_W];
        if (second_onehot[e]) second_row = second_row | row_q[e][LOG2N-1:SUB_W];
      end

      // The access served this cycle and a read that rides a prediction read
      // are passed over, because their state registers change only at the edge.
      skip_first = (served_p0[b] & (first_entry == want_entry_q[b]) &
                    (first_write == want_write_q[b])) | (~first_write & |(ride_p0 & first_onehot));
      want_valid_d[b] = skip_first ? found_second : found_first;
      want_write_d[b] = skip_first ? second_write : first_write;
      want_entry_d[b] = skip_first ? second_entry : first_entry;
      want_row_d[b] = skip_first ? second_row : first_row;
    end
  end

  // ENTRY UPDATE
  wire [COUNT_W-1:0] new_count = {{(COUNT_W - 2) {1'b0}}, merge_new, ~merge_new};

  genvar g;

  generate
    for (g = 0; g < LANE_ENTRIES; g = g + 1) begin : g_entry
      wire [WGT_W-1:0] value_after0 = apply0[g] ? step(value_q[g], op_inc[0]) : value_q[g];
      wire [WGT_W-1:0] value_after1 = apply1[g] ? step(value_after0, op_inc[1]) : value_after0;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[g]   <= 1'b0;
          known_q[g]   <= 1'b0;
          dirty_q[g]   <= 1'b0;
          sign_q[g]    <= 1'b0;
          count_q[g]   <= {COUNT_W{1'b0}};
          pending_q[g] <= {UQ{1'b0}};
        end else if (alloc0_sel[g]) begin
          valid_q[g]   <= 1'b1;
          known_q[g]   <= 1'b0;
          dirty_q[g]   <= 1'b0;
          sign_q[g]    <= op_inc[0];
          count_q[g]   <= new_count;
          pending_q[g] <= merge_new ? (entry0_onehot | entry1_onehot) : entry0_onehot;
        end else if (alloc1_sel[g]) begin
          valid_q[g]   <= 1'b1;
          known_q[g]   <= 1'b0;
          dirty_q[g]   <= 1'b0;
          sign_q[g]    <= op_inc[1];
          count_q[g]   <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
          pending_q[g] <= entry1_onehot;
        end else if (fill_sel[g]) begin
          valid_q[g]   <= 1'b1;
          known_q[g]   <= 1'b0;
          dirty_q[g]   <= 1'b0;
          count_q[g]   <= {COUNT_W{1'b0}};
          pending_q[g] <= {UQ{1'b0}};
        end else if (arrive_now[g]) begin
          known_q[g]   <= 1'b1;
          dirty_q[g]   <= (settled[g] != arrive_data[g]);
          count_q[g]   <= {COUNT_W{1'b0}};
          pending_q[g] <= {UQ{1'b0}};
        end else if (waiting_q[g]) begin
          count_q[g] <= count_q[g] + merged[g];
          pending_q[g] <= pending_q[g] | (apply0[g] ? entry0_onehot : {UQ{1'b0}}) |
                          (apply1[g] ? entry1_onehot : {UQ{1'b0}});
        end else if (valid_q[g]) begin
          dirty_q[g] <= (dirty_q[g] & ~write_done_p0[g]) | apply0[g] | apply1[g];
        end
      end

      always @(posedge clk) begin
        if (alloc0_sel[g]) begin
          row_q[g] <= op_row0;
        end else if (alloc1_sel[g]) begin
          row_q[g] <= op_row1;
        end else if (fill_sel[g]) begin
          row_q[g] <= fill_row_p0;
        end

        if (arrive_now[g]) begin
          value_q[g] <= settled[g];
        end else if (known_q[g]) begin
          value_q[g] <= value_after1;
        end
      end
    end
  endgenerate

  // An entry allocated on the row of this cycle's prediction read takes its
  // old value from that read.
  wire alloc_ride0 = (rvalid_p0[0] & (op_row0 == row0_p0)) | (rvalid_p0[1] & (op_row0 == row1_p0));
  wire alloc_ride1 = (rvalid_p0[0] & (op_row1 == row0_p0)) | (rvalid_p0[1] & (op_row1 == row1_p0));

  // replacement bits
  wire [LANE_ENTRIES-1:0] touched = ((match0_p0 | match1_p0) & known_q) | apply0 | apply1 |
      alloc0_sel | alloc1_sel | fill_sel;
  wire [LANE_ENTRIES-1:0] recent_d = (((alloc0 | fill_p0) & ~|stale0) ? {LANE_ENTRIES{1'b0}} :
      recent_q) | touched;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_q     <= {LANE_ENTRIES{1'b0}};
      recent_q     <= {LANE_ENTRIES{1'b0}};
      victim_ptr_q <= {ENTRY_W{1'b0}};
    end else begin
      arrive_q <= ride_p0 | read_issue_p0 | (alloc0_sel & {LANE_ENTRIES{alloc_ride0}}) |
          (alloc1_sel & {LANE_ENTRIES{alloc_ride1}}) | fill_sel;
      recent_q <= recent_d;
      if (alloc1) victim_ptr_q <= victim_op1 + 1'b1;
      else if (alloc0 | fill_p0) victim_ptr_q <= victim0 + 1'b1;
    end
  end

  // WANT REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_valid_q <= {SUBBANKS{1'b0}};
      want_write_q <= {SUBBANKS{1'b0}};
    end else begin
      want_valid_q <= want_valid_d;
      want_write_q <= want_write_d;
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < SUBBANKS; b = b + 1) begin
      want_entry_q[b] <= want_entry_d[b];
      want_row_q[b]   <= want_row_d[b];
    end
  end

  // COVER REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_valid_q <= {SUBBANKS{1'b0}};
    end else begin
      cover_valid_q <= cover_valid_q | (busy_p0 & ((use0_p0 & {SUBBANKS{forward_hit_p0[0]}}) |
                                                   (use1_p0 & {SUBBANKS{forward_hit_p0[1]}})));
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < SUBBANKS; b = b + 1) begin
      if (use0_p0[b] & forward_hit_p0[0]) begin
        cover_entry_q[b] <= hit_entry0_p0;
        cover_row_q[b]   <= row0_p0[LOG2N-1:SUB_W];
      end else if (use1_p0[b] & forward_hit_p0[1]) begin
        cover_entry_q[b] <= hit_entry1_p0;
        cover_row_q[b]   <= row1_p0[LOG2N-1:SUB_W];
      end
    end
  end

  // FORWARDING REGISTERS
  // The weight select is kept one-hot, so P1 is a single AND-OR level after the macros.
  wire [SUBBANKS-1:0] sub0_onehot = {{(SUBBANKS - 1) {1'b0}}, 1'b1} << row0_p0[SUB_W-1:0];
  wire [SUBBANKS-1:0] sub1_onehot = {{(SUBBANKS - 1) {1'b0}}, 1'b1} << row1_p0[SUB_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_select_q[0] <= {(SUBBANKS + 1) {1'b0}};
      read_select_q[1] <= {(SUBBANKS + 1) {1'b0}};
    end else begin
      read_select_q[0] <= {forward_hit_p0[0], sub0_onehot & {SUBBANKS{~forward_hit_p0[0]}}};
      read_select_q[1] <= {forward_hit_p0[1], sub1_onehot & {SUBBANKS{~forward_hit_p0[1]}}};
    end
  end

  always @(posedge clk) begin
    forward_value_q[0] <= forward0_p0;
    forward_value_q[1] <= forward1_p0;
  end

  // PREDICTION WEIGHTS
  reg [WGT_W-1:0] weight0_p1;
  reg [WGT_W-1:0] weight1_p1;

  always @* begin
    weight0_p1 = forward_value_q[0] & {WGT_W{read_select_q[0][SUBBANKS]}};
    weight1_p1 = forward_value_q[1] & {WGT_W{read_select_q[1][SUBBANKS]}};
    for (b = 0; b < SUBBANKS; b = b + 1) begin
      weight0_p1 = weight0_p1 | (ram_rdata_p1[b*WGT_W+:WGT_W] & {WGT_W{read_select_q[0][b]}});
      weight1_p1 = weight1_p1 | (ram_rdata_p1[b*WGT_W+:WGT_W] & {WGT_W{read_select_q[1][b]}});
    end
  end

  assign weight_p1 = {weight1_p1, weight0_p1};

endmodule
