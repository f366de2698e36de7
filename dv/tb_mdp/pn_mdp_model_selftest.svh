class pn_mdp_model_selftest;
  pn_mdp_cfg     cfg;
  pn_mdp_sb      sb;
  pn_mdp_model   m;
  int            errors;
  longint        base;                  // sample of block cycle 0
  longint        now;                   // next sample

  // PLAN, BY SAMPLE
  pn_mdp_drive_t drive[longint];
  bit [3:0]      rsp_slots[longint];
  bit [3:0]      rsp_wait[longint];
  bit [3:0][6:0] rsp_tag[longint];
  pn_mdp_write_t wr[longint];
  bit [31:0]     rdata[longint];
  bit            rerr[longint];
  bit            vio_low[longint];
  longint        sweep_from[$];         // first write of each sweep
  bit            show = 1;              // print the model's flags as errors

  function new();
    cfg = new();
    sb = new();
    sb.quiet = 1;
    m = new(cfg, sb);
    now = 0;
  endfunction

  static function int run();
    pn_mdp_model_selftest st = new();
    st.body();
    st.negative();
    $display("model self-test: %0d errors, model checks %0d", st.errors, st.sb.checks);
    return st.errors;
  endfunction

  function void verify(bit ok, string what);
    if (ok) return;
    errors++;
    $error("model self-test: %s", what);
  endfunction

  function void verify_int(string what, longint seen, longint want);
    verify(seen == want, $sformatf("%s: seen %0h expected %0h", what, seen, want));
  endfunction

  // PLANNING, IN BLOCK CYCLES
  function longint at(longint c);
    return base + c;
  endfunction

  function void op(longint c, int slot, bit store, bit [37:0] pc, int tag = 0);
    pn_mdp_drive_t d = drive.exists(at(c)) ? drive[at(c)] : '0;
    d.req_valid = 1;
    d.slot_valid[slot] = 1;
    d.slot_store[slot] = store;
    d.slot_pc[slot] = pc;
    d.slot_tag[slot] = 7'(tag);
    drive[at(c)] = d;
  endfunction

  function void issue(longint c, int port, int tag);
    pn_mdp_drive_t d = drive.exists(at(c)) ? drive[at(c)] : '0;
    d.issue_valid[port] = 1;
    d.issue_tag[port] = 7'(tag);
    drive[at(c)] = d;
  endfunction

  function void squash(longint c, int f);
    pn_mdp_drive_t d = drive.exists(at(c)) ? drive[at(c)] : '0;
    d.squash_valid = 1;
    d.squash_tag = 7'(f);
    drive[at(c)] = d;
  endfunction

  function void flush(longint c);
    pn_mdp_drive_t d = drive.exists(at(c)) ? drive[at(c)] : '0;
    d.flush = 1;
    drive[at(c)] = d;
  endfunction

  function void vio(longint c, bit [37:0] load_pc, bit [37:0] store_pc);
    pn_mdp_drive_t d = drive.exists(at(c)) ? drive[at(c)] : '0;
    d.vio_valid = 1;
    d.vio_load_pc = load_pc;
    d.vio_store_pc = store_pc;
    drive[at(c)] = d;
  endfunction

  // Setup phase in c - 1, access phase from c until the completion given
  function void apb(longint c, bit write, bit [11:0] addr, bit [31:0] data, bit err, longint done = -1000);
    pn_mdp_drive_t d;
    if (done < c) done = c;
    for (longint k = c - 1; k <= done; k++) begin
      d = drive.exists(at(k)) ? drive[at(k)] : '0;
      d.psel = 1;
      d.penable = k >= c;
      d.pwrite = write;
      d.paddr = addr;
      d.pwdata = write ? data : 0;
      drive[at(k)] = d;
    end
    rdata[at(done)] = write ? 0 : data;
    rerr[at(done)] = err;
  endfunction

  function void read(longint c, bit [11:0] addr, bit [31:0] data, bit err = 0);
    apb(c, 0, addr, data, err);
  endfunction

  function void write(longint c, bit [11:0] addr, bit [31:0] data, bit err = 0);
    apb(c, 1, addr, data, err);
  endfunction

  function void answer(longint c, bit [3:0] slots, bit [3:0] waits, int t0 = 0, int t1 = 0, int t2 = 0, int t3 = 0);
    rsp_slots[at(c)] = slots;
    rsp_wait[at(c)] = waits;
    rsp_tag[at(c)] = {7'(t3), 7'(t2), 7'(t1), 7'(t0)};
  endfunction

  function void table_write(longint c, int word, bit [63:0] mask, bit [63:0] data);
    pn_mdp_write_t w;
    w.en = 1;
    w.word = 9'(word);
    w.mask = mask;
    w.data = data;
    wr[at(c)] = w;
  endfunction

  function void sweep(longint first);
    sweep_from.push_back(at(first));
  endfunction

  // RUNNING
  function pn_mdp_sample_t sample(bit in_reset);
    pn_mdp_sample_t s;
    longint c = now - base;
    bit up = !in_reset && c >= 0;
    s.cycle = now;
    s.in_reset = in_reset;
    s.in = drive.exists(now) ? drive[now] : '0;
    s.req_ready = up;
    s.vio_ready = up && !vio_low.exists(now);
    s.pready = up;
    s.rsp_valid = rsp_slots.exists(now);
    s.rsp_slot_valid = s.rsp_valid ? rsp_slots[now] : 0;
    s.rsp_wait = s.rsp_valid ? rsp_wait[now] : 0;
    s.rsp_tag = s.rsp_valid ? rsp_tag[now] : 0;
    s.prdata = rdata.exists(now) ? rdata[now] : 0;
    s.pslverr = rerr.exists(now) ? rerr[now] : 0;
    s.wr = '0;
    foreach (sweep_from[i]) begin
      if (now >= sweep_from[i] && now < sweep_from[i] + cfg.words()) begin
        s.wr.en = 1;
        s.wr.word = 9'(now - sweep_from[i]);
        s.wr.mask = 64'hFFFF_FFFF_FFFF_FFFF;
        s.wr.data = 0;
      end
    end
    if (wr.exists(now)) s.wr = wr[now];
    return s;
  endfunction

  function void step(bit in_reset);
    int prior = sb.errors;
    m.step(sample(in_reset));
    now++;
    if (sb.errors != prior) begin
      errors += sb.errors - prior;
      if (show) foreach (sb.quiet_log[i]) $error("model self-test, model disagrees: %s", sb.quiet_log[i]);
      sb.quiet_log.delete();
    end
  endfunction

  function void reset(int cycles = 2);
    for (int k = 0; k < cycles; k++) step(1);
    base = now + 3;
    sweep(0);
  endfunction

  function void run_to(longint c);
    while (now <= at(c)) step(0);
  endfunction

  // CASES
  // PCs below 0x80 index the entry of their own value and give it as the new
  // SSID, so a new set {1, pc} reads pc | 0x80.
  function void body();
    localparam bit [37:0] L1 = 38'h010;  // word 2 lane 0
    localparam bit [37:0] S1 = 38'h021;  // word 4 lane 1
    localparam bit [37:0] S2 = 38'h032;  // word 6 lane 2
    localparam bit [37:0] L3 = 38'h044;  // word 8 lane 4
    localparam bit [37:0] L4 = 38'h013;  // word 2 lane 3
    localparam bit [37:0] S4 = 38'h055;  // word 10 lane 5
    localparam bit [37:0] L5 = 38'h060;  // word 12 lane 0
    localparam bit [37:0] S5 = 38'h067;  // word 12 lane 7
    localparam bit [37:0] L6 = 38'h075;  // word 14 lane 5
    localparam bit [37:0] S6 = 38'h1074;  // folds onto index 0x075

    // Hashes
    verify_int("index of L1", m.index_of(L1), 12'h010);
    verify_int("index of S6", m.index_of(S6), 12'h075);
    verify_int("index of all ones", m.index_of('1), 12'hFFC);
    verify_int("index of bit 37", m.index_of(38'h20_0000_0000), 12'h002);
    verify_int("new SSID of 0x1074", m.new_ssid(S6), 7'h54);
    verify_int("new SSID of all ones", m.new_ssid('1), 7'h78);

    reset();

    // RESET SWEEP AND REGISTERS
    // STATUS in a wait state: setup in cycle -2, access in -1, done in 0
    apb(-1, 0, MDP_STATUS, 32'h1, 0, 0);
    read(2, MDP_CONFIG, 32'h000C2764);
    read(4, MDP_CTRL, 32'h1);
    read(6, MDP_CLEAR_LOG2, 32'h14);
    read(8, 12'h02C, 0, 1);
    write(10, 12'h001, 32'h0, 1);
    read(12, MDP_NSWEEP, 1);
    read(14, MDP_STATUS, 32'h101);
    read(16, MDP_NVIOL, 1);

    // Violation queued across the sweep, trained from cycle 512
    vio(10, L1, S1);
    table_write(515, 2, 64'hFF, 64'h90);
    table_write(516, 4, 64'hFF00, 64'h9000);

    // A group in the sweep has no set, and its store is tracked
    op(20, 0, 0, L1);
    op(20, 1, 1, S1, 0);
    answer(22, 4'b0011, 4'b0000);
    issue(25, 0, 0);
    run_to(30);
    verify(!m.tracked(0), "store 0 issued");
    verify_int("queue level during the sweep", m.vq_level(), 1);
    verify(m.sweep_busy(), "sweep after reset busy");
    run_to(512);
    verify_int("queue level once training starts", m.vq_level(), 0);
    verify(!m.sweep_busy(), "sweep after reset done");
    run_to(516);
    verify_int("L1 trained", m.ssit_entry(12'h010), 8'h90);
    verify_int("S1 trained", m.ssit_entry(12'h021), 8'h90);

    // GROUP OF FOUR OF ONE SET, IN-GROUP CHAIN
    op(520, 0, 1, S1, 1);
    op(520, 1, 0, L1);
    op(520, 2, 1, S1, 2);
    op(520, 3, 0, L1);
    answer(522, 4'b1111, 4'b1110, 0, 1, 1, 2);
    op(521, 0, 0, L1);
    answer(523, 4'b0001, 4'b0001, 2);

    // Issue in the D1 cycle is left out, issue in the answer cycle is named
    op(530, 0, 0, L1);
    issue(531, 1, 2);
    answer(532, 4'b0001, 4'b0001, 1);
    op(531, 0, 0, L1);
    issue(533, 0, 1);
    answer(533, 4'b0001, 4'b0001, 1);
    run_to(533);
    verify(!m.tracked(1) && !m.tracked(2), "stores 1 and 2 issued");

    // One tag on both issue ports
    op(540, 0, 1, S1, 3);
    answer(542, 4'b0001, 4'b0000);
    issue(545, 0, 3);
    issue(545, 1, 3);
    run_to(545);
    verify(!m.tracked(3), "store 3 issued on both ports");

    // Squash with F = tail + 1 kills the group in D1 and keeps store 4
    op(550, 0, 1, S1, 4);
    op(550, 1, 0, L1);
    answer(552, 4'b0011, 4'b0010, 0, 4);
    op(552, 0, 0, L1);
    squash(553, 5);
    op(553, 0, 0, L1);
    answer(555, 4'b0001, 4'b0001, 4);

    // Squash from store 4, with the first store of the group in D1 at 5
    op(559, 0, 1, S1, 5);
    squash(560, 4);
    op(561, 0, 0, L1);
    answer(563, 4'b0001, 4'b0000);
    op(562, 0, 1, S1, 4);
    op(562, 1, 0, L1);
    answer(564, 4'b0011, 4'b0010, 0, 4);
    run_to(560);
    verify(!m.tracked(4), "store 4 squashed");

    // Squash of the youngest of three stores
    op(565, 0, 1, S1, 5);
    op(565, 1, 1, S1, 6);
    answer(567, 4'b0011, 4'b0011, 4, 5);
    squash(568, 6);
    op(568, 0, 0, L1);
    answer(570, 4'b0001, 4'b0001, 5);
    run_to(568);
    verify(m.tracked(4) && m.tracked(5) && !m.tracked(6), "squash from store 6 keeps 4 and 5");

    // Flush, then any tag
    op(569, 0, 0, L1);
    flush(570);
    op(570, 0, 1, S1, 40);
    op(570, 1, 0, L1);
    answer(572, 4'b0011, 4'b0010, 0, 40);
    issue(575, 0, 40);
    run_to(575);
    verify_int("tracked after the flush case", m.tracked_count(), 0);
    verify_int("groups killed", m.n_killed, 3);

    // Counters: 12 loads, 9 stores, 10 loads and 3 stores waiting
    read(580, MDP_NLOAD, 12);
    read(582, MDP_NSTORE, 9);
    read(584, MDP_NLOAD_WAIT, 10);
    read(586, MDP_NSTORE_WAIT, 3);

    // MERGE CASES, BACK TO BACK
    vio(600, L1, S2);                   // copy to the store
    vio(601, L3, S1);                   // copy to the load
    vio(602, L4, S4);                   // new set in two words
    vio(603, L4, S1);                   // the load takes the smaller SSID
    vio(604, L1, S4);                   // the store takes the smaller SSID
    vio(605, L1, S1);                   // same set, nothing written
    vio(606, L5, S5);                   // new set in one word
    vio(607, L6, S6);                   // refused, queue full
    vio_low[at(607)] = 1;
    vio(608, L6, S6);                   // one index
    vio_low[at(609)] = 1;
    table_write(604, 6, 64'hFF_0000, 64'h90_0000);
    table_write(606, 8, 64'hFF_0000_0000, 64'h90_0000_0000);
    table_write(608, 2, 64'hFF00_0000, 64'h9300_0090);
    table_write(609, 10, 64'hFF00_0000_0000, 64'h9300_0000_0000);
    table_write(610, 2, 64'hFF00_0000, 64'h9000_0090);
    table_write(612, 10, 64'hFF00_0000_0000, 64'h9000_0000_0000);
    table_write(616, 12, 64'hFF00_0000_0000_00FF, 64'hE000_0000_0000_00E0);
    table_write(618, 14, 64'hFF00_0000_0000, 64'hF500_0000_0000);

    // A lookup sees a write of its own cycle only
    op(603, 0, 0, S2);
    answer(605, 4'b0001, 4'b0000);
    op(604, 0, 1, S1, 41);
    op(604, 1, 0, S2);
    answer(606, 4'b0011, 4'b0010, 0, 41);
    issue(607, 0, 41);

    // The load answered in the cycle of the write is lost
    write(605, MDP_NLOAD, 32'h1234);
    read(620, MDP_NLOAD, 1);
    run_to(620);
    verify_int("S2 copied", m.ssit_entry(12'h032), 8'h90);
    verify_int("L3 copied", m.ssit_entry(12'h044), 8'h90);
    verify_int("L4 moved to set 0x10", m.ssit_entry(12'h013), 8'h90);
    verify_int("S4 moved to set 0x10", m.ssit_entry(12'h055), 8'h90);
    verify_int("L5 new", m.ssit_entry(12'h060), 8'hE0);
    verify_int("S5 new", m.ssit_entry(12'h067), 8'hE0);
    verify_int("one index", m.ssit_entry(12'h075), 8'hF5);

    read(630, MDP_NVIOL, 9);
    read(632, MDP_NVSTALL, 1);
    read(634, MDP_NSWEEP, 1);

    // CLEAR_LOG2 clamp
    write(640, MDP_CLEAR_LOG2, 3);
    read(642, MDP_CLEAR_LOG2, 10);
    write(644, MDP_CLEAR_LOG2, 32'hFFFF_FFFF);
    read(646, MDP_CLEAR_LOG2, 30);
    write(648, MDP_CLEAR_LOG2, 0);
    read(650, MDP_CLEAR_LOG2, 0);
    write(652, MDP_CLEAR_LOG2, 25);
    read(654, MDP_CLEAR_LOG2, 25);
    write(656, MDP_CONFIG, 0);
    read(658, MDP_CONFIG, 32'h000C2764);

    // SWEEP REQUEST WITH A VIOLATION IN FLIGHT
    // The request of cycle 701 lets the violation of 700 start, and the sweep
    // starts in 706 once it has left the training pipeline. Bit 7 of these
    // PCs folds onto bit 0 of the new SSID.
    vio(700, 38'h0A0, 38'h0A9);
    write(700, MDP_CTRL, 3);
    read(702, MDP_STATUS, 32'h001);
    vio(702, 38'h0B0, 38'h0B1);
    read(704, MDP_STATUS, 32'h101);
    table_write(704, 20, 64'hFF, 64'hA1);
    table_write(705, 21, 64'hFF00, 64'hA100);
    sweep(707);
    op(706, 0, 1, S1, 42);
    op(706, 1, 0, L1);
    answer(708, 4'b0011, 4'b0010, 0, 42);
    op(707, 0, 1, S1, 43);
    op(707, 1, 0, L1);
    answer(709, 4'b0011, 4'b0000);
    write(710, MDP_CTRL, 3);            // dropped, a sweep is running
    issue(712, 0, 42);
    issue(712, 1, 43);
    table_write(1222, 22, 64'hFFFF, 64'hB1B1);
    run_to(701);
    verify(m.sweep_busy(), "sweep pending after the CLEAR request");
    run_to(1217);
    verify(m.sweep_busy(), "sweep running in its last write");
    verify_int("queued violation held", m.vq_level(), 1);
    run_to(1219);
    verify_int("queued violation started", m.vq_level(), 0);
    verify_int("L1 cleared", m.ssit_entry(12'h010), 0);

    // INTERVAL, 2^10 CYCLES FROM THE WRITE, THEN FROM THE END OF THE SWEEP
    write(1300, MDP_CLEAR_LOG2, 10);
    sweep(2326);
    read(2400, MDP_NSWEEP, 3);
    // A CLEAR_LOG2 write in the request cycle wins and restarts the interval
    write(3861, MDP_CLEAR_LOG2, 10);
    sweep(4887);
    run_to(4000);
    verify(!m.sweep_busy(), "interval request lost to the CLEAR_LOG2 write");
    run_to(5398);
    write(5420, MDP_CLEAR_LOG2, 0);

    // ENABLE
    vio(5400, L1, S1);
    table_write(5404, 2, 64'hFF, 64'h90);
    table_write(5405, 4, 64'hFF00, 64'h9000);
    op(5500, 0, 1, S1, 44);
    op(5500, 1, 0, L1);
    answer(5502, 4'b0011, 4'b0010, 0, 44);
    write(5500, MDP_CTRL, 0);
    vio(5500, 38'h0C0, 38'h0C1);        // accepted with the old ENABLE
    table_write(5504, 24, 64'hFFFF, 64'hC1C1);
    op(5501, 0, 1, S1, 45);
    op(5501, 1, 0, L1);
    answer(5503, 4'b0011, 4'b0000);
    vio(5502, 38'h0D0, 38'h0D1);        // dropped
    write(5510, MDP_CTRL, 1);
    // Store 45 was tracked without a set, so the load waits for 44.
    op(5511, 0, 0, L1);
    answer(5513, 4'b0001, 4'b0001, 44);
    read(5520, MDP_NVIOL, 14);
    read(5522, MDP_NSWEEP, 4);
    read(5524, MDP_STATUS, 0);
    run_to(5530);
    verify_int("violations dropped", m.n_vio_dropped, 1);
    verify_int("dropped violation not trained", m.ssit_entry(12'h0D0), 0);
    verify(m.tracked(44) && m.tracked(45), "stores 44 and 45 tracked");

    // RESET IN MID-TRAFFIC
    op(5531, 0, 0, L1);
    vio(5531, L1, S4);
    run_to(5531);
    reset();
    issue(5, 0, 44);
    op(6, 0, 0, L1);
    answer(8, 4'b0001, 4'b0000);
    read(10, MDP_NSWEEP, 1);
    read(12, MDP_NVIOL, 0);
    run_to(20);
    verify_int("tracker empty after reset", m.tracked_count(), 0);
    verify_int("queue empty after reset", m.vq_level(), 0);
  endfunction

  // A wrong output must be flagged by the model.
  function void negative();
    pn_mdp_model_selftest n = new();
    int prior;
    n.show = 0;
    n.reset();
    n.run_to(3);
    prior = n.sb.errors;
    n.vio_low[n.at(4)] = 1;
    n.run_to(4);
    verify(n.sb.errors > prior, "violation ready low not flagged");
    prior = n.sb.errors;
    n.answer(5, 4'b0001, 4'b0000);
    n.run_to(5);
    verify(n.sb.errors > prior, "answer without a group not flagged");
    prior = n.sb.errors;
    n.op(6, 0, 0, 38'h010);
    n.answer(8, 4'b0001, 4'b0001, 3);
    n.run_to(8);
    verify(n.sb.errors > prior, "wrong answer not flagged");
    prior = n.sb.errors;
    n.table_write(10, 3, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0);
    n.run_to(10);
    verify(n.sb.errors > prior, "sweep write of the wrong word not flagged");
    prior = n.sb.errors;
    n.wr[n.at(11)] = '0;
    n.run_to(11);
    verify(n.sb.errors > prior, "missing sweep write not flagged");
    prior = n.sb.errors;
    n.read(14, MDP_CONFIG, 32'h000C2765);
    n.run_to(14);
    verify(n.sb.errors > prior, "wrong read data not flagged");
    prior = n.sb.errors;
    n.read(16, MDP_CTRL, 1, 1);
    n.run_to(16);
    verify(n.sb.errors > prior, "PSLVERR for a register not flagged");
    n.sb.quiet_log.delete();
    // The run above counted its flags as errors of its own.
    n.errors = 0;
  endfunction
endclass
