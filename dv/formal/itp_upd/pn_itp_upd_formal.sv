module pn_itp_upd_formal #(
    parameter integer T0_W   = 3,
    parameter integer NT     = 2,
    parameter integer TAB_W  = 3,
    parameter integer RING_W = 2,
    parameter integer UQ_W   = 2
) (
    clk,
    pn_ireq_valid_p0,
    pn_ireq_addr_p0,
    pn_ireq_slot_valid_p0,
    pn_ireq_slot_offset_p0,
    pn_ires_valid,
    pn_ires_tag,
    pn_ires_target,
    pn_ires_redirect,
    pn_isqa_valid,
    pn_isqa_all,
    pn_isqa_tag,
    pn_icmt_valid,
    pn_icmt_tag,
    pn_icmt_target,
    pn_iflush,
    pn_iapb_psel,
    pn_iapb_penable,
    pn_iapb_pwrite,
    pn_iapb_paddr,
    pn_iapb_pwdata
);

  `include "pn_itp_params.vh"

  localparam integer WIDEST = (T0_W > TAB_W) ? T0_W : TAB_W;
  localparam integer SWEEP_W = (WIDEST < 7) ? WIDEST : 7;
  localparam integer SWEEP = 1 << SWEEP_W;
  localparam integer KEEP_W = PTR_W + 1;
  localparam integer SEQ_W = UQ_W + 1;  // queue counts with room above UQ
  localparam [LVL_W-1:0] LVL_FIRST = 3'd2;  // level code of T1

  input wire clk;
  input wire pn_ireq_valid_p0;
  input wire [ADDR_W-1:0] pn_ireq_addr_p0;
  input wire pn_ireq_slot_valid_p0;
  input wire [OFS_W-1:0] pn_ireq_slot_offset_p0;
  input wire [SLOTS-1:0] pn_ires_valid;
  input wire [SLOTS*TAG_W-1:0] pn_ires_tag;
  input wire [SLOTS*TGT_W-1:0] pn_ires_target;
  input wire [SLOTS-1:0] pn_ires_redirect;
  input wire pn_isqa_valid;
  input wire pn_isqa_all;
  input wire [TAG_W-1:0] pn_isqa_tag;
  input wire [SLOTS-1:0] pn_icmt_valid;
  input wire [SLOTS*TAG_W-1:0] pn_icmt_tag;
  input wire [SLOTS*TGT_W-1:0] pn_icmt_target;
  input wire pn_iflush;
  input wire pn_iapb_psel;
  input wire pn_iapb_penable;
  input wire pn_iapb_pwrite;
  input wire [APB_AW-1:0] pn_iapb_paddr;
  input wire [APB_DW-1:0] pn_iapb_pwdata;

  wire pn_ireq_ready_p0;
  wire pn_irsp_valid_p2;
  wire pn_irsp_slot_valid_p2;
  wire pn_irsp_hit_p2;
  wire [TGT_W-1:0] pn_irsp_target_p2;
  wire pn_irsp_strong_p2;
  wire [TAG_W-1:0] pn_irsp_tag_p2;
  wire pn_icmt_ready;
  wire [APB_DW-1:0] pn_iapb_prdata;
  wire pn_iapb_pready;
  wire pn_iapb_pslverr;

  // RESET
  reg started = 1'b0;
  wire rst_n = started;
  always @(posedge clk) started <= 1'b1;

  pn_itp #(
      .T0_W  (T0_W),
      .NT    (NT),
      .TAB_W (TAB_W),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pn_ireq_valid_p0      (pn_ireq_valid_p0),
      .pn_ireq_ready_p0      (pn_ireq_ready_p0),
      .pn_ireq_addr_p0       (pn_ireq_addr_p0),
      .pn_ireq_slot_valid_p0 (pn_ireq_slot_valid_p0),
      .pn_ireq_slot_offset_p0(pn_ireq_slot_offset_p0),
      .pn_irsp_valid_p2      (pn_irsp_valid_p2),
      .pn_irsp_slot_valid_p2 (pn_irsp_slot_valid_p2),
      .pn_irsp_hit_p2        (pn_irsp_hit_p2),
      .pn_irsp_target_p2     (pn_irsp_target_p2),
      .pn_irsp_strong_p2     (pn_irsp_strong_p2),
      .pn_irsp_tag_p2        (pn_irsp_tag_p2),
      .pn_ires_valid         (pn_ires_valid),
      .pn_ires_tag           (pn_ires_tag),
      .pn_ires_target        (pn_ires_target),
      .pn_ires_redirect      (pn_ires_redirect),
      .pn_isqa_valid         (pn_isqa_valid),
      .pn_isqa_all           (pn_isqa_all),
      .pn_isqa_tag           (pn_isqa_tag),
      .pn_icmt_valid         (pn_icmt_valid),
      .pn_icmt_ready         (pn_icmt_ready),
      .pn_icmt_tag           (pn_icmt_tag),
      .pn_icmt_target        (pn_icmt_target),
      .pn_iflush             (pn_iflush),
      .pn_iapb_psel          (pn_iapb_psel),
      .pn_iapb_penable       (pn_iapb_penable),
      .pn_iapb_pwrite        (pn_iapb_pwrite),
      .pn_iapb_paddr         (pn_iapb_paddr),
      .pn_iapb_pwdata        (pn_iapb_pwdata),
      .pn_iapb_prdata        (pn_iapb_prdata),
      .pn_iapb_pready        (pn_iapb_pready),
      .pn_iapb_pslverr       (pn_iapb_pslverr)
  );

  // BLOCK RESET AND SWEEP
  // The block leaves reset at the second edge after rst_n rises and then
  // clears its tables. The cut task starts them from any contents instead.
  reg sync_q;
  reg out_of_reset;
  reg [SWEEP_W:0] swept_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q       <= 1'b0;
      out_of_reset <= 1'b0;
      swept_q      <= {(SWEEP_W + 1) {1'b0}};
    end else begin
      sync_q       <= 1'b1;
      out_of_reset <= sync_q;
      if (out_of_reset && swept_q != SWEEP[SWEEP_W:0]) swept_q <= swept_q + 1'b1;
    end
  end

`ifdef ANY_TABLES
  wire active = out_of_reset;
  always @(*) assume (dut.u_itab.pn_itab_sweep_q == !out_of_reset);
`else
  wire active = out_of_reset && swept_q == SWEEP[SWEEP_W:0];
`endif

  // APB3 MASTER
  reg apb_busy_q = 1'b0;
  reg apb_write_q;
  reg [APB_AW-1:0] apb_addr_q;
  reg [APB_DW-1:0] apb_data_q;

  always @(posedge clk) begin
    apb_busy_q  <= pn_iapb_psel && !(pn_iapb_penable && pn_iapb_pready);
    apb_write_q <= pn_iapb_pwrite;
    apb_addr_q  <= pn_iapb_paddr;
    apb_data_q  <= pn_iapb_pwdata;
  end

  always @(*) begin
    assume (!pn_iapb_penable || pn_iapb_psel);
    assume (pn_iapb_penable == apb_busy_q || !pn_iapb_psel);
    if (apb_busy_q) begin
      assume (pn_iapb_psel);
      assume (pn_iapb_pwrite == apb_write_q);
      assume (pn_iapb_paddr == apb_addr_q);
      assume (pn_iapb_pwdata == apb_data_q);
    end
  end

  // CTRL.ENABLE
  // A write whose access phase is cycle a governs from cycle a + 1.
  reg enable_q;
  wire ctrl_write = pn_iapb_psel && pn_iapb_penable && pn_iapb_pready && pn_iapb_pwrite &&
      pn_iapb_paddr == REG_CTRL;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) enable_q <= 1'b1;
    else if (!out_of_reset) enable_q <= 1'b1;
    else if (ctrl_write) enable_q <= pn_iapb_pwdata[0];
  end

  // RING FROM THE PORTS
  reg [TAG_W-1:0] head_q;
  reg [PTR_W-1:0] occ_q;  // live tags at the start of the cycle
  reg p1_q;  // accepted last cycle and not flushed then
  reg p1_slot_q;
  reg [RING-1:0] fresh_q;  // allocated last cycle, so answered this cycle
  reg [RING-1:0] resolved_q;
  reg [RING-1:0] fixed_q;  // redirect seen
  reg [TGT_W-1:0] fixed_target_q[0:RING-1];

  function automatic live(input [TAG_W-1:0] tag, input [TAG_W-1:0] head,
                          input [PTR_W-1:0] occ);
    reg [TAG_W-1:0] age;
    begin
      age  = tag - head;
      live = {1'b0, age} < occ;
    end
  endfunction

  wire [TAG_W-1:0] res_tag_0 = pn_ires_tag[0+:TAG_W];
  wire [TAG_W-1:0] res_tag_1 = pn_ires_tag[TAG_W+:TAG_W];
  wire [TGT_W-1:0] res_target_0 = pn_ires_target[0+:TGT_W];
  wire [TGT_W-1:0] res_target_1 = pn_ires_target[TGT_W+:TGT_W];
  wire [TAG_W-1:0] cmt_tag_0 = pn_icmt_tag[0+:TAG_W];
  wire [TAG_W-1:0] cmt_tag_1 = pn_icmt_tag[TAG_W+:TAG_W];
  wire [TGT_W-1:0] cmt_target_0 = pn_icmt_target[0+:TGT_W];
  wire [TGT_W-1:0] cmt_target_1 = pn_icmt_target[TGT_W+:TGT_W];

  // commits that take effect
  wire [SLOTS-1:0] take;
  assign take[0] = pn_icmt_valid[0] && pn_icmt_ready && occ_q != {PTR_W{1'b0}} &&
      cmt_tag_0 == head_q;
  assign take[1] = take[0] && pn_icmt_valid[1] && occ_q > 1 && cmt_tag_1 == head_q + 1'b1;
  wire [1:0] ncmt = take[0] + take[1];

  // recovery events and the winner
  wire res_live_0 = active && pn_ires_valid[0] && live(res_tag_0, head_q, occ_q);
  wire res_live_1 = active && pn_ires_valid[1] && live(res_tag_1, head_q, occ_q);
  wire res_event_0 = res_live_0 && pn_ires_redirect[0];
  wire res_event_1 = res_live_1 && pn_ires_redirect[1];
  wire sqa_event = active && pn_isqa_valid && !pn_isqa_all && live(pn_isqa_tag, head_q, occ_q);
  wire all_event = active && pn_isqa_valid && pn_isqa_all;
  wire [TAG_W-1:0] res_age_0 = res_tag_0 - head_q;
  wire [TAG_W-1:0] res_age_1 = res_tag_1 - head_q;
  wire [TAG_W-1:0] sqa_age = pn_isqa_tag - head_q;
  wire [KEEP_W-1:0] res_keep_0 = {{(KEEP_W - TAG_W) {1'b0}}, res_age_0} + 1'b1;
  wire [KEEP_W-1:0] res_keep_1 = {{(KEEP_W - TAG_W) {1'b0}}, res_age_1} + 1'b1;
  wire [KEEP_W-1:0] sqa_keep = {{(KEEP_W - TAG_W) {1'b0}}, sqa_age} + 1'b1;
  reg [KEEP_W-1:0] win_keep;

  always @(*) begin
    win_keep = {KEEP_W{1'b1}};
    if (res_event_0 && res_keep_0 < win_keep) win_keep = res_keep_0;
    if (res_event_1 && res_keep_1 < win_keep) win_keep = res_keep_1;
    if (sqa_event && sqa_keep < win_keep) win_keep = sqa_keep;
    if (all_event && ncmt < win_keep) win_keep = ncmt;
  end

  wire win = (res_event_0 || res_event_1 || sqa_event || all_event) && !pn_iflush;
  wire alloc = p1_q && p1_slot_q && !win && !pn_iflush;
  wire [TAG_W-1:0] tail = head_q + occ_q[TAG_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q     <= {TAG_W{1'b0}};
      occ_q      <= {PTR_W{1'b0}};
      p1_q       <= 1'b0;
      p1_slot_q  <= 1'b0;
      fresh_q    <= {RING{1'b0}};
      resolved_q <= {RING{1'b0}};
      fixed_q    <= {RING{1'b0}};
    end else begin
      p1_q      <= pn_ireq_valid_p0 && pn_ireq_ready_p0 && !pn_iflush;
      p1_slot_q <= pn_ireq_slot_valid_p0;
      head_q    <= head_q + ncmt;
      if (pn_iflush) occ_q <= {PTR_W{1'b0}};
      else if (win) occ_q <= win_keep[PTR_W-1:0] - ncmt;
      else occ_q <= occ_q + alloc - ncmt;
      fresh_q <= alloc ? {{(RING - 1) {1'b0}}, 1'b1} << tail : {RING{1'b0}};
      if (res_live_0) resolved_q[res_tag_0] <= 1'b1;
      if (res_live_1) resolved_q[res_tag_1] <= 1'b1;
      if (res_event_0) fixed_q[res_tag_0] <= 1'b1;
      if (res_event_1) fixed_q[res_tag_1] <= 1'b1;
      if (alloc) begin
        resolved_q[tail] <= 1'b0;
        fixed_q[tail]    <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (res_event_0) fixed_target_q[res_tag_0] <= res_target_0;
    if (res_event_1) fixed_target_q[res_tag_1] <= res_target_1;
  end

  // CORE PROTOCOL
  // An event on a live tag belongs to the branch that holds it. Each branch is
  // resolved once, not in its response cycle, a winner keeps every commit of
  // its cycle, and a commit carries the target of its redirect.
  always @(*) begin
    if (res_live_0) assume (!fresh_q[res_tag_0] && !resolved_q[res_tag_0]);
    if (res_live_1) assume (!fresh_q[res_tag_1] && !resolved_q[res_tag_1]);
    assume (!(res_live_0 && res_live_1 && res_tag_0 == res_tag_1));
    if (sqa_event) assume (!fresh_q[pn_isqa_tag]);
    if (win) assume (win_keep >= ncmt);
    if (take[0]) begin
      if (fixed_q[cmt_tag_0]) assume (cmt_target_0 == fixed_target_q[cmt_tag_0]);
      if (res_event_0 && res_tag_0 == cmt_tag_0) assume (cmt_target_0 == res_target_0);
      if (res_event_1 && res_tag_1 == cmt_tag_0) assume (cmt_target_0 == res_target_1);
    end
    if (take[1]) begin
      if (fixed_q[cmt_tag_1]) assume (cmt_target_1 == fixed_target_q[cmt_tag_1]);
      if (res_event_0 && res_tag_0 == cmt_tag_1) assume (cmt_target_1 == res_target_0);
      if (res_event_1 && res_tag_1 == cmt_tag_1) assume (cmt_target_1 == res_target_1);
    end
  end

  // LOOKUP OF EACH BRANCH
  // The T0 index is folded here from the PC. The tagged indices and tags are
  // the ones the lookup read with, which the update must write back.
  function automatic [T0_W-1:0] t0_fold(input [PC_W-1:0] pc);
    integer b;
    begin
      t0_fold = {T0_W{1'b0}};
      for (b = 0; b < PC_W; b = b + 1) t0_fold[b%T0_W] = t0_fold[b%T0_W] ^ pc[b];
    end
  endfunction

  wire [PC_W-1:0] pc_p0 = {pn_ireq_addr_p0[ADDR_W-1:BLK_LSB], pn_ireq_slot_offset_p0};
  reg [T0_W-1:0] t0_index_p1;
  reg [NT*TAB_W-1:0] index_p1;
  reg [NT*ITAG_W-1:0] itag_p1;

  always @(posedge clk) begin
    if (pn_ireq_valid_p0 && pn_ireq_ready_p0) begin
      t0_index_p1 <= t0_fold(pc_p0);
      index_p1    <= dut.pn_ireq_index_p0;
      itag_p1     <= dut.pn_ireq_tag_p0;
    end
  end

  // Lookup kept by tag: indices, tags, provider, alternate and answer
  localparam integer LK_T0 = 0;
  localparam integer LK_IDX = LK_T0 + T0_W;
  localparam integer LK_TAG = LK_IDX + NT * TAB_W;
  localparam integer LK_PROV = LK_TAG + NT * ITAG_W;
  localparam integer LK_ALT = LK_PROV + LVL_W;
  localparam integer LK_PTGT = LK_ALT + LVL_W;
  localparam integer LK_PCTR = LK_PTGT + TGT_W;
  localparam integer LK_ATGT = LK_PCTR + CTR_W;
  localparam integer LK_HIT = LK_ATGT + TGT_W;
  localparam integer LK_ANS = LK_HIT + 1;  // answered target
  localparam integer LK_W = LK_ANS + TGT_W;

  reg [LK_W-1:0] lookup_q[0:RING-1];

  always @(posedge clk) begin
    if (alloc) begin
      lookup_q[tail] <= {
        dut.pn_itab_target_p1,
        dut.pn_itab_hit_p1,
        dut.pn_itab_alt_target_p1,
        dut.pn_itab_prov_ctr_p1,
        dut.pn_itab_prov_target_p1,
        dut.pn_itab_alt_p1,
        dut.pn_itab_prov_p1,
        itag_p1,
        index_p1,
        t0_index_p1
      };
    end
  end

  // COMMITTED BRANCHES
  // Each commit that takes effect carries its lookup and actual target into T1,
  // where it makes an update when ENABLE is 1.
  localparam integer UP_T0 = 0;
  localparam integer UP_IDX = UP_T0 + T0_W;
  localparam integer UP_TAG = UP_IDX + NT * TAB_W;
  localparam integer UP_PROV = UP_TAG + NT * ITAG_W;
  localparam integer UP_PTGT = UP_PROV + LVL_W;
  localparam integer UP_PCTR = UP_PTGT + TGT_W;
  localparam integer UP_ACT = UP_PCTR + CTR_W;
  localparam integer UP_RIGHT = UP_ACT + TGT_W;  // answered with the actual target
  localparam integer UP_ALT_RIGHT = UP_RIGHT + 1;
  localparam integer UP_W = UP_ALT_RIGHT + 1;

  function automatic [UP_W-1:0] update_of(input [LK_W-1:0] lookup, input [TGT_W-1:0] actual);
    reg alt_right;
    reg answer_right;
    begin
      alt_right = lookup[LK_ALT+:LVL_W] != LVL_NONE && lookup[LK_ATGT+:TGT_W] == actual;
      answer_right = lookup[LK_HIT] && lookup[LK_ANS+:TGT_W] == actual;
      update_of = {
        alt_right,
        answer_right,
        actual,
        lookup[LK_PCTR+:CTR_W],
        lookup[LK_PTGT+:TGT_W],
        lookup[LK_PROV+:LVL_W],
        lookup[LK_TAG+:NT*ITAG_W],
        lookup[LK_IDX+:NT*TAB_W],
        lookup[LK_T0+:T0_W]
      };
    end
  endfunction

  reg [SLOTS-1:0] take_t1;
  reg [UP_W-1:0] update_t1_0;
  reg [UP_W-1:0] update_t1_1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) take_t1 <= {SLOTS{1'b0}};
    else take_t1 <= take;
  end

  always @(posedge clk) begin
    update_t1_0 <= update_of(lookup_q[head_q], cmt_target_0);
    update_t1_1 <= update_of(lookup_q[head_q+1'b1], cmt_target_1);
  end

  // SHADOW QUEUE
  wire [SLOTS-1:0] push = take_t1 & {SLOTS{enable_q}};
  reg [SEQ_W-1:0] pushed_q;
  reg [SEQ_W-1:0] applied_q;
  reg [UP_W-1:0] shadow_q[0:UQ-1];
  wire [SEQ_W-1:0] queued = pushed_q - applied_q;
  wire apply = queued != {SEQ_W{1'b0}};
  wire [UQ_W-1:0] slot_0 = pushed_q[UQ_W-1:0];
  wire [UQ_W-1:0] slot_1 = pushed_q[UQ_W-1:0] + push[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q  <= {SEQ_W{1'b0}};
      applied_q <= {SEQ_W{1'b0}};
    end else begin
      pushed_q  <= pushed_q + push[0] + push[1];
      applied_q <= applied_q + apply;
    end
  end

  always @(posedge clk) begin
    if (push[0]) shadow_q[slot_0] <= update_t1_0;
    if (push[1]) shadow_q[slot_1] <= update_t1_1;
  end

  // EXPECTED WRITES OF THE OLDEST UPDATE
  wire [UP_W-1:0] head = shadow_q[applied_q[UQ_W-1:0]];
  wire [LVL_W-1:0] prov = head[UP_PROV+:LVL_W];
  wire [CTR_W-1:0] prov_ctr = head[UP_PCTR+:CTR_W];
  wire [TGT_W-1:0] prov_target = head[UP_PTGT+:TGT_W];
  wire [TGT_W-1:0] actual = head[UP_ACT+:TGT_W];
  wire [NT*TAB_W-1:0] head_index = head[UP_IDX+:NT*TAB_W];
  wire [NT*ITAG_W-1:0] head_tag = head[UP_TAG+:NT*ITAG_W];
  wire prov_none = prov == LVL_NONE;
  wire prov_tagged = prov >= LVL_FIRST;
  wire prov_right = prov_target == actual;
  wire alt_right = head[UP_ALT_RIGHT];
  wire answer_right = head[UP_RIGHT];

  reg [CTR_W-1:0] step_ctr;
  reg [TGT_W-1:0] step_target;

  always @(*) begin
    if (prov_none) step_ctr = {CTR_W{1'b0}};
    else if (prov_right) step_ctr = prov_ctr == CTR_MAX ? CTR_MAX : prov_ctr + 1'b1;
    else step_ctr = prov_ctr == {CTR_W{1'b0}} ? prov_ctr : prov_ctr - 1'b1;
    step_target = prov_none || (!prov_right && prov_ctr == {CTR_W{1'b0}}) ? actual : prov_target;
  end

  // u bits as every earlier update left them
  reg [TAB_N-1:0] u_model_q[0:NT-1];
  reg [NT-1:0] u_now;
  reg [NT-1:0] longer;
  reg [NT-1:0] provider;
  reg [NT-1:0] picked;
  reg [NT-1:0] u_next;
  reg [NT-1:0] exp_we;
  reg [1:0] placed;
  integer k;

  always @(*) begin
    placed = 2'd0;
    for (k = 0; k < NT; k = k + 1) begin
      u_now[k] = u_model_q[k][head_index[k*TAB_W+:TAB_W]];
      provider[k] = prov == LVL_FIRST + k;
      longer[k] = !answer_right && prov < LVL_FIRST + k;
      picked[k] = longer[k] && !u_now[k] && placed != 2'd2;
      if (picked[k]) placed = placed + 1'b1;
    end
    for (k = 0; k < NT; k = k + 1) begin
      if (provider[k]) u_next[k] = prov_right && !alt_right ? 1'b1 :
                                    !prov_right && alt_right ? 1'b0 : u_now[k];
      else if (picked[k] || (longer[k] && placed == 2'd0)) u_next[k] = 1'b0;
      else u_next[k] = u_now[k];
    end
    exp_we = provider | picked;
  end

  integer t;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < NT; t = t + 1) u_model_q[t] <= {TAB_N{1'b0}};
    end else if (apply) begin
      for (t = 0; t < NT; t = t + 1) u_model_q[t][head_index[t*TAB_W+:TAB_W]] <= u_next[t];
    end
  end

  // WRITES SEEN
  wire t0_we = dut.pn_iupd_t0_we;
  wire [T0_W-1:0] t0_index = dut.pn_iupd_t0_index;
  wire [T0E_W-1:0] t0_wdata = dut.pn_iupd_t0_wdata;
  wire [NT*TAB_W-1:0] tab_index = dut.pn_iupd_index;
  wire [NT-1:0] tab_we = dut.pn_iupd_we;
  wire [NT*TABE_W-1:0] tab_wdata = dut.pn_iupd_wdata;
  wire [NT-1:0] u_we = dut.pn_iupd_u_we;
  wire [NT-1:0] u_wdata = dut.pn_iupd_u_wdata;
  wire writes = t0_we || tab_we != {NT{1'b0}};
  wire check = rst_n && out_of_reset;
  genvar w;

`ifdef CHECK_COUNT
  // ONE UPDATE PER COMMITTED BRANCH
  // A check of cycle n fails at step n + 1.
  always @(posedge clk) begin
    if (check) begin
      assert (dut.pn_itrk_cmt_take == take);
      assert (dut.pn_iupd_level_q == queued);
      assert (dut.pn_iupd_level_q <= UQ);
    end
  end
`endif

`ifdef CHECK_ORDER
  // EACH APPLY WRITES THE OLDEST UPDATE
  always @(posedge clk) begin
    if (check) begin
      assert (writes == apply);
      if (!apply) assert (u_we == {NT{1'b0}});
      if (apply) begin
        assert (tab_index == head_index);
        assert (t0_we == !prov_tagged);
        if (t0_we) assert (t0_index == head[UP_T0+:T0_W]);
        assert (tab_we == exp_we);
        if (t0_we) assert (t0_wdata[T0E_W-1] && t0_wdata[TGT_W-1:0] == step_target);
      end
    end
  end

  generate
    for (w = 0; w < NT; w = w + 1) begin : g_write
      wire [TABE_W-1:0] data = tab_wdata[w*TABE_W+:TABE_W];
      wire [ITAG_W-1:0] tag = head_tag[w*ITAG_W+:ITAG_W];
      wire [TGT_W-1:0] target = provider[w] ? step_target : actual;

      always @(posedge clk) begin
        if (check && apply && tab_we[w]) begin
          assert (data[TABE_W-1] && data[TGT_W+CTR_W+:ITAG_W] == tag);
          assert (data[TGT_W-1:0] == target);
        end
      end
    end
  endgenerate
`endif

`ifdef CHECK_SATURATION
  // COUNTERS AND USEFULNESS BITS
  wire [CTR_W-1:0] t0_ctr = t0_wdata[TGT_W+:CTR_W];

  always @(posedge clk) begin
    if (check && apply && t0_we) begin
      assert (t0_ctr == step_ctr);
      if (!prov_none) begin
        assert (!(prov_ctr == CTR_MAX && t0_ctr == {CTR_W{1'b0}}));
        assert (!(prov_ctr == {CTR_W{1'b0}} && t0_ctr == CTR_MAX));
      end
    end
    if (check && !apply) assert (u_we == {NT{1'b0}});
  end

  generate
    for (w = 0; w < NT; w = w + 1) begin : g_ctr
      wire [CTR_W-1:0] ctr = tab_wdata[w*TABE_W+TGT_W+:CTR_W];

      always @(posedge clk) begin
        if (check && apply) begin
          if (tab_we[w]) begin
            assert (ctr == (provider[w] ? step_ctr : {CTR_W{1'b0}}));
            if (provider[w]) begin
              assert (!(prov_ctr == CTR_MAX && ctr == {CTR_W{1'b0}}));
              assert (!(prov_ctr == {CTR_W{1'b0}} && ctr == CTR_MAX));
            end
          end
          if (u_we[w]) assert (u_wdata[w] == u_next[w]);
          else assert (u_now[w] == u_next[w]);
        end
      end
    end
  endgenerate
`endif

  // REACHED STATES
  wire allocation = apply && (picked != {NT{1'b0}});
  wire blocked = apply && (longer != {NT{1'b0}}) && (picked == {NT{1'b0}});

`ifdef COVER_TRAINING
  always @(posedge clk) begin
    if (check) begin
      cover (occ_q == RING);
      cover (win && occ_q == RING);
      cover (queued == UQ - 1);
      cover (push == 2'b11);
      cover (take_t1 != {SLOTS{1'b0}} && !enable_q);
      cover (pn_iflush && occ_q != {PTR_W{1'b0}});
    end
  end
`endif

`ifdef COVER_SATURATION
  always @(posedge clk) begin
    if (check) begin
      cover (apply && !prov_none && prov_right && prov_ctr == CTR_MAX);
      cover (apply && !prov_none && !prov_right && prov_ctr == {CTR_W{1'b0}});
      cover (apply && prov_tagged && (u_next & provider) != (u_now & provider));
      cover (allocation && picked == {NT{1'b1}});
      cover (blocked);
    end
  end
`endif

endmodule
