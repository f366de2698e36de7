module tb_mdp_top #(
    parameter integer SLOTS  = 4,
    parameter integer SSIT_W = 12,
    parameter integer SSID_W = 7,
    parameter integer SQ_W   = 6,
    parameter integer VQ_W   = 2
);

  localparam integer PC_W = 38;
  localparam integer STAG_W = SQ_W + 1;
  localparam integer WORD_AW = SSIT_W - 3;
  localparam integer WORD_W = 8 * (SSID_W + 1);

  logic clk = 1'b0;
  always #5 clk = ~clk;

  pn_mdp_if bus (.clk(clk));

  // Port widths to interface widths
  wire [SLOTS*PC_W-1:0] req_slot_pc;
  wire [SLOTS*STAG_W-1:0] req_slot_tag;
  wire [SLOTS-1:0] rsp_slot_valid;
  wire [SLOTS-1:0] rsp_wait;
  wire [SLOTS*STAG_W-1:0] rsp_tag;
  wire [2*STAG_W-1:0] issue_tag;

  assign issue_tag = {bus.issue_tag[1][STAG_W-1:0], bus.issue_tag[0][STAG_W-1:0]};
  assign bus.rsp_slot_valid = 4'(rsp_slot_valid);
  assign bus.rsp_wait = 4'(rsp_wait);

  genvar k;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_slot
      if (k < SLOTS) begin : g_used
        assign req_slot_pc[k*PC_W+:PC_W] = bus.req_slot_pc[k];
        assign req_slot_tag[k*STAG_W+:STAG_W] = bus.req_slot_tag[k][STAG_W-1:0];
        assign bus.rsp_tag[k] = 7'(rsp_tag[k*STAG_W+:STAG_W]);
      end else begin : g_unused
        assign bus.rsp_tag[k] = 7'h0;
      end
    end
  endgenerate

  pn_mdp #(
      .SLOTS (SLOTS),
      .SSIT_W(SSIT_W),
      .SSID_W(SSID_W),
      .SQ_W  (SQ_W),
      .VQ_W  (VQ_W)
  ) dut (
      .clk                  (clk),
      .rst_n                (bus.rst_n),
      .pn_mreq_valid_d0     (bus.req_valid),
      .pn_mreq_ready_d0     (bus.req_ready),
      .pn_mreq_slot_valid_d0(bus.req_slot_valid[SLOTS-1:0]),
      .pn_mreq_slot_store_d0(bus.req_slot_store[SLOTS-1:0]),
      .pn_mreq_slot_pc_d0   (req_slot_pc),
      .pn_mreq_slot_tag_d0  (req_slot_tag),
      .pn_mrsp_valid_d2     (bus.rsp_valid),
      .pn_mrsp_slot_valid_d2(rsp_slot_valid),
      .pn_mrsp_wait_d2      (rsp_wait),
      .pn_mrsp_tag_d2       (rsp_tag),
      .pn_missue_valid      (bus.issue_valid),
      .pn_missue_tag        (issue_tag),
      .pn_msquash_valid     (bus.squash_valid),
      .pn_msquash_tag       (bus.squash_tag[STAG_W-1:0]),
      .pn_mflush            (bus.flush),
      .pn_mvio_valid        (bus.vio_valid),
      .pn_mvio_ready        (bus.vio_ready),
      .pn_mvio_load_pc      (bus.vio_load_pc),
      .pn_mvio_store_pc     (bus.vio_store_pc),
      .pn_mapb_psel         (bus.psel),
      .pn_mapb_penable      (bus.penable),
      .pn_mapb_pwrite       (bus.pwrite),
      .pn_mapb_paddr        (bus.paddr),
      .pn_mapb_pwdata       (bus.pwdata),
      .pn_mapb_prdata       (bus.prdata),
      .pn_mapb_pready       (bus.pready),
      .pn_mapb_pslverr      (bus.pslverr)
  );

  // TABLE WRITES
  // The table write interface of "Pinite-MDP microarchitecture" lets the
  // scoreboard compare every word written.
  assign bus.wr_en = dut.u_mtab.pn_mtab_wr_en;
  assign bus.wr_word = 9'(dut.u_mtab.pn_mtab_wr_word);
  assign bus.wr_data = 64'(dut.u_mtab.pn_mtab_wr_data);
  assign bus.wr_mask = 64'(dut.u_mtab.pn_mtab_wr_mask);

  initial begin
    pn_mdp_tb_pkg::pn_mdp_cfg   cfg;
    pn_mdp_tb_pkg::pn_mdp_env   env;
    // The trace bench runs its own test list on the same top.
`ifdef PN_MDP_WORK
    pn_mdp_work_pkg::pn_mdp_work_tests tests;
`else
    pn_mdp_tb_pkg::pn_mdp_tests tests;
`endif
    string                      name;
    bus.rst_n = 1'b1;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "TEST FAILED: no +TEST given");
    cfg = new();
    cfg.slots = SLOTS;
    cfg.ssit_w = SSIT_W;
    cfg.ssid_w = SSID_W;
    cfg.sq_w = SQ_W;
    cfg.vq_w = VQ_W;
    env = new(bus, cfg);
    tests = new(env);
    $display("test %s, SLOTS=%0d SSIT_W=%0d SSID_W=%0d SQ_W=%0d VQ_W=%0d", name, SLOTS, SSIT_W, SSID_W, SQ_W, VQ_W);
    tests.run(name);
  end

endmodule
