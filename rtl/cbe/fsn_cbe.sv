module fsn_cbe
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CFG.lanes-1:0] retire_valid_i,
    input fsn_retire_t [CFG.lanes-1:0] retire_i,
    output logic [CFG.lanes-1:0] retire_ready_o,
    input logic tile_done_valid_i,
    input fsn_tile_done_t tile_done_i,
    output logic tile_done_ready_o,
    input fsn_render_state_t [CFG.state_sets-1:0] rstate_i,
    input fsn_pass_t pass_i,
    input fsn_ctrl_t ctrl_i,
    input logic cbuf_req_valid_i,
    input fsn_cbuf_req_t cbuf_req_i,
    output logic cbuf_req_ready_o,
    output logic cbuf_rsp_valid_o,
    output fsn_cbuf_rsp_t cbuf_rsp_o,
    output logic tile_ready_valid_o,
    output fsn_tile_done_t tile_ready_o,
    input logic tile_ready_ready_i,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  assign retire_ready_o = '0;
  assign tile_done_ready_o = '0;
  assign cbuf_req_ready_o = '0;
  assign cbuf_rsp_valid_o = '0;
  assign cbuf_rsp_o = '0;
  assign tile_ready_valid_o = '0;
  assign tile_ready_o = '0;
  assign events_o = '0;
  assign status_o = '{idle: 1'b1, default: '0};

endmodule
