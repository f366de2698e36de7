interface pn_bpu_if (
    input logic clk
);

  logic            rst_n;

  // REQUEST
  logic            req_valid;
  logic            req_ready;
  logic [38:0]     req_addr;
  logic [1:0]      req_slot_valid;
  logic [7:0]      req_slot_offset;

  // RESPONSE
  logic            rsp_valid;
  logic [1:0]      rsp_slot_valid;
  logic [1:0]      rsp_taken;
  logic [27:0]     rsp_y;
  logic [1:0][5:0] rsp_tag;
  logic [30:0]     rsp_hist;

  // RESOLUTION, SQUASH-AFTER, COMMIT, FLUSH
  logic [1:0]      res_valid;
  logic [1:0][5:0] res_tag;
  logic [1:0]      res_taken;
  logic            sqa_valid;
  logic [5:0]      sqa_tag;
  logic [1:0]      cmt_valid;
  logic            cmt_ready;
  logic [1:0][5:0] cmt_tag;
  logic [1:0]      cmt_taken;
  logic            flush;

  // APB
  logic            psel;
  logic            penable;
  logic            pwrite;
  logic [11:0]     paddr;
  logic [31:0]     pwdata;
  logic [31:0]     prdata;
  logic            pready;
  logic            pslverr;

  clocking cb @(posedge clk);
    input req_ready;
    input rsp_valid, rsp_slot_valid, rsp_taken, rsp_y, rsp_tag, rsp_hist;
    input cmt_ready;
    input prdata, pready, pslverr;
    input rst_n;
    output req_valid, req_addr, req_slot_valid, req_slot_offset;
    output res_valid, res_tag, res_taken, sqa_valid, sqa_tag;
    output cmt_valid, cmt_tag, cmt_taken, flush;
    output psel, penable, pwrite, paddr, pwdata;
  endclocking

endinterface
