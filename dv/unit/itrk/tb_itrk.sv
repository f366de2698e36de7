module tb_itrk;

  parameter integer T0_W = 9;
  parameter integer NT = 4;
  parameter integer TAB_W = 8;
  parameter integer RING_W = 5;
  parameter integer UQ_W = 3;
  parameter integer CYCLES = 40000;

  // verilator lint_off UNUSEDPARAM
  `include "pn_itp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer WIDE_W = 512;  // widest random field

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic pn_ireq_alloc_p1 = 1'b0;
  logic [PC_W-1:0] pn_ireq_pc_p1 = '0;
  logic pn_itab_hit_p1 = 1'b0;
  logic [CHUNK_W-1:0] pn_itab_chunk_p1 = '0;
  logic [LVL_W-1:0] pn_itab_prov_p1 = '0;
  logic [LVL_W-1:0] pn_itab_alt_p1 = '0;
  logic [TGT_W-1:0] pn_itab_prov_target_p1 = '0;
  logic [CTR_W-1:0] pn_itab_prov_ctr_p1 = '0;
  logic [TGT_W-1:0] pn_itab_alt_target_p1 = '0;
  logic [HIST_W-1:0] pn_ircv_sph_q = '0;
  logic [FOLD_W-1:0] pn_ircv_fold_q = '0;
  logic [SLOTS-1:0] pn_icmt_valid = '0;
  logic [SLOTS*TAG_W-1:0] pn_icmt_tag = '0;
  logic pn_icmt_ready = 1'b0;
  logic pn_ircv_rollback = 1'b0;
  logic [PTR_W-1:0] pn_ircv_keep = '0;
  logic pn_ircv_fix_valid = 1'b0;
  logic [TAG_W-1:0] pn_ircv_fix_tag = '0;
  logic [CHUNK_W-1:0] pn_ircv_fix_chunk = '0;
  logic [SLOTS*TAG_W-1:0] pn_ires_tag = '0;
  logic [TAG_W-1:0] pn_isqa_tag = '0;
  logic [SLOTS*TAG_W-1:0] pn_iupd_cmt_tag_t1 = '0;

  wire [TAG_W-1:0] pn_itrk_tail_q;
  wire [PTR_W-1:0] pn_itrk_head_q;
  wire [PTR_W-1:0] pn_itrk_occ_q;
  wire [PTR_W-1:0] pn_itrk_occ_d;
  wire [RING-1:0] pn_itrk_live_q;
  wire [SLOTS-1:0] pn_itrk_cmt_take;
  wire [SLOTS*CHUNK_W-1:0] pn_itrk_cmt_final;
  wire [SLOTS*CKPT_W-1:0] pn_itrk_res_ckpt;
  wire [CKPT_W-1:0] pn_itrk_sqa_ckpt;
  wire [CHUNK_W-1:0] pn_itrk_sqa_final;
  wire [3*CKPT_W-1:0] pn_itrk_old_ckpt;
  wire [SLOTS*REC_W-1:0] pn_itrk_rec_t1;
  wire [SLOTS*FOLD_W-1:0] pn_itrk_fold_t1;

  pn_itrk #(
      .T0_W  (T0_W),
      .NT    (NT),
      .TAB_W (TAB_W),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_itrk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pn_ireq_alloc_p1      (pn_ireq_alloc_p1),
      .pn_ireq_pc_p1         (pn_ireq_pc_p1),
      .pn_itab_hit_p1        (pn_itab_hit_p1),
      .pn_itab_chunk_p1      (pn_itab_chunk_p1),
      .pn_itab_prov_p1       (pn_itab_prov_p1),
      .pn_itab_alt_p1        (pn_itab_alt_p1),
      .pn_itab_prov_target_p1(pn_itab_prov_target_p1),
      .pn_itab_prov_ctr_p1   (pn_itab_prov_ctr_p1),
      .pn_itab_alt_target_p1 (pn_itab_alt_target_p1),
      .pn_ircv_sph_q         (pn_ircv_sph_q),
      .pn_ircv_fold_q        (pn_ircv_fold_q),
      .pn_icmt_valid         (pn_icmt_valid),
      .pn_icmt_tag           (pn_icmt_tag),
      .pn_icmt_ready         (pn_icmt_ready),
      .pn_ircv_rollback      (pn_ircv_rollback),
      .pn_ircv_keep          (pn_ircv_keep),
      .pn_ircv_fix_valid     (pn_ircv_fix_valid),
      .pn_ircv_fix_tag       (pn_ircv_fix_tag),
      .pn_ircv_fix_chunk     (pn_ircv_fix_chunk),
      .pn_ires_tag           (pn_ires_tag),
      .pn_isqa_tag           (pn_isqa_tag),
      .pn_iupd_cmt_tag_t1    (pn_iupd_cmt_tag_t1),
      .pn_itrk_tail_q        (pn_itrk_tail_q),
      .pn_itrk_head_q        (pn_itrk_head_q),
      .pn_itrk_occ_q         (pn_itrk_occ_q),
      .pn_itrk_occ_d         (pn_itrk_occ_d),
      .pn_itrk_live_q        (pn_itrk_live_q),
      .pn_itrk_cmt_take      (pn_itrk_cmt_take),
      .pn_itrk_cmt_final     (pn_itrk_cmt_final),
      .pn_itrk_res_ckpt      (pn_itrk_res_ckpt),
      .pn_itrk_sqa_ckpt      (pn_itrk_sqa_ckpt),
      .pn_itrk_sqa_final     (pn_itrk_sqa_final),
      .pn_itrk_old_ckpt      (pn_itrk_old_ckpt),
      .pn_itrk_rec_t1        (pn_itrk_rec_t1),
      .pn_itrk_fold_t1       (pn_itrk_fold_t1)
  );

  always #5 clk = ~clk;

  function automatic logic [WIDE_W-1:0] random_bits();
    logic [WIDE_W-1:0] value;
    for (int i = 0; i < WIDE_W; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  // ONE CYCLE OF STIMULUS
  class itrk_cycle;
    bit alloc;
    logic [PC_W-1:0] pc;
    bit hit;
    logic [CHUNK_W-1:0] chunk;
    logic [LVL_W-1:0] prov;
    logic [LVL_W-1:0] alt;
    logic [TGT_W-1:0] prov_target;
    logic [CTR_W-1:0] prov_ctr;
    logic [TGT_W-1:0] alt_target;
    logic [HIST_W-1:0] sph;
    logic [FOLD_W-1:0] fold;
    bit cmt_valid[SLOTS];
    int cmt_tag[SLOTS];
    bit ready;
    bit rollback;
    int keep;
    bit fix_valid;
    int fix_tag;
    logic [CHUNK_W-1:0] fix_chunk;
    int res_tag[SLOTS];
    int sqa_tag;
    int t1_tag[SLOTS];

    // Record fields in the documented order, hit highest
    function logic [REC_W-1:0] record();
      return {hit, alt_target, prov_ctr, prov_target, alt, prov, pc};
    endfunction
  endclass

  // RING MODEL
  class itrk_model;
    int head;  // oldest live tag with its wrap bit
    int occ;
    logic [CKPT_W-1:0] ckpt[RING];
    logic [CHUNK_W-1:0] final_chunk[RING];
    logic [REC_W-1:0] rec[RING];
    int t1_count;  // commits that took effect in the previous cycle
    int t1_tag[SLOTS];

    function void reset();
      head = 0;
      occ = 0;
      t1_count = 0;
    endfunction

    function int tag_at(int age);
      return (head + age) % RING;
    endfunction

    function int tail();
      return tag_at(occ);
    endfunction

    function int age_of(int tag);
      return (tag - head % RING + RING) % RING;
    endfunction

    function bit live(int tag);
      return age_of(tag) < occ;
    endfunction

    function logic [RING-1:0] live_mask();
      logic [RING-1:0] mask = '0;
      for (int tag = 0; tag < RING; tag++) mask[tag] = live(tag);
      return mask;
    endfunction

    function int takes(itrk_cycle c);
      if (!(c.cmt_valid[0] && c.ready && occ > 0 && c.cmt_tag[0] == tag_at(0))) return 0;
      if (c.cmt_valid[1] && occ > 1 && c.cmt_tag[1] == tag_at(1)) return 2;
      return 1;
    endfunction

    function int next_occ(itrk_cycle c);
      int count = takes(c);
      if (c.rollback) return c.keep - count;
      return c.alloc ? occ + 1 - count : occ - count;
    endfunction

    function void update(itrk_cycle c);
      int count = takes(c);
      int slot_tail = tail();
      int occ_after = next_occ(c);
      if (c.alloc) begin
        ckpt[slot_tail] = {c.fold, c.sph};
        final_chunk[slot_tail] = c.chunk;
        rec[slot_tail] = c.record();
      end
      if (c.fix_valid) final_chunk[c.fix_tag] = c.fix_chunk;
      occ = occ_after;
      t1_count = count;
      for (int slot = 0; slot < SLOTS; slot++) t1_tag[slot] = c.cmt_tag[slot];
      head = (head + count) % (2 * RING);
    endfunction
  endclass

  // TRAFFIC KNOBS AND STIMULUS
  class itrk_traffic;
    int alloc_pct = 50;
    int commit_pct = 50;
    int second_pct = 60;
    int ready_pct = 85;
    int stale_pct = 10;  // commit tag not the expected one
    int lone_second_pct = 3;  // slot 1 valid without slot 0
    int rollback_pct = 5;
    int redirect_share = 50;  // of the rollbacks, with a fix
    int live_read_pct = 70;

    function int random_tag();
      return $urandom_range(0, RING - 1);
    endfunction

    function int some_tag(itrk_model m);
      if (m.occ > 0 && $urandom_range(0, 99) < live_read_pct)
        return m.tag_at($urandom_range(0, m.occ - 1));
      return random_tag();
    endfunction

    function itrk_cycle next(itrk_model m);
      itrk_cycle c = new();
      logic [WIDE_W-1:0] wide;
      int count;

      // payload
      wide = random_bits();
      c.pc = wide[PC_W-1:0];
      c.prov_target = wide[PC_W+:TGT_W];
      c.alt_target = wide[PC_W+TGT_W+:TGT_W];
      c.prov = wide[200+:LVL_W];
      c.alt = wide[210+:LVL_W];
      c.prov_ctr = wide[220+:CTR_W];
      c.hit = wide[230];
      c.chunk = wide[240+:CHUNK_W];
      c.fix_chunk = wide[250+:CHUNK_W];
      wide = random_bits();
      c.sph = wide[HIST_W-1:0];
      wide = random_bits();
      c.fold = wide[FOLD_W-1:0];

      // commits
      c.ready = $urandom_range(0, 99) < ready_pct;
      c.cmt_valid[0] = $urandom_range(0, 99) < commit_pct;
      c.cmt_valid[1] = c.cmt_valid[0] ?
          ($urandom_range(0, 99) < second_pct) : ($urandom_range(0, 99) < lone_second_pct);
      for (int slot = 0; slot < SLOTS; slot++) begin
        c.cmt_tag[slot] = ($urandom_range(0, 99) < stale_pct) ? random_tag() : m.tag_at(slot);
      end
      count = m.takes(c);

      // rollback with a legal survivor count, from the takes to every live tag
      c.rollback = $urandom_range(0, 99) < rollback_pct;
      c.keep = 0;
      c.fix_valid = 1'b0;
      c.fix_tag = random_tag();
      if (c.rollback) begin
        c.keep = $urandom_range(count, m.occ);
        if (c.keep > 0 && $urandom_range(0, 99) < redirect_share) begin
          c.fix_valid = 1'b1;
          c.fix_tag   = m.tag_at(c.keep - 1);
        end
      end

      // allocation into a free entry, never with a rollback
      c.alloc = !c.rollback && m.occ < RING && $urandom_range(0, 99) < alloc_pct;

      // read tags
      for (int port = 0; port < SLOTS; port++) c.res_tag[port] = some_tag(m);
      c.sqa_tag = some_tag(m);
      if (m.t1_count > 0) begin
        for (int slot = 0; slot < SLOTS; slot++) c.t1_tag[slot] = m.t1_tag[slot];
      end else begin
        c.t1_tag[0] = some_tag(m);
        c.t1_tag[1] = ($urandom_range(0, 1) == 1) ? (c.t1_tag[0] + 1) % RING : some_tag(m);
      end
      return c;
    endfunction
  endclass

  // SCOREBOARD
  int cycle = 0;
  int errors = 0;
  int checks = 0;

  // coverage of the cases that matter
  int seen_full = 0;
  int seen_two_takes = 0;
  int seen_keep_all_full = 0;
  int seen_keep_none_live = 0;
  int seen_keep_none_empty = 0;
  int seen_takes_in_rollback = 0;
  int seen_fix_committing = 0;
  int seen_stale_commit = 0;
  int seen_out_of_order = 0;
  int seen_lone_second = 0;
  int seen_held_commit = 0;
  int seen_head_wrap = 0;
  int seen_t1_pair = 0;
  int seen_reset_traffic = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic expect_int(input string what, input logic [63:0] seen, input int expected);
    checks++;
    if ($isunknown(seen) || seen != 64'(expected))
      fail($sformatf("%s seen %0d expected %0d", what, seen, expected));
  endtask

  task automatic expect_bits(input string what, input logic [WIDE_W-1:0] seen,
                             input logic [WIDE_W-1:0] expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s seen %0h expected %0h", what, seen, expected));
  endtask

  itrk_model model = new();
  itrk_traffic traffic = new();
  bit release_reset = 1'b0;  // rst_n rises at the next falling edge

  task automatic drive(itrk_cycle c);
    pn_ireq_alloc_p1 = c.alloc;
    pn_ireq_pc_p1 = c.pc;
    pn_itab_hit_p1 = c.hit;
    pn_itab_chunk_p1 = c.chunk;
    pn_itab_prov_p1 = c.prov;
    pn_itab_alt_p1 = c.alt;
    pn_itab_prov_target_p1 = c.prov_target;
    pn_itab_prov_ctr_p1 = c.prov_ctr;
    pn_itab_alt_target_p1 = c.alt_target;
    pn_ircv_sph_q = c.sph;
    pn_ircv_fold_q = c.fold;
    pn_icmt_ready = c.ready;
    pn_ircv_rollback = c.rollback;
    pn_ircv_keep = PTR_W'(c.keep);
    pn_ircv_fix_valid = c.fix_valid;
    pn_ircv_fix_tag = TAG_W'(c.fix_tag);
    pn_ircv_fix_chunk = c.fix_chunk;
    pn_isqa_tag = TAG_W'(c.sqa_tag);
    for (int slot = 0; slot < SLOTS; slot++) begin
      pn_icmt_valid[slot] = c.cmt_valid[slot];
      pn_icmt_tag[slot*TAG_W+:TAG_W] = TAG_W'(c.cmt_tag[slot]);
      pn_ires_tag[slot*TAG_W+:TAG_W] = TAG_W'(c.res_tag[slot]);
      pn_iupd_cmt_tag_t1[slot*TAG_W+:TAG_W] = TAG_W'(c.t1_tag[slot]);
    end
  endtask

  task automatic check(itrk_cycle c);
    int count = model.takes(c);
    logic [SLOTS-1:0] take_expect = (count == 2) ? 2'b11 : (count == 1) ? 2'b01 : 2'b00;

    // ring state
    expect_int("tail", pn_itrk_tail_q, model.tail());
    expect_int("head", pn_itrk_head_q, model.head);
    expect_int("occupancy", pn_itrk_occ_q, model.occ);
    expect_int("next occupancy", pn_itrk_occ_d, model.next_occ(c));
    expect_bits("live mask", WIDE_W'(pn_itrk_live_q), WIDE_W'(model.live_mask()));
    expect_bits("commit take", WIDE_W'(pn_itrk_cmt_take), WIDE_W'(take_expect));

    // commit and squash-all reads of the oldest entries
    for (int slot = 0; slot < SLOTS && slot < model.occ; slot++) begin
      expect_bits($sformatf("final chunk of commit slot %0d", slot),
                  WIDE_W'(pn_itrk_cmt_final[slot*CHUNK_W+:CHUNK_W]),
                  WIDE_W'(model.final_chunk[model.tag_at(slot)]));
    end
    for (int age = 0; age < 3 && age < model.occ; age++) begin
      int tag = model.tag_at(age);
      expect_bits($sformatf("checkpoint of age %0d", age),
                  WIDE_W'(pn_itrk_old_ckpt[age*CKPT_W+:CKPT_W]), WIDE_W'(model.ckpt[tag]));
    end

    // recovery reads of live tags
    for (int port = 0; port < SLOTS; port++) begin
      if (model.live(c.res_tag[port])) begin
        expect_bits($sformatf("resolution %0d checkpoint", port),
                    WIDE_W'(pn_itrk_res_ckpt[port*CKPT_W+:CKPT_W]),
                    WIDE_W'(model.ckpt[c.res_tag[port]]));
      end
    end
    if (model.live(c.sqa_tag)) begin
      expect_bits("squash-after checkpoint", WIDE_W'(pn_itrk_sqa_ckpt),
                  WIDE_W'(model.ckpt[c.sqa_tag]));
      expect_bits("squash-after final chunk", WIDE_W'(pn_itrk_sqa_final),
                  WIDE_W'(model.final_chunk[c.sqa_tag]));
    end

    // T1 reads of the commits of the previous cycle, or of live tags
    for (int slot = 0; slot < SLOTS; slot++) begin
      bit other_bank = (slot == 0) || (c.t1_tag[1] % 2 != c.t1_tag[0] % 2);
      bit live_read = (model.t1_count == 0) && model.live(c.t1_tag[slot]) && other_bank;
      bit readable = (slot < model.t1_count) || live_read;
      if (readable) begin
        expect_bits($sformatf("record of T1 slot %0d", slot),
                    WIDE_W'(pn_itrk_rec_t1[slot*REC_W+:REC_W]), WIDE_W'(model.rec[c.t1_tag[slot]]));
        expect_bits($sformatf("folds of T1 slot %0d", slot),
                    WIDE_W'(pn_itrk_fold_t1[slot*FOLD_W+:FOLD_W]),
                    WIDE_W'(model.ckpt[c.t1_tag[slot]][CKPT_W-1:HIST_W]));
      end
    end

    // coverage
    if (model.occ == RING) seen_full++;
    if (count == 2) seen_two_takes++;
    if (c.rollback && model.occ == RING && c.keep == RING) seen_keep_all_full++;
    if (c.rollback && c.keep == 0 && model.occ > 0) seen_keep_none_live++;
    if (c.rollback && c.keep == 0 && model.occ == 0) seen_keep_none_empty++;
    if (c.rollback && count > 0 && c.keep == count) seen_takes_in_rollback++;
    if (c.fix_valid && model.age_of(c.fix_tag) < count) seen_fix_committing++;
    if (c.cmt_valid[0] && c.ready && count == 0) seen_stale_commit++;
    if (count == 1 && c.cmt_valid[1] && model.occ > 1) seen_out_of_order++;
    if (!c.cmt_valid[0] && c.cmt_valid[1]) seen_lone_second++;
    if (c.cmt_valid[0] && !c.ready && model.occ > 0 && c.cmt_tag[0] == model.tag_at(0))
      seen_held_commit++;
    if (model.head + count >= 2 * RING) seen_head_wrap++;
    if (model.t1_count == 2) seen_t1_pair++;
  endtask

  // CYCLE
  task automatic step(itrk_cycle c = null);
    @(negedge clk);
    cycle++;
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 1'b0;
    end
    if (c == null) c = traffic.next(model);
    drive(c);
    #1;
    check(c);
    model.update(c);
  endtask

  // RESET
  // Commits of tags from before the reset stay on the port through the reset
  // and the first cycle after it, and none of them may take effect.

  task automatic reset_in_traffic(input int cycles);
    int stale_tag = model.tag_at(0);
    itrk_cycle c;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      cycle++;
      rst_n = 1'b0;
      if (i == 0) model.reset();
      pn_icmt_valid = 2'b11;
      pn_icmt_ready = 1'b1;
      pn_icmt_tag = {TAG_W'(stale_tag + 1), TAG_W'(stale_tag)};
      pn_ireq_alloc_p1 = 1'b0;
      pn_ircv_rollback = 1'b0;
      pn_ircv_fix_valid = 1'b0;
      #1;
      expect_int("take in reset", pn_itrk_cmt_take, 0);
      expect_int("occupancy in reset", pn_itrk_occ_q, 0);
      expect_int("head in reset", pn_itrk_head_q, 0);
      expect_int("tail in reset", pn_itrk_tail_q, 0);
      expect_int("live in reset", pn_itrk_live_q, 0);
    end
    c = traffic.next(model);
    c.alloc = 1'b0;
    c.rollback = 1'b0;
    c.ready = 1'b1;
    c.cmt_valid[0] = 1'b1;
    c.cmt_valid[1] = 1'b1;
    c.cmt_tag[0] = stale_tag;
    c.cmt_tag[1] = (stale_tag + 1) % RING;
    release_reset = 1'b1;
    step(c);
    seen_reset_traffic++;
  endtask

  // DIRECTED SEQUENCES
  task automatic set_knobs(input int alloc_pct, input int commit_pct, input int rollback_pct);
    traffic.alloc_pct = alloc_pct;
    traffic.commit_pct = commit_pct;
    traffic.rollback_pct = rollback_pct;
  endtask

  task automatic fill_ring();
    int budget = 4 * RING;
    set_knobs(100, 0, 0);
    traffic.lone_second_pct = 0;
    while (model.occ < RING && budget > 0) begin
      step();
      budget--;
    end
    expect_int("ring filled", model.occ, RING);
    traffic.lone_second_pct = 3;
  endtask

  task automatic drain_ring();
    int budget = 4 * RING;
    set_knobs(0, 100, 0);
    traffic.ready_pct = 100;
    traffic.stale_pct = 0;
    while (model.occ > 0 && budget > 0) begin
      step();
      budget--;
    end
    expect_int("ring drained", model.occ, 0);
    traffic.ready_pct = 85;
    traffic.stale_pct = 10;
  endtask

  // One rollback at a chosen survivor count, with the given commits
  task automatic rollback_at(input int keep, input int commits, input bit fix);
    itrk_cycle c = traffic.next(model);
    c.alloc = 1'b0;
    c.ready = 1'b1;
    c.cmt_valid[0] = commits > 0;
    c.cmt_valid[1] = commits > 1;
    c.cmt_tag[0] = model.tag_at(0);
    c.cmt_tag[1] = model.tag_at(1);
    c.rollback = 1'b1;
    c.keep = keep;
    c.fix_valid = fix;
    c.fix_tag = model.tag_at(keep - 1);
    step(c);
  endtask

  // SEQUENCE
  initial begin
    model.reset();

    // reset with commits presented
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // squash-all with nothing live
    rollback_at(0, 0, 1'b0);

    // random traffic
    repeat (CYCLES / 2) step();

    // full ring: every survivor kept, two commits, then a flush with commits
    fill_ring();
    repeat (4) step();
    fill_ring();
    rollback_at(RING, 0, 1'b1);
    fill_ring();
    rollback_at(RING, 2, 1'b1);
    fill_ring();
    rollback_at(2, 2, 1'b0);
    fill_ring();
    rollback_at(1, 1, 1'b1);
    fill_ring();
    rollback_at(0, 0, 1'b0);
    drain_ring();
    rollback_at(0, 0, 1'b0);

    // heavy recovery
    set_knobs(70, 40, 30);
    repeat (CYCLES / 8) step();

    // slow and fast drain around a full ring
    set_knobs(60, 10, 2);
    repeat (CYCLES / 8) step();
    set_knobs(30, 90, 2);
    repeat (CYCLES / 8) step();

    // reset in the middle of traffic, then the stale commits again
    set_knobs(60, 50, 5);
    repeat (200) step();
    reset_in_traffic(3);
    repeat (CYCLES / 8) step();
    fill_ring();
    reset_in_traffic(1);
    repeat (CYCLES / 8) step();

    $display("seen: %0d full, %0d double takes, %0d full keeps, %0d squash-alls of live tags,",
             seen_full, seen_two_takes, seen_keep_all_full, seen_keep_none_live);
    $display(
        "      %0d squash-alls when empty, %0d rollbacks at the takes, %0d fixes of committing",
        seen_keep_none_empty, seen_takes_in_rollback, seen_fix_committing);
    $display("      %0d stale commits, %0d out of order, %0d lone slot 1, %0d held commits,",
             seen_stale_commit, seen_out_of_order, seen_lone_second, seen_held_commit);
    $display("      %0d head wraps, %0d T1 pairs, %0d resets in traffic", seen_head_wrap,
             seen_t1_pair, seen_reset_traffic);
    expect_int("ring full seen", seen_full > 0, 1);
    expect_int("double takes seen", seen_two_takes > 0, 1);
    expect_int("full keep seen", seen_keep_all_full > 0, 1);
    expect_int("squash-all of live tags seen", seen_keep_none_live > 0, 1);
    expect_int("squash-all when empty seen", seen_keep_none_empty > 0, 1);
    expect_int("rollback at the takes seen", seen_takes_in_rollback > 0, 1);
    expect_int("fix of a committing branch seen", seen_fix_committing > 0, 1);
    expect_int("stale commit seen", seen_stale_commit > 0, 1);
    expect_int("out-of-order slot 1 seen", seen_out_of_order > 0, 1);
    expect_int("lone slot 1 seen", seen_lone_second > 0, 1);
    expect_int("held commit seen", seen_held_commit > 0, 1);
    expect_int("head wrap seen", seen_head_wrap > 0, 1);
    expect_int("T1 pair seen", seen_t1_pair > 0, 1);

    if (errors == 0) begin
      $display("TEST PASSED: %0d checks over %0d cycles, ring of %0d", checks, cycle, RING);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
