interface pn_mdp_if (
    input logic clk
);

  logic                 rst_n;

  // DISPATCH AND ANSWER
  logic                 req_valid;
  logic                 req_ready;
  logic [3:0]           req_slot_valid;
  logic [3:0]           req_slot_store;
  logic [3:0][37:0]     req_slot_pc;
  logic [3:0][6:0]      req_slot_tag;
  logic                 rsp_valid;
  logic [3:0]           rsp_slot_valid;
  logic [3:0]           rsp_wait;
  logic [3:0][6:0]      rsp_tag;

  // STORE ISSUE, SQUASH AND FLUSH
  logic [1:0]           issue_valid;
  logic [1:0][6:0]      issue_tag;
  logic                 squash_valid;
  logic [6:0]           squash_tag;
  logic                 flush;

  // VIOLATION
  logic                 vio_valid;
  logic                 vio_ready;
  logic [37:0]          vio_load_pc;
  logic [37:0]          vio_store_pc;

  // APB
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic [11:0]          paddr;
  logic [31:0]          pwdata;
  logic [31:0]          prdata;
  logic                 pready;
  logic                 pslverr;

  // TABLE WRITE INTERFACE
  logic                 wr_en;
  logic [8:0]           wr_word;
  logic [63:0]          wr_data;
  logic [63:0]          wr_mask;

  clocking cb @(posedge clk);
    input rst_n;
    input req_ready;
    input rsp_valid, rsp_slot_valid, rsp_wait, rsp_tag;
    input vio_ready;
    input prdata, pready, pslverr;
    input wr_en, wr_word, wr_data, wr_mask;
    output req_valid, req_slot_valid, req_slot_store, req_slot_pc, req_slot_tag;
    output issue_valid, issue_tag, squash_valid, squash_tag, flush;
    output vio_valid, vio_load_pc, vio_store_pc;
    output psel, penable, pwrite, paddr, pwdata;
  endclocking

endinterface
