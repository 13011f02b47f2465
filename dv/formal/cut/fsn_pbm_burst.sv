module fsn_pbm_burst
  import fsn_pkg::*;
#(
    parameter int unsigned BEATS = 32,
    parameter int unsigned IDLE_CLOSE = 64,
    parameter type req_t = fsn_mem_req_t,
    parameter type wdata_t = fsn_mem_wdata_t,
    parameter type wrsp_t = fsn_mem_wrsp_t,
    localparam int unsigned BeatAddrWidth = ADDR_W - 4,
    localparam int unsigned MarkWidth = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic beat_valid_i,
    output logic beat_ready_o,
    input logic [BeatAddrWidth-1:0] beat_addr_i,
    input logic [AXI_DATA_W-1:0] beat_data_i,
    input logic [AXI_STRB_W-1:0] beat_strb_i,
    input logic beat_mark_i,
    input logic close_i,

    output logic   wr_req_valid_o,
    output req_t   wr_req_o,
    input  logic   wr_req_ready_i,
    output logic   wr_data_valid_o,
    output wdata_t wr_data_o,
    input  logic   wr_data_ready_i,
    input  logic   wr_rsp_valid_i,
    input  wrsp_t  wr_rsp_i,
    output logic   wr_rsp_ready_o,

    output logic issued_valid_o,
    output logic [MarkWidth-1:0] issued_marks_o,
    output logic error_o,
    output logic busy_o
);

endmodule
