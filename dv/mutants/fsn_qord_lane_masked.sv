module fsn_qord_lane_masked
  import fsn_pkg::*;
#(
    localparam fsn_cfg_t CFG = fsn_formal_pkg::FORMAL_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic tick_i,
    input logic alloc_valid_i,
    input fsn_types#(CFG)::quad_t alloc_quad_i,
    input fsn_types#(CFG)::raster_beat_t alloc_beat_i,
    input logic alloc_early_ok_i,
    input fsn_draw_flags_t alloc_flags_i,
    output logic alloc_ready_o,
    input logic clear_valid_i,
    output logic clear_ready_o,
    output logic zs_req_valid_o,
    output fsn_types#(CFG)::zs_req_t zs_req_o,
    input logic zs_req_ready_i,
    input logic zs_rsp_valid_i,
    input fsn_types#(CFG)::zs_rsp_t zs_rsp_i,
    output logic zs_rsp_ready_o,
    output logic early_valid_o,
    output fsn_types#(CFG)::early_quad_t early_o,
    input logic early_ready_i,
    input logic dispatched_valid_i,
    input fsn_types#(CFG)::tag_t dispatched_tag_i,
    input logic ret_valid_i,
    input fsn_types#(CFG)::return_t ret_i,
    output logic ret_ready_o,
    output logic retire_valid_o,
    output fsn_types#(CFG)::retire_t retire_o,
    input logic retire_ready_i,
    output logic [1:0][1:0] done_o,
    output logic lost_o,
    output logic [1:0] err_valid_o,
    output fsn_err_t [1:0] err_o,
    input logic [1:0] err_ready_i,
    output logic killed_o,
    output logic retired_o,
    output logic idle_o
);

  fsn_types #(CFG)::early_quad_t early;

  // the dispatch payload is compared only while it is valid
  assign early_o = early_valid_o ? early : '0;

  fsn_qord_lane #(
      .CFG(CFG),
      .return_t(fsn_types #(CFG)::return_t),
      .quad_t(fsn_types #(CFG)::quad_t),
      .raster_beat_t(fsn_types #(CFG)::raster_beat_t),
      .early_quad_t(fsn_types #(CFG)::early_quad_t),
      .retire_t(fsn_types #(CFG)::retire_t),
      .zs_req_t(fsn_types #(CFG)::zs_req_t),
      .zs_rsp_t(fsn_types #(CFG)::zs_rsp_t),
      .tag_t(fsn_types #(CFG)::tag_t),
      .LANE(0)
  ) u_lane (
      .clk_i,
      .rst_ni,
      .abort_i,
      .tick_i,
      .alloc_valid_i,
      .alloc_quad_i,
      .alloc_beat_i,
      .alloc_early_ok_i,
      .alloc_flags_i,
      .alloc_ready_o,
      .clear_valid_i,
      .clear_ready_o,
      .zs_req_valid_o,
      .zs_req_o,
      .zs_req_ready_i,
      .zs_rsp_valid_i,
      .zs_rsp_i,
      .zs_rsp_ready_o,
      .early_valid_o,
      .early_o(early),
      .early_ready_i,
      .dispatched_valid_i,
      .dispatched_tag_i,
      .ret_valid_i,
      .ret_i,
      .ret_ready_o,
      .retire_valid_o,
      .retire_o,
      .retire_ready_i,
      .done_o,
      .lost_o,
      .err_valid_o,
      .err_o,
      .err_ready_i,
      .killed_o,
      .retired_o,
      .idle_o
  );

endmodule
