module pn_mdp #(
    parameter integer SLOTS  = 4,
    parameter integer SSIT_W = 12,
    parameter integer SSID_W = 7,
    parameter integer SQ_W   = 6,
    parameter integer VQ_W   = 2
) (
    clk,
    rst_n,
    pn_mreq_valid_d0,
    pn_mreq_ready_d0,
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
    pn_mapb_psel,
    pn_mapb_penable,
    pn_mapb_pwrite,
    pn_mapb_paddr,
    pn_mapb_pwdata,
    pn_mapb_prdata,
    pn_mapb_pready,
    pn_mapb_pslverr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "pn_mdp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire pn_mreq_valid_d0;
  output wire pn_mreq_ready_d0;
  input wire [SLOTS-1:0] pn_mreq_slot_valid_d0;
  input wire [SLOTS-1:0] pn_mreq_slot_store_d0;
  input wire [SLOTS*PC_W-1:0] pn_mreq_slot_pc_d0;
  input wire [SLOTS*STAG_W-1:0] pn_mreq_slot_tag_d0;
  output wire pn_mrsp_valid_d2;
  output wire [SLOTS-1:0] pn_mrsp_slot_valid_d2;
  output wire [SLOTS-1:0] pn_mrsp_wait_d2;
  output wire [SLOTS*STAG_W-1:0] pn_mrsp_tag_d2;
  input wire [ISSUE-1:0] pn_missue_valid;
  input wire [ISSUE*STAG_W-1:0] pn_missue_tag;
  input wire pn_msquash_valid;
  input wire [STAG_W-1:0] pn_msquash_tag;
  input wire pn_mflush;
  input wire pn_mvio_valid;
  output wire pn_mvio_ready;
  input wire [PC_W-1:0] pn_mvio_load_pc;
  input wire [PC_W-1:0] pn_mvio_store_pc;
  input wire pn_mapb_psel;
  input wire pn_mapb_penable;
  input wire pn_mapb_pwrite;
  input wire [APB_AW-1:0] pn_mapb_paddr;
  input wire [APB_DW-1:0] pn_mapb_pwdata;
  output wire [APB_DW-1:0] pn_mapb_prdata;
  output wire pn_mapb_pready;
  output wire pn_mapb_pslverr;

  // Netlist built at the delivered size
  initial begin
    if (SLOTS != 4 || SSIT_W != 12 || SSID_W != 7 || SQ_W != 6 || VQ_W != 2)
      $fatal(1, "pn_mdp: the netlist was built for SLOTS=4 SSIT_W=12 SSID_W=7 SQ_W=6 VQ_W=2");
  end

  // NETLIST
  pn_mdp_gates u_gates (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pn_mreq_valid_d0     (pn_mreq_valid_d0),
      .pn_mreq_ready_d0     (pn_mreq_ready_d0),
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
      .pn_mapb_psel         (pn_mapb_psel),
      .pn_mapb_penable      (pn_mapb_penable),
      .pn_mapb_pwrite       (pn_mapb_pwrite),
      .pn_mapb_paddr        (pn_mapb_paddr),
      .pn_mapb_pwdata       (pn_mapb_pwdata),
      .pn_mapb_prdata       (pn_mapb_prdata),
      .pn_mapb_pready       (pn_mapb_pready),
      .pn_mapb_pslverr      (pn_mapb_pslverr)
  );

  // TABLE WRITES
  // The netlist keeps the table write port of pn_mtab only at the pins of
  // its memories. Every copy is written alike, so the four tiles of copy 0
  // are enough, and the tile whose write enable is high gives the upper bits
  // of the word.
  localparam integer TILES = 4;

  wire [TILES-1:0] pn_mtab_tile_wr_en = {
    u_gates.u_mtab.\g_copy[0].u_ram.g_wide_row[3].g_wide_col[0].u_tile .wen_in,
    u_gates.u_mtab.\g_copy[0].u_ram.g_wide_row[2].g_wide_col[0].u_tile .wen_in,
    u_gates.u_mtab.\g_copy[0].u_ram.g_wide_row[1].g_wide_col[0].u_tile .wen_in,
    u_gates.u_mtab.\g_copy[0].u_ram.g_wide_row[0].g_wide_col[0].u_tile .wen_in
  };

  // Named as the RTL instance that the testbench reads
  if (1) begin : u_mtab
    wire pn_mtab_wr_en = |pn_mtab_tile_wr_en;
    wire [WORD_AW-1:0] pn_mtab_wr_word = {
      pn_mtab_tile_wr_en[3] | pn_mtab_tile_wr_en[2],
      pn_mtab_tile_wr_en[3] | pn_mtab_tile_wr_en[1],
      u_gates.u_mtab.\g_copy[0].u_ram.g_wide_row[0].g_wide_col[0].u_tile .waddr_in
    };
    wire [WORD_W-1:0] pn_mtab_wr_data =
        u_gates.u_mtab.\g_copy[0].u_ram.g_wide_row[0].g_wide_col[0].u_tile .wdata_in;
    wire [WORD_W-1:0] pn_mtab_wr_mask =
        u_gates.u_mtab.\g_copy[0].u_ram.g_wide_row[0].g_wide_col[0].u_tile .wmask_in;
  end

endmodule
