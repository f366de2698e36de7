module pn_trn_formal #(
    parameter integer H      = 3,
    parameter integer LOG2N  = 3,
    parameter integer RING_W = 3,
    parameter integer UQ_W   = 2
) (
    input wire clk,
    input wire [1:0] pn_cmt_valid,
    input wire [2*RING_W-1:0] pn_cmt_tag,
    input wire [1:0] pn_cmt_taken,
    input wire pn_wgt_sweep,
    input wire pn_csr_enable,
    input wire [12:0] pn_csr_theta,
    input wire [2*LOG2N-1:0] pn_trk_cmt_row_t1,
    input wire [2*14-1:0] pn_trk_cmt_y_t1,
    input wire [1:0] pn_trk_cmt_dir_t1,
    input wire [2*H*8-1:0] pn_trk_cmt_pwgt_t1,
    input wire [2*(H+1)-1:0] pn_wgt_op_take,
    input wire [(H+1)*(1<<UQ_W)-1:0] pn_wgt_wait_q,
    input wire [2*(H+1)-1:0] lane_now,
    input wire [(H+1)*(1<<UQ_W)-1:0] lane_arrive,
    input wire [RING_W:0] ring_occupancy
);

  localparam integer BANKS = H + 1;
  localparam integer UQ = 1 << UQ_W;
  localparam integer SUM_W = 14;
  localparam integer OP_W = LOG2N + 1;
  localparam integer COUNT_W = 8;

  wire pn_cmt_ready;
  wire [1:0] pn_trn_cmt_fire_t0;
  wire [2*BANKS-1:0] pn_trn_op_valid_q;
  wire [2*BANKS*LOG2N-1:0] pn_trn_op_row_q;
  wire [2*BANKS-1:0] pn_trn_op_inc_q;
  wire [2*BANKS*UQ_W-1:0] pn_trn_op_entry_q;
  wire [UQ_W:0] pn_trn_uq_level_next;
  wire [1:0] pn_trn_ev_cmt;
  wire [1:0] pn_trn_ev_misp;
  wire pn_trn_ev_stall;
  wire [H*SUM_W-1:0] pn_trn_r_next;
  wire [H-1:0] pn_trn_g_next;
  wire [H*SUM_W-1:0] pn_trn_r_q;
  wire [H-1:0] pn_trn_g_q;

  // RESET
  reg started = 1'b0;
  wire rst_n = started;
  always @(posedge clk) started <= 1'b1;

  // RING OCCUPANCY
  // Blocks allocate at most two tags a cycle and recoveries only squash, so
  // the next occupancy is any value up to two above what the commits leave.
  localparam integer RING = 1 << RING_W;
  reg [RING_W:0] occupancy_q;
  wire [1:0] pn_trk_live_q = {occupancy_q >= 2, occupancy_q != 0};
  wire [RING_W:0] retired = pn_trn_cmt_fire_t0[0] + pn_trn_cmt_fire_t0[1];

  always @(*) begin
    assume (ring_occupancy <= RING);
    assume (ring_occupancy <= occupancy_q - retired + 2);
  end

  always @(posedge clk) begin
    if (!rst_n) occupancy_q <= {(RING_W + 1) {1'b0}};
    else occupancy_q <= ring_occupancy;
  end

  pn_trn #(
      .H(H),
      .LOG2N(LOG2N),
      .RING_W(RING_W),
      .UQ_W(UQ_W)
  ) u_trn (
      .clk(clk),
      .rst_n(rst_n),
      .pn_cmt_valid(pn_cmt_valid),
      .pn_cmt_ready(pn_cmt_ready),
      .pn_cmt_tag(pn_cmt_tag),
      .pn_cmt_taken(pn_cmt_taken),
      .pn_wgt_sweep(pn_wgt_sweep),
      .pn_csr_enable(pn_csr_enable),
      .pn_csr_theta(pn_csr_theta),
      .pn_trn_cmt_fire_t0(pn_trn_cmt_fire_t0),
      .pn_trk_live_q(pn_trk_live_q),
      .pn_trk_cmt_row_t1(pn_trk_cmt_row_t1),
      .pn_trk_cmt_y_t1(pn_trk_cmt_y_t1),
      .pn_trk_cmt_dir_t1(pn_trk_cmt_dir_t1),
      .pn_trk_cmt_pwgt_t1(pn_trk_cmt_pwgt_t1),
      .pn_trn_r_next(pn_trn_r_next),
      .pn_trn_g_next(pn_trn_g_next),
      .pn_trn_r_q(pn_trn_r_q),
      .pn_trn_g_q(pn_trn_g_q),
      .pn_trn_op_valid_q(pn_trn_op_valid_q),
      .pn_trn_op_row_q(pn_trn_op_row_q),
      .pn_trn_op_inc_q(pn_trn_op_inc_q),
      .pn_trn_op_entry_q(pn_trn_op_entry_q),
      .pn_wgt_op_take(pn_wgt_op_take),
      .pn_wgt_wait_q(pn_wgt_wait_q),
      .pn_trn_uq_level_next(pn_trn_uq_level_next),
      .pn_trn_ev_cmt(pn_trn_ev_cmt),
      .pn_trn_ev_misp(pn_trn_ev_misp),
      .pn_trn_ev_stall(pn_trn_ev_stall)
  );

  // COMMIT PORT
  always @(*) assume (!pn_cmt_valid[1] || pn_cmt_valid[0]);

  // EXPECTED UPDATES
  // Bank 0 trains the commit's own row and bank j the row j commits back,
  // towards the outcome when G[j-1] agrees with it.
  function automatic [SUM_W-1:0] magnitude(input [SUM_W-1:0] y);
    magnitude = y[SUM_W-1] ? ~y + 1'b1 : y;
  endfunction

  reg [1:0] fire_t1;
  reg [1:0] taken_t1;
  reg [H*LOG2N-1:0] path;
  reg [H-1:0] hist;
  reg [COUNT_W-1:0] pushed;
  reg [COUNT_W-1:0] visible;  // updates that have reached the op stages
  reg [COUNT_W-1:0] freed;
  reg [OP_W-1:0] expected[0:BANKS-1][0:UQ-1];

  wire [1:0] trains;
  wire [LOG2N-1:0] row0 = pn_trk_cmt_row_t1[0+:LOG2N];
  wire [LOG2N-1:0] row1 = pn_trk_cmt_row_t1[LOG2N+:LOG2N];
  wire [H*LOG2N-1:0] path1 = {path[(H-1)*LOG2N-1:0], row0};
  wire [H-1:0] hist1 = {hist[H-2:0], taken_t1[0]};

  assign trains[0] = fire_t1[0] && pn_csr_enable &&
      ((taken_t1[0] != pn_trk_cmt_dir_t1[0]) ||
       magnitude(pn_trk_cmt_y_t1[0+:SUM_W]) <= {1'b0, pn_csr_theta});
  assign trains[1] = fire_t1[1] && pn_csr_enable &&
      ((taken_t1[1] != pn_trk_cmt_dir_t1[1]) ||
       magnitude(pn_trk_cmt_y_t1[SUM_W+:SUM_W]) <= {1'b0, pn_csr_theta});

  wire [UQ_W-1:0] slot_a = pushed[UQ_W-1:0];
  wire [UQ_W-1:0] slot_b = pushed[UQ_W-1:0] + 1'b1;

  integer b;
  always @(posedge clk) begin
    if (!rst_n) begin
      fire_t1 <= 2'b00;
      taken_t1 <= 2'b00;
      path <= {(H * LOG2N) {1'b0}};
      hist <= {H{1'b0}};
      pushed <= {COUNT_W{1'b0}};
      visible <= {COUNT_W{1'b0}};
    end else begin
      fire_t1  <= pn_cmt_valid & {2{pn_cmt_ready}} & pn_trk_live_q;
      taken_t1 <= pn_cmt_taken;
      visible  <= pushed;
      pushed   <= pushed + trains[0] + trains[1];
      if (fire_t1[1]) begin
        path <= {path1[(H-1)*LOG2N-1:0], row1};
        hist <= {hist1[H-2:0], taken_t1[1]};
      end else if (fire_t1[0]) begin
        path <= path1;
        hist <= hist1;
      end
      if (trains[0]) begin
        expected[0][slot_a] <= {row0, taken_t1[0]};
        for (b = 1; b < BANKS; b = b + 1) begin
          expected[b][slot_a] <= {path[(b-1)*LOG2N+:LOG2N], hist[b-1] == taken_t1[0]};
        end
      end
      if (trains[1]) begin
        expected[0][trains[0] ? slot_b : slot_a] <= {row1, taken_t1[1]};
        for (b = 1; b < BANKS; b = b + 1) begin
          expected[b][trains[0] ? slot_b : slot_a] <=
              {path1[(b-1)*LOG2N+:LOG2N], hist1[b-1] == taken_t1[1]};
        end
      end
    end
  end

  // LANES
  // Wait bit q may be set only for a deferred op from entry q. It must be set
  // for the oldest deferred op, because the lane entry that holds that op
  // waits with it as its oldest.
  reg [UQ-1:0] deferred[0:BANKS-1];
  reg [COUNT_W-1:0] taken[0:BANKS-1];
  wire [BANKS-1:0] took_oldest;
  wire [BANKS-1:0] took_second;
  wire [BANKS-1:0] defers_oldest;
  wire [BANKS-1:0] defers_second;

  wire [UQ_W-1:0] oldest = freed[UQ_W-1:0];
  wire [UQ_W-1:0] second = freed[UQ_W-1:0] + 1'b1;

  genvar j;
  genvar q;
  genvar r;
  generate
    for (j = 0; j < BANKS; j = j + 1) begin : g_lane
      wire take0 = pn_wgt_op_take[2*j];
      wire take1 = pn_wgt_op_take[2*j+1];
      wire valid0 = pn_trn_op_valid_q[2*j];
      wire valid1 = pn_trn_op_valid_q[2*j+1];
      wire [UQ_W-1:0] entry0 = pn_trn_op_entry_q[(2*j)*UQ_W+:UQ_W];
      wire [UQ_W-1:0] entry1 = pn_trn_op_entry_q[(2*j+1)*UQ_W+:UQ_W];
      wire [OP_W-1:0] op0 = {pn_trn_op_row_q[(2*j)*LOG2N+:LOG2N], pn_trn_op_inc_q[2*j]};
      wire [OP_W-1:0] op1 = {pn_trn_op_row_q[(2*j+1)*LOG2N+:LOG2N], pn_trn_op_inc_q[2*j+1]};
      wire [UQ_W-1:0] next0 = taken[j][UQ_W-1:0];
      wire [UQ_W-1:0] next1 = taken[j][UQ_W-1:0] + 1'b1;
      wire [COUNT_W-1:0] ready_ops = visible - taken[j];
      wire [COUNT_W-1:0] past = taken[j] - freed;
      wire [UQ-1:0] waits = pn_wgt_wait_q[j*UQ+:UQ];
      wire [UQ-1:0] arrive = lane_arrive[j*UQ+:UQ];
      wire [UQ-1:0] defer_now =
          ((take0 && !lane_now[2*j]) ? ({{(UQ - 1) {1'b0}}, 1'b1} << entry0) : {UQ{1'b0}}) |
          ((take1 && !lane_now[2*j+1]) ? ({{(UQ - 1) {1'b0}}, 1'b1} << entry1) : {UQ{1'b0}});

      // oldest deferred op
      wire [UQ-1:0] older_deferred;
      for (q = 0; q < UQ; q = q + 1) begin : g_entry
        wire [UQ_W-1:0] index = q;
        wire [UQ_W-1:0] offset = index - oldest;
        wire [UQ-1:0] ahead;
        for (r = 0; r < UQ; r = r + 1) begin : g_ahead
          wire [UQ_W-1:0] other_index = r;
          wire [UQ_W-1:0] other = other_index - oldest;
          assign ahead[r] = deferred[j][r] && (other < offset);
        end
        assign older_deferred[q] = |ahead;

        always @(*) begin
          if (rst_n) begin
            assume (!waits[q] || deferred[j][q]);
            assume (!(deferred[j][q] && !older_deferred[q]) || waits[q]);
          end
        end
      end

      always @(*) begin
        assume (!take0 || (rst_n && valid0));
        assume (!take1 || (take0 && valid1));
        assume ((arrive & ~deferred[j]) == {UQ{1'b0}});
        assume (rst_n || waits == {UQ{1'b0}});
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          deferred[j] <= {UQ{1'b0}};
          taken[j] <= {COUNT_W{1'b0}};
        end else begin
          deferred[j] <= (deferred[j] & ~arrive) | defer_now;
          taken[j] <= taken[j] + take0 + take1;
        end
      end

      assign took_oldest[j] = past > 0;
      assign took_second[j] = past > 1;
      assign defers_oldest[j] = deferred[j][oldest];
      assign defers_second[j] = deferred[j][second];

      // ORDER AND UNIQUENESS
      always @(*) begin
        if (rst_n) begin
          assert (valid0 == (ready_ops > 0));
          assert (valid1 == (ready_ops > 1));
          assert (entry0 == next0);
          assert (entry1 == next1);
          if (valid0) assert (op0 == expected[j][next0]);
          if (valid1) assert (op1 == expected[j][next1]);
          assert (past <= pushed - freed);
        end
      end
    end
  endgenerate

  // FREEING
  // The oldest two complete entries leave one cycle later.
  wire [COUNT_W-1:0] level = pushed - freed;
  wire complete_oldest = (level > 0) && (&took_oldest) && !(|defers_oldest);
  wire complete_second = complete_oldest && (level > 1) && (&took_second) && !(|defers_second);

  always @(posedge clk) begin
    if (!rst_n) freed <= {COUNT_W{1'b0}};
    else freed <= freed + complete_oldest + complete_second;
  end

  // QUEUE BOUNDS
  wire [COUNT_W-1:0] level_next = pushed + trains[0] + trains[1] - freed - complete_oldest -
      complete_second;
  wire [COUNT_W-1:0] in_flight = fire_t1[0] + fire_t1[1] + pn_trn_cmt_fire_t0[0] +
      pn_trn_cmt_fire_t0[1];

  always @(*) begin
    if (rst_n) begin
      assert (pn_trn_cmt_fire_t0 == (pn_cmt_valid & {2{pn_cmt_ready}} & pn_trk_live_q));
      assert (pn_trn_ev_cmt == pn_trn_cmt_fire_t0[0] + pn_trn_cmt_fire_t0[1]);
      assert (level <= UQ);
      assert (level + in_flight <= UQ);
      assert (pn_trn_uq_level_next == level_next[UQ_W:0]);
    end
  end

  // REACHED STATES
  reg [COUNT_W-1:0] wraps;
  always @(posedge clk) begin
    if (!rst_n) wraps <= {COUNT_W{1'b0}};
    else if (freed[UQ_W-1:0] == {UQ_W{1'b1}} && complete_oldest) wraps <= wraps + 1'b1;
  end

  always @(*) begin
    if (rst_n) begin
      cover (level == UQ);
      cover ((&took_oldest) && (|defers_oldest));
      cover (complete_oldest && (&took_second) && (|defers_second));
      cover (complete_second && (wraps > 0));
      cover (pn_cmt_valid[0] && pn_cmt_ready && !pn_trk_live_q[0]);
      cover (pn_cmt_valid[1] && pn_cmt_ready && pn_trk_live_q == 2'b01);
    end
  end

endmodule
