module fsn_cfe
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG,
    parameter type cmd_t = fsn_cmd_t,
    parameter type apb_req_t = fsn_apb_req_t,
    parameter type apb_rsp_t = fsn_apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_valid_i,
    input cmd_t cmd_i,
    output logic cmd_ready_o,
    input apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic irq_o,
    output logic abort_o,
    output logic draw_valid_o,
    output fsn_draw_t draw_o,
    input logic draw_ready_i,
    output fsn_state_t [CFG.state_sets-1:0] state_o,
    input logic slot_release_valid_i,
    input slot_t slot_release_i,
    output fsn_ctrl_t ctrl_o,
    output fsn_pass_t pass_o,
    input fsn_status_t [UNITS-1:0] status_i,
    input logic [ERR_SOURCES-1:0] err_valid_i,
    input fsn_err_t [ERR_SOURCES-1:0] err_i,
    input fsn_events_t events_i,
    input fsn_mem_stats_t mem_stats_i
);

  assign cmd_ready_o = '0;
  assign apb_rsp_o = '0;
  assign irq_o = '0;
  assign abort_o = '0;
  assign draw_valid_o = '0;
  assign draw_o = '0;
  assign state_o = '0;
  assign ctrl_o = '0;
  assign pass_o = '0;

endmodule
