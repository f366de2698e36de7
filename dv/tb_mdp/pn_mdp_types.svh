// CONFIGURATION
// Sizes of the block under test, set from the top's parameters.
class pn_mdp_cfg;
  int slots = 4;
  int ssit_w = 12;
  int ssid_w = 7;
  int sq_w = 6;
  int vq_w = 2;

  function int words();
    return 1 << (ssit_w - 3);
  endfunction

  function int stag_w();
    return sq_w + 1;
  endfunction

  function int sq();
    return 1 << sq_w;
  endfunction

  function int vq();
    return 1 << vq_w;
  endfunction

  function int entry_w();
    return ssid_w + 1;
  endfunction
endclass

// CYCLE SAMPLE AND DRIVE
// Fields are sized for the delivered configuration; smaller ones use the low
// slots and bits.
typedef struct packed {
  bit             req_valid;
  bit [3:0]       slot_valid;
  bit [3:0]       slot_store;
  bit [3:0][37:0] slot_pc;
  bit [3:0][6:0]  slot_tag;
  bit [1:0]       issue_valid;
  bit [1:0][6:0]  issue_tag;
  bit             squash_valid;
  bit [6:0]       squash_tag;
  bit             flush;
  bit             vio_valid;
  bit [37:0]      vio_load_pc;
  bit [37:0]      vio_store_pc;
  bit             psel;
  bit             penable;
  bit             pwrite;
  bit [11:0]      paddr;
  bit [31:0]      pwdata;
} pn_mdp_drive_t;

// Table write seen on the table write interface
typedef struct packed {
  bit        en;
  bit [8:0]  word;
  bit [63:0] data;
  bit [63:0] mask;
} pn_mdp_write_t;

typedef struct {
  longint         cycle;
  bit             in_reset;             // rst_n low in this cycle
  pn_mdp_drive_t  in;
  bit             req_ready;
  bit             rsp_valid;
  bit [3:0]       rsp_slot_valid;
  bit [3:0]       rsp_wait;
  bit [3:0][6:0]  rsp_tag;
  bit             vio_ready;
  bit [31:0]      prdata;
  bit             pready;
  bit             pslverr;
  pn_mdp_write_t  wr;
} pn_mdp_sample_t;

// REGISTER MAP
localparam bit [11:0] MDP_CTRL = 12'h000;
localparam bit [11:0] MDP_CLEAR_LOG2 = 12'h004;
localparam bit [11:0] MDP_STATUS = 12'h008;
localparam bit [11:0] MDP_CONFIG = 12'h00C;
localparam bit [11:0] MDP_NLOAD = 12'h010;
localparam bit [11:0] MDP_NSTORE = 12'h014;
localparam bit [11:0] MDP_NLOAD_WAIT = 12'h018;
localparam bit [11:0] MDP_NSTORE_WAIT = 12'h01C;
localparam bit [11:0] MDP_NVIOL = 12'h020;
localparam bit [11:0] MDP_NVSTALL = 12'h024;
localparam bit [11:0] MDP_NSWEEP = 12'h028;
