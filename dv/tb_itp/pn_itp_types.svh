// CYCLE SAMPLE AND DRIVE
typedef struct packed {
  bit             req_valid;
  bit [38:0]      req_addr;
  bit             req_slot_valid;
  bit [3:0]       req_slot_offset;
  bit [1:0]       res_valid;
  bit [1:0][7:0]  res_tag;
  bit [1:0][37:0] res_target;
  bit [1:0]       res_redirect;
  bit             sqa_valid;
  bit             sqa_all;
  bit [7:0]       sqa_tag;
  bit [1:0]       cmt_valid;
  bit [1:0][7:0]  cmt_tag;
  bit [1:0][37:0] cmt_target;
  bit             flush;
  bit             psel;
  bit             penable;
  bit             pwrite;
  bit [11:0]      paddr;
  bit [31:0]      pwdata;
} pn_itp_drive_t;

// Table writes seen on the documented update interface
typedef struct {
  bit             t0_we;
  int             t0_index;
  bit [40:0]      t0_wdata;             // {valid, ctr, target}
  bit [7:0]       we;
  int             index[8];
  bit [50:0]      wdata[8];             // {valid, tag, ctr, target}
  bit [7:0]       u_we;
  bit [7:0]       u_wdata;
} pn_itp_writes_t;

typedef struct {
  longint         cycle;
  bit             in_reset;
  pn_itp_drive_t  in;
  bit             req_ready;
  bit             rsp_valid;
  bit             rsp_slot_valid;
  bit             rsp_hit;
  bit [37:0]      rsp_target;
  bit             rsp_strong;
  bit [7:0]       rsp_tag;
  bit             cmt_ready;
  bit [31:0]      prdata;
  bit             pready;
  bit             pslverr;
  pn_itp_writes_t wr;
} pn_itp_sample_t;

// REGISTER MAP
localparam bit [11:0] ITP_CTRL = 12'h000;
localparam bit [11:0] ITP_STATUS = 12'h008;
localparam bit [11:0] ITP_CONFIG = 12'h00C;
localparam bit [11:0] ITP_NANS = 12'h010;
localparam bit [11:0] ITP_NHIT = 12'h014;
localparam bit [11:0] ITP_NCMT = 12'h018;
localparam bit [11:0] ITP_NMISP = 12'h01C;
localparam bit [11:0] ITP_NSTALL = 12'h020;

// Counter numbers
localparam int CNT_NANS = 0;
localparam int CNT_NHIT = 1;
localparam int CNT_NCMT = 2;
localparam int CNT_NMISP = 3;
localparam int CNT_NSTALL = 4;

// TABLE ENTRY
typedef struct packed {
  bit        valid;
  bit [9:0]  tag;
  bit [1:0]  ctr;
  bit [37:0] target;
} pn_itp_entry_t;

// CONFIGURATION AND HASHES
class pn_itp_cfg;
  int t0_w;
  int nt;
  int tab_w;
  int ring_w;
  int uq_w;
  int ring;
  int uq;
  int nchunk;
  int hist_w;
  int sweep_cycles;
  bit [63:0] hist_mask;

  function new(int t0_w = 9, int nt = 4, int tab_w = 8, int ring_w = 5, int uq_w = 3);
    int deepest;
    this.t0_w = t0_w;
    this.nt = nt;
    this.tab_w = tab_w;
    this.ring_w = ring_w;
    this.uq_w = uq_w;
    ring = 1 << ring_w;
    uq = 1 << uq_w;
    nchunk = 1 << (nt - 1);
    hist_w = nchunk * 8;
    hist_mask = hist_w >= 64 ? '1 : (64'h1 << hist_w) - 1;
    deepest = t0_w > tab_w ? t0_w : tab_w;
    sweep_cycles = 1 << (deepest < 7 ? deepest : 7);
  endfunction

  function bit [31:0] config_word();
    return {12'h0, 4'(uq_w), 4'(ring_w), 4'(nt), 4'(tab_w), 4'(t0_w)};
  endfunction

  static function bit [63:0] rotl(bit [63:0] x, int r, int w);
    bit [63:0] m = (64'h1 << w) - 1;
    x &= m;
    r = r % w;
    if (r == 0) return x;
    return ((x << r) | (x >> (w - r))) & m;
  endfunction

  // XOR of the w-bit fields of x, cut from bit 0 upwards
  static function bit [63:0] fold(bit [63:0] x, int w);
    bit [63:0] m = (64'h1 << w) - 1;
    bit [63:0] r = 0;
    while (x != 0) begin
      r ^= x & m;
      x >>= w;
    end
    return r;
  endfunction

  static function bit [7:0] chunk(bit [37:0] t);
    return 8'(fold(64'(t), 8));
  endfunction

  static function bit [37:0] pc_of(bit [38:0] addr, bit [3:0] offset);
    return {addr[38:5], offset};
  endfunction

  function bit [7:0] chunk_at(bit [63:0] h, int i);
    return h[8*i+:8];
  endfunction

  function bit [63:0] shift(bit [63:0] h, bit [7:0] n);
    return ((h << 8) | 64'(n)) & hist_mask;
  endfunction

  function int t0_index(bit [37:0] p);
    return int'(fold(64'(p), t0_w));
  endfunction

  // Table k from 1 to nt
  function int tk_index(int k, bit [37:0] p, bit [63:0] h);
    bit [63:0] f = fold(64'(p), tab_w);
    for (int i = 0; i < (1 << (k - 1)); i++) f ^= rotl(fold(64'(chunk_at(h, i)), tab_w), i % tab_w, tab_w);
    return int'(f);
  endfunction

  function bit [9:0] tk_tag(int k, bit [37:0] p, bit [63:0] h);
    bit [63:0] g = fold(64'(p) >> tab_w, 10);
    for (int i = 0; i < (1 << (k - 1)); i++) g ^= rotl(64'(chunk_at(h, i)), (3 * i) % 10, 10);
    return 10'(g);
  endfunction

  function int tag_add(int tag, int n);
    return (tag + n) & (ring - 1);
  endfunction
endclass

// FETCH BLOCK
class pn_itp_block;
  static int next_id;
  int        id;
  bit [38:0] addr;
  bit        ind;
  bit [3:0]  offset;
  bit [37:0] actual;
  bit        actual_set;
  bit [37:0] btb;
  bit        btb_set;
  int        user;

  // FILLED IN BY THE ENV
  longint    accept_cycle = -1;
  longint    rsp_cycle = -1;
  int        tag = -1;
  bit        hit;
  bit        confident;
  bit [37:0] target;
  bit [37:0] followed;
  bit        misp;
  bit        killed;

  function new();
    id = next_id++;
  endfunction

  static function pn_itp_block make(bit [38:0] addr, bit ind, bit [3:0] offset, bit [37:0] actual = 0);
    pn_itp_block b = new();
    b.addr = addr;
    b.ind = ind;
    b.offset = offset;
    b.actual = actual;
    b.actual_set = ind;
    return b;
  endfunction

  function bit [37:0] pc();
    return pn_itp_cfg::pc_of(addr, offset);
  endfunction

  function string image();
    return $sformatf("blk%0d addr=%h ind=%b ofs=%0d", id, addr, ind, offset);
  endfunction
endclass
