module fsn_axi
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG,
    parameter type axi_req_t = fsn_axi_req_t,
    parameter type axi_rsp_t = fsn_axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input fsn_ctrl_t ctrl_i,
    input logic [RD_CLIENTS-1:0] rd_req_valid_i,
    input fsn_mem_req_t [RD_CLIENTS-1:0] rd_req_i,
    output logic [RD_CLIENTS-1:0] rd_req_ready_o,
    output logic [RD_CLIENTS-1:0] rd_data_valid_o,
    output fsn_mem_rdata_t [RD_CLIENTS-1:0] rd_data_o,
    input logic [RD_CLIENTS-1:0] rd_data_ready_i,
    input logic [WR_CLIENTS-1:0] wr_req_valid_i,
    input fsn_mem_req_t [WR_CLIENTS-1:0] wr_req_i,
    output logic [WR_CLIENTS-1:0] wr_req_ready_o,
    input logic [WR_CLIENTS-1:0] wr_data_valid_i,
    input fsn_mem_wdata_t [WR_CLIENTS-1:0] wr_data_i,
    output logic [WR_CLIENTS-1:0] wr_data_ready_o,
    output logic [WR_CLIENTS-1:0] wr_rsp_valid_o,
    output fsn_mem_wrsp_t [WR_CLIENTS-1:0] wr_rsp_o,
    input logic [WR_CLIENTS-1:0] wr_rsp_ready_i,
    output axi_req_t axi_req_o,
    input axi_rsp_t axi_rsp_i,
    output fsn_mem_stats_t mem_stats_o,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_status_t status_o
);

  assign rd_req_ready_o = '0;
  assign rd_data_valid_o = '0;
  assign rd_data_o = '0;
  assign wr_req_ready_o = '0;
  assign wr_data_ready_o = '0;
  assign wr_rsp_valid_o = '0;
  assign wr_rsp_o = '0;
  assign axi_req_o = '0;
  assign mem_stats_o = '0;
  assign err_valid_o = '0;
  assign err_o = '0;
  assign status_o = '{idle: 1'b1, default: '0};

endmodule
