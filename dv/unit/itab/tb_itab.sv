module tb_itab;

  import itab_pkg::*;

  parameter integer T0_W = 9;
  parameter integer NT = 4;
  parameter integer TAB_W = 8;
  parameter integer RING_W = 5;
  parameter integer UQ_W = 3;
  parameter integer CYCLES = 20000;

  localparam integer TGT_W = 38;
  localparam integer ITAG_W = 10;
  localparam integer CTR_W = 2;
  localparam integer CHUNK_W = 8;
  localparam integer LVL_W = 3;
  localparam integer T0E_W = 1 + CTR_W + TGT_W;
  localparam integer TABE_W = 1 + ITAG_W + CTR_W + TGT_W;
  localparam integer T0_N = 1 << T0_W;
  localparam integer TAB_N = 1 << TAB_W;
  localparam integer LEVELS = NT + 1;
  localparam integer WIDEST = (T0_W > TAB_W) ? T0_W : TAB_W;
  localparam integer SWEEP_N = 1 << ((WIDEST < 7) ? WIDEST : 7);
  localparam integer MEM_AW = 7;  // memories of at most 128 entries

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic pn_icsr_enable = 1'b1;
  logic pn_ireq_fire_p0 = 1'b0;
  logic [T0_W-1:0] pn_ireq_t0_index_p0 = '0;
  logic [NT*TAB_W-1:0] pn_ireq_index_p0 = '0;
  logic [NT*ITAG_W-1:0] pn_ireq_tag_p0 = '0;
  logic pn_iupd_t0_we = 1'b0;
  logic [T0_W-1:0] pn_iupd_t0_index = '0;
  logic [T0E_W-1:0] pn_iupd_t0_wdata = '0;
  logic [NT*TAB_W-1:0] pn_iupd_index = '0;
  logic [NT-1:0] pn_iupd_we = '0;
  logic [NT*TABE_W-1:0] pn_iupd_wdata = '0;
  logic [NT-1:0] pn_iupd_u_we = '0;
  logic [NT-1:0] pn_iupd_u_wdata = '0;
  wire [NT-1:0] pn_itab_u;
  wire pn_itab_sweep;
  wire pn_itab_hit_p1;
  wire [TGT_W-1:0] pn_itab_target_p1;
  wire pn_itab_strong_p1;
  wire [CHUNK_W-1:0] pn_itab_chunk_p1;
  wire [LVL_W-1:0] pn_itab_prov_p1;
  wire [LVL_W-1:0] pn_itab_alt_p1;
  wire [TGT_W-1:0] pn_itab_prov_target_p1;
  wire [CTR_W-1:0] pn_itab_prov_ctr_p1;
  wire [TGT_W-1:0] pn_itab_alt_target_p1;

  pn_itab #(
      .T0_W  (T0_W),
      .NT    (NT),
      .TAB_W (TAB_W),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pn_icsr_enable        (pn_icsr_enable),
      .pn_ireq_fire_p0       (pn_ireq_fire_p0),
      .pn_ireq_t0_index_p0   (pn_ireq_t0_index_p0),
      .pn_ireq_index_p0      (pn_ireq_index_p0),
      .pn_ireq_tag_p0        (pn_ireq_tag_p0),
      .pn_iupd_t0_we         (pn_iupd_t0_we),
      .pn_iupd_t0_index      (pn_iupd_t0_index),
      .pn_iupd_t0_wdata      (pn_iupd_t0_wdata),
      .pn_iupd_index         (pn_iupd_index),
      .pn_iupd_we            (pn_iupd_we),
      .pn_iupd_wdata         (pn_iupd_wdata),
      .pn_iupd_u_we          (pn_iupd_u_we),
      .pn_iupd_u_wdata       (pn_iupd_u_wdata),
      .pn_itab_u             (pn_itab_u),
      .pn_itab_sweep         (pn_itab_sweep),
      .pn_itab_hit_p1        (pn_itab_hit_p1),
      .pn_itab_target_p1     (pn_itab_target_p1),
      .pn_itab_strong_p1     (pn_itab_strong_p1),
      .pn_itab_chunk_p1      (pn_itab_chunk_p1),
      .pn_itab_prov_p1       (pn_itab_prov_p1),
      .pn_itab_alt_p1        (pn_itab_alt_p1),
      .pn_itab_prov_target_p1(pn_itab_prov_target_p1),
      .pn_itab_prov_ctr_p1   (pn_itab_prov_ctr_p1),
      .pn_itab_alt_target_p1 (pn_itab_alt_target_p1)
  );

  always #5 clk = ~clk;

  // BYPASS WATCH
  // A P1 read that takes the kept write while the memory returned something
  // else (X from the macro model, the old word from the behavioral RAM).
  logic [LEVELS-1:0] bypass_watch;
  logic [LEVELS-1:0] bypass_x_watch;

  for (genvar lv = 0; lv < LEVELS; lv++) begin : g_watch
    localparam integer ENT_W = (lv == 0) ? T0E_W : TABE_W;
    localparam integer IDX_W = (lv == 0) ? T0_W : TAB_W;
    localparam integer AW = (IDX_W < MEM_AW) ? IDX_W : MEM_AW;
    wire [IDX_W-1:0] index = u_dut.g_level[lv].pn_itab_index_p1;
    wire bypass = u_dut.g_level[lv].pn_itab_byp_p1;
    wire [ENT_W-1:0] kept = u_dut.g_level[lv].pn_itab_byp_data_q;
    wire [ENT_W-1:0] raw = u_dut.g_level[lv].pn_itab_bank_data_p1[(index>>AW)*ENT_W+:ENT_W];
    assign bypass_watch[lv]   = bypass && (raw !== kept);
    assign bypass_x_watch[lv] = bypass && $isunknown(raw);
  end

  // MODEL AND CHECKS
  itab_model model;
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

  task automatic expect_int(input string what, input int seen, input int expected);
    checks++;
    if (seen != expected) fail($sformatf("%s seen %0d expected %0d", what, seen, expected));
  endtask

  // KNOBS
  int fire_pct = 80;
  int write_pct = 30;
  int u_pct = 30;
  int valid_pct = 85;
  int collide_pct = 20;
  int enable_off_pct = 10;
  int pool_size = 3;
  int tag_pool_size = 2;
  bit hold = 1'b0;  // no lookups and no writes
  int scan_index = -1;

  // POOLS
  int t0_pool[];
  int tab_pool[][];
  bit [ITAG_W-1:0] tag_pool[][];

  function automatic void new_pools();
    t0_pool = new[pool_size];
    foreach (t0_pool[i]) t0_pool[i] = $urandom_range(T0_N - 1);
    tab_pool = new[NT];
    tag_pool = new[NT];
    foreach (tab_pool[k]) begin
      tab_pool[k] = new[pool_size];
      tag_pool[k] = new[tag_pool_size];
      for (int i = 0; i < pool_size; i++) tab_pool[k][i] = $urandom_range(TAB_N - 1);
      for (int i = 0; i < tag_pool_size; i++) tag_pool[k][i] = ITAG_W'($urandom);
    end
  endfunction

  function automatic bit [TGT_W-1:0] random_target();
    return {6'($urandom), 32'($urandom)};
  endfunction

  function automatic itab_entry_t random_entry(input int k);
    itab_entry_t entry;
    entry.valid = ($urandom_range(99) < valid_pct);
    entry.tag = (k > 0) ? tag_pool[k-1][$urandom_range(tag_pool_size-1)] : '0;
    entry.ctr = 2'($urandom);
    entry.target = random_target();
    return entry;
  endfunction

  function automatic int banks(input int level);
    int width = (level == 0) ? T0_W : TAB_W;
    return (width > MEM_AW) ? 1 << (width - MEM_AW) : 1;
  endfunction

  // CYCLE STATE
  bit fire;
  int read_t0;
  int read_tab[NT];
  bit [ITAG_W-1:0] read_tag[NT];
  bit t0_we;
  int t0_windex;
  itab_entry_t t0_wentry;
  bit tab_we[NT];
  int tab_windex[NT];
  itab_entry_t tab_wentry[NT];
  bit u_we[NT];
  bit u_wvalue[NT];

  bit read_pending = 1'b0;
  itab_entry_t pending_read[];
  bit [ITAG_W-1:0] pending_tags[];
  int pending_t0;
  int pending_tab[NT];

  // COVERAGE
  int seen_prov[LEVELS+1];
  int seen_alt[LEVELS+1];
  int seen_use_alt = 0;
  int seen_use_alt_t0 = 0;
  int seen_weak_alone = 0;  // tagged provider at ctr 0 without an alternate
  int seen_strong = 0;
  int seen_disabled_prov = 0;
  int seen_bypass[LEVELS];
  int seen_bypass_hidden[LEVELS];
  int seen_bypass_x[LEVELS];
  int seen_bank[LEVELS][];
  int seen_late_writes = 0;
  int bypass_hidden_total = 0;
  int bypass_x_total = 0;

  // DRIVE
  task automatic drive();
    bit collide;

    fire = !hold && ($urandom_range(99) < fire_pct);
    collide = ($urandom_range(99) < collide_pct);
    if (scan_index >= 0) fire = 1'b1;

    read_t0 = (scan_index >= 0) ? scan_index % T0_N : t0_pool[$urandom_range(pool_size-1)];
    for (int k = 0; k < NT; k++) begin
      read_tab[k] = (scan_index >= 0) ? scan_index % TAB_N :
          tab_pool[k][$urandom_range(pool_size-1)];
      read_tag[k] = (scan_index >= 0) ? ITAG_W'($urandom) :
          tag_pool[k][$urandom_range(tag_pool_size-1)];
    end

    t0_we = !hold && (scan_index < 0) && ($urandom_range(99) < write_pct);
    t0_windex = collide ? read_t0 : t0_pool[$urandom_range(pool_size-1)];
    t0_wentry = random_entry(0);
    for (int k = 0; k < NT; k++) begin
      tab_we[k] = !hold && (scan_index < 0) && ($urandom_range(99) < write_pct);
      tab_windex[k] = (scan_index >= 0) ? scan_index % TAB_N :
          collide ? read_tab[k] : tab_pool[k][$urandom_range(pool_size-1)];
      tab_wentry[k] = random_entry(k + 1);
      u_we[k] = !hold && (scan_index < 0) && ($urandom_range(99) < u_pct);
      u_wvalue[k] = $urandom;
    end

    pn_icsr_enable = ($urandom_range(99) >= enable_off_pct);
    pn_ireq_fire_p0 = fire;
    pn_ireq_t0_index_p0 = T0_W'(read_t0);
    pn_iupd_t0_we = t0_we;
    pn_iupd_t0_index = T0_W'(t0_windex);
    pn_iupd_t0_wdata = {t0_wentry.valid, t0_wentry.ctr, t0_wentry.target};
    for (int k = 0; k < NT; k++) begin
      pn_ireq_index_p0[k*TAB_W+:TAB_W] = TAB_W'(read_tab[k]);
      pn_ireq_tag_p0[k*ITAG_W+:ITAG_W] = read_tag[k];
      pn_iupd_we[k] = tab_we[k];
      pn_iupd_index[k*TAB_W+:TAB_W] = TAB_W'(tab_windex[k]);
      pn_iupd_wdata[k*TABE_W+:TABE_W] = {
        tab_wentry[k].valid, tab_wentry[k].tag, tab_wentry[k].ctr, tab_wentry[k].target
      };
      pn_iupd_u_we[k] = u_we[k];
      pn_iupd_u_wdata[k] = u_wvalue[k];
    end
  endtask

  // CHECK
  task automatic check_cycle();
    itab_answer_t answer;

    // u bits as left by the writes of earlier cycles
    for (int k = 0; k < NT; k++) begin
      expect_bit($sformatf("u of T%0d at %0d", k + 1, tab_windex[k]), pn_itab_u[k],
                 model.u[k][tab_windex[k]]);
    end

    if (!read_pending) return;
    answer = model.lookup(pending_read, pending_tags, pn_icsr_enable);
    expect_bit("hit", pn_itab_hit_p1, answer.hit);
    expect_vec("target", pn_itab_target_p1, answer.target);
    expect_bit("strong", pn_itab_strong_p1, answer.strong_answer);
    expect_vec("chunk", pn_itab_chunk_p1, answer.chunk);
    expect_int("provider", pn_itab_prov_p1, answer.prov);
    expect_int("alternate", pn_itab_alt_p1, answer.alt);
    if (answer.prov != 0) begin
      expect_vec("provider target", pn_itab_prov_target_p1, answer.prov_target);
      expect_vec("provider ctr", pn_itab_prov_ctr_p1, answer.prov_ctr);
    end
    if (answer.alt != 0) expect_vec("alternate target", pn_itab_alt_target_p1, answer.alt_target);

    seen_prov[answer.prov]++;
    seen_alt[answer.alt]++;
    if (answer.used != answer.prov) begin
      seen_use_alt++;
      if (answer.used == 1) seen_use_alt_t0++;
    end
    if (answer.prov > 1 && answer.prov_ctr == 0 && answer.alt == 0) seen_weak_alone++;
    if (answer.strong_answer) seen_strong++;
    if (!pn_icsr_enable && answer.prov != 0) seen_disabled_prov++;
    seen_bank[0][pending_t0>>MEM_AW]++;
    for (int k = 0; k < NT; k++) seen_bank[k+1][pending_tab[k]>>MEM_AW]++;
    for (int lv = 0; lv < LEVELS; lv++) begin
      if (bypass_watch[lv]) seen_bypass_hidden[lv]++;
      if (bypass_x_watch[lv]) seen_bypass_x[lv]++;
    end
  endtask

  // MODEL UPDATE
  // Writes of this cycle reach the tables at its end, before the read of
  // this cycle's lookup.
  task automatic update_model();
    if (pn_itab_sweep) begin
      t0_we  = 1'b0;
      tab_we = '{default: 0};
      u_we   = '{default: 0};
    end
    if (t0_we) begin
      if (fire && t0_windex == read_t0) seen_bypass[0]++;
      model.t0[t0_windex] = t0_wentry;
    end
    for (int k = 0; k < NT; k++) begin
      if (tab_we[k]) begin
        if (fire && tab_windex[k] == read_tab[k]) seen_bypass[k+1]++;
        model.tab[k][tab_windex[k]] = tab_wentry[k];
      end
      if (u_we[k]) model.u[k][tab_windex[k]] = u_wvalue[k];
    end

    read_pending = fire;
    if (fire) begin
      pending_read[0] = model.t0[read_t0];
      for (int k = 0; k < NT; k++) begin
        pending_read[k+1] = model.tab[k][read_tab[k]];
        pending_tags[k] = read_tag[k];
        pending_tab[k] = read_tab[k];
      end
      pending_t0 = read_t0;
    end
  endtask

  task automatic cycle_body();
    drive();
    #1;
    check_cycle();
    update_model();
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    cycle_body();
  endtask

  // RESET AND SWEEP
  // Reset falls between edges and rises at a falling edge. The sweep must
  // last exactly its length, and the first cycle after it takes a lookup
  // and writes.
  task automatic reset_and_sweep();
    int sweep_cycles = 0;

    @(negedge clk);
    #2;
    rst_n = 1'b0;
    hold  = 1'b1;
    drive();
    #1;
    expect_bit("sweep in reset", pn_itab_sweep, 1'b1);
    expect_bit("no hit in reset", pn_itab_hit_p1, 1'b0);
    expect_int("no provider in reset", pn_itab_prov_p1, 0);
    repeat (3) begin
      @(negedge clk);
      cycle++;
      expect_bit("sweep held in reset", pn_itab_sweep, 1'b1);
    end

    model.clear();
    read_pending = 1'b0;
    @(negedge clk);
    cycle++;
    rst_n = 1'b1;
    #1;
    while (pn_itab_sweep === 1'b1 && sweep_cycles <= SWEEP_N) begin
      sweep_cycles++;
      if (sweep_cycles == SWEEP_N) late_writes();
      else cycle_body();
      @(negedge clk);
      cycle++;
      #1;
    end
    expect_int("sweep cycles", sweep_cycles, SWEEP_N);
    expect_bit("sweep ends", pn_itab_sweep, 1'b0);

    // The first cycle after the sweep answers the lookup of the last sweep
    // cycle and looks up the same entries, and the next one also writes.
    hold = 1'b0;
    fire_pct = 100;
    write_pct = 0;
    u_pct = 0;
    cycle_body();
    $asserton(0, u_dut.u_pn_itab_chk.a_no_lookup_in_sweep);
    $asserton(0, u_dut.u_pn_itab_chk.a_no_write_in_sweep);
    pool_size = 3;
    new_pools();
    write_pct = 100;
    step();
    fire_pct = 80;
    write_pct = 30;
    u_pct = 30;
  endtask

  // A lookup and writes of the same entries in the last sweep cycle, which
  // the protocol rules out. The sweep owns the write port, so the writes are
  // dropped and must not reach the answer through the bypass. Entries on the
  // last row are avoided, because the sweep writes that row as they are read.
  // The checker holds the two rules off until the cycle has been sampled.
  task automatic late_writes();
    $assertoff(0, u_dut.u_pn_itab_chk.a_no_lookup_in_sweep);
    $assertoff(0, u_dut.u_pn_itab_chk.a_no_write_in_sweep);
    pool_size = 1;
    new_pools();
    t0_pool[0] = t0_pool[0] & ~1;
    for (int k = 0; k < NT; k++) tab_pool[k][0] = tab_pool[k][0] & ~1;
    hold = 1'b0;
    fire_pct = 100;
    write_pct = 100;
    u_pct = 100;
    valid_pct = 100;
    collide_pct = 100;
    cycle_body();
    seen_late_writes++;
    valid_pct   = 85;
    collide_pct = 20;
  endtask

  // Every entry must read invalid, and every u bit zero.
  task automatic scan();
    int span = (T0_N > TAB_N) ? T0_N : TAB_N;
    for (int i = 0; i < span; i++) begin
      scan_index = i;
      step();
    end
    scan_index = -1;
    step();
  endtask

  task automatic traffic(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      if (i % 100 == 0) new_pools();
      step();
    end
  endtask

  // Writes to one entry in two successive cycles, the lookup in the second:
  // the later write must win over the earlier one that is already in the
  // memory.
  task automatic back_to_back();
    pool_size = 1;
    new_pools();
    collide_pct = 100;
    write_pct = 100;
    fire_pct = 0;
    step();
    fire_pct = 100;
    step();
    write_pct = 0;
    step();
    pool_size = 3;
    new_pools();
    write_pct = 30;
    fire_pct = 80;
    collide_pct = 20;
  endtask

  initial begin
    #1 rst_n = 1'b0;
    model = new(T0_N, NT, TAB_N);
    pending_read = new[LEVELS];
    pending_tags = new[NT];
    foreach (seen_bank[lv]) seen_bank[lv] = new[banks(lv)];
    new_pools();

    // power-up
    reset_and_sweep();
    scan();

    // random lookups and writes on small pools
    traffic(CYCLES / 2);

    // every lookup meets a write of its own entries
    collide_pct = 100;
    traffic(1000);
    collide_pct = 20;
    repeat (50) back_to_back();

    // answers with ENABLE low half the time
    enable_off_pct = 50;
    traffic(1000);
    enable_off_pct = 10;

    // one entry per table, so that every level hits together
    pool_size = 1;
    tag_pool_size = 1;
    traffic(1000);
    pool_size = 3;
    tag_pool_size = 2;

    // reset in mid-traffic, then the tables must read clear
    reset_and_sweep();
    scan();
    traffic(CYCLES / 2);

    // COVERAGE
    for (int c = 1; c <= LEVELS; c++) begin
      $display("provider code %0d: %0d lookups, alternate code %0d: %0d lookups", c, seen_prov[c],
               c, seen_alt[c]);
      expect_bit($sformatf("provider code %0d seen", c), seen_prov[c] > 0, 1'b1);
      if (c < LEVELS) expect_bit($sformatf("alternate code %0d seen", c), seen_alt[c] > 0, 1'b1);
    end
    for (int lv = 0; lv < LEVELS; lv++) begin
      bypass_hidden_total += seen_bypass_hidden[lv];
      bypass_x_total += seen_bypass_x[lv];
      $display("level %0d: %0d bypassed lookups, %0d with other memory data, %0d with X", lv,
               seen_bypass[lv], seen_bypass_hidden[lv], seen_bypass_x[lv]);
      expect_bit($sformatf("bypass of level %0d seen", lv), seen_bypass[lv] > 0, 1'b1);
      expect_bit($sformatf("bypass over other data at level %0d seen", lv),
                 seen_bypass_hidden[lv] > 0, 1'b1);
      for (int b = 0; b < banks(lv); b++) begin
        expect_bit($sformatf("read of level %0d bank %0d seen", lv, b), seen_bank[lv][b] > 0, 1'b1);
      end
    end
    $display("used alternate %0d (T0 %0d), weak provider alone %0d, strong %0d, disabled %0d",
             seen_use_alt, seen_use_alt_t0, seen_weak_alone, seen_strong, seen_disabled_prov);
    expect_bit("alternate used seen", seen_use_alt > 0, 1'b1);
    expect_bit("T0 alternate used seen", seen_use_alt_t0 > 0, 1'b1);
    expect_bit("weak provider alone seen", seen_weak_alone > 0, 1'b1);
    expect_bit("strong answer seen", seen_strong > 0, 1'b1);
    expect_bit("provider with ENABLE low seen", seen_disabled_prov > 0, 1'b1);
    expect_int("sweeps with late writes", seen_late_writes, 2);
`ifdef PN_ASAP7
    expect_bit("macro X hidden by the bypass", bypass_x_total > 0, 1'b1);
`endif

    if (errors == 0) begin
      $display("TEST PASSED: %0d checks, %0d bypassed lookups over other data, %0d over X", checks,
               bypass_hidden_total, bypass_x_total);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
