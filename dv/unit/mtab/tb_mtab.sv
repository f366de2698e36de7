module tb_mtab;

  parameter integer SLOTS = 4;
  parameter integer SSIT_W = 12;
  parameter integer SSID_W = 7;
  parameter integer SQ_W = 6;
  parameter integer VQ_W = 2;
  parameter integer CYCLES = 20000;

  // verilator lint_off UNUSEDPARAM
  `include "pn_mdp_params.vh"
  // verilator lint_on UNUSEDPARAM

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  localparam integer SSID_N = 1 << SSID_W;
  localparam integer VIOLATION_SPAN = 5;  // cycles s to s + 4

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic pn_mcsr_enable = 1'b1;
  logic pn_mcsr_clear_req = 1'b0;
  logic [SLOTS-1:0] pn_mreq_rd_en_d0 = '0;
  logic [SLOTS*SSIT_W-1:0] pn_mreq_index_d0 = '0;
  wire [SLOTS-1:0] pn_mtab_set_d1;
  wire [SLOTS*SSID_W-1:0] pn_mtab_ssid_d1;
  logic pn_mtrn_rd_en = 1'b0;
  logic [WORD_AW-1:0] pn_mtrn_rd_word = '0;
  wire [WORD_W-1:0] pn_mtab_rd_data;
  logic pn_mtrn_wr_en = 1'b0;
  logic [WORD_AW-1:0] pn_mtrn_wr_word = '0;
  logic [WORD_W-1:0] pn_mtrn_wr_data = '0;
  logic [WORD_W-1:0] pn_mtrn_wr_mask = '0;
  logic pn_mtrn_idle = 1'b1;
  wire pn_mtab_sweep_busy;
  wire pn_mtab_sweep_start;
  wire pn_mtab_sweep_done;

  pn_mtab #(
      .SLOTS (SLOTS),
      .SSIT_W(SSIT_W),
      .SSID_W(SSID_W),
      .SQ_W  (SQ_W),
      .VQ_W  (VQ_W)
  ) u_mtab (
      .clk                (clk),
      .rst_n              (rst_n),
      .pn_mcsr_enable     (pn_mcsr_enable),
      .pn_mcsr_clear_req  (pn_mcsr_clear_req),
      .pn_mreq_rd_en_d0   (pn_mreq_rd_en_d0),
      .pn_mreq_index_d0   (pn_mreq_index_d0),
      .pn_mtab_set_d1     (pn_mtab_set_d1),
      .pn_mtab_ssid_d1    (pn_mtab_ssid_d1),
      .pn_mtrn_rd_en      (pn_mtrn_rd_en),
      .pn_mtrn_rd_word    (pn_mtrn_rd_word),
      .pn_mtab_rd_data    (pn_mtab_rd_data),
      .pn_mtrn_wr_en      (pn_mtrn_wr_en),
      .pn_mtrn_wr_word    (pn_mtrn_wr_word),
      .pn_mtrn_wr_data    (pn_mtrn_wr_data),
      .pn_mtrn_wr_mask    (pn_mtrn_wr_mask),
      .pn_mtrn_idle       (pn_mtrn_idle),
      .pn_mtab_sweep_busy (pn_mtab_sweep_busy),
      .pn_mtab_sweep_start(pn_mtab_sweep_start),
      .pn_mtab_sweep_done (pn_mtab_sweep_done)
  );

  always #5 clk = ~clk;

  // BYPASS WATCH
  // A bypassed D1 lookup whose memory entry differs from the answer (old data
  // from the behavioural RAM, X from the macro model).
  logic [SLOTS-1:0] bypass_hidden;
  logic [SLOTS-1:0] bypass_x;

  for (genvar k = 0; k < SLOTS; k++) begin : g_watch
    wire [LANE_W-1:0] lane = u_mtab.g_slot[k].pn_mtab_lane_d1;
    wire [WORD_W-1:0] raw_word = u_mtab.pn_mtab_copy_data[k*WORD_W+:WORD_W];
    wire [ENTRY_W-1:0] raw = raw_word[lane*ENTRY_W+:ENTRY_W];
    wire [ENTRY_W-1:0] seen = {pn_mtab_set_d1[k], pn_mtab_ssid_d1[k*SSID_W+:SSID_W]};
    wire bypass = u_mtab.g_slot[k].pn_mtab_byp_sel_d1;
    assign bypass_hidden[k] = bypass && (raw !== seen);
    assign bypass_x[k] = bypass && $isunknown(raw);
  end

  // CHECKS
  int cycle = 0;
  int errors = 0;
  int checks = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic expect_bit(input string what, input logic seen, input logic expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s seen %b expected %b", what, seen, expected));
  endtask

  task automatic expect_vec(input string what, input logic [63:0] seen,
                            input logic [63:0] expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s seen %h expected %h", what, seen, expected));
  endtask

  // KNOBS
  int read_pct = 85;
  int start_pct = 40;  // violation starts when the pipeline allows one
  int second_read_pct = 70;
  int second_write_pct = 50;
  int collide_pct = 25;
  int garbage_pct = 0;  // training data off its mask
  int enable_off_pct = 1;  // chance a cycle that ENABLE falls
  int enable_on_pct = 10;
  int clear_permille = (WORDS >= 64) ? 1 : 20;
  int pool_size = 3;
  bit hold = 1'b1;  // nothing driven, as in reset and the cycle after it

  int pool[];

  function automatic void new_pool();
    pool = new[pool_size];
    foreach (pool[i]) pool[i] = $urandom_range(WORDS - 1);
  endfunction

  function automatic int pool_word();
    return pool[$urandom_range(pool_size-1)];
  endfunction

  function automatic entry_t entry_of(input word_t word, input int lane);
    return word[lane*ENTRY_W+:ENTRY_W];
  endfunction

  function automatic entry_t random_valid_entry();
    return {1'b1, SSID_W'($urandom_range(SSID_N - 1))};
  endfunction

  // TABLE MODEL
  // Every write applies its mask. The last write data of each word, unmasked,
  // shows whether the mask decided a read.
  word_t table_m[WORDS];
  word_t unmasked_m[WORDS];

  // SWEEP MODEL
  // State at the start of the cycle being driven.
  bit m_pending;
  bit m_running;
  int m_word;

  // TRAINING SCHEDULE
  int last_start;
  int read_plan[int];  // cycle to word
  bit write_plan[int];

  // CYCLE STATE
  bit start;
  bit exp_wr_en;
  int exp_wr_word;
  word_t exp_wr_data;
  word_t exp_wr_mask;
  bit wr_garbage;
  bit rd_en[SLOTS];
  int rd_word[SLOTS];
  int rd_lane[SLOTS];

  // Lookups of the last cycle and the training read
  bit look_pending = 1'b0;
  bit look_skip[SLOTS];
  entry_t look_expect[SLOTS];
  bit trn_pending = 1'b0;
  bit trn_known;
  word_t trn_expect;
  bit trn_mask_decides;

  // COVERAGE
  int seen_bypass = 0;
  int seen_bypass_hidden = 0;
  int seen_bypass_x = 0;
  int seen_trn_collide = 0;
  int seen_trn_reads = 0;
  int seen_mask_decides = 0;
  int seen_valid_hits = 0;
  int seen_disabled_valid = 0;
  int seen_sweep_lookups = 0;
  int seen_sweeps = 0;
  int seen_drop_pending = 0;
  int seen_drop_running = 0;
  int seen_sweep_wait = 0;
  int seen_garbage_skips = 0;
  int seen_x_outputs = 0;

  // DRIVE
  task automatic drive_training();
    bit busy = m_pending || m_running;

    // Violation schedule: reads in s and s + 1, writes in s + 3 and s + 4
    start = !hold && !busy && (cycle >= last_start + 2) && ($urandom_range(99) < start_pct);
    if (start) begin
      last_start = cycle;
      read_plan[cycle] = pool_word();
      if ($urandom_range(99) < second_read_pct) read_plan[cycle+1] = pool_word();
      write_plan[cycle+3] = 1'b1;
      if ($urandom_range(99) < second_write_pct) write_plan[cycle+4] = 1'b1;
    end
    pn_mtrn_idle = !start && (cycle >= last_start + VIOLATION_SPAN);

    pn_mtrn_rd_en = read_plan.exists(cycle);
    pn_mtrn_rd_word = pn_mtrn_rd_en ? WORD_AW'(read_plan[cycle]) : WORD_AW'($urandom);
    read_plan.delete(cycle);

    // A training word is the table's word with one or two entries made valid.
    pn_mtrn_wr_en = write_plan.exists(cycle);
    write_plan.delete(cycle);
    wr_garbage = 1'b0;
    if (pn_mtrn_wr_en) begin
      int word = pool_word();
      word_t data = table_m[word];
      word_t mask = '0;
      int changes = $urandom_range(1, 2);
      for (int i = 0; i < changes; i++) begin
        int lane = $urandom_range(LANES - 1);
        data[lane*ENTRY_W+:ENTRY_W] = random_valid_entry();
        mask[lane*ENTRY_W+:ENTRY_W] = '1;
      end
      // Off the interface: entries outside the mask that differ from the
      // table, so that the mask alone keeps them out.
      if ($urandom_range(99) < garbage_pct) begin
        wr_garbage = 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          if (mask[lane*ENTRY_W] == 1'b0) begin
            data[lane*ENTRY_W+:ENTRY_W] = $urandom_range(1) != 0 ? random_valid_entry() : '0;
          end
        end
      end
      pn_mtrn_wr_word = WORD_AW'(word);
      pn_mtrn_wr_data = data;
      pn_mtrn_wr_mask = mask;
    end else begin
      pn_mtrn_wr_word = WORD_AW'($urandom);
      pn_mtrn_wr_data = {$urandom, $urandom};
      pn_mtrn_wr_mask = {$urandom, $urandom};
    end
  endtask

  task automatic drive();
    if (!hold) begin
      if (pn_mcsr_enable) pn_mcsr_enable = !($urandom_range(99) < enable_off_pct);
      else pn_mcsr_enable = ($urandom_range(99) < enable_on_pct);
    end
    pn_mcsr_clear_req = !hold && ($urandom_range(999) < clear_permille);

    drive_training();

    // The sweep writes its counter, the training port its own word.
    exp_wr_en   = m_running || pn_mtrn_wr_en;
    exp_wr_word = m_running ? m_word : int'(pn_mtrn_wr_word);
    exp_wr_data = m_running ? '0 : pn_mtrn_wr_data;
    exp_wr_mask = m_running ? '1 : pn_mtrn_wr_mask;

    for (int k = 0; k < SLOTS; k++) begin
      rd_en[k]   = !hold && ($urandom_range(99) < read_pct);
      rd_word[k] = pool_word();
      if (exp_wr_en && $urandom_range(99) < collide_pct) rd_word[k] = exp_wr_word;
      rd_lane[k] = $urandom_range(LANES - 1);
      pn_mreq_rd_en_d0[k] = rd_en[k];
      pn_mreq_index_d0[k*SSIT_W+:SSIT_W] = {WORD_AW'(rd_word[k]), LANE_W'(rd_lane[k])};
    end
  endtask

  // CHECK
  task automatic check_cycle();
    bit known = !$isunknown({pn_mtab_set_d1, pn_mtab_ssid_d1});

    if (!known) seen_x_outputs++;
    expect_bit("lookup outputs known", known, 1'b1);

    expect_bit("sweep busy", pn_mtab_sweep_busy, m_pending || m_running);
    expect_bit("sweep start", pn_mtab_sweep_start, m_running && m_word == 0);
    expect_bit("sweep done", pn_mtab_sweep_done, m_running && m_word == WORDS - 1);

    expect_bit("write enable", u_mtab.pn_mtab_wr_en, exp_wr_en);
    if (exp_wr_en) begin
      expect_vec("write word", 64'(u_mtab.pn_mtab_wr_word), 64'(exp_wr_word));
      expect_vec("write data", 64'(u_mtab.pn_mtab_wr_data), 64'(exp_wr_data));
      expect_vec("write mask", 64'(u_mtab.pn_mtab_wr_mask), 64'(exp_wr_mask));
    end

    if (look_pending) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (look_skip[k]) continue;
        expect_bit($sformatf("set of slot %0d", k), pn_mtab_set_d1[k], look_expect[k][SSID_W]);
        expect_vec($sformatf("SSID of slot %0d", k), 64'(pn_mtab_ssid_d1[k*SSID_W+:SSID_W]),
                   64'(look_expect[k][SSID_W-1:0]));
        if (bypass_hidden[k]) seen_bypass_hidden++;
        if (bypass_x[k]) seen_bypass_x++;
      end
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        expect_bit($sformatf("no set of idle slot %0d", k), pn_mtab_set_d1[k], 1'b0);
      end
    end

    // A training read that met a write of its word is not compared.
    if (trn_pending && trn_known) begin
      seen_trn_reads++;
      if (trn_mask_decides) seen_mask_decides++;
      expect_vec("training read", 64'(pn_mtab_rd_data), 64'(trn_expect));
    end
  endtask

  // MODEL UPDATE
  task automatic update_model();
    // Training read, before the write of its cycle
    trn_pending = pn_mtrn_rd_en;
    if (pn_mtrn_rd_en) begin
      trn_known = !(exp_wr_en && exp_wr_word == int'(pn_mtrn_rd_word));
      if (!trn_known) seen_trn_collide++;
      trn_expect = table_m[pn_mtrn_rd_word];
      trn_mask_decides = (table_m[pn_mtrn_rd_word] !== unmasked_m[pn_mtrn_rd_word]);
    end

    // Write
    if (exp_wr_en) begin
      table_m[exp_wr_word] = (table_m[exp_wr_word] & ~exp_wr_mask) | (exp_wr_data & exp_wr_mask);
      unmasked_m[exp_wr_word] = exp_wr_data;
    end

    // Lookups see every write up to their own cycle.
    look_pending = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      bit looked = rd_en[k] && pn_mcsr_enable && !m_running;
      entry_t entry = entry_of(table_m[rd_word[k]], rd_lane[k]);
      look_pending = look_pending || rd_en[k];
      look_skip[k] = looked && wr_garbage && (exp_wr_word == rd_word[k]);
      if (look_skip[k]) seen_garbage_skips++;
      look_expect[k] = (looked && entry[SSID_W]) ? entry : '0;
      if (looked && exp_wr_en && exp_wr_word == rd_word[k]) seen_bypass++;
      if (looked && entry[SSID_W]) seen_valid_hits++;
      if (rd_en[k] && !pn_mcsr_enable && !m_running && entry[SSID_W]) seen_disabled_valid++;
      if (rd_en[k] && pn_mcsr_enable && m_running) seen_sweep_lookups++;
    end

    // Sweep sequencer
    if (pn_mcsr_clear_req && m_pending) seen_drop_pending++;
    if (pn_mcsr_clear_req && m_running) seen_drop_running++;
    if (m_pending && !pn_mtrn_idle) seen_sweep_wait++;
    if (m_running && m_word == 0) seen_sweeps++;
    if (m_pending && pn_mtrn_idle) begin
      m_pending = 1'b0;
      m_running = 1'b1;
      m_word = 0;
    end else if (m_running) begin
      if (m_word == WORDS - 1) m_running = 1'b0;
      m_word++;
    end else if (pn_mcsr_clear_req) begin
      m_pending = 1'b1;
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    drive();
    #1;
    check_cycle();
    update_model();
  endtask

  // RESET
  // Reset falls between edges and rises at a falling edge, as the
  // synchronizer releases it. The cycle after the release has no lookups,
  // and the reset sweep writes word 0 in the cycle after it.
  task automatic reset_block();
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    hold  = 1'b1;
    read_plan.delete();
    write_plan.delete();
    last_start = -VIOLATION_SPAN;
    m_pending = 1'b1;
    m_running = 1'b0;
    m_word = 0;
    look_pending = 1'b0;
    trn_pending = 1'b0;
    repeat (3) begin
      @(negedge clk);
      cycle++;
      drive();
      #1;
      expect_bit("busy in reset", pn_mtab_sweep_busy, 1'b1);
      expect_bit("no start in reset", pn_mtab_sweep_start, 1'b0);
      expect_vec("no set in reset", 64'(pn_mtab_set_d1), 64'(0));
      expect_bit("no write in reset", u_mtab.pn_mtab_wr_en, 1'b0);
    end
    @(negedge clk);
    cycle++;
    rst_n = 1'b1;
    drive();
    #1;
    check_cycle();
    update_model();
    hold = 1'b0;
    step();
    expect_bit("reset sweep writes word 0 in cycle 0", pn_mtab_sweep_start, 1'b1);
  endtask

  task automatic traffic(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      if (i % 200 == 0) new_pool();
      step();
    end
  endtask

  task automatic wait_sweep();
    while (m_pending || m_running) step();
  endtask

  // After a sweep every entry must read invalid, on every copy.
  task automatic scan();
    int saved_collide = collide_pct;
    int saved_start = start_pct;
    int saved_clear = clear_permille;
    wait_sweep();
    collide_pct = 0;
    start_pct = 0;
    clear_permille = 0;
    pool_size = 1;
    for (int i = 0; i < WORDS; i++) begin
      pool[0] = i;
      step();
      expect_bit("scan sees no sweep", m_pending || m_running, 1'b0);
    end
    collide_pct = saved_collide;
    start_pct = saved_start;
    clear_permille = saved_clear;
    pool_size = 3;
    new_pool();
  endtask

  // Requests while pending, while running, in the last write and right after.
  task automatic sweep_requests();
    int saved = clear_permille;
    clear_permille = 0;
    wait_sweep();
    start_pct = 100;
    while (pn_mtrn_idle) step();
    clear_permille = 1000;
    step();
    step();
    clear_permille = 0;
    while (!m_running) step();
    clear_permille = 1000;
    step();
    clear_permille = 0;
    while (!(m_running && m_word == WORDS - 1)) step();
    clear_permille = 1000;
    step();
    step();
    clear_permille = 0;
    wait_sweep();
    start_pct = 40;
    clear_permille = saved;
  endtask

  initial begin
    #1 rst_n = 1'b0;
    new_pool();

    // power-up
    reset_block();
    scan();

    // random lookups, training and sweeps
    traffic(CYCLES / 2);

    // every lookup meets the write of its cycle where there is one
    collide_pct = 100;
    start_pct   = 100;
    traffic(2000);
    collide_pct = 25;
    start_pct   = 40;

    // training words whose unmasked entries are not the table's
    garbage_pct = 50;
    traffic(2000);
    garbage_pct = 0;

    // ENABLE low a large part of the time
    enable_off_pct = 20;
    enable_on_pct = 20;
    traffic(1000);
    enable_off_pct = 0;
    enable_on_pct  = 100;
    step();
    enable_off_pct = 1;
    enable_on_pct  = 10;

    repeat (3) sweep_requests();

    // reset in mid-traffic
    reset_block();
    scan();
    traffic(CYCLES / 2);

    // COVERAGE
    $display("lookups: %0d bypassed, %0d over other memory data, %0d over X", seen_bypass,
             seen_bypass_hidden, seen_bypass_x);
    $display("lookups: %0d valid, %0d valid with ENABLE low, %0d in sweep writes", seen_valid_hits,
             seen_disabled_valid, seen_sweep_lookups);
    $display("training reads: %0d compared, %0d met a write, %0d decided by the mask",
             seen_trn_reads, seen_trn_collide, seen_mask_decides);
    $display("lookups left out after a write off its mask: %0d", seen_garbage_skips);
    $display("sweeps: %0d, requests dropped %0d pending %0d running, %0d cycles waiting",
             seen_sweeps, seen_drop_pending, seen_drop_running, seen_sweep_wait);
    expect_bit("bypass seen", seen_bypass > 0, 1'b1);
    expect_bit("bypass over other memory data seen", seen_bypass_hidden > 0, 1'b1);
    expect_bit("valid lookup seen", seen_valid_hits > 0, 1'b1);
    expect_bit("valid entry with ENABLE low seen", seen_disabled_valid > 0, 1'b1);
    expect_bit("lookup in sweep seen", seen_sweep_lookups > 0, 1'b1);
    expect_bit("training read meeting a write seen", seen_trn_collide > 0, 1'b1);
    expect_bit("training read decided by the mask seen", seen_mask_decides > 0, 1'b1);
    expect_bit("request dropped while pending seen", seen_drop_pending > 0, 1'b1);
    expect_bit("request dropped while running seen", seen_drop_running > 0, 1'b1);
    expect_bit("sweep waiting for training seen", seen_sweep_wait > 0, 1'b1);
    expect_bit("more sweeps than resets", seen_sweeps > 5, 1'b1);
    expect_bit("no X on lookup outputs", seen_x_outputs == 0, 1'b1);
`ifdef PN_ASAP7
    expect_bit("macro X hidden by the bypass", seen_bypass_x > 0, 1'b1);
`endif

    if (errors == 0) begin
      $display("TEST PASSED: %0d checks, %0d bypassed lookups over X, %0d sweeps", checks,
               seen_bypass_x, seen_sweeps);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
