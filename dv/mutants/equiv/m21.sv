// The second queue entry is never complete while it is not in use.

module m21_chk #(
    parameter integer UQ_W  = 2,
    parameter integer BANKS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [UQ_W:0] pn_trn_wr_q,
    input wire [UQ_W:0] pn_trn_free_q,
    input wire [UQ_W:0] pn_trn_level_q,
    input wire [UQ_W-1:0] pn_trn_free_b_q,
    input wire pn_trn_free_a_q,
    input wire [(1<<UQ_W)-1:0] pn_trn_complete_q,
    input wire [BANKS*(1<<UQ_W)-1:0] pn_trn_done_q,
    input wire [1:0] pn_trn_valid_t1,
    input wire pn_trn_ready_q,
    input wire [BANKS*(UQ_W+1)-1:0] pn_trn_rd0_q,
    input wire [BANKS*(1<<UQ_W)-1:0] owed_q
);

  localparam integer UQ = 1 << UQ_W;
  localparam integer UQP_W = UQ_W + 1;

  // MUTATED TERM
  wire kept = pn_trn_free_a_q & (pn_trn_level_q > {{(UQP_W - 1) {1'b0}}, 1'b1}) &
      pn_trn_complete_q[pn_trn_free_b_q];
  wire mutated = pn_trn_free_a_q & (pn_trn_level_q > {{(UQP_W - 1) {1'b0}}, 1'b0}) &
      pn_trn_complete_q[pn_trn_free_b_q];

  always @(*) begin
    if (rst_n) assert (kept == mutated);
  end

  // CREDITS
  wire [UQP_W:0] in_flight = {{UQP_W{1'b0}}, pn_trn_valid_t1[0]} + {{UQP_W{1'b0}}, pn_trn_valid_t1[1]};
  wire [UQP_W:0] used = {1'b0, pn_trn_level_q} + in_flight;

  always @(*) begin
    if (rst_n) begin
      assert (used <= UQ);
      if (pn_trn_ready_q) assert (used + 2 <= UQ);
    end
  end

  // LANE WINDOWS
  // Entries a lane has taken and not yet seen freed run from the free
  // pointer up to its read pointer. Done bits and owed reports stay inside it.
  genvar j;
  genvar k;
  generate
    for (j = 0; j < BANKS; j = j + 1) begin : g_lane
      wire [UQP_W-1:0] rd0 = pn_trn_rd0_q[j*UQP_W+:UQP_W];
      wire [UQP_W-1:0] window = rd0 - pn_trn_free_q;
      wire [UQ-1:0] owed = owed_q[j*UQ+:UQ];

      always @(*) begin
        if (rst_n) assert (window <= pn_trn_level_q);
      end

      for (k = 0; k < UQ; k = k + 1) begin : g_entry
        wire [UQ_W-1:0] entry = k;
        wire [UQ_W-1:0] offset = entry - pn_trn_free_q[UQ_W-1:0];
        wire in_window = {1'b0, offset} < window;
        wire done_q = pn_trn_done_q[j*UQ+k];

        always @(*) begin
          if (rst_n) begin
            assert (!done_q || in_window);
            assert (!owed[k] || in_window);
            assert (!(done_q && owed[k]));
          end
        end
      end
    end
  endgenerate

endmodule

// Written for the proof size H = 3, so four lanes.
bind trn_env m21_chk #(
    .UQ_W (UQ_W),
    .BANKS(BANKS)
) u_m21_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pn_trn_wr_q(u_trn.pn_trn_wr_q),
    .pn_trn_free_q(u_trn.pn_trn_free_q),
    .pn_trn_level_q(u_trn.pn_trn_level_q),
    .pn_trn_free_b_q(u_trn.pn_trn_free_b_q),
    .pn_trn_free_a_q(u_trn.pn_trn_free_a_q),
    .pn_trn_complete_q(u_trn.pn_trn_complete_q),
    .pn_trn_done_q(u_trn.pn_trn_done_q),
    .pn_trn_valid_t1(u_trn.pn_trn_valid_t1),
    .pn_trn_ready_q(u_trn.pn_trn_ready_q),
    .pn_trn_rd0_q({
      u_trn.g_lane[3].pn_trn_rd0_q, u_trn.g_lane[2].pn_trn_rd0_q, u_trn.g_lane[1].pn_trn_rd0_q, u_trn.g_lane[0].pn_trn_rd0_q
    }),
    .owed_q(owed_q)
);
