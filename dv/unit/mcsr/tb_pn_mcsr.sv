`timescale 1ns / 1ps

interface pn_mapb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  clocking cb @(posedge clk);
    input prdata, pready, pslverr;
  endclocking
endinterface

// APB MASTER
// Requests change on the falling edge and the outputs are sampled at the
// rising edge that ends the access phase. Transfers called one after another
// run back to back, each setup phase right after the previous access phase.
class pn_mapb_master;
  virtual pn_mapb_if vif;
  int unsigned wait_limit = 16;

  function new(virtual pn_mapb_if vif);
    this.vif = vif;
  endfunction

  task idle();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = 12'h000;
    vif.pwdata  = 32'h0;
  endtask

  task transfer(input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                output logic [31:0] rdata, output bit slverr, output int unsigned waits);
    waits       = 0;
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = wdata;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    @(vif.cb);
    while (vif.cb.pready !== 1'b1 && waits < wait_limit) begin
      waits++;
      @(vif.cb);
    end
    rdata  = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    @(negedge vif.clk);
    idle();
  endtask
endclass

// SURROUNDING UNITS
// The sweep sequencer and the violation queue as the specification schedules
// them. step() takes one cycle's inputs and leaves the state of the next cycle.
class pn_mcsr_env;
  int unsigned words;
  int unsigned vq;

  bit pending;
  bit running;
  int unsigned word;
  int unsigned level;
  bit ready;
  bit started;  // a violation started training in the previous cycle
  int unsigned occupied;  // training cycles still to come

  int unsigned sweeps;
  int unsigned dropped_requests;

  function new(int unsigned words, int unsigned vq);
    this.words = words;
    this.vq = vq;
    reset();
  endfunction

  function void reset();
    pending = 1'b1;
    running = 1'b0;
    word = 0;
    level = 0;
    ready = 1'b0;
    started = 1'b0;
    occupied = 0;
  endfunction

  function bit busy();
    return pending || running;
  endfunction

  function bit start();
    return running && word == 0;
  endfunction

  function bit done();
    return running && word == words - 1;
  endfunction

  function void step(bit clear_req, bit vio_valid, bit enable);
    bit train = level > 0 && !started && !busy();
    bit idle = occupied == 0 && !train;
    bit was_busy = busy();

    if (running) begin
      if (done()) running = 1'b0;
      word++;
    end
    if (pending && idle) begin
      pending = 1'b0;
      running = 1'b1;
      word = 0;
      sweeps++;
    end
    if (clear_req) begin
      if (was_busy) dropped_requests++;
      else pending = 1'b1;
    end

    level   = level + (vio_valid && ready && enable) - train;
    ready   = level < vq;
    started = train;
    if (train) occupied = 4;
    else if (occupied > 0) occupied--;
  endfunction
endclass

// REGISTER MODEL
// step() takes one cycle's inputs, returns the clear request expected in that
// cycle and leaves the state at the start of the next cycle.
class pn_mcsr_model;
  localparam int COUNTERS = 7;  // NLOAD to NSWEEP

  int slots, ssit_w, ssid_w, sq_w, vq_w;

  bit enable;
  int unsigned log2;
  int unsigned count[COUNTERS];
  bit ready;
  bit clear_next;
  bit interval_now;
  bit have_base;
  longint unsigned base;
  longint unsigned cycle;

  // State at the start of the access phase of the current transfer
  bit snap_enable;
  int unsigned snap_log2;
  int unsigned snap_count[COUNTERS];
  bit snap_busy;
  int unsigned snap_level;

  // Cases met
  int unsigned clears_with_event;
  int unsigned interval_requests;
  int unsigned ctrl_requests;
  int unsigned write_over_due;
  int unsigned write_restarts;
  int unsigned done_restarts;

  function new(int slots, int ssit_w, int ssid_w, int sq_w, int vq_w);
    this.slots  = slots;
    this.ssit_w = ssit_w;
    this.ssid_w = ssid_w;
    this.sq_w   = sq_w;
    this.vq_w   = vq_w;
    reset();
  endfunction

  function void reset();
    enable = 1'b1;
    log2   = 20;
    foreach (count[i]) count[i] = 0;
    ready = 1'b0;
    clear_next = 1'b0;
    have_base = 1'b0;
    base = 0;
    cycle = 0;
  endfunction

  static function bit mapped(logic [11:0] addr);
    return addr inside {12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C,
                        12'h020, 12'h024, 12'h028};
  endfunction

  static function int counter_of(logic [11:0] addr);
    if (addr >= 12'h010 && addr <= 12'h028 && addr[1:0] == 2'b00) return (addr - 12'h010) / 4;
    return -1;
  endfunction

  static function int unsigned stored_log2(int unsigned value);
    if (value == 0) return 0;
    if (value <= 10) return 10;
    if (value >= 30) return 30;
    return value;
  endfunction

  function logic [31:0] config_value();
    return 32'(ssit_w) << 16 | 32'(vq_w) << 12 | 32'(ssid_w) << 8 | 32'(sq_w) << 4 | 32'(slots);
  endfunction

  // Cycles to the end of the running interval, or -1 when none is due
  function longint due_in();
    if (!have_base || log2 == 0 || cycle - base > (64'd1 << log2)) return -1;
    return longint'(base + (64'd1 << log2) - cycle);
  endfunction

  function bit step(bit psel, bit penable, bit pwrite, logic [11:0] paddr, logic [31:0] pwdata,
                    bit rsp_valid, bit [3:0] slot_valid, bit [3:0] slot_wait, bit [3:0] store,
                    bit vio_valid, bit vio_ready, bit sweep_start, bit sweep_done);
    int unsigned events[COUNTERS];
    bit done = psel && penable && ready;
    bit write = done && pwrite && mapped(paddr);
    bit log2_write = write && paddr == 12'h004;
    bit restart = log2_write || sweep_done;
    bit was_due = due_in() == 0;
    bit request;
    int cleared = -1;

    foreach (events[i]) events[i] = 0;
    if (rsp_valid) begin
      for (int k = 0; k < slots; k++) begin
        if (slot_valid[k] && !store[k]) events[0]++;
        if (slot_valid[k] && store[k]) events[1]++;
        if (slot_valid[k] && !store[k] && slot_wait[k]) events[2]++;
        if (slot_valid[k] && store[k] && slot_wait[k]) events[3]++;
      end
    end
    events[4] = vio_valid && vio_ready;
    events[5] = vio_valid && !vio_ready && ready;
    events[6] = sweep_start;

    // The restarts of this cycle move the base before the interval is tested.
    if (restart) begin
      if (was_due && log2_write) write_over_due++;
      if (due_in() > 0 && log2_write) write_restarts++;
      if (due_in() > 0 && sweep_done) done_restarts++;
      have_base = 1'b1;
      base = cycle;
    end
    interval_now = due_in() == 0;
    request = clear_next || interval_now;
    if (interval_now) interval_requests++;
    if (clear_next) ctrl_requests++;

    clear_next = 1'b0;
    if (write) begin
      case (paddr)
        12'h000: begin
          enable = pwdata[0];
          clear_next = pwdata[1];
        end
        12'h004: log2 = stored_log2(pwdata[4:0]);
        default: cleared = counter_of(paddr);
      endcase
    end
    foreach (count[i]) begin
      if (i == cleared) begin
        if (events[i] != 0) clears_with_event++;
        count[i] = 0;
      end else begin
        count[i] = count[i] + events[i];
      end
    end

    ready = 1'b1;
    cycle++;
    return request;
  endfunction

  function void snapshot(bit busy, int unsigned level);
    snap_enable = enable;
    snap_log2   = log2;
    snap_count  = count;
    snap_busy   = busy;
    snap_level  = level;
  endfunction

  function logic [31:0] read(logic [11:0] addr);
    if (!mapped(addr)) return 32'h0;
    case (addr)
      12'h000: return 32'(snap_enable);
      12'h004: return 32'(snap_log2);
      12'h008: return 32'(snap_level) << 8 | 32'(snap_busy);
      12'h00C: return config_value();
      default: return snap_count[counter_of(addr)];
    endcase
  endfunction
endclass

module tb_pn_mcsr #(
    parameter integer SLOTS  = 4,
    parameter integer SSIT_W = 12,
    parameter integer SSID_W = 7,
    parameter integer SQ_W   = 6,
    parameter integer VQ_W   = 2
);
  localparam int CYCLE_LIMIT = 200000;
  localparam int WORDS = 1 << (SSIT_W - 3);
  localparam bit DELIVERED = SLOTS == 4 && SSIT_W == 12 && SSID_W == 7 && SQ_W == 6 && VQ_W == 2;

  logic clk = 1'b0;
  logic rst_in_n = 1'b0;
  wire  rst_n;
  always #1.25 clk = ~clk;

  pn_mapb_if apb (.clk(clk));

  // ENVIRONMENT
  logic             rsp_valid = 1'b0;
  logic [SLOTS-1:0] slot_valid = '0;
  logic [SLOTS-1:0] slot_wait = '0;
  logic [SLOTS-1:0] store = '0;
  logic             vio_valid = 1'b0;
  logic             vio_ready = 1'b0;
  logic             sweep_busy = 1'b1;
  logic             sweep_start = 1'b0;
  logic             sweep_done = 1'b0;
  logic [   VQ_W:0] level = '0;
  wire              enable;
  wire              clear_req;

  pn_rst_sync u_rst_sync (
      .clk          (clk),
      .rst_n        (rst_in_n),
      .pn_rst_sync_n(rst_n)
  );

  pn_mcsr #(
      .SLOTS (SLOTS),
      .SSIT_W(SSIT_W),
      .SSID_W(SSID_W),
      .SQ_W  (SQ_W),
      .VQ_W  (VQ_W)
  ) u_mcsr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pn_mapb_psel         (apb.psel),
      .pn_mapb_penable      (apb.penable),
      .pn_mapb_pwrite       (apb.pwrite),
      .pn_mapb_paddr        (apb.paddr),
      .pn_mapb_pwdata       (apb.pwdata),
      .pn_mapb_prdata       (apb.prdata),
      .pn_mapb_pready       (apb.pready),
      .pn_mapb_pslverr      (apb.pslverr),
      .pn_mrsp_valid_d2     (rsp_valid),
      .pn_mrsp_slot_valid_d2(slot_valid),
      .pn_mrsp_wait_d2      (slot_wait),
      .pn_mreq_store_d2     (store),
      .pn_mvio_valid        (vio_valid),
      .pn_mvio_ready        (vio_ready),
      .pn_mtab_sweep_busy   (sweep_busy),
      .pn_mtab_sweep_start  (sweep_start),
      .pn_mtab_sweep_done   (sweep_done),
      .pn_mtrn_level        (level),
      .pn_mcsr_enable       (enable),
      .pn_mcsr_clear_req    (clear_req)
  );

  pn_mapb_master drv;
  pn_mcsr_model model;
  pn_mcsr_env env;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned waited_reads = 0;
  int unsigned intervals_dropped = 0;
  bit events_on = 1'b0;
  bit stall_burst = 1'b0;

  logic [11:0] bad_addresses[] = '{
      12'h001,
      12'h002,
      12'h003,
      12'h005,
      12'h006,
      12'h009,
      12'h00E,
      12'h011,
      12'h01F,
      12'h022,
      12'h027,
      12'h029,
      12'h02C,
      12'h030,
      12'h040,
      12'h100,
      12'h800,
      12'hFFC
  };

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // MODEL STEP
  // Inputs change on the falling edge only, so this block sees at the rising
  // edge what the design sees.
  always @(posedge clk) begin
    bit expected_clear;
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle watchdog after %0d cycles", CYCLE_LIMIT);
    if (rst_n !== 1'b1) begin
      model.reset();
      env.reset();
    end else begin
      check(enable === model.enable, $sformatf("enable %b, expected %b", enable, model.enable));
      check(apb.pready === model.ready, $sformatf("pready %b, expected %b", apb.pready, model.ready
            ));
      expected_clear = model.step(
        apb.psel,
        apb.penable,
        apb.pwrite,
        apb.paddr,
        apb.pwdata,
        rsp_valid,
        4'(slot_valid),
        4'(slot_wait),
        4'(store),
        vio_valid,
        vio_ready,
        sweep_start,
        sweep_done
      );
      check(clear_req === expected_clear, $sformatf(
            "clear request %b in cycle %0d, expected %b", clear_req, model.cycle - 1, expected_clear
            ));
      if (model.interval_now && env.busy()) intervals_dropped++;
      env.step(clear_req, vio_valid, enable);
    end
    if (apb.psel && !apb.penable) model.snapshot(env.busy(), env.level);
  end

  // EVENT SOURCE
  always @(negedge clk) begin
    logic [SLOTS-1:0] valid_slots;
    sweep_busy  <= env.busy();
    sweep_start <= env.start();
    sweep_done  <= env.done();
    level       <= (VQ_W + 1)'(env.level);
    vio_ready   <= env.ready;
    valid_slots = SLOTS'($urandom());
    if (events_on && rst_n === 1'b1 && $urandom_range(0, 3) != 0) begin
      rsp_valid  <= 1'b1;
      slot_valid <= valid_slots;
      slot_wait  <= valid_slots & SLOTS'($urandom());
      store      <= valid_slots & SLOTS'($urandom());
    end else begin
      rsp_valid  <= 1'b0;
      slot_valid <= '0;
      slot_wait  <= '0;
      store      <= '0;
    end
    vio_valid <= stall_burst || (events_on && $urandom_range(0, 2) == 0);
  end

  // CHECKED TRANSFER
  task automatic access (logic [11:0] addr, bit write, logic [31:0] wdata = $urandom(),
                         output int unsigned waits);
    logic [31:0] rdata, expected;
    bit slverr;
    drv.transfer(addr, write, wdata, rdata, slverr, waits);
    check(waits < drv.wait_limit, $sformatf("no pready for address %h", addr));
    check(slverr === !pn_mcsr_model::mapped(addr), $sformatf(
          "pslverr %b for address %h", slverr, addr));
    if (write) begin
      check(rdata === 32'h0, $sformatf("write to %h returned data %h", addr, rdata));
    end else begin
      expected = model.read(addr);
      check(rdata === expected, $sformatf("read %h gave %h, expected %h", addr, rdata, expected));
    end
  endtask

  task automatic rd(logic [11:0] addr);
    int unsigned waits;
    access (addr, 1'b0, 32'h0, waits);
    check(waits == 0, $sformatf("read %h waited %0d cycles", addr, waits));
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] wdata);
    int unsigned waits;
    access (addr, 1'b1, wdata, waits);
    check(waits == 0, $sformatf("write %h waited %0d cycles", addr, waits));
  endtask

  task automatic read_all();
    for (int i = 0; i < 11; i++) rd(12'(4 * i));
  endtask

  // Waits until the setup phase started at the next falling edge would put
  // the access phase `ahead` cycles before the end of the interval.
  task automatic wait_due(int ahead);
    while (model.due_in() != ahead + 1) begin
      @(negedge clk);
      if (model.due_in() < 0) return;
    end
  endtask

  task automatic wait_idle();
    while (env.busy()) @(negedge clk);
  endtask

  // The request follows the access phase by one cycle and the sweep is busy
  // one cycle later, which is the falling edge after the transfer.
  task automatic clear_and_wait();
    wr(12'h000, 32'h3);
    @(negedge clk);
    check(env.busy(), "no sweep after CTRL.CLEAR");
    wait_idle();
  endtask

  // RESET
  // Reset asserts between edges and is released on a falling edge. The
  // synchronized reset rises at the second rising edge after that.
  task automatic assert_reset(int unsigned cycles);
    #0.4;
    rst_in_n = 1'b0;
    #0.1;
    check(apb.pready === 1'b0, "pready high in reset");
    check(apb.prdata === 32'h0 && apb.pslverr === 1'b0, "APB outputs not zero in reset");
    check(enable === 1'b1 && clear_req === 1'b0, "enable or clear request wrong in reset");
    repeat (cycles) @(negedge clk);
  endtask

  task automatic leave_reset();
    rst_in_n = 1'b1;
    @(negedge clk);
    check(apb.pready === 1'b0, "pready high one edge after release");
    @(negedge clk);
    check(rst_n === 1'b1, "reset not released at the second edge");
    check(apb.pready === 1'b0, "pready high in the first cycle out of reset");
    @(negedge clk);
    check(apb.pready === 1'b1, "pready low in the second cycle out of reset");
  endtask

  // A transfer whose setup phase starts `lead` falling edges after the
  // release, so that its access phase may fall in the first cycle out of
  // reset. Violations are held valid to count stalls in that cycle.
  task automatic transfer_across_release(int lead, logic [11:0] addr, bit write);
    int unsigned waits;
    assert_reset(3);
    stall_burst = 1'b1;
    rst_in_n = 1'b1;
    repeat (lead) @(negedge clk);
    access (addr, write, 32'h0, waits);
    if (!write && waits != 0) waited_reads++;
    check(waits == (lead < 2 ? 2 - lead : 0), $sformatf(
          "transfer %0d edges after release waited %0d cycles", lead, waits));
    stall_burst = 1'b0;
  endtask

  function automatic logic [11:0] random_address();
    case ($urandom_range(
        0, 9
    ))
      0: return 12'($urandom_range(0, 12'hFFF));
      1: return 12'($urandom_range(0, 12'h03F));
      2: return bad_addresses[$urandom_range(0, bad_addresses.size()-1)];
      default: return 12'(4 * $urandom_range(0, 10));
    endcase
  endfunction

  function automatic logic [31:0] random_data(logic [11:0] addr);
    // Few interval writes, and short intervals, so that the timer runs out.
    if (addr == 12'h004)
      return $urandom_range(0, 3) == 0 ? 32'($urandom()) : 32'($urandom_range(0, 11));
    if (addr == 12'h000) return $urandom_range(0, 7) == 0 ? 32'($urandom()) : 32'h1;
    return $urandom();
  endfunction

  initial begin
    int unsigned waits;
    logic [11:0] addr;
    drv   = new(apb);
    env   = new(WORDS, 1 << VQ_W);
    model = new(SLOTS, SSIT_W, SSID_W, SQ_W, VQ_W);
    $display("CONFIG %08h, sweep of %0d cycles", model.config_value(), WORDS);
    drv.idle();
    @(negedge clk);
    assert_reset(4);
    leave_reset();

    // RESET VALUES
    rd(12'h008);
    check(model.snap_busy && model.snap_level == 0, "STATUS not read during the sweep");
    read_all();
    check(!DELIVERED || model.config_value() == 32'h000C2764, "CONFIG of the delivered size");

    // CONTROL
    wr(12'h000, 32'hFFFF_FFFC);
    rd(12'h000);
    wr(12'h000, 32'hFFFF_FFFD);
    rd(12'h000);
    wr(12'h000, 32'h0000_0000);
    wr(12'h000, 32'h0000_0001);
    rd(12'h000);

    // READ-ONLY REGISTERS
    wr(12'h008, 32'hFFFF_FFFF);
    rd(12'h008);
    wr(12'h00C, 32'h0000_0000);
    rd(12'h00C);

    // CLEAR_LOG2 VALUES
    // Zero is written last, so that no interval runs out in the checks below.
    for (int n = 31; n >= 0; n--) begin
      wr(12'h004, 32'(n) | 32'hFFFF_FF00);
      rd(12'h004);
      check(model.snap_log2 == pn_mcsr_model::stored_log2(n), $sformatf("CLEAR_LOG2 write of %0d", n
            ));
    end

    // ERRORS
    // Zero data would clear a counter or ENABLE if the write were taken.
    events_on = 1'b1;
    repeat (20) @(negedge clk);
    events_on = 1'b0;
    foreach (bad_addresses[i]) begin
      wr(bad_addresses[i], 32'h0);
      rd(bad_addresses[i]);
    end
    read_all();

    // CLEAR BY CTRL
    wait_idle();
    wr(12'h000, 32'h3);
    rd(12'h008);
    check(model.snap_busy, "no sweep after CTRL.CLEAR");
    repeat (3) wr(12'h000, 32'h2);
    wait_idle();
    rd(12'h008);
    rd(12'h028);

    // INTERVAL
    // Runs out and sweeps, then restarts at the end of the sweep.
    events_on = 1'b1;
    wr(12'h004, 32'd3);
    repeat (3) begin
      wait_due(0);
      repeat (2) @(negedge clk);
      wait_idle();
      rd(12'h028);
    end

    // The timer stops once the interval has run out. It is loaded one cycle
    // short of the end, so that a timer still counting would request again.
    wait_due(0);
    repeat (2) @(negedge clk);
    u_mcsr.pn_mcsr_timer_q = u_mcsr.pn_mcsr_period - 1;
    wait_idle();

    // A write restarts the interval, also in the cycle in which it would
    // end.
    repeat (4) begin
      wait_due(100 + $urandom_range(0, 200));
      wr(12'h004, 32'd10);
    end
    repeat (3) begin
      wait_due(0);
      wr(12'h004, 32'd10);
    end

    // A sweep in the middle of the interval restarts it at its last write,
    // and a request that comes during a sweep is dropped.
    repeat (3) begin
      wait_due(WORDS + 100);
      clear_and_wait();
    end
    repeat (2) begin
      wait_due(WORDS > 4 ? WORDS / 2 : 2);
      clear_and_wait();
    end
    wait_due(0);
    wr(12'h004, 32'd11);
    check(model.due_in() == 2047, "interval not restarted at 2^11");

    // COUNTERS
    events_on = 1'b1;
    repeat (60) @(negedge clk);
    read_all();
    for (int i = 0; i < 7; i++)
    check(model.count[i] > 0, $sformatf("counter %0d saw no events", i));

    // Clears under traffic, each with a likely event in its access phase
    repeat (60) begin
      wr(12'(12'h010 + 4 * $urandom_range(0, 6)), $urandom());
      rd(12'(12'h010 + 4 * $urandom_range(0, 6)));
      repeat ($urandom_range(0, 2)) @(negedge clk);
    end

    // ENABLE AND THE QUEUE
    repeat (30) begin
      wr(12'h000, 32'($urandom_range(0, 1)));
      repeat ($urandom_range(0, 4)) rd(12'h008);
    end
    wr(12'h000, 32'h1);

    // WRAP
    // Counters are loaded with 2^32 - 1 in the design and the model alike,
    // with the bound checker off over the load.
    events_on = 1'b1;
    @(negedge clk);
    $assertkill(0, u_mcsr.u_pn_mcsr_chk);
    for (int i = 0; i < 7; i++) model.count[i] = 32'hFFFF_FFFF;
    u_mcsr.g_counter[0].value_q = 32'hFFFF_FFFF;
    u_mcsr.g_counter[1].value_q = 32'hFFFF_FFFF;
    u_mcsr.g_counter[2].value_q = 32'hFFFF_FFFF;
    u_mcsr.g_counter[3].value_q = 32'hFFFF_FFFF;
    u_mcsr.g_counter[4].value_q = 32'hFFFF_FFFF;
    u_mcsr.g_counter[5].value_q = 32'hFFFF_FFFF;
    u_mcsr.g_counter[6].value_q = 32'hFFFF_FFFF;
    repeat (2) @(negedge clk);
    $asserton(0, u_mcsr.u_pn_mcsr_chk);
    stall_burst = 1'b1;
    repeat (40) @(negedge clk);
    stall_burst = 1'b0;
    clear_and_wait();
    read_all();
    for (int i = 0; i < 7; i++) begin
      check(model.count[i] < 32'h1000, $sformatf("counter %0d did not wrap", i));
    end

    // RANDOM TRAFFIC
    repeat (4000) begin
      events_on = $urandom_range(0, 3) != 0;
      addr = random_address();
      access (addr, $urandom_range(0, 3) == 0, random_data(addr), waits);
      repeat ($urandom_range(0, 2) == 0 ? $urandom_range(1, 3) : 0) @(negedge clk);
    end

    // FIRST CYCLE AFTER RESET
    events_on = 1'b0;
    for (int lead = 0; lead <= 2; lead++) begin
      transfer_across_release(lead, 12'h024, 1'b0);
      rd(12'h024);
      transfer_across_release(lead, 12'h020, 1'b0);
      transfer_across_release(lead, 12'h008, 1'b0);
      transfer_across_release(lead, 12'h000, 1'b0);
      transfer_across_release(lead, 12'h004, 1'b0);
      transfer_across_release(lead, 12'h00C, 1'b0);
      transfer_across_release(lead, 12'h030, 1'b0);
      transfer_across_release(lead, 12'h000, 1'b1);
      rd(12'h000);
      transfer_across_release(lead, 12'h004, 1'b1);
      rd(12'h004);
      transfer_across_release(lead, 12'h024, 1'b1);
      rd(12'h024);
    end
    check(waited_reads > 0, "no read waited after reset");

    // RESET IN MID-TRANSFER
    repeat (6) begin
      events_on = 1'b1;
      fork
        access (random_address(), $urandom_range(0, 1), $urandom(), waits);
      join_none
      repeat ($urandom_range(0, 2)) @(negedge clk);
      #0.3;
      disable fork;
      drv.idle();
      events_on = 1'b0;
      assert_reset($urandom_range(1, 4));
      leave_reset();
      read_all();
    end

    events_on = 1'b0;
    repeat (4) @(negedge clk);
    $display(
        "interval requests %0d (%0d during a sweep), CTRL requests %0d, dropped %0d, sweeps %0d",
        model.interval_requests, intervals_dropped, model.ctrl_requests, env.dropped_requests,
        env.sweeps);
    $display("restarts by a write %0d (%0d in the last cycle), by a sweep %0d",
             model.write_restarts, model.write_over_due, model.done_restarts);
    check(model.interval_requests >= 4, "few interval requests");
    check(model.ctrl_requests >= 4, "few CTRL requests");
    check(intervals_dropped >= 2, "no interval request met a sweep");
    check(model.write_restarts >= 4 && model.write_over_due >= 3,
          "interval not restarted by writes");
    check(model.done_restarts >= 3, "interval not restarted by a sweep");
    check(model.clears_with_event > 5, "few clears met an event in their cycle");
    if (errors == 0 && checks > 1000) $display("TEST PASSED: %0d checks", checks);
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
