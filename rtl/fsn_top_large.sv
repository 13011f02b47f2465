module fsn_top_large
  import fsn_pkg::*;
#(
    localparam fsn_cfg_t CFG = FSN_CFG_LARGE
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_valid_i,
    input fsn_cmd_t cmd_i,
    output logic cmd_ready_o,
    input logic vertex_valid_i,
    input fsn_vertex_t vertex_i,
    output logic vertex_ready_o,
    output logic [CFG.lanes-1:0] disp_valid_o,
    output fsn_types#(CFG)::dispatch_t [CFG.lanes-1:0] disp_o,
    input logic [CFG.lanes-1:0] disp_ready_i,
    input logic [CFG.lanes-1:0] ret_valid_i,
    input fsn_types#(CFG)::return_t [CFG.lanes-1:0] ret_i,
    output logic [CFG.lanes-1:0] ret_ready_o,
    input fsn_apb_req_t apb_req_i,
    output fsn_apb_rsp_t apb_rsp_o,
    output fsn_axi_req_t axi_req_o,
    input fsn_axi_rsp_t axi_rsp_i,
    output logic irq_o,
    output logic abort_o
);

  fsn_top #(
      .CFG(CFG)
  ) u_top (
      .clk_i,
      .rst_ni,
      .cmd_valid_i,
      .cmd_i,
      .cmd_ready_o,
      .vertex_valid_i,
      .vertex_i,
      .vertex_ready_o,
      .disp_valid_o,
      .disp_o,
      .disp_ready_i,
      .ret_valid_i,
      .ret_i,
      .ret_ready_o,
      .apb_req_i,
      .apb_rsp_o,
      .axi_req_o,
      .axi_rsp_i,
      .irq_o,
      .abort_o
  );

endmodule
