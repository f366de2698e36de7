module tb_sum;

  parameter integer H = 31;
  parameter integer LOG2N = 10;
  parameter integer RING_W = 6;
  parameter integer UQ_W = 4;
  parameter integer CYCLES = 100000;

  localparam integer SUM_W = 14;
  localparam integer WGT_W = 8;
  localparam integer BANKS = H + 1;
  localparam integer SR_W = H * SUM_W;
  localparam integer CKPT_W = SR_W + H;
  localparam integer ROWW_W = BANKS * WGT_W;
  localparam integer SUM_MIN = -(1 << (SUM_W - 1));
  localparam integer SUM_MAX = (1 << (SUM_W - 1)) - 1;

  typedef int sums_t[0:H];  // element 0 is the constant zero
  typedef int row_t[0:H];  // weights of banks 0..H

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [2*ROWW_W-1:0] pn_wgt_w_p1 = '0;
  logic pn_req_valid_p1 = 1'b0;
  logic [1:0] pn_req_svalid_p1 = '0;
  logic pn_rcv_kill_p1 = 1'b0;
  logic pn_rcv_restore_p1 = 1'b0;
  logic pn_rcv_flush_load_p1 = 1'b0;
  logic [CKPT_W-1:0] pn_trk_ckpt_p1 = '0;
  logic [SR_W-1:0] pn_trn_r_next = '0;
  logic [H-1:0] pn_trn_g_next = '0;
  logic pn_csr_enable = 1'b1;
  wire [1:0] pn_sum_live_p1;
  wire [1:0] pn_sum_dir_p1;
  wire [2*SUM_W-1:0] pn_sum_y_p1;
  wire [H-1:0] pn_sum_hist_p1;
  wire [2*CKPT_W-1:0] pn_sum_alt_p1;
  wire [2*CKPT_W-1:0] pn_sum_sel_p1;
  wire [SR_W-1:0] pn_sum_sr_q;
  wire [H-1:0] pn_sum_hist_q;

  pn_sum #(
      .H     (H),
      .LOG2N (LOG2N),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pn_wgt_w_p1         (pn_wgt_w_p1),
      .pn_req_valid_p1     (pn_req_valid_p1),
      .pn_req_svalid_p1    (pn_req_svalid_p1),
      .pn_rcv_kill_p1      (pn_rcv_kill_p1),
      .pn_rcv_restore_p1   (pn_rcv_restore_p1),
      .pn_rcv_flush_load_p1(pn_rcv_flush_load_p1),
      .pn_trk_ckpt_p1      (pn_trk_ckpt_p1),
      .pn_trn_r_next       (pn_trn_r_next),
      .pn_trn_g_next       (pn_trn_g_next),
      .pn_csr_enable       (pn_csr_enable),
      .pn_sum_live_p1      (pn_sum_live_p1),
      .pn_sum_dir_p1       (pn_sum_dir_p1),
      .pn_sum_y_p1         (pn_sum_y_p1),
      .pn_sum_hist_p1      (pn_sum_hist_p1),
      .pn_sum_alt_p1       (pn_sum_alt_p1),
      .pn_sum_sel_p1       (pn_sum_sel_p1),
      .pn_sum_sr_q         (pn_sum_sr_q),
      .pn_sum_hist_q       (pn_sum_hist_q)
  );

  always #5 clk = ~clk;

  // MODEL STATE
  sums_t model_sr;
  logic [H-1:0] model_sg;
  int checks = 0;
  int errors = 0;

  // SCENARIO COUNTS
  int seen_y_zero = 0;
  int seen_y_b_zero = 0;
  int seen_y_max = 0;
  int seen_y_min = 0;
  int seen_two_live = 0;
  int seen_slot_b_dropped = 0;
  int seen_restore_idle = 0;
  int seen_restore_live = 0;
  int seen_flush_load = 0;
  int seen_kill = 0;
  int seen_disabled = 0;
  int seen_weight_min = 0;
  int seen_weight_max = 0;

  // ARITHMETIC
  function automatic int fits(input int value, input string what);
    if (value < SUM_MIN || value > SUM_MAX) begin
      $error("model %s out of range: %0d", what, value);
      errors++;
    end
    return value;
  endfunction

  // Prediction step
  function automatic sums_t advance(input sums_t sr, input row_t weights, input bit taken);
    sums_t result;
    result[0] = 0;
    for (int k = 1; k <= H; k++) begin
      int weight = weights[H-k+1];
      result[k] = fits(sr[k-1] + (taken ? weight : -weight - 1), "sum");
    end
    return result;
  endfunction

  function automatic logic [SR_W-1:0] pack(input sums_t sr);
    logic [SR_W-1:0] bits;
    for (int k = 1; k <= H; k++) bits[(k-1)*SUM_W+:SUM_W] = sr[k][SUM_W-1:0];
    return bits;
  endfunction

  function automatic sums_t unpack(input logic [SR_W-1:0] bits);
    sums_t sr;
    sr[0] = 0;
    for (int k = 1; k <= H; k++) sr[k] = int'($signed(bits[(k-1)*SUM_W+:SUM_W]));
    return sr;
  endfunction

  function automatic logic [H-1:0] shift_in(input logic [H-1:0] history, input bit direction);
    return {history[H-2:0], direction};
  endfunction

  // STIMULUS
  row_t weights_a;
  row_t weights_b;
  sums_t ckpt_sr;
  logic [H-1:0] ckpt_sg;
  sums_t r_next;
  int phase;

  function automatic int random_weight(input int mode, input int bank);
    int pick = $urandom_range(99);
    case (mode)
      1: return 127;
      2: return (bank == 0) ? -128 : 127;
      default: begin
        if (pick < 10) return -128;
        if (pick < 20) return 127;
        if (pick < 25) return 0;
        if (pick < 30) return -1;
        return $urandom_range(255) - 128;
      end
    endcase
  endfunction

  // Reachable sums of k weights
  function automatic sums_t random_sums();
    sums_t sr;
    int pick = $urandom_range(9);
    sr[0] = 0;
    for (int k = 1; k <= H; k++) begin
      case (pick)
        0: sr[k] = 127 * k;
        1: sr[k] = -128 * k;
        2: sr[k] = 0;
        default: sr[k] = $urandom_range(255 * k) - 128 * k;
      endcase
    end
    return sr;
  endfunction

  function automatic logic [H-1:0] random_history();
    logic [H-1:0] history;
    for (int k = 0; k < H; k++) history[k] = 1'($urandom_range(1));
    return history;
  endfunction

  task automatic drive();
    int mode;
    sums_t base;
    int pick;

    // Runs of extreme weights
    mode = (phase % 8 == 3) ? 1 : (phase % 8 == 5) ? 2 : 0;
    for (int j = 0; j <= H; j++) begin
      weights_a[j] = random_weight(mode, j);
      weights_b[j] = random_weight(mode, j);
    end

    pn_csr_enable = (phase % 8 == 7) ? 1'b0 : ($urandom_range(19) != 0);
    pn_req_valid_p1 = $urandom_range(9) != 0;
    pick = $urandom_range(9);
    pn_req_svalid_p1 = (pick < 2) ? 2'b00 : (pick < 5) ? 2'b01 : 2'b11;
    pn_rcv_kill_p1 = $urandom_range(19) == 0;
    pn_rcv_restore_p1 = (mode == 0) && ($urandom_range(6) == 0);
    pn_rcv_flush_load_p1 = (mode == 0) && ($urandom_range(29) == 0);

    ckpt_sr = random_sums();
    ckpt_sg = random_history();
    r_next = random_sums();
    pn_trk_ckpt_p1 = {ckpt_sg, pack(ckpt_sr)};
    pn_trn_r_next = pack(r_next);
    pn_trn_g_next = random_history();

    // Steer a sum to zero
    base = pn_rcv_restore_p1 ? ckpt_sr : model_sr;
    pick = $urandom_range(9);
    if (pick == 0 && base[H] >= -127 && base[H] <= 128) begin
      weights_a[0] = -base[H];
    end else if (pick == 1) begin
      int slot_b_base = base[H-1] - weights_a[1] - 1;
      if (slot_b_base >= -127 && slot_b_base <= 128) weights_b[0] = -slot_b_base;
    end

    for (int j = 0; j <= H; j++) begin
      pn_wgt_w_p1[j*WGT_W+:WGT_W] = weights_a[j][WGT_W-1:0];
      pn_wgt_w_p1[ROWW_W+j*WGT_W+:WGT_W] = weights_b[j][WGT_W-1:0];
    end
  endtask

  // CHECK
  task automatic expect_equal(input logic [CKPT_W-1:0] seen, input logic [CKPT_W-1:0] expected,
                              input string what);
    checks++;
    if (seen !== expected) begin
      errors++;
      if (errors <= 20) $error("%s: seen %h expected %h", what, seen, expected);
    end
  endtask

  task automatic check_and_step();
    sums_t base;
    logic [H-1:0] base_sg;
    int y_a;
    int y_b;
    bit dir_a;
    bit dir_b;
    sums_t taken_a;
    sums_t not_taken_a;
    sums_t taken_b;
    sums_t not_taken_b;
    logic [H-1:0] sg_b;
    logic [CKPT_W-1:0] sel_a;
    logic [CKPT_W-1:0] alt_a;
    logic [CKPT_W-1:0] sel_b;
    logic [CKPT_W-1:0] alt_b;
    bit live_a;
    bit live_b;

    base = pn_rcv_restore_p1 ? ckpt_sr : model_sr;
    base_sg = pn_rcv_restore_p1 ? ckpt_sg : model_sg;

    y_a = fits(base[H] + weights_a[0], "y_a");
    dir_a = pn_csr_enable && y_a >= 0;
    taken_a = advance(base, weights_a, 1'b1);
    not_taken_a = advance(base, weights_a, 1'b0);

    y_b = fits(not_taken_a[H] + weights_b[0], "y_b");
    dir_b = pn_csr_enable && y_b >= 0;
    taken_b = advance(not_taken_a, weights_b, 1'b1);
    not_taken_b = advance(not_taken_a, weights_b, 1'b0);

    sg_b = shift_in(base_sg, 1'b0);
    sel_a = {shift_in(base_sg, dir_a), pack(dir_a ? taken_a : not_taken_a)};
    alt_a = {shift_in(base_sg, !dir_a), pack(dir_a ? not_taken_a : taken_a)};
    sel_b = {shift_in(sg_b, dir_b), pack(dir_b ? taken_b : not_taken_b)};
    alt_b = {shift_in(sg_b, !dir_b), pack(dir_b ? not_taken_b : taken_b)};

    live_a = pn_req_valid_p1 && pn_req_svalid_p1[0];
    live_b = pn_req_valid_p1 && pn_req_svalid_p1[1] && !dir_a;

    expect_equal(CKPT_W'(pn_sum_live_p1), CKPT_W'({live_b, live_a}), "live");
    expect_equal(CKPT_W'(pn_sum_dir_p1), CKPT_W'({dir_b, dir_a}), "dir");
    expect_equal(CKPT_W'($signed(pn_sum_y_p1[0+:SUM_W])), CKPT_W'(y_a), "y slot 0");
    expect_equal(CKPT_W'($signed(pn_sum_y_p1[SUM_W+:SUM_W])), CKPT_W'(y_b), "y slot 1");
    expect_equal(CKPT_W'(pn_sum_hist_p1), CKPT_W'(base_sg), "hist before block");
    expect_equal(pn_sum_sel_p1[0+:CKPT_W], sel_a, "sel slot 0");
    expect_equal(pn_sum_alt_p1[0+:CKPT_W], alt_a, "alt slot 0");
    expect_equal(pn_sum_sel_p1[CKPT_W+:CKPT_W], sel_b, "sel slot 1");
    expect_equal(pn_sum_alt_p1[CKPT_W+:CKPT_W], alt_b, "alt slot 1");

    // Scenario counts
    if (y_a == 0 && live_a) seen_y_zero++;
    if (y_b == 0 && live_b) seen_y_b_zero++;
    if (y_a == 127 * BANKS) seen_y_max++;
    if (y_a == -128 * BANKS) seen_y_min++;
    if (live_a && live_b && !pn_rcv_kill_p1) seen_two_live++;
    if (pn_req_valid_p1 && pn_req_svalid_p1[1] && dir_a) seen_slot_b_dropped++;
    if (pn_rcv_restore_p1 && !live_a && !pn_rcv_kill_p1 && !pn_rcv_flush_load_p1)
      seen_restore_idle++;
    if (pn_rcv_restore_p1 && live_a && !pn_rcv_kill_p1 && !pn_rcv_flush_load_p1)
      seen_restore_live++;
    if (pn_rcv_flush_load_p1) seen_flush_load++;
    if (pn_rcv_kill_p1 && live_a && !pn_rcv_flush_load_p1) seen_kill++;
    if (!pn_csr_enable && live_a && y_a >= 0) seen_disabled++;
    for (int j = 0; j <= H; j++) begin
      if (live_a && weights_a[j] == -128) seen_weight_min++;
      if (live_b && weights_b[j] == 127) seen_weight_max++;
    end

    // Next state in priority order
    if (pn_rcv_flush_load_p1) begin
      model_sr = unpack(pn_trn_r_next);
      model_sg = pn_trn_g_next;
    end else if (pn_rcv_kill_p1) begin
      // state held
    end else if (live_b) begin
      model_sr = dir_b ? taken_b : not_taken_b;
      model_sg = shift_in(sg_b, dir_b);
    end else if (live_a) begin
      model_sr = dir_a ? taken_a : not_taken_a;
      model_sg = shift_in(base_sg, dir_a);
    end else begin
      model_sr = base;
      model_sg = base_sg;
    end
  endtask

  task automatic check_state();
    expect_equal(CKPT_W'(pn_sum_sr_q), CKPT_W'(pack(model_sr)), "SR register");
    expect_equal(CKPT_W'(pn_sum_hist_q), CKPT_W'(model_sg), "SG register");
  endtask

  // MAIN
  initial begin
    model_sr = '{default: 0};
    model_sg = '0;
    phase = 0;

    #1 rst_n = 1'b0;
    #1 check_state();
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 250 == 0) phase++;
      @(negedge clk);
      check_state();
      drive();
      #1;
      check_and_step();
    end

    @(negedge clk);
    check_state();

    if (seen_y_zero == 0 || seen_y_b_zero == 0 || seen_y_max == 0 || seen_y_min == 0 ||
        seen_two_live == 0 || seen_slot_b_dropped == 0 || seen_restore_idle == 0 ||
        seen_restore_live == 0 || seen_flush_load == 0 || seen_kill == 0 || seen_disabled == 0 ||
        seen_weight_min == 0 || seen_weight_max == 0) begin
      $error(
          "scenario not reached: y=0 %0d, y_b=0 %0d, y max %0d, y min %0d, two live %0d, %s %0d, %s %0d %0d, flush %0d, kill %0d, disabled %0d, w -128 %0d, w +127 %0d",
          seen_y_zero, seen_y_b_zero, seen_y_max, seen_y_min, seen_two_live, "slot 1 dropped",
          seen_slot_b_dropped, "restore idle/live", seen_restore_idle, seen_restore_live,
          seen_flush_load, seen_kill, seen_disabled, seen_weight_min, seen_weight_max);
      errors++;
    end

    $display(
        "scenarios: y=0 %0d, y_b=0 %0d, y max %0d, y min %0d, two live %0d, slot 1 dropped %0d, restore idle %0d, restore live %0d, flush %0d, kill %0d, disabled %0d",
        seen_y_zero, seen_y_b_zero, seen_y_max, seen_y_min, seen_two_live, seen_slot_b_dropped,
        seen_restore_idle, seen_restore_live, seen_flush_load, seen_kill, seen_disabled);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
