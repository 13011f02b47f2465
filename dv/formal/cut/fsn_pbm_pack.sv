module fsn_pbm_pack
  import fsn_pkg::*;
#(
    parameter type job_t = logic,
    localparam int unsigned BeatAddrWidth = ADDR_W - 4
) (
    input logic  clk_i,
    input logic  rst_ni,
    input logic  abort_i,
    input addr_t pool_base_i,

    input logic job_valid_i,
    output logic job_ready_o,
    input job_t job_i,
    input logic [511:0] record_i,
    output logic record_done_o,

    output logic index_bank_o,
    output logic [2:0] index_beat_o,
    input logic [127:0] index_data_i,
    output logic bank_done_o,

    output logic beat_valid_o,
    input logic beat_ready_i,
    output logic [BeatAddrWidth-1:0] beat_addr_o,
    output logic [AXI_DATA_W-1:0] beat_data_o,
    output logic [AXI_STRB_W-1:0] beat_strb_o,
    output logic close_o,

    output logic busy_o
);

endmodule
