// CYCLE SAMPLE AND DRIVE
typedef struct {
  longint          cycle;
  bit              in_reset;
  bit              has_x;
  bit              req_valid;
  bit              req_ready;
  bit [38:0]       req_addr;
  bit [1:0]        req_slot_valid;
  bit [7:0]        req_slot_offset;
  bit              rsp_valid;
  bit [1:0]        rsp_slot_valid;
  bit [1:0]        rsp_taken;
  bit [27:0]       rsp_y;
  bit [1:0][5:0]   rsp_tag;
  bit [30:0]       rsp_hist;
  bit [1:0]        res_valid;
  bit [1:0][5:0]   res_tag;
  bit [1:0]        res_taken;
  bit              sqa_valid;
  bit [5:0]        sqa_tag;
  bit [1:0]        cmt_valid;
  bit              cmt_ready;
  bit [1:0][5:0]   cmt_tag;
  bit [1:0]        cmt_taken;
  bit              flush;
  bit              psel;
  bit              penable;
  bit              pwrite;
  bit [11:0]       paddr;
  bit [31:0]       pwdata;
  bit [31:0]       prdata;
  bit              pready;
  bit              pslverr;
  bit [1023:0]     op_done;
  bit [447:0]      sr_q;
  bit [30:0]       hist_q;
  bit [447:0]      r_q;
  bit [30:0]       g_q;
} pn_sample_t;

typedef struct {
  bit            req_valid;
  bit [38:0]     req_addr;
  bit [1:0]      req_slot_valid;
  bit [7:0]      req_slot_offset;
  bit [1:0]      res_valid;
  bit [1:0][5:0] res_tag;
  bit [1:0]      res_taken;
  bit            sqa_valid;
  bit [5:0]      sqa_tag;
  bit [1:0]      cmt_valid;
  bit [1:0][5:0] cmt_tag;
  bit [1:0]      cmt_taken;
  bit            flush;
  bit            psel;
  bit            penable;
  bit            pwrite;
  bit [11:0]     paddr;
  bit [31:0]     pwdata;
} pn_drive_t;

// REGISTER MAP
localparam bit [11:0] REG_CTRL = 12'h000;
localparam bit [11:0] REG_THETA = 12'h004;
localparam bit [11:0] REG_STATUS = 12'h008;
localparam bit [11:0] REG_CONFIG = 12'h00C;
localparam bit [11:0] REG_NPRED = 12'h010;
localparam bit [11:0] REG_NCMT = 12'h014;
localparam bit [11:0] REG_NMISP = 12'h018;
localparam bit [11:0] REG_NSTALL = 12'h01C;

// CONFIGURATION
class pn_cfg;
  int h;
  int log2n;
  int ring_w;
  int uq_w;
  int banks;
  int nrows;
  int ring;
  int uq;
  int sweep_cycles;
  int theta_reset;

  function new(int h = 31, int log2n = 10, int ring_w = 6, int uq_w = 4);
    this.h = h;
    this.log2n = log2n;
    this.ring_w = ring_w;
    this.uq_w = uq_w;
    banks = h + 1;
    nrows = 1 << log2n;
    ring = 1 << ring_w;
    uq = 1 << uq_w;
    sweep_cycles = nrows / 4;
    theta_reset = (193 * h + 1400) / 100;
  endfunction

  // Row hash of PC fields
  function int pc_row(bit [38:0] pc);
    int row = 0;
    for (int lsb = 1; lsb <= 38; lsb += log2n) begin
      int field = 0;
      for (int b = 0; b < log2n; b++) if (lsb + b <= 38) field |= int'(pc[lsb+b]) << b;
      row ^= field;
    end
    return row;
  endfunction

  function void block_rows(bit [38:0] addr, bit [1:0] slot_valid, bit [7:0] offset,
                           output int row0, output int row1);
    bit [38:0] pc0 = {addr[38:5], offset[3:0], 1'b0};
    bit [38:0] pc1 = {addr[38:5], offset[7:4], 1'b0};
    row0 = pc_row(pc0);
    row1 = pc_row(pc1);
    if (slot_valid == 2'b11 && (row0 & 3) == (row1 & 3)) row1 ^= 1;
  endfunction

  function int tag_add(int tag, int n);
    return (tag + n) & (ring - 1);
  endfunction
endclass

// FETCH BLOCK
class pn_block;
  static int next_id;
  int        id;
  bit [38:0] addr;
  bit [1:0]  slot_valid;
  bit [3:0]  offset[2];
  bit [1:0]  outcome;
  bit        outcome_set;
  longint    accept_cycle;

  function new();
    id = next_id++;
  endfunction

  function bit [7:0] offset_bits();
    return {offset[1], offset[0]};
  endfunction

  function bit legal();
    if (slot_valid[1] && !slot_valid[0]) return 0;
    if (slot_valid[1] && offset[1] <= offset[0]) return 0;
    return 1;
  endfunction

  function string image();
    return $sformatf("blk%0d addr=%h sv=%b ofs=%0d/%0d", id, addr, slot_valid, offset[0], offset[1]);
  endfunction
endclass

// WEIGHT ARITHMETIC
function automatic int sat_step(int w, bit inc);
  if (inc) return (w >= 127) ? 127 : w + 1;
  return (w <= -128) ? -128 : w - 1;
endfunction

function automatic int ones_neg(int w);
  return -w - 1;
endfunction

function automatic int sext14(bit [13:0] v);
  return int'(signed'(v));
endfunction
