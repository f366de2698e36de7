module pn_itp #(
    parameter integer T0_W   = 9,
    parameter integer NT     = 4,
    parameter integer TAB_W  = 8,
    parameter integer RING_W = 5,
    parameter integer UQ_W   = 3
) (
    clk,
    rst_n,
    pn_ireq_valid_p0,
    pn_ireq_ready_p0,
    pn_ireq_addr_p0,
    pn_ireq_slot_valid_p0,
    pn_ireq_slot_offset_p0,
    pn_irsp_valid_p2,
    pn_irsp_slot_valid_p2,
    pn_irsp_hit_p2,
    pn_irsp_target_p2,
    pn_irsp_strong_p2,
    pn_irsp_tag_p2,
    pn_ires_valid,
    pn_ires_tag,
    pn_ires_target,
    pn_ires_redirect,
    pn_isqa_valid,
    pn_isqa_all,
    pn_isqa_tag,
    pn_icmt_valid,
    pn_icmt_ready,
    pn_icmt_tag,
    pn_icmt_target,
    pn_iflush,
    pn_iapb_psel,
    pn_iapb_penable,
    pn_iapb_pwrite,
    pn_iapb_paddr,
    pn_iapb_pwdata,
    pn_iapb_prdata,
    pn_iapb_pready,
    pn_iapb_pslverr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "pn_itp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire pn_ireq_valid_p0;
  output wire pn_ireq_ready_p0;
  input wire [ADDR_W-1:0] pn_ireq_addr_p0;
  input wire pn_ireq_slot_valid_p0;
  input wire [OFS_W-1:0] pn_ireq_slot_offset_p0;
  output wire pn_irsp_valid_p2;
  output wire pn_irsp_slot_valid_p2;
  output wire pn_irsp_hit_p2;
  output wire [TGT_W-1:0] pn_irsp_target_p2;
  output wire pn_irsp_strong_p2;
  output wire [TAG_W-1:0] pn_irsp_tag_p2;
  input wire [SLOTS-1:0] pn_ires_valid;
  input wire [SLOTS*TAG_W-1:0] pn_ires_tag;
  input wire [SLOTS*TGT_W-1:0] pn_ires_target;
  input wire [SLOTS-1:0] pn_ires_redirect;
  input wire pn_isqa_valid;
  input wire pn_isqa_all;
  input wire [TAG_W-1:0] pn_isqa_tag;
  input wire [SLOTS-1:0] pn_icmt_valid;
  output wire pn_icmt_ready;
  input wire [SLOTS*TAG_W-1:0] pn_icmt_tag;
  input wire [SLOTS*TGT_W-1:0] pn_icmt_target;
  input wire pn_iflush;
  input wire pn_iapb_psel;
  input wire pn_iapb_penable;
  input wire pn_iapb_pwrite;
  input wire [APB_AW-1:0] pn_iapb_paddr;
  input wire [APB_DW-1:0] pn_iapb_pwdata;
  output wire [APB_DW-1:0] pn_iapb_prdata;
  output wire pn_iapb_pready;
  output wire pn_iapb_pslverr;

  // Netlist built at the delivered size
  initial begin
    if (T0_W != 9 || NT != 4 || TAB_W != 8 || RING_W != 5 || UQ_W != 3)
      $fatal(1, "pn_itp: the netlist was built for T0_W=9 NT=4 TAB_W=8 RING_W=5 UQ_W=3");
  end

  // NETLIST
  pn_itp_gates u_gates (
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

  // TABLE WRITES
  // The testbench compares these nets of the RTL, which the netlist keeps
  // only at the ports of its pn_itab.
  wire pn_iupd_t0_we = u_gates.u_itab.pn_iupd_t0_we;
  wire [T0_W-1:0] pn_iupd_t0_index = u_gates.u_itab.pn_iupd_t0_index;
  wire [T0E_W-1:0] pn_iupd_t0_wdata = u_gates.u_itab.pn_iupd_t0_wdata;
  wire [NT*TAB_W-1:0] pn_iupd_index = u_gates.u_itab.pn_iupd_index;
  wire [NT-1:0] pn_iupd_we = u_gates.u_itab.pn_iupd_we;
  wire [NT*TABE_W-1:0] pn_iupd_wdata = u_gates.u_itab.pn_iupd_wdata;
  wire [NT-1:0] pn_iupd_u_we = u_gates.u_itab.pn_iupd_u_we;
  wire [NT-1:0] pn_iupd_u_wdata = u_gates.u_itab.pn_iupd_u_wdata;

endmodule
