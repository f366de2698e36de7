module pn_csr_formal #(
    parameter integer H          = 3,
    parameter integer LOG2N      = 3,
    parameter integer RING_W     = 3,
    parameter integer UQ_W       = 2,
    parameter integer FREE_START = 0
) (
    input wire clk,
    input wire rst_n,
    input wire pn_apb_psel,
    input wire pn_apb_penable,
    input wire pn_apb_pwrite,
    input wire [11:0] pn_apb_paddr,
    input wire [31:0] pn_apb_pwdata,
    input wire pn_wgt_sweep_next,
    input wire [UQ_W:0] pn_trn_uq_level_next,
    input wire [1:0] pn_rsp_slot_valid_p2,
    input wire [1:0] pn_trn_ev_cmt,
    input wire [1:0] pn_trn_ev_misp,
    input wire pn_trn_ev_stall
);

  wire [31:0] pn_apb_prdata;
  wire pn_apb_pready;
  wire pn_apb_pslverr;
  wire pn_csr_enable;
  wire [12:0] pn_csr_theta;

  pn_csr #(
      .H(H),
      .LOG2N(LOG2N),
      .RING_W(RING_W),
      .UQ_W(UQ_W)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .pn_apb_psel(pn_apb_psel),
      .pn_apb_penable(pn_apb_penable),
      .pn_apb_pwrite(pn_apb_pwrite),
      .pn_apb_paddr(pn_apb_paddr),
      .pn_apb_pwdata(pn_apb_pwdata),
      .pn_apb_prdata(pn_apb_prdata),
      .pn_apb_pready(pn_apb_pready),
      .pn_apb_pslverr(pn_apb_pslverr),
      .pn_csr_enable(pn_csr_enable),
      .pn_csr_theta(pn_csr_theta),
      .pn_wgt_sweep_next(pn_wgt_sweep_next),
      .pn_trn_uq_level_next(pn_trn_uq_level_next),
      .pn_rsp_slot_valid_p2(pn_rsp_slot_valid_p2),
      .pn_trn_ev_cmt(pn_trn_ev_cmt),
      .pn_trn_ev_misp(pn_trn_ev_misp),
      .pn_trn_ev_stall(pn_trn_ev_stall)
  );

  // RESET
  // From a free start the unit never sees reset, so every register, the
  // counters included, starts from any value.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == (FREE_START != 0 || started));

  // APB MASTER
  reg setup_q = 1'b0;
  reg hold_q = 1'b0;
  reg write_q;
  reg [11:0] addr_q;
  reg [31:0] wdata_q;
  wire access = pn_apb_psel && pn_apb_penable;
  wire done = access && pn_apb_pready;

  always @(posedge clk) begin
    setup_q <= rst_n && pn_apb_psel && !pn_apb_penable;
    hold_q  <= rst_n && pn_apb_psel && !done;
    write_q <= pn_apb_pwrite;
    addr_q  <= pn_apb_paddr;
    wdata_q <= pn_apb_pwdata;
  end

  always @(*) begin
    assume (!pn_apb_penable || pn_apb_psel);
    if (access) assume (setup_q || hold_q);
    if (setup_q) assume (access);
    if (hold_q) assume (pn_apb_psel && pn_apb_pwrite == write_q && pn_apb_paddr == addr_q);
    if (hold_q && write_q) assume (pn_apb_pwdata == wdata_q);
  end

  // EVENTS
  always @(*) begin
    assume (pn_trn_ev_cmt <= 2'd2);
    assume (pn_trn_ev_misp <= 2'd2);
    if (!rst_n) assume (pn_rsp_slot_valid_p2 == 2'b00 && pn_trn_ev_cmt == 2'd0 && pn_trn_ev_misp == 2'd0
                        && !pn_trn_ev_stall);
  end

  // STATUS
  // A read returns the STATUS sources as they stood one cycle before its
  // access cycle. Setup phases start out of reset here, so that cycle is
  // always out of reset.
  wire [31:0] status_next = {{(23 - UQ_W) {1'b0}}, pn_trn_uq_level_next, 7'b0, pn_wgt_sweep_next};
  reg  [31:0] status_q;

  always @(posedge clk) status_q <= status_next;

  always @(*) begin
    if (rst_n && done && !pn_apb_pwrite && pn_apb_paddr == 12'h008) begin
      assert (pn_apb_prdata == status_q);
      assert (!pn_apb_pslverr);
    end
    if (rst_n) cover (done && !pn_apb_pwrite && pn_apb_paddr == 12'h008 && status_q[0]);
  end

  // COUNTERS
  // A write clears a counter and wins over an event of its cycle. From a free
  // start a counter is known from its first read on.
  reg [31:0] count_q[4];
  reg [3:0] known_q = 4'b0;
  reg [3:0] wrapped_q = 4'b0;           // passed 2^32 since the last write
  wire [31:0] event_n[4];
  assign event_n[0] = {31'b0, pn_rsp_slot_valid_p2[0]} + {31'b0, pn_rsp_slot_valid_p2[1]};
  assign event_n[1] = {30'b0, pn_trn_ev_cmt};
  assign event_n[2] = {30'b0, pn_trn_ev_misp};
  assign event_n[3] = {31'b0, pn_trn_ev_stall};

  genvar k;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_counter
      wire hit = done && pn_apb_paddr == 12'h010 + 12'(4 * k);
      wire [31:0] now = (hit && !pn_apb_pwrite && !known_q[k]) ? pn_apb_prdata : count_q[k];

      always @(posedge clk) begin
        if (!rst_n) begin
          count_q[k] <= 32'd0;
          known_q[k] <= 1'b1;
        end else begin
          count_q[k] <= (hit && pn_apb_pwrite) ? 32'd0 : now + event_n[k];
          known_q[k] <= known_q[k] || hit;
          wrapped_q[k] <= !(hit && pn_apb_pwrite) && (wrapped_q[k] || {1'b0, now} + {1'b0, event_n[k]} > 33'hffff_ffff);
        end
      end

      always @(*) begin
        if (rst_n && hit && !pn_apb_pwrite && known_q[k]) begin
          assert (pn_apb_prdata == count_q[k]);
          assert (!pn_apb_pslverr);
        end
        if (rst_n) cover (hit && !pn_apb_pwrite && known_q[k] && wrapped_q[k]);
      end
    end
  endgenerate

endmodule
