module fsn_top
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type cmd_t = fsn_cmd_t,
    parameter type vertex_t = fsn_vertex_t,
    parameter type apb_req_t = fsn_apb_req_t,
    parameter type apb_rsp_t = fsn_apb_rsp_t,
    parameter type axi_req_t = fsn_axi_req_t,
    parameter type axi_rsp_t = fsn_axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_valid_i,
    input cmd_t cmd_i,
    output logic cmd_ready_o,
    input logic vertex_valid_i,
    input vertex_t vertex_i,
    output logic vertex_ready_o,
    output logic [CFG.lanes-1:0] disp_valid_o,
    output fsn_types#(CFG)::dispatch_t [CFG.lanes-1:0] disp_o,
    input logic [CFG.lanes-1:0] disp_ready_i,
    input logic [CFG.lanes-1:0] ret_valid_i,
    input fsn_types#(CFG)::return_t [CFG.lanes-1:0] ret_i,
    output logic [CFG.lanes-1:0] ret_ready_o,
    input apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output axi_req_t axi_req_o,
    input axi_rsp_t axi_rsp_i,
    output logic irq_o,
    output logic abort_o
);

  typedef enum int unsigned {
    SRC_PA = 0,
    SRC_CLIP,
    SRC_BIN,
    SRC_PBM,
    SRC_TSCHED,
    SRC_QORD,
    SRC_WOUT,
    SRC_AXI
  } error_source_e;

  typedef fsn_types#(CFG)::tag_t tag_t;
  typedef fsn_types#(CFG)::dispatch_t dispatch_t;
  typedef fsn_types#(CFG)::return_t return_t;
  typedef fsn_types#(CFG)::quad_t quad_t;
  typedef fsn_types#(CFG)::raster_beat_t raster_beat_t;
  typedef fsn_types#(CFG)::early_quad_t early_quad_t;
  typedef fsn_types#(CFG)::retire_t retire_t;
  typedef fsn_types#(CFG)::setup_t setup_t;
  typedef fsn_types#(CFG)::zs_req_t zs_req_t;
  typedef fsn_types#(CFG)::zs_rsp_t zs_rsp_t;
  typedef fsn_types#(CFG)::hiz_tighten_t hiz_tighten_t;

  logic rst_n;
  logic render_drained;

  logic draw_valid;
  fsn_draw_t draw;
  logic draw_ready;
  fsn_state_t [STATE_SETS-1:0] state;
  logic slot_release_valid;
  slot_t slot_release;
  logic slot_fill_valid;
  slot_t slot_fill;
  fsn_ctrl_t ctrl;
  logic [15:0] vertex_limit;
  fsn_pass_t pass;
  fsn_status_t [UNITS-1:0] status;
  logic [ERR_SOURCES-1:0] err_valid;
  fsn_err_t [ERR_SOURCES-1:0] err;
  fsn_events_t events;
  fsn_mem_stats_t mem_stats;
  logic prim_valid;
  fsn_prim_t prim;
  logic prim_ready;
  fsn_events_t events_pa;
  logic triangle_valid;
  fsn_tri_t triangle;
  logic triangle_ready;
  fsn_events_t events_clip;
  logic pbm_req_valid;
  fsn_bin_req_t pbm_req;
  logic pbm_req_ready;
  logic pbm_rsp_valid;
  fsn_pbm_rsp_t pbm_rsp;
  logic pbm_rsp_ready;
  logic [RD_CLIENTS-1:0] rd_req_valid;
  fsn_mem_req_t [RD_CLIENTS-1:0] rd_req;
  logic [RD_CLIENTS-1:0] rd_req_ready;
  logic [RD_CLIENTS-1:0] rd_data_valid;
  fsn_mem_rdata_t [RD_CLIENTS-1:0] rd_data;
  logic [RD_CLIENTS-1:0] rd_data_ready;
  logic [WR_CLIENTS-1:0] wr_req_valid;
  fsn_mem_req_t [WR_CLIENTS-1:0] wr_req;
  logic [WR_CLIENTS-1:0] wr_req_ready;
  logic [WR_CLIENTS-1:0] wr_data_valid;
  fsn_mem_wdata_t [WR_CLIENTS-1:0] wr_data;
  logic [WR_CLIENTS-1:0] wr_data_ready;
  logic [WR_CLIENTS-1:0] wr_rsp_valid;
  fsn_mem_wrsp_t [WR_CLIENTS-1:0] wr_rsp;
  logic [WR_CLIENTS-1:0] wr_rsp_ready;
  fsn_events_t events_bin;
  fsn_events_t events_pbm;
  logic buffer_free_valid;
  logic buffer_free;
  logic buffer_held_valid;
  logic buffer_held;
  logic item_valid;
  fsn_render_item_t item;
  logic reload_valid;
  fsn_tile_t reload;
  logic reload_ready;
  logic reload_done;
  logic item_ready;
  fsn_render_state_t [STATE_SETS-1:0] rstate;
  fsn_events_t events_tsched;
  logic setup_valid;
  setup_t setup;
  logic setup_ready;
  logic beat_valid;
  raster_beat_t beat;
  logic beat_ready;
  fsn_events_t events_rast;
  logic [CFG.lanes-1:0] zs_req_valid;
  zs_req_t [CFG.lanes-1:0] zs_req;
  logic [CFG.lanes-1:0] zs_req_ready;
  logic [CFG.lanes-1:0] zs_rsp_valid;
  zs_rsp_t [CFG.lanes-1:0] zs_rsp;
  logic [CFG.lanes-1:0] zs_rsp_ready;
  logic [CFG.lanes-1:0] tighten_valid;
  hiz_tighten_t [CFG.lanes-1:0] tighten;
  logic [CFG.lanes-1:0] early_valid;
  early_quad_t [CFG.lanes-1:0] early;
  logic [CFG.lanes-1:0] early_ready;
  logic [CFG.lanes-1:0] retire_valid;
  retire_t [CFG.lanes-1:0] retire;
  logic [CFG.lanes-1:0] retire_ready;
  logic tile_done_valid;
  fsn_tile_done_t tile_done;
  logic tile_done_ready;
  fsn_events_t events_qord;
  fsn_events_t events_bary;
  logic [CFG.lanes-1:0] dispatched_valid;
  tag_t [CFG.lanes-1:0] dispatched_tag;
  logic zbuf_req_valid;
  fsn_zbuf_req_t zbuf_req;
  logic zbuf_req_ready;
  logic zbuf_rsp_valid;
  fsn_zbuf_rsp_t zbuf_rsp;
  logic cbuf_req_valid;
  fsn_cbuf_req_t cbuf_req;
  logic cbuf_req_ready;
  logic cbuf_rsp_valid;
  logic clear_buffer;
  logic [1:0] clear_target;
  logic [$clog2(CFG.tile_size)-2:0] clear_row;
  logic [CFG.tile_size/2-1:0] clear_flags;
  fsn_cbuf_rsp_t cbuf_rsp;
  logic tile_ready_valid;
  fsn_tile_done_t tile_ready;
  logic tile_ready_ready;
  fsn_events_t events_cbe;
  fsn_events_t events_wout;

  // reset
  fsn_rst_sync u_rst_sync (
      .clk_i,
      .rst_ni,
      .rst_no(rst_n)
  );

  // cfe
  fsn_cfe #(
      .CFG(CFG),
      .cmd_t(cmd_t),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_cfe (
      .clk_i,
      .rst_ni(rst_n),
      .cmd_valid_i,
      .cmd_i,
      .cmd_ready_o,
      .apb_req_i,
      .apb_rsp_o,
      .irq_o,
      .abort_o,
      .draw_valid_o(draw_valid),
      .draw_o(draw),
      .draw_ready_i(draw_ready),
      .state_o(state),
      .slot_release_valid_i(slot_release_valid),
      .slot_release_i(slot_release),
      .slot_fill_valid_o(slot_fill_valid),
      .slot_fill_o(slot_fill),
      .ctrl_o(ctrl),
      .pass_o(pass),
      .vertex_limit_o(vertex_limit),
      .status_i(status),
      .err_valid_i(err_valid),
      .err_i(err),
      .events_i(events),
      .mem_stats_i(mem_stats)
  );

  // pa
  fsn_pa #(
      .CFG(CFG),
      .vertex_t(vertex_t)
  ) u_pa (
      .clk_i,
      .rst_ni(rst_n),
      .vertex_valid_i,
      .vertex_i,
      .vertex_ready_o,
      .draw_valid_i(draw_valid),
      .draw_i(draw),
      .draw_ready_o(draw_ready),
      .state_i(state),
      .ctrl_i(ctrl),
      .vertex_limit_i(vertex_limit),
      .prim_valid_o(prim_valid),
      .prim_o(prim),
      .prim_ready_i(prim_ready),
      .err_valid_o(err_valid[SRC_PA]),
      .err_o(err[SRC_PA]),
      .events_o(events_pa),
      .status_o(status[UNIT_PA])
  );

  // clip
  fsn_clip #(
      .CFG(CFG)
  ) u_clip (
      .clk_i,
      .rst_ni(rst_n),
      .prim_valid_i(prim_valid),
      .prim_i(prim),
      .prim_ready_o(prim_ready),
      .state_i(state),
      .ctrl_i(ctrl),
      .triangle_valid_o(triangle_valid),
      .triangle_o(triangle),
      .triangle_ready_i(triangle_ready),
      .err_valid_o(err_valid[SRC_CLIP]),
      .err_o(err[SRC_CLIP]),
      .events_o(events_clip),
      .status_o(status[UNIT_CLIP])
  );

  // bin
  fsn_bin #(
      .CFG(CFG)
  ) u_bin (
      .clk_i,
      .rst_ni(rst_n),
      .triangle_valid_i(triangle_valid),
      .triangle_i(triangle),
      .triangle_ready_o(triangle_ready),
      .state_i(state),
      .pass_i(pass),
      .ctrl_i(ctrl),
      .slot_release_valid_o(slot_release_valid),
      .slot_release_o(slot_release),
      .pbm_req_valid_o(pbm_req_valid),
      .pbm_req_o(pbm_req),
      .pbm_req_ready_i(pbm_req_ready),
      .pbm_rsp_valid_i(pbm_rsp_valid),
      .pbm_rsp_i(pbm_rsp),
      .pbm_rsp_ready_o(pbm_rsp_ready),
      .rd_req_valid_o(rd_req_valid[RD_BIN]),
      .rd_req_o(rd_req[RD_BIN]),
      .rd_req_ready_i(rd_req_ready[RD_BIN]),
      .rd_data_valid_i(rd_data_valid[RD_BIN]),
      .rd_data_i(rd_data[RD_BIN]),
      .rd_data_ready_o(rd_data_ready[RD_BIN]),
      .wr_req_valid_o(wr_req_valid[WR_BIN]),
      .wr_req_o(wr_req[WR_BIN]),
      .wr_req_ready_i(wr_req_ready[WR_BIN]),
      .wr_data_valid_o(wr_data_valid[WR_BIN]),
      .wr_data_o(wr_data[WR_BIN]),
      .wr_data_ready_i(wr_data_ready[WR_BIN]),
      .wr_rsp_valid_i(wr_rsp_valid[WR_BIN]),
      .wr_rsp_i(wr_rsp[WR_BIN]),
      .wr_rsp_ready_o(wr_rsp_ready[WR_BIN]),
      .err_valid_o(err_valid[SRC_BIN]),
      .err_o(err[SRC_BIN]),
      .events_o(events_bin),
      .status_o(status[UNIT_BIN])
  );

  // pbm
  fsn_pbm #(
      .CFG(CFG)
  ) u_pbm (
      .clk_i,
      .rst_ni(rst_n),
      .pbm_req_valid_i(pbm_req_valid),
      .pbm_req_i(pbm_req),
      .pbm_req_ready_o(pbm_req_ready),
      .pbm_rsp_valid_o(pbm_rsp_valid),
      .pbm_rsp_o(pbm_rsp),
      .pbm_rsp_ready_i(pbm_rsp_ready),
      .state_i(state),
      .slot_fill_valid_i(slot_fill_valid),
      .slot_fill_i(slot_fill),
      .pass_i(pass),
      .ctrl_i(ctrl),
      .wr_req_valid_o(wr_req_valid[WR_PBM]),
      .wr_req_o(wr_req[WR_PBM]),
      .wr_req_ready_i(wr_req_ready[WR_PBM]),
      .wr_data_valid_o(wr_data_valid[WR_PBM]),
      .wr_data_o(wr_data[WR_PBM]),
      .wr_data_ready_i(wr_data_ready[WR_PBM]),
      .wr_rsp_valid_i(wr_rsp_valid[WR_PBM]),
      .wr_rsp_i(wr_rsp[WR_PBM]),
      .wr_rsp_ready_o(wr_rsp_ready[WR_PBM]),
      .err_valid_o(err_valid[SRC_PBM]),
      .err_o(err[SRC_PBM]),
      .events_o(events_pbm),
      .status_o(status[UNIT_PBM])
  );

  // tsched
  fsn_tsched #(
      .CFG(CFG)
  ) u_tsched (
      .clk_i,
      .rst_ni(rst_n),
      .pass_i(pass),
      .ctrl_i(ctrl),
      .buffer_free_valid_i(buffer_free_valid),
      .buffer_free_i(buffer_free),
      .drained_i(render_drained),
      .rd_req_valid_o(rd_req_valid[RD_TSCHED]),
      .rd_req_o(rd_req[RD_TSCHED]),
      .rd_req_ready_i(rd_req_ready[RD_TSCHED]),
      .rd_data_valid_i(rd_data_valid[RD_TSCHED]),
      .rd_data_i(rd_data[RD_TSCHED]),
      .rd_data_ready_o(rd_data_ready[RD_TSCHED]),
      .item_valid_o(item_valid),
      .item_o(item),
      .item_ready_i(item_ready),
      .reload_valid_o(reload_valid),
      .reload_o(reload),
      .reload_ready_i(reload_ready),
      .reload_done_i(reload_done),
      .rstate_o(rstate),
      .err_valid_o(err_valid[SRC_TSCHED]),
      .err_o(err[SRC_TSCHED]),
      .events_o(events_tsched),
      .status_o(status[UNIT_TSCHED])
  );


  // setup
  fsn_setup #(
      .CFG(CFG),
      .setup_t(setup_t)
  ) u_setup (
      .clk_i,
      .rst_ni(rst_n),
      .item_valid_i(item_valid),
      .item_i(item),
      .item_ready_o(item_ready),
      .rstate_i(rstate),
      .ctrl_i(ctrl),
      .setup_valid_o(setup_valid),
      .setup_o(setup),
      .setup_ready_i(setup_ready),
      .status_o(status[UNIT_SETUP])
  );

  // rast
  fsn_rast #(
      .CFG(CFG),
      .quad_t(quad_t),
      .raster_beat_t(raster_beat_t),
      .setup_t(setup_t),
      .hiz_tighten_t(hiz_tighten_t)
  ) u_rast (
      .clk_i,
      .rst_ni(rst_n),
      .setup_valid_i(setup_valid),
      .setup_i(setup),
      .setup_ready_o(setup_ready),
      .rstate_i(rstate),
      .pass_i(pass),
      .ctrl_i(ctrl),
      .beat_valid_o(beat_valid),
      .beat_o(beat),
      .beat_ready_i(beat_ready),
      .tighten_valid_i(tighten_valid),
      .tighten_i(tighten),
      .events_o(events_rast),
      .status_o(status[UNIT_RAST])
  );

  // qord
  fsn_qord #(
      .CFG(CFG),
      .return_t(return_t),
      .raster_beat_t(raster_beat_t),
      .early_quad_t(early_quad_t),
      .retire_t(retire_t),
      .zs_req_t(zs_req_t),
      .zs_rsp_t(zs_rsp_t),
      .quad_t(quad_t),
      .tag_t(tag_t)
  ) u_qord (
      .clk_i,
      .rst_ni(rst_n),
      .beat_valid_i(beat_valid),
      .beat_i(beat),
      .beat_ready_o(beat_ready),
      .rstate_i(rstate),
      .ctrl_i(ctrl),
      .zs_req_valid_o(zs_req_valid),
      .zs_req_o(zs_req),
      .zs_req_ready_i(zs_req_ready),
      .zs_rsp_valid_i(zs_rsp_valid),
      .zs_rsp_i(zs_rsp),
      .zs_rsp_ready_o(zs_rsp_ready),
      .early_valid_o(early_valid),
      .early_o(early),
      .early_ready_i(early_ready),
      .dispatched_valid_i(dispatched_valid),
      .dispatched_tag_i(dispatched_tag),
      .ret_valid_i,
      .ret_i,
      .ret_ready_o,
      .retire_valid_o(retire_valid),
      .retire_o(retire),
      .retire_ready_i(retire_ready),
      .tile_done_valid_o(tile_done_valid),
      .tile_done_o(tile_done),
      .tile_done_ready_i(tile_done_ready),
      .err_valid_o(err_valid[SRC_QORD]),
      .err_o(err[SRC_QORD]),
      .events_o(events_qord),
      .status_o(status[UNIT_QORD])
  );

  // zs
  fsn_zs #(
      .CFG(CFG),
      .zs_req_t(zs_req_t),
      .zs_rsp_t(zs_rsp_t),
      .tag_t(tag_t),
      .hiz_tighten_t(hiz_tighten_t)
  ) u_zs (
      .clk_i,
      .rst_ni(rst_n),
      .zs_req_valid_i(zs_req_valid),
      .zs_req_i(zs_req),
      .zs_req_ready_o(zs_req_ready),
      .zs_rsp_valid_o(zs_rsp_valid),
      .zs_rsp_o(zs_rsp),
      .zs_rsp_ready_i(zs_rsp_ready),
      .rstate_i(rstate),
      .pass_i(pass),
      .ctrl_i(ctrl),
      .zbuf_req_valid_i(zbuf_req_valid),
      .zbuf_req_i(zbuf_req),
      .zbuf_req_ready_o(zbuf_req_ready),
      .zbuf_rsp_valid_o(zbuf_rsp_valid),
      .zbuf_rsp_o(zbuf_rsp),
      .tighten_valid_o(tighten_valid),
      .tighten_o(tighten),
      .status_o(status[UNIT_ZS])
  );

  // bary
  fsn_bary #(
      .CFG(CFG),
      .dispatch_t(dispatch_t),
      .early_quad_t(early_quad_t),
      .tag_t(tag_t)
  ) u_bary (
      .clk_i,
      .rst_ni(rst_n),
      .ctrl_i(ctrl),
      .early_valid_i(early_valid),
      .early_i(early),
      .early_ready_o(early_ready),
      .disp_valid_o,
      .disp_o,
      .disp_ready_i,
      .dispatched_valid_o(dispatched_valid),
      .dispatched_tag_o(dispatched_tag),
      .events_o(events_bary),
      .status_o(status[UNIT_BARY])
  );

  // cbe
  fsn_cbe #(
      .CFG(CFG),
      .retire_t(retire_t)
  ) u_cbe (
      .clk_i,
      .rst_ni(rst_n),
      .retire_valid_i(retire_valid),
      .retire_i(retire),
      .retire_ready_o(retire_ready),
      .tile_done_valid_i(tile_done_valid),
      .tile_done_i(tile_done),
      .tile_done_ready_o(tile_done_ready),
      .rstate_i(rstate),
      .pass_i(pass),
      .abort_i(ctrl.abort),
      .buffer_free_valid_i(buffer_free_valid),
      .buffer_free_i(buffer_free),
      .buffer_held_valid_i(buffer_held_valid),
      .buffer_held_i(buffer_held),
      .cbuf_req_valid_i(cbuf_req_valid),
      .cbuf_req_i(cbuf_req),
      .cbuf_req_ready_o(cbuf_req_ready),
      .cbuf_rsp_valid_o(cbuf_rsp_valid),
      .cbuf_rsp_o(cbuf_rsp),
      .clear_buffer_i(clear_buffer),
      .clear_target_i(clear_target),
      .clear_row_i(clear_row),
      .clear_flags_o(clear_flags),
      .tile_ready_valid_o(tile_ready_valid),
      .tile_ready_o(tile_ready),
      .tile_ready_ready_i(tile_ready_ready),
      .events_o(events_cbe),
      .status_o(status[UNIT_CBE])
  );

  // wout
  fsn_wout #(
      .CFG(CFG)
  ) u_wout (
      .clk_i,
      .rst_ni(rst_n),
      .tile_ready_valid_i(tile_ready_valid),
      .tile_ready_i(tile_ready),
      .tile_ready_ready_o(tile_ready_ready),
      .pass_i(pass),
      .abort_i(ctrl.abort),
      .reload_valid_i(reload_valid),
      .reload_i(reload),
      .reload_ready_o(reload_ready),
      .reload_done_o(reload_done),
      .cbuf_req_valid_o(cbuf_req_valid),
      .cbuf_req_o(cbuf_req),
      .cbuf_req_ready_i(cbuf_req_ready),
      .cbuf_rsp_valid_i(cbuf_rsp_valid),
      .cbuf_rsp_i(cbuf_rsp),
      .clear_buffer_o(clear_buffer),
      .clear_target_o(clear_target),
      .clear_row_o(clear_row),
      .clear_flags_i(clear_flags),
      .zbuf_req_valid_o(zbuf_req_valid),
      .zbuf_req_o(zbuf_req),
      .zbuf_req_ready_i(zbuf_req_ready),
      .zbuf_rsp_valid_i(zbuf_rsp_valid),
      .zbuf_rsp_i(zbuf_rsp),
      .buffer_free_valid_o(buffer_free_valid),
      .buffer_free_o(buffer_free),
      .buffer_held_valid_o(buffer_held_valid),
      .buffer_held_o(buffer_held),
      .rd_req_valid_o(rd_req_valid[RD_WOUT]),
      .rd_req_o(rd_req[RD_WOUT]),
      .rd_req_ready_i(rd_req_ready[RD_WOUT]),
      .rd_data_valid_i(rd_data_valid[RD_WOUT]),
      .rd_data_i(rd_data[RD_WOUT]),
      .rd_data_ready_o(rd_data_ready[RD_WOUT]),
      .wr_req_valid_o(wr_req_valid[WR_WOUT]),
      .wr_req_o(wr_req[WR_WOUT]),
      .wr_req_ready_i(wr_req_ready[WR_WOUT]),
      .wr_data_valid_o(wr_data_valid[WR_WOUT]),
      .wr_data_o(wr_data[WR_WOUT]),
      .wr_data_ready_i(wr_data_ready[WR_WOUT]),
      .wr_rsp_valid_i(wr_rsp_valid[WR_WOUT]),
      .wr_rsp_i(wr_rsp[WR_WOUT]),
      .wr_rsp_ready_o(wr_rsp_ready[WR_WOUT]),
      .err_valid_o(err_valid[SRC_WOUT]),
      .err_o(err[SRC_WOUT]),
      .events_o(events_wout),
      .status_o(status[UNIT_WOUT])
  );

  // axi
  fsn_axi #(
      .CFG(CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_axi (
      .clk_i,
      .rst_ni(rst_n),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_i(rd_req),
      .rd_req_ready_o(rd_req_ready),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_o(rd_data),
      .rd_data_ready_i(rd_data_ready),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_i(wr_req),
      .wr_req_ready_o(wr_req_ready),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_i(wr_data),
      .wr_data_ready_o(wr_data_ready),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_o(wr_rsp),
      .wr_rsp_ready_i(wr_rsp_ready),
      .axi_req_o,
      .axi_rsp_i,
      .mem_stats_o(mem_stats),
      .err_valid_o(err_valid[SRC_AXI]),
      .err_o(err[SRC_AXI]),
      .status_o(status[UNIT_AXI])
  );

  // render side empty, for the state cache
  assign render_drained = status[UNIT_SETUP].idle && status[UNIT_RAST].idle && status[UNIT_QORD].idle
      && status[UNIT_ZS].idle && status[UNIT_BARY].idle && status[UNIT_CBE].idle;

  // event merge, each field has one producer except the two cull counts
  // The merged events are registered before the counters, because most of them follow a
  // handshake of their unit in the same cycle.
  fsn_events_t events_merged;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= events_merged;
    end
  end

  assign events_merged = fsn_events_add(
      fsn_events_add(
          fsn_events_add(
              fsn_events_add(
                  fsn_events_add(
                      fsn_events_add(
                          fsn_events_add(
                              fsn_events_add(events_pa, events_clip), events_bin
                          ),
                          events_pbm
                      ),
                      events_tsched
                  ),
                  events_rast
              ),
              fsn_events_add(
                  events_qord, events_bary)
          ),
          events_cbe
      ),
      events_wout
  );

endmodule
