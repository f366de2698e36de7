// Store tracker with the D1 search of every slot, the in-group chain and the issue and squash clears.

module pn_mtrk #(
    parameter integer SLOTS  = 4,
    parameter integer SSIT_W = 12,
    parameter integer SSID_W = 7,
    parameter integer SQ_W   = 6,
    parameter integer VQ_W   = 2
) (
    clk,
    rst_n,
    pn_mreq_live_d1,
    pn_mreq_slot_valid_d1,
    pn_mreq_slot_store_d1,
    pn_mreq_slot_tag_d1,
    pn_mtab_set_d1,
    pn_mtab_ssid_d1,
    pn_missue_valid,
    pn_missue_tag,
    pn_msquash_valid,
    pn_msquash_tag,
    pn_mflush,
    pn_mtrk_wait_d1,
    pn_mtrk_tag_d1
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also sizes the table, the queue and the registers.
  `include "pn_mdp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LEAVES = 2 * SQ;  // search tree, entries above the tail then at or below it
  localparam integer NODES = 2 * LEAVES;  // heap numbering from 1, leaves from LEAVES up
  localparam integer BANK_W = SLOTS > 1 ? $clog2(SLOTS) : 1;
  localparam integer BANKS = 1 << BANK_W;  // entry write banks by the low index bits

  input wire clk;
  input wire rst_n;

  // D1 GROUP
  input wire pn_mreq_live_d1;
  input wire [SLOTS-1:0] pn_mreq_slot_valid_d1;
  input wire [SLOTS-1:0] pn_mreq_slot_store_d1;
  input wire [SLOTS*STAG_W-1:0] pn_mreq_slot_tag_d1;
  input wire [SLOTS-1:0] pn_mtab_set_d1;
  input wire [SLOTS*SSID_W-1:0] pn_mtab_ssid_d1;

  // STORE ISSUE, SQUASH AND FLUSH
  input wire [ISSUE-1:0] pn_missue_valid;
  input wire [ISSUE*STAG_W-1:0] pn_missue_tag;
  input wire pn_msquash_valid;
  input wire [STAG_W-1:0] pn_msquash_tag;
  input wire pn_mflush;

  // ANSWER
  output wire [SLOTS-1:0] pn_mtrk_wait_d1;
  output wire [SLOTS*STAG_W-1:0] pn_mtrk_tag_d1;

  genvar entry;
  genvar slot;
  genvar node;
  genvar bank;

  // ENTRIES
  // Only the tracked bits and the tail are reset, and no answer or update
  // depends on the other fields of an untracked entry.
  reg [SQ-1:0] pn_mtrk_tracked_q;
  reg [SQ-1:0] pn_mtrk_wrap_q;  // wrap bit of the stored tag
  reg [SQ-1:0] pn_mtrk_set_q;
  reg [SQ*SSID_W-1:0] pn_mtrk_ssid_q;
  reg [STAG_W-1:0] pn_mtrk_tail_q;
  reg [SQ-1:0] pn_mtrk_tail_le_q;  // bit i set when i <= tail index

  wire [STAG_W-1:0] pn_mtrk_tail_next = pn_mtrk_tail_q + 1'b1;

  // ISSUE DECODE
  // Formed while the table is read, so the issue ports stay off the path from
  // the memory outputs.
  reg [SQ-1:0] pn_mtrk_issue_hit;
  integer port;
  integer bit_index;

  always @(*) begin
    pn_mtrk_issue_hit = {SQ{1'b0}};
    for (port = 0; port < ISSUE; port = port + 1) begin
      for (bit_index = 0; bit_index < SQ; bit_index = bit_index + 1) begin
        if (pn_missue_valid[port] &&
            pn_missue_tag[port*STAG_W+:SQ_W] == bit_index[SQ_W-1:0] &&
            pn_missue_tag[port*STAG_W+SQ_W] == pn_mtrk_wrap_q[bit_index]) begin
          pn_mtrk_issue_hit[bit_index] = 1'b1;
        end
      end
    end
  end

  // Candidates before the SSID compare, split by the tail
  wire [SQ-1:0] pn_mtrk_base = pn_mtrk_tracked_q & pn_mtrk_set_q & ~pn_mtrk_issue_hit;
  wire [SQ-1:0] pn_mtrk_base_at_tail = pn_mtrk_base & pn_mtrk_tail_le_q;
  wire [SQ-1:0] pn_mtrk_base_above_tail = pn_mtrk_base & ~pn_mtrk_tail_le_q;

  // GROUP STORES
  wire [SLOTS-1:0] pn_mtrk_store_d1 =
      {SLOTS{pn_mreq_live_d1}} & pn_mreq_slot_valid_d1 & pn_mreq_slot_store_d1;
  wire [SLOTS-1:0] pn_mtrk_last_d1;
  wire [SLOTS*STAG_W-1:0] pn_mtrk_last_tag_d1;
  wire [SLOTS*SQ-1:0] pn_mtrk_last_le_d1;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_last
      wire [STAG_W-1:0] pn_mtrk_slot_tag_d1 = pn_mreq_slot_tag_d1[slot*STAG_W+:STAG_W];

      if (slot == SLOTS - 1) begin : g_top
        assign pn_mtrk_last_d1[slot] = pn_mtrk_store_d1[slot];
      end else begin : g_below
        assign pn_mtrk_last_d1[slot] =
            pn_mtrk_store_d1[slot] & ~(|pn_mtrk_store_d1[SLOTS-1:slot+1]);
      end

      assign pn_mtrk_last_tag_d1[slot*STAG_W+:STAG_W] =
          pn_mtrk_slot_tag_d1 & {STAG_W{pn_mtrk_last_d1[slot]}};

      assign pn_mtrk_last_le_d1[slot*SQ] = pn_mtrk_last_d1[slot];
      for (entry = 1; entry < SQ; entry = entry + 1) begin : g_le
        localparam [SQ_W-1:0] INDEX = entry;
        assign pn_mtrk_last_le_d1[slot*SQ+entry] =
            pn_mtrk_last_d1[slot] & (INDEX <= pn_mtrk_slot_tag_d1[SQ_W-1:0]);
      end
    end
  endgenerate

  reg [STAG_W-1:0] pn_mtrk_enter_tail;
  reg [SQ-1:0] pn_mtrk_enter_le;
  integer last;

  always @(*) begin
    pn_mtrk_enter_tail = {STAG_W{1'b0}};
    pn_mtrk_enter_le   = {SQ{1'b0}};
    for (last = 0; last < SLOTS; last = last + 1) begin
      pn_mtrk_enter_tail = pn_mtrk_enter_tail | pn_mtrk_last_tag_d1[last*STAG_W+:STAG_W];
      pn_mtrk_enter_le   = pn_mtrk_enter_le | pn_mtrk_last_le_d1[last*SQ+:SQ];
    end
  end

  // SQUASH RANGE
  // The tracked stores span at most SQ tags ending at the tail, so the range
  // from F to the tail is a thermometer of F against the registered one of the
  // tail, and the late squash tag only passes a decoder and a few gates.
  wire [SQ_W-1:0] pn_mtrk_first_index = pn_msquash_tag[SQ_W-1:0];
  wire [SQ-1:0] pn_mtrk_first_ge;
  wire pn_mtrk_first_zero = (pn_mtrk_first_index == {SQ_W{1'b0}});

  generate
    for (entry = 0; entry < SQ - 1; entry = entry + 1) begin : g_first
      localparam [SQ_W-1:0] INDEX = entry;
      assign pn_mtrk_first_ge[entry] = (INDEX >= pn_mtrk_first_index);
    end
  endgenerate

  assign pn_mtrk_first_ge[SQ-1] = 1'b1;

  // F = tail + 1 squashes nothing. Every other count with F one index past the
  // tail is SQ, which the wrapped range below already covers whole.
  wire pn_mtrk_count_zero = (pn_msquash_tag == pn_mtrk_tail_next);
  wire pn_mtrk_first_le_tail = pn_mtrk_tail_le_q[pn_mtrk_first_index];
  wire [SQ-1:0] pn_mtrk_range = pn_mtrk_first_le_tail ?
      (pn_mtrk_first_ge & pn_mtrk_tail_le_q) : (pn_mtrk_first_ge | pn_mtrk_tail_le_q);
  wire [SQ-1:0] pn_mtrk_drop = pn_mtrk_range & {SQ{pn_msquash_valid & ~pn_mtrk_count_zero}};

  // The tail after a squash is F - 1, whose thermometer is the entries below F,
  // or all of them when F sits at index 0.
  wire [STAG_W-1:0] pn_mtrk_squash_tail = pn_msquash_tag - 1'b1;
  wire [SQ-1:0] pn_mtrk_squash_le = ~pn_mtrk_first_ge | {SQ{pn_mtrk_first_zero}};

  // TAIL
  // A flush leaves the tail as it is, because nothing reads it while the
  // tracker is empty. The group is dead then, so no store enters either.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mtrk_tail_q    <= {STAG_W{1'b0}};
      pn_mtrk_tail_le_q <= {{(SQ - 1) {1'b0}}, 1'b1};
    end else if (pn_msquash_valid && !pn_mflush) begin
      pn_mtrk_tail_q    <= pn_mtrk_squash_tail;
      pn_mtrk_tail_le_q <= pn_mtrk_squash_le;
    end else if (|pn_mtrk_store_d1) begin
      pn_mtrk_tail_q    <= pn_mtrk_enter_tail;
      pn_mtrk_tail_le_q <= pn_mtrk_enter_le;
    end
  end

  // ENTRY WRITE BANKS
  // The stores of a group hold consecutive tags, so their indices differ in
  // the low bits. Each bank of entries sharing those bits takes its data from
  // one small select, which keeps the SSID lines of the table to a few loads
  // besides the search.
  wire [BANKS-1:0] pn_mtrk_bank_wrap_d1;
  wire [BANKS-1:0] pn_mtrk_bank_set_d1;
  wire [BANKS*SSID_W-1:0] pn_mtrk_bank_ssid_d1;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      reg pn_mtrk_wrap;
      reg pn_mtrk_set;
      reg [SSID_W-1:0] pn_mtrk_ssid;
      integer k;

      always @(*) begin
        pn_mtrk_wrap = 1'b0;
        pn_mtrk_set  = 1'b0;
        pn_mtrk_ssid = {SSID_W{1'b0}};
        for (k = 0; k < SLOTS; k = k + 1) begin
          if (pn_mtrk_store_d1[k] && pn_mreq_slot_tag_d1[k*STAG_W+:BANK_W] == bank[BANK_W-1:0]) begin
            pn_mtrk_wrap = pn_mtrk_wrap | pn_mreq_slot_tag_d1[k*STAG_W+SQ_W];
            pn_mtrk_set  = pn_mtrk_set | pn_mtab_set_d1[k];
            pn_mtrk_ssid = pn_mtrk_ssid | pn_mtab_ssid_d1[k*SSID_W+:SSID_W];
          end
        end
      end

      assign pn_mtrk_bank_wrap_d1[bank] = pn_mtrk_wrap;
      assign pn_mtrk_bank_set_d1[bank] = pn_mtrk_set;
      assign pn_mtrk_bank_ssid_d1[bank*SSID_W+:SSID_W] = pn_mtrk_ssid;
    end
  endgenerate

  // ENTRY UPDATE
  // A store entering over an entry whose old store issues in the same cycle
  // stays tracked. Squash and flush kill the D1 group, so they never meet an
  // entering store.
  generate
    for (entry = 0; entry < SQ; entry = entry + 1) begin : g_entry
      localparam [SQ_W-1:0] INDEX = entry;
      localparam integer BANK = entry % BANKS;
      reg pn_mtrk_enter;
      integer k;

      always @(*) begin
        pn_mtrk_enter = 1'b0;
        for (k = 0; k < SLOTS; k = k + 1) begin
          if (pn_mtrk_store_d1[k] && pn_mreq_slot_tag_d1[k*STAG_W+:SQ_W] == INDEX) begin
            pn_mtrk_enter = 1'b1;
          end
        end
      end

      wire pn_mtrk_leave = pn_mtrk_issue_hit[entry] | pn_mtrk_drop[entry];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pn_mtrk_tracked_q[entry] <= 1'b0;
        end else begin
          pn_mtrk_tracked_q[entry] <= ~pn_mflush &
              (pn_mtrk_enter | (pn_mtrk_tracked_q[entry] & ~pn_mtrk_leave));
        end
      end

      always @(posedge clk) begin
        if (pn_mtrk_enter) begin
          pn_mtrk_wrap_q[entry] <= pn_mtrk_bank_wrap_d1[BANK];
          pn_mtrk_set_q[entry] <= pn_mtrk_bank_set_d1[BANK];
          pn_mtrk_ssid_q[entry*SSID_W+:SSID_W] <= pn_mtrk_bank_ssid_d1[BANK*SSID_W+:SSID_W];
        end
      end
    end
  endgenerate

  // D1 SEARCH
  // Each slot compares its SSID with every entry. The leaves of a binary tree
  // hold the candidates above the tail index, then those at or below it, and
  // the tree keeps the highest leaf, which is the youngest store, with its
  // index and stored wrap.
  wire [SLOTS-1:0] pn_mtrk_found_d1;
  wire [SLOTS*STAG_W-1:0] pn_mtrk_found_tag_d1;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_search
      wire [SSID_W-1:0] pn_mtrk_slot_ssid_d1 = pn_mtab_ssid_d1[slot*SSID_W+:SSID_W];
      wire [SQ-1:0] pn_mtrk_match_d1;
      wire [NODES-1:1] pn_mtrk_any_d1;
      wire [NODES-1:1] pn_mtrk_wrap_d1;
      wire [(NODES-1)*SQ_W-1:0] pn_mtrk_index_d1;  // node n at (n - 1) * SQ_W

      for (entry = 0; entry < SQ; entry = entry + 1) begin : g_match
        assign pn_mtrk_match_d1[entry] =
            (pn_mtrk_ssid_q[entry*SSID_W+:SSID_W] == pn_mtrk_slot_ssid_d1);
      end

      // Leaves
      for (node = LEAVES; node < NODES; node = node + 1) begin : g_leaf
        localparam integer ENTRY = (node - LEAVES) % SQ;
        localparam [SQ_W-1:0] INDEX = ENTRY[SQ_W-1:0];
        if (node - LEAVES < SQ) begin : g_above_tail
          assign pn_mtrk_any_d1[node] = pn_mtrk_base_above_tail[ENTRY] & pn_mtrk_match_d1[ENTRY];
        end else begin : g_at_tail
          assign pn_mtrk_any_d1[node] = pn_mtrk_base_at_tail[ENTRY] & pn_mtrk_match_d1[ENTRY];
        end
        assign pn_mtrk_wrap_d1[node] = pn_mtrk_wrap_q[ENTRY];
        assign pn_mtrk_index_d1[(node-1)*SQ_W+:SQ_W] = INDEX;
      end

      // Inner nodes keep the upper child when it holds a candidate
      for (node = 1; node < LEAVES; node = node + 1) begin : g_node
        wire pn_mtrk_upper_d1 = pn_mtrk_any_d1[2*node+1];
        assign pn_mtrk_any_d1[node] = pn_mtrk_upper_d1 | pn_mtrk_any_d1[2*node];
        assign pn_mtrk_wrap_d1[node] = pn_mtrk_upper_d1 ?
            pn_mtrk_wrap_d1[2*node+1] : pn_mtrk_wrap_d1[2*node];
        assign pn_mtrk_index_d1[(node-1)*SQ_W+:SQ_W] = pn_mtrk_upper_d1 ?
            pn_mtrk_index_d1[(2*node)*SQ_W+:SQ_W] : pn_mtrk_index_d1[(2*node-1)*SQ_W+:SQ_W];
      end

      assign pn_mtrk_found_d1[slot] = pn_mtrk_any_d1[1];
      assign pn_mtrk_found_tag_d1[slot*STAG_W+:STAG_W] = {
        pn_mtrk_wrap_d1[1], pn_mtrk_index_d1[0+:SQ_W]
      };
    end
  endgenerate

  // IN-GROUP CHAIN
  // The nearest earlier store slot of the same set wins over the tracker.
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_answer
      wire [STAG_W-1:0] pn_mtrk_tracker_tag_d1 = pn_mtrk_found_tag_d1[slot*STAG_W+:STAG_W];
      wire pn_mtrk_chain_d1;
      wire [STAG_W-1:0] pn_mtrk_chain_tag_d1;

      if (slot == 0) begin : g_first_slot
        assign pn_mtrk_chain_d1 = 1'b0;
        assign pn_mtrk_chain_tag_d1 = {STAG_W{1'b0}};
      end else begin : g_later_slot
        wire [slot-1:0] pn_mtrk_same_d1;
        wire [slot-1:0] pn_mtrk_nearest_d1;
        reg [STAG_W-1:0] pn_mtrk_nearest_tag_d1;
        wire [SSID_W-1:0] pn_mtrk_slot_ssid_d1 = pn_mtab_ssid_d1[slot*SSID_W+:SSID_W];
        integer j;

        for (node = 0; node < slot; node = node + 1) begin : g_earlier
          assign pn_mtrk_same_d1[node] = pn_mreq_slot_valid_d1[node] &
              pn_mreq_slot_store_d1[node] & pn_mtab_set_d1[node] &
              (pn_mtab_ssid_d1[node*SSID_W+:SSID_W] == pn_mtrk_slot_ssid_d1);
          if (node == slot - 1) begin : g_adjacent
            assign pn_mtrk_nearest_d1[node] = pn_mtrk_same_d1[node];
          end else begin : g_farther
            assign pn_mtrk_nearest_d1[node] =
                pn_mtrk_same_d1[node] & ~(|pn_mtrk_same_d1[slot-1:node+1]);
          end
        end

        always @(*) begin
          pn_mtrk_nearest_tag_d1 = {STAG_W{1'b0}};
          for (j = 0; j < slot; j = j + 1) begin
            pn_mtrk_nearest_tag_d1 = pn_mtrk_nearest_tag_d1 |
                (pn_mreq_slot_tag_d1[j*STAG_W+:STAG_W] & {STAG_W{pn_mtrk_nearest_d1[j]}});
          end
        end

        assign pn_mtrk_chain_d1 = |pn_mtrk_same_d1;
        assign pn_mtrk_chain_tag_d1 = pn_mtrk_nearest_tag_d1;
      end

      // The SSID of a slot without a set is not forced to zero, so the set
      // bit gates the answer.
      assign pn_mtrk_wait_d1[slot] = pn_mreq_slot_valid_d1[slot] & pn_mtab_set_d1[slot] &
          (pn_mtrk_chain_d1 | pn_mtrk_found_d1[slot]);
      assign pn_mtrk_tag_d1[slot*STAG_W+:STAG_W] =
          (pn_mtrk_chain_d1 ? pn_mtrk_chain_tag_d1 : pn_mtrk_tracker_tag_d1) &
          {STAG_W{pn_mtrk_wait_d1[slot]}};
    end
  endgenerate

endmodule
