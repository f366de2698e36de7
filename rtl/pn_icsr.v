// APB3 register slave with control, status, configuration and event counters.

module pn_icsr #(
    parameter integer T0_W   = 9,
    parameter integer NT     = 4,
    parameter integer TAB_W  = 8,
    parameter integer RING_W = 5,
    parameter integer UQ_W   = 3
) (
    clk,
    rst_n,
    pn_iapb_psel,
    pn_iapb_penable,
    pn_iapb_pwrite,
    pn_iapb_paddr,
    pn_iapb_pwdata,
    pn_iapb_prdata,
    pn_iapb_pready,
    pn_iapb_pslverr,
    pn_icsr_enable,
    pn_itab_sweep,
    pn_iupd_level_q,
    pn_irsp_slot_valid_p2,
    pn_irsp_hit_p2,
    pn_itrk_cmt_take,
    pn_iupd_misp_t1,
    pn_icmt_valid,
    pn_icmt_ready
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also sizes the other units.
  `include "pn_itp_params.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // APB3
  input wire pn_iapb_psel;
  input wire pn_iapb_penable;
  input wire pn_iapb_pwrite;
  input wire [APB_AW-1:0] pn_iapb_paddr;
  input wire [APB_DW-1:0] pn_iapb_pwdata;
  output wire [APB_DW-1:0] pn_iapb_prdata;
  output wire pn_iapb_pready;
  output wire pn_iapb_pslverr;

  // CONTROL
  output wire pn_icsr_enable;

  // STATUS AND EVENTS
  input wire pn_itab_sweep;
  input wire [UQ_W:0] pn_iupd_level_q;
  input wire pn_irsp_slot_valid_p2;
  input wire pn_irsp_hit_p2;
  input wire [SLOTS-1:0] pn_itrk_cmt_take;
  input wire [SLOTS-1:0] pn_iupd_misp_t1;
  // A retire stall is defined on slot 0 alone.
  // verilator lint_off UNUSEDSIGNAL
  input wire [SLOTS-1:0] pn_icmt_valid;
  // verilator lint_on UNUSEDSIGNAL
  input wire pn_icmt_ready;

  localparam integer DATA_W = APB_DW;
  localparam integer LEVEL_W = UQ_W + 1;
  localparam integer CTRL_ENABLE = 0;
  localparam integer STATUS_SWEEP = 0;
  localparam integer STATUS_LEVEL = 8;
  localparam integer CONFIG_FIELD_W = 4;
  localparam [DATA_W-1:0] CONFIG_VALUE = {
    {(DATA_W - 5 * CONFIG_FIELD_W) {1'b0}},
    UQ_W[CONFIG_FIELD_W-1:0],
    RING_W[CONFIG_FIELD_W-1:0],
    NT[CONFIG_FIELD_W-1:0],
    TAB_W[CONFIG_FIELD_W-1:0],
    T0_W[CONFIG_FIELD_W-1:0]
  };

  // Sweep length, from the widest table cut into 128-entry memories
  localparam integer TABLE_W = (T0_W > TAB_W) ? T0_W : TAB_W;
  localparam integer SWEEP_W = (TABLE_W > 7) ? 7 : TABLE_W;

  // Counters, in address order
  localparam integer COUNTERS = 5;
  localparam integer EVENT_W = 2;  // up to two events a cycle
  localparam integer CNT_NANS = 0;
  localparam integer CNT_NHIT = 1;
  localparam integer CNT_NCMT = 2;
  localparam integer CNT_NMISP = 3;
  localparam integer CNT_NSTALL = 4;

  // DECODE
  wire pn_icsr_hit_ctrl = (pn_iapb_paddr == REG_CTRL);
  wire pn_icsr_hit_status = (pn_iapb_paddr == REG_STATUS);
  wire pn_icsr_hit_config = (pn_iapb_paddr == REG_CONFIG);
  wire [COUNTERS-1:0] pn_icsr_hit_count = {
    pn_iapb_paddr == REG_NSTALL,
    pn_iapb_paddr == REG_NMISP,
    pn_iapb_paddr == REG_NCMT,
    pn_iapb_paddr == REG_NHIT,
    pn_iapb_paddr == REG_NANS
  };
  wire pn_icsr_mapped = pn_icsr_hit_ctrl | pn_icsr_hit_status | pn_icsr_hit_config |
                        (|pn_icsr_hit_count);

  // TRANSFER
  // Ready is low in the first cycle after reset. An access phase that falls in
  // that cycle is captured there and completes one cycle later.
  reg pn_icsr_ready_q;
  wire pn_icsr_done = pn_iapb_psel & pn_iapb_penable & pn_icsr_ready_q;
  wire pn_icsr_capture = pn_iapb_psel & ~pn_icsr_done;
  wire pn_icsr_write = pn_icsr_done & pn_iapb_pwrite;

  // CONTROL
  reg pn_icsr_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_icsr_enable_q <= 1'b1;
    end else if (pn_icsr_write & pn_icsr_hit_ctrl) begin
      pn_icsr_enable_q <= pn_iapb_pwdata[CTRL_ENABLE];
    end
  end

  assign pn_icsr_enable = pn_icsr_enable_q;

  // SWEEP AND QUEUE LOOKAHEAD
  // STATUS is captured one cycle before the access phase and must show the
  // state at its start. The last sweep cycle is therefore found here by the
  // sweep length, and the queue level follows from its pushes in T1 and its one
  // apply a cycle.
  reg [SWEEP_W-1:0] pn_icsr_sweep_count_q;
  wire pn_icsr_sweep_d = pn_itab_sweep & ~(&pn_icsr_sweep_count_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_icsr_sweep_count_q <= {SWEEP_W{1'b0}};
    end else if (pn_itab_sweep) begin
      pn_icsr_sweep_count_q <= pn_icsr_sweep_count_q + 1'b1;
    end
  end

  // COMMIT EVENTS
  // Takes and stalls are counted in the cycle after the commit cycle, so the
  // late commit ports end at a flop and not at the counter adders.
  reg [SLOTS-1:0] pn_icsr_take_t1;
  reg pn_icsr_stall_t1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_icsr_take_t1  <= {SLOTS{1'b0}};
      pn_icsr_stall_t1 <= 1'b0;
    end else begin
      pn_icsr_take_t1  <= pn_itrk_cmt_take;
      pn_icsr_stall_t1 <= pn_icmt_valid[0] & ~pn_icmt_ready;
    end
  end

  wire [LEVEL_W-1:0] pn_icsr_push_t1 =
      {LEVEL_W{pn_icsr_enable_q}} &
      ({{(LEVEL_W - 1) {1'b0}}, pn_icsr_take_t1[0]} + {{(LEVEL_W - 1) {1'b0}}, pn_icsr_take_t1[1]});
  wire [LEVEL_W-1:0] pn_icsr_level_d =
      pn_iupd_level_q - {{(LEVEL_W - 1) {1'b0}}, |pn_iupd_level_q} + pn_icsr_push_t1;

  // EVENT COUNTERS
  wire [COUNTERS*EVENT_W-1:0] pn_icsr_event = {
    {1'b0, pn_icsr_stall_t1},
    {1'b0, pn_iupd_misp_t1[0]} + {1'b0, pn_iupd_misp_t1[1]},
    {1'b0, pn_icsr_take_t1[0]} + {1'b0, pn_icsr_take_t1[1]},
    {1'b0, pn_irsp_slot_valid_p2 & pn_irsp_hit_p2},
    {1'b0, pn_irsp_slot_valid_p2}
  };

  // The registered counts are read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  wire [COUNTERS*DATA_W-1:0] pn_icsr_count_q;
  // verilator lint_on UNUSEDSIGNAL
  wire [COUNTERS*DATA_W-1:0] pn_icsr_count_d;

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      reg  [DATA_W-1:0] value_q;
      wire [DATA_W-1:0] value_d;

      // A write clears the counter and drops an event of the same cycle.
      assign value_d = (pn_icsr_write & pn_icsr_hit_count[counter]) ? {DATA_W{1'b0}} :
          value_q + {{(DATA_W - EVENT_W) {1'b0}}, pn_icsr_event[counter*EVENT_W+:EVENT_W]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= {DATA_W{1'b0}};
        end else begin
          value_q <= value_d;
        end
      end

      assign pn_icsr_count_q[counter*DATA_W+:DATA_W] = value_q;
      assign pn_icsr_count_d[counter*DATA_W+:DATA_W] = value_d;
    end
  endgenerate

  // READ DATA
  // Data is captured from next values, which stand at the start of the access
  // phase. An access phase held in the first cycle after reset is captured in
  // that cycle, in which no register moves, so it reads the same values.
  wire [DATA_W-1:0] pn_icsr_status_d = {
    {(DATA_W - STATUS_LEVEL - LEVEL_W) {1'b0}},
    pn_icsr_level_d,
    {(STATUS_LEVEL - STATUS_SWEEP - 1) {1'b0}},
    pn_icsr_sweep_d
  };

  reg [DATA_W-1:0] pn_icsr_rdata;

  always @(*) begin
    case (pn_iapb_paddr)
      REG_CTRL:   pn_icsr_rdata = {{(DATA_W - 1) {1'b0}}, pn_icsr_enable_q};
      REG_STATUS: pn_icsr_rdata = pn_icsr_status_d;
      REG_CONFIG: pn_icsr_rdata = CONFIG_VALUE;
      REG_NANS:   pn_icsr_rdata = pn_icsr_count_d[CNT_NANS*DATA_W+:DATA_W];
      REG_NHIT:   pn_icsr_rdata = pn_icsr_count_d[CNT_NHIT*DATA_W+:DATA_W];
      REG_NCMT:   pn_icsr_rdata = pn_icsr_count_d[CNT_NCMT*DATA_W+:DATA_W];
      REG_NMISP:  pn_icsr_rdata = pn_icsr_count_d[CNT_NMISP*DATA_W+:DATA_W];
      REG_NSTALL: pn_icsr_rdata = pn_icsr_count_d[CNT_NSTALL*DATA_W+:DATA_W];
      default:    pn_icsr_rdata = {DATA_W{1'b0}};
    endcase
  end

  // APB RESPONSE
  reg [DATA_W-1:0] pn_icsr_prdata_q;
  reg pn_icsr_pslverr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_icsr_prdata_q  <= {DATA_W{1'b0}};
      pn_icsr_pslverr_q <= 1'b0;
      pn_icsr_ready_q   <= 1'b0;
    end else begin
      pn_icsr_prdata_q  <= (pn_icsr_capture & ~pn_iapb_pwrite) ? pn_icsr_rdata : {DATA_W{1'b0}};
      pn_icsr_pslverr_q <= pn_icsr_capture & ~pn_icsr_mapped;
      pn_icsr_ready_q   <= 1'b1;
    end
  end

  assign pn_iapb_prdata  = pn_icsr_prdata_q;
  assign pn_iapb_pslverr = pn_icsr_pslverr_q;
  assign pn_iapb_pready  = pn_icsr_ready_q;

endmodule
