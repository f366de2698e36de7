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
    input wire pn_trn_free_a_q,
    input wire pn_trn_free_two_q,
    input wire [1:0] pn_trn_valid_t1,
    input wire pn_trn_ready_q,
    input wire [BANKS*(UQ_W+1)-1:0] pn_trn_take_q,
    input wire [2*BANKS-1:0] pn_trn_op_valid_q,
    input wire [2*BANKS*UQ_W-1:0] pn_trn_op_entry_q,
    input wire [BANKS*(1<<UQ_W)-1:0] pn_wgt_wait_q,
    input wire [BANKS*(1<<UQ_W)-1:0] deferred_q
);

  localparam integer UQ = 1 << UQ_W;
  localparam integer UQP_W = UQ_W + 1;

  // LEVEL TERMS
  // The free logic has no level term: a lane past an entry implies it is in use.
  always @(*) begin
    if (rst_n) begin
      assert (!pn_trn_free_a_q || pn_trn_level_q > {UQP_W{1'b0}});
      assert (!pn_trn_free_two_q || pn_trn_level_q > {{(UQP_W - 1) {1'b0}}, 1'b1});
    end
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
  // pointer up to its take pointer. Deferred ops and wait bits stay inside it,
  // and the stage holds the entries that follow, pushed ones only.
  genvar j;
  genvar k;
  generate
    for (j = 0; j < BANKS; j = j + 1) begin : g_lane
      wire [UQP_W-1:0] take = pn_trn_take_q[j*UQP_W+:UQP_W];
      wire [UQP_W-1:0] window = take - pn_trn_free_q;
      wire [UQP_W-1:0] pending = pn_trn_wr_q - take;
      wire [1:0] valid = pn_trn_op_valid_q[2*j+:2];
      wire [UQ_W-1:0] entry1 = pn_trn_op_entry_q[(2*j+1)*UQ_W+:UQ_W];

      always @(*) begin
        if (rst_n) begin
          assert (window <= pn_trn_level_q);
          assert (entry1 == take[UQ_W-1:0] + 1'b1);
          assert (valid != 2'b10);
          if (valid[0]) assert (pending > {UQP_W{1'b0}});
          if (valid[1]) assert (pending > {{(UQP_W - 1) {1'b0}}, 1'b1});
        end
      end

      for (k = 0; k < UQ; k = k + 1) begin : g_entry
        wire [UQ_W-1:0] entry = k;
        wire [UQ_W-1:0] offset = entry - pn_trn_free_q[UQ_W-1:0];
        wire in_window = {1'b0, offset} < window;

        always @(*) begin
          if (rst_n) begin
            assert (!deferred_q[j*UQ+k] || in_window);
            assert (!pn_wgt_wait_q[j*UQ+k] || in_window);
          end
        end
      end
    end
  endgenerate

endmodule

bind trn_env m21_chk #(
    .UQ_W (UQ_W),
    .BANKS(BANKS)
) u_m21_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pn_trn_wr_q(u_trn.pn_trn_wr_q),
    .pn_trn_free_q(u_trn.pn_trn_free_q),
    .pn_trn_level_q(u_trn.pn_trn_level_q),
    .pn_trn_free_a_q(u_trn.pn_trn_free_a_q),
    .pn_trn_free_two_q(u_trn.pn_trn_free_two_q),
    .pn_trn_valid_t1(u_trn.pn_trn_valid_t1),
    .pn_trn_ready_q(u_trn.pn_trn_ready_q),
    .pn_trn_take_q(u_trn.pn_trn_take_q),
    .pn_trn_op_valid_q(pn_trn_op_valid_q),
    .pn_trn_op_entry_q(pn_trn_op_entry_q),
    .pn_wgt_wait_q(pn_wgt_wait_q),
    .deferred_q(deferred_q)
);
