module fsn_zs
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CFG.lanes-1:0] zs_req_valid_i,
    input fsn_zs_req_t [CFG.lanes-1:0] zs_req_i,
    output logic [CFG.lanes-1:0] zs_req_ready_o,
    output logic [CFG.lanes-1:0] zs_rsp_valid_o,
    output fsn_zs_rsp_t [CFG.lanes-1:0] zs_rsp_o,
    input logic [CFG.lanes-1:0] zs_rsp_ready_i,
    input fsn_render_state_t [CFG.state_sets-1:0] rstate_i,
    input fsn_pass_t pass_i,
    input fsn_ctrl_t ctrl_i,
    input logic zbuf_req_valid_i,
    input fsn_zbuf_req_t zbuf_req_i,
    output logic zbuf_req_ready_o,
    output logic zbuf_rsp_valid_o,
    output fsn_zbuf_rsp_t zbuf_rsp_o,
    output fsn_status_t status_o
);

  assign zs_req_ready_o = '0;
  assign zs_rsp_valid_o = '0;
  assign zs_rsp_o = '0;
  assign zbuf_req_ready_o = '0;
  assign zbuf_rsp_valid_o = '0;
  assign zbuf_rsp_o = '0;
  assign status_o = '{idle: 1'b1, default: '0};

endmodule
