module fsn_builds
  import fsn_pkg::*;
#(
    // tag, two quad positions, coverage, handles, facing, draw and barycentrics
    localparam int unsigned LargeDispatchBits = 10 + 24 + 16 + 96 + 1 + 16 + 256,
    localparam int unsigned SmallDispatchBits = 8 + 24 + 16 + 96 + 1 + 16 + 256,
    localparam int unsigned ReducedDispatchBits = 6 + 24 + 16 + 96 + 1 + 16 + 256,
    // tag, 16 half-precision channels a target, keep mask, depths and their flag
    localparam int unsigned LargeReturnBits = 10 + 4 * 256 + 16 + 128 + 1,
    localparam int unsigned SmallReturnBits = 8 + 2 * 256 + 16 + 128 + 1,
    localparam int unsigned ReducedReturnBits = 6 + 256 + 16 + 128 + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [2:0] cmd_valid_i,
    input fsn_cmd_t [2:0] cmd_i,
    output logic [2:0] cmd_ready_o,
    input logic [2:0] vertex_valid_i,
    input fsn_vertex_t [2:0] vertex_i,
    output logic [2:0] vertex_ready_o,
    output logic [3:0] large_disp_valid_o,
    output logic [3:0][LargeDispatchBits-1:0] large_disp_o,
    input logic [3:0] large_disp_ready_i,
    input logic [3:0] large_ret_valid_i,
    input logic [3:0][LargeReturnBits-1:0] large_ret_i,
    output logic [3:0] large_ret_ready_o,
    output logic small_disp_valid_o,
    output logic [SmallDispatchBits-1:0] small_disp_o,
    input logic small_disp_ready_i,
    input logic small_ret_valid_i,
    input logic [SmallReturnBits-1:0] small_ret_i,
    output logic small_ret_ready_o,
    output logic reduced_disp_valid_o,
    output logic [ReducedDispatchBits-1:0] reduced_disp_o,
    input logic reduced_disp_ready_i,
    input logic reduced_ret_valid_i,
    input logic [ReducedReturnBits-1:0] reduced_ret_i,
    output logic reduced_ret_ready_o,
    input fsn_apb_req_t [2:0] apb_req_i,
    output fsn_apb_rsp_t [2:0] apb_rsp_o,
    output fsn_axi_req_t [2:0] axi_req_o,
    input fsn_axi_rsp_t [2:0] axi_rsp_i,
    output logic [2:0] irq_o,
    output logic [2:0] abort_o
);

  fsn_top #(
      .CFG(FSN_CFG_LARGE)
  ) u_large (
      .clk_i,
      .rst_ni,
      .cmd_valid_i(cmd_valid_i[0]),
      .cmd_i(cmd_i[0]),
      .cmd_ready_o(cmd_ready_o[0]),
      .vertex_valid_i(vertex_valid_i[0]),
      .vertex_i(vertex_i[0]),
      .vertex_ready_o(vertex_ready_o[0]),
      .disp_valid_o(large_disp_valid_o),
      .disp_o(large_disp_o),
      .disp_ready_i(large_disp_ready_i),
      .ret_valid_i(large_ret_valid_i),
      .ret_i(large_ret_i),
      .ret_ready_o(large_ret_ready_o),
      .apb_req_i(apb_req_i[0]),
      .apb_rsp_o(apb_rsp_o[0]),
      .axi_req_o(axi_req_o[0]),
      .axi_rsp_i(axi_rsp_i[0]),
      .irq_o(irq_o[0]),
      .abort_o(abort_o[0])
  );

  fsn_top #(
      .CFG(FSN_CFG_SMALL)
  ) u_small (
      .clk_i,
      .rst_ni,
      .cmd_valid_i(cmd_valid_i[1]),
      .cmd_i(cmd_i[1]),
      .cmd_ready_o(cmd_ready_o[1]),
      .vertex_valid_i(vertex_valid_i[1]),
      .vertex_i(vertex_i[1]),
      .vertex_ready_o(vertex_ready_o[1]),
      .disp_valid_o(small_disp_valid_o),
      .disp_o(small_disp_o),
      .disp_ready_i(small_disp_ready_i),
      .ret_valid_i(small_ret_valid_i),
      .ret_i(small_ret_i),
      .ret_ready_o(small_ret_ready_o),
      .apb_req_i(apb_req_i[1]),
      .apb_rsp_o(apb_rsp_o[1]),
      .axi_req_o(axi_req_o[1]),
      .axi_rsp_i(axi_rsp_i[1]),
      .irq_o(irq_o[1]),
      .abort_o(abort_o[1])
  );

  // reduced configuration of the unit layouts
  fsn_top #(
      .CFG(FSN_CFG_REDUCED)
  ) u_reduced (
      .clk_i,
      .rst_ni,
      .cmd_valid_i(cmd_valid_i[2]),
      .cmd_i(cmd_i[2]),
      .cmd_ready_o(cmd_ready_o[2]),
      .vertex_valid_i(vertex_valid_i[2]),
      .vertex_i(vertex_i[2]),
      .vertex_ready_o(vertex_ready_o[2]),
      .disp_valid_o(reduced_disp_valid_o),
      .disp_o(reduced_disp_o),
      .disp_ready_i(reduced_disp_ready_i),
      .ret_valid_i(reduced_ret_valid_i),
      .ret_i(reduced_ret_i),
      .ret_ready_o(reduced_ret_ready_o),
      .apb_req_i(apb_req_i[2]),
      .apb_rsp_o(apb_rsp_o[2]),
      .axi_req_o(axi_req_o[2]),
      .axi_rsp_i(axi_rsp_i[2]),
      .irq_o(irq_o[2]),
      .abort_o(abort_o[2])
  );

endmodule
