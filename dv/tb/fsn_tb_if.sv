interface fsn_tb_if (
    input logic clk
);

  import fsn_pkg::*;
  import fsn_tb_cfg_pkg::*;

  logic rst_n;
  longint unsigned cycle;

  logic cmd_valid;
  fsn_cmd_t cmd;
  logic cmd_ready;

  logic vertex_valid;
  fsn_vertex_t vertex;
  logic vertex_ready;

  logic [LANES-1:0] disp_valid;
  fsn_dispatch_t [LANES-1:0] disp;
  logic [LANES-1:0] disp_ready;

  logic [LANES-1:0] ret_valid;
  fsn_return_t [LANES-1:0] ret;
  logic [LANES-1:0] ret_ready;

  fsn_apb_req_t apb_req;
  fsn_apb_rsp_t apb_rsp;

  fsn_axi_req_t axi_req;
  fsn_axi_rsp_t axi_rsp;

  logic irq;
  logic abort;

endinterface
