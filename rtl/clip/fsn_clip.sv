module fsn_clip
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic prim_valid_i,
    input fsn_prim_t prim_i,
    output logic prim_ready_o,
    input fsn_state_t [CFG.state_sets-1:0] state_i,
    input fsn_ctrl_t ctrl_i,
    output logic triangle_valid_o,
    output fsn_tri_t triangle_o,
    input logic triangle_ready_i,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  assign prim_ready_o = '0;
  assign triangle_valid_o = '0;
  assign triangle_o = '0;
  assign err_valid_o = '0;
  assign err_o = '0;
  assign events_o = '0;
  assign status_o = '{idle: 1'b1, default: '0};

endmodule
