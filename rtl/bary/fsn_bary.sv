module fsn_bary
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG,
    parameter type dispatch_t = fsn_dispatch_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CFG.lanes-1:0] early_valid_i,
    input fsn_early_quad_t [CFG.lanes-1:0] early_i,
    output logic [CFG.lanes-1:0] early_ready_o,
    input fsn_ctrl_t ctrl_i,
    output logic [CFG.lanes-1:0] disp_valid_o,
    output dispatch_t [CFG.lanes-1:0] disp_o,
    input logic [CFG.lanes-1:0] disp_ready_i,
    output fsn_status_t status_o
);

  assign early_ready_o = '0;
  assign disp_valid_o = '0;
  assign disp_o = '0;
  assign status_o = '{idle: 1'b1, default: '0};

endmodule
