module fsn_tsched
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input fsn_pass_t pass_i,
    input fsn_ctrl_t ctrl_i,
    input logic buffer_free_valid_i,
    input logic buffer_free_i,
    output logic rd_req_valid_o,
    output fsn_mem_req_t rd_req_o,
    input logic rd_req_ready_i,
    input logic rd_data_valid_i,
    input fsn_mem_rdata_t rd_data_i,
    output logic rd_data_ready_o,
    output logic item_valid_o,
    output fsn_render_item_t item_o,
    input logic item_ready_i,
    output fsn_render_state_t [CFG.state_sets-1:0] rstate_o,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  assign rd_req_valid_o = '0;
  assign rd_req_o = '0;
  assign rd_data_ready_o = '0;
  assign item_valid_o = '0;
  assign item_o = '0;
  assign rstate_o = '0;
  assign err_valid_o = '0;
  assign err_o = '0;
  assign events_o = '0;
  assign status_o = '{idle: 1'b1, default: '0};

endmodule
