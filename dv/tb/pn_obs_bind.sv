// WEIGHT STORE MONITOR
module pn_wgt_obs #(
    parameter integer BANKS  = 32,
    parameter integer UQ_W   = 4,
    parameter integer LANE_W = 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [               2*BANKS-1:0] take,
    input logic [               2*BANKS-1:0] take_now,
    input logic [        2*BANKS*LANE_W-1:0] take_slot,
    input logic [          2*BANKS*UQ_W-1:0] take_entry,
    input logic [BANKS*(1<<LANE_W)-1:0] arrive
);
  localparam integer UQ = 1 << UQ_W;
  localparam integer LANE = 1 << LANE_W;

  logic [UQ-1:0] pending[BANKS][LANE];
  logic [BANKS*UQ-1:0] done;
  int q;

  initial pn_obs_pkg::wgt_bound = 1;

  // Rebuilt take-effect vector
  always @(negedge clk) begin
    done = '0;
    if (!rst_n) begin
      foreach (pending[j, e]) pending[j][e] = '0;
    end else begin
      for (int j = 0; j < BANKS; j++) begin
        for (int k = 0; k < 2; k++) begin
          if (take[2*j+k]) begin
            q = int'(take_entry[(2*j+k)*UQ_W+:UQ_W]);
            if (take_now[2*j+k]) done[j*UQ+q] = 1'b1;
            else pending[j][take_slot[(2*j+k)*LANE_W+:LANE_W]][q] = 1'b1;
          end
        end
        for (int e = 0; e < LANE; e++) begin
          if (arrive[j*LANE+e]) begin
            done[j*UQ+:UQ] = done[j*UQ+:UQ] | pending[j][e];
            pending[j][e] = '0;
          end
        end
      end
    end
    pn_obs_pkg::wgt_op_done = 1024'(done);
  end
endmodule

// SUM AND TRAINING MONITORS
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

// BINDINGS
bind pn_wgt pn_wgt_obs #(
    .BANKS (BANKS),
    .UQ_W  (UQ_W),
    .LANE_W(LANE_W)
) u_wgt_obs (
    .clk       (clk),
    .rst_n     (rst_n),
    .take      (pn_wgt_op_take),
    .take_now  (pn_wgt_take_now),
    .take_slot (pn_wgt_take_slot),
    .take_entry(pn_trn_op_entry_q),
    .arrive    (pn_wgt_arrive)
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
