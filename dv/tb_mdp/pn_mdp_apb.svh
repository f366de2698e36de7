class pn_mdp_apb_op;
  bit        write;
  bit [11:0] addr;
  bit [31:0] data;
  bit        done;
  bit [31:0] rdata;
  bit        slverr;
  longint    access_cycle = -1;

  static function pn_mdp_apb_op make(bit write, bit [11:0] addr, bit [31:0] data = 0);
    pn_mdp_apb_op op = new();
    op.write = write;
    op.addr = addr;
    op.data = data;
    return op;
  endfunction
endclass

// A queued transfer starts right after the previous access phase unless a gap
// is drawn, which gives back-to-back transfers.
class pn_mdp_apb;
  pn_mdp_apb_op q[$];
  pn_mdp_apb_op cur;
  int           phase;                  // 0 idle, 1 setup, 2 access
  int           p_gap = 0;

  // BACKGROUND TRAFFIC
  int           p_background_pm = 0;    // per idle cycle, starts a burst of 1 to 4 transfers
  int           p_background_write = 15;
  bit           background_ctrl;        // background writes may toggle ENABLE and ask for sweeps
  bit           background_log2;        // background writes of CLEAR_LOG2
  int           n_back_to_back;
  int           n_transfers;
  int           n_errors;
  int           n_waited;               // access phases with pready low

  function pn_mdp_apb_op add(bit write, bit [11:0] addr, bit [31:0] data = 0);
    pn_mdp_apb_op op = pn_mdp_apb_op::make(write, addr, data);
    q.push_back(op);
    return op;
  endfunction

  function bit idle();
    return phase == 0 && q.size() == 0;
  endfunction

  function void reset();
    phase = 0;
    cur = null;
    q.delete();
  endfunction

  // Random register traffic, with a few bad addresses
  function void background_burst();
    int n = $urandom_range(1, 4);
    repeat (n) begin
      bit [11:0] a = 12'(4 * $urandom_range(0, 11));
      if ($urandom_range(0, 99) < 5) a = 12'($urandom_range(0, 4095));
      if ($urandom_range(0, 99) < p_background_write) begin
        int pick = $urandom_range(0, 9);
        if (background_ctrl && pick < 3) void'(add(1, MDP_CTRL, $urandom_range(0, 99) < 70 ? 32'h1 : $urandom));
        else if (background_log2 && pick < 4) void'(add(1, MDP_CLEAR_LOG2, $urandom_range(0, 99) < 50 ? 32'h0 : $urandom));
        else void'(add(1, MDP_NLOAD + 12'(4 * $urandom_range(0, 6)), $urandom));
      end else void'(add(0, a));
    end
  endfunction

  function void plan(longint c, ref pn_mdp_drive_t d);
    bit back_to_back = phase == 0 && cur != null && cur.done && cur.access_cycle == c - 1;
    if (phase == 0 && q.size() == 0 && p_background_pm > 0 && $urandom_range(0, 999) < p_background_pm)
      background_burst();
    if (phase == 0 && q.size() > 0 && $urandom_range(0, 99) >= p_gap) begin
      cur = q.pop_front();
      phase = 1;
      if (back_to_back) n_back_to_back++;
    end else if (phase == 1) phase = 2;
    d.psel = phase != 0;
    d.penable = phase == 2;
    d.pwrite = cur != null && cur.write;
    d.paddr = cur != null ? cur.addr : 12'h0;
    d.pwdata = cur != null ? cur.data : 32'h0;
  endfunction

  function void observe(pn_mdp_sample_t s);
    if (s.in_reset) return;
    if (phase == 2 && !s.pready) n_waited++;
    if (phase == 2 && s.pready) begin
      cur.done = 1;
      cur.rdata = s.prdata;
      cur.slverr = s.pslverr;
      cur.access_cycle = s.cycle;
      n_transfers++;
      n_errors += s.pslverr;
      phase = 0;
    end
  endfunction
endclass
