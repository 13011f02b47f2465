module fsn_qord
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type return_t = logic,
    parameter type raster_beat_t = logic,
    parameter type early_quad_t = logic,
    parameter type retire_t = logic,
    parameter type zs_req_t = logic,
    parameter type zs_rsp_t = logic,
    parameter type quad_t = logic,
    parameter type tag_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic beat_valid_i,
    input raster_beat_t beat_i,
    output logic beat_ready_o,
    input fsn_render_state_t [STATE_SETS-1:0] rstate_i,
    input fsn_ctrl_t ctrl_i,
    output logic [CFG.lanes-1:0] zs_req_valid_o,
    output zs_req_t [CFG.lanes-1:0] zs_req_o,
    input logic [CFG.lanes-1:0] zs_req_ready_i,
    input logic [CFG.lanes-1:0] zs_rsp_valid_i,
    input zs_rsp_t [CFG.lanes-1:0] zs_rsp_i,
    output logic [CFG.lanes-1:0] zs_rsp_ready_o,
    output logic [CFG.lanes-1:0] early_valid_o,
    output early_quad_t [CFG.lanes-1:0] early_o,
    input logic [CFG.lanes-1:0] early_ready_i,
    input logic [CFG.lanes-1:0] dispatched_valid_i,
    input tag_t [CFG.lanes-1:0] dispatched_tag_i,
    input logic [CFG.lanes-1:0] ret_valid_i,
    input return_t [CFG.lanes-1:0] ret_i,
    output logic [CFG.lanes-1:0] ret_ready_o,
    output logic [CFG.lanes-1:0] retire_valid_o,
    output retire_t [CFG.lanes-1:0] retire_o,
    input logic [CFG.lanes-1:0] retire_ready_i,
    output logic tile_done_valid_o,
    output fsn_tile_done_t tile_done_o,
    input logic tile_done_ready_i,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned BankBits = $clog2(Lanes);
  localparam int unsigned ErrSources = 2 * Lanes + 1;
  localparam int unsigned CountWidth = $clog2(CFG.tags + 1) + 1;

  logic abort;
  logic idle;
  logic beat_in_ready;
  logic beat_valid;
  raster_beat_t beat;
  logic beat_ready;
  logic live_q;
  logic unused_ctrl;
  logic unused_beat_state;
  fsn_render_state_t beat_state;
  logic early_ok;
  logic is_quads;
  logic is_start;
  logic is_end;
  logic [Lanes-1:0] alloc_ready;
  logic [Lanes-1:0] clear_ready;
  logic lanes_ready;
  logic beat_fire;
  logic ended_in_ready;
  logic ended_valid;
  fsn_tile_t ended;
  logic ended_pop;
  logic [1:0][CountWidth-1:0] count_q;
  logic [1:0][CountWidth-1:0] count_add;
  logic [1:0][CountWidth-1:0] count_sub;
  logic [Lanes-1:0][1:0][1:0] done;
  logic [Lanes-1:0] lost;
  logic [Lanes-1:0][1:0] lane_err_valid;
  fsn_err_t [Lanes-1:0][1:0] lane_err;
  logic [Lanes-1:0][1:0] lane_err_ready;
  logic [Lanes-1:0] killed;
  logic [Lanes-1:0] retired;
  logic [Lanes-1:0] lane_idle;
  logic [15:0] tick_count_q;
  logic tick;
  logic tripped_q;
  logic lost_report;
  logic lost_req_q;
  logic [ErrSources-1:0] err_req;
  logic [ErrSources-1:0] err_gnt;
  fsn_err_t [ErrSources-1:0] err_in;
  logic tile_done_load;
  logic tile_done_valid_q;

  assign abort = ctrl_i.abort;

  // the beat is registered on entry, so the rasterizer sees a ready from a flop
  fsn_skid #(
      .data_t(raster_beat_t)
  ) u_beat (
      .clk_i,
      .rst_ni,
      .in_valid_i (beat_valid_i && live_q),
      .in_ready_o (beat_in_ready),
      .in_data_i  (beat_i),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_ready),
      .out_data_o (beat)
  );

  assign beat_ready_o = live_q && beat_in_ready;
  assign unused_ctrl = ^ctrl_i;
  assign unused_beat_state = ^beat_state;

  // beat decode
  assign beat_state = rstate_i[beat.slot];
  assign early_ok = beat_state.depth.early_enable && !beat_state.flags.shader_depth &&
      !beat_state.flags.may_discard;
  assign is_quads = (beat.kind == RITEM_TRIANGLE);
  assign is_start = (beat.kind == RITEM_TILE_START);
  assign is_end = (beat.kind == RITEM_TILE_END);

  always_comb begin
    lanes_ready = 1'b1;
    for (int l = 0; l < Lanes; l++) begin
      if (is_quads && beat.lane_valid[l] && !alloc_ready[l]) begin
        lanes_ready = 1'b0;
      end
      if (is_start && !clear_ready[l]) begin
        lanes_ready = 1'b0;
      end
    end
    if (is_end && !ended_in_ready) begin
      lanes_ready = 1'b0;
    end
  end

  // an aborting pass drops its beats
  assign beat_ready = abort || lanes_ready;
  assign beat_fire  = beat_valid && lanes_ready && !abort;

  // no transfer is taken in reset or in the first cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // lanes, one per tile buffer bank
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    fsn_qord_lane #(
        .CFG(CFG),
        .return_t(return_t),
        .quad_t(quad_t),
        .raster_beat_t(raster_beat_t),
        .early_quad_t(early_quad_t),
        .retire_t(retire_t),
        .zs_req_t(zs_req_t),
        .zs_rsp_t(zs_rsp_t),
        .tag_t(tag_t),
        .LANE(l)
    ) u_lane (
        .clk_i,
        .rst_ni,
        .abort_i(abort),
        .tick_i(tick),
        .alloc_valid_i(beat_fire && is_quads && beat.lane_valid[l]),
        .alloc_quad_i(beat.quad[l]),
        .alloc_beat_i(beat),
        .alloc_early_ok_i(early_ok),
        .alloc_flags_i(beat_state.flags),
        .alloc_ready_o(alloc_ready[l]),
        .clear_valid_i(beat_fire && is_start),
        .clear_ready_o(clear_ready[l]),
        .zs_req_valid_o(zs_req_valid_o[l]),
        .zs_req_o(zs_req_o[l]),
        .zs_req_ready_i(zs_req_ready_i[l]),
        .zs_rsp_valid_i(zs_rsp_valid_i[l]),
        .zs_rsp_i(zs_rsp_i[l]),
        .zs_rsp_ready_o(zs_rsp_ready_o[l]),
        .early_valid_o(early_valid_o[l]),
        .early_o(early_o[l]),
        .early_ready_i(early_ready_i[l]),
        .dispatched_valid_i(dispatched_valid_i[l]),
        .dispatched_tag_i(dispatched_tag_i[l]),
        .ret_valid_i(ret_valid_i[l]),
        .ret_i(ret_i[l]),
        .ret_ready_o(ret_ready_o[l]),
        .retire_valid_o(retire_valid_o[l]),
        .retire_o(retire_o[l]),
        .retire_ready_i(retire_ready_i[l]),
        .done_o(done[l]),
        .lost_o(lost[l]),
        .err_valid_o(lane_err_valid[l]),
        .err_o(lane_err[l]),
        .err_ready_i(lane_err_ready[l]),
        .killed_o(killed[l]),
        .retired_o(retired[l]),
        .idle_o(lane_idle[l])
    );
  end

  // quads in flight per tile buffer
  always_comb begin
    count_add = '0;
    count_sub = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (beat_fire && is_quads && beat.lane_valid[l]) begin
        count_add[beat.tile.buffer] = count_add[beat.tile.buffer] + 1'b1;
      end
      for (int b = 0; b < 2; b++) begin
        count_sub[b] = count_sub[b] + CountWidth'(done[l][b]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (abort) begin
      count_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        count_q[b] <= count_q[b] + count_add[b] - count_sub[b];
      end
    end
  end

  // tiles complete in the order of their end markers
  fsn_fifo #(
      .data_t(fsn_tile_t),
      .DEPTH (2)
  ) u_ended (
      .clk_i,
      .rst_ni,
      .in_valid_i(beat_fire && is_end),
      .in_ready_o(ended_in_ready),
      .in_data_i(beat.tile),
      .out_valid_o(ended_valid),
      .out_ready_i(ended_pop),
      .out_data_o(ended),
      .count_o(),
      .full_o(),
      .empty_o()
  );

  assign tile_done_load = !tile_done_valid_q || tile_done_ready_i;
  assign ended_pop = ended_valid && (abort || (tile_done_load && (count_q[ended.buffer] == '0)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_done_valid_q <= 1'b0;
    end else if (tile_done_load) begin
      tile_done_valid_q <= ended_pop && !abort;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_done_load && ended_pop) begin
      tile_done_o.tile <= ended;
    end
  end

  assign tile_done_valid_o = tile_done_valid_q;

  // age watchdog, ticks of a quarter of the age limit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
    end else if (tick || (ctrl_i.age_limit == '0)) begin
      tick_count_q <= '0;
    end else begin
      tick_count_q <= tick_count_q + 1'b1;
    end
  end

  assign tick = (ctrl_i.age_limit != '0) && (tick_count_q >= {2'b00, ctrl_i.age_limit[15:2]});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tripped_q <= 1'b0;
    end else if (lost_report) begin
      tripped_q <= 1'b1;
    end else if (!abort && !(|lost)) begin
      tripped_q <= 1'b0;
    end
  end

  // one report per lost quad, the pass abort reclaims the rest
  assign lost_report = (|lost) && !tripped_q && !abort && !lost_req_q;

  // error log
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_req_q <= 1'b0;
    end else if (lost_report) begin
      lost_req_q <= 1'b1;
    end else if (err_gnt[ErrSources-1]) begin
      lost_req_q <= 1'b0;
    end
  end

  assign err_req[ErrSources-1] = lost_req_q;
  assign err_in[ErrSources-1]  = '{code: ERR_QUAD_LOST, abort: 1'b1, info: '0};

  for (genvar l = 0; l < Lanes; l++) begin : g_err
    assign err_req[2*l] = lane_err_valid[l][0];
    assign err_req[2*l+1] = lane_err_valid[l][1];
    assign err_in[2*l] = lane_err[l][0];
    assign err_in[2*l+1] = lane_err[l][1];
    assign lane_err_ready[l] = err_gnt[2*l+:2];
  end

  fsn_rr_arb #(
      .N(ErrSources)
  ) u_err_arb (
      .clk_i,
      .rst_ni,
      .req_i  (err_req),
      .ready_i(1'b1),
      .hold_i (1'b0),
      .gnt_o  (err_gnt)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
    end else begin
      err_valid_o <= (err_gnt != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    err_o <= '0;
    for (int i = 0; i < ErrSources; i++) begin
      if (err_gnt[i]) begin
        err_o <= err_in[i];
      end
    end
  end

  // events and status
  // The counts are registered here, because an early kill follows the ready of the dispatch lanes
  // in the same cycle. The barycentric unit counts the dispatches at its port.
  fsn_events_t events;

  always_comb begin
    events = '0;
    for (int l = 0; l < Lanes; l++) begin
      events.quads_early_killed = events.quads_early_killed + 3'(killed[l]);
      events.quads_retired = events.quads_retired + 3'(retired[l]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o <= events;
    end
  end

  assign idle = (&lane_idle) && !beat_valid && !ended_valid && !tile_done_valid_q &&
      (count_q == '0) && (err_req == '0) && !err_valid_o;
  assign status_o = '{idle: idle, default: '0};

  // A late quad waiting for dispatch already holds its tag. A lane must keep one tag beyond
  // all of them, or the early quad at the head of its hold queue could never get one.
  if (fsn_qord_pkg::PEND_DEPTH + fsn_qord_pkg::HOLD_DEPTH >= CFG.tags / CFG.lanes) begin : g_tags_check
    $fatal(1, "fsn_qord: the pending and hold queues must hold fewer quads than a lane's tags");
  end

  // assertions
  for (genvar l = 0; l < Lanes; l++) begin : g_check
    if (BankBits > 0) begin : g_bank
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       beat_valid && is_quads && beat.lane_valid[l] |->
                       {beat.quad[l].quad_y[0], beat.quad[l].quad_x[0]} == BankBits'(l));
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(
      beat_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tile_done_valid_o && !tile_done_ready_i |=> tile_done_valid_o && $stable(
      tile_done_o
  ));
  for (genvar b = 0; b < 2; b++) begin : g_count
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !abort |-> count_q[b] + count_add[b] >= count_sub[b]);
  end

endmodule
