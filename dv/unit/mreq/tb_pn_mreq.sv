`timescale 1ns / 1ps

// PIPELINE MODEL
// One group record a stage. step() takes one cycle's inputs and leaves the
// state at the start of the next cycle.
class pn_mreq_model;
  int slots, ssit_w, stag_w;

  bit ready;
  bit d1_valid;
  bit [3:0] d1_slots;
  bit [3:0] d1_store;
  bit [3:0][7:0] d1_tag;
  bit rsp_valid;
  bit [3:0] rsp_slots;
  bit [3:0] rsp_wait;
  bit [3:0][7:0] rsp_tag;
  bit [3:0] rsp_store;

  int unsigned answers;
  int unsigned kills;
  int unsigned waits;

  function new(int slots, int ssit_w, int stag_w);
    this.slots  = slots;
    this.ssit_w = ssit_w;
    this.stag_w = stag_w;
    reset();
  endfunction

  function void reset();
    ready = 1'b0;
    d1_valid = 1'b0;
    d1_slots = '0;
    d1_store = '0;
    d1_tag = '0;
    rsp_valid = 1'b0;
    rsp_slots = '0;
    rsp_wait = '0;
    rsp_tag = '0;
    rsp_store = '0;
  endfunction

  // XOR of the SSIT_W-bit fields of PC[38:1], the last field zero-extended
  function bit [15:0] index(bit [37:0] pc);
    bit [15:0] result = '0;
    for (int lsb = 0; lsb < 38; lsb += ssit_w) begin
      for (int b = 0; b < ssit_w && lsb + b < 38; b++) result[b] ^= pc[lsb+b];
    end
    return result;
  endfunction

  function bit live(bit squash, bit flush);
    return d1_valid && !squash && !flush;
  endfunction

  function void step(bit valid, bit [3:0] slot_valid, bit [3:0] slot_store, bit [3:0][7:0] tag,
                     bit squash, bit flush, bit [3:0] trk_wait, bit [3:0][7:0] trk_tag);
    bit fire = valid && ready;
    bit answer = live(squash, flush);

    if (d1_valid && !answer) kills++;
    rsp_valid = answer;
    rsp_slots = '0;
    rsp_wait  = '0;
    rsp_tag   = '0;
    rsp_store = '0;
    if (answer) begin
      answers++;
      for (int k = 0; k < slots; k++) begin
        if (d1_slots[k]) begin
          rsp_slots[k] = 1'b1;
          rsp_store[k] = d1_store[k];
          if (trk_wait[k]) begin
            waits++;
            rsp_wait[k] = 1'b1;
            rsp_tag[k]  = trk_tag[k];
          end
        end
      end
    end

    d1_valid = fire;
    d1_slots = '0;
    d1_store = '0;
    if (fire) begin
      for (int k = 0; k < slots; k++) begin
        d1_slots[k] = slot_valid[k];
        d1_store[k] = slot_valid[k] && slot_store[k];
        d1_tag[k]   = tag[k];
      end
    end
    ready = 1'b1;
  endfunction
endclass

module tb_pn_mreq #(
    parameter integer SLOTS  = 4,
    parameter integer SSIT_W = 12,
    parameter integer SSID_W = 7,
    parameter integer SQ_W   = 6,
    parameter integer VQ_W   = 2
);
  localparam int PC_W = 38;
  localparam int STAG_W = SQ_W + 1;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_in_n = 1'b0;
  wire  rst_n;
  always #1.25 clk = ~clk;

  // DRIVE
  logic                    valid = 1'b0;
  logic [       SLOTS-1:0] slot_valid = '0;
  logic [       SLOTS-1:0] slot_store = '0;
  logic [  SLOTS*PC_W-1:0] slot_pc = '0;
  logic [SLOTS*STAG_W-1:0] slot_tag = '0;
  logic                    squash = 1'b0;
  logic                    flush = 1'b0;
  logic [       SLOTS-1:0] trk_wait = '0;
  logic [SLOTS*STAG_W-1:0] trk_tag = '0;

  // OBSERVE
  wire                     ready;
  wire                     rsp_valid;
  wire  [       SLOTS-1:0] rsp_slot_valid;
  wire  [       SLOTS-1:0] rsp_wait;
  wire  [SLOTS*STAG_W-1:0] rsp_tag;
  wire  [       SLOTS-1:0] rd_en;
  wire  [SLOTS*SSIT_W-1:0] index;
  wire                     live;
  wire  [       SLOTS-1:0] d1_slot_valid;
  wire  [       SLOTS-1:0] d1_store;
  wire  [SLOTS*STAG_W-1:0] d1_tag;
  wire  [       SLOTS-1:0] store_d2;

  pn_rst_sync u_rst_sync (
      .clk          (clk),
      .rst_n        (rst_in_n),
      .pn_rst_sync_n(rst_n)
  );

  pn_mreq #(
      .SLOTS (SLOTS),
      .SSIT_W(SSIT_W),
      .SSID_W(SSID_W),
      .SQ_W  (SQ_W),
      .VQ_W  (VQ_W)
  ) u_mreq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pn_mreq_valid_d0     (valid),
      .pn_mreq_ready_d0     (ready),
      .pn_mreq_slot_valid_d0(slot_valid),
      .pn_mreq_slot_store_d0(slot_store),
      .pn_mreq_slot_pc_d0   (slot_pc),
      .pn_mreq_slot_tag_d0  (slot_tag),
      .pn_msquash_valid     (squash),
      .pn_mflush            (flush),
      .pn_mtrk_wait_d1      (trk_wait),
      .pn_mtrk_tag_d1       (trk_tag),
      .pn_mrsp_valid_d2     (rsp_valid),
      .pn_mrsp_slot_valid_d2(rsp_slot_valid),
      .pn_mrsp_wait_d2      (rsp_wait),
      .pn_mrsp_tag_d2       (rsp_tag),
      .pn_mreq_rd_en_d0     (rd_en),
      .pn_mreq_index_d0     (index),
      .pn_mreq_live_d1      (live),
      .pn_mreq_slot_valid_d1(d1_slot_valid),
      .pn_mreq_slot_store_d1(d1_store),
      .pn_mreq_slot_tag_d1  (d1_tag),
      .pn_mreq_store_d2     (store_d2)
  );

  pn_mreq_model model;
  int unsigned checks = 0;
  int unsigned errors = 0;
  bit traffic = 1'b0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic bit [3:0] four(logic [SLOTS-1:0] bits);
    return 4'(bits);
  endfunction

  function automatic bit [3:0][7:0] tags(logic [SLOTS*STAG_W-1:0] packed_tags);
    bit [3:0][7:0] result = '0;
    for (int k = 0; k < SLOTS; k++) result[k] = 8'(packed_tags[k*STAG_W+:STAG_W]);
    return result;
  endfunction

  // CHECK AND STEP
  always @(posedge clk) begin
    bit [3:0] expected_rd_en;
    bit [3:0][7:0] expected_d1_tag;
    if (rst_n !== 1'b1) begin
      model.reset();
    end else begin
      check(ready === model.ready, $sformatf("ready %b, expected %b", ready, model.ready));
      expected_rd_en = (valid && model.ready) ? four(slot_valid) : 4'b0;
      check(four(rd_en) === expected_rd_en, $sformatf(
            "read enables %b, expected %b", rd_en, expected_rd_en));
      for (int k = 0; k < SLOTS; k++) begin
        if (expected_rd_en[k])
          check(16'(index[k*SSIT_W+:SSIT_W]) === model.index(slot_pc[k*PC_W+:PC_W]), $sformatf(
                "index of slot %0d is %h", k, index[k*SSIT_W+:SSIT_W]));
      end
      check(live === model.live(squash, flush), $sformatf("live %b", live));
      check(four(d1_slot_valid) === model.d1_slots && four(d1_store) === model.d1_store,
            "D1 slots or stores");
      if (model.d1_valid) begin
        expected_d1_tag = model.d1_tag;
        check(tags(d1_tag) === expected_d1_tag, "D1 tags");
      end
      check(rsp_valid === model.rsp_valid, $sformatf(
            "answer valid %b, expected %b", rsp_valid, model.rsp_valid));
      check(four(rsp_slot_valid) === model.rsp_slots, "answer slots");
      check(four(rsp_wait) === model.rsp_wait, "answer waits");
      check(tags(rsp_tag) === model.rsp_tag, "answer tags");
      check(four(store_d2) === model.rsp_store, "answer stores");
      model.step(valid, four(slot_valid), four(slot_store), tags(slot_tag), squash, flush, four(
                 trk_wait), tags(trk_tag));
    end
  end

  // RANDOM DRIVE
  // The tracker inputs carry noise in slots that do not wait, which the
  // answer must not show.
  always @(negedge clk) begin
    valid <= traffic && $urandom_range(0, 7) != 0;
    slot_valid <= SLOTS'($urandom());
    slot_store <= SLOTS'($urandom());
    for (int k = 0; k < SLOTS; k++) begin
      slot_pc[k*PC_W+:PC_W] <= {$urandom(), $urandom()};
      slot_tag[k*STAG_W+:STAG_W] <= STAG_W'($urandom());
      trk_tag[k*STAG_W+:STAG_W] <= STAG_W'($urandom());
    end
    squash   <= traffic && $urandom_range(0, 9) == 0;
    flush    <= traffic && $urandom_range(0, 19) == 0;
    trk_wait <= SLOTS'($urandom());
  end

  task automatic reset_for(int unsigned cycles);
    #0.4;
    rst_in_n = 1'b0;
    #0.1;
    check(
        ready === 1'b0 && rsp_valid === 1'b0 && rsp_slot_valid === '0 && rsp_wait === '0 &&
          rsp_tag === '0 && store_d2 === '0,
        "outputs not zero in reset");
    repeat (cycles) @(negedge clk);
    rst_in_n = 1'b1;
  endtask

  initial begin
    model = new(SLOTS, SSIT_W, STAG_W);
    @(negedge clk);
    reset_for(3);
    traffic = 1'b1;
    repeat (CYCLES) @(negedge clk);

    // Resets in mid-stream lose the groups in flight.
    repeat (20) begin
      repeat ($urandom_range(1, 8)) @(negedge clk);
      reset_for($urandom_range(1, 3));
    end
    repeat (100) @(negedge clk);
    traffic = 1'b0;
    repeat (4) @(negedge clk);

    $display("answers %0d, kills %0d, waits %0d", model.answers, model.kills, model.waits);
    check(model.answers > CYCLES / 2 && model.kills > 100 && model.waits > 1000,
          "few answers, kills or waits");
    if (errors == 0 && checks > 1000) $display("TEST PASSED: %0d checks", checks);
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
