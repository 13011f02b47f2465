module fsn_qord
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG,
    parameter type return_t = fsn_return_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic beat_valid_i,
    input fsn_raster_beat_t beat_i,
    output logic beat_ready_o,
    input fsn_render_state_t [CFG.state_sets-1:0] rstate_i,
    input fsn_ctrl_t ctrl_i,
    output logic [CFG.lanes-1:0] zs_req_valid_o,
    output fsn_zs_req_t [CFG.lanes-1:0] zs_req_o,
    input logic [CFG.lanes-1:0] zs_req_ready_i,
    input logic [CFG.lanes-1:0] zs_rsp_valid_i,
    input fsn_zs_rsp_t [CFG.lanes-1:0] zs_rsp_i,
    output logic [CFG.lanes-1:0] zs_rsp_ready_o,
    output logic [CFG.lanes-1:0] early_valid_o,
    output fsn_early_quad_t [CFG.lanes-1:0] early_o,
    input logic [CFG.lanes-1:0] early_ready_i,
    input logic [CFG.lanes-1:0] ret_valid_i,
    input return_t [CFG.lanes-1:0] ret_i,
    output logic [CFG.lanes-1:0] ret_ready_o,
    output logic [CFG.lanes-1:0] retire_valid_o,
    output fsn_retire_t [CFG.lanes-1:0] retire_o,
    input logic [CFG.lanes-1:0] retire_ready_i,
    output logic tile_done_valid_o,
    output fsn_tile_done_t tile_done_o,
    input logic tile_done_ready_i,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  assign beat_ready_o = '0;
  assign zs_req_valid_o = '0;
  assign zs_req_o = '0;
  assign zs_rsp_ready_o = '0;
  assign early_valid_o = '0;
  assign early_o = '0;
  assign ret_ready_o = '0;
  assign retire_valid_o = '0;
  assign retire_o = '0;
  assign tile_done_valid_o = '0;
  assign tile_done_o = '0;
  assign err_valid_o = '0;
  assign err_o = '0;
  assign events_o = '0;
  assign status_o = '{idle: 1'b1, default: '0};

endmodule
