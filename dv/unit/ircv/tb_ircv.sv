module tb_ircv;

  parameter integer T0_W = 9;
  parameter integer NT = 4;
  parameter integer TAB_W = 8;
  parameter integer RING_W = 5;
  parameter integer UQ_W = 3;
  parameter integer CYCLES = 20000;

  /* verilator lint_off UNUSEDPARAM */
  `include "pn_itp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OLD_N = SLOTS + 1;

  typedef logic [HIST_W-1:0] hist_t;
  typedef logic [FOLD_W-1:0] fold_t;
  typedef logic [CKPT_W-1:0] ckpt_t;
  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [TGT_W-1:0] target_t;
  typedef logic [TAG_W-1:0] tag_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [SLOTS-1:0] pn_ires_valid = '0;
  logic [SLOTS*TAG_W-1:0] pn_ires_tag = '0;
  logic [SLOTS*TGT_W-1:0] pn_ires_target = '0;
  logic [SLOTS-1:0] pn_ires_redirect = '0;
  logic pn_isqa_valid = 1'b0;
  logic pn_isqa_all = 1'b0;
  logic [TAG_W-1:0] pn_isqa_tag = '0;
  logic pn_iflush = 1'b0;
  logic pn_itab_sweep = 1'b0;
  logic [PTR_W-1:0] pn_itrk_head_q = '0;
  logic [PTR_W-1:0] pn_itrk_occ_q = '0;
  logic [RING-1:0] pn_itrk_live_q = '0;
  logic [SLOTS-1:0] pn_itrk_cmt_take = '0;
  logic [SLOTS*CKPT_W-1:0] pn_itrk_res_ckpt = '0;
  logic [CKPT_W-1:0] pn_itrk_sqa_ckpt = '0;
  logic [CHUNK_W-1:0] pn_itrk_sqa_final = '0;
  logic [OLD_N*CKPT_W-1:0] pn_itrk_old_ckpt = '0;
  logic pn_ireq_ind_p1 = 1'b0;
  logic [CHUNK_W-1:0] pn_itab_chunk_p1 = '0;
  logic [HIST_W-1:0] pn_iupd_cph_q = '0;

  wire [HIST_W-1:0] pn_ircv_sph_q;
  wire [FOLD_W-1:0] pn_ircv_fold_q;
  wire [FOLD_W-1:0] pn_ircv_fold_d;
  wire pn_ircv_rollback;
  wire [PTR_W-1:0] pn_ircv_keep;
  wire pn_ircv_room;
  wire pn_ircv_fix_valid;
  wire [TAG_W-1:0] pn_ircv_fix_tag;
  wire [CHUNK_W-1:0] pn_ircv_fix_chunk;

  pn_ircv #(
      .T0_W  (T0_W),
      .NT    (NT),
      .TAB_W (TAB_W),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_ircv (
      .clk              (clk),
      .rst_n            (rst_n),
      .pn_ires_valid    (pn_ires_valid),
      .pn_ires_tag      (pn_ires_tag),
      .pn_ires_target   (pn_ires_target),
      .pn_ires_redirect (pn_ires_redirect),
      .pn_isqa_valid    (pn_isqa_valid),
      .pn_isqa_all      (pn_isqa_all),
      .pn_isqa_tag      (pn_isqa_tag),
      .pn_iflush        (pn_iflush),
      .pn_itab_sweep    (pn_itab_sweep),
      .pn_itrk_head_q   (pn_itrk_head_q),
      .pn_itrk_occ_q    (pn_itrk_occ_q),
      .pn_itrk_live_q   (pn_itrk_live_q),
      .pn_itrk_cmt_take (pn_itrk_cmt_take),
      .pn_itrk_res_ckpt (pn_itrk_res_ckpt),
      .pn_itrk_sqa_ckpt (pn_itrk_sqa_ckpt),
      .pn_itrk_sqa_final(pn_itrk_sqa_final),
      .pn_itrk_old_ckpt (pn_itrk_old_ckpt),
      .pn_ireq_ind_p1   (pn_ireq_ind_p1),
      .pn_itab_chunk_p1 (pn_itab_chunk_p1),
      .pn_iupd_cph_q    (pn_iupd_cph_q),
      .pn_ircv_sph_q    (pn_ircv_sph_q),
      .pn_ircv_fold_q   (pn_ircv_fold_q),
      .pn_ircv_fold_d   (pn_ircv_fold_d),
      .pn_ircv_rollback (pn_ircv_rollback),
      .pn_ircv_keep     (pn_ircv_keep),
      .pn_ircv_room     (pn_ircv_room),
      .pn_ircv_fix_valid(pn_ircv_fix_valid),
      .pn_ircv_fix_tag  (pn_ircv_fix_tag),
      .pn_ircv_fix_chunk(pn_ircv_fix_chunk)
  );

  always #5 clk = ~clk;

  // EVENTS OF ONE CYCLE
  class ircv_stim;
    bit [SLOTS-1:0] res_valid;
    tag_t res_tag[SLOTS];
    target_t res_target[SLOTS];
    bit [SLOTS-1:0] res_redirect;
    bit sqa_valid;
    bit sqa_all;
    tag_t sqa_tag;
    bit flush;
    bit sweep;
    int takes;
    bit ind_p1;
    chunk_t chunk_p1;
  endclass

  localparam int NONE = 0;
  localparam int REDIRECT = 1;
  localparam int SQUASH_AFTER = 2;
  localparam int SQUASH_ALL = 3;

  class ircv_expect;
    int kind;  // winning event
    int survivors;  // S of the winner
    tag_t tag;
    chunk_t chunk;
    bit rollback;
    int keep;
    bit room;
    bit fix_valid;
    hist_t sph_next;
  endclass

  // REFERENCE MODEL
  // Ring state as the tracker holds it, SPH and CPH, and the rules of the
  // specification for the winner and the history.
  class ircv_model;
    int head;  // oldest live tag, with the wrap bit
    int occ;
    hist_t ckpt[RING];
    chunk_t final_chunk[RING];
    hist_t sph;
    hist_t cph;
    bit flush_prev;

    function new();
      reset();
    endfunction

    function void reset();
      head = 0;
      occ = 0;
      sph = '0;
      cph = '0;
      flush_prev = 1'b0;
      for (int tag = 0; tag < RING; tag++) begin
        ckpt[tag] = random_hist();
        final_chunk[tag] = chunk_t'($urandom);
      end
    endfunction

    function hist_t random_hist();
      logic [HIST_W+31:0] value;
      for (int b = 0; b < HIST_W; b += 32) value[b+:32] = $urandom;
      return value[HIST_W-1:0];
    endfunction

    // HASHES
    function chunk_t chunk(target_t t);
      return t[7:0] ^ t[15:8] ^ t[23:16] ^ t[31:24] ^ {2'b00, t[37:32]};
    endfunction

    function hist_t shift(hist_t h, chunk_t c);
      return {h[HIST_W-CHUNK_W-1:0], c};
    endfunction

    function fold_t folds(hist_t h);
      fold_t f = '0;
      for (int k = 1; k <= NT; k++) begin
        logic [ TAB_W-1:0] index_fold = '0;
        logic [ITAG_W-1:0] tag_fold = '0;
        for (int i = 0; i < (1 << (k - 1)); i++) begin
          chunk_t c = h[i*CHUNK_W+:CHUNK_W];
          logic [TAB_W-1:0] narrow = '0;
          logic [TAB_W-1:0] rotated = '0;
          logic [ITAG_W-1:0] wide = '0;
          for (int b = 0; b < CHUNK_W; b++) narrow[b%TAB_W] ^= c[b];
          for (int b = 0; b < TAB_W; b++) rotated[(b+i)%TAB_W] = narrow[b];
          for (int b = 0; b < CHUNK_W; b++) wide[(b+3*i)%ITAG_W] = c[b];
          index_fold ^= rotated;
          tag_fold ^= wide;
        end
        f[(k-1)*TAB_W+:TAB_W] = index_fold;
        f[NT*TAB_W+(k-1)*ITAG_W+:ITAG_W] = tag_fold;
      end
      return f;
    endfunction

    // RING
    function int age(tag_t tag);
      return (int'(tag) - head + 2 * RING) % RING;
    endfunction

    function bit live(tag_t tag);
      return age(tag) < occ;
    endfunction

    function tag_t tag_at(int position);
      return tag_t'((head + position) % RING);
    endfunction

    function logic [RING-1:0] live_mask();
      logic [RING-1:0] mask = '0;
      for (int i = 0; i < occ; i++) mask[tag_at(i)] = 1'b1;
      return mask;
    endfunction

    function ckpt_t ckpt_word(tag_t tag);
      return {folds(ckpt[tag]), ckpt[tag]};
    endfunction

    // A new ring of n live entries is built backwards from SPH, so that each
    // checkpoint shifted by its final chunk is the next one and CPH is the
    // checkpoint of the oldest.
    function void reseed(int n, int new_head);
      hist_t h = sph;
      head = new_head;
      occ  = n;
      for (int tag = 0; tag < RING; tag++) begin
        ckpt[tag] = random_hist();
        final_chunk[tag] = chunk_t'($urandom);
      end
      for (int i = n - 1; i >= 0; i--) begin
        final_chunk[tag_at(i)] = h[CHUNK_W-1:0];
        ckpt[tag_at(i)] = {chunk_t'($urandom), h[HIST_W-1:CHUNK_W]};
        h = ckpt[tag_at(i)];
      end
      cph = h;
    endfunction

    // WINNER AND HISTORY
    function ircv_expect predict(ircv_stim s);
      ircv_expect e = new();
      e.kind = NONE;
      e.survivors = 0;
      e.tag = '0;
      e.chunk = '0;
      // The squash goes first, so that a redirect of equal S replaces it.
      if (s.sqa_valid && !s.sqa_all && live(s.sqa_tag)) begin
        e.kind = SQUASH_AFTER;
        e.survivors = age(s.sqa_tag) + 1;
        e.tag = s.sqa_tag;
      end
      if (s.sqa_valid && s.sqa_all && !s.sweep) begin
        e.kind = SQUASH_ALL;
        e.survivors = s.takes;
      end
      for (int port = 0; port < SLOTS; port++) begin
        if (s.res_valid[port] && s.res_redirect[port] && live(s.res_tag[port])) begin
          int survivors = age(s.res_tag[port]) + 1;
          if (e.kind == NONE || survivors < e.survivors ||
              (survivors == e.survivors && e.kind != REDIRECT)) begin
            e.kind = REDIRECT;
            e.survivors = survivors;
            e.tag = s.res_tag[port];
            e.chunk = chunk(s.res_target[port]);
          end
        end
      end

      e.rollback = s.flush || e.kind != NONE;
      e.keep = s.flush ? s.takes : e.survivors;
      e.fix_valid = !s.flush && e.kind == REDIRECT;
      e.room = !s.flush && !s.sweep && e.kind != NONE && e.survivors - s.takes <= RING - 1;

      if (flush_prev) begin
        e.sph_next = cph;
      end else if (s.flush) begin
        e.sph_next = sph;
      end else if (e.kind == REDIRECT) begin
        e.sph_next = shift(ckpt[e.tag], e.chunk);
      end else if (e.kind == SQUASH_AFTER) begin
        e.sph_next = shift(ckpt[e.tag], final_chunk[e.tag]);
      end else if (e.kind == SQUASH_ALL) begin
        e.sph_next = cph;
        for (int i = 0; i < s.takes; i++) e.sph_next = shift(e.sph_next, final_chunk[tag_at(i)]);
      end else if (s.ind_p1) begin
        e.sph_next = shift(sph, s.chunk_p1);
      end else begin
        e.sph_next = sph;
      end
      return e;
    endfunction

    // End of the cycle
    function void advance(ircv_stim s, ircv_expect e);
      if (e.fix_valid) final_chunk[e.tag] = e.chunk;
      for (int i = 0; i < s.takes; i++) begin
        cph  = shift(cph, final_chunk[tag_at(0)]);
        head = (head + 1) % (2 * RING);
        occ--;
      end
      if (s.flush) begin
        occ = 0;
      end else if (e.kind != NONE) begin
        occ = e.survivors - s.takes;
      end else if (s.ind_p1 && !flush_prev) begin
        ckpt[tag_at(occ)] = sph;
        final_chunk[tag_at(occ)] = s.chunk_p1;
        occ++;
      end
      sph = e.sph_next;
      flush_prev = s.flush;
    endfunction
  endclass

  // STIMULUS
  class ircv_gen;
    int res_pct = 25;
    int redirect_pct = 60;
    int stale_pct = 10;
    int sqa_pct = 10;
    int all_pct = 40;
    int tie_pct = 8;
    int take_pct = 50;
    int flush_per_mille = 15;
    int ind_pct = 50;
    int zero_chunk_pct = 20;
    int reseed_pct = 3;
    bit sweep = 1'b0;

    function int pick_occupancy();
      int roll = $urandom % 100;
      if (roll < 15) return 0;
      if (roll < 35) return RING;
      if (roll < 45) return RING - 1;
      return $urandom % (RING + 1);
    endfunction

    // A live tag that does not squash a commit of the cycle, or now and then
    // a tag that is not live
    function tag_t pick_tag(ircv_model m, int takes);
      int low = (takes > 0) ? takes - 1 : 0;
      int roll = $urandom % 100;
      if (m.occ == 0) return tag_t'($urandom);
      if (m.occ < RING && roll < stale_pct) return m.tag_at(m.occ + $urandom % (RING - m.occ));
      roll = $urandom % 100;
      if (roll < 20) return m.tag_at(low);
      if (roll < 40) return m.tag_at(m.occ - 1);
      return m.tag_at(low + $urandom % (m.occ - low));
    endfunction

    function ircv_stim next(ircv_model m);
      ircv_stim   s = new();
      ircv_expect e;

      if (sweep) begin
        if (m.occ != 0 && !m.flush_prev) m.reseed(0, $urandom % (2 * RING));
      end else if (!m.flush_prev && $urandom % 100 < reseed_pct) begin
        m.reseed(pick_occupancy(), $urandom % (2 * RING));
      end
      s.sweep = sweep;

      // commits
      s.takes = 0;
      if (!sweep && m.occ > 0 && $urandom % 100 < take_pct) begin
        s.takes = (m.occ >= 2 && $urandom % 2 == 1) ? 2 : 1;
      end

      // resolutions
      for (int port = 0; port < SLOTS; port++) begin
        s.res_valid[port] = ($urandom % 100 < res_pct);
        s.res_redirect[port] = ($urandom % 100 < redirect_pct);
        s.res_tag[port] = pick_tag(m, s.takes);
        s.res_target[port] = {$urandom, $urandom};
      end
      if (&s.res_valid && s.res_tag[0] == s.res_tag[1]) s.res_valid[$urandom%SLOTS] = 1'b0;

      // squash-after
      s.sqa_valid = ($urandom % 100 < sqa_pct);
      s.sqa_all   = ($urandom % 100 < all_pct);
      s.sqa_tag   = pick_tag(m, s.takes);

      // ties
      if ($urandom % 100 < tie_pct) begin
        int port = $urandom % SLOTS;
        if (s.takes > 0 && $urandom % 2 == 1) begin
          // redirect of the youngest committing branch beside squash-all
          s.sqa_valid = 1'b1;
          s.sqa_all = 1'b1;
          s.res_tag[port] = m.tag_at(s.takes - 1);
        end else if (m.occ > 0) begin
          s.sqa_valid = 1'b1;
          s.sqa_all = 1'b0;
          s.res_tag[port] = s.sqa_tag;
        end
        s.res_valid[port] = 1'b1;
        s.res_redirect[port] = 1'b1;
        if (s.res_valid[1-port] && s.res_tag[1-port] == s.res_tag[port]) s.res_valid[1-port] = 1'b0;
      end

      s.flush = ($urandom % 1000 < flush_per_mille);

      // block in P1
      s.ind_p1 = !sweep && ($urandom % 100 < ind_pct);
      s.chunk_p1 = ($urandom % 100 < zero_chunk_pct) ? '0 : chunk_t'($urandom);
      e = m.predict(s);
      if (!e.rollback && m.occ - s.takes >= RING) s.ind_p1 = 1'b0;
      return s;
    endfunction
  endclass

  ircv_model model;
  ircv_gen gen;

  // CHECKS
  int cycle = 0;
  int errors = 0;
  int checks = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic expect_value(input string what, input logic [127:0] seen,
                              input logic [127:0] expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s seen %0h expected %0h", what, seen, expected));
  endtask

  // COVERAGE
  int seen_tie_sqa = 0;
  int seen_tie_all = 0;
  int seen_two_older[SLOTS];
  int seen_all_takes[SLOTS+1];
  int seen_all_empty = 0;
  int seen_all_drained = 0;
  int seen_sqa_win = 0;
  int seen_flush_events = 0;
  int seen_flush_twice = 0;
  int seen_after_flush_events = 0;
  int seen_shift = 0;
  int seen_no_room = 0;
  int seen_full_room = 0;
  int seen_youngest_commit_room = 0;
  int seen_stale = 0;
  int seen_sweep_all = 0;

  task automatic cover_cycle(input ircv_stim s, input ircv_expect e);
    int ages[SLOTS];
    bit both = 1'b1;
    for (int port = 0; port < SLOTS; port++) begin
      ages[port] = model.age(s.res_tag[port]);
      both &= s.res_valid[port] && s.res_redirect[port] && model.live(s.res_tag[port]);
      if (s.res_valid[port] && s.res_redirect[port] && !model.live(s.res_tag[port])) seen_stale++;
    end
    if (both) seen_two_older[(ages[0]<ages[1])?0 : 1]++;
    if (e.kind == REDIRECT && s.sqa_valid && !s.sqa_all && model.live(
            s.sqa_tag
        ) && model.age(
            s.sqa_tag
        ) + 1 == e.survivors)
      seen_tie_sqa++;
    if (e.kind == REDIRECT && s.sqa_valid && s.sqa_all && !s.sweep && s.takes == e.survivors)
      seen_tie_all++;
    if (!s.flush && !model.flush_prev && e.kind == SQUASH_ALL) begin
      seen_all_takes[s.takes]++;
      if (model.occ == 0) seen_all_empty++;
      if (model.occ == s.takes && s.takes > 0) seen_all_drained++;
    end
    if (!s.flush && e.kind == SQUASH_AFTER) seen_sqa_win++;
    if (s.flush && e.kind != NONE) seen_flush_events++;
    if (s.flush && model.flush_prev) seen_flush_twice++;
    if (model.flush_prev && (e.kind != NONE || s.ind_p1)) seen_after_flush_events++;
    if (!s.flush && !model.flush_prev && e.kind == NONE && s.ind_p1) seen_shift++;
    if (!s.flush && e.kind != NONE && !e.room) seen_no_room++;
    if (!s.flush && e.kind != NONE && e.room && model.occ == RING) seen_full_room++;
    if (!s.flush && e.kind != NONE && e.room && e.survivors == RING) seen_youngest_commit_room++;
    if (s.sweep && s.sqa_valid && s.sqa_all) seen_sweep_all++;
  endtask

  // CYCLE
  task automatic drive(input ircv_stim s);
    pn_ires_valid = s.res_valid;
    pn_ires_redirect = s.res_redirect;
    for (int port = 0; port < SLOTS; port++) begin
      pn_ires_tag[port*TAG_W+:TAG_W] = s.res_tag[port];
      pn_ires_target[port*TGT_W+:TGT_W] = s.res_target[port];
      pn_itrk_res_ckpt[port*CKPT_W+:CKPT_W] = model.ckpt_word(s.res_tag[port]);
    end
    pn_isqa_valid = s.sqa_valid;
    pn_isqa_all = s.sqa_all;
    pn_isqa_tag = s.sqa_tag;
    pn_itrk_sqa_ckpt = model.ckpt_word(s.sqa_tag);
    pn_itrk_sqa_final = model.final_chunk[s.sqa_tag];
    pn_iflush = s.flush;
    pn_itab_sweep = s.sweep;
    pn_itrk_head_q = PTR_W'(model.head);
    pn_itrk_occ_q = PTR_W'(model.occ);
    pn_itrk_live_q = model.live_mask();
    for (int slot = 0; slot < SLOTS; slot++) pn_itrk_cmt_take[slot] = (slot < s.takes);
    for (int i = 0; i < OLD_N; i++)
      pn_itrk_old_ckpt[i*CKPT_W+:CKPT_W] = model.ckpt_word(model.tag_at(i));
    pn_ireq_ind_p1 = s.ind_p1;
    pn_itab_chunk_p1 = s.chunk_p1;
    pn_iupd_cph_q = model.cph;
  endtask

  task automatic step();
    ircv_stim   s;
    ircv_expect e;

    @(negedge clk);
    cycle++;

    // registered history
    expect_value("sph", pn_ircv_sph_q, model.sph);
    expect_value("folds", pn_ircv_fold_q, model.folds(model.sph));

    s = gen.next(model);
    e = model.predict(s);
    drive(s);
    #1;

    // outputs of the cycle
    expect_value("rollback", pn_ircv_rollback, e.rollback);
    if (e.rollback) expect_value("keep", pn_ircv_keep, e.keep);
    expect_value("room", pn_ircv_room, e.room);
    expect_value("fix valid", pn_ircv_fix_valid, e.fix_valid);
    if (e.fix_valid) begin
      expect_value("fix tag", pn_ircv_fix_tag, e.tag);
      expect_value("fix chunk", pn_ircv_fix_chunk, e.chunk);
    end
    expect_value("next folds", pn_ircv_fold_d, model.folds(e.sph_next));

    cover_cycle(s, e);
    model.advance(s, e);
  endtask

  // Asynchronous reset in the middle of a cycle, with traffic still presented
  task automatic reset_block(input int cycles);
    ircv_stim s;
    @(negedge clk);
    #2 rst_n = 1'b0;
    #1;
    expect_value("sph at reset", pn_ircv_sph_q, '0);
    expect_value("folds at reset", pn_ircv_fold_q, '0);
    gen.sweep = 1'b1;
    repeat (cycles) begin
      @(negedge clk);
      s = gen.next(model);
      drive(s);
      #1;
      expect_value("sph in reset", pn_ircv_sph_q, '0);
      expect_value("folds in reset", pn_ircv_fold_q, '0);
    end
    model.reset();
    @(negedge clk);
    rst_n = 1'b1;
    pn_iflush = 1'b0;
  endtask

  task automatic run(input string name, input int cycles);
    int errors_at_start = errors;
    repeat (cycles) step();
    $display("%s: %0d cycles, %0d errors", name, cycles, errors - errors_at_start);
  endtask

  // SEQUENCE
  initial begin
    #1 rst_n = 1'b0;
    model = new();
    gen   = new();
    foreach (seen_two_older[i]) seen_two_older[i] = 0;
    foreach (seen_all_takes[i]) seen_all_takes[i] = 0;

    reset_block(3);
    gen.sweep   = 1'b1;
    gen.sqa_pct = 40;
    gen.all_pct = 70;
    run("sweep", 150);
    gen.sweep   = 1'b0;

    gen.sqa_pct = 10;
    gen.all_pct = 40;
    run("random", CYCLES);

    // dense recoveries with ties
    gen.res_pct = 70;
    gen.sqa_pct = 40;
    gen.tie_pct = 30;
    gen.reseed_pct = 20;
    run("dense", CYCLES / 2);

    // streams of P1 shifts
    gen.res_pct = 0;
    gen.sqa_pct = 0;
    gen.tie_pct = 0;
    gen.flush_per_mille = 0;
    gen.reseed_pct = 0;
    gen.ind_pct = 90;
    run("shift", CYCLES / 4);

    // flushes, often back to back
    gen.res_pct = 30;
    gen.sqa_pct = 20;
    gen.tie_pct = 8;
    gen.flush_per_mille = 300;
    gen.reseed_pct = 5;
    gen.ind_pct = 50;
    run("flush", CYCLES / 4);
    gen.flush_per_mille = 15;

    // reset in mid-traffic, then the sweep and traffic again
    reset_block(4);
    gen.sweep = 1'b1;
    run("sweep again", 150);
    gen.sweep = 1'b0;
    run("random again", CYCLES / 2);

    $display("seen: ties with squash-after %0d, with squash-all %0d, two redirects %0d/%0d",
             seen_tie_sqa, seen_tie_all, seen_two_older[0], seen_two_older[1]);
    $display("      squash-all with 0/1/2 takes %0d/%0d/%0d, nothing live %0d, all live taken %0d",
             seen_all_takes[0], seen_all_takes[1], seen_all_takes[2], seen_all_empty,
             seen_all_drained);
    $display("      squash-after wins %0d, flush over events %0d, flush twice %0d", seen_sqa_win,
             seen_flush_events, seen_flush_twice);
    $display("      events after a flush %0d, shifts %0d, no room %0d, full ring with room %0d",
             seen_after_flush_events, seen_shift, seen_no_room, seen_full_room);
    $display("      youngest of a full ring kept beside a commit %0d", seen_youngest_commit_room);
    $display("      stale redirects %0d, squash-all in the sweep %0d", seen_stale, seen_sweep_all);
    expect_value("tie with squash-after seen", seen_tie_sqa > 0, 1'b1);
    expect_value("tie with squash-all seen", seen_tie_all > 0, 1'b1);
    expect_value("older redirect on port 0 seen", seen_two_older[0] > 0, 1'b1);
    expect_value("older redirect on port 1 seen", seen_two_older[1] > 0, 1'b1);
    for (int takes = 0; takes <= SLOTS; takes++)
    expect_value($sformatf("squash-all with %0d takes seen", takes), seen_all_takes[takes] > 0,
                 1'b1);
    expect_value("squash-all with nothing live seen", seen_all_empty > 0, 1'b1);
    expect_value("squash-all with every live entry taken seen", seen_all_drained > 0, 1'b1);
    expect_value("squash-after win seen", seen_sqa_win > 0, 1'b1);
    expect_value("flush over events seen", seen_flush_events > 0, 1'b1);
    expect_value("flush twice seen", seen_flush_twice > 0, 1'b1);
    expect_value("events after a flush seen", seen_after_flush_events > 0, 1'b1);
    expect_value("shift seen", seen_shift > 0, 1'b1);
    expect_value("winner without room seen", seen_no_room > 0, 1'b1);
    expect_value("full ring with room seen", seen_full_room > 0, 1'b1);
    expect_value("youngest kept beside a commit seen", seen_youngest_commit_room > 0, 1'b1);
    expect_value("stale redirect seen", seen_stale > 0, 1'b1);
    expect_value("squash-all in the sweep seen", seen_sweep_all > 0, 1'b1);

    if (errors == 0) begin
      $display("TEST PASSED: %0d checks over %0d cycles", checks, cycle);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
