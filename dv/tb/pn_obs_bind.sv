module pn_wgt_obs #(
    parameter integer WIDTH = 512
) (
    input logic             clk,
    input logic [WIDTH-1:0] op_done
);
  initial pn_obs_pkg::wgt_bound = 1;
  always @(negedge clk) pn_obs_pkg::wgt_op_done = 1024'(op_done);
endmodule

module pn_sum_obs #(
    parameter integer SR_WIDTH = 434,
    parameter integer H_WIDTH  = 31
) (
    input logic                clk,
    input logic [SR_WIDTH-1:0] sr,
    input logic [ H_WIDTH-1:0] hist
);
  initial pn_obs_pkg::sum_bound = 1;
  always @(negedge clk) begin
    pn_obs_pkg::sum_sr = 448'(sr);
    pn_obs_pkg::sum_hist = 31'(hist);
  end
endmodule

module pn_trn_obs #(
    parameter integer SR_WIDTH = 434,
    parameter integer H_WIDTH  = 31
) (
    input logic                clk,
    input logic [SR_WIDTH-1:0] r,
    input logic [ H_WIDTH-1:0] g
);
  initial pn_obs_pkg::trn_bound = 1;
  always @(negedge clk) begin
    pn_obs_pkg::trn_r = 448'(r);
    pn_obs_pkg::trn_g = 31'(g);
  end
endmodule

bind pn_wgt pn_wgt_obs #(
    .WIDTH(BANKS * UQ)
) u_wgt_obs (
    .clk(clk),
    .op_done(pn_wgt_op_done)
);

bind pn_sum pn_sum_obs #(
    .SR_WIDTH(SR_W),
    .H_WIDTH(H)
) u_sum_obs (
    .clk(clk),
    .sr(pn_sum_sr_q),
    .hist(pn_sum_hist_q)
);

bind pn_trn pn_trn_obs #(
    .SR_WIDTH(SR_W),
    .H_WIDTH(H)
) u_trn_obs (
    .clk(clk),
    .r(pn_trn_r_q),
    .g(pn_trn_g_q)
);
