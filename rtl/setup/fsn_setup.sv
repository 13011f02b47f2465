module fsn_setup
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic item_valid_i,
    input fsn_render_item_t item_i,
    output logic item_ready_o,
    input fsn_render_state_t [CFG.state_sets-1:0] rstate_i,
    input fsn_ctrl_t ctrl_i,
    output logic setup_valid_o,
    output fsn_setup_t setup_o,
    input logic setup_ready_i,
    output fsn_status_t status_o
);

  assign item_ready_o = '0;
  assign setup_valid_o = '0;
  assign setup_o = '0;
  assign status_o = '{idle: 1'b1, default: '0};

endmodule
