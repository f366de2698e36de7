class pn_apb_op;
  bit        write;
  bit [11:0] addr;
  bit [31:0] data;
  bit        done;
  bit [31:0] rdata;
  bit        slverr;
  longint    access_cycle;
endclass

class pn_apb_driver;
  pn_apb_op q[$];
  pn_apb_op cur;
  int       phase;                      // 0 idle, 1 setup, 2 access
  int       p_gap = 0;

  function void add(bit write, bit [11:0] addr, bit [31:0] data = 0);
    pn_apb_op op = new();
    op.write = write;
    op.addr = addr;
    op.data = data;
    q.push_back(op);
  endfunction

  function bit idle();
    return phase == 0 && q.size() == 0;
  endfunction

  function void reset();
    phase = 0;
    cur = null;
    q.delete();
  endfunction

  function void plan(longint c, ref pn_drive_t d);
    if (phase == 0 && q.size() > 0 && $urandom_range(0, 99) >= p_gap) begin
      cur = q.pop_front();
      phase = 1;
    end else if (phase == 1) phase = 2;
    d.psel = phase != 0;
    d.penable = phase == 2;
    d.pwrite = cur != null && cur.write;
    d.paddr = cur != null ? cur.addr : 12'h0;
    d.pwdata = cur != null ? cur.data : 32'h0;
  endfunction

  function void observe(pn_sample_t s);
    if (phase == 2 && s.pready) begin
      cur.done = 1;
      cur.rdata = s.prdata;
      cur.slverr = s.pslverr;
      cur.access_cycle = s.cycle;
      phase = 0;
    end
  endfunction
endclass
