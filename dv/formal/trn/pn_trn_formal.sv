module pn_trn_formal #(
    parameter integer H      = 3,
    parameter integer LOG2N  = 3,
    parameter integer RING_W = 3,
    parameter integer UQ_W   = 2
) (
    input wire clk,
    input wire rst_n,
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
    input wire [(H+1)*(1<<UQ_W)-1:0] pn_wgt_op_done
);

  localparam integer BANKS = H + 1;
  localparam integer UQ = 1 << UQ_W;
  localparam integer SUM_W = 14;
  localparam integer COUNT_W = 8;

  wire pn_cmt_ready;
  wire [1:0] pn_trn_cmt_fire_t0;
  wire [2*BANKS-1:0] pn_trn_op_valid;
  wire [2*BANKS*LOG2N-1:0] pn_trn_op_row;
  wire [2*BANKS-1:0] pn_trn_op_inc;
  wire [2*BANKS*UQ_W-1:0] pn_trn_op_entry;
  wire [UQ_W:0] pn_trn_uq_level;
  wire [1:0] pn_trn_ev_cmt;
  wire [1:0] pn_trn_ev_misp;
  wire pn_trn_ev_stall;
  wire [H*SUM_W-1:0] pn_trn_r_next;
  wire [H-1:0] pn_trn_g_next;
  wire [H*SUM_W-1:0] pn_trn_r_q;
  wire [H-1:0] pn_trn_g_q;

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
      .pn_trk_cmt_row_t1(pn_trk_cmt_row_t1),
      .pn_trk_cmt_y_t1(pn_trk_cmt_y_t1),
      .pn_trk_cmt_dir_t1(pn_trk_cmt_dir_t1),
      .pn_trk_cmt_pwgt_t1(pn_trk_cmt_pwgt_t1),
      .pn_trn_r_next(pn_trn_r_next),
      .pn_trn_g_next(pn_trn_g_next),
      .pn_trn_r_q(pn_trn_r_q),
      .pn_trn_g_q(pn_trn_g_q),
      .pn_trn_op_valid(pn_trn_op_valid),
      .pn_trn_op_row(pn_trn_op_row),
      .pn_trn_op_inc(pn_trn_op_inc),
      .pn_trn_op_entry(pn_trn_op_entry),
      .pn_wgt_op_take(pn_wgt_op_take),
      .pn_wgt_op_done(pn_wgt_op_done),
      .pn_trn_uq_level(pn_trn_uq_level),
      .pn_trn_ev_cmt(pn_trn_ev_cmt),
      .pn_trn_ev_misp(pn_trn_ev_misp),
      .pn_trn_ev_stall(pn_trn_ev_stall)
  );

  // RESET
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // COMMIT PORT
  always @(*) assume (!pn_cmt_valid[1] || pn_cmt_valid[0]);

  // EXPECTED TRAINING STATE
  reg [1:0] fire_t1;
  reg [1:0] taken_t1;
  reg [COUNT_W-1:0] pushed;

  // LANES
  // A lane takes op 0, or ops 0 and 1, and reports each taken op once, from
  // the cycle after it was taken.
  reg [UQ-1:0] pending[0:BANKS-1];
  reg [COUNT_W-1:0] taken_count[0:BANKS-1];

  genvar j;
  generate
    for (j = 0; j < BANKS; j = j + 1) begin : g_lane
      wire take0 = pn_wgt_op_take[2*j];
      wire take1 = pn_wgt_op_take[2*j+1];
      wire [UQ_W-1:0] entry0 = pn_trn_op_entry[(2*j)*UQ_W+:UQ_W];
      wire [UQ_W-1:0] entry1 = pn_trn_op_entry[(2*j+1)*UQ_W+:UQ_W];
      wire [UQ-1:0] done = pn_wgt_op_done[j*UQ+:UQ];
      wire [UQ-1:0] taken_now = (take0 ? ({{(UQ - 1) {1'b0}}, 1'b1} << entry0) : {UQ{1'b0}}) |
                                (take1 ? ({{(UQ - 1) {1'b0}}, 1'b1} << entry1) : {UQ{1'b0}});

      always @(*) begin
        assume (!take0 || pn_trn_op_valid[2*j]);
        assume (!take1 || (take0 && pn_trn_op_valid[2*j+1]));
        assume ((done & ~pending[j]) == {UQ{1'b0}});
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          pending[j] <= {UQ{1'b0}};
          taken_count[j] <= {COUNT_W{1'b0}};
        end else begin
          pending[j] <= (pending[j] & ~done) | taken_now;
          taken_count[j] <= taken_count[j] + take0 + take1;
        end
      end

      // ORDER AND UNIQUENESS
      always @(*) begin
        if (rst_n && pn_trn_op_valid[2*j]) begin
          assert (entry0 == taken_count[j][UQ_W-1:0]);
          assert ((pending[j] & ({{(UQ - 1) {1'b0}}, 1'b1} << entry0)) == {UQ{1'b0}});
        end
        if (rst_n && pn_trn_op_valid[2*j+1]) begin
          assert (pn_trn_op_valid[2*j]);
          assert (entry1 == taken_count[j][UQ_W-1:0] + 1'b1);
        end
        if (rst_n) assert (taken_count[j] <= pushed);
      end
    end
  endgenerate

  // EXPECTED TRAINING
  // Computed from the ports by the rule of the specification: a commit in
  // T1 trains when enabled and mispredicted or |y| <= THETA.
  function automatic [SUM_W-1:0] magnitude(input [SUM_W-1:0] y);
    magnitude = y[SUM_W-1] ? ~y + 1'b1 : y;
  endfunction

  wire [1:0] trains;
  assign trains[0] = fire_t1[0] && pn_csr_enable &&
      ((taken_t1[0] != pn_trk_cmt_dir_t1[0]) ||
       magnitude(
      pn_trk_cmt_y_t1[0+:SUM_W]
  ) <= {1'b0, pn_csr_theta});
  assign trains[1] = fire_t1[1] && pn_csr_enable &&
      ((taken_t1[1] != pn_trk_cmt_dir_t1[1]) ||
       magnitude(
      pn_trk_cmt_y_t1[SUM_W+:SUM_W]
  ) <= {1'b0, pn_csr_theta});

  always @(posedge clk) begin
    if (!rst_n) begin
      fire_t1  <= 2'b00;
      taken_t1 <= 2'b00;
      pushed   <= {COUNT_W{1'b0}};
    end else begin
      fire_t1  <= pn_cmt_valid & {2{pn_cmt_ready}};
      taken_t1 <= pn_cmt_taken;
      pushed   <= pushed + trains[0] + trains[1];
    end
  end

  // QUEUE BOUNDS
  always @(*) begin
    if (rst_n) begin
      assert (pn_trn_cmt_fire_t0 == (pn_cmt_valid & {2{pn_cmt_ready}}));
      assert (pn_trn_uq_level <= UQ);
      assert (pn_trn_ev_cmt == pn_trn_cmt_fire_t0[0] + pn_trn_cmt_fire_t0[1]);
    end
  end

endmodule
