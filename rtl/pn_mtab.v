// Store set table copies with the lane select, the write bypass and the clear sweep.

module pn_mtab #(
    parameter integer SLOTS  = 4,
    parameter integer SSIT_W = 12,
    parameter integer SSID_W = 7,
    parameter integer SQ_W   = 6,
    parameter integer VQ_W   = 2
) (
    clk,
    rst_n,
    pn_mcsr_enable,
    pn_mcsr_clear_req,
    pn_mreq_rd_en_d0,
    pn_mreq_index_d0,
    pn_mtab_set_d1,
    pn_mtab_ssid_d1,
    pn_mtrn_rd_en,
    pn_mtrn_rd_word,
    pn_mtab_rd_data,
    pn_mtrn_wr_en,
    pn_mtrn_wr_word,
    pn_mtrn_wr_data,
    pn_mtrn_wr_mask,
    pn_mtrn_idle,
    pn_mtab_sweep_busy,
    pn_mtab_sweep_start,
    pn_mtab_sweep_done
);

  // verilator lint_off UNUSEDPARAM
  // The shared include also sizes the other units.
  `include "pn_mdp_params.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire pn_mcsr_enable;
  input wire pn_mcsr_clear_req;

  // DISPATCH LOOKUP
  input wire [SLOTS-1:0] pn_mreq_rd_en_d0;
  input wire [SLOTS*SSIT_W-1:0] pn_mreq_index_d0;
  output wire [SLOTS-1:0] pn_mtab_set_d1;
  output wire [SLOTS*SSID_W-1:0] pn_mtab_ssid_d1;

  // TRAINING
  input wire pn_mtrn_rd_en;
  input wire [WORD_AW-1:0] pn_mtrn_rd_word;
  output wire [WORD_W-1:0] pn_mtab_rd_data;
  input wire pn_mtrn_wr_en;
  input wire [WORD_AW-1:0] pn_mtrn_wr_word;
  input wire [WORD_W-1:0] pn_mtrn_wr_data;
  input wire [WORD_W-1:0] pn_mtrn_wr_mask;
  input wire pn_mtrn_idle;

  // SWEEP
  output wire pn_mtab_sweep_busy;
  output wire pn_mtab_sweep_start;
  output wire pn_mtab_sweep_done;

  // SWEEP SEQUENCER
  // The pending flag comes out of reset set, so the reset sweep starts in
  // the first cycle after reset and writes word 0 in cycle 0.
  reg pn_mtab_pending_q;
  reg pn_mtab_running_q;
  reg [WORD_AW-1:0] pn_mtab_sweep_word_q;

  wire pn_mtab_sweep_go = pn_mtab_pending_q & pn_mtrn_idle;
  wire pn_mtab_sweep_last = pn_mtab_running_q & (&pn_mtab_sweep_word_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mtab_pending_q <= 1'b1;
    end else if (pn_mtab_sweep_go) begin
      pn_mtab_pending_q <= 1'b0;
    end else if (pn_mcsr_clear_req && !pn_mtab_running_q) begin
      pn_mtab_pending_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_mtab_running_q    <= 1'b0;
      pn_mtab_sweep_word_q <= {WORD_AW{1'b0}};
    end else if (pn_mtab_sweep_go) begin
      pn_mtab_running_q    <= 1'b1;
      pn_mtab_sweep_word_q <= {WORD_AW{1'b0}};
    end else if (pn_mtab_running_q) begin
      pn_mtab_sweep_word_q <= pn_mtab_sweep_word_q + 1'b1;
      if (pn_mtab_sweep_last) pn_mtab_running_q <= 1'b0;
    end
  end

  assign pn_mtab_sweep_busy  = pn_mtab_pending_q | pn_mtab_running_q;
  assign pn_mtab_sweep_start = pn_mtab_running_q & (pn_mtab_sweep_word_q == {WORD_AW{1'b0}});
  assign pn_mtab_sweep_done  = pn_mtab_sweep_last;

  // TABLE WRITE
  // Training never writes while the sweep runs, so the sweep simply takes
  // the port.
  wire pn_mtab_wr_en = pn_mtab_running_q | pn_mtrn_wr_en;
  wire [WORD_AW-1:0] pn_mtab_wr_word = pn_mtab_running_q ? pn_mtab_sweep_word_q : pn_mtrn_wr_word;
  wire [WORD_W-1:0] pn_mtab_wr_data = pn_mtrn_wr_data & {WORD_W{~pn_mtab_running_q}};
  wire [WORD_W-1:0] pn_mtab_wr_mask = pn_mtrn_wr_mask | {WORD_W{pn_mtab_running_q}};

  // Last write, for the bypass
  reg [WORD_W-1:0] pn_mtab_byp_data_q;

  always @(posedge clk) begin
    if (pn_mtab_wr_en) pn_mtab_byp_data_q <= pn_mtab_wr_data;
  end

  // COPIES
  wire [COPIES-1:0] pn_mtab_copy_rd_en;
  wire [COPIES*WORD_AW-1:0] pn_mtab_copy_rd_word;
  wire [COPIES*WORD_W-1:0] pn_mtab_copy_data;

  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      if (copy == TRN_COPY) begin : g_train_port
        assign pn_mtab_copy_rd_en[copy] = pn_mtrn_rd_en;
        assign pn_mtab_copy_rd_word[copy*WORD_AW+:WORD_AW] = pn_mtrn_rd_word;
      end else begin : g_dispatch_port
        assign pn_mtab_copy_rd_en[copy] = pn_mreq_rd_en_d0[copy];
        assign pn_mtab_copy_rd_word[copy*WORD_AW+:WORD_AW] =
            pn_mreq_index_d0[copy*SSIT_W+LANE_W+:WORD_AW];
      end

      pn_ram_1r1w #(
          .DATA_W(WORD_W),
          .ADDR_W(WORD_AW)
      ) u_ram (
          .clk           (clk),
          .pn_ram_rd_en  (pn_mtab_copy_rd_en[copy]),
          .pn_ram_rd_addr(pn_mtab_copy_rd_word[copy*WORD_AW+:WORD_AW]),
          .pn_ram_rd_data(pn_mtab_copy_data[copy*WORD_W+:WORD_W]),
          .pn_ram_wr_en  (pn_mtab_wr_en),
          .pn_ram_wr_addr(pn_mtab_wr_word),
          .pn_ram_wr_data(pn_mtab_wr_data),
          .pn_ram_wr_mask(pn_mtab_wr_mask)
      );
    end
  endgenerate

  assign pn_mtab_rd_data = pn_mtab_copy_data[TRN_COPY*WORD_W+:WORD_W];

  // D1 LOOKUP
  // ENABLE and the sweep gate the whole group in D0, so a disabled slot
  // reads as an all-zero entry.
  wire pn_mtab_look_d0 = pn_mcsr_enable & ~pn_mtab_running_q;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [WORD_AW-1:0] pn_mtab_word_d0 = pn_mreq_index_d0[slot*SSIT_W+LANE_W+:WORD_AW];
      wire [LANE_W-1:0] pn_mtab_lane_d0 = pn_mreq_index_d0[slot*SSIT_W+:LANE_W];
      wire pn_mtab_look_slot_d0 = pn_mreq_rd_en_d0[slot] & pn_mtab_look_d0;
      wire pn_mtab_byp_hit_d0 = pn_mtab_wr_en & (pn_mtab_wr_word == pn_mtab_word_d0);
      reg [LANES-1:0] pn_mtab_lane_sel_d0;
      integer lane;

      always @(*) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          pn_mtab_lane_sel_d0[lane] = pn_mtab_look_slot_d0 & ~pn_mtab_byp_hit_d0 &
              (pn_mtab_lane_d0 == lane[LANE_W-1:0]);
        end
      end

      // Selects from flops
      // The memory returns an undefined word when the read meets a write of
      // the same word, so the write of the D0 cycle replaces it whole. The
      // word compare and the lane decode are made in D0 and registered, so
      // only an AND-OR follows the memory.
      reg [LANES-1:0] pn_mtab_lane_sel_d1;
      reg pn_mtab_byp_sel_d1;
      reg [LANE_W-1:0] pn_mtab_lane_d1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pn_mtab_lane_sel_d1 <= {LANES{1'b0}};
          pn_mtab_byp_sel_d1  <= 1'b0;
        end else begin
          pn_mtab_lane_sel_d1 <= pn_mtab_lane_sel_d0;
          pn_mtab_byp_sel_d1  <= pn_mtab_look_slot_d0 & pn_mtab_byp_hit_d0;
        end
      end

      always @(posedge clk) begin
        if (pn_mreq_rd_en_d0[slot]) pn_mtab_lane_d1 <= pn_mtab_lane_d0;
      end

      wire [ENTRY_W-1:0] pn_mtab_byp_entry_d1 = pn_mtab_byp_data_q[pn_mtab_lane_d1*ENTRY_W+:ENTRY_W];
      wire [WORD_W-1:0] pn_mtab_word_data_d1 = pn_mtab_copy_data[slot*WORD_W+:WORD_W];
      reg [ENTRY_W-1:0] pn_mtab_entry_d1;

      // Lane and bypass select
      always @(*) begin
        pn_mtab_entry_d1 = pn_mtab_byp_entry_d1 & {ENTRY_W{pn_mtab_byp_sel_d1}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          pn_mtab_entry_d1 = pn_mtab_entry_d1 |
              (pn_mtab_word_data_d1[lane*ENTRY_W+:ENTRY_W] & {ENTRY_W{pn_mtab_lane_sel_d1[lane]}});
        end
      end

      // An entry stays all zero from the sweep until training makes it valid,
      // so the SSID needs no gating with the valid bit.
      assign pn_mtab_set_d1[slot] = pn_mtab_entry_d1[ENTRY_W-1];
      assign pn_mtab_ssid_d1[slot*SSID_W+:SSID_W] = pn_mtab_entry_d1[SSID_W-1:0];
    end
  endgenerate

endmodule
