module tb_work #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4,
    parameter integer LANE_W = 3
);

  logic clk = 1'b0;
  always #5 clk = ~clk;

  pn_bpu_if bus (.clk(clk));

  // Port widths to interface widths
  wire [2*RING_W-1:0] rsp_tag;
  wire [2*RING_W-1:0] res_tag;
  wire [2*RING_W-1:0] cmt_tag;
  wire [       H-1:0] rsp_hist;

  assign bus.rsp_tag[0] = 6'(rsp_tag[0+:RING_W]);
  assign bus.rsp_tag[1] = 6'(rsp_tag[RING_W+:RING_W]);
  assign bus.rsp_hist = 31'(rsp_hist);
  assign res_tag = {bus.res_tag[1][RING_W-1:0], bus.res_tag[0][RING_W-1:0]};
  assign cmt_tag = {bus.cmt_tag[1][RING_W-1:0], bus.cmt_tag[0][RING_W-1:0]};

  pn_bpu #(
      .H(H),
      .LOG2N(LOG2N),
      .RING_W(RING_W),
      .UQ_W(UQ_W),
      .LANE_W(LANE_W)
  ) dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .pn_req_valid_p0(bus.req_valid),
      .pn_req_ready_p0(bus.req_ready),
      .pn_req_addr_p0(bus.req_addr),
      .pn_req_slot_valid_p0(bus.req_slot_valid),
      .pn_req_slot_offset_p0(bus.req_slot_offset),
      .pn_rsp_valid_p2(bus.rsp_valid),
      .pn_rsp_slot_valid_p2(bus.rsp_slot_valid),
      .pn_rsp_taken_p2(bus.rsp_taken),
      .pn_rsp_y_p2(bus.rsp_y),
      .pn_rsp_tag_p2(rsp_tag),
      .pn_rsp_hist_p2(rsp_hist),
      .pn_res_valid(bus.res_valid),
      .pn_res_tag(res_tag),
      .pn_res_taken(bus.res_taken),
      .pn_sqa_valid(bus.sqa_valid),
      .pn_sqa_tag(bus.sqa_tag[RING_W-1:0]),
      .pn_cmt_valid(bus.cmt_valid),
      .pn_cmt_ready(bus.cmt_ready),
      .pn_cmt_tag(cmt_tag),
      .pn_cmt_taken(bus.cmt_taken),
      .pn_flush(bus.flush),
      .pn_apb_psel(bus.psel),
      .pn_apb_penable(bus.penable),
      .pn_apb_pwrite(bus.pwrite),
      .pn_apb_paddr(bus.paddr),
      .pn_apb_pwdata(bus.pwdata),
      .pn_apb_prdata(bus.prdata),
      .pn_apb_pready(bus.pready),
      .pn_apb_pslverr(bus.pslverr)
  );

  initial begin
    pn_tb_pkg::pn_cfg   cfg;
    pn_tb_pkg::pn_env   env;
    pn_work_pkg::pn_work_tests tests;
    string              name;
    bus.rst_n = 1'b1;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "TEST FAILED: no +TEST given");
    cfg = new(H, LOG2N, RING_W, UQ_W);
    env = new(bus, cfg);
    tests = new(env);
    $display("test %s, H=%0d LOG2N=%0d RING_W=%0d UQ_W=%0d", name, H, LOG2N, RING_W, UQ_W);
    tests.run(name);
  end

endmodule
