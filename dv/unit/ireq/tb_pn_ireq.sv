`timescale 1ns / 1ps

module tb_pn_ireq #(
    parameter integer T0_W   = 9,
    parameter integer NT     = 4,
    parameter integer TAB_W  = 8,
    parameter integer RING_W = 5,
    parameter integer UQ_W   = 3,
    parameter integer CYCLES = 20000
);
  localparam int ADDR_W = 39;
  localparam int OFS_W = 4;
  localparam int PC_W = 38;
  localparam int TGT_W = 38;
  localparam int ITAG_W = 10;
  localparam int TAG_W = RING_W;
  localparam int PTR_W = RING_W + 1;
  localparam int RING = 1 << RING_W;
  localparam int FOLD_W = NT * (TAB_W + ITAG_W);

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1.25 clk = ~clk;

  // STIMULUS
  logic valid = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic slot_valid = 1'b0;
  logic [OFS_W-1:0] slot_offset = '0;
  logic flush = 1'b0;
  logic sweep = 1'b1;
  logic [PTR_W-1:0] occ_d = '0;
  logic [TAG_W-1:0] tail = '0;
  logic room = 1'b0;
  logic rollback = 1'b0;
  logic [FOLD_W-1:0] fold_d = '0;
  logic tab_hit = 1'b0;
  logic [TGT_W-1:0] tab_target = '0;
  logic tab_strong = 1'b0;

  wire ready;
  wire rsp_valid;
  wire rsp_slot_valid;
  wire rsp_hit;
  wire [TGT_W-1:0] rsp_target;
  wire rsp_strong;
  wire [TAG_W-1:0] rsp_tag;
  wire fire;
  wire [T0_W-1:0] t0_index;
  wire [NT*TAB_W-1:0] index;
  wire [NT*ITAG_W-1:0] tag;
  wire ind_p1;
  wire alloc_p1;
  wire [PC_W-1:0] pc_p1;

  pn_ireq #(
      .T0_W  (T0_W),
      .NT    (NT),
      .TAB_W (TAB_W),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_ireq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pn_ireq_valid_p0      (valid),
      .pn_ireq_ready_p0      (ready),
      .pn_ireq_addr_p0       (addr),
      .pn_ireq_slot_valid_p0 (slot_valid),
      .pn_ireq_slot_offset_p0(slot_offset),
      .pn_irsp_valid_p2      (rsp_valid),
      .pn_irsp_slot_valid_p2 (rsp_slot_valid),
      .pn_irsp_hit_p2        (rsp_hit),
      .pn_irsp_target_p2     (rsp_target),
      .pn_irsp_strong_p2     (rsp_strong),
      .pn_irsp_tag_p2        (rsp_tag),
      .pn_iflush             (flush),
      .pn_itab_sweep         (sweep),
      .pn_itrk_occ_d         (occ_d),
      .pn_itrk_tail_q        (tail),
      .pn_ircv_room          (room),
      .pn_ircv_rollback      (rollback),
      .pn_ircv_fold_d        (fold_d),
      .pn_itab_hit_p1        (tab_hit),
      .pn_itab_target_p1     (tab_target),
      .pn_itab_strong_p1     (tab_strong),
      .pn_ireq_fire_p0       (fire),
      .pn_ireq_t0_index_p0   (t0_index),
      .pn_ireq_index_p0      (index),
      .pn_ireq_tag_p0        (tag),
      .pn_ireq_ind_p1        (ind_p1),
      .pn_ireq_alloc_p1      (alloc_p1),
      .pn_ireq_pc_p1         (pc_p1)
  );

  int unsigned checks = 0;
  int unsigned errors = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // HASH MODEL
  // Field folds as the specification writes them, one w-bit field at a time
  function automatic logic [63:0] fold(logic [63:0] x, int width);
    logic [63:0] result = '0;
    for (int low = 0; low < 64; low += width) result ^= (x >> low) & ((64'd1 << width) - 1);
    return result;
  endfunction

  // PIPELINE MODEL
  typedef struct {
    bit valid;
    bit slot;
    logic [PC_W-1:0] pc;
  } block_t;

  typedef struct {
    bit valid;
    bit slot;
    bit hit;
    logic [TGT_W-1:0] target;
    bit strong_ctr;
    logic [TAG_W-1:0] tag;
  } answer_t;

  bit ring_ok = 1'b0;  // registered part of ready
  block_t p1 = '{default: 0};
  answer_t p2 = '{default: 0};
  logic [TAG_W-1:0] last_tag = '0;

  int unsigned seen_room_only = 0;
  int unsigned seen_full = 0;
  int unsigned seen_flush_kill = 0;
  int unsigned seen_rollback_kill = 0;
  int unsigned seen_answers = 0;

  // Checks at the rising edge, on the values the design sees in the ending cycle
  always @(posedge clk) begin
    bit expect_ready;
    logic [PC_W-1:0] pc;
    if (rst_n) begin
      expect_ready = (ring_ok && !sweep) || room;
      pc = {addr[ADDR_W-1:5], slot_offset};
      check(ready === expect_ready, $sformatf("ready %b, expected %b", ready, expect_ready));
      check(fire === (valid && expect_ready), "fire is not valid and ready");
      check(t0_index === T0_W'(fold(64'(pc), T0_W)), "T0 index");
      for (int k = 0; k < NT; k++) begin
        check(index[k*TAB_W+:TAB_W] === (TAB_W'(fold(64'(pc), TAB_W)) ^ fold_d[k*TAB_W+:TAB_W]),
              $sformatf("index of T%0d", k + 1));
        check(tag[k*ITAG_W+:ITAG_W] === (ITAG_W'(fold(64'(pc) >> TAB_W, ITAG_W
              )) ^ fold_d[NT*TAB_W+k*ITAG_W+:ITAG_W]), $sformatf("tag of T%0d", k + 1));
      end
      check(ind_p1 === (p1.valid && p1.slot), "indirect in P1");
      check(alloc_p1 === (p1.valid && p1.slot && !rollback), "allocation in P1");
      if (p1.valid) check(pc_p1 === p1.pc, "PC in P1");
      check(rsp_valid === p2.valid && rsp_slot_valid === p2.slot, "response valid or slot");
      check(rsp_hit === p2.hit && rsp_target === p2.target && rsp_strong === p2.strong_ctr,
            $sformatf(
            "response fields %b %h %b, expected %b %h %b",
            rsp_hit,
            rsp_target,
            rsp_strong,
            p2.hit,
            p2.target,
            p2.strong_ctr
            ));
      if (p2.slot) check(rsp_tag === p2.tag, "response tag");

      if (fire && !ring_ok) seen_room_only++;
      if (valid && !expect_ready && !sweep) seen_full++;
      if (fire && flush) seen_flush_kill++;
      if (p1.valid && rollback) seen_rollback_kill++;
      if (p2.slot) seen_answers++;

      // Next state
      p2.valid = p1.valid && !rollback;
      p2.slot = p2.valid && p1.slot;
      p2.hit = p2.slot && tab_hit;
      p2.target = p2.slot ? tab_target : '0;
      p2.strong_ctr = p2.slot && tab_strong;
      if (p2.slot) p2.tag = tail;
      p1.valid = fire && !flush;
      if (fire) begin
        p1.slot = slot_valid;
        p1.pc   = pc;
      end
      ring_ok = int'(occ_d) + int'(fire && !flush) + 1 <= RING;
    end else begin
      check(!ready && !rsp_valid && !rsp_slot_valid && !fire, "outputs in reset");
      ring_ok = 1'b0;
      p1 = '{default: 0};
      p2 = '{default: 0};
    end
  end

  // DRIVER
  // Occupancy moves by small steps and sits at the full mark often. The
  // rollback term is only raised with a rollback, as recovery does.
  int occupancy = 0;

  always @(negedge clk) begin
    bit rolled;
    if (!rst_n) begin
      room <= 1'b0;
    end else begin
      valid <= $urandom_range(0, 4) != 0;
      addr <= {$urandom(), $urandom()};
      slot_valid <= $urandom_range(0, 1);
      slot_offset <= OFS_W'($urandom());
      flush <= $urandom_range(0, 19) == 0;
      rolled = $urandom_range(0, 7) == 0;
      rollback <= rolled;
      room <= !sweep && rolled && $urandom_range(0, 1);
      fold_d <= {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      tab_hit <= $urandom_range(0, 1);
      tab_target <= {$urandom(), $urandom()};
      tab_strong <= $urandom_range(0, 1);
      tail <= TAG_W'($urandom());
      occupancy = occupancy + $urandom_range(0, 2) - 1;
      if ($urandom_range(0, 99) == 0) occupancy = $urandom_range(0, RING);
      occupancy = occupancy < RING - 3 ? RING - 3 : (occupancy > RING ? RING : occupancy);
      occ_d <= PTR_W'(occupancy);
    end
  end

  initial begin
    #0.1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
    sweep = 1'b0;
    repeat (CYCLES / 2) @(negedge clk);
    // A reset in mid-traffic, with the sweep over it
    #0.4 rst_n = 1'b0;
    sweep = 1'b1;
    #0.1 check(!ready && !rsp_valid && !fire, "outputs after reset assertion");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    sweep = 1'b0;
    repeat (CYCLES / 2) @(negedge clk);

    check(seen_room_only > 10, "ready from the rollback term alone not seen");
    check(seen_full > 10, "ring-full stall not seen");
    check(seen_flush_kill > 10, "flush of a new block not seen");
    check(seen_rollback_kill > 10, "rollback of P1 not seen");
    check(seen_answers > 100, "few answered slots");
    if (errors == 0 && checks > 10000) $display("TEST PASSED: %0d checks", checks);
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
