module pn_mdp_inv_chk #(
    parameter integer SLOTS  = 4,
    parameter integer SSIT_W = 12,
    parameter integer SSID_W = 7,
    parameter integer SQ_W   = 6,
    parameter integer VQ_W   = 2
) (
    clk,
    rst_n,
    pn_mreq_valid_d0,
    pn_mreq_slot_valid_d0,
    pn_mreq_slot_store_d0,
    pn_mreq_slot_pc_d0,
    pn_mreq_slot_tag_d0,
    pn_mrsp_valid_d2,
    pn_mrsp_slot_valid_d2,
    pn_mrsp_wait_d2,
    pn_mrsp_tag_d2,
    pn_missue_valid,
    pn_missue_tag,
    pn_msquash_valid,
    pn_msquash_tag,
    pn_mflush,
    pn_mvio_valid,
    pn_mvio_ready,
    pn_mvio_load_pc,
    pn_mvio_store_pc,
    pn_mtab_set_d1,
    pn_mtab_ssid_d1,
    pn_mcsr_enable,
    pn_mcsr_clear_req,
    pn_mtrn_level,
    pn_mtrn_start,
    pn_mtrn_rd_en,
    pn_mtrn_rd_word,
    pn_mtab_wr_en,
    pn_mtab_wr_word,
    pn_mtab_wr_data,
    pn_mtab_wr_mask,
    pn_mtrk_tracked_q,
    pn_mtrk_wrap_q,
    pn_mtrk_set_q,
    pn_mtrk_ssid_q,
    pn_mtrk_tail_q
);

  // verilator lint_off UNUSEDPARAM
  `include "pn_mdp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer TAGS = 1 << STAG_W;
  localparam integer SSIT = 1 << SSIT_W;
  localparam integer AGE_W = STAG_W + 1;  // room for "none" above every age
  localparam integer STAGES = 4;  // training stages after s

  input logic clk;
  input logic rst_n;
  input logic pn_mreq_valid_d0;
  input logic [SLOTS-1:0] pn_mreq_slot_valid_d0;
  input logic [SLOTS-1:0] pn_mreq_slot_store_d0;
  input logic [SLOTS*PC_W-1:0] pn_mreq_slot_pc_d0;
  input logic [SLOTS*STAG_W-1:0] pn_mreq_slot_tag_d0;
  input logic pn_mrsp_valid_d2;
  input logic [SLOTS-1:0] pn_mrsp_slot_valid_d2;
  input logic [SLOTS-1:0] pn_mrsp_wait_d2;
  input logic [SLOTS*STAG_W-1:0] pn_mrsp_tag_d2;
  input logic [ISSUE-1:0] pn_missue_valid;
  input logic [ISSUE*STAG_W-1:0] pn_missue_tag;
  input logic pn_msquash_valid;
  input logic [STAG_W-1:0] pn_msquash_tag;
  input logic pn_mflush;
  input logic pn_mvio_valid;
  input logic pn_mvio_ready;
  input logic [PC_W-1:0] pn_mvio_load_pc;
  input logic [PC_W-1:0] pn_mvio_store_pc;
  input logic [SLOTS-1:0] pn_mtab_set_d1;
  input logic [SLOTS*SSID_W-1:0] pn_mtab_ssid_d1;
  input logic pn_mcsr_enable;
  input logic pn_mcsr_clear_req;
  input logic [VQ_W:0] pn_mtrn_level;
  input logic pn_mtrn_start;
  input logic pn_mtrn_rd_en;
  input logic [WORD_AW-1:0] pn_mtrn_rd_word;
  input logic pn_mtab_wr_en;
  input logic [WORD_AW-1:0] pn_mtab_wr_word;
  input logic [WORD_W-1:0] pn_mtab_wr_data;
  input logic [WORD_W-1:0] pn_mtab_wr_mask;
  input logic [SQ-1:0] pn_mtrk_tracked_q;
  input logic [SQ-1:0] pn_mtrk_wrap_q;
  input logic [SQ-1:0] pn_mtrk_set_q;
  input logic [SQ*SSID_W-1:0] pn_mtrk_ssid_q;
  input logic [STAG_W-1:0] pn_mtrk_tail_q;

  // PC FOLDS
  // Bit b of the PC field is folded into bit b mod width.
  function automatic logic [SSIT_W-1:0] index_of(input logic [PC_W-1:0] pc);
    logic [SSIT_W-1:0] result;
    result = '0;
    for (int b = 0; b < PC_W; b++) result[b%SSIT_W] = result[b%SSIT_W] ^ pc[b];
    return result;
  endfunction

  function automatic logic [SSID_W-1:0] new_ssid_of(input logic [PC_W-1:0] pc);
    logic [SSID_W-1:0] result;
    result = '0;
    for (int b = 0; b < PC_W; b++) result[b%SSID_W] = result[b%SSID_W] ^ pc[b];
    return result;
  endfunction

  // RESET
  // The checker takes the synchronized reset, so cycle 0 is the second cycle
  // with rst_n high.
  logic seen_reset;
  logic up_q;

  initial seen_reset = 1'b0;
  always @(posedge clk) if (rst_n === 1'b0) seen_reset <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_q <= 1'b0;
    else up_q <= 1'b1;
  end

  wire checking = seen_reset;

  // PORT FIELDS
  logic [STAG_W-1:0] slot_tag[SLOTS];
  logic [STAG_W-1:0] rsp_tag[SLOTS];
  logic [SSID_W-1:0] slot_ssid[SLOTS];
  logic [STAG_W-1:0] issue_tag[ISSUE];

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      slot_tag[k]  = pn_mreq_slot_tag_d0[k*STAG_W+:STAG_W];
      rsp_tag[k]   = pn_mrsp_tag_d2[k*STAG_W+:STAG_W];
      slot_ssid[k] = pn_mtab_ssid_d1[k*SSID_W+:SSID_W];
    end
    for (int p = 0; p < ISSUE; p++) issue_tag[p] = pn_missue_tag[p*STAG_W+:STAG_W];
  end

  wire fire = pn_mreq_valid_d0 && up_q;
  wire kill = pn_msquash_valid || pn_mflush;

  // DISPATCH SHADOW
  logic d1_q;
  logic [SLOTS-1:0] d1_valid_q;
  logic [SLOTS-1:0] d1_store_q;
  logic [STAG_W-1:0] d1_tag_q[SLOTS];
  logic answer_q;
  logic [SLOTS-1:0] answer_slot_q;
  logic [SLOTS-1:0] answer_wait_q;
  logic [STAG_W-1:0] answer_tag_q[SLOTS];

  wire live_d1 = d1_q && !kill;

  // TRACKER SHADOW
  // One flag a tag, with the set the store was looked up with.
  logic [TAGS-1:0] trk_q;
  logic [TAGS-1:0] trk_set_q;
  logic [SSID_W-1:0] trk_ssid_q[TAGS];
  logic [STAG_W-1:0] tail_q;
  logic tail_set_q;

  logic [TAGS-1:0] issue_mask;
  logic [STAG_W-1:0] squash_count;
  logic [TAGS-1:0] squash_mask;

  always_comb begin
    issue_mask = '0;
    for (int p = 0; p < ISSUE; p++) if (pn_missue_valid[p]) issue_mask[issue_tag[p]] = 1'b1;
    squash_count = tail_set_q ? STAG_W'(tail_q + 1'b1 - pn_msquash_tag) : '0;
    for (int t = 0; t < TAGS; t++)
      squash_mask[t] = STAG_W'(STAG_W'(t) - pn_msquash_tag) < squash_count;
  end

  // ANSWERS BY THE RULE
  // The nearest earlier store slot of the set, else the youngest tracked
  // store of the set that does not issue now, else none.
  logic [SLOTS-1:0] expect_wait;
  logic [STAG_W-1:0] expect_tag[SLOTS];

  always_comb begin
    logic chain;
    logic [STAG_W-1:0] chain_tag;
    logic [AGE_W-1:0] best_age;
    logic [STAG_W-1:0] best_tag;
    for (int k = 0; k < SLOTS; k++) begin
      chain = 1'b0;
      chain_tag = '0;
      for (int j = 0; j < k; j++) begin
        if (d1_valid_q[j] && d1_store_q[j] && pn_mtab_set_d1[j] && slot_ssid[j] == slot_ssid[k]) begin
          chain = 1'b1;
          chain_tag = d1_tag_q[j];
        end
      end
      best_age = AGE_W'(TAGS);
      best_tag = '0;
      for (int t = 0; t < TAGS; t++) begin
        if (trk_q[t] && trk_set_q[t] && trk_ssid_q[t] == slot_ssid[k] && !issue_mask[t] &&
            AGE_W'(STAG_W'(tail_q - STAG_W'(t))) < best_age) begin
          best_age = AGE_W'(STAG_W'(tail_q - STAG_W'(t)));
          best_tag = STAG_W'(t);
        end
      end
      expect_wait[k] = d1_valid_q[k] && pn_mtab_set_d1[k] && (chain || best_age != AGE_W'(TAGS));
      expect_tag[k] = !expect_wait[k] ? '0 : chain ? chain_tag : best_tag;
    end
  end

  // Stores entering the tracker
  logic [TAGS-1:0] trk_d;
  logic [STAG_W-1:0] enter_tail;
  logic enter_any;

  always_comb begin
    trk_d = trk_q & ~issue_mask;
    if (pn_mflush) trk_d = '0;
    else if (pn_msquash_valid) trk_d = trk_d & ~squash_mask;
    enter_tail = tail_q;
    enter_any  = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if (live_d1 && d1_valid_q[k] && d1_store_q[k]) begin
        trk_d[d1_tag_q[k]] = 1'b1;
        enter_tail = d1_tag_q[k];
        enter_any = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_q          <= 1'b0;
      d1_valid_q    <= '0;
      d1_store_q    <= '0;
      answer_q      <= 1'b0;
      answer_slot_q <= '0;
      answer_wait_q <= '0;
      trk_q         <= '0;
      tail_q        <= '0;
      tail_set_q    <= 1'b0;
      for (int k = 0; k < SLOTS; k++) begin
        d1_tag_q[k]     <= '0;
        answer_tag_q[k] <= '0;
      end
    end else begin
      d1_q          <= fire;
      d1_valid_q    <= fire ? pn_mreq_slot_valid_d0 : '0;
      d1_store_q    <= fire ? pn_mreq_slot_store_d0 : '0;
      answer_q      <= live_d1;
      answer_slot_q <= live_d1 ? d1_valid_q : '0;
      answer_wait_q <= live_d1 ? expect_wait : '0;
      for (int k = 0; k < SLOTS; k++) begin
        if (fire) d1_tag_q[k] <= slot_tag[k];
        answer_tag_q[k] <= live_d1 ? expect_tag[k] : '0;
      end
      trk_q <= trk_d;
      if (pn_mflush) begin
        tail_set_q <= 1'b0;
      end else if (pn_msquash_valid) begin
        tail_q     <= STAG_W'(pn_msquash_tag - 1'b1);
        tail_set_q <= 1'b1;
      end else if (enter_any) begin
        tail_q     <= enter_tail;
        tail_set_q <= 1'b1;
      end
    end
  end

  // Set and SSID of entering stores
  always_ff @(posedge clk) begin
    for (int k = 0; k < SLOTS; k++) begin
      if (live_d1 && d1_valid_q[k] && d1_store_q[k]) begin
        trk_set_q[d1_tag_q[k]]  <= pn_mtab_set_d1[k];
        trk_ssid_q[d1_tag_q[k]] <= slot_ssid[k];
      end
    end
  end

  // TRACKER AGAINST THE SHADOW
  logic [SQ-1:0] entry_ok;
  logic [TAGS-1:0] in_window;

  always_comb begin
    logic [STAG_W-1:0] tag;
    for (int i = 0; i < SQ; i++) begin
      tag = {trk_q[i+SQ], SQ_W'(i)};
      entry_ok[i] = pn_mtrk_tracked_q[i] == (trk_q[i] || trk_q[i+SQ]) &&
          (!pn_mtrk_tracked_q[i] || (pn_mtrk_wrap_q[i] == trk_q[i+SQ] &&
          pn_mtrk_set_q[i] == trk_set_q[tag] &&
          (!trk_set_q[tag] || pn_mtrk_ssid_q[i*SSID_W+:SSID_W] == trk_ssid_q[tag])));
    end
    for (int t = 0; t < TAGS; t++)
      in_window[t] = !trk_q[t] || (tail_set_q && STAG_W'(tail_q - STAG_W'(t)) < STAG_W'(SQ));
  end

  // VIOLATION QUEUE SHADOW
  localparam integer LEVEL_W = VQ_W + 1;

  logic [SSIT_W-1:0] vq_load_q[VQ];
  logic [SSIT_W-1:0] vq_store_q[VQ];
  logic [SSID_W-1:0] vq_ssid_q[VQ];
  logic [LEVEL_W-1:0] vq_level_q;
  logic vq_ready_q;
  logic [STAGES:1] stage_q;  // a violation started this many cycles ago

  // SWEEP SHADOW
  logic sweep_pending_q;
  logic sweep_running_q;
  logic [WORD_AW-1:0] sweep_word_q;
  logic sweep_done_q;  // the last write of a sweep was made in the previous cycle

  wire sweep_busy = sweep_pending_q || sweep_running_q;
  wire vio_push = pn_mvio_valid && vq_ready_q && pn_mcsr_enable;
  wire vio_start = vq_level_q != '0 && !stage_q[1] && !sweep_busy;
  wire sweep_go = sweep_pending_q && stage_q == '0;
  wire sweep_last = sweep_running_q && sweep_word_q == WORD_AW'(WORDS - 1);
  wire [LEVEL_W-1:0] vq_level_d = vq_level_q - LEVEL_W'(vio_start) + LEVEL_W'(vio_push);

  // TABLE SHADOWS
  // table_log_q holds every violation applied at its start and every sweep
  // write, which is what the merge rule reads. table_q holds the writes as
  // the schedule makes them, which is what lookups see.
  logic [ENTRY_W-1:0] table_log_q[SSIT];
  logic [ENTRY_W-1:0] table_q[SSIT];

  // MERGE AT THE START
  wire [SSIT_W-1:0] load_index = vq_load_q[0];
  wire [SSIT_W-1:0] store_index = vq_store_q[0];
  wire [WORD_AW-1:0] load_word = load_index[SSIT_W-1:LANE_W];
  wire [WORD_AW-1:0] store_word = store_index[SSIT_W-1:LANE_W];
  wire [ENTRY_W-1:0] load_entry = table_log_q[load_index];
  wire [ENTRY_W-1:0] store_entry = table_log_q[store_index];
  wire load_set = load_entry[ENTRY_W-1];
  wire store_set = store_entry[ENTRY_W-1];
  wire [SSID_W-1:0] load_id = load_entry[SSID_W-1:0];
  wire [SSID_W-1:0] store_id = store_entry[SSID_W-1:0];
  wire same_index = load_index == store_index;
  wire same_word = load_word == store_word;
  wire [ENTRY_W-1:0] fresh = {1'b1, vq_ssid_q[0]};

  logic load_change;
  logic store_change;
  logic [ENTRY_W-1:0] load_new;
  logic [ENTRY_W-1:0] store_new;

  always_comb begin
    load_change  = 1'b0;
    store_change = 1'b0;
    load_new     = load_entry;
    store_new    = store_entry;
    if (same_index) begin
      load_change = !load_set;
      load_new = fresh;
    end else if (!load_set && !store_set) begin
      load_change  = 1'b1;
      store_change = 1'b1;
      load_new     = fresh;
      store_new    = fresh;
    end else if (!load_set) begin
      load_change = 1'b1;
      load_new = store_entry;
    end else if (!store_set) begin
      store_change = 1'b1;
      store_new = load_entry;
    end else if (load_id > store_id) begin
      load_change = 1'b1;
      load_new = store_entry;
    end else if (store_id > load_id) begin
      store_change = 1'b1;
      store_new = load_entry;
    end
  end

  // Whole new words with the changes of this violation
  function automatic logic [WORD_W-1:0] new_word(input logic [WORD_AW-1:0] word);
    logic [WORD_W-1:0] result;
    for (int lane = 0; lane < LANES; lane++) begin
      result[lane*ENTRY_W+:ENTRY_W] = table_log_q[{word, LANE_W'(lane)}];
      if (store_change && store_index == {word, LANE_W'(lane)})
        result[lane*ENTRY_W+:ENTRY_W] = store_new;
      if (load_change && load_index == {word, LANE_W'(lane)})
        result[lane*ENTRY_W+:ENTRY_W] = load_new;
    end
    return result;
  endfunction

  function automatic logic [WORD_W-1:0] lane_mask(input logic hit, input logic [LANE_W-1:0] lane);
    logic [WORD_W-1:0] result;
    result = '0;
    for (int k = 0; k < LANES; k++) if (hit && lane == LANE_W'(k)) result[k*ENTRY_W+:ENTRY_W] = '1;
    return result;
  endfunction

  wire [WORD_W-1:0] load_mask = lane_mask(load_change, load_index[LANE_W-1:0]) |
      lane_mask(store_change && same_word, store_index[LANE_W-1:0]);
  wire [WORD_W-1:0] store_mask = lane_mask(store_change, store_index[LANE_W-1:0]);

  // WRITE PLAN
  // First write in s + 3, the load's word when it changes. Second write in
  // s + 4, the store's word when both change in different words.
  logic first_en_q[STAGES:1];
  logic [WORD_AW-1:0] first_word_q[STAGES:1];
  logic [WORD_W-1:0] first_data_q[STAGES:1];
  logic [WORD_W-1:0] first_mask_q[STAGES:1];
  logic second_en_q[STAGES:1];
  logic [WORD_AW-1:0] second_word_q[STAGES:1];
  logic [WORD_W-1:0] second_data_q[STAGES:1];
  logic [WORD_W-1:0] second_mask_q[STAGES:1];

  wire plan_first = load_change || store_change;
  wire plan_second = load_change && store_change && !same_word;

  // The write of this cycle
  logic write_en;
  logic [WORD_AW-1:0] write_word;
  logic [WORD_W-1:0] write_data;
  logic [WORD_W-1:0] write_mask;

  always_comb begin
    write_en   = 1'b0;
    write_word = '0;
    write_data = '0;
    write_mask = '0;
    if (sweep_running_q) begin
      write_en   = 1'b1;
      write_word = sweep_word_q;
      write_mask = '1;
    end else if (stage_q[3] && first_en_q[3]) begin
      write_en   = 1'b1;
      write_word = first_word_q[3];
      write_data = first_data_q[3];
      write_mask = first_mask_q[3];
    end else if (stage_q[4] && second_en_q[4]) begin
      write_en   = 1'b1;
      write_word = second_word_q[4];
      write_data = second_data_q[4];
      write_mask = second_mask_q[4];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vq_level_q      <= '0;
      vq_ready_q      <= 1'b0;
      stage_q         <= '0;
      sweep_pending_q <= 1'b1;
      sweep_running_q <= 1'b0;
      sweep_word_q    <= '0;
      sweep_done_q    <= 1'b0;
    end else begin
      vq_level_q   <= vq_level_d;
      vq_ready_q   <= vq_level_d < LEVEL_W'(VQ);
      stage_q      <= {stage_q[STAGES-1:1], vio_start};
      sweep_done_q <= sweep_last;
      if (sweep_go) sweep_pending_q <= 1'b0;
      else if (pn_mcsr_clear_req && !sweep_running_q) sweep_pending_q <= 1'b1;
      if (sweep_go) begin
        sweep_running_q <= 1'b1;
        sweep_word_q    <= '0;
      end else if (sweep_running_q) begin
        sweep_word_q <= sweep_word_q + 1'b1;
        if (sweep_last) sweep_running_q <= 1'b0;
      end
    end
  end

  // Queue contents, shifted at each start
  always_ff @(posedge clk) begin
    for (int k = 0; k < VQ; k++) begin
      if (vio_push && vq_level_q - LEVEL_W'(vio_start) == LEVEL_W'(k)) begin
        vq_load_q[k]  <= index_of(pn_mvio_load_pc);
        vq_store_q[k] <= index_of(pn_mvio_store_pc);
        vq_ssid_q[k]  <= new_ssid_of(pn_mvio_load_pc);
      end else if (vio_start && k < VQ - 1) begin
        vq_load_q[k]  <= vq_load_q[k+1];
        vq_store_q[k] <= vq_store_q[k+1];
        vq_ssid_q[k]  <= vq_ssid_q[k+1];
      end
    end
  end

  // Plans and tables
  always_ff @(posedge clk) begin
    first_en_q[1]    <= plan_first;
    first_word_q[1]  <= load_change ? load_word : store_word;
    first_data_q[1]  <= load_change ? new_word(load_word) : new_word(store_word);
    first_mask_q[1]  <= load_change ? load_mask : store_mask;
    second_en_q[1]   <= plan_second;
    second_word_q[1] <= store_word;
    second_data_q[1] <= new_word(store_word);
    second_mask_q[1] <= store_mask;
    for (int k = 2; k <= STAGES; k++) begin
      first_en_q[k]    <= first_en_q[k-1];
      first_word_q[k]  <= first_word_q[k-1];
      first_data_q[k]  <= first_data_q[k-1];
      first_mask_q[k]  <= first_mask_q[k-1];
      second_en_q[k]   <= second_en_q[k-1];
      second_word_q[k] <= second_word_q[k-1];
      second_data_q[k] <= second_data_q[k-1];
      second_mask_q[k] <= second_mask_q[k-1];
    end

    if (rst_n && vio_start) begin
      if (store_change) table_log_q[store_index] <= store_new;
      if (load_change) table_log_q[load_index] <= load_new;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_n && sweep_running_q) table_log_q[{sweep_word_q, LANE_W'(lane)}] <= '0;
      if (rst_n && write_en && write_mask[lane*ENTRY_W])
        table_q[{write_word, LANE_W'(lane)}] <= write_data[lane*ENTRY_W+:ENTRY_W];
    end
  end

  // TABLE AS WRITTEN BY THE BLOCK
  // Valid bits only, for the state a sweep leaves.
  logic [SSIT-1:0] written_valid_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (pn_mtab_wr_en && pn_mtab_wr_mask[lane*ENTRY_W+ENTRY_W-1])
        written_valid_q[{pn_mtab_wr_word, LANE_W'(lane)}] <= pn_mtab_wr_data[lane*ENTRY_W+ENTRY_W-1];
    end
  end

  // LOOKUPS
  // A group sees every write made in its D0 cycle or earlier.
  logic [SLOTS-1:0] look_set_q;
  logic [SSID_W-1:0] look_ssid_q[SLOTS];
  wire look = pn_mcsr_enable && !sweep_running_q;

  always_ff @(posedge clk) begin
    logic [SSIT_W-1:0] index;
    logic [ENTRY_W-1:0] entry;
    for (int k = 0; k < SLOTS; k++) begin
      index = index_of(pn_mreq_slot_pc_d0[k*PC_W+:PC_W]);
      entry = table_q[index];
      if (write_en && write_word == index[SSIT_W-1:LANE_W] && write_mask[index[LANE_W-1:0]*ENTRY_W])
        entry = write_data[index[LANE_W-1:0]*ENTRY_W+:ENTRY_W];
      look_set_q[k]  <= look && entry[ENTRY_W-1];
      look_ssid_q[k] <= entry[SSID_W-1:0];
    end
  end

  logic [SLOTS-1:0] lookup_ok;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      lookup_ok[k] = !d1_q || !d1_valid_q[k] || (pn_mtab_set_d1[k] == look_set_q[k] &&
          (!look_set_q[k] || slot_ssid[k] == look_ssid_q[k]));
    end
  end

  // CONDITIONS
  logic answer_tags_ok;

  always_comb begin
    answer_tags_ok = 1'b1;
    for (int k = 0; k < SLOTS; k++) if (rsp_tag[k] != answer_tag_q[k]) answer_tags_ok = 1'b0;
  end

  wire ok_answer = !checking || (pn_mrsp_valid_d2 == answer_q &&
      pn_mrsp_slot_valid_d2 == answer_slot_q && pn_mrsp_wait_d2 == answer_wait_q && answer_tags_ok);
  wire ok_tracker = !checking || !rst_n || entry_ok == '1;
  wire ok_window = !checking || in_window == '1;
  wire ok_tail = !checking || !rst_n || !tail_set_q || pn_mtrk_tail_q == tail_q;
  wire ok_lookup = !checking || lookup_ok == '1;
  wire ok_ready = !checking || pn_mvio_ready == vq_ready_q;
  wire ok_level = !checking || pn_mtrn_level == vq_level_q;
  wire ok_start = !checking || !rst_n || pn_mtrn_start == vio_start;
  wire ok_read = !checking || !rst_n ||
      (!vio_start || (pn_mtrn_rd_en && pn_mtrn_rd_word == load_word)) &&
      (!stage_q[1] || (pn_mtrn_rd_en && pn_mtrn_rd_word == second_word_q[1]));
  wire ok_write = !checking || !rst_n || (pn_mtab_wr_en == write_en && (!write_en ||
      (pn_mtab_wr_word == write_word && pn_mtab_wr_data == write_data && pn_mtab_wr_mask == write_mask)));
  wire ok_swept = !checking || !sweep_done_q || written_valid_q == '0;

  // ASSERTIONS
  a_inv_answer :
  assert property (@(posedge clk) ok_answer);

  a_inv_tracker :
  assert property (@(posedge clk) ok_tracker);

  a_inv_window :
  assert property (@(posedge clk) ok_window);

  a_inv_tail :
  assert property (@(posedge clk) ok_tail);

  a_inv_lookup :
  assert property (@(posedge clk) ok_lookup);

  a_inv_ready :
  assert property (@(posedge clk) ok_ready);

  a_inv_level :
  assert property (@(posedge clk) ok_level);

  a_inv_start :
  assert property (@(posedge clk) ok_start);

  a_inv_read :
  assert property (@(posedge clk) ok_read);

  a_inv_write :
  assert property (@(posedge clk) ok_write);

  a_inv_swept :
  assert property (@(posedge clk) ok_swept);

endmodule

bind pn_mdp pn_mdp_inv_chk #(
    .SLOTS (SLOTS),
    .SSIT_W(SSIT_W),
    .SSID_W(SSID_W),
    .SQ_W  (SQ_W),
    .VQ_W  (VQ_W)
) u_mdp_inv_chk (
    .clk                  (clk),
    .rst_n                (pn_rst_sync_n),
    .pn_mreq_valid_d0     (pn_mreq_valid_d0),
    .pn_mreq_slot_valid_d0(pn_mreq_slot_valid_d0),
    .pn_mreq_slot_store_d0(pn_mreq_slot_store_d0),
    .pn_mreq_slot_pc_d0   (pn_mreq_slot_pc_d0),
    .pn_mreq_slot_tag_d0  (pn_mreq_slot_tag_d0),
    .pn_mrsp_valid_d2     (pn_mrsp_valid_d2),
    .pn_mrsp_slot_valid_d2(pn_mrsp_slot_valid_d2),
    .pn_mrsp_wait_d2      (pn_mrsp_wait_d2),
    .pn_mrsp_tag_d2       (pn_mrsp_tag_d2),
    .pn_missue_valid      (pn_missue_valid),
    .pn_missue_tag        (pn_missue_tag),
    .pn_msquash_valid     (pn_msquash_valid),
    .pn_msquash_tag       (pn_msquash_tag),
    .pn_mflush            (pn_mflush),
    .pn_mvio_valid        (pn_mvio_valid),
    .pn_mvio_ready        (pn_mvio_ready),
    .pn_mvio_load_pc      (pn_mvio_load_pc),
    .pn_mvio_store_pc     (pn_mvio_store_pc),
    .pn_mtab_set_d1       (pn_mtab_set_d1),
    .pn_mtab_ssid_d1      (pn_mtab_ssid_d1),
    .pn_mcsr_enable       (pn_mcsr_enable),
    .pn_mcsr_clear_req    (pn_mcsr_clear_req),
    .pn_mtrn_level        (pn_mtrn_level),
    .pn_mtrn_start        (u_mtrn.pn_mtrn_start_s0),
    .pn_mtrn_rd_en        (pn_mtrn_rd_en),
    .pn_mtrn_rd_word      (pn_mtrn_rd_word),
    .pn_mtab_wr_en        (u_mtab.pn_mtab_wr_en),
    .pn_mtab_wr_word      (u_mtab.pn_mtab_wr_word),
    .pn_mtab_wr_data      (u_mtab.pn_mtab_wr_data),
    .pn_mtab_wr_mask      (u_mtab.pn_mtab_wr_mask),
    .pn_mtrk_tracked_q    (u_mtrk.pn_mtrk_tracked_q),
    .pn_mtrk_wrap_q       (u_mtrk.pn_mtrk_wrap_q),
    .pn_mtrk_set_q        (u_mtrk.pn_mtrk_set_q),
    .pn_mtrk_ssid_q       (u_mtrk.pn_mtrk_ssid_q),
    .pn_mtrk_tail_q       (u_mtrk.pn_mtrk_tail_q)
);
