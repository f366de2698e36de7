module tb_itp_work #(
    parameter integer T0_W   = 9,
    parameter integer NT     = 4,
    parameter integer TAB_W  = 8,
    parameter integer RING_W = 5,
    parameter integer UQ_W   = 3
);

  localparam integer T0E_W = 41;  // {valid, ctr, target}
  localparam integer TABE_W = 51;  // {valid, tag, ctr, target}

  logic clk = 1'b0;
  always #5 clk = ~clk;

  pn_itp_if bus (.clk(clk));

  // Port widths to interface widths
  wire [  RING_W-1:0] rsp_tag;
  wire [2*RING_W-1:0] res_tag;
  wire [2*RING_W-1:0] cmt_tag;

  assign bus.rsp_tag = 8'(rsp_tag);
  assign res_tag = {bus.res_tag[1][RING_W-1:0], bus.res_tag[0][RING_W-1:0]};
  assign cmt_tag = {bus.cmt_tag[1][RING_W-1:0], bus.cmt_tag[0][RING_W-1:0]};

  pn_itp #(
      .T0_W  (T0_W),
      .NT    (NT),
      .TAB_W (TAB_W),
      .RING_W(RING_W),
      .UQ_W  (UQ_W)
  ) dut (
      .clk                   (clk),
      .rst_n                 (bus.rst_n),
      .pn_ireq_valid_p0      (bus.req_valid),
      .pn_ireq_ready_p0      (bus.req_ready),
      .pn_ireq_addr_p0       (bus.req_addr),
      .pn_ireq_slot_valid_p0 (bus.req_slot_valid),
      .pn_ireq_slot_offset_p0(bus.req_slot_offset),
      .pn_irsp_valid_p2      (bus.rsp_valid),
      .pn_irsp_slot_valid_p2 (bus.rsp_slot_valid),
      .pn_irsp_hit_p2        (bus.rsp_hit),
      .pn_irsp_target_p2     (bus.rsp_target),
      .pn_irsp_strong_p2     (bus.rsp_strong),
      .pn_irsp_tag_p2        (rsp_tag),
      .pn_ires_valid         (bus.res_valid),
      .pn_ires_tag           (res_tag),
      .pn_ires_target        ({bus.res_target[1], bus.res_target[0]}),
      .pn_ires_redirect      (bus.res_redirect),
      .pn_isqa_valid         (bus.sqa_valid),
      .pn_isqa_all           (bus.sqa_all),
      .pn_isqa_tag           (bus.sqa_tag[RING_W-1:0]),
      .pn_icmt_valid         (bus.cmt_valid),
      .pn_icmt_ready         (bus.cmt_ready),
      .pn_icmt_tag           (cmt_tag),
      .pn_icmt_target        ({bus.cmt_target[1], bus.cmt_target[0]}),
      .pn_iflush             (bus.flush),
      .pn_iapb_psel          (bus.psel),
      .pn_iapb_penable       (bus.penable),
      .pn_iapb_pwrite        (bus.pwrite),
      .pn_iapb_paddr         (bus.paddr),
      .pn_iapb_pwdata        (bus.pwdata),
      .pn_iapb_prdata        (bus.prdata),
      .pn_iapb_pready        (bus.pready),
      .pn_iapb_pslverr       (bus.pslverr)
  );

  // TABLE WRITES
  assign bus.wr_t0_we = dut.pn_iupd_t0_we;
  assign bus.wr_t0_index = 16'(dut.pn_iupd_t0_index);
  assign bus.wr_t0_wdata = T0E_W'(dut.pn_iupd_t0_wdata);

  genvar k;
  generate
    for (k = 0; k < 8; k = k + 1) begin : g_table
      if (k < NT) begin : g_used
        assign bus.wr_we[k] = dut.pn_iupd_we[k];
        assign bus.wr_u_we[k] = dut.pn_iupd_u_we[k];
        assign bus.wr_u_wdata[k] = dut.pn_iupd_u_wdata[k];
        assign bus.wr_index[k] = 16'(dut.pn_iupd_index[k*TAB_W+:TAB_W]);
        assign bus.wr_wdata[k] = TABE_W'(dut.pn_iupd_wdata[k*TABE_W+:TABE_W]);
      end else begin : g_unused
        assign bus.wr_we[k] = 1'b0;
        assign bus.wr_u_we[k] = 1'b0;
        assign bus.wr_u_wdata[k] = 1'b0;
        assign bus.wr_index[k] = '0;
        assign bus.wr_wdata[k] = '0;
      end
    end
  endgenerate

  initial begin
    pn_itp_tb_pkg::pn_itp_cfg          cfg;
    pn_itp_tb_pkg::pn_itp_env          env;
    pn_itp_work_pkg::pn_itp_work_tests tests;
    string                             name;
    bus.rst_n = 1'b1;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "TEST FAILED: no +TEST given");
    cfg   = new(T0_W, NT, TAB_W, RING_W, UQ_W);
    env   = new(bus, cfg);
    tests = new(env);
    $display("test %s, T0_W=%0d NT=%0d TAB_W=%0d RING_W=%0d UQ_W=%0d", name, T0_W, NT, TAB_W,
             RING_W, UQ_W);
    tests.run(name);
  end

endmodule
