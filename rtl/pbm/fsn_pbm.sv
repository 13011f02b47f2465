module fsn_pbm
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pbm_req_valid_i,
    input fsn_bin_req_t pbm_req_i,
    output logic pbm_req_ready_o,
    output logic pbm_rsp_valid_o,
    output fsn_pbm_rsp_t pbm_rsp_o,
    input logic pbm_rsp_ready_i,
    input fsn_state_t [CFG.state_sets-1:0] state_i,
    input fsn_pass_t pass_i,
    input fsn_ctrl_t ctrl_i,
    output logic wr_req_valid_o,
    output fsn_mem_req_t wr_req_o,
    input logic wr_req_ready_i,
    output logic wr_data_valid_o,
    output fsn_mem_wdata_t wr_data_o,
    input logic wr_data_ready_i,
    input logic wr_rsp_valid_i,
    input fsn_mem_wrsp_t wr_rsp_i,
    output logic wr_rsp_ready_o,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  assign pbm_req_ready_o = '0;
  assign pbm_rsp_valid_o = '0;
  assign pbm_rsp_o = '0;
  assign wr_req_valid_o = '0;
  assign wr_req_o = '0;
  assign wr_data_valid_o = '0;
  assign wr_data_o = '0;
  assign wr_rsp_ready_o = '0;
  assign err_valid_o = '0;
  assign err_o = '0;
  assign events_o = '0;
  assign status_o = '{idle: 1'b1, default: '0};

endmodule
