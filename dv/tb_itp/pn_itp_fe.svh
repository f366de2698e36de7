// Hooks of a block source. Recovery kinds: 1 redirect, 2 squash-after,
// 3 squash-all and 4 flush, with no winner block for the last two.
class pn_itp_source;
  virtual function pn_itp_block next(longint cycle, bit corrected);
    return null;
  endfunction

  virtual function void answered(pn_itp_block b);
  endfunction

  virtual function void recover(longint cycle, pn_itp_block winner, int kind);
  endfunction

  virtual function void committed(pn_itp_block b);
  endfunction

  virtual function bit done();
    return 1;
  endfunction
endclass

// A block comes from force_q first, then from the source if one is set, then
// from block_q if use_queue is set, and otherwise from the random generator.
// An offered block stays offered until it is accepted or an event replaces it.
class pn_itp_fe;
  pn_itp_cfg     cfg;
  pn_itp_source  source;
  pn_itp_block   force_q[$];            // one entry a cycle, null for a gap
  pn_itp_block   block_q[$];
  bit            use_queue;

  // KNOBS (PERCENT)
  int            p_valid = 85;
  int            p_ind = 50;
  int            p_hot = 80;
  int            hot_size = 16;
  int            p_corrected = 90;
  bit            stop;

  bit [38:0]     hot_pool[$];
  pn_itp_block   cur;
  pn_itp_block   accepted[longint];
  longint        n_offered;
  longint        n_accepted;

  function new(pn_itp_cfg cfg);
    this.cfg = cfg;
    new_hot_pool(hot_size);
  endfunction

  function void new_hot_pool(int n);
    hot_pool.delete();
    hot_size = n;
    repeat (n) hot_pool.push_back({7'($urandom), $urandom});
  endfunction

  function pn_itp_block random_block();
    pn_itp_block b = new();
    if (hot_pool.size() > 0 && $urandom_range(0, 99) < p_hot) b.addr = hot_pool[$urandom_range(0, hot_pool.size() - 1)];
    else b.addr = {7'($urandom), $urandom};
    b.addr[4:0] = 5'($urandom);
    b.ind = $urandom_range(0, 99) < p_ind;
    b.offset = 4'($urandom);
    return b;
  endfunction

  function void push(pn_itp_block b);
    use_queue = 1;
    block_q.push_back(b);
  endfunction

  function pn_itp_block next_block(longint c, bit corrected);
    if (source != null) return source.next(c, corrected);
    if (use_queue) return block_q.size() > 0 ? block_q.pop_front() : null;
    return random_block();
  endfunction

  function void reset();
    cur = null;
    accepted.delete();
  endfunction

  function void plan(longint c, bit event_planned, ref pn_itp_drive_t d);
    if (force_q.size() > 0) cur = force_q.pop_front();
    else if (stop) cur = null;
    else if (event_planned) cur = ($urandom_range(0, 99) < p_corrected) ? next_block(c, 1) : null;
    else if (cur == null && $urandom_range(0, 99) < p_valid) cur = next_block(c, 0);
    d.req_valid = cur != null;
    if (cur == null) return;
    d.req_addr = cur.addr;
    d.req_slot_valid = cur.ind;
    d.req_slot_offset = cur.offset;
    n_offered++;
  endfunction

  function void observe(pn_itp_sample_t s);
    if (s.in_reset) return;
    if (s.in.req_valid && s.req_ready && cur != null) begin
      cur.accept_cycle = s.cycle;
      accepted[s.cycle] = cur;
      n_accepted++;
      cur = null;
    end
    if (accepted.exists(s.cycle - 8)) accepted.delete(s.cycle - 8);
  endfunction

  function bit idle();
    if (cur != null || force_q.size() > 0) return 0;
    if (source != null) return source.done();
    return !use_queue || block_q.size() == 0;
  endfunction

  function pn_itp_block block_at(longint c);
    return accepted.exists(c) ? accepted[c] : null;
  endfunction
endclass
