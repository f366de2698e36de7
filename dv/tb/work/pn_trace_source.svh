class pn_trace_block extends pn_block;
  int first;                            // trace index of slot 0, -1 on the wrong path
endclass

// TRACE SOURCE
// A mispredicted branch sends fetch down a wrong path of sequential blocks
// until its resolution redirects.
class pn_trace_source extends pn_block_source;
  pn_trace       trace;
  pn_fetch       fetch;
  bit            follow_outcomes = 1;   // else resolved as predicted
  bit            fall_through_first;    // only slot 0 of pairs not taken

  int            pos;
  bit            wrong;
  int            resume;
  bit [38:0]     wrong_addr;
  pn_trace_block issued[$];             // correct-path blocks not yet answered

  // RESULTS
  bit            predicted[];           // answered direction of each trace branch
  bit            answered[];
  longint        blocks;
  longint        two_slot_blocks;
  longint        wrong_blocks;
  longint        slots_answered;
  longint        slots_skipped;         // slot 1 behind a slot 0 predicted taken
  longint        mispredicts;
  longint        ready_from;
  longint        first_accept = -1;
  longint        last_accept;
  longint        accepted_blocks;
  longint        last_commit;
  longint        refused[$];            // cycles with a block offered and ready low
  longint        answer_at[$];          // cycle of each trace-path block answered
  int            answer_slots[$];       // slots answered in it
  longint        stalled[$];            // retire stall cycles

  // RING-ROOM RULE
  // Without recovery, ready is low exactly when the live branches after the
  // previous cycle, plus two for a block accepted in it, plus two, exceed the
  // ring. A block counts as its answered slots once allocated, and it is
  // allocated the cycle before its response.
  bit            check_ring_room;
  int            ring;
  longint        allocated;
  longint        committed;
  bit            accepted_last;
  longint        rule_low;              // cycles the rule holds ready low
  longint        rule_differs[$];       // cycles whose ready differs from the rule

  function new(pn_trace trace, pn_fetch fetch);
    this.trace = trace;
    this.fetch = fetch;
    predicted = new[trace.size()];
    answered = new[trace.size()];
  endfunction

  function bit exhausted();
    return pos >= trace.size() && !wrong;
  endfunction

  virtual function bit done();
    return exhausted() && issued.size() == 0;
  endfunction

  virtual function pn_block next(longint cycle, bit corrected);
    pn_trace_block b = new();
    int n;
    if (corrected) begin
      pos = resume;
      wrong = 0;
      issued.delete();
    end

    if (wrong) begin
      b.first = -1;
      b.addr = wrong_addr;
      wrong_addr += 39'd32;
      b.slot_valid = 2'b01;
      b.offset[0] = 4'(wrong_blocks * 5);
      b.offset[1] = 4'hf;
      b.outcome_set = 0;
      wrong_blocks++;
      return b;
    end
    if (pos >= trace.size()) return null;

    n = trace.block_size(pos);
    b.first = pos;
    b.addr = {trace.pc[pos][38:5], 5'b0};
    b.offset[0] = trace.pc[pos][4:1];
    b.offset[1] = n == 2 ? trace.pc[pos+1][4:1] : 4'h0;
    b.slot_valid = n == 2 ? 2'b11 : 2'b01;
    b.outcome[0] = trace.outcome[pos];
    b.outcome[1] = n == 2 ? trace.outcome[pos+1] : 1'b0;
    if (fall_through_first) b.outcome = n == 2 ? 2'b10 : 2'b01;
    b.outcome_set = follow_outcomes;
    pos += n;
    issued.push_back(b);
    return b;
  endfunction

  virtual function void observe(pn_sample_t s);
    if (s.in_reset || s.cycle < ready_from) return;
    if (s.req_valid && s.req_ready) begin
      if (first_accept < 0) first_accept = s.cycle;
      last_accept = s.cycle;
      accepted_blocks++;
    end
    if (check_ring_room) ring_room(s);
    if (s.req_valid && !s.req_ready) refused.push_back(s.cycle - ready_from);
    if (s.cmt_valid[0] && !s.cmt_ready) stalled.push_back(s.cycle - ready_from);
    if (s.cmt_valid[0] && s.cmt_ready) last_commit = s.cycle;
    if (s.rsp_valid) answer(s);
  endfunction

  function void ring_room(pn_sample_t s);
    bit room;
    if (s.rsp_valid) allocated += s.rsp_slot_valid[0] + s.rsp_slot_valid[1];
    room = allocated - committed + (accepted_last ? 2 : 0) + 2 <= ring;
    if (!room) rule_low++;
    if (room != s.req_ready) rule_differs.push_back(s.cycle - ready_from);
    accepted_last = s.req_valid && s.req_ready;
    if (s.cmt_valid[0] && s.cmt_ready) committed += s.cmt_valid[1] ? 2 : 1;
  endfunction

  // Response of a trace block
  function void answer(pn_sample_t s);
    pn_block blk;
    pn_trace_block tb;
    blk = fetch.block_at(s.cycle - 2);
    if (blk == null || !$cast(tb, blk) || tb.first < 0 || issued.size() == 0 || issued[0] != tb) return;
    void'(issued.pop_front());

    blocks++;
    answer_at.push_back(s.cycle - ready_from);
    answer_slots.push_back(s.rsp_slot_valid[0] + s.rsp_slot_valid[1]);
    if (tb.slot_valid == 2'b11) two_slot_blocks++;
    for (int k = 0; k < 2; k++) begin
      int index = tb.first + k;
      if (!tb.slot_valid[k]) break;
      if (!s.rsp_slot_valid[k]) begin
        slots_skipped++;
        break;
      end
      slots_answered++;
      answered[index] = 1;
      predicted[index] = s.rsp_taken[k];
      if (follow_outcomes && s.rsp_taken[k] != tb.outcome[k]) begin
        mispredicts++;
        wrong = 1;
        resume = index + 1;
        wrong_addr = tb.addr + 39'd32;
        foreach (issued[i]) issued[i].outcome_set = 0;
        issued.delete();
        break;
      end
    end
  endfunction
endclass
