module fsn_wout
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tile_ready_valid_i,
    input fsn_tile_done_t tile_ready_i,
    output logic tile_ready_ready_o,
    input fsn_pass_t pass_i,
    input fsn_ctrl_t ctrl_i,
    output logic cbuf_req_valid_o,
    output fsn_cbuf_req_t cbuf_req_o,
    input logic cbuf_req_ready_i,
    input logic cbuf_rsp_valid_i,
    input fsn_cbuf_rsp_t cbuf_rsp_i,
    output logic zbuf_req_valid_o,
    output fsn_zbuf_req_t zbuf_req_o,
    input logic zbuf_req_ready_i,
    input logic zbuf_rsp_valid_i,
    input fsn_zbuf_rsp_t zbuf_rsp_i,
    output logic buffer_free_valid_o,
    output logic buffer_free_o,
    output logic rd_req_valid_o,
    output fsn_mem_req_t rd_req_o,
    input logic rd_req_ready_i,
    input logic rd_data_valid_i,
    input fsn_mem_rdata_t rd_data_i,
    output logic rd_data_ready_o,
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

  assign tile_ready_ready_o = '0;
  assign cbuf_req_valid_o = '0;
  assign cbuf_req_o = '0;
  assign zbuf_req_valid_o = '0;
  assign zbuf_req_o = '0;
  assign buffer_free_valid_o = '0;
  assign buffer_free_o = '0;
  assign rd_req_valid_o = '0;
  assign rd_req_o = '0;
  assign rd_data_ready_o = '0;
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
