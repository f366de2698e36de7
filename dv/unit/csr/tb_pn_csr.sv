`timescale 1ns / 1ps

interface pn_apb_if (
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
// Requests change on the falling edge, and the outputs are sampled just before
// the rising edge that ends the access phase.
class pn_apb_driver;
  virtual pn_apb_if vif;
  int unsigned wait_limit = 8;
  int unsigned last_waits;  // wait states of the last transfer

  function new(virtual pn_apb_if vif);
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
                output logic [31:0] rdata, output bit slverr, output bit timed_out);
    int unsigned waits = 0;
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = wdata;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    timed_out   = 1'b0;
    @(vif.cb);
    while (vif.cb.pready !== 1'b1) begin
      if (waits == wait_limit) begin
        timed_out = 1'b1;
        break;
      end
      waits++;
      @(vif.cb);
    end
    rdata  = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    @(negedge vif.clk);
    idle();
    last_waits = waits;
  endtask
endclass

// REGISTER MODEL
class pn_csr_model;
  int h, log2n, ring_w, uq_w;
  bit enable;
  int unsigned theta;
  int unsigned count[4];  // NPRED, NCMT, NMISP, NSTALL
  int unsigned count_setup_before[4];  // around the last setup edge
  int unsigned count_setup_after[4];
  int unsigned theta_reset;

  function new(int h, int log2n, int ring_w, int uq_w);
    this.h = h;
    this.log2n = log2n;
    this.ring_w = ring_w;
    this.uq_w = uq_w;
    theta_reset = $rtoi($floor(1.93 * h + 14.0));
    reset();
  endfunction

  function void reset();
    enable = 1'b1;
    theta  = theta_reset;
    foreach (count[i]) count[i] = 0;
  endfunction

  static function bit mapped(logic [11:0] addr);
    return addr[1:0] == 2'b00 && addr <= 12'h01C;
  endfunction

  function logic [31:0] config_value();
    return {uq_w[7:0], ring_w[7:0], log2n[7:0], h[7:0]};
  endfunction

  function void step(bit write, logic [11:0] addr, logic [31:0] wdata, int unsigned events[4],
                     bit setup);
    int unsigned cleared = 4;
    if (setup) count_setup_before = count;
    if (write && mapped(addr)) begin
      case (addr)
        12'h000: enable = wdata[0];
        12'h004: theta = wdata[12:0];
        12'h010: cleared = 0;
        12'h014: cleared = 1;
        12'h018: cleared = 2;
        12'h01C: cleared = 3;
        default: ;
      endcase
    end
    foreach (count[i]) count[i] = (i == cleared) ? 0 : count[i] + events[i];
    if (setup) count_setup_after = count;
  endfunction

  function logic [31:0] read(logic [11:0] addr, logic [31:0] status);
    if (!mapped(addr)) return 32'h0;
    case (addr)
      12'h000: return {31'h0, enable};
      12'h004: return theta;
      12'h008: return status;
      12'h00C: return config_value();
      default: return count[(addr-12'h010)>>2];
    endcase
  endfunction
endclass

module tb_pn_csr #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4
);
  localparam int CYCLE_LIMIT = 200000;
  localparam bit DELIVERED = (H == 31 && LOG2N == 10 && RING_W == 6 && UQ_W == 4);

  logic clk = 1'b0;
  logic rst_in_n = 1'b1;
  wire  rst_n;
  always #1.25 clk = ~clk;

  pn_apb_if apb (.clk(clk));

  logic          sweep_next = 1'b1;
  logic [UQ_W:0] level_next = '0;
  logic [   1:0] rsp_slot_valid = '0;
  logic [   1:0] ev_cmt = '0;
  logic [   1:0] ev_misp = '0;
  logic          ev_stall = 1'b0;
  wire           enable;
  wire  [  12:0] theta;

  pn_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_in_n),
      .pn_rst_sync_n(rst_n)
  );

  pn_csr #(
      .H(H),
      .LOG2N(LOG2N),
      .RING_W(RING_W),
      .UQ_W(UQ_W)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .pn_apb_psel(apb.psel),
      .pn_apb_penable(apb.penable),
      .pn_apb_pwrite(apb.pwrite),
      .pn_apb_paddr(apb.paddr),
      .pn_apb_pwdata(apb.pwdata),
      .pn_apb_prdata(apb.prdata),
      .pn_apb_pready(apb.pready),
      .pn_apb_pslverr(apb.pslverr),
      .pn_csr_enable(enable),
      .pn_csr_theta(theta),
      .pn_wgt_sweep_next(sweep_next),
      .pn_trn_uq_level_next(level_next),
      .pn_rsp_slot_valid_p2(rsp_slot_valid),
      .pn_trn_ev_cmt(ev_cmt),
      .pn_trn_ev_misp(ev_misp),
      .pn_trn_ev_stall(ev_stall)
  );

  pn_apb_driver drv;
  pn_csr_model model;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  bit in_reset = 1'b1;  // raw reset or its two-edge release
  bit events_on = 1'b0;
  bit status_on = 1'b0;
  int unsigned status_moves = 0;  // STATUS reads whose source changed in the access cycle

  logic [11:0] bad_addresses[] = '{
      12'h001,
      12'h002,
      12'h003,
      12'h005,
      12'h00E,
      12'h01F,
      12'h020,
      12'h024,
      12'h03C,
      12'h100,
      12'h800,
      12'hFFC
  };

  // STATUS sources at the last two edges
  logic [31:0] status_previous;
  logic [31:0] status_current;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic logic [31:0] status_word();
    return 32'(level_next) << 8 | 32'(sweep_next);
  endfunction

  // MODEL STEP
  // Inputs change on the falling edge only, so this block sees at the rising
  // edge what the design sees.
  always @(posedge clk) begin
    int unsigned events[4];
    bit setup_edge, access_edge;
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle watchdog after %0d cycles", CYCLE_LIMIT);
    status_previous = status_current;
    status_current = status_word();
    events[0] = rsp_slot_valid[0] + rsp_slot_valid[1];
    events[1] = ev_cmt;
    events[2] = ev_misp;
    events[3] = ev_stall;
    setup_edge = apb.psel && !apb.penable;
    access_edge = apb.psel && apb.penable;
    if (!in_reset) begin
      check(apb.pready === 1'b1, "pready low outside reset");
      check(enable === model.enable, $sformatf("enable %b, expected %b", enable, model.enable));
      check(theta === model.theta[12:0], $sformatf("theta %0d, expected %0d", theta, model.theta));
    end
    if (!in_reset) begin
      model.step(access_edge && apb.pwrite, apb.paddr, apb.pwdata, events, setup_edge);
    end
  end

  // EVENT SOURCE
  always @(negedge clk) begin
    if (events_on) begin
      rsp_slot_valid <= $urandom_range(0, 3) == 0 ? 2'b00 : ($urandom_range(0, 1) ? 2'b11 : 2'b01);
      ev_cmt <= 2'($urandom_range(0, 2));
      ev_misp <= $urandom_range(0, 3) == 0 ? 2'($urandom_range(1, 2)) : 2'd0;
      ev_stall <= $urandom_range(0, 4) == 0;
    end else begin
      rsp_slot_valid <= '0;
      ev_cmt <= '0;
      ev_misp <= '0;
      ev_stall <= 1'b0;
    end
  end

  // STATUS SOURCE
  always @(negedge clk) begin
    if (status_on) begin
      sweep_next <= $urandom_range(0, 3) == 0;
      level_next <= (UQ_W + 1)'($urandom_range(0, 1 << UQ_W));
    end
  end

  // Checked transfer
  task automatic access (logic [11:0] addr, bit write, logic [31:0] wdata = $urandom());
    logic [31:0] rdata, expected, alternate;
    bit slverr, timed_out;
    bit ok;
    drv.transfer(addr, write, wdata, rdata, slverr, timed_out);
    check(!timed_out, $sformatf("no pready for address %h", addr));
    check(slverr == !pn_csr_model::mapped(addr), $sformatf("pslverr %b for address %h", slverr, addr
          ));
    if (!write) begin
      if (addr >= 12'h010 && addr <= 12'h01C && addr[1:0] == 2'b00) begin
        // The count of the setup cycle may or may not be included.
        expected = model.count_setup_after[(addr-12'h010)>>2];
        alternate = model.count_setup_before[(addr-12'h010)>>2];
        ok = rdata === expected || rdata === alternate;
      end else if (addr == 12'h008) begin
        // Read data is the STATUS of the access cycle, which its sources give
        // one cycle ahead, in the cycle that loads the response.
        expected = status_previous;
        ok = rdata === expected;
        if (status_current !== status_previous) status_moves++;
      end else begin
        expected = model.read(addr, 32'h0);
        ok = rdata === expected;
      end
      check(ok, $sformatf("read %h gave %h, expected %h", addr, rdata, expected));
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    in_reset = 1'b1;
    rst_in_n = 1'b0;
    #0.1;
    check(apb.pready === 1'b0, "pready high in reset");
    check(apb.prdata === 32'h0 && apb.pslverr === 1'b0, "APB outputs not zero in reset");
    model.reset();
    repeat (cycles) @(negedge clk);
    check(enable === 1'b1 && theta === model.theta_reset[12:0], "control outputs in reset");
    rst_in_n = 1'b1;
    @(negedge clk);
    check(apb.pready === 1'b0, "pready high one edge after reset release");
    @(negedge clk);
    check(apb.pready === 1'b0, "pready high in the first cycle out of reset");
    @(negedge clk);
    in_reset = 1'b0;
  endtask

  // The setup phase of a STATUS read falls in the last cycle of reset, so its
  // access phase gets one wait state.
  task automatic reset_then_read(int unsigned cycles);
    in_reset = 1'b1;
    rst_in_n = 1'b0;
    model.reset();
    repeat (cycles) @(negedge clk);
    rst_in_n = 1'b1;
    @(negedge clk);
    fork
      access (12'h008, 0);
    join_none
    repeat (2) @(negedge clk);
    in_reset = 1'b0;
    wait fork;
    check(drv.last_waits == 1, $sformatf("%0d wait states after reset, expected 1", drv.last_waits
          ));
  endtask

  function automatic logic [11:0] random_address();
    case ($urandom_range(
        0, 9
    ))
      0: return 12'($urandom_range(0, 12'hFFF));
      1: return 12'($urandom_range(0, 12'h01F));
      2: return 12'(12'h020 + 4 * $urandom_range(0, 8));
      default: return 12'(4 * $urandom_range(0, 7));
    endcase
  endfunction

  initial begin
    // Reset falls at time 0 so that a random start is reset before the
    // first clock edge, when the synchronizer may start released.
    rst_in_n = 1'b0;
    drv   = new(apb);
    model = new(H, LOG2N, RING_W, UQ_W);
    drv.idle();
    @(negedge clk);
    apply_reset(5);

    // RESET VALUES
    access (12'h000, 0);
    check(DELIVERED ? model.read(12'h004, 0) == 73 : 1, "THETA reset value");
    access (12'h004, 0);
    access (12'h008, 0);
    access (12'h00C, 0);
    if (DELIVERED) begin
      check(model.config_value() == 32'h04060A1F, "CONFIG in the delivered configuration");
    end
    for (int i = 0; i < 4; i++) access (12'(12'h010 + 4 * i), 0);

    // READ AND WRITE
    access (12'h000, 1, 32'hFFFF_FFFE);
    access (12'h000, 0);
    access (12'h000, 1, 32'hFFFF_FFFF);
    access (12'h000, 0);
    access (12'h004, 1, 32'hFFFF_FFFF);
    access (12'h004, 0);
    access (12'h004, 1, 32'h0000_0000);
    access (12'h004, 0);
    access (12'h004, 1, 32'd73);

    // READ-ONLY REGISTERS
    sweep_next = 1'b0;
    level_next = UQ_W'(3);
    @(negedge clk);
    access (12'h008, 1, 32'hFFFF_FFFF);
    access (12'h008, 0);
    access (12'h00C, 1, 32'h0);
    access (12'h00C, 0);

    // ERRORS
    foreach (bad_addresses[i]) begin
      access (bad_addresses[i], 1, 32'h0);
      access (bad_addresses[i], 0);
      access (12'h000, 0);
      access (12'h004, 0);
    end

    // COUNTERS
    events_on = 1'b1;
    repeat (50) @(negedge clk);
    events_on = 1'b0;
    repeat (2) @(negedge clk);
    for (int i = 0; i < 4; i++) access (12'(12'h010 + 4 * i), 0);
    for (int i = 0; i < 4; i++) begin
      check(model.count[i] > 0, $sformatf("counter %0d saw no events", i));
      access (12'(12'h010 + 4 * i), 1, $urandom());
      access (12'(12'h010 + 4 * i), 0);
    end

    // Clears under traffic
    events_on = 1'b1;
    repeat (20) begin
      access (12'(12'h010 + 4 * $urandom_range(0, 3)), 1, $urandom());
      access (12'(12'h010 + 4 * $urandom_range(0, 3)), 0);
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
    events_on = 1'b0;
    repeat (2) @(negedge clk);
    for (int i = 0; i < 4; i++) access (12'(12'h010 + 4 * i), 0);

    // RANDOM TRAFFIC
    repeat (2000) begin
      events_on = $urandom_range(0, 1);
      status_on = $urandom_range(0, 3) != 0;
      access ($urandom_range(0, 3) == 0 ? 12'h008 : random_address(), $urandom_range(0, 1));
      repeat ($urandom_range(0, 2)) @(negedge clk);
    end
    status_on = 1'b0;

    // RESET IN MID-TRANSFER
    repeat (4) begin
      events_on = 1'b1;
      fork
        access (random_address(), $urandom_range(0, 1));
      join_none
      repeat ($urandom_range(0, 1)) @(negedge clk);
      #0.3;
      disable fork;
      drv.idle();
      events_on = 1'b0;
      apply_reset($urandom_range(1, 4));
      // First cycle out of reset
      access (12'h000, 0);
      access (12'h004, 0);
      access (12'h010, 0);
    end

    // WAIT STATE AFTER RESET
    status_on = 1'b1;
    repeat (4) reset_then_read($urandom_range(1, 4));
    status_on = 1'b0;
    check(status_moves > 0, "STATUS never changed between the load and access cycles");

    events_on = 1'b0;
    repeat (4) @(negedge clk);
    $display("STATUS reads with a change in the access cycle: %0d", status_moves);
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
