// Pinite-BPU top: fast path-based neural direction predictor

module pn_bpu #(
    parameter integer H      = 31,
    parameter integer LOG2N  = 10,
    parameter integer RING_W = 6,
    parameter integer UQ_W   = 4
) (
    input  wire                    clk,
    input  wire                    rst_n,

    // REQUEST
    input  wire                    pn_req_valid_p0,
    output wire                    pn_req_ready_p0,
    input  wire [38:0]             pn_req_addr_p0,
    input  wire [1:0]              pn_req_slot_valid_p0,
    input  wire [7:0]              pn_req_slot_offset_p0,

    // RESPONSE
    output wire                    pn_rsp_valid_p2,
    output wire [1:0]              pn_rsp_slot_valid_p2,
    output wire [1:0]              pn_rsp_taken_p2,
    output wire [27:0]             pn_rsp_y_p2,
    output wire [2*RING_W-1:0]     pn_rsp_tag_p2,
    output wire [H-1:0]            pn_rsp_hist_p2,

    // RESOLUTION AND SQUASH-AFTER
    input  wire [1:0]              pn_res_valid,
    input  wire [2*RING_W-1:0]     pn_res_tag,
    input  wire [1:0]              pn_res_taken,
    input  wire                    pn_sqa_valid,
    input  wire [RING_W-1:0]       pn_sqa_tag,

    // COMMIT AND FLUSH
    input  wire [1:0]              pn_cmt_valid,
    output wire                    pn_cmt_ready,
    input  wire [2*RING_W-1:0]     pn_cmt_tag,
    input  wire [1:0]              pn_cmt_taken,
    input  wire                    pn_flush,

    // APB3
    input  wire                    pn_apb_psel,
    input  wire                    pn_apb_penable,
    input  wire                    pn_apb_pwrite,
    input  wire [11:0]             pn_apb_paddr,
    input  wire [31:0]             pn_apb_pwdata,
    output wire [31:0]             pn_apb_prdata,
    output wire                    pn_apb_pready,
    output wire                    pn_apb_pslverr
);

`include "pn_params.vh"

endmodule
