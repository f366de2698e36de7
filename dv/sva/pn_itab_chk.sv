module pn_itab_chk #(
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
    pn_itab_alt_target_p1,
    pn_itab_rd_p1,
    pn_itab_t0_entry_p1,
    pn_itab_entry_p1
);

  `include "pn_itp_params.vh"

  input logic clk;
  input logic rst_n;
  input logic pn_icsr_enable;
  input logic pn_ireq_fire_p0;
  input logic [T0_W-1:0] pn_ireq_t0_index_p0;
  input logic [NT*TAB_W-1:0] pn_ireq_index_p0;
  input logic [NT*ITAG_W-1:0] pn_ireq_tag_p0;
  input logic pn_iupd_t0_we;
  input logic [T0_W-1:0] pn_iupd_t0_index;
  input logic [T0E_W-1:0] pn_iupd_t0_wdata;
  input logic [NT*TAB_W-1:0] pn_iupd_index;
  input logic [NT-1:0] pn_iupd_we;
  input logic [NT*TABE_W-1:0] pn_iupd_wdata;
  input logic [NT-1:0] pn_iupd_u_we;
  input logic [NT-1:0] pn_iupd_u_wdata;
  input logic [NT-1:0] pn_itab_u;
  input logic pn_itab_sweep;
  input logic pn_itab_hit_p1;
  input logic [TGT_W-1:0] pn_itab_target_p1;
  input logic pn_itab_strong_p1;
  input logic [CHUNK_W-1:0] pn_itab_chunk_p1;
  input logic [LVL_W-1:0] pn_itab_prov_p1;
  input logic [LVL_W-1:0] pn_itab_alt_p1;
  input logic [TGT_W-1:0] pn_itab_prov_target_p1;
  input logic [CTR_W-1:0] pn_itab_prov_ctr_p1;
  input logic [TGT_W-1:0] pn_itab_alt_target_p1;
  input logic pn_itab_rd_p1;
  input logic [T0E_W-1:0] pn_itab_t0_entry_p1;
  input logic [NT*TABE_W-1:0] pn_itab_entry_p1;

  localparam integer WIDEST = (T0_W > TAB_W) ? T0_W : TAB_W;
  localparam integer SWEEP_N = 1 << ((WIDEST < 7) ? WIDEST : 7);
  localparam [LVL_W-1:0] LVL_TOP = LVL_W'(NT + 1);

  function automatic logic [CHUNK_W-1:0] chunk(input logic [TGT_W-1:0] target);
    return target[7:0] ^ target[15:8] ^ target[23:16] ^ target[31:24] ^ {2'b00, target[37:32]};
  endfunction

  // SHADOW TABLES
  // Cleared in every sweep cycle and written as the unit is, so a read must
  // return the shadow as it stands after the writes of the read edge.
  logic [T0E_W-1:0] t0_shadow[T0_N];
  logic [TABE_W-1:0] tab_shadow[NT][TAB_N];
  logic [NT-1:0] u_shadow[TAB_N];
  logic [T0E_W-1:0] t0_expect;
  wire write_t0 = pn_iupd_t0_we && !pn_itab_sweep;  // the sweep drops writes
  wire [NT-1:0] write_tab = pn_iupd_we & {NT{!pn_itab_sweep}};
  logic [NT*TABE_W-1:0] entry_expect;

  always_ff @(posedge clk) begin
    if (pn_itab_sweep) begin
      for (int i = 0; i < T0_N; i++) t0_shadow[i] <= '0;
      for (int k = 0; k < NT; k++) for (int i = 0; i < TAB_N; i++) tab_shadow[k][i] <= '0;
    end else begin
      if (pn_iupd_t0_we) t0_shadow[pn_iupd_t0_index] <= pn_iupd_t0_wdata;
      for (int k = 0; k < NT; k++) begin
        if (pn_iupd_we[k])
          tab_shadow[k][pn_iupd_index[k*TAB_W+:TAB_W]] <= pn_iupd_wdata[k*TABE_W+:TABE_W];
      end
    end

    if (pn_ireq_fire_p0) begin
      t0_expect <= (write_t0 && pn_iupd_t0_index == pn_ireq_t0_index_p0) ? pn_iupd_t0_wdata :
          t0_shadow[pn_ireq_t0_index_p0];
      for (int k = 0; k < NT; k++) begin
        automatic logic [TAB_W-1:0] index = pn_ireq_index_p0[k*TAB_W+:TAB_W];
        entry_expect[k*TABE_W+:TABE_W] <=
            (write_tab[k] && pn_iupd_index[k*TAB_W+:TAB_W] == index) ?
            pn_iupd_wdata[k*TABE_W+:TABE_W] : tab_shadow[k][index];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < TAB_N; i++) u_shadow[i] <= '0;
    end else if (pn_itab_sweep) begin
      for (int i = 0; i < TAB_N; i++) u_shadow[i] <= '0;
    end else begin
      for (int k = 0; k < NT; k++) begin
        if (pn_iupd_u_we[k]) u_shadow[pn_iupd_index[k*TAB_W+:TAB_W]][k] <= pn_iupd_u_wdata[k];
      end
    end
  end

  logic [NT-1:0] u_expect;

  always_comb begin
    for (int k = 0; k < NT; k++) u_expect[k] = u_shadow[pn_iupd_index[k*TAB_W+:TAB_W]][k];
  end

  // SWEEP
  int sweep_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_cycles <= 0;
    else if (pn_itab_sweep) sweep_cycles <= sweep_cycles + 1;
  end

  // A reset that is low from time 0 has no falling edge and clears the
  // flops only at the first clock edge.
  a_sweep_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> pn_itab_sweep);

  a_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      pn_itab_sweep
  ) |-> sweep_cycles == SWEEP_N);

  a_sweep_once :
  assert property (@(posedge clk) disable iff (!rst_n) !pn_itab_sweep |=> !pn_itab_sweep);

  a_no_lookup_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) pn_itab_sweep |-> !pn_ireq_fire_p0);

  a_no_write_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itab_sweep |-> !pn_iupd_t0_we && pn_iupd_we == '0 && pn_iupd_u_we == '0);

  // ENTRIES AND U BITS
  a_t0_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pn_itab_rd_p1 |-> pn_itab_t0_entry_p1 == t0_expect);

  a_tagged_entries :
  assert property (@(posedge clk) disable iff (!rst_n) pn_itab_rd_p1 |-> pn_itab_entry_p1 == entry_expect);

  a_u_read :
  assert property (@(posedge clk) disable iff (!rst_n) pn_itab_u == u_expect);

  // ANSWER
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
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
      }
  ));

  a_idle_no_provider :
  assert property (@(posedge clk) disable iff (!rst_n) !pn_itab_rd_p1 |-> pn_itab_prov_p1 == LVL_NONE);

  a_hit_is_enabled_provider :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itab_hit_p1 == (pn_icsr_enable && pn_itab_prov_p1 != LVL_NONE));

  a_no_hit_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pn_itab_hit_p1 |-> pn_itab_target_p1 == '0 && !pn_itab_strong_p1 && pn_itab_chunk_p1 == '0);

  a_chunk_of_target :
  assert property (@(posedge clk) disable iff (!rst_n) pn_itab_chunk_p1 == chunk(
      pn_itab_target_p1
  ));

  a_provider_range :
  assert property (@(posedge clk) disable iff (!rst_n) pn_itab_prov_p1 <= LVL_TOP);

  a_alternate_below :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itab_alt_p1 != LVL_NONE |-> pn_itab_prov_p1 > LVL_T0 && pn_itab_alt_p1 < pn_itab_prov_p1);

  a_answer_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itab_hit_p1 && pn_itab_alt_p1 != LVL_NONE && pn_itab_prov_ctr_p1 == '0 |->
      pn_itab_target_p1 == pn_itab_alt_target_p1);

  a_answer_provider :
  assert property (@(posedge clk) disable iff (!rst_n)
      pn_itab_hit_p1 && !(pn_itab_alt_p1 != LVL_NONE && pn_itab_prov_ctr_p1 == '0) |->
      pn_itab_target_p1 == pn_itab_prov_target_p1 && pn_itab_strong_p1 == (pn_itab_prov_ctr_p1 == CTR_MAX));

  // COVERAGE
  c_bypass_t0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_ireq_fire_p0 && pn_iupd_t0_we && pn_iupd_t0_index == pn_ireq_t0_index_p0);

  c_bypass_tagged :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_ireq_fire_p0 && pn_iupd_we[NT-1] &&
      pn_iupd_index[(NT-1)*TAB_W+:TAB_W] == pn_ireq_index_p0[(NT-1)*TAB_W+:TAB_W]);

  c_alternate_used :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_itab_hit_p1 && pn_itab_alt_p1 != LVL_NONE && pn_itab_prov_ctr_p1 == '0);

  c_top_provider :
  cover property (@(posedge clk) disable iff (!rst_n) pn_itab_prov_p1 == LVL_TOP);

endmodule

bind pn_itab pn_itab_chk #(
    .T0_W  (T0_W),
    .NT    (NT),
    .TAB_W (TAB_W),
    .RING_W(RING_W),
    .UQ_W  (UQ_W)
) u_pn_itab_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pn_icsr_enable        (pn_icsr_enable),
    .pn_ireq_fire_p0       (pn_ireq_fire_p0),
    .pn_ireq_t0_index_p0   (pn_ireq_t0_index_p0),
    .pn_ireq_index_p0      (pn_ireq_index_p0),
    .pn_ireq_tag_p0        (pn_ireq_tag_p0),
    .pn_iupd_t0_we         (pn_iupd_t0_we),
    .pn_iupd_t0_index      (pn_iupd_t0_index),
    .pn_iupd_t0_wdata      (pn_iupd_t0_wdata),
    .pn_iupd_index         (pn_iupd_index),
    .pn_iupd_we            (pn_iupd_we),
    .pn_iupd_wdata         (pn_iupd_wdata),
    .pn_iupd_u_we          (pn_iupd_u_we),
    .pn_iupd_u_wdata       (pn_iupd_u_wdata),
    .pn_itab_u             (pn_itab_u),
    .pn_itab_sweep         (pn_itab_sweep),
    .pn_itab_hit_p1        (pn_itab_hit_p1),
    .pn_itab_target_p1     (pn_itab_target_p1),
    .pn_itab_strong_p1     (pn_itab_strong_p1),
    .pn_itab_chunk_p1      (pn_itab_chunk_p1),
    .pn_itab_prov_p1       (pn_itab_prov_p1),
    .pn_itab_alt_p1        (pn_itab_alt_p1),
    .pn_itab_prov_target_p1(pn_itab_prov_target_p1),
    .pn_itab_prov_ctr_p1   (pn_itab_prov_ctr_p1),
    .pn_itab_alt_target_p1 (pn_itab_alt_target_p1),
    .pn_itab_rd_p1         (pn_itab_rd_p1),
    .pn_itab_t0_entry_p1   (pn_itab_t0_entry_p1),
    .pn_itab_entry_p1      (pn_itab_entry_p1)
);
