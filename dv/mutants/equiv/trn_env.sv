// Training unit in the environment the specification gives it.

module trn_env #(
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
    input wire [(H+1)*(1<<UQ_W)-1:0] lane_arrive
);

  localparam integer BANKS = H + 1;
  localparam integer UQ = 1 << UQ_W;

  wire pn_cmt_ready;
  wire [1:0] pn_trn_cmt_fire_t0;
  wire [2*BANKS-1:0] pn_trn_op_valid_q;
  wire [2*BANKS*LOG2N-1:0] pn_trn_op_row_q;
  wire [2*BANKS-1:0] pn_trn_op_inc_q;
  wire [2*BANKS*UQ_W-1:0] pn_trn_op_entry_q;
  wire [UQ_W:0] pn_trn_uq_level;
  wire [1:0] pn_trn_ev_cmt;
  wire [1:0] pn_trn_ev_misp;
  wire pn_trn_ev_stall;
  wire [H*14-1:0] pn_trn_r_next;
  wire [H-1:0] pn_trn_g_next;
  wire [H*14-1:0] pn_trn_r_q;
  wire [H-1:0] pn_trn_g_q;

  // RESET
  // One reset at the start. Every control register of the unit clears in
  // reset, so a later reset starts from the same state.
  reg started = 1'b0;
  wire rst_n = started;
  always @(posedge clk) started <= 1'b1;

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
      .pn_trn_op_valid_q(pn_trn_op_valid_q),
      .pn_trn_op_row_q(pn_trn_op_row_q),
      .pn_trn_op_inc_q(pn_trn_op_inc_q),
      .pn_trn_op_entry_q(pn_trn_op_entry_q),
      .pn_wgt_op_take(pn_wgt_op_take),
      .pn_wgt_wait_q(pn_wgt_wait_q),
      .pn_trn_uq_level(pn_trn_uq_level),
      .pn_trn_ev_cmt(pn_trn_ev_cmt),
      .pn_trn_ev_misp(pn_trn_ev_misp),
      .pn_trn_ev_stall(pn_trn_ev_stall)
  );

  // CLEAR SWEEP
  // High in reset and on leaving it, falls once and never rises again.
  reg swept;
  always @(posedge clk) begin
    if (!rst_n) swept <= 1'b0;
    else if (!pn_wgt_sweep) swept <= 1'b1;
  end
  always @(*) begin
    assume (rst_n || pn_wgt_sweep);
    if (rst_n && swept) assume (!pn_wgt_sweep);
  end

  // COMMIT PORT
  always @(*) assume (!pn_cmt_valid[1] || pn_cmt_valid[0]);

  // LANES
  // A lane takes op 0, or ops 0 and 1, of its stage. A taken op takes effect
  // at once (lane_now) or is deferred until a later cycle (lane_arrive). The
  // registered wait vector marks only deferred ops and always marks the
  // oldest one, counted from the oldest queue entry in use.
  reg [BANKS*UQ-1:0] deferred_q;
  wire [UQ_W-1:0] oldest = u_trn.pn_trn_free_q[UQ_W-1:0];

  genvar j;
  genvar q;
  genvar r;
  generate
    for (j = 0; j < BANKS; j = j + 1) begin : g_lane
      wire take0 = pn_wgt_op_take[2*j];
      wire take1 = pn_wgt_op_take[2*j+1];
      wire [UQ_W-1:0] entry0 = pn_trn_op_entry_q[(2*j)*UQ_W+:UQ_W];
      wire [UQ_W-1:0] entry1 = pn_trn_op_entry_q[(2*j+1)*UQ_W+:UQ_W];
      wire [UQ-1:0] deferred = deferred_q[j*UQ+:UQ];
      wire [UQ-1:0] waits = pn_wgt_wait_q[j*UQ+:UQ];
      wire [UQ-1:0] arrive = lane_arrive[j*UQ+:UQ];
      wire [UQ-1:0] defer_now =
          ((take0 && !lane_now[2*j]) ? ({{(UQ - 1) {1'b0}}, 1'b1} << entry0) : {UQ{1'b0}}) |
          ((take1 && !lane_now[2*j+1]) ? ({{(UQ - 1) {1'b0}}, 1'b1} << entry1) : {UQ{1'b0}});

      for (q = 0; q < UQ; q = q + 1) begin : g_entry
        wire [UQ_W-1:0] index = q;
        wire [UQ_W-1:0] offset = index - oldest;
        wire [UQ-1:0] ahead;
        for (r = 0; r < UQ; r = r + 1) begin : g_ahead
          wire [UQ_W-1:0] other_index = r;
          wire [UQ_W-1:0] other = other_index - oldest;
          assign ahead[r] = deferred[r] && (other < offset);
        end

        always @(*) begin
          if (rst_n) begin
            assume (!waits[q] || deferred[q]);
            assume (!deferred[q] || (|ahead) || waits[q]);
          end
        end
      end

      always @(*) begin
        assume (!take0 || (rst_n && pn_trn_op_valid_q[2*j]));
        assume (!take1 || (take0 && pn_trn_op_valid_q[2*j+1]));
        assume ((arrive & ~deferred) == {UQ{1'b0}});
        assume (rst_n || waits == {UQ{1'b0}});
      end

      always @(posedge clk) begin
        if (!rst_n) deferred_q[j*UQ+:UQ] <= {UQ{1'b0}};
        else deferred_q[j*UQ+:UQ] <= (deferred & ~arrive) | defer_now;
      end
    end
  endgenerate

endmodule
