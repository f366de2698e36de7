`timescale 1ns / 1ps

package tb_iupd_pkg;
`ifdef TB_IUPD_SMALL
  localparam integer T0_W = 3;
  localparam integer NT = 2;
  localparam integer TAB_W = 3;
  localparam integer RING_W = 2;
  localparam integer UQ_W = 2;
`else
  localparam integer T0_W = 9;
  localparam integer NT = 4;
  localparam integer TAB_W = 8;
  localparam integer RING_W = 5;
  localparam integer UQ_W = 3;
`endif
  `include "pn_itp_params.vh"
  localparam integer CTR_TOP = (1 << CTR_W) - 1;
  localparam integer LEVEL_TOP = UQ - 2;  // deepest queue the commit credits allow
endpackage

import tb_iupd_pkg::*;

interface iupd_if (
    input logic clk
);
  logic rst_n;
  logic [SLOTS-1:0] pn_icmt_valid;
  logic pn_icmt_ready;
  logic [SLOTS*TGT_W-1:0] pn_icmt_target;
  logic [SLOTS*TAG_W-1:0] pn_icmt_tag;
  logic pn_icsr_enable;
  logic pn_itab_sweep;
  logic [SLOTS-1:0] pn_itrk_cmt_take;
  logic [SLOTS*CHUNK_W-1:0] pn_itrk_cmt_final;
  logic pn_ircv_fix_valid;
  logic [TAG_W-1:0] pn_ircv_fix_tag;
  logic [CHUNK_W-1:0] pn_ircv_fix_chunk;
  logic [SLOTS*REC_W-1:0] pn_itrk_rec_t1;
  logic [SLOTS*FOLD_W-1:0] pn_itrk_fold_t1;
  logic [NT-1:0] pn_itab_u;
  logic [SLOTS*TAG_W-1:0] pn_iupd_cmt_tag_t1;
  logic [HIST_W-1:0] pn_iupd_cph_q;
  logic pn_iupd_t0_we;
  logic [T0_W-1:0] pn_iupd_t0_index;
  logic [T0E_W-1:0] pn_iupd_t0_wdata;
  logic [NT*TAB_W-1:0] pn_iupd_index;
  logic [NT-1:0] pn_iupd_we;
  logic [NT*TABE_W-1:0] pn_iupd_wdata;
  logic [NT-1:0] pn_iupd_u_we;
  logic [NT-1:0] pn_iupd_u_wdata;
  logic [SLOTS-1:0] pn_iupd_misp_t1;
  logic [UQ_W:0] pn_iupd_level_q;
endinterface

// PREDICTION RECORD
// Level coding as in the record: 0 none, 1 T0, k + 1 for Tk.
class iupd_record;
  logic [PC_W-1:0] pc;
  int prov;
  int alt;
  logic [TGT_W-1:0] prov_target;
  logic [TGT_W-1:0] alt_target;
  int prov_ctr;
  bit hit;
  logic [TAB_W-1:0] index_fold[NT];
  logic [ITAG_W-1:0] tag_fold[NT];

  function logic [REC_W-1:0] pack();
    logic [REC_W-1:0] rec;
    rec = '0;
    rec[REC_PC+:PC_W] = pc;
    rec[REC_PROV+:LVL_W] = LVL_W'(prov);
    rec[REC_ALT+:LVL_W] = LVL_W'(alt);
    rec[REC_PTGT+:TGT_W] = prov_target;
    rec[REC_PCTR+:CTR_W] = CTR_W'(prov_ctr);
    rec[REC_ATGT+:TGT_W] = alt_target;
    rec[REC_HIT] = hit;
    return rec;
  endfunction

  function logic [FOLD_W-1:0] pack_fold();
    logic [FOLD_W-1:0] fold;
    for (int k = 0; k < NT; k++) begin
      fold[k*TAB_W+:TAB_W] = index_fold[k];
      fold[NT*TAB_W+k*ITAG_W+:ITAG_W] = tag_fold[k];
    end
    return fold;
  endfunction
endclass

// A commit as the core offers it, with the record its tag holds
class iupd_commit;
  int tag;
  bit live;
  logic [TGT_W-1:0] actual;
  iupd_record rec;
endclass

// One update, formed at the end of T1
class iupd_update;
  iupd_record rec;
  logic [TGT_W-1:0] actual;
  int t0_index;
  int index[NT];
  int tag[NT];
  bit prov_right;
  bit alt_right;
  bit answer_right;
  int seq;
endclass

// Writes of one applied update
class iupd_writes;
  bit t0_we;
  int t0_index;
  logic [T0E_W-1:0] t0_wdata;
  bit [NT-1:0] we;
  logic [TABE_W-1:0] wdata[NT];
  bit [NT-1:0] u_we;
  bit [NT-1:0] u_wdata;
  int allocated;  // tables allocated, at most two
  bit cleared;
endclass

// MODEL
// Training rules, update queue, CPH and commit credits
class iupd_model;
  iupd_update queue[$];
  bit u_bits[NT][1<<TAB_W];
  logic [HIST_W-1:0] cph;
  bit ready_reg;
  int pushed;

  function void reset();
    queue.delete();
    cph = '0;
    ready_reg = 1'b0;
  endfunction

  // fold_w(x): XOR of the w-bit fields of x from bit 0 up
  function int fold(logic [63:0] value, int bits, int width);
    int result = 0;
    for (int start = 0; start < bits; start += width) begin
      logic [63:0] field = value >> start;
      if (bits - start < width) field &= (64'd1 << (bits - start)) - 1;
      result ^= int'(field & ((64'd1 << width) - 1));
    end
    return result;
  endfunction

  function iupd_update form(iupd_record rec, logic [TGT_W-1:0] actual);
    iupd_update x = new();
    int used_target_is_alt;
    x.rec = rec;
    x.actual = actual;
    x.t0_index = fold(64'(rec.pc), PC_W, T0_W);
    for (int k = 0; k < NT; k++) begin
      x.index[k] = fold(64'(rec.pc), PC_W, TAB_W) ^ int'(rec.index_fold[k]);
      x.tag[k]   = fold(64'(rec.pc) >> TAB_W, PC_W - TAB_W, ITAG_W) ^ int'(rec.tag_fold[k]);
    end
    x.prov_right = rec.prov_target == actual;
    x.alt_right = rec.alt != 0 && rec.alt_target == actual;
    used_target_is_alt = rec.prov >= 2 && rec.prov_ctr == 0 && rec.alt != 0;
    x.answer_right = rec.hit && (used_target_is_alt ? x.alt_right : x.prov_right);
    return x;
  endfunction

  function iupd_writes writes(iupd_update x, bit [NT-1:0] u);
    iupd_writes w = new();
    iupd_record rec = x.rec;
    int ctr = rec.prov_ctr;
    logic [TGT_W-1:0] target = rec.prov_target;
    int first;

    // provider step
    if (rec.prov == 0) begin
      ctr = 0;
      target = x.actual;
    end else if (x.prov_right) begin
      ctr = ctr == CTR_TOP ? CTR_TOP : ctr + 1;
    end else if (ctr == 0) begin
      target = x.actual;
    end else begin
      ctr = ctr - 1;
    end

    w.t0_index = x.t0_index;
    if (rec.prov <= 1) begin
      w.t0_we = 1'b1;
      w.t0_wdata = {1'b1, CTR_W'(ctr), target};
    end else begin
      int k = rec.prov - 2;
      w.we[k] = 1'b1;
      w.wdata[k] = {1'b1, ITAG_W'(x.tag[k]), CTR_W'(ctr), target};
      if (x.prov_right && !x.alt_right) begin
        w.u_we[k] = 1'b1;
        w.u_wdata[k] = 1'b1;
      end else if (!x.prov_right && x.alt_right) begin
        w.u_we[k] = 1'b1;
      end
    end

    // allocation in the two shortest longer tables with u clear
    first = rec.prov >= 2 ? rec.prov - 1 : 0;
    if (!x.answer_right && first < NT) begin
      for (int k = first; k < NT && w.allocated < 2; k++) begin
        if (!u[k]) begin
          w.we[k] = 1'b1;
          w.wdata[k] = {1'b1, ITAG_W'(x.tag[k]), CTR_W'(0), x.actual};
          w.u_we[k] = 1'b1;
          w.allocated++;
        end
      end
      if (w.allocated == 0) begin
        for (int k = first; k < NT; k++) w.u_we[k] = 1'b1;
        w.cleared = 1'b1;
      end
    end
    return w;
  endfunction

  function void write_u(iupd_update x, iupd_writes w);
    for (int k = 0; k < NT; k++) if (w.u_we[k]) u_bits[k][x.index[k]] = w.u_wdata[k];
  endfunction

  function void fill_u(int percent);
    for (int k = 0; k < NT; k++) begin
      for (int i = 0; i < (1 << TAB_W); i++) u_bits[k][i] = $urandom_range(99, 0) < percent;
    end
  endfunction

  function void shift_cph(logic [CHUNK_W-1:0] chunk);
    cph = {cph[HIST_W-CHUNK_W-1:0], chunk};
  endfunction
endclass

// ENVIRONMENT
class iupd_env;
  virtual iupd_if vif;
  iupd_model model;

  int cycle;
  int checks;
  int errors;

  // phase settings
  int offer_pct;
  int pair_pct;
  int hold_pct;
  int stale_pct;
  int enable_pct;
  int fix_pct;
  int hit_pct;
  int right_pct;
  int alt_right_pct;
  int collide_pct;
  int prov_none_pct;
  int prov_t0_pct;
  int sweep_left;
  bit reset_now;
  bit enable_now;

  // tracker side
  int head;
  iupd_record ring[RING];
  iupd_commit offer[SLOTS];
  bit [SLOTS-1:0] offer_valid;
  bit [SLOTS-1:0] take;
  iupd_commit in_t1[$];
  logic [SLOTS*CHUNK_W-1:0] finals;
  logic [TGT_W-1:0] target_pool[4];
  logic [PC_W-1:0] pc_pool[3];
  logic [TAB_W-1:0] fold_pool[3][NT];
  logic [ITAG_W-1:0] tag_fold_pool[3][NT];

  // coverage
  int cov_ctr_zero_wrong;
  int cov_ctr_top_right;
  int cov_clear;
  int cov_alloc;
  int cov_alloc_two;
  int cov_top_no_alloc;
  int cov_prov_none;
  int cov_prov_t0;
  int cov_u_set;
  int cov_u_clear;
  int cov_u_hold;
  int cov_used_alt;
  int cov_no_hit;
  int cov_credit_stall;
  int cov_two_pushes;
  int cov_disabled;
  int cov_fix;
  int cov_deepest;
  int cov_same_entry;
  int cov_hold;
  int cov_reset_busy;
  int last_index[NT];

  function new(virtual iupd_if vif);
    this.vif = vif;
    model = new();
    model.reset();
    model.fill_u(30);
    enable_now = 1'b1;
    hold_pct = 70;
    stale_pct = 5;
    fix_pct = 10;
    hit_pct = 85;
    right_pct = 40;
    alt_right_pct = 30;
    collide_pct = 0;
    prov_none_pct = 15;
    prov_t0_pct = 15;
    foreach (target_pool[i]) target_pool[i] = random_bits(TGT_W);
    foreach (pc_pool[i]) pc_pool[i] = random_bits(PC_W);
    foreach (fold_pool[i, k]) fold_pool[i][k] = random_bits(TAB_W);
    foreach (tag_fold_pool[i, k]) tag_fold_pool[i][k] = random_bits(ITAG_W);
    foreach (ring[t]) ring[t] = new_record();
    foreach (last_index[k]) last_index[k] = -1;
  endfunction

  function void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function logic [63:0] random_bits(int width);
    logic [63:0] value = {$urandom(), $urandom()};
    return width >= 64 ? value : value & ((64'd1 << width) - 1);
  endfunction

  // STIMULUS
  function logic [TGT_W-1:0] random_target();
    if ($urandom_range(99, 0) < 50) return target_pool[$urandom_range(3, 0)];
    return random_bits(TGT_W);
  endfunction

  function iupd_record new_record();
    iupd_record r = new();
    int pick = $urandom_range(99, 0);
    bit collide = $urandom_range(99, 0) < collide_pct;
    int pool = $urandom_range(2, 0);
    r.pc = collide ? pc_pool[pool] : random_bits(PC_W);
    for (int k = 0; k < NT; k++) begin
      r.index_fold[k] = collide ? fold_pool[pool][k] : random_bits(TAB_W);
      r.tag_fold[k]   = collide ? tag_fold_pool[pool][k] : random_bits(ITAG_W);
    end
    if (pick < prov_none_pct) r.prov = 0;
    else if (pick < prov_none_pct + prov_t0_pct) r.prov = 1;
    else r.prov = $urandom_range(NT + 1, 2);
    // alternate: none, T0 or a shorter tagged table
    r.alt = 0;
    if (r.prov >= 2 && $urandom_range(2, 0) != 0) r.alt = $urandom_range(r.prov - 1, 1);
    case ($urandom_range(
        3, 0
    ))
      0: r.prov_ctr = 0;
      1: r.prov_ctr = CTR_TOP;
      default: r.prov_ctr = $urandom_range(CTR_TOP, 0);
    endcase
    r.hit = r.prov != 0 && $urandom_range(99, 0) < hit_pct;
    r.prov_target = random_target();
    r.alt_target = random_target();
    return r;
  endfunction

  function iupd_commit new_commit(int tag, bit live);
    iupd_commit c = new();
    int pick = $urandom_range(99, 0);
    c.tag  = tag;
    c.live = live;
    c.rec  = new_record();
    if (pick < right_pct) c.actual = c.rec.prov_target;
    else if (pick < right_pct + alt_right_pct) c.actual = c.rec.alt_target;
    else c.actual = random_target();
    return c;
  endfunction

  // Slot 1 offers the next tag, or a stale one now and then.
  function void plan_commit();
    bit keep = offer_valid[0] && take == '0 && $urandom_range(99, 0) < hold_pct;
    if (keep) begin
      cov_hold++;
    end else begin
      offer_valid = '0;
      if ($urandom_range(99, 0) < offer_pct) begin
        offer_valid = $urandom_range(99, 0) < pair_pct ? 2'b11 : 2'b01;
      end
      for (int s = 0; s < SLOTS; s++) begin
        bit stale = $urandom_range(99, 0) < stale_pct;
        int tag = stale ? (head + RING - 1 - s) % RING : (head + s) % RING;
        offer[s] = new_commit(tag, !stale);
      end
    end
    take[0] = offer_valid[0] && model.ready_reg && sweep_left == 0 && offer[0].live && !reset_now;
    take[1] = take[0] && offer_valid[1] && offer[1].live;
    for (int s = 0; s < SLOTS; s++) begin
      vif.pn_icmt_tag[s*TAG_W+:TAG_W] = TAG_W'(offer[s].tag);
      vif.pn_icmt_target[s*TGT_W+:TGT_W] = offer[s].actual;
      finals[s*CHUNK_W+:CHUNK_W] = random_bits(CHUNK_W);
    end
    vif.pn_icmt_valid = offer_valid;
    vif.pn_itrk_cmt_take = take;
    vif.pn_itrk_cmt_final = finals;
    vif.pn_ircv_fix_valid = $urandom_range(99, 0) < fix_pct;
    case ($urandom_range(
        4, 0
    ))
      0, 1: vif.pn_ircv_fix_tag = TAG_W'(offer[0].tag);
      2, 3: vif.pn_ircv_fix_tag = TAG_W'(offer[1].tag);
      default: vif.pn_ircv_fix_tag = TAG_W'($urandom_range(RING - 1, 0));
    endcase
    vif.pn_ircv_fix_chunk = random_bits(CHUNK_W);
  endfunction

  function void plan_csr();
    if ($urandom_range(99, 0) < enable_pct) enable_now = !enable_now;
    vif.pn_icsr_enable = enable_now;
    vif.pn_itab_sweep  = reset_now || sweep_left > 0;
  endfunction

  // The tracker reads the ring at the unit's own T1 tags, and the u flops at
  // its own index.
  function void drive_reads();
    for (int s = 0; s < SLOTS; s++) begin
      int tag = int'(vif.pn_iupd_cmt_tag_t1[s*TAG_W+:TAG_W]);
      vif.pn_itrk_rec_t1[s*REC_W+:REC_W] = ring[tag].pack();
      vif.pn_itrk_fold_t1[s*FOLD_W+:FOLD_W] = ring[tag].pack_fold();
    end
    for (int k = 0; k < NT; k++) begin
      vif.pn_itab_u[k] = model.u_bits[k][int'(vif.pn_iupd_index[k*TAB_W+:TAB_W])];
    end
  endfunction

  // REGISTERED OUTPUTS
  function void check_registered();
    check(vif.pn_iupd_level_q === (UQ_W + 1)'(model.queue.size()), $sformatf(
          "level %0d, expected %0d", vif.pn_iupd_level_q, model.queue.size()));
    check(vif.pn_iupd_cph_q === model.cph, $sformatf(
          "CPH %h, expected %h", vif.pn_iupd_cph_q, model.cph));
    foreach (in_t1[s]) begin
      check(int'(vif.pn_iupd_cmt_tag_t1[s*TAG_W+:TAG_W]) == in_t1[s].tag, $sformatf(
            "T1 tag of slot %0d is %0d, expected %0d",
            s,
            vif.pn_iupd_cmt_tag_t1[s*TAG_W+:TAG_W],
            in_t1[s].tag
            ));
    end
    if (model.queue.size() >= LEVEL_TOP) cov_deepest++;
  endfunction

  // COMBINATIONAL OUTPUTS
  function void check_outputs();
    bit ready_exp = model.ready_reg && sweep_left == 0;
    bit [SLOTS-1:0] misp_exp = '0;
    check(vif.pn_icmt_ready === ready_exp, $sformatf(
          "commit ready %b, expected %b", vif.pn_icmt_ready, ready_exp));
    if (offer_valid[0] && !ready_exp && sweep_left == 0) cov_credit_stall++;
    foreach (in_t1[s]) begin
      iupd_update x = model.form(in_t1[s].rec, in_t1[s].actual);
      misp_exp[s] = !x.answer_right;
    end
    check(vif.pn_iupd_misp_t1 === misp_exp, $sformatf(
          "misp %b, expected %b", vif.pn_iupd_misp_t1, misp_exp));
    if (model.queue.size() == 0) begin
      check(vif.pn_iupd_t0_we === 1'b0 && vif.pn_iupd_we === '0 && vif.pn_iupd_u_we === '0,
            "write from an empty queue");
    end else begin
      check_apply(model.queue[0]);
    end
  endfunction

  function void check_apply(iupd_update x);
    bit [NT-1:0] u;
    iupd_writes w;
    string where = $sformatf("update %0d", x.seq);
    for (int k = 0; k < NT; k++) u[k] = model.u_bits[k][x.index[k]];
    w = model.writes(x, u);
    for (int k = 0; k < NT; k++) begin
      check(int'(vif.pn_iupd_index[k*TAB_W+:TAB_W]) == x.index[k], $sformatf(
            "%s: T%0d index %0d, expected %0d",
            where,
            k + 1,
            vif.pn_iupd_index[k*TAB_W+:TAB_W],
            x.index[k]
            ));
    end
    check(vif.pn_iupd_t0_we === w.t0_we, $sformatf(
          "%s: T0 write %b, expected %b", where, vif.pn_iupd_t0_we, w.t0_we));
    if (w.t0_we) begin
      check(int'(vif.pn_iupd_t0_index) == w.t0_index && vif.pn_iupd_t0_wdata === w.t0_wdata,
            $sformatf(
            "%s: T0 write %0d %h, expected %0d %h",
            where,
            vif.pn_iupd_t0_index,
            vif.pn_iupd_t0_wdata,
            w.t0_index,
            w.t0_wdata
            ));
    end
    check(vif.pn_iupd_we === w.we, $sformatf(
          "%s: table writes %b, expected %b", where, vif.pn_iupd_we, w.we));
    check(vif.pn_iupd_u_we === w.u_we, $sformatf(
          "%s: u writes %b, expected %b", where, vif.pn_iupd_u_we, w.u_we));
    for (int k = 0; k < NT; k++) begin
      if (w.we[k]) begin
        check(vif.pn_iupd_wdata[k*TABE_W+:TABE_W] === w.wdata[k], $sformatf(
              "%s: T%0d data %h, expected %h",
              where,
              k + 1,
              vif.pn_iupd_wdata[k*TABE_W+:TABE_W],
              w.wdata[k]
              ));
      end
      if (w.u_we[k]) begin
        check(vif.pn_iupd_u_wdata[k] === w.u_wdata[k], $sformatf(
              "%s: T%0d u value %b, expected %b", where, k + 1, vif.pn_iupd_u_wdata[k], w.u_wdata[k]
              ));
      end
    end
    sample_apply(x, w);
    model.write_u(x, w);
  endfunction

  function void sample_apply(iupd_update x, iupd_writes w);
    iupd_record r = x.rec;
    if (r.prov == 0) cov_prov_none++;
    if (r.prov == 1) cov_prov_t0++;
    if (r.prov >= 1 && r.prov_ctr == 0 && !x.prov_right) cov_ctr_zero_wrong++;
    if (r.prov >= 1 && r.prov_ctr == CTR_TOP && x.prov_right) cov_ctr_top_right++;
    if (w.allocated == 1) cov_alloc++;
    if (w.allocated == 2) cov_alloc_two++;
    if (w.cleared) cov_clear++;
    if (r.prov == NT + 1 && !x.answer_right) cov_top_no_alloc++;
    if (r.prov >= 2) begin
      if (x.prov_right && !x.alt_right) cov_u_set++;
      else if (!x.prov_right && x.alt_right) cov_u_clear++;
      else cov_u_hold++;
      if (r.hit && r.prov_ctr == 0 && r.alt != 0) cov_used_alt++;
    end
    if (r.prov != 0 && !r.hit) cov_no_hit++;
    for (int k = 0; k < NT; k++) begin
      if (x.index[k] == last_index[k] && w.u_we[k]) cov_same_entry++;
      last_index[k] = x.index[k];
    end
  endfunction

  // MODEL STEP
  function void step();
    int pushes = 0;
    int next_level;
    if (model.queue.size() > 0) void'(model.queue.pop_front());
    if (in_t1.size() > 0 && !enable_now) cov_disabled++;
    foreach (in_t1[s]) begin
      if (enable_now) begin
        iupd_update x = model.form(in_t1[s].rec, in_t1[s].actual);
        x.seq = model.pushed++;
        model.queue.push_back(x);
        pushes++;
      end
    end
    if (pushes == 2) cov_two_pushes++;
    check(model.queue.size() <= UQ, $sformatf("queue overflow: %0d", model.queue.size()));

    // CPH, slot 0 first
    for (int s = 0; s < SLOTS; s++) begin
      if (take[s]) begin
        logic [CHUNK_W-1:0] chunk = finals[s*CHUNK_W+:CHUNK_W];
        if (vif.pn_ircv_fix_valid && int'(vif.pn_ircv_fix_tag) == offer[s].tag) begin
          chunk = vif.pn_ircv_fix_chunk;
          cov_fix++;
        end
        model.shift_cph(chunk);
      end
    end

    next_level = model.queue.size();
    model.ready_reg = next_level + int'(take[0]) + int'(take[1]) <= UQ - 2;

    in_t1.delete();
    for (int s = 0; s < SLOTS; s++) begin
      if (take[s]) begin
        ring[offer[s].tag] = offer[s].rec;
        in_t1.push_back(offer[s]);
        head = (head + 1) % RING;
      end
    end
    if (take != '0) offer_valid = '0;
    if (sweep_left > 0) sweep_left--;
  endfunction

  function void reset_state();
    model.reset();
    in_t1.delete();
    offer_valid = '0;
    take = '0;
    head = $urandom_range(RING - 1, 0);
  endfunction

  // One cycle at the falling edge
  task cycle_once();
    @(negedge vif.clk);
    cycle++;
    if (!reset_now) check_registered();
    vif.rst_n = !reset_now;
    plan_csr();
    plan_commit();
    drive_reads();
    #1;
    if (reset_now) begin
      check(
          vif.pn_icmt_ready === 1'b0 && vif.pn_iupd_level_q === '0 && vif.pn_iupd_cph_q === '0 &&
            vif.pn_iupd_misp_t1 === '0 && vif.pn_iupd_t0_we === 1'b0 && vif.pn_iupd_we === '0 &&
            vif.pn_iupd_u_we === '0,
          "outputs in reset");
      reset_state();
    end else begin
      check_outputs();
      step();
    end
  endtask

  task run_cycles(int count);
    repeat (count) cycle_once();
  endtask

  // PHASES
  task phase_reset(int cycles, int sweep_cycles);
    if (model.queue.size() > 0 && in_t1.size() > 0) cov_reset_busy++;
    reset_now = 1'b1;
    run_cycles(cycles);
    reset_now  = 1'b0;
    sweep_left = sweep_cycles;
    run_cycles(sweep_cycles + 1);
  endtask

  task phase_random(int cycles, int u_percent);
    offer_pct  = 70;
    pair_pct   = 50;
    enable_pct = 0;
    model.fill_u(u_percent);
    run_cycles(cycles);
  endtask

  // Pairs every cycle push two updates a cycle against one apply, so the
  // credits run out.
  task phase_pressure(int cycles);
    offer_pct = 100;
    pair_pct  = 90;
    hold_pct  = 90;
    run_cycles(cycles);
    hold_pct = 70;
  endtask

  task phase_enable(int cycles);
    offer_pct  = 85;
    pair_pct   = 60;
    enable_pct = 8;
    run_cycles(cycles);
    enable_pct = 0;
    enable_now = 1'b1;
  endtask

  // Few PCs and folds, so successive updates meet on one entry.
  task phase_collide(int cycles);
    collide_pct = 100;
    offer_pct   = 90;
    pair_pct    = 70;
    model.fill_u(50);
    run_cycles(cycles);
    collide_pct = 0;
  endtask

  // Every commit is wrong, so each update allocates or clears.
  task phase_misses(int cycles, int u_percent);
    right_pct = 0;
    alt_right_pct = 0;
    offer_pct = 80;
    model.fill_u(u_percent);
    run_cycles(cycles);
    right_pct = 40;
    alt_right_pct = 30;
  endtask

  task phase_drain(int limit);
    int waited = 0;
    offer_pct   = 0;
    offer_valid = '0;
    while (waited < limit && (model.queue.size() != 0 || in_t1.size() != 0)) begin
      cycle_once();
      waited++;
    end
    run_cycles(3);
    check(model.queue.size() == 0 && vif.pn_iupd_level_q === '0, "queue drained");
  endtask

  function void check_coverage();
    check(cov_ctr_zero_wrong > 0, "no wrong provider at ctr 0");
    check(cov_ctr_top_right > 0, "no right provider at ctr 3");
    check(cov_clear > 0, "no u clear instead of an allocation");
    check(cov_alloc > 0, "no single allocation");
    check(cov_alloc_two > 0, "no double allocation");
    check(cov_top_no_alloc > 0, "no miss with the longest table as provider");
    check(cov_prov_none > 0, "no update without a provider");
    check(cov_prov_t0 > 0, "no update with T0 as provider");
    check(cov_u_set > 0 && cov_u_clear > 0 && cov_u_hold > 0, "u set, clear or hold missing");
    check(cov_used_alt > 0, "no answer from the alternate");
    check(cov_no_hit > 0, "no provider answered without a hit");
    check(cov_credit_stall > 0, "no stall from credits");
    check(cov_two_pushes > 0, "no cycle with two pushes");
    check(cov_disabled > 0, "no commit in T1 while disabled");
    check(cov_fix > 0, "no corrected chunk into CPH");
    check(cov_deepest > 0, "queue never at its deepest");
    check(cov_same_entry > 0, "no successive u writes of one entry");
    check(cov_hold > 0, "no commit held under back-pressure");
    check(cov_reset_busy > 0, "no reset with updates in flight");
    $display("updates %0d, deepest %0d, credit stalls %0d, two pushes %0d, holds %0d",
             model.pushed, cov_deepest, cov_credit_stall, cov_two_pushes, cov_hold);
    $display("provider none %0d, T0 %0d, ctr 0 wrong %0d, ctr 3 right %0d, used alternate %0d",
             cov_prov_none, cov_prov_t0, cov_ctr_zero_wrong, cov_ctr_top_right, cov_used_alt);
    $display(
        "allocations single %0d double %0d, clears %0d, longest missed %0d, u set %0d clear %0d hold %0d",
        cov_alloc, cov_alloc_two, cov_clear, cov_top_no_alloc, cov_u_set, cov_u_clear, cov_u_hold);
    $display("disabled %0d, fixes %0d, same entry %0d, no hit %0d", cov_disabled, cov_fix,
             cov_same_entry, cov_no_hit);
  endfunction

  task run();
    phase_reset(3, 12);
    phase_random(2000, 30);
    phase_pressure(1500);
    phase_misses(800, 100);
    phase_misses(800, 0);
    phase_enable(1500);
    phase_collide(1500);
    phase_random(500, 70);
    phase_pressure(300);
    phase_reset(2, 8);
    phase_random(1000, 90);
    phase_pressure(200);
    phase_misses(600, 60);
    phase_drain(100);
    check_coverage();
  endtask
endclass

module tb_iupd;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  iupd_if bus (.clk(clk));

  pn_iupd #(
      .T0_W  (T0_W),
      .NT    (NT),
      .TAB_W (TAB_W),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) u_dut (
      .clk               (clk),
      .rst_n             (bus.rst_n),
      .pn_icmt_valid     (bus.pn_icmt_valid),
      .pn_icmt_ready     (bus.pn_icmt_ready),
      .pn_icmt_target    (bus.pn_icmt_target),
      .pn_icmt_tag       (bus.pn_icmt_tag),
      .pn_icsr_enable    (bus.pn_icsr_enable),
      .pn_itab_sweep     (bus.pn_itab_sweep),
      .pn_itrk_cmt_take  (bus.pn_itrk_cmt_take),
      .pn_itrk_cmt_final (bus.pn_itrk_cmt_final),
      .pn_ircv_fix_valid (bus.pn_ircv_fix_valid),
      .pn_ircv_fix_tag   (bus.pn_ircv_fix_tag),
      .pn_ircv_fix_chunk (bus.pn_ircv_fix_chunk),
      .pn_itrk_rec_t1    (bus.pn_itrk_rec_t1),
      .pn_itrk_fold_t1   (bus.pn_itrk_fold_t1),
      .pn_itab_u         (bus.pn_itab_u),
      .pn_iupd_cmt_tag_t1(bus.pn_iupd_cmt_tag_t1),
      .pn_iupd_cph_q     (bus.pn_iupd_cph_q),
      .pn_iupd_t0_we     (bus.pn_iupd_t0_we),
      .pn_iupd_t0_index  (bus.pn_iupd_t0_index),
      .pn_iupd_t0_wdata  (bus.pn_iupd_t0_wdata),
      .pn_iupd_index     (bus.pn_iupd_index),
      .pn_iupd_we        (bus.pn_iupd_we),
      .pn_iupd_wdata     (bus.pn_iupd_wdata),
      .pn_iupd_u_we      (bus.pn_iupd_u_we),
      .pn_iupd_u_wdata   (bus.pn_iupd_u_wdata),
      .pn_iupd_misp_t1   (bus.pn_iupd_misp_t1),
      .pn_iupd_level_q   (bus.pn_iupd_level_q)
  );

  initial begin
    iupd_env env;
    bus.rst_n = 1'b0;
    bus.pn_icmt_valid = '0;
    bus.pn_icmt_target = '0;
    bus.pn_icmt_tag = '0;
    bus.pn_icsr_enable = 1'b1;
    bus.pn_itab_sweep = 1'b1;
    bus.pn_itrk_cmt_take = '0;
    bus.pn_itrk_cmt_final = '0;
    bus.pn_ircv_fix_valid = 1'b0;
    bus.pn_ircv_fix_tag = '0;
    bus.pn_ircv_fix_chunk = '0;
    bus.pn_itrk_rec_t1 = '0;
    bus.pn_itrk_fold_t1 = '0;
    bus.pn_itab_u = '0;
    env = new(bus);
    env.run();
    if (env.errors == 0 && env.checks > 0) begin
      $display("TEST PASSED: %0d checks", env.checks);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", env.errors, env.checks);
    end
  end

endmodule
