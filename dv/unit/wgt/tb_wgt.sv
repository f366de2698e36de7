module tb_wgt;

  parameter integer H = 31;
  parameter integer LOG2N = 10;
  parameter integer RING_W = 6;
  parameter integer UQ_W = 4;
  parameter integer LANE_W = 3;

  localparam integer WGT_W = 8;
  localparam integer BANKS = H + 1;
  localparam integer NROWS = 1 << LOG2N;
  localparam integer SUBROWS = NROWS / 4;
  localparam integer ROWW_W = BANKS * WGT_W;
  localparam integer UQ = 1 << UQ_W;
  localparam integer LANE = 1 << LANE_W;
  localparam integer WGT_MAX = 127;
  localparam integer WGT_MIN = -128;
  localparam integer DRAIN_LIMIT = 4000;
  localparam integer SATURATE_SPREAD = 3;  // hot row sets a lane saturates
  localparam integer SATURATE_UP = 4000;  // updates of +1, then twice as many of -1

  typedef enum int {
    MODE_RANDOM,
    MODE_OPPOSITE,
    MODE_SATURATE,
    MODE_PAIRS,
    MODE_LOOP,
    MODE_PROGRAM
  } mode_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1:0] pn_req_rvalid_p0 = '0;
  logic [2*LOG2N-1:0] pn_req_row_p0 = '0;
  logic [2*BANKS-1:0] pn_trn_op_valid_q = '0;
  logic [2*BANKS*LOG2N-1:0] pn_trn_op_row_q = '0;
  logic [2*BANKS-1:0] pn_trn_op_inc_q = '0;
  logic [2*BANKS*UQ_W-1:0] pn_trn_op_entry_q = '0;
  wire [2*ROWW_W-1:0] pn_wgt_w_p1;
  wire pn_wgt_sweep;
  wire pn_wgt_sweep_next;
  wire [2*BANKS-1:0] pn_wgt_op_take;
  wire [BANKS*UQ-1:0] pn_wgt_wait_q;
  wire [2*BANKS-1:0] pn_wgt_take_now;
  wire [2*BANKS*LANE_W-1:0] pn_wgt_take_slot;
  wire [BANKS*LANE-1:0] pn_wgt_arrive;

  pn_wgt #(
      .H     (H),
      .LOG2N (LOG2N),
      .RING_W(RING_W),
      .UQ_W  (UQ_W),
      .LANE_W(LANE_W)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pn_req_rvalid_p0 (pn_req_rvalid_p0),
      .pn_req_row_p0    (pn_req_row_p0),
      .pn_wgt_w_p1      (pn_wgt_w_p1),
      .pn_wgt_sweep     (pn_wgt_sweep),
      .pn_wgt_sweep_next(pn_wgt_sweep_next),
      .pn_trn_op_valid_q(pn_trn_op_valid_q),
      .pn_trn_op_row_q  (pn_trn_op_row_q),
      .pn_trn_op_inc_q  (pn_trn_op_inc_q),
      .pn_trn_op_entry_q(pn_trn_op_entry_q),
      .pn_wgt_op_take   (pn_wgt_op_take),
      .pn_wgt_wait_q    (pn_wgt_wait_q),
      .pn_wgt_take_now  (pn_wgt_take_now),
      .pn_wgt_take_slot (pn_wgt_take_slot),
      .pn_wgt_arrive    (pn_wgt_arrive)
  );

  always #1 clk = ~clk;

  // WEIGHT MODEL
  class weight_model;
    int w[BANKS][NROWS];

    function void clear();
      foreach (w[j, r]) w[j][r] = 0;
    endfunction

    function void apply(int bank, int row, bit inc);
      if (inc) begin
        if (w[bank][row] < WGT_MAX) w[bank][row]++;
      end else begin
        if (w[bank][row] > WGT_MIN) w[bank][row]--;
      end
    endfunction
  endclass

  // UPDATE QUEUE MODEL
  class update_queue;
    int row[UQ][BANKS];
    bit inc[UQ][BANKS];
    bit taken[UQ][BANKS];
    bit done[UQ][BANKS];
    int head;
    int count;
    int column[BANKS];  // age of the lane's oldest op not taken
    // deferred ops per lane entry
    bit deferred[BANKS][LANE][UQ];
    int deferred_row[BANKS][LANE];
    bit deferred_inc[BANKS][LANE];

    function void clear();
      head  = 0;
      count = 0;
      foreach (column[j]) column[j] = 0;
      foreach (deferred[j, e, q]) deferred[j][e][q] = 1'b0;
    endfunction

    function bit slot_busy(int j, int e);
      for (int q = 0; q < UQ; q++) if (deferred[j][e][q]) return 1'b1;
      return 1'b0;
    endfunction

    // oldest deferred op per entry
    function int slot_first(int j, int e);
      for (int age = 0; age < count; age++) if (deferred[j][e][entry_at(age)]) return entry_at(age);
      return -1;
    endfunction

    function int entry_at(int age);
      return (head + age) % UQ;
    endfunction

    function int age_of(int entry);
      return (entry - head + UQ) % UQ;
    endfunction

    function void push(int rows[BANKS], bit incs[BANKS]);
      int q = entry_at(count);
      for (int j = 0; j < BANKS; j++) begin
        row[q][j]   = rows[j];
        inc[q][j]   = incs[j];
        taken[q][j] = 1'b0;
        done[q][j]  = 1'b0;
      end
      count++;
    endfunction

    function void free_done();
      bit all_done;
      while (count > 0) begin
        all_done = 1'b1;
        for (int j = 0; j < BANKS; j++) all_done &= done[head][j];
        if (!all_done) break;
        head = (head + 1) % UQ;
        count--;
        for (int j = 0; j < BANKS; j++) column[j]--;
      end
    endfunction

    function bit idle();
      return count == 0;
    endfunction
  endclass

  // PROGRAM MODEL
  class branch_stream;
    int rows[];
    int first[];
    int length[];
    int trips[];
    int loop_index;
    int body_pos;
    int trip;

    function void build(int loops, int body_max, int trip_max);
      int total = 0;
      first  = new[loops];
      length = new[loops];
      trips  = new[loops];
      for (int k = 0; k < loops; k++) begin
        first[k]  = total;
        length[k] = $urandom_range(body_max, 1);
        trips[k]  = $urandom_range(trip_max, 2);
        total += length[k];
      end
      rows = new[total];
      foreach (rows[n]) rows[n] = $urandom_range(NROWS - 1);
      loop_index = 0;
      body_pos = 0;
      trip = 0;
    endfunction

    function void copy_from(branch_stream other);
      rows = other.rows;
      first = other.first;
      length = other.length;
      trips = other.trips;
      loop_index = other.loop_index;
      body_pos = other.body_pos;
      trip = other.trip;
    endfunction

    function int next();
      int row = rows[first[loop_index]+body_pos];
      body_pos++;
      if (body_pos == length[loop_index]) begin
        body_pos = 0;
        trip++;
        if (trip == trips[loop_index]) begin
          trip = 0;
          loop_index = (loop_index + 1) % first.size();
        end
      end
      return row;
    endfunction
  endclass

  // STIMULUS
  class stimulus;
    mode_t mode;
    int hot[BANKS][8];  // rows the ops and reads favour
    int loop_row[2];

    function void pick_hot();
      foreach (hot[j, k]) hot[j][k] = $urandom_range(NROWS - 1);
    endfunction

    function int op_row_of(int bank);
      case (mode)
        MODE_OPPOSITE: return hot[bank][0];
        MODE_SATURATE: begin
          // More rows than lane entries, so merged counts meet the limits too.
          return hot[(bank+$urandom_range(SATURATE_SPREAD-1))%BANKS][$urandom_range(7)];
        end
        MODE_LOOP: begin
          // rows of the loop's sub-banks
          int r;
          int s;
          r = hot[bank][$urandom_range(7)];
          s = $urandom_range(1);
          if ($urandom_range(3) == 0) return loop_row[s];
          return (r & ~3) | (loop_row[s] & 3);
        end
        default: begin
          if ($urandom_range(9) < 8) return hot[bank][$urandom_range(7)];
          return $urandom_range(NROWS - 1);
        end
      endcase
    endfunction

    function bit op_inc_of(int bank, int n);
      case (mode)
        MODE_OPPOSITE: return ((n / (1 + bank % 3)) % 2) == 0;
        MODE_SATURATE: return n < SATURATE_UP;
        default: return $urandom_range(1);
      endcase
    endfunction

    function void request(output bit [1:0] valid, output int row0, output int row1, input int n);
      int pattern;
      valid = 2'b00;
      row0  = 0;
      row1  = 0;
      case (mode)
        MODE_LOOP: begin
          valid = 2'b11;
          row0  = loop_row[0];
          row1  = loop_row[1];
          return;
        end
        MODE_PAIRS: begin
          // every ordered sub-bank pair
          pattern = n % 14;
          if (pattern < 12) begin
            valid = 2'b11;
            row0  = ($urandom_range(NROWS - 1) & ~3) | (pattern / 3);
            row1  = ($urandom_range(NROWS - 1) & ~3) | ((pattern / 3 + 1 + pattern % 3) % 4);
          end else if (pattern == 12) begin
            valid = 2'b01;
            row0  = $urandom_range(NROWS - 1);
          end
          if ($urandom_range(1))
            row0 = (hot[$urandom_range(BANKS-1)][$urandom_range(7)] & ~3) | (row0 & 3);
          return;
        end
        default: begin
          valid[0] = $urandom_range(9) != 0;
          valid[1] = valid[0] & ($urandom_range(2) == 0);
          row0 = ($urandom_range(1)) ? hot[$urandom_range(BANKS-1)][$urandom_range(7)] :
              $urandom_range(NROWS - 1);
          row1 = ($urandom_range(1)) ? hot[$urandom_range(BANKS-1)][$urandom_range(7)] :
              $urandom_range(NROWS - 1);
          if ((row1 & 3) == (row0 & 3)) row1 = row1 ^ 1;
        end
      endcase
    endfunction
  endclass

  weight_model model;
  update_queue queue;
  stimulus stim;

  longint checks;
  longint errors;
  longint cycle;
  longint stall_cycles;
  longint commit_cycles;
  int expect_w[2][BANKS];
  bit [1:0] expect_valid;
  bit requests_on;
  bit pushes_on;
  int push_rate;  // updates offered a cycle, 0..2
  int update_n;

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // SWEEP FLAGS
  // The sweep holds for SUBROWS cycles after reset. Checks start once reset
  // has been seen, because a random start leaves the flops unknown until then.
  int sweep_left;  // sweep cycles from this one on
  bit sweep_known = 1'b0;
  longint sweep_next_seen;  // cycles with the next flag high

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_left  <= SUBROWS;
      sweep_known <= 1'b1;
    end else if (sweep_left > 0) begin
      sweep_left <= sweep_left - 1;
    end
  end

  always @(negedge clk) begin
    if (sweep_known) begin
      checks++;
      if (pn_wgt_sweep !== (sweep_left > 0))
        fail($sformatf("sweep flag %b with %0d sweep cycles left", pn_wgt_sweep, sweep_left));
      if (pn_wgt_sweep_next !== (sweep_left > 1))
        fail($sformatf(
             "next sweep flag %b with %0d sweep cycles left", pn_wgt_sweep_next, sweep_left));
      if (pn_wgt_sweep_next) sweep_next_seen++;
    end
  end

  // ONE CYCLE
  // Inputs change just after the rising edge and outputs are sampled at the
  // falling edge. The op stage is a register, so an update pushed in cycle c is
  // offered to the lanes from cycle c + 2.
  task automatic step_cycle();
    bit [1:0] next_valid;
    int next_row0;
    int next_row1;
    int effect_j[$];
    int effect_q[$];
    int effect_age[$];
    int rows[BANKS];
    bit incs[BANKS];
    int offered;
    int op_q;
    logic [2*BANKS-1:0] op_valid;
    logic [2*BANKS*LOG2N-1:0] op_row;
    logic [2*BANKS-1:0] op_inc;
    logic [2*BANKS*UQ_W-1:0] op_entry;

    @(negedge clk);
    cycle++;

    // weights of last cycle's request
    for (int s = 0; s < 2; s++) begin
      if (expect_valid[s]) begin
        for (int j = 0; j < BANKS; j++) begin
          logic [WGT_W-1:0] seen;
          seen = pn_wgt_w_p1[s*ROWW_W+j*WGT_W+:WGT_W];
          checks++;
          if (seen !== WGT_W'(expect_w[s][j]))
            fail($sformatf(
                 "slot %0d bank %0d: weight %0d, expected %0d", s, j, $signed(seen), expect_w[s][j]
                 ));
        end
      end
    end

    // reads see earlier ops
    expect_valid = pn_req_rvalid_p0;
    for (int s = 0; s < 2; s++) begin
      if (pn_req_rvalid_p0[s]) begin
        for (int j = 0; j < BANKS; j++) expect_w[s][j] = model.w[j][pn_req_row_p0[s*LOG2N+:LOG2N]];
      end
    end

    // registered wait bits
    for (int j = 0; j < BANKS; j++) begin
      bit [UQ-1:0] expect_wait = '0;
      for (int e = 0; e < LANE; e++) begin
        int first = queue.slot_first(j, e);
        if (first >= 0) expect_wait[first] = 1'b1;
      end
      checks++;
      if (pn_wgt_wait_q[j*UQ+:UQ] !== expect_wait)
        fail($sformatf(
             "lane %0d: wait bits %b, expected %b", j, pn_wgt_wait_q[j*UQ+:UQ], expect_wait));
    end

    // takes
    for (int j = 0; j < BANKS; j++) begin
      for (int k = 0; k < 2; k++) begin
        if (pn_wgt_op_take[2*j+k]) begin
          int q = queue.entry_at(queue.column[j] + k);
          int e = int'(pn_wgt_take_slot[(2*j+k)*LANE_W+:LANE_W]);
          checks++;
          if (!pn_trn_op_valid_q[2*j+k]) fail($sformatf("lane %0d takes op %0d not offered", j, k));
          else if (k == 1 && !pn_wgt_op_take[2*j]) fail($sformatf("lane %0d takes op 1 alone", j));
          else if (pn_wgt_take_now[2*j+k]) begin
            effect_j.push_back(j);
            effect_q.push_back(q);
          end else begin
            bit busy = queue.slot_busy(j, e);
            bit alike = queue.deferred_row[j][e] == queue.row[q][j] &&
                queue.deferred_inc[j][e] == queue.inc[q][j];
            if (busy && !alike)
              fail($sformatf(
                   "lane %0d defers entry %0d into lane entry %0d of another row or sign", j, q, e
                   ));
            for (int other = 0; other < LANE; other++) begin
              bit twin = other != e && queue.slot_busy(j, other);
              if (twin && queue.deferred_row[j][other] == queue.row[q][j])
                fail($sformatf("lane %0d defers row %0d into two lane entries", j, queue.row[q][j]
                     ));
            end
            queue.deferred[j][e][q]  = 1'b1;
            queue.deferred_row[j][e] = queue.row[q][j];
            queue.deferred_inc[j][e] = queue.inc[q][j];
          end
          queue.taken[q][j] = 1'b1;
        end
      end
    end

    // arrivals
    for (int j = 0; j < BANKS; j++) begin
      for (int e = 0; e < LANE; e++) begin
        if (pn_wgt_arrive[j*LANE+e]) begin
          for (int q = 0; q < UQ; q++) begin
            if (queue.deferred[j][e][q]) begin
              effect_j.push_back(j);
              effect_q.push_back(q);
              queue.deferred[j][e][q] = 1'b0;
            end
          end
        end
      end
    end

    // take-effect order
    foreach (effect_j[n]) effect_age.push_back(queue.age_of(effect_q[n]));
    for (int age = 0; age < UQ; age++) begin
      foreach (effect_j[n]) begin
        int j = effect_j[n];
        int q = effect_q[n];
        if (effect_age[n] != age) continue;
        checks++;
        if (queue.done[q][j]) fail($sformatf("lane %0d: entry %0d takes effect twice", j, q));
        for (int older = 0; older < age; older++) begin
          int p = queue.entry_at(older);
          if (!queue.done[p][j] && queue.row[p][j] == queue.row[q][j])
            fail($sformatf(
                 "lane %0d: entry %0d takes effect before older entry %0d on row %0d",
                 j,
                 q,
                 p,
                 queue.row[q][j]
                 ));
        end
        model.apply(j, queue.row[q][j], queue.inc[q][j]);
        queue.done[q][j] = 1'b1;
      end
    end

    for (int j = 0; j < BANKS; j++)
      queue.column[j] += int'(pn_wgt_op_take[2*j]) + int'(pn_wgt_op_take[2*j+1]);
    queue.free_done();

    // op stage of each lane
    for (int j = 0; j < BANKS; j++) begin
      for (int k = 0; k < 2; k++) begin
        op_q = queue.entry_at(queue.column[j] + k);
        op_valid[2*j+k] = (queue.column[j] + k) < queue.count;
        op_row[(2*j+k)*LOG2N+:LOG2N] = LOG2N'(queue.row[op_q][j]);
        op_inc[2*j+k] = queue.inc[op_q][j];
        op_entry[(2*j+k)*UQ_W+:UQ_W] = UQ_W'(op_q);
      end
    end

    // commit pushes
    offered = pushes_on ? push_rate : 0;
    if (stim.mode == MODE_PROGRAM) begin
      if (pushes_on && !pn_wgt_sweep) program_cycle(next_valid, next_row0, next_row1);
      else next_valid = 2'b00;
    end else begin
      if (offered > 0 && !pn_wgt_sweep) begin
        commit_cycles++;
        if (UQ - queue.count < 2) stall_cycles++;
        else begin
          for (int u = 0; u < offered; u++) begin
            for (int j = 0; j < BANKS; j++) begin
              rows[j] = stim.op_row_of(j);
              incs[j] = stim.op_inc_of(j, update_n);
            end
            queue.push(rows, incs);
            update_n++;
          end
        end
      end
      if (requests_on && !pn_wgt_sweep) stim.request(next_valid, next_row0, next_row1, int'(cycle));
      else next_valid = 2'b00;
    end

    @(posedge clk);
    pn_req_rvalid_p0 <= next_valid;
    pn_req_row_p0 <= {LOG2N'(next_row1), LOG2N'(next_row0)};
    pn_trn_op_valid_q <= op_valid;
    pn_trn_op_row_q <= op_row;
    pn_trn_op_inc_q <= op_inc;
    pn_trn_op_entry_q <= op_entry;
  endtask

  branch_stream fetch_stream;
  branch_stream commit_stream;
  int path[BANKS];
  int program_rate;  // branches a cycle, in tenths
  int program_train;  // percent of commits that train

  // Fetch runs a fixed distance ahead of commit on the same branch stream and
  // pauses with it, as a full ring would make it.
  task automatic program_cycle(output bit [1:0] valid, output int row0, output int row1);
    int branches;
    int rows[BANKS];
    bit incs[BANKS];
    branches = (int'($urandom_range(9)) < program_rate - 10) ?
        2 : (int'($urandom_range(9)) < program_rate) ? 1 : 0;
    valid = 2'b00;
    row0 = 0;
    row1 = 0;
    if (branches == 0) return;
    commit_cycles++;
    if (UQ - queue.count < 2) begin
      stall_cycles++;
      return;
    end
    valid[0] = 1'b1;
    row0 = fetch_stream.next();
    if (branches == 2) begin
      valid[1] = 1'b1;
      row1 = fetch_stream.next();
      if ((row1 & 3) == (row0 & 3)) row1 = row1 ^ 1;
    end
    for (int c = 0; c < branches; c++) begin
      rows[0] = commit_stream.next();
      incs[0] = $urandom_range(1);
      for (int j = 1; j < BANKS; j++) begin
        rows[j] = path[j];
        incs[j] = $urandom_range(1);
      end
      if ($urandom_range(99) < program_train) queue.push(rows, incs);
      for (int j = BANKS - 1; j > 1; j--) path[j] = path[j-1];
      path[1] = rows[0];
    end
  endtask

  task automatic run_cycles(int n);
    repeat (n) step_cycle();
  endtask

  // Drain and count cycles
  task automatic drain(string what, output int cycles);
    pushes_on = 1'b0;
    requests_on = 1'b0;
    cycles = 0;
    while (!queue.idle()) begin
      step_cycle();
      cycles++;
      if (cycles > DRAIN_LIMIT) begin
        fail($sformatf("%s: %0d updates still queued after %0d cycles", what, queue.count, cycles));
        return;
      end
    end
    checks++;
  endtask

  task automatic reset_and_sweep();
    int sweep_cycles;
    rst_n <= 1'b0;
    expect_valid = 2'b00;
    pn_req_rvalid_p0  <= '0;
    pn_trn_op_valid_q <= '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    model.clear();
    queue.clear();
    sweep_cycles = 0;
    @(negedge clk);
    while (pn_wgt_sweep) begin
      sweep_cycles++;
      @(negedge clk);
    end
    checks++;
    if (sweep_cycles != SUBROWS) fail($sformatf("sweep took %0d cycles", sweep_cycles));
    if (sweep_next_seen == 0) fail("next sweep flag never high");
  endtask

  // Retire stall figure
  task automatic measure_program();
    int cycles;
    int body_max;
    int program_cycles;
    if (!$value$plusargs("rate=%d", program_rate)) program_rate = 13;
    if (!$value$plusargs("train=%d", program_train)) program_train = 100;
    if (!$value$plusargs("body=%d", body_max)) body_max = 8;
    if (!$value$plusargs("program=%d", program_cycles)) program_cycles = 20000;
    stim.mode = MODE_PROGRAM;
    commit_stream = new();
    fetch_stream = new();
    commit_stream.build(24, body_max, 48);
    fetch_stream.copy_from(commit_stream);
    repeat (40) void'(fetch_stream.next());
    foreach (path[j]) path[j] = 0;
    stall_cycles = 0;
    commit_cycles = 0;
    requests_on = 1'b1;
    pushes_on = 1'b1;
    run_cycles(program_cycles);
    $display(
        "program: %0d stall cycles in %0d, %0d lane entries, %0d.%0d branches a cycle, %0d%% train, bodies up to %0d",
        stall_cycles, program_cycles, LANE, program_rate / 10, program_rate % 10, program_train,
        body_max);
    drain("program", cycles);

  endtask

  task automatic finish_test();
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $fatal(1, "TEST FAILED: %0d errors, %0d checks", errors, checks);
    $finish;
  endtask

  initial begin
    int cycles;
    int loop_wait;
    model = new();
    queue = new();
    stim  = new();
    model.clear();
    queue.clear();
    stim.pick_hot();

    reset_and_sweep();
    if ($test$plusargs("program_only")) begin
      measure_program();
      finish_test();
    end

    // random ops on hot rows
    stim.mode   = MODE_RANDOM;
    requests_on = 1'b1;
    pushes_on   = 1'b1;
    push_rate   = 2;
    run_cycles(3000);
    push_rate = 1;
    run_cycles(1000);
    drain("random", cycles);

    // opposite-sign runs per weight
    stim.mode = MODE_OPPOSITE;
    update_n = 0;
    requests_on = 1'b1;
    pushes_on = 1'b1;
    push_rate = 2;
    run_cycles(1500);
    drain("opposite", cycles);

    // saturation at both ends
    stim.mode = MODE_SATURATE;
    update_n = 0;
    requests_on = 1'b1;
    pushes_on = 1'b1;
    push_rate = 1;
    while (update_n < 3 * SATURATE_UP) step_cycle();
    drain("saturate", cycles);

    // every sub-bank pair
    stim.mode = MODE_PAIRS;
    stim.pick_hot();
    requests_on = 1'b1;
    pushes_on   = 1'b1;
    push_rate   = 2;
    run_cycles(2000);
    drain("pairs", cycles);

    // one-block loop on two sub-banks
    stim.mode = MODE_LOOP;
    stim.loop_row[0] = $urandom_range(NROWS - 1);
    stim.loop_row[1] = ($urandom_range(NROWS - 1) & ~3) | (((stim.loop_row[0] & 3) + 1) % 4);
    requests_on = 1'b1;
    pushes_on = 1'b1;
    push_rate = 2;
    run_cycles(1000);
    drain("loop", loop_wait);
    $display("loop: every op reported %0d cycles after requests stopped", loop_wait);

    // reset in mid-traffic
    stim.mode   = MODE_RANDOM;
    requests_on = 1'b1;
    pushes_on   = 1'b1;
    push_rate   = 2;
    run_cycles(500);
    reset_and_sweep();
    run_cycles(1500);
    drain("after reset", cycles);

    measure_program();
    finish_test();
  end


  initial begin
    #4000000;
    $fatal(1, "timeout");
  end

endmodule
