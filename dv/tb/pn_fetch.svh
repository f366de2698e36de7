class pn_block_source;
  // corrected marks the block offered in a redirect or flush cycle.
  virtual function pn_block next(longint cycle, bit corrected);
    return null;
  endfunction

  // Called every cycle before the back end takes the response.
  virtual function void observe(pn_sample_t s);
  endfunction

  virtual function void redirect(longint cycle, int winner_tag, bit kept, bit flush);
  endfunction

  virtual function bit done();
    return 1;
  endfunction
endclass

// A block comes from force_q first, then from the source if one is set, then
// from block_q if use_queue is set, and otherwise from the random generator.
class pn_fetch;
  pn_cfg          cfg;
  pn_block_source source;
  pn_block        block_q[$];
  pn_block        force_q[$];
  bit             use_queue;

  // KNOBS (percent)
  int             p_valid = 85;
  int             slot_weight[3] = '{15, 50, 35};
  int             p_hot = 75;
  int             hot_size = 24;
  int             p_corrected = 90;
  int             p_valid_on_flush = 40;
  bit             stop;

  bit [38:0]      hot_pool[$];
  pn_block        cur;
  pn_block        accepted[longint];
  int             n_accepted;
  int             n_offered;

  function new(pn_cfg cfg);
    this.cfg = cfg;
    new_hot_pool(hot_size);
  endfunction

  function void new_hot_pool(int n);
    hot_pool.delete();
    repeat (n) hot_pool.push_back({$urandom, $urandom} & 39'h7f_ffff_ffff);
  endfunction

  function pn_block random_block();
    pn_block b = new();
    int pick = $urandom_range(0, slot_weight[0] + slot_weight[1] + slot_weight[2] - 1);
    int nslots = pick < slot_weight[0] ? 0 : (pick < slot_weight[0] + slot_weight[1] ? 1 : 2);
    if ($urandom_range(0, 99) < p_hot && hot_pool.size() > 0) b.addr = hot_pool[$urandom_range(0, hot_pool.size() - 1)];
    else b.addr = {$urandom, $urandom} & 39'h7f_ffff_ffff;
    b.addr[4:0] = 5'($urandom);
    b.slot_valid = nslots == 0 ? 2'b00 : (nslots == 1 ? 2'b01 : 2'b11);
    b.offset[0] = 4'($urandom_range(0, nslots == 2 ? 14 : 15));
    b.offset[1] = nslots == 2 ? 4'($urandom_range(b.offset[0] + 1, 15)) : 4'($urandom);
    return b;
  endfunction

  function pn_block next_block(longint c, bit corrected);
    pn_block b;
    if (source != null) b = source.next(c, corrected);
    else if (use_queue) b = block_q.size() ? block_q.pop_front() : null;
    else b = random_block();
    return b;
  endfunction

  function void reset();
    cur = null;
    accepted.delete();
  endfunction

  function void plan(longint c, bit redirect_planned, bit flush_planned, ref pn_drive_t d);
    if (force_q.size() > 0) cur = force_q.pop_front();
    else if (stop) cur = null;
    else if (flush_planned) cur = ($urandom_range(0, 99) < p_valid_on_flush) ? next_block(c, 1) : null;
    else if (redirect_planned) cur = ($urandom_range(0, 99) < p_corrected) ? next_block(c, 1) : null;
    else if (cur == null && $urandom_range(0, 99) < p_valid) cur = next_block(c, 0);
    d.req_valid = cur != null;
    if (cur == null) return;
    d.req_addr = cur.addr;
    d.req_slot_valid = cur.slot_valid;
    d.req_slot_offset = cur.offset_bits();
    n_offered++;
  endfunction

  function void observe(pn_sample_t s);
    if (s.in_reset) begin
      if (s.req_valid && s.req_ready) accepted[s.cycle] = cur;
      return;
    end
    if (s.req_valid && s.req_ready && cur != null) begin
      cur.accept_cycle = s.cycle;
      accepted[s.cycle] = cur;
      n_accepted++;
      cur = null;
    end
    if (accepted.exists(s.cycle - 8)) accepted.delete(s.cycle - 8);
    if (source != null) source.observe(s);
  endfunction

  function bit idle();
    if (cur != null || force_q.size() > 0) return 0;
    if (source != null) return source.done();
    return !use_queue || block_q.size() == 0;
  endfunction

  function pn_block block_at(longint c);
    return accepted.exists(c) ? accepted[c] : null;
  endfunction
endclass
