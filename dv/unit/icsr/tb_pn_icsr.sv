`timescale 1ns / 1ps

interface pn_iapb_if (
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
class pn_iapb_master;
  virtual pn_iapb_if vif;
  int unsigned wait_limit = 16;

  function new(virtual pn_iapb_if vif);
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

// REGISTER MODEL
// The register table with the queue and sweep of the units around it. step()
// takes one cycle's inputs and leaves the state at the start of the next cycle.
class pn_icsr_model;
  localparam int COUNTERS = 5;  // NANS, NHIT, NCMT, NMISP, NSTALL

  int t0_w, nt, tab_w, ring_w, uq_w;
  int unsigned sweep_cycles;

  bit enable;
  int unsigned count[COUNTERS];
  bit ready;
  int unsigned cycles_out;
  bit sweep;
  int unsigned level;
  bit [1:0] take_t1;
  bit stall_t1;

  // State at the start of the access phase of the current transfer
  bit snap_enable;
  int unsigned snap_count[COUNTERS];
  bit snap_sweep;
  int unsigned snap_level;

  int unsigned clears_with_event;

  function new(int t0_w, int nt, int tab_w, int ring_w, int uq_w);
    int widest;
    this.t0_w = t0_w;
    this.nt = nt;
    this.tab_w = tab_w;
    this.ring_w = ring_w;
    this.uq_w = uq_w;
    widest = t0_w > tab_w ? t0_w : tab_w;
    sweep_cycles = 1 << (widest > 7 ? 7 : widest);
    reset();
  endfunction

  function void reset();
    enable = 1'b1;
    foreach (count[i]) count[i] = 0;
    ready = 1'b0;
    cycles_out = 0;
    sweep = 1'b1;
    level = 0;
    take_t1 = 2'b00;
    stall_t1 = 1'b0;
  endfunction

  static function bit mapped(logic [11:0] addr);
    return addr inside {12'h000, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020};
  endfunction

  static function int counter_of(logic [11:0] addr);
    case (addr)
      12'h010: return 0;
      12'h014: return 1;
      12'h018: return 2;
      12'h01C: return 3;
      12'h020: return 4;
      default: return -1;
    endcase
  endfunction

  function logic [31:0] config_value();
    return 32'(uq_w) << 16 | 32'(ring_w) << 12 | 32'(nt) << 8 | 32'(tab_w) << 4 | 32'(t0_w);
  endfunction

  function void step(bit psel, bit penable, bit pwrite, logic [11:0] paddr, logic [31:0] pwdata,
                     bit slot_valid, bit hit, bit [1:0] take, bit [1:0] misp, bit [1:0] cmt_valid,
                     bit cmt_ready);
    int unsigned events[COUNTERS];
    bit done = psel && penable && ready;
    int cleared = -1;

    events[0] = slot_valid;
    events[1] = slot_valid && hit;
    // Takes and stalls count one cycle after the commit cycle.
    events[2] = take_t1[0] + take_t1[1];
    events[3] = misp[0] + misp[1];
    events[4] = stall_t1;
    stall_t1 = cmt_valid[0] && !cmt_ready;

    // Queue: one apply a cycle, pushes of T1 while enabled
    level = level - (level > 0) + (enable ? take_t1[0] + take_t1[1] : 0);
    take_t1 = take;

    if (done && pwrite && mapped(paddr)) begin
      if (paddr == 12'h000) enable = pwdata[0];
      cleared = counter_of(paddr);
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
    cycles_out++;
    sweep = cycles_out < sweep_cycles;
  endfunction

  function void snapshot();
    snap_enable = enable;
    snap_count  = count;
    snap_sweep  = sweep;
    snap_level  = level;
  endfunction

  function logic [31:0] read(logic [11:0] addr);
    if (!mapped(addr)) return 32'h0;
    case (addr)
      12'h000: return 32'(snap_enable);
      12'h008: return 32'(snap_level) << 8 | 32'(snap_sweep);
      12'h00C: return config_value();
      default: return snap_count[counter_of(addr)];
    endcase
  endfunction
endclass

module tb_pn_icsr #(
    parameter integer T0_W   = 9,
    parameter integer NT     = 4,
    parameter integer TAB_W  = 8,
    parameter integer RING_W = 5,
    parameter integer UQ_W   = 3
);
  localparam int CYCLE_LIMIT = 100000;
  localparam int UQ = 1 << UQ_W;
  localparam bit DELIVERED = T0_W == 9 && NT == 4 && TAB_W == 8 && RING_W == 5 && UQ_W == 3;

  logic clk = 1'b0;
  logic rst_in_n = 1'b0;
  wire  rst_n;
  always #1.25 clk = ~clk;

  pn_iapb_if apb (.clk(clk));

  // ENVIRONMENT
  logic          sweep = 1'b1;
  logic [UQ_W:0] level = '0;
  logic          slot_valid = 1'b0;
  logic          hit = 1'b0;
  logic [   1:0] take = 2'b00;
  logic [   1:0] misp = 2'b00;
  logic [   1:0] cmt_valid = 2'b00;
  logic          cmt_ready = 1'b0;
  wire           enable;

  pn_rst_sync u_rst_sync (
      .clk          (clk),
      .rst_n        (rst_in_n),
      .pn_rst_sync_n(rst_n)
  );

  pn_icsr #(
      .T0_W  (T0_W),
      .NT    (NT),
      .TAB_W (TAB_W),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_icsr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pn_iapb_psel         (apb.psel),
      .pn_iapb_penable      (apb.penable),
      .pn_iapb_pwrite       (apb.pwrite),
      .pn_iapb_paddr        (apb.paddr),
      .pn_iapb_pwdata       (apb.pwdata),
      .pn_iapb_prdata       (apb.prdata),
      .pn_iapb_pready       (apb.pready),
      .pn_iapb_pslverr      (apb.pslverr),
      .pn_icsr_enable       (enable),
      .pn_itab_sweep        (sweep),
      .pn_iupd_level_q      (level),
      .pn_irsp_slot_valid_p2(slot_valid),
      .pn_irsp_hit_p2       (hit),
      .pn_itrk_cmt_take     (take),
      .pn_iupd_misp_t1      (misp),
      .pn_icmt_valid        (cmt_valid),
      .pn_icmt_ready        (cmt_ready)
  );

  pn_iapb_master drv;
  pn_icsr_model model;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned waited_reads = 0;
  int unsigned sweep_end_reads = 0;
  bit events_on = 1'b0;
  bit stall_burst = 1'b0;

  logic [11:0] bad_addresses[] = '{
      12'h001,
      12'h002,
      12'h003,
      12'h004,
      12'h005,
      12'h009,
      12'h00E,
      12'h011,
      12'h01F,
      12'h021,
      12'h024,
      12'h028,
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
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle watchdog after %0d cycles", CYCLE_LIMIT);
    if (rst_n !== 1'b1) begin
      model.reset();
    end else begin
      check(enable === model.enable, $sformatf("enable %b, expected %b", enable, model.enable));
      check(apb.pready === model.ready, $sformatf("pready %b, expected %b", apb.pready, model.ready
            ));
      model.step(apb.psel, apb.penable, apb.pwrite, apb.paddr, apb.pwdata, slot_valid, hit, take,
                 misp, cmt_valid, cmt_ready);
    end
    if (apb.psel && !apb.penable) model.snapshot();
  end

  // EVENT SOURCE
  // Commits take only where the queue has room for their updates, as the
  // commit ready would allow, and mispredictions come from commits in T1.
  always @(negedge clk) begin
    int room;
    sweep <= model.sweep;
    level <= (UQ_W + 1)'(model.level);
    room = UQ - int'(model.level) - model.take_t1[0] - model.take_t1[1];
    if (events_on && rst_n === 1'b1) begin
      slot_valid <= $urandom_range(0, 2) != 0;
      hit <= $urandom_range(0, 1);
      cmt_valid <= 2'($urandom_range(0, 3));
      cmt_ready <= !model.sweep && $urandom_range(0, 3) != 0;
      if (model.sweep || room <= 0) take <= 2'b00;
      else if (room == 1) take <= 2'($urandom_range(0, 1));
      else take <= $urandom_range(0, 2) == 0 ? 2'b00 : ($urandom_range(0, 1) ? 2'b11 : 2'b01);
      misp <= model.take_t1 & 2'($urandom_range(0, 3));
    end else begin
      slot_valid <= 1'b0;
      hit <= 1'b0;
      cmt_valid <= stall_burst ? 2'b01 : 2'b00;
      cmt_ready <= 1'b0;
      take <= 2'b00;
      misp <= 2'b00;
    end
  end

  // CHECKED TRANSFER
  task automatic access (logic [11:0] addr, bit write, logic [31:0] wdata = $urandom(),
                         output int unsigned waits);
    logic [31:0] rdata, expected;
    bit slverr;
    drv.transfer(addr, write, wdata, rdata, slverr, waits);
    check(waits < drv.wait_limit, $sformatf("no pready for address %h", addr));
    check(slverr === !pn_icsr_model::mapped(addr), $sformatf(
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
    rd(12'h000);
    rd(12'h004);
    rd(12'h008);
    rd(12'h00C);
    for (int i = 0; i < 5; i++) rd(12'(12'h010 + 4 * i));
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
    check(enable === 1'b1, "enable not set in reset");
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
  // reset. Commits are held valid to count stalls in that cycle.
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

  task automatic sweep_edge_read(int unsigned access_cycle, bit busy);
    assert_reset(2);
    rst_in_n = 1'b1;
    while (!(rst_n === 1'b1 && model.cycles_out + 1 == access_cycle)) @(negedge clk);
    rd(12'h008);
    check(model.snap_sweep == busy, $sformatf("STATUS read in cycle %0d of the sweep", access_cycle
          ));
    sweep_end_reads++;
  endtask

  // Back-to-back STATUS reads over the whole sweep, starting `offset` cycles
  // late, so that two scans read it in every cycle.
  task automatic sweep_scan(int unsigned offset);
    assert_reset(2);
    rst_in_n = 1'b1;
    while (!(rst_n === 1'b1 && model.cycles_out == offset)) @(negedge clk);
    while (model.sweep) rd(12'h008);
    rd(12'h008);
  endtask

  function automatic logic [11:0] random_address();
    case ($urandom_range(
        0, 9
    ))
      0: return 12'($urandom_range(0, 12'hFFF));
      1: return 12'($urandom_range(0, 12'h02F));
      2: return bad_addresses[$urandom_range(0, bad_addresses.size()-1)];
      default: return 12'(4 * $urandom_range(0, 8));
    endcase
  endfunction

  initial begin
    int unsigned waits;
    drv   = new(apb);
    model = new(T0_W, NT, TAB_W, RING_W, UQ_W);
    $display("CONFIG %08h, sweep of %0d cycles", model.config_value(), model.sweep_cycles);
    drv.idle();
    @(negedge clk);
    assert_reset(4);
    leave_reset();

    // RESET VALUES
    // STATUS goes first, since the sweep lasts only eight cycles at the small size.
    rd(12'h008);
    check(model.snap_sweep && model.snap_level == 0, "STATUS not read during the sweep");
    read_all();
    check(!DELIVERED || model.config_value() == 32'h00035489, "CONFIG of the delivered size");
    check(!DELIVERED || model.sweep_cycles == 128, "sweep length of the delivered size");

    // SWEEP END
    // Reads whose access phase is the last sweep cycle and the first after it
    sweep_edge_read(model.sweep_cycles - 1, 1'b1);
    sweep_edge_read(model.sweep_cycles, 1'b0);
    sweep_scan(0);
    sweep_scan(1);

    // CONTROL
    wr(12'h000, 32'hFFFF_FFFE);
    rd(12'h000);
    wr(12'h000, 32'hFFFF_FFFF);
    rd(12'h000);
    wr(12'h000, 32'h0000_0000);
    wr(12'h000, 32'h0000_0001);
    rd(12'h000);

    // READ-ONLY REGISTERS
    wr(12'h008, 32'hFFFF_FFFF);
    rd(12'h008);
    wr(12'h00C, 32'h0000_0000);
    rd(12'h00C);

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

    // COUNTERS
    events_on = 1'b1;
    repeat (60) @(negedge clk);
    read_all();
    for (int i = 0; i < 5; i++)
    check(model.count[i] > 0, $sformatf("counter %0d saw no events", i));

    // Clears under traffic, each with a likely event in its access phase
    repeat (40) begin
      wr(12'(12'h010 + 4 * $urandom_range(0, 4)), $urandom());
      rd(12'(12'h010 + 4 * $urandom_range(0, 4)));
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
    $assertkill(0, u_icsr.u_pn_icsr_chk);
    for (int i = 0; i < 5; i++) model.count[i] = 32'hFFFF_FFFF;
    u_icsr.g_counter[0].value_q = 32'hFFFF_FFFF;
    u_icsr.g_counter[1].value_q = 32'hFFFF_FFFF;
    u_icsr.g_counter[2].value_q = 32'hFFFF_FFFF;
    u_icsr.g_counter[3].value_q = 32'hFFFF_FFFF;
    u_icsr.g_counter[4].value_q = 32'hFFFF_FFFF;
    repeat (2) @(negedge clk);
    $asserton(0, u_icsr.u_pn_icsr_chk);
    repeat (80) @(negedge clk);
    read_all();
    for (int i = 0; i < 5; i++) begin
      check(model.count[i] < 32'h1000, $sformatf("counter %0d did not wrap", i));
    end

    // RANDOM TRAFFIC
    repeat (3000) begin
      events_on = $urandom_range(0, 3) != 0;
      if ($urandom_range(0, 15) == 0) wr(12'h000, 32'($urandom_range(0, 1)));
      access (random_address(), $urandom_range(0, 3) == 0, $urandom(), waits);
      repeat ($urandom_range(0, 2) == 0 ? $urandom_range(1, 3) : 0) @(negedge clk);
    end

    // FIRST CYCLE AFTER RESET
    events_on = 1'b0;
    for (int lead = 0; lead <= 2; lead++) begin
      transfer_across_release(lead, 12'h020, 1'b0);
      rd(12'h020);
      transfer_across_release(lead, 12'h008, 1'b0);
      transfer_across_release(lead, 12'h000, 1'b0);
      transfer_across_release(lead, 12'h00C, 1'b0);
      transfer_across_release(lead, 12'h004, 1'b0);
      transfer_across_release(lead, 12'h000, 1'b1);
      rd(12'h000);
      transfer_across_release(lead, 12'h020, 1'b1);
      rd(12'h020);
    end
    check(waited_reads > 0, "no read waited after reset");
    check(sweep_end_reads == 2, "sweep end not read");
    check(model.clears_with_event > 5, "few clears met an event in their cycle");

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
    if (errors == 0 && checks > 1000) $display("TEST PASSED: %0d checks", checks);
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
