// Target tables with the write bypass, the lookup select and the clear sweep.

module pn_itab #(
    parameter integer T0_W   = 9,
    parameter integer NT     = 4,
    parameter integer TAB_W  = 8,
    parameter integer RING_W = 5,
    parameter integer UQ_W   = 3
) (
    clk,
    rst_n,
    pn_icsr_enable,
    pn_ireq_fire_p0,
    pn_ireq_t0_index_p0,
    pn_ireq_index_p0,
    pn_ireq_tag_p0,
    pn_iupd_t0_we,
    pn_iupd_t0_index,
    pn_iupd_t0_wdata,
    pn_iupd_index,
    pn_iupd_we,
    pn_iupd_wdata,
    pn_iupd_u_we,
    pn_iupd_u_wdata,
    pn_itab_u,
    pn_itab_sweep,
    pn_itab_hit_p1,
    pn_itab_target_p1,
    pn_itab_strong_p1,
    pn_itab_chunk_p1,
    pn_itab_prov_p1,
    pn_itab_alt_p1,
    pn_itab_prov_target_p1,
    pn_itab_prov_ctr_p1,
    pn_itab_alt_target_p1
);

  // verilator lint_off UNUSEDPARAM
  // The shared includes also size and hash for the other units.
  `include "pn_itp_params.vh"
  `include "pn_itp_hash.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire pn_icsr_enable;

  // LOOKUP
  input wire pn_ireq_fire_p0;
  input wire [T0_W-1:0] pn_ireq_t0_index_p0;
  input wire [NT*TAB_W-1:0] pn_ireq_index_p0;
  input wire [NT*ITAG_W-1:0] pn_ireq_tag_p0;

  // TABLE WRITES
  input wire pn_iupd_t0_we;
  input wire [T0_W-1:0] pn_iupd_t0_index;
  input wire [T0E_W-1:0] pn_iupd_t0_wdata;
  input wire [NT*TAB_W-1:0] pn_iupd_index;
  input wire [NT-1:0] pn_iupd_we;
  input wire [NT*TABE_W-1:0] pn_iupd_wdata;
  input wire [NT-1:0] pn_iupd_u_we;
  input wire [NT-1:0] pn_iupd_u_wdata;
  output wire [NT-1:0] pn_itab_u;

  // ANSWER AND RECORD
  output wire pn_itab_sweep;
  output wire pn_itab_hit_p1;
  output wire [TGT_W-1:0] pn_itab_target_p1;
  output wire pn_itab_strong_p1;
  output wire [CHUNK_W-1:0] pn_itab_chunk_p1;
  output wire [LVL_W-1:0] pn_itab_prov_p1;
  output wire [LVL_W-1:0] pn_itab_alt_p1;
  output wire [TGT_W-1:0] pn_itab_prov_target_p1;
  output wire [CTR_W-1:0] pn_itab_prov_ctr_p1;
  output wire [TGT_W-1:0] pn_itab_alt_target_p1;

  // Level 0 is T0 and level k is Tk, as in the provider code less one.
  localparam integer LEVELS = NT + 1;
  localparam integer BANK_AW_MAX = 7;  // 128-entry memories
  localparam integer T0_AW = (T0_W < BANK_AW_MAX) ? T0_W : BANK_AW_MAX;
  localparam integer TAB_AW = (TAB_W < BANK_AW_MAX) ? TAB_W : BANK_AW_MAX;
  localparam integer SWEEP_W = (T0_AW > TAB_AW) ? T0_AW : TAB_AW;

  // entry fields above the target
  localparam integer ENT_CTR = TGT_W;
  localparam integer ENT_TAG = TGT_W + CTR_W;

  // CLEAR SWEEP
  // The sweep writes one row of every bank a cycle, so it ends with the
  // deepest bank.
  reg pn_itab_sweep_q;
  reg [SWEEP_W-1:0] pn_itab_sweep_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_itab_sweep_q     <= 1'b1;
      pn_itab_sweep_row_q <= {SWEEP_W{1'b0}};
    end else if (pn_itab_sweep_q) begin
      pn_itab_sweep_row_q <= pn_itab_sweep_row_q + 1'b1;
      if (&pn_itab_sweep_row_q) pn_itab_sweep_q <= 1'b0;
    end
  end

  assign pn_itab_sweep = pn_itab_sweep_q;

  // P1 REGISTERS
  reg pn_itab_rd_p1;  // a block was accepted in the previous cycle
  reg [NT*ITAG_W-1:0] pn_itab_tag_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pn_itab_rd_p1 <= 1'b0;
    else pn_itab_rd_p1 <= pn_ireq_fire_p0;
  end

  always @(posedge clk) begin
    if (pn_ireq_fire_p0) pn_itab_tag_p1 <= pn_ireq_tag_p0;
  end

  // TABLES
  wire [LEVELS-1:0] pn_itab_hit_lvl_p1;
  wire [LEVELS-1:0] pn_itab_ctr_zero_lvl_p1;
  wire [LEVELS-1:0] pn_itab_ctr_max_lvl_p1;
  wire [LEVELS*TGT_W-1:0] pn_itab_target_lvl_p1;
  wire [LEVELS*CTR_W-1:0] pn_itab_ctr_lvl_p1;
  wire [LEVELS*CHUNK_W-1:0] pn_itab_chunk_lvl_p1;
  wire [T0E_W-1:0] pn_itab_t0_entry_p1;  // after the bypass
  wire [NT*TABE_W-1:0] pn_itab_entry_p1;

  genvar level;
  genvar bank;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer IDX_W = (level == 0) ? T0_W : TAB_W;
      localparam integer ENT_W = (level == 0) ? T0E_W : TABE_W;
      localparam integer AW = (level == 0) ? T0_AW : TAB_AW;
      localparam integer BANKS = 1 << (IDX_W - AW);
      localparam integer SEL_W = (BANKS > 1) ? IDX_W - AW : 1;

      wire [IDX_W-1:0] pn_itab_rd_index_p0;
      wire pn_itab_wr_en;
      wire [IDX_W-1:0] pn_itab_wr_index;
      wire [ENT_W-1:0] pn_itab_wr_data;
      wire [ENT_W-1:0] pn_itab_ent_p1;
      wire pn_itab_tag_eq_p1;

      // Read index and last write
      reg [IDX_W-1:0] pn_itab_index_p1;
      reg pn_itab_byp_we_q;
      reg [IDX_W-1:0] pn_itab_byp_index_q;
      reg [ENT_W-1:0] pn_itab_byp_data_q;

      always @(posedge clk) begin
        if (pn_ireq_fire_p0) pn_itab_index_p1 <= pn_itab_rd_index_p0;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) pn_itab_byp_we_q <= 1'b0;
        else pn_itab_byp_we_q <= pn_itab_wr_en & ~pn_itab_sweep_q;
      end

      always @(posedge clk) begin
        if (pn_itab_wr_en) begin
          pn_itab_byp_index_q <= pn_itab_wr_index;
          pn_itab_byp_data_q  <= pn_itab_wr_data;
        end
      end

      // A write reaches the memory at the edge that samples the read of the
      // same entry, and the macro's data is then undefined. The select is
      // formed from flops, so the data path only gains the AND-OR below.
      wire pn_itab_byp_p1 = pn_itab_rd_p1 & pn_itab_byp_we_q &
          (pn_itab_byp_index_q == pn_itab_index_p1);

      // Banks
      wire [BANKS-1:0] pn_itab_bank_sel_p1;
      wire [BANKS*ENT_W-1:0] pn_itab_bank_data_p1;
      wire [BANKS*CHUNK_W-1:0] pn_itab_bank_chunk_p1;

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam [SEL_W-1:0] BANK = bank;
        wire pn_itab_rd_bank_p0;
        wire pn_itab_wr_bank;
        wire pn_itab_bank_p1;

        if (BANKS > 1) begin : g_upper
          assign pn_itab_rd_bank_p0 = (pn_itab_rd_index_p0[IDX_W-1:AW] == BANK);
          assign pn_itab_wr_bank    = (pn_itab_wr_index[IDX_W-1:AW] == BANK);
          assign pn_itab_bank_p1    = (pn_itab_index_p1[IDX_W-1:AW] == BANK);
        end else begin : g_single
          assign pn_itab_rd_bank_p0 = 1'b1;
          assign pn_itab_wr_bank    = 1'b1;
          assign pn_itab_bank_p1    = 1'b1;
        end

        assign pn_itab_bank_sel_p1[bank] = pn_itab_rd_p1 & ~pn_itab_byp_p1 & pn_itab_bank_p1;

        // Sweep rows take the write port
        wire pn_itab_ram_we = pn_itab_sweep_q | (pn_itab_wr_en & pn_itab_wr_bank);
        wire [AW-1:0] pn_itab_ram_waddr = pn_itab_sweep_q ? pn_itab_sweep_row_q[AW-1:0] :
            pn_itab_wr_index[AW-1:0];
        wire [ENT_W-1:0] pn_itab_ram_wdata = pn_itab_wr_data & {ENT_W{~pn_itab_sweep_q}};

        pn_ram_1r1w #(
            .DATA_W(ENT_W),
            .ADDR_W(AW)
        ) u_ram (
            .clk           (clk),
            .pn_ram_rd_en  (pn_ireq_fire_p0 & pn_itab_rd_bank_p0),
            .pn_ram_rd_addr(pn_itab_rd_index_p0[AW-1:0]),
            .pn_ram_rd_data(pn_itab_bank_data_p1[bank*ENT_W+:ENT_W]),
            .pn_ram_wr_en  (pn_itab_ram_we),
            .pn_ram_wr_addr(pn_itab_ram_waddr),
            .pn_ram_wr_data(pn_itab_ram_wdata),
            .pn_ram_wr_mask({ENT_W{1'b1}})
        );

        // Chunk of every bank output, beside the tag compare
        assign pn_itab_bank_chunk_p1[bank*CHUNK_W+:CHUNK_W] = pn_itp_chunk(
            pn_itab_bank_data_p1[bank*ENT_W+:TGT_W]
        );
      end

      // Bank and bypass select
      reg [ENT_W-1:0] pn_itab_sel_data_p1;
      reg [CHUNK_W-1:0] pn_itab_sel_chunk_p1;
      integer b;

      always @(*) begin
        pn_itab_sel_data_p1 = pn_itab_byp_data_q & {ENT_W{pn_itab_byp_p1}};
        pn_itab_sel_chunk_p1 = pn_itp_chunk(pn_itab_byp_data_q[TGT_W-1:0]) &
            {CHUNK_W{pn_itab_byp_p1}};
        for (b = 0; b < BANKS; b = b + 1) begin
          pn_itab_sel_data_p1 = pn_itab_sel_data_p1 |
              (pn_itab_bank_data_p1[b*ENT_W+:ENT_W] & {ENT_W{pn_itab_bank_sel_p1[b]}});
          pn_itab_sel_chunk_p1 = pn_itab_sel_chunk_p1 |
              (pn_itab_bank_chunk_p1[b*CHUNK_W+:CHUNK_W] & {CHUNK_W{pn_itab_bank_sel_p1[b]}});
        end
      end

      // Port slices and entries after the bypass
      if (level == 0) begin : g_base
        assign pn_itab_rd_index_p0 = pn_ireq_t0_index_p0;
        assign pn_itab_wr_en       = pn_iupd_t0_we;
        assign pn_itab_wr_index    = pn_iupd_t0_index;
        assign pn_itab_wr_data     = pn_iupd_t0_wdata;
        assign pn_itab_t0_entry_p1 = pn_itab_sel_data_p1;
        assign pn_itab_ent_p1      = pn_itab_t0_entry_p1;
        assign pn_itab_tag_eq_p1   = 1'b1;
      end else begin : g_tagged
        assign pn_itab_rd_index_p0 = pn_ireq_index_p0[(level-1)*TAB_W+:TAB_W];
        assign pn_itab_wr_en = pn_iupd_we[level-1];
        assign pn_itab_wr_index = pn_iupd_index[(level-1)*TAB_W+:TAB_W];
        assign pn_itab_wr_data = pn_iupd_wdata[(level-1)*TABE_W+:TABE_W];
        assign pn_itab_entry_p1[(level-1)*TABE_W+:TABE_W] = pn_itab_sel_data_p1;
        assign pn_itab_ent_p1 = pn_itab_entry_p1[(level-1)*TABE_W+:TABE_W];
        assign pn_itab_tag_eq_p1 = (pn_itab_ent_p1[ENT_TAG+:ITAG_W] ==
            pn_itab_tag_p1[(level-1)*ITAG_W+:ITAG_W]);
      end

      // Level results
      wire [CTR_W-1:0] pn_itab_ent_ctr_p1 = pn_itab_ent_p1[ENT_CTR+:CTR_W];

      assign pn_itab_hit_lvl_p1[level] = pn_itab_rd_p1 & pn_itab_ent_p1[ENT_W-1] & pn_itab_tag_eq_p1;
      assign pn_itab_ctr_zero_lvl_p1[level] = (pn_itab_ent_ctr_p1 == {CTR_W{1'b0}});
      assign pn_itab_ctr_max_lvl_p1[level] = (pn_itab_ent_ctr_p1 == CTR_MAX);
      assign pn_itab_target_lvl_p1[level*TGT_W+:TGT_W] = pn_itab_ent_p1[TGT_W-1:0];
      assign pn_itab_ctr_lvl_p1[level*CTR_W+:CTR_W] = pn_itab_ent_ctr_p1;
      assign pn_itab_chunk_lvl_p1[level*CHUNK_W+:CHUNK_W] = pn_itab_sel_chunk_p1;
    end
  endgenerate

  // PROVIDER, ALTERNATE AND USED ENTRY
  // The provider is the highest level that hits and the alternate the next
  // one down. T0 takes part as level 0 when its entry is valid.
  reg [LEVELS-1:0] pn_itab_prov_sel_p1;
  reg [LEVELS-1:0] pn_itab_alt_sel_p1;
  reg pn_itab_above_one_p1;
  reg pn_itab_above_two_p1;
  integer i;
  integer j;

  always @(*) begin
    pn_itab_above_one_p1 = 1'b0;
    pn_itab_above_two_p1 = 1'b0;
    for (i = NT; i >= 0; i = i - 1) begin
      pn_itab_prov_sel_p1[i] = pn_itab_hit_lvl_p1[i] & ~pn_itab_above_one_p1;
      pn_itab_alt_sel_p1[i] = pn_itab_hit_lvl_p1[i] & pn_itab_above_one_p1 & ~pn_itab_above_two_p1;
      pn_itab_above_two_p1 = pn_itab_above_two_p1 | (pn_itab_above_one_p1 & pn_itab_hit_lvl_p1[i]);
      pn_itab_above_one_p1 = pn_itab_above_one_p1 | pn_itab_hit_lvl_p1[i];
    end
  end

  // An alternate exists only under a tagged provider.
  wire pn_itab_use_alt_p1 = |(pn_itab_prov_sel_p1 & pn_itab_ctr_zero_lvl_p1) & |pn_itab_alt_sel_p1;
  wire [LEVELS-1:0] pn_itab_used_sel_p1 = pn_itab_use_alt_p1 ? pn_itab_alt_sel_p1 : pn_itab_prov_sel_p1;
  wire [LEVELS-1:0] pn_itab_answer_sel_p1 = pn_itab_used_sel_p1 & {LEVELS{pn_icsr_enable}};

  // SELECTS
  reg [TGT_W-1:0] pn_itab_target_sel_p1;
  reg [CHUNK_W-1:0] pn_itab_chunk_sel_p1;
  reg [TGT_W-1:0] pn_itab_prov_target_sel_p1;
  reg [CTR_W-1:0] pn_itab_prov_ctr_sel_p1;
  reg [TGT_W-1:0] pn_itab_alt_target_sel_p1;
  reg [LVL_W-1:0] pn_itab_prov_code_p1;
  reg [LVL_W-1:0] pn_itab_alt_code_p1;

  always @(*) begin
    pn_itab_target_sel_p1      = {TGT_W{1'b0}};
    pn_itab_chunk_sel_p1       = {CHUNK_W{1'b0}};
    pn_itab_prov_target_sel_p1 = {TGT_W{1'b0}};
    pn_itab_prov_ctr_sel_p1    = {CTR_W{1'b0}};
    pn_itab_alt_target_sel_p1  = {TGT_W{1'b0}};
    pn_itab_prov_code_p1       = LVL_NONE;
    pn_itab_alt_code_p1        = LVL_NONE;
    for (j = 0; j < LEVELS; j = j + 1) begin
      pn_itab_target_sel_p1 = pn_itab_target_sel_p1 |
          (pn_itab_target_lvl_p1[j*TGT_W+:TGT_W] & {TGT_W{pn_itab_answer_sel_p1[j]}});
      pn_itab_chunk_sel_p1 = pn_itab_chunk_sel_p1 |
          (pn_itab_chunk_lvl_p1[j*CHUNK_W+:CHUNK_W] & {CHUNK_W{pn_itab_answer_sel_p1[j]}});
      pn_itab_prov_target_sel_p1 = pn_itab_prov_target_sel_p1 |
          (pn_itab_target_lvl_p1[j*TGT_W+:TGT_W] & {TGT_W{pn_itab_prov_sel_p1[j]}});
      pn_itab_prov_ctr_sel_p1 = pn_itab_prov_ctr_sel_p1 |
          (pn_itab_ctr_lvl_p1[j*CTR_W+:CTR_W] & {CTR_W{pn_itab_prov_sel_p1[j]}});
      pn_itab_alt_target_sel_p1 = pn_itab_alt_target_sel_p1 |
          (pn_itab_target_lvl_p1[j*TGT_W+:TGT_W] & {TGT_W{pn_itab_alt_sel_p1[j]}});
      pn_itab_prov_code_p1 = pn_itab_prov_code_p1 |
          ((LVL_T0 + j[LVL_W-1:0]) & {LVL_W{pn_itab_prov_sel_p1[j]}});
      pn_itab_alt_code_p1 = pn_itab_alt_code_p1 |
          ((LVL_T0 + j[LVL_W-1:0]) & {LVL_W{pn_itab_alt_sel_p1[j]}});
    end
  end

  // ANSWER
  assign pn_itab_hit_p1         = pn_icsr_enable & (|pn_itab_prov_sel_p1);
  assign pn_itab_target_p1      = pn_itab_target_sel_p1;
  assign pn_itab_strong_p1      = |(pn_itab_answer_sel_p1 & pn_itab_ctr_max_lvl_p1);
  assign pn_itab_chunk_p1       = pn_itab_chunk_sel_p1;
  assign pn_itab_prov_p1        = pn_itab_prov_code_p1;
  assign pn_itab_alt_p1         = pn_itab_alt_code_p1;
  assign pn_itab_prov_target_p1 = pn_itab_prov_target_sel_p1;
  assign pn_itab_prov_ctr_p1    = pn_itab_prov_ctr_sel_p1;
  assign pn_itab_alt_target_p1  = pn_itab_alt_target_sel_p1;

  // U BITS
  reg [NT*TAB_N-1:0] pn_itab_u_q;

  genvar table_k;
  genvar entry;
  generate
    for (table_k = 0; table_k < NT; table_k = table_k + 1) begin : g_u_table
      wire [TAB_W-1:0] pn_itab_u_index = pn_iupd_index[table_k*TAB_W+:TAB_W];
      wire [TAB_N-1:0] pn_itab_u_row = pn_itab_u_q[table_k*TAB_N+:TAB_N];

      assign pn_itab_u[table_k] = pn_itab_u_row[pn_itab_u_index];

      for (entry = 0; entry < TAB_N; entry = entry + 1) begin : g_u_entry
        localparam [TAB_W-1:0] ENTRY = entry;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            pn_itab_u_q[table_k*TAB_N+entry] <= 1'b0;
          end else if (pn_itab_sweep_q) begin
            pn_itab_u_q[table_k*TAB_N+entry] <= 1'b0;
          end else if (pn_iupd_u_we[table_k] && (pn_itab_u_index == ENTRY)) begin
            pn_itab_u_q[table_k*TAB_N+entry] <= pn_iupd_u_wdata[table_k];
          end
        end
      end
    end
  endgenerate

endmodule
