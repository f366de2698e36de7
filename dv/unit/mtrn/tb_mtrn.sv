module tb_mtrn;

  parameter integer SLOTS = 4;
  parameter integer SSIT_W = 12;
  parameter integer SSID_W = 7;
  parameter integer SQ_W = 6;
  parameter integer VQ_W = 2;
  parameter integer CYCLES = 40000;

  /* verilator lint_off UNUSEDPARAM */
  `include "pn_mdp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = 1 << SSIT_W;
  localparam integer INTAKE_WARM = 40;
  localparam integer INTAKE_WINDOW = 400;

  typedef logic [PC_W-1:0] pc_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic pn_mvio_valid = 1'b0;
  pc_t pn_mvio_load_pc = '0;
  pc_t pn_mvio_store_pc = '0;
  logic pn_mcsr_enable = 1'b1;
  logic pn_mtab_sweep_busy = 1'b1;
  word_t pn_mtab_rd_data;

  wire pn_mvio_ready;
  wire pn_mtrn_rd_en;
  wire [WORD_AW-1:0] pn_mtrn_rd_word;
  wire pn_mtrn_wr_en;
  wire [WORD_AW-1:0] pn_mtrn_wr_word;
  wire [WORD_W-1:0] pn_mtrn_wr_data;
  wire [WORD_W-1:0] pn_mtrn_wr_mask;
  wire pn_mtrn_idle;
  wire [VQ_W:0] pn_mtrn_level;

  pn_mtrn #(
      .SLOTS (SLOTS),
      .SSIT_W(SSIT_W),
      .SSID_W(SSID_W),
      .SQ_W  (SQ_W),
      .VQ_W  (VQ_W)
  ) u_mtrn (
      .clk               (clk),
      .rst_n             (rst_n),
      .pn_mvio_valid     (pn_mvio_valid),
      .pn_mvio_ready     (pn_mvio_ready),
      .pn_mvio_load_pc   (pn_mvio_load_pc),
      .pn_mvio_store_pc  (pn_mvio_store_pc),
      .pn_mcsr_enable    (pn_mcsr_enable),
      .pn_mtab_sweep_busy(pn_mtab_sweep_busy),
      .pn_mtrn_rd_en     (pn_mtrn_rd_en),
      .pn_mtrn_rd_word   (pn_mtrn_rd_word),
      .pn_mtab_rd_data   (pn_mtab_rd_data),
      .pn_mtrn_wr_en     (pn_mtrn_wr_en),
      .pn_mtrn_wr_word   (pn_mtrn_wr_word),
      .pn_mtrn_wr_data   (pn_mtrn_wr_data),
      .pn_mtrn_wr_mask   (pn_mtrn_wr_mask),
      .pn_mtrn_idle      (pn_mtrn_idle),
      .pn_mtrn_level     (pn_mtrn_level)
  );

  always #5 clk = ~clk;

  // RESULTS
  int errors = 0;
  int checks = 0;
  int cycle = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // HASHES
  // The XOR of the width-bit fields of the PC, the last one zero-extended.
  function automatic int fold(pc_t pc, int width);
    int result = 0;
    for (int start = 0; start < PC_W; start += width) begin
      result ^= int'((64'(pc) >> start) & ((64'd1 << width) - 1));
    end
    return result;
  endfunction

  function automatic int table_index(pc_t pc);
    return fold(pc, SSIT_W);
  endfunction

  function automatic int fresh_ssid(pc_t pc);
    return fold(pc, SSID_W);
  endfunction

  function automatic pc_t pc_at(int index);
    pc_t pc = pc_t'({$urandom, $urandom});
    pc[SSIT_W-1:0] = pc[SSIT_W-1:0] ^ SSIT_W'(table_index(pc) ^ index);
    return pc;
  endfunction

  // TABLE
  // Words as the memory holds them. A read answers one cycle later, and with
  // X when its word is written in the read cycle.
  word_t memory[WORDS];
  logic sweep_pending = 1'b1;
  logic sweep_running = 1'b0;
  int sweep_word = 0;
  int sweeps = 0;

  initial begin
    for (int w = 0; w < WORDS; w++) memory[w] = 'x;
    pn_mtab_rd_data = 'x;
  end

  // MODEL
  // The training rules on a table of entries, applied whole at the start of
  // each violation. The writes it implies are kept by cycle.
  typedef struct {
    pc_t load;
    pc_t store;
  } violation_t;

  typedef struct {
    int word;
    word_t data;
    word_t mask;
  } write_t;

  violation_t queue_model[$];
  bit ready_model = 1'b0;
  int last_start = -100;
  entry_t entry_model[ENTRIES];
  write_t write_due[int];

  // covered cases
  int trained = 0;
  int seen_new = 0;
  int seen_copy_load = 0;
  int seen_copy_store = 0;
  int seen_load_larger = 0;
  int seen_store_larger = 0;
  int seen_same_set = 0;
  int seen_index_new = 0;
  int seen_index_set = 0;
  int seen_word_both = 0;
  int seen_two_writes = 0;
  int seen_load_hit[3];  // the load's word written in s, s + 1, s + 2
  int seen_store_hit[2];  // the store's word written in s + 1, s + 2
  int seen_back_to_back = 0;
  int seen_full = 0;
  int seen_held = 0;
  int seen_dropped = 0;
  int seen_reset_busy = 0;

  function automatic word_t word_of(int word);
    word_t data;
    for (int lane = 0; lane < LANES; lane++) begin
      data[lane*ENTRY_W+:ENTRY_W] = entry_model[word*LANES+lane];
    end
    return data;
  endfunction

  function automatic word_t lane_mask(int index);
    word_t mask = '0;
    mask[(index%LANES)*ENTRY_W+:ENTRY_W] = '1;
    return mask;
  endfunction

  function automatic void train(violation_t v, int start);
    int load = table_index(v.load);
    int store = table_index(v.store);
    entry_t fresh = {1'b1, SSID_W'(fresh_ssid(v.load))};
    entry_t load_entry = entry_model[load];
    entry_t store_entry = entry_model[store];
    bit load_set = load_entry[ENTRY_W-1];
    bit store_set = store_entry[ENTRY_W-1];
    int load_id = int'(load_entry[SSID_W-1:0]);
    int store_id = int'(store_entry[SSID_W-1:0]);
    bit load_change = 1'b0;
    bit store_change = 1'b0;
    int first;
    write_t w;

    trained++;
    // forwarding cases, from the writes already due
    for (int d = 0; d < 3; d++) begin
      if (write_due.exists(start + d) && write_due[start+d].word == load / LANES)
        seen_load_hit[d]++;
    end
    for (int d = 1; d < 3; d++) begin
      if (write_due.exists(start + d) && write_due[start+d].word == store / LANES)
        seen_store_hit[d-1]++;
    end

    // merge rule
    if (load == store) begin
      if (!load_set) begin
        entry_model[load] = fresh;
        load_change = 1'b1;
        seen_index_new++;
      end else begin
        seen_index_set++;
      end
    end else if (!load_set && !store_set) begin
      entry_model[load] = fresh;
      entry_model[store] = fresh;
      load_change = 1'b1;
      store_change = 1'b1;
      seen_new++;
    end else if (load_set && !store_set) begin
      entry_model[store] = load_entry;
      store_change = 1'b1;
      seen_copy_load++;
    end else if (!load_set && store_set) begin
      entry_model[load] = store_entry;
      load_change = 1'b1;
      seen_copy_store++;
    end else if (load_id > store_id) begin
      entry_model[load] = store_entry;
      load_change = 1'b1;
      seen_load_larger++;
    end else if (store_id > load_id) begin
      entry_model[store] = load_entry;
      store_change = 1'b1;
      seen_store_larger++;
    end else begin
      seen_same_set++;
    end

    // writes
    if (!load_change && !store_change) return;
    first  = load_change ? load : store;
    w.word = first / LANES;
    w.data = word_of(w.word);
    w.mask = lane_mask(first);
    if (load_change && store_change && store / LANES == w.word) begin
      w.mask |= lane_mask(store);
      seen_word_both++;
    end
    write_due[start+3] = w;
    if (load_change && store_change && store / LANES != w.word) begin
      w.word = store / LANES;
      w.data = word_of(w.word);
      w.mask = lane_mask(store);
      write_due[start+4] = w;
      seen_two_writes++;
    end
  endfunction

  // STIMULUS KNOBS
  pc_t pool[$];
  int valid_pct = 50;
  int enable_flip_pct = 0;
  int sweep_per_mille = 0;
  int reset_per_10k = 0;
  int reset_left = 0;
  bit reset_now = 1'b0;
  bit measuring = 1'b0;
  int accepted = 0;

  // A small set of PCs on a few words, with some indices shared by two PCs,
  // so that entries, words and SSIDs collide.
  function automatic void new_pool();
    int words[3];
    int indices[$];
    int n_words = 1 + $urandom_range(0, 2);
    int n_indices = 2 + $urandom_range(0, 10);
    for (int k = 0; k < n_words; k++) words[k] = $urandom_range(0, WORDS - 1);
    for (int k = 0; k < n_indices; k++) begin
      indices.push_back(words[$urandom_range(0, n_words-1)] * LANES + $urandom_range(0, LANES - 1));
    end
    pool.delete();
    for (int k = 0; k < n_indices + $urandom_range(0, 4); k++) begin
      pool.push_back(pc_at(indices[k%n_indices]));
    end
  endfunction

  function automatic pc_t pick();
    return pool[$urandom_range(0, pool.size()-1)];
  endfunction

  // CYCLE
  // Everything below runs at the edge that ends a cycle: the outputs of the
  // cycle are checked against the model, the table and the sweep step, and
  // the inputs of the next cycle are driven.
  task automatic step();
    bit in_reset = !rst_n;
    bit start;
    bit idle_expected;
    bit push;
    word_t rd_next;
    bit accept = pn_mvio_valid && pn_mvio_ready;

    // MODEL AND CHECKS
    checks++;
    if (in_reset) begin
      if (pn_mvio_ready !== 1'b0 || pn_mtrn_wr_en !== 1'b0 || pn_mtrn_level !== '0) begin
        fail("outputs not quiet in reset");
      end
      if (queue_model.size() != 0 || write_due.size() != 0) seen_reset_busy++;
      queue_model.delete();
      write_due.delete();
      ready_model = 1'b0;
      last_start  = -100;
    end else begin
      if (pn_mvio_ready !== ready_model)
        fail($sformatf("ready %b, model %b", pn_mvio_ready, ready_model));
      if (pn_mtrn_level !== (VQ_W + 1)'(queue_model.size())) begin
        fail($sformatf("level %0d, model %0d", pn_mtrn_level, queue_model.size()));
      end
      if (queue_model.size() == VQ) seen_full++;
      if (pn_mtab_sweep_busy && queue_model.size() != 0) seen_held++;

      start = queue_model.size() != 0 && cycle - last_start >= 2 && !pn_mtab_sweep_busy;
      idle_expected = !start && cycle - last_start > 4;
      if (pn_mtrn_idle !== idle_expected) begin
        fail($sformatf("idle %b, model %b", pn_mtrn_idle, idle_expected));
      end

      if (write_due.exists(cycle)) begin
        write_t w = write_due[cycle];
        if (pn_mtrn_wr_en !== 1'b1) begin
          fail($sformatf("no write, model writes word %0d", w.word));
        end else if (pn_mtrn_wr_word !== WORD_AW'(w.word) || pn_mtrn_wr_mask !== w.mask ||
                     pn_mtrn_wr_data !== w.data) begin
          fail($sformatf(
               "write word %0d mask %h data %h, model word %0d mask %h data %h",
               pn_mtrn_wr_word,
               pn_mtrn_wr_mask,
               pn_mtrn_wr_data,
               w.word,
               w.mask,
               w.data
               ));
        end
      end else if (pn_mtrn_wr_en !== 1'b0) begin
        fail($sformatf("write to word %0d, model none", pn_mtrn_wr_word));
      end

      if (start) begin
        if (cycle - last_start == 2) seen_back_to_back++;
        train(queue_model.pop_front(), cycle);
        last_start = cycle;
      end
      write_due.delete(cycle);
      push = pn_mvio_valid && ready_model && pn_mcsr_enable;
      if (pn_mvio_valid && ready_model && !pn_mcsr_enable) seen_dropped++;
      if (push) queue_model.push_back('{pn_mvio_load_pc, pn_mvio_store_pc});
      ready_model = queue_model.size() < VQ;
      if (measuring && accept && pn_mcsr_enable) accepted++;
    end

    // TABLE
    rd_next = 'x;
    if (pn_mtrn_rd_en === 1'b1) begin
      if ((pn_mtrn_wr_en === 1'b1 && pn_mtrn_wr_word === pn_mtrn_rd_word) ||
          (sweep_running && WORD_AW'(sweep_word) === pn_mtrn_rd_word)) begin
        rd_next = 'x;
      end else begin
        rd_next = memory[pn_mtrn_rd_word];
      end
    end
    if (pn_mtrn_wr_en === 1'b1) begin
      memory[pn_mtrn_wr_word] = (memory[pn_mtrn_wr_word] & ~pn_mtrn_wr_mask) |
          (pn_mtrn_wr_data & pn_mtrn_wr_mask);
    end
    if (sweep_running) memory[sweep_word] = '0;
    pn_mtab_rd_data <= rd_next;

    // SWEEP
    // A request makes the sweep pending, which holds training, and the sweep
    // runs once training is idle.
    if (in_reset) begin
      sweep_pending = 1'b1;
      sweep_running = 1'b0;
    end else begin
      if (sweep_running) begin
        sweep_word++;
        if (sweep_word == WORDS) sweep_running = 1'b0;
      end else if (sweep_pending && pn_mtrn_idle) begin
        sweep_pending = 1'b0;
        sweep_running = 1'b1;
        sweep_word = 0;
        sweeps++;
        for (int e = 0; e < ENTRIES; e++) entry_model[e] = '0;
      end
      if (!sweep_pending && !sweep_running && $urandom_range(0, 999) < sweep_per_mille) begin
        sweep_pending = 1'b1;
      end
    end
    pn_mtab_sweep_busy <= sweep_pending || sweep_running;

    // VIOLATIONS AND ENABLE
    if (!pn_mvio_valid || accept) begin
      if ($urandom_range(0, 99) < valid_pct) begin
        pn_mvio_valid <= 1'b1;
        pn_mvio_load_pc <= pick();
        pn_mvio_store_pc <= pick();
      end else begin
        pn_mvio_valid <= 1'b0;
      end
    end
    if ($urandom_range(0, 99) < enable_flip_pct) pn_mcsr_enable <= !pn_mcsr_enable;

    cycle++;

    // RESET
    // Assertion is asynchronous, release at an edge as from the synchronizer.
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n <= 1'b1;
    end else if (reset_now || $urandom_range(0, 9999) < reset_per_10k) begin
      reset_now  = 1'b0;
      reset_left = $urandom_range(1, 4);
      #3 rst_n = 1'b0;
    end
  endtask

  always @(posedge clk) step();

  // PHASES
  task automatic run(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    valid_pct = 0;
    enable_flip_pct = 0;
    sweep_per_mille = 0;
    reset_per_10k = 0;
    while (reset_left > 0 || pn_mvio_valid || pn_mtrn_level != '0 || !pn_mtrn_idle ||
           pn_mtab_sweep_busy) begin
      @(posedge clk);
    end
    run(2);
  endtask

  initial begin
    int phase_cycles;

    for (int e = 0; e < ENTRIES; e++) entry_model[e] = '0;
    for (int d = 0; d < 3; d++) seen_load_hit[d] = 0;
    for (int d = 0; d < 2; d++) seen_store_hit[d] = 0;
    new_pool();
    valid_pct  = 0;
    reset_left = 3;
    #1 rst_n = 1'b0;

    // reset and the sweep after it
    drain();

    // intake, with valid held high
    valid_pct = 100;
    pn_mcsr_enable <= 1'b1;
    run(INTAKE_WARM);
    accepted  = 0;
    measuring = 1'b1;
    run(INTAKE_WINDOW);
    measuring = 1'b0;
    $display("intake: %0d violations accepted in %0d cycles", accepted, INTAKE_WINDOW);
    if (accepted < INTAKE_WINDOW / 2 - 1 || accepted > INTAKE_WINDOW / 2 + 1) begin
      fail($sformatf("intake %0d in %0d cycles, one every two expected", accepted, INTAKE_WINDOW));
    end

    // reset with the queue full and a violation in training
    reset_now = 1'b1;
    run(8);

    // random phases
    while (cycle < CYCLES) begin
      new_pool();
      case ($urandom_range(
          0, 3
      ))
        0: valid_pct = 100;
        1: valid_pct = 70;
        2: valid_pct = 40;
        default: valid_pct = 10;
      endcase
      enable_flip_pct = $urandom_range(0, 3) == 0 ? 5 : 0;
      if (enable_flip_pct == 0) pn_mcsr_enable <= 1'b1;
      sweep_per_mille = $urandom_range(0, 1) == 0 ? 0 : (WORDS > 16 ? 1 : 8);
      reset_per_10k = $urandom_range(0, 3) == 0 ? 10 : 0;
      phase_cycles = $urandom_range(200, 1000);
      run(phase_cycles);
    end

    // table left in the memory
    pn_mcsr_enable <= 1'b1;
    drain();
    for (int w = 0; w < WORDS; w++) begin
      if (memory[w] !== word_of(w))
        fail($sformatf("word %0d %h, model %h", w, memory[w], word_of(w)));
    end

    $display("cases: new %0d, copy from load %0d, copy from store %0d", seen_new, seen_copy_load,
             seen_copy_store);
    $display("cases: load larger %0d, store larger %0d", seen_load_larger, seen_store_larger);
    $display(
        "cases: same set %0d, same index new %0d, same index set %0d, one word %0d, two words %0d",
        seen_same_set, seen_index_new, seen_index_set, seen_word_both, seen_two_writes);
    $display(
        "forwarded: load word in s %0d, s + 1 %0d, s + 2 %0d, store word in s + 1 %0d, s + 2 %0d",
        seen_load_hit[0], seen_load_hit[1], seen_load_hit[2], seen_store_hit[0], seen_store_hit[1]);
    $display("back to back %0d, queue full %0d, held by sweep %0d, dropped %0d", seen_back_to_back,
             seen_full, seen_held, seen_dropped);
    $display("sweeps %0d, reset cycles in traffic %0d", sweeps, seen_reset_busy);

    // Every case must have been exercised, so a quiet run cannot pass.
    if (seen_new == 0 || seen_copy_load == 0 || seen_copy_store == 0 || seen_load_larger == 0 ||
        seen_store_larger == 0 || seen_same_set == 0 || seen_index_new == 0 ||
        seen_index_set == 0 || seen_word_both == 0 || seen_two_writes == 0) begin
      fail("a merge case was not exercised");
    end
    if (seen_load_hit[0] == 0 || seen_load_hit[1] == 0 || seen_load_hit[2] == 0 ||
        seen_store_hit[0] == 0 || seen_store_hit[1] == 0) begin
      fail("a forwarding case was not exercised");
    end
    if (seen_back_to_back == 0 || seen_full == 0 || seen_held == 0 || seen_dropped == 0 ||
        seen_reset_busy == 0 || sweeps < 2) begin
      fail("a queue, sweep or reset case was not exercised");
    end

    if (errors == 0) begin
      $display("TEST PASSED: %0d cycles checked, %0d violations trained", checks, trained);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
