module pn_bpu_proto_chk #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                pn_req_valid_p0,
    input logic                pn_req_ready_p0,
    input logic [        38:0] pn_req_addr_p0,
    input logic [         1:0] pn_req_slot_valid_p0,
    input logic [         7:0] pn_req_slot_offset_p0,
    input logic                pn_rsp_valid_p2,
    input logic [         1:0] pn_rsp_slot_valid_p2,
    input logic [         1:0] pn_rsp_taken_p2,
    input logic [2*RING_W-1:0] pn_rsp_tag_p2,
    input logic [         1:0] pn_res_valid,
    input logic [2*RING_W-1:0] pn_res_tag,
    input logic [         1:0] pn_res_taken,
    input logic                pn_sqa_valid,
    input logic [  RING_W-1:0] pn_sqa_tag,
    input logic [         1:0] pn_cmt_valid,
    input logic                pn_cmt_ready,
    input logic [2*RING_W-1:0] pn_cmt_tag,
    input logic [         1:0] pn_cmt_taken,
    input logic                pn_flush,
    input logic                pn_apb_psel,
    input logic                pn_apb_penable,
    input logic                pn_apb_pwrite,
    input logic [        11:0] pn_apb_paddr,
    input logic [        31:0] pn_apb_pwdata,
    input logic                pn_apb_pready
);

  localparam integer RING = 1 << RING_W;

  bit          after_first_edge;

  always @(posedge clk) after_first_edge <= 1'b1;

  // LIVE TAGS AT THE PORTS
  int unsigned head;
  int unsigned occ;
  bit          resolved [RING];
  bit          outcome  [RING];
  bit          direction[RING];
  bit [   1:0] held_q;  // commit slots valid without a break since reset
  bit          allocated_q;  // a branch allocated since the last reset
  bit          before_reset[RING];  // live at a reset, none allocated since
  bit [   1:0] squashed_q;  // commit slots held from the cycle that squashed them

  function automatic void violation(string what);
    pn_obs_pkg::proto_errors++;
    if (!pn_obs_pkg::proto_quiet) $error("protocol: %s", what);
  endfunction

  function automatic int age_of(int unsigned tag);
    int unsigned age = (tag - head) & (RING - 1);
    return (age < occ) ? int'(age) : -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // Branches live at a reset stay nameable until the first allocation
      // after it, also across further resets before that allocation.
      if (allocated_q) for (int t = 0; t < RING; t++) before_reset[t] <= age_of(t) >= 0;
      head        <= 0;
      occ         <= 0;
      held_q      <= pn_cmt_valid;
      squashed_q  <= 2'b00;
      allocated_q <= 1'b0;
    end else begin : track
      int          winner;
      int          ncmt;
      int unsigned live;
      int unsigned new_head;
      int unsigned new_occ;
      bit          flushed;
      bit          stale_window;
      bit [1:0]    held;
      bit [1:0]    squashed;
      bit [1:0]    squashed_now;
      winner = RING;
      pn_obs_pkg::proto_checks++;

      // Tags answered this cycle were allocated at the last edge, so they are
      // live for the commit rule although no event may name them yet.
      live = occ;
      if (pn_rsp_valid_p2) live += pn_rsp_slot_valid_p2[0] + pn_rsp_slot_valid_p2[1];
      stale_window = !allocated_q && live == 0;

      // Resolutions and squash-afters
      // Before the first allocation after a reset, events of the branches
      // live at the reset are ignored. Their resolved flags survive the reset,
      // so a branch resolved before it cannot be resolved again.
      if (&pn_res_valid && pn_res_tag[0+:RING_W] == pn_res_tag[RING_W+:RING_W])
        violation("two resolutions of one tag in one cycle");
      for (int p = 0; p < 2; p++) begin
        int unsigned tag;
        int          age;
        if (!pn_res_valid[p]) continue;
        tag = pn_res_tag[p*RING_W+:RING_W];
        age = age_of(tag);
        if (age < 0 && stale_window && before_reset[tag]) begin
          if (resolved[tag]) violation($sformatf("second resolution of tag %0d from before the reset", tag));
        end else if (age < 0) violation($sformatf("resolution of tag %0d that is not live", tag));
        else if (resolved[tag]) violation($sformatf("second resolution of tag %0d", tag));
        else begin
          resolved[tag] = 1'b1;
          outcome[tag]  = pn_res_taken[p];
          if (pn_res_taken[p] != direction[tag] && age < winner) winner = age;
        end
      end
      if (pn_sqa_valid) begin
        int age;
        age = age_of(pn_sqa_tag);
        if (age < 0 && !(stale_window && before_reset[pn_sqa_tag]))
          violation($sformatf("squash-after of tag %0d that is not live", pn_sqa_tag));
        else if (age >= 0 && age < winner) winner = age;
      end
      if (pn_flush) winner = RING;

      // Commit slots
      // A slot with no live tag is ignored and breaks no rule here.
      ncmt = 0;
      squashed_now = 2'b00;
      if (pn_cmt_valid[1] && !pn_cmt_valid[0]) violation("commit on slot 1 without slot 0");
      for (int k = 0; k < 2; k++) begin
        int unsigned tag;
        int unsigned age;
        if (!pn_cmt_valid[k] || k >= live) continue;
        tag = pn_cmt_tag[k*RING_W+:RING_W];
        age = (tag - head) & (RING - 1);
        if (age != k) violation($sformatf("commit slot %0d of tag %0d, not the oldest live", k, tag));
        else if (age > winner)
          violation($sformatf("commit of tag %0d, younger than the redirect winner of its cycle", tag));
        else if (age >= occ || !resolved[tag]) violation($sformatf("commit of tag %0d before its resolution", tag));
        else if (outcome[tag] != pn_cmt_taken[k])
          violation($sformatf("commit outcome of tag %0d differs from its resolution", tag));
        if (!pn_cmt_ready && (pn_flush || age > winner)) squashed_now[k] = 1'b1;
        if (pn_cmt_ready && pn_cmt_valid[0]) ncmt = k + 1;
      end

      // Commit held across a reset
      // A slot valid without a break since reset names a branch from before
      // the reset, even after it transferred, because no commit after the
      // reset can be legal before the first allocation.
      held = held_q & pn_cmt_valid;
      if (held != 2'b00 && (allocated_q || live > 0))
        violation("commit held from before the reset still presented after the first allocation");
      held_q      <= held;
      allocated_q <= allocated_q || live > 0;

      // Commit held past the cycle that squashed its branch
      // A slot that a flush or a redirect squashed while ready was low names
      // that branch while it stays valid. A later transfer does not end it,
      // because the slot was already in error in the cycle after the squash.
      squashed = squashed_q & pn_cmt_valid;
      if (squashed != 2'b00) violation("commit of a branch squashed by a flush or redirect in an earlier cycle");
      squashed_q <= squashed_now | squashed;

      // Join, squash, then retire
      new_occ = occ;
      for (int k = 0; k < 2; k++) begin
        if (pn_rsp_valid_p2 && pn_rsp_slot_valid_p2[k]) begin
          int unsigned tag;
          tag = pn_rsp_tag_p2[k*RING_W+:RING_W];
          if (tag != ((head + new_occ) & (RING - 1))) violation($sformatf("response tag %0d out of order", tag));
          resolved[tag]  = 1'b0;
          direction[tag] = pn_rsp_taken_p2[k];
          new_occ++;
        end
      end
      flushed = pn_flush;
      if (flushed) new_occ = ncmt;
      else if (winner < RING) new_occ = winner + 1;
      if (ncmt > new_occ) ncmt = new_occ;
      new_head = (head + ncmt) & (RING - 1);
      new_occ  = flushed ? 0 : new_occ - ncmt;
      head <= new_head;
      occ  <= new_occ;
    end
  end

  // HANDSHAKE RULES
  property apb_setup_then_access;
    @(posedge clk) disable iff (!rst_n) pn_apb_psel && !pn_apb_penable |=> pn_apb_psel && pn_apb_penable;
  endproperty

  property apb_hold_until_ready;
    @(posedge clk) disable iff (!rst_n) pn_apb_psel && pn_apb_penable && !pn_apb_pready
    |=> pn_apb_psel && pn_apb_penable;
  endproperty

  property apb_stable_in_transfer;
    @(posedge clk) disable iff (!rst_n) pn_apb_psel && !(pn_apb_penable && pn_apb_pready)
    |=> $stable({pn_apb_pwrite, pn_apb_paddr, pn_apb_pwdata});
  endproperty

  property apb_enable_needs_select;
    @(posedge clk) disable iff (!rst_n) pn_apb_penable |-> pn_apb_psel;
  endproperty

  property request_slot_rules;
    @(posedge clk) disable iff (!rst_n) pn_req_valid_p0 && pn_req_slot_valid_p0[1]
    |-> pn_req_slot_valid_p0[0] && pn_req_slot_offset_p0[7:4] > pn_req_slot_offset_p0[3:0];
  endproperty

  property response_slot_rules;
    @(posedge clk) disable iff (!rst_n) pn_rsp_valid_p2 && pn_rsp_slot_valid_p2[1]
    |-> pn_rsp_slot_valid_p2[0] && !pn_rsp_taken_p2[0];
  endproperty

  property quiet_in_reset;
    @(posedge clk) after_first_edge && !rst_n |-> !pn_req_ready_p0 && !pn_cmt_ready && !pn_apb_pready && !pn_rsp_valid_p2;
  endproperty

  a_apb_setup_then_access :
  assert property (apb_setup_then_access)
  else violation("APB setup phase not followed by the access phase");

  a_apb_hold_until_ready :
  assert property (apb_hold_until_ready)
  else violation("APB access phase dropped before PREADY");

  a_apb_stable_in_transfer :
  assert property (apb_stable_in_transfer)
  else violation("APB address or data changed within a transfer");

  a_apb_enable_needs_select :
  assert property (apb_enable_needs_select)
  else violation("PENABLE without PSEL");

  a_request_slot_rules :
  assert property (request_slot_rules)
  else violation("request breaks the slot rules");

  a_response_slot_rules :
  assert property (response_slot_rules)
  else violation("slot 1 answered without slot 0 answered not taken");

  a_quiet_in_reset :
  assert property (quiet_in_reset)
  else violation("ready or response high in reset");

endmodule

bind pn_bpu pn_bpu_proto_chk #(
    .H(H),
    .LOG2N(LOG2N),
    .RING_W(RING_W),
    .UQ_W(UQ_W)
) u_proto_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pn_req_valid_p0(pn_req_valid_p0),
    .pn_req_ready_p0(pn_req_ready_p0),
    .pn_req_addr_p0(pn_req_addr_p0),
    .pn_req_slot_valid_p0(pn_req_slot_valid_p0),
    .pn_req_slot_offset_p0(pn_req_slot_offset_p0),
    .pn_rsp_valid_p2(pn_rsp_valid_p2),
    .pn_rsp_slot_valid_p2(pn_rsp_slot_valid_p2),
    .pn_rsp_taken_p2(pn_rsp_taken_p2),
    .pn_rsp_tag_p2(pn_rsp_tag_p2),
    .pn_res_valid(pn_res_valid),
    .pn_res_tag(pn_res_tag),
    .pn_res_taken(pn_res_taken),
    .pn_sqa_valid(pn_sqa_valid),
    .pn_sqa_tag(pn_sqa_tag),
    .pn_cmt_valid(pn_cmt_valid),
    .pn_cmt_ready(pn_cmt_ready),
    .pn_cmt_tag(pn_cmt_tag),
    .pn_cmt_taken(pn_cmt_taken),
    .pn_flush(pn_flush),
    .pn_apb_psel(pn_apb_psel),
    .pn_apb_penable(pn_apb_penable),
    .pn_apb_pwrite(pn_apb_pwrite),
    .pn_apb_paddr(pn_apb_paddr),
    .pn_apb_pwdata(pn_apb_pwdata),
    .pn_apb_pready(pn_apb_pready)
);
