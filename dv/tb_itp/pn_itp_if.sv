interface pn_itp_if (
    input logic clk
);

  logic                  rst_n;

  // REQUEST AND RESPONSE
  logic                  req_valid;
  logic                  req_ready;
  logic [38:0]           req_addr;
  logic                  req_slot_valid;
  logic [3:0]            req_slot_offset;
  logic                  rsp_valid;
  logic                  rsp_slot_valid;
  logic                  rsp_hit;
  logic [37:0]           rsp_target;
  logic                  rsp_strong;
  logic [7:0]            rsp_tag;

  // RESOLUTION, SQUASH-AFTER, COMMIT, FLUSH
  logic [1:0]            res_valid;
  logic [1:0][7:0]       res_tag;
  logic [1:0][37:0]      res_target;
  logic [1:0]            res_redirect;
  logic                  sqa_valid;
  logic                  sqa_all;
  logic [7:0]            sqa_tag;
  logic [1:0]            cmt_valid;
  logic                  cmt_ready;
  logic [1:0][7:0]       cmt_tag;
  logic [1:0][37:0]      cmt_target;
  logic                  flush;

  // APB
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [11:0]           paddr;
  logic [31:0]           pwdata;
  logic [31:0]           prdata;
  logic                  pready;
  logic                  pslverr;

  // TABLE WRITES, FROM THE UPDATE INTERFACE
  logic                  wr_t0_we;
  logic [15:0]           wr_t0_index;
  logic [40:0]           wr_t0_wdata;
  logic [7:0]            wr_we;
  logic [7:0][15:0]      wr_index;
  logic [7:0][50:0]      wr_wdata;
  logic [7:0]            wr_u_we;
  logic [7:0]            wr_u_wdata;

  clocking cb @(posedge clk);
    input req_ready;
    input rsp_valid, rsp_slot_valid, rsp_hit, rsp_target, rsp_strong, rsp_tag;
    input cmt_ready;
    input prdata, pready, pslverr;
    input wr_t0_we, wr_t0_index, wr_t0_wdata, wr_we, wr_index, wr_wdata, wr_u_we, wr_u_wdata;
    output req_valid, req_addr, req_slot_valid, req_slot_offset;
    output res_valid, res_tag, res_target, res_redirect, sqa_valid, sqa_all, sqa_tag;
    output cmt_valid, cmt_tag, cmt_target, flush;
    output psel, penable, pwrite, paddr, pwdata;
  endclocking

endinterface
