module fsn_pa
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG,
    parameter type vertex_t = fsn_vertex_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic vertex_valid_i,
    input vertex_t vertex_i,
    output logic vertex_ready_o,
    input logic draw_valid_i,
    input fsn_draw_t draw_i,
    output logic draw_ready_o,
    input fsn_state_t [CFG.state_sets-1:0] state_i,
    input fsn_ctrl_t ctrl_i,
    output logic prim_valid_o,
    output fsn_prim_t prim_o,
    input logic prim_ready_i,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  assign vertex_ready_o = '0;
  assign draw_ready_o = '0;
  assign prim_valid_o = '0;
  assign prim_o = '0;
  assign err_valid_o = '0;
  assign err_o = '0;
  assign events_o = '0;
  assign status_o = '{idle: 1'b1, default: '0};

endmodule
