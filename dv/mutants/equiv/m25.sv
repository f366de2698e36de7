// No op is offered to a lane during the clear sweep.

module m25_chk #(
    parameter integer H = 3
) (
    input wire clk,
    input wire rst_n,
    input wire pn_wgt_sweep,
    input wire [2*(H+1)-1:0] pn_trn_op_valid_q
);

  always @(*) begin
    if (rst_n) assert (!(pn_wgt_sweep && (|pn_trn_op_valid_q)));
  end

endmodule

bind pn_trn m25_chk #(
    .H(H)
) u_m25_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pn_wgt_sweep(pn_wgt_sweep),
    .pn_trn_op_valid_q(pn_trn_op_valid_q)
);
