// APB3 register slave with control, clear interval, status, configuration and counters.

module pn_mcsr #(
    parameter integer SLOTS  = 4,
    parameter integer SSIT_W = 12,
    parameter integer SSID_W = 7,
    parameter integer SQ_W   = 6,
    parameter integer VQ_W   = 2
) (
    clk,
    rst_n,
    pn_mapb_psel,
    pn_mapb_penable,
    pn_mapb_pwrite,
    pn_mapb_paddr,
    pn_mapb_pwdata,
    pn_mapb_prdata,
    pn_mapb_pready,
    pn_mapb_pslverr,
    pn_mrsp_valid_d2,
    pn_mrsp_slot_valid_d2,
    pn_mrsp_wait_d2,
    pn_mreq_store_d2,
    pn_mvio_valid,
    pn_mvio_ready,
    pn_mtab_sweep_busy,
    pn_mtab_sweep_start,
    pn_mtab_sweep_done,
    pn_mtrn_level,
    pn_mcsr_enable,
    pn_mcsr_clear_req
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also sizes the other units.
  `include "pn_mdp_params.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // APB3
  input wire pn_mapb_psel;
  input wire pn_mapb_penable;
  input wire pn_mapb_pwrite;
  input wire [APB_AW-1:0] pn_mapb_paddr;
  input wire [APB_DW-1:0] pn_mapb_pwdata;
  output wire [APB_DW-1:0] pn_mapb_prdata;
  output wire pn_mapb_pready;
  output wire pn_mapb_pslverr;

  // EVENTS AND STATUS
  input wire pn_mrsp_valid_d2;
  input wire [SLOTS-1:0] pn_mrsp_slot_valid_d2;
  input wire [SLOTS-1:0] pn_mrsp_wait_d2;
  input wire [SLOTS-1:0] pn_mreq_store_d2;
  input wire pn_mvio_valid;
  input wire pn_mvio_ready;
  input wire pn_mtab_sweep_busy;
  input wire pn_mtab_sweep_start;
  input wire pn_mtab_sweep_done;
  input wire [VQ_W:0] pn_mtrn_level;

  // CONTROL
  output wire pn_mcsr_enable;
  output wire pn_mcsr_clear_req;

  localparam integer DATA_W = APB_DW;
  localparam integer LEVEL_W = VQ_W + 1;
  localparam integer CTRL_ENABLE = 0;
  localparam integer CTRL_CLEAR = 1;
  localparam integer STATUS_SWEEP = 0;
  localparam integer STATUS_LEVEL = 8;
  localparam integer CONFIG_FIELD_W = 4;
  localparam integer CONFIG_SSIT_W = 5;
  localparam [DATA_W-1:0] CONFIG_VALUE = {
    {(DATA_W - CONFIG_SSIT_W - 4 * CONFIG_FIELD_W) {1'b0}},
    SSIT_W[CONFIG_SSIT_W-1:0],
    VQ_W[CONFIG_FIELD_W-1:0],
    SSID_W[CONFIG_FIELD_W-1:0],
    SQ_W[CONFIG_FIELD_W-1:0],
    SLOTS[CONFIG_FIELD_W-1:0]
  };

  // Counters, in address order
  localparam integer COUNTERS = 7;
  localparam integer EVENT_W = $clog2(SLOTS + 1);  // up to SLOTS events a cycle
  localparam integer CNT_NLOAD = 0;
  localparam integer CNT_NSTORE = 1;
  localparam integer CNT_NLOAD_WAIT = 2;
  localparam integer CNT_NSTORE_WAIT = 3;
  localparam integer CNT_NVIOL = 4;
  localparam integer CNT_NVSTALL = 5;
  localparam integer CNT_NSWEEP = 6;

  function [EVENT_W-1:0] ones;
    input [SLOTS-1:0] bits;
    integer k;
    begin
      ones = {EVENT_W{1'b0}};
      for (k = 0; k < SLOTS; k = k + 1) ones = ones + {{(EVENT_W - 1) {1'b0}}, bits[k]};
    end
  endfunction

  // DECODE
  wire pn_mcsr_hit_ctrl = (pn_mapb_paddr == REG_CTRL);
  wire pn_mcsr_hit_log2 = (pn_mapb_paddr == REG_CLEAR_LOG2);
  wire pn_mcsr_hit_status = (pn_mapb_paddr == REG_STATUS);
  wire pn_mcsr_hit_config = (pn_mapb_paddr == REG_CONFIG);
  wire [COUNTERS-1:0] pn_mcsr_hit_count = {
    pn_mapb_paddr == REG_NSWEEP,
    pn_mapb_paddr == REG_NVSTALL,
    pn_mapb_paddr == REG_NVIOL,
    pn_mapb_paddr == REG_NSTORE_WAIT,
    pn_mapb_paddr == REG_NLOAD_WAIT,
    pn_mapb_paddr == REG_NSTORE,
    pn_mapb_paddr == REG_NLOAD
  };
  wire pn_mcsr_mapped = pn_mcsr_hit_ctrl | pn_mcsr_hit_log2 | pn_mcsr_hit_status |
                        pn_mcsr_hit_config | (|pn_mcsr_hit_count);

  // TRANSFER
  // Ready is low in the first cycle after reset. An access phase that falls in
  // that cycle is captured there and completes one cycle later.
  reg pn_mcsr_ready_q;
  wire pn_mcsr_done = pn_mapb_psel & pn_mapb_penable & pn_mcsr_ready_q;
  wire pn_mcsr_capture = pn_mapb_psel & ~pn_mcsr_done;
  wire pn_mcsr_write = pn_mcsr_done & pn_mapb_pwrite;
  wire pn_mcsr_write_log2 = pn_mcsr_write & pn_mcsr_hit_log2;

  // CONTROL
  reg pn_mcsr_enable_q;
  reg pn_mcsr_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mcsr_enable_q <= 1'b1;
      pn_mcsr_clear_q  <= 1'b0;
    end else begin
      if (pn_mcsr_write & pn_mcsr_hit_ctrl) begin
        pn_mcsr_enable_q <= pn_mapb_pwdata[CTRL_ENABLE];
      end
      pn_mcsr_clear_q <= pn_mcsr_write & pn_mcsr_hit_ctrl & pn_mapb_pwdata[CTRL_CLEAR];
    end
  end

  assign pn_mcsr_enable = pn_mcsr_enable_q;

  // CLEAR INTERVAL
  // Small values are raised to LOG2_MIN so that sweeps, which last 2^WORD_AW
  // cycles, cannot run back to back.
  wire [LOG2_W-1:0] pn_mcsr_log2_wdata = pn_mapb_pwdata[LOG2_W-1:0];
  reg  [LOG2_W-1:0] pn_mcsr_log2_d;
  reg  [LOG2_W-1:0] pn_mcsr_log2_q;

  always @(*) begin
    if (pn_mcsr_log2_wdata == {LOG2_W{1'b0}}) begin
      pn_mcsr_log2_d = {LOG2_W{1'b0}};
    end else if (pn_mcsr_log2_wdata < LOG2_MIN) begin
      pn_mcsr_log2_d = LOG2_MIN;
    end else if (pn_mcsr_log2_wdata > LOG2_MAX) begin
      pn_mcsr_log2_d = LOG2_MAX;
    end else begin
      pn_mcsr_log2_d = pn_mcsr_log2_wdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mcsr_log2_q <= LOG2_RESET;
    end else if (pn_mcsr_write_log2) begin
      pn_mcsr_log2_q <= pn_mcsr_log2_d;
    end
  end

  // The timer holds the cycles since the last restart, counting the restart
  // cycle as zero, and stops once it has fired. Both restarts win over a
  // request in their own cycle. A done pulse meets only a running sweep,
  // which would drop the request anyway.
  reg [TIMER_W-1:0] pn_mcsr_timer_q;
  reg pn_mcsr_armed_q;
  reg [TIMER_W-1:0] pn_mcsr_period;
  integer bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < TIMER_W; bit_index = bit_index + 1) begin
      pn_mcsr_period[bit_index] = (pn_mcsr_log2_q == bit_index[LOG2_W-1:0]) &
                                  (pn_mcsr_log2_q != {LOG2_W{1'b0}});
    end
  end

  wire pn_mcsr_restart = pn_mcsr_write_log2 | pn_mtab_sweep_done;
  wire pn_mcsr_due = pn_mcsr_armed_q & (pn_mcsr_timer_q == pn_mcsr_period);
  wire pn_mcsr_interval = pn_mcsr_due & ~pn_mcsr_restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mcsr_timer_q <= {TIMER_W{1'b0}};
      pn_mcsr_armed_q <= 1'b0;
    end else if (pn_mcsr_restart) begin
      pn_mcsr_timer_q <= {{(TIMER_W - 1) {1'b0}}, 1'b1};
      pn_mcsr_armed_q <= 1'b1;
    end else if (pn_mcsr_armed_q) begin
      pn_mcsr_timer_q <= pn_mcsr_timer_q + 1'b1;
      pn_mcsr_armed_q <= ~pn_mcsr_due;
    end
  end

  assign pn_mcsr_clear_req = pn_mcsr_clear_q | pn_mcsr_interval;

  // STATUS LOOKAHEAD
  // STATUS is captured one cycle before the access phase and must show the
  // state at its start. A sweep is busy from the cycle after an accepted
  // request to its done cycle. The queue loses its head when it is not empty,
  // no sweep is busy and no violation started in the previous cycle, and
  // gains the violations accepted while enabled.
  reg pn_mcsr_train_q;
  wire pn_mcsr_train = (|pn_mtrn_level) & ~pn_mtab_sweep_busy & ~pn_mcsr_train_q;
  wire pn_mcsr_push = pn_mvio_valid & pn_mvio_ready & pn_mcsr_enable_q;
  wire pn_mcsr_busy_d = pn_mtab_sweep_busy ? ~pn_mtab_sweep_done : pn_mcsr_clear_req;
  wire [LEVEL_W-1:0] pn_mcsr_level_d = pn_mtrn_level - {{(LEVEL_W - 1) {1'b0}}, pn_mcsr_train} +
      {{(LEVEL_W - 1) {1'b0}}, pn_mcsr_push};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mcsr_train_q <= 1'b0;
    end else begin
      pn_mcsr_train_q <= pn_mcsr_train;
    end
  end

  // EVENT COUNTERS
  wire [SLOTS-1:0] pn_mcsr_answered = {SLOTS{pn_mrsp_valid_d2}} & pn_mrsp_slot_valid_d2;
  wire [SLOTS-1:0] pn_mcsr_loads = pn_mcsr_answered & ~pn_mreq_store_d2;
  wire [SLOTS-1:0] pn_mcsr_stores = pn_mcsr_answered & pn_mreq_store_d2;

  wire [COUNTERS*EVENT_W-1:0] pn_mcsr_event = {
    {{(EVENT_W - 1) {1'b0}}, pn_mtab_sweep_start},
    {{(EVENT_W - 1) {1'b0}}, pn_mvio_valid & ~pn_mvio_ready & pn_mcsr_ready_q},
    {{(EVENT_W - 1) {1'b0}}, pn_mvio_valid & pn_mvio_ready},
    ones(pn_mcsr_stores & pn_mrsp_wait_d2),
    ones(pn_mcsr_loads & pn_mrsp_wait_d2),
    ones(pn_mcsr_stores),
    ones(pn_mcsr_loads)
  };

  wire [COUNTERS*DATA_W-1:0] pn_mcsr_count_q;
  wire [COUNTERS*DATA_W-1:0] pn_mcsr_count_d;

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      reg  [DATA_W-1:0] value_q;
      wire [DATA_W-1:0] value_d;

      // A write clears the counter and drops an event of the same cycle.
      assign value_d = (pn_mcsr_write & pn_mcsr_hit_count[counter]) ? {DATA_W{1'b0}} :
          value_q + {{(DATA_W - EVENT_W) {1'b0}}, pn_mcsr_event[counter*EVENT_W+:EVENT_W]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= {DATA_W{1'b0}};
        end else begin
          value_q <= value_d;
        end
      end

      assign pn_mcsr_count_q[counter*DATA_W+:DATA_W] = value_q;
      assign pn_mcsr_count_d[counter*DATA_W+:DATA_W] = value_d;
    end
  endgenerate

  // READ DATA
  // A setup phase captures next values, which stand at the start of the
  // access phase. An access phase held in the first cycle after reset is
  // captured in that cycle and takes the current values. No counter moves
  // there, so stalls are only counted once ready is up.
  wire pn_mcsr_held = pn_mapb_penable;
  wire [DATA_W-1:0] pn_mcsr_status_q = {
    {(DATA_W - STATUS_LEVEL - LEVEL_W) {1'b0}},
    pn_mtrn_level,
    {(STATUS_LEVEL - STATUS_SWEEP - 1) {1'b0}},
    pn_mtab_sweep_busy
  };
  wire [DATA_W-1:0] pn_mcsr_status_d = {
    {(DATA_W - STATUS_LEVEL - LEVEL_W) {1'b0}},
    pn_mcsr_level_d,
    {(STATUS_LEVEL - STATUS_SWEEP - 1) {1'b0}},
    pn_mcsr_busy_d
  };
  wire [DATA_W-1:0] pn_mcsr_status = pn_mcsr_held ? pn_mcsr_status_q : pn_mcsr_status_d;
  wire [COUNTERS*DATA_W-1:0] pn_mcsr_count = pn_mcsr_held ? pn_mcsr_count_q : pn_mcsr_count_d;

  reg [DATA_W-1:0] pn_mcsr_rdata;

  always @(*) begin
    case (pn_mapb_paddr)
      REG_CTRL:        pn_mcsr_rdata = {{(DATA_W - 1) {1'b0}}, pn_mcsr_enable_q};
      REG_CLEAR_LOG2:  pn_mcsr_rdata = {{(DATA_W - LOG2_W) {1'b0}}, pn_mcsr_log2_q};
      REG_STATUS:      pn_mcsr_rdata = pn_mcsr_status;
      REG_CONFIG:      pn_mcsr_rdata = CONFIG_VALUE;
      REG_NLOAD:       pn_mcsr_rdata = pn_mcsr_count[CNT_NLOAD*DATA_W+:DATA_W];
      REG_NSTORE:      pn_mcsr_rdata = pn_mcsr_count[CNT_NSTORE*DATA_W+:DATA_W];
      REG_NLOAD_WAIT:  pn_mcsr_rdata = pn_mcsr_count[CNT_NLOAD_WAIT*DATA_W+:DATA_W];
      REG_NSTORE_WAIT: pn_mcsr_rdata = pn_mcsr_count[CNT_NSTORE_WAIT*DATA_W+:DATA_W];
      REG_NVIOL:       pn_mcsr_rdata = pn_mcsr_count[CNT_NVIOL*DATA_W+:DATA_W];
      REG_NVSTALL:     pn_mcsr_rdata = pn_mcsr_count[CNT_NVSTALL*DATA_W+:DATA_W];
      REG_NSWEEP:      pn_mcsr_rdata = pn_mcsr_count[CNT_NSWEEP*DATA_W+:DATA_W];
      default:         pn_mcsr_rdata = {DATA_W{1'b0}};
    endcase
  end

  // APB RESPONSE
  reg [DATA_W-1:0] pn_mcsr_prdata_q;
  reg pn_mcsr_pslverr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mcsr_prdata_q  <= {DATA_W{1'b0}};
      pn_mcsr_pslverr_q <= 1'b0;
      pn_mcsr_ready_q   <= 1'b0;
    end else begin
      pn_mcsr_prdata_q  <= (pn_mcsr_capture & ~pn_mapb_pwrite) ? pn_mcsr_rdata : {DATA_W{1'b0}};
      pn_mcsr_pslverr_q <= pn_mcsr_capture & ~pn_mcsr_mapped;
      pn_mcsr_ready_q   <= 1'b1;
    end
  end

  assign pn_mapb_prdata  = pn_mcsr_prdata_q;
  assign pn_mapb_pslverr = pn_mcsr_pslverr_q;
  assign pn_mapb_pready  = pn_mcsr_ready_q;

endmodule
