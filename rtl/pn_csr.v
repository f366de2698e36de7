// APB3 register slave with the control, status and event count registers.

module pn_csr #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4
) (
    clk,
    rst_n,
    pn_apb_psel,
    pn_apb_penable,
    pn_apb_pwrite,
    pn_apb_paddr,
    pn_apb_pwdata,
    pn_apb_prdata,
    pn_apb_pready,
    pn_apb_pslverr,
    pn_csr_enable,
    pn_csr_theta,
    pn_wgt_sweep_next,
    pn_trn_uq_level_next,
    pn_rsp_slot_valid_p2,
    pn_trn_ev_cmt,
    pn_trn_ev_misp,
    pn_trn_ev_stall
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also sizes the other units.
  `include "pn_params.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // APB3
  input wire pn_apb_psel;
  input wire pn_apb_penable;
  input wire pn_apb_pwrite;
  input wire [APB_AW-1:0] pn_apb_paddr;
  input wire [APB_DW-1:0] pn_apb_pwdata;
  output wire [APB_DW-1:0] pn_apb_prdata;
  output wire pn_apb_pready;
  output wire pn_apb_pslverr;

  // CONTROLS
  output wire pn_csr_enable;
  output wire [THETA_W-1:0] pn_csr_theta;

  // STATUS AND EVENTS
  input wire pn_wgt_sweep_next;
  input wire [UQ_W:0] pn_trn_uq_level_next;
  input wire [SLOTS-1:0] pn_rsp_slot_valid_p2;
  input wire [SLOTS-1:0] pn_trn_ev_cmt;
  input wire [SLOTS-1:0] pn_trn_ev_misp;
  input wire pn_trn_ev_stall;

  localparam integer DATA_W = APB_DW;
  localparam integer CTRL_ENABLE = 0;
  localparam integer STATUS_SWEEP = 0;
  localparam integer STATUS_LEVEL = 8;
  localparam integer FIELD_W = 8;
  localparam [DATA_W-1:0] CONFIG_VALUE = {
    UQ_W[FIELD_W-1:0], RING_W[FIELD_W-1:0], LOG2N[FIELD_W-1:0], H[FIELD_W-1:0]
  };
  localparam [THETA_W-1:0] THETA_INIT = THETA_RST[THETA_W-1:0];

  // DECODE
  wire pn_csr_hit_ctrl = (pn_apb_paddr == REG_CTRL);
  wire pn_csr_hit_theta = (pn_apb_paddr == REG_THETA);
  wire pn_csr_hit_status = (pn_apb_paddr == REG_STATUS);
  wire pn_csr_hit_config = (pn_apb_paddr == REG_CONFIG);
  wire pn_csr_hit_npred = (pn_apb_paddr == REG_NPRED);
  wire pn_csr_hit_ncmt = (pn_apb_paddr == REG_NCMT);
  wire pn_csr_hit_nmisp = (pn_apb_paddr == REG_NMISP);
  wire pn_csr_hit_nstall = (pn_apb_paddr == REG_NSTALL);
  wire pn_csr_mapped = pn_csr_hit_ctrl | pn_csr_hit_theta | pn_csr_hit_status |
                       pn_csr_hit_config | pn_csr_hit_npred | pn_csr_hit_ncmt |
                       pn_csr_hit_nmisp | pn_csr_hit_nstall;

  // TRANSFER
  // Ready stays low for one cycle after reset. A setup phase that fell in reset
  // is captured in that cycle and its transfer ends one cycle late, where it
  // would otherwise return the reset value of the response registers.
  reg pn_csr_ready_q;
  wire pn_csr_done = pn_apb_psel & pn_apb_penable & pn_csr_ready_q;
  wire pn_csr_setup = pn_apb_psel & ~pn_csr_done;
  wire pn_csr_write = pn_csr_done & pn_apb_pwrite & pn_csr_mapped;

  // CONTROL REGISTERS
  reg pn_csr_enable_q;
  reg [THETA_W-1:0] pn_csr_theta_q;
  wire              pn_csr_enable_d = (pn_csr_write & pn_csr_hit_ctrl) ?
                                      pn_apb_pwdata[CTRL_ENABLE] : pn_csr_enable_q;
  wire [THETA_W-1:0] pn_csr_theta_d = (pn_csr_write & pn_csr_hit_theta) ?
                                      pn_apb_pwdata[THETA_W-1:0] : pn_csr_theta_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_csr_enable_q <= 1'b1;
      pn_csr_theta_q  <= THETA_INIT;
    end else begin
      pn_csr_enable_q <= pn_csr_enable_d;
      pn_csr_theta_q  <= pn_csr_theta_d;
    end
  end

  assign pn_csr_enable = pn_csr_enable_q;
  assign pn_csr_theta  = pn_csr_theta_q;

  // EVENT COUNTS
  wire [SLOTS-1:0] pn_csr_npred_inc =
      {1'b0, pn_rsp_slot_valid_p2[0]} + {1'b0, pn_rsp_slot_valid_p2[1]};

  reg [DATA_W-1:0] pn_csr_npred_q;
  reg [DATA_W-1:0] pn_csr_ncmt_q;
  reg [DATA_W-1:0] pn_csr_nmisp_q;
  reg [DATA_W-1:0] pn_csr_nstall_q;

  // A write clears its counter and drops an event of the same cycle.
  wire [DATA_W-1:0] pn_csr_npred_d = (pn_csr_write & pn_csr_hit_npred) ? {DATA_W{1'b0}} :
                                      pn_csr_npred_q + {{(DATA_W - 2) {1'b0}}, pn_csr_npred_inc};
  wire [DATA_W-1:0] pn_csr_ncmt_d = (pn_csr_write & pn_csr_hit_ncmt) ? {DATA_W{1'b0}} :
                                     pn_csr_ncmt_q + {{(DATA_W - 2) {1'b0}}, pn_trn_ev_cmt};
  wire [DATA_W-1:0] pn_csr_nmisp_d = (pn_csr_write & pn_csr_hit_nmisp) ? {DATA_W{1'b0}} :
                                      pn_csr_nmisp_q + {{(DATA_W - 2) {1'b0}}, pn_trn_ev_misp};
  wire [DATA_W-1:0] pn_csr_nstall_d = (pn_csr_write & pn_csr_hit_nstall) ? {DATA_W{1'b0}} :
                                       pn_csr_nstall_q + {{(DATA_W - 1) {1'b0}}, pn_trn_ev_stall};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_csr_npred_q  <= {DATA_W{1'b0}};
      pn_csr_ncmt_q   <= {DATA_W{1'b0}};
      pn_csr_nmisp_q  <= {DATA_W{1'b0}};
      pn_csr_nstall_q <= {DATA_W{1'b0}};
    end else begin
      pn_csr_npred_q  <= pn_csr_npred_d;
      pn_csr_ncmt_q   <= pn_csr_ncmt_d;
      pn_csr_nmisp_q  <= pn_csr_nmisp_d;
      pn_csr_nstall_q <= pn_csr_nstall_d;
    end
  end

  // READ DATA
  // Read data is loaded at the end of the setup phase, so counters and STATUS
  // are taken from their next values, which they hold in the access cycle.
  wire [DATA_W-1:0] pn_csr_status = {
    {(DATA_W - STATUS_LEVEL - UQ_W - 1) {1'b0}},
    pn_trn_uq_level_next,
    {(STATUS_LEVEL - STATUS_SWEEP - 1) {1'b0}},
    pn_wgt_sweep_next
  };

  reg [DATA_W-1:0] pn_csr_rdata;

  always @(*) begin
    pn_csr_rdata = {DATA_W{1'b0}};
    case (pn_apb_paddr)
      REG_CTRL:   pn_csr_rdata = {{(DATA_W - 1) {1'b0}}, pn_csr_enable_q};
      REG_THETA:  pn_csr_rdata = {{(DATA_W - THETA_W) {1'b0}}, pn_csr_theta_q};
      REG_STATUS: pn_csr_rdata = pn_csr_status;
      REG_CONFIG: pn_csr_rdata = CONFIG_VALUE;
      REG_NPRED:  pn_csr_rdata = pn_csr_npred_d;
      REG_NCMT:   pn_csr_rdata = pn_csr_ncmt_d;
      REG_NMISP:  pn_csr_rdata = pn_csr_nmisp_d;
      REG_NSTALL: pn_csr_rdata = pn_csr_nstall_d;
      default:    pn_csr_rdata = {DATA_W{1'b0}};
    endcase
  end

  // APB RESPONSE
  reg [DATA_W-1:0] pn_csr_prdata_q;
  reg              pn_csr_pslverr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_csr_prdata_q  <= {DATA_W{1'b0}};
      pn_csr_pslverr_q <= 1'b0;
      pn_csr_ready_q   <= 1'b0;
    end else begin
      pn_csr_prdata_q  <= (pn_csr_setup & ~pn_apb_pwrite) ? pn_csr_rdata : {DATA_W{1'b0}};
      pn_csr_pslverr_q <= pn_csr_setup & ~pn_csr_mapped;
      pn_csr_ready_q   <= 1'b1;
    end
  end

  assign pn_apb_prdata  = pn_csr_prdata_q;
  assign pn_apb_pslverr = pn_csr_pslverr_q;
  assign pn_apb_pready  = pn_csr_ready_q;

endmodule
