module fsn_cbe
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type retire_t = logic,
    localparam int unsigned RTS = CFG.render_targets,
    localparam int unsigned TILE_W = $clog2(CFG.tile_size),
    localparam int unsigned TILE_QUADS = CFG.tile_size * CFG.tile_size / 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CFG.lanes-1:0] retire_valid_i,
    input retire_t [CFG.lanes-1:0] retire_i,
    output logic [CFG.lanes-1:0] retire_ready_o,
    input logic tile_done_valid_i,
    input fsn_tile_done_t tile_done_i,
    output logic tile_done_ready_o,
    input fsn_render_state_t [STATE_SETS-1:0] rstate_i,
    input fsn_pass_t pass_i,
    input logic abort_i,
    input logic buffer_free_valid_i,
    input logic buffer_free_i,
    input logic buffer_held_valid_i,
    input logic buffer_held_i,
    input logic cbuf_req_valid_i,
    input fsn_cbuf_req_t cbuf_req_i,
    output logic cbuf_req_ready_o,
    output logic cbuf_rsp_valid_o,
    output fsn_cbuf_rsp_t cbuf_rsp_o,
    input logic clear_buffer_i,
    input logic [1:0] clear_target_i,
    input logic [TILE_W-2:0] clear_row_i,
    output logic [CFG.tile_size/2-1:0] clear_flags_o,
    output logic tile_ready_valid_o,
    output fsn_tile_done_t tile_ready_o,
    input logic tile_ready_ready_i,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  localparam int unsigned Banks = CFG.lanes;
  localparam int unsigned QuadWidth = TILE_W - 1;
  localparam int unsigned BankSelWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned BankQuads = TILE_QUADS / Banks;
  localparam int unsigned BankQuadWidth = $clog2(BankQuads);
  localparam int unsigned BankAddrWidth = $clog2(RTS * BankQuads * 2);
  localparam int unsigned WordWidth = 512;
  localparam int unsigned CountWidth = $clog2(TILE_QUADS + 2 * CFG.lanes + 1);
  localparam int unsigned TargetWidth = (RTS > 1) ? $clog2(RTS) : 1;

  logic [Banks-1:0] bank_in_valid;
  logic [Banks-1:0] bank_in_ready;
  logic [Banks-1:0] bank_in_buffer;
  logic [Banks-1:0][BankQuadWidth-1:0] bank_in_quad;
  logic [Banks-1:0][1:0] bank_in_phase;
  coverage_t [Banks-1:0] bank_in_mask;
  fsn_blend_target_t [Banks-1:0][RTS-1:0] bank_in_blend;
  f32_t [Banks-1:0][3:0] bank_in_constant;
  logic [Banks-1:0] bank_in_dither;
  f16_t [Banks-1:0][RTS-1:0][3:0][3:0] bank_in_color;
  logic [Banks-1:0][RTS-1:0] bank_in_cleared;
  logic [Banks-1:0] bank_done;
  logic [Banks-1:0] bank_done_buffer;
  logic [Banks-1:0][1:0] bank_write_pending;
  logic [1:0] write_pending;
  logic [Banks-1:0] bank_idle;
  logic [Banks-1:0] bank_read_valid;
  logic [Banks-1:0][WordWidth-1:0] bank_read_data;
  logic [Banks-1:0] bank_adv_busy;
  logic [Banks-1:0] bank_adv_grant;
  logic [Banks-1:0] bank_adv_valid;
  fsn_blend_eq_e [Banks-1:0] bank_adv_equation;
  logic [Banks-1:0][3:0][31:0] bank_adv_source;
  logic [Banks-1:0][3:0][31:0] bank_adv_destination;

  logic adv_owner_valid_q;
  logic [BankSelWidth-1:0] adv_owner_q;
  logic adv_req_valid;
  logic adv_req_ready;
  logic adv_rsp_valid;
  logic [3:0][31:0] adv_rsp_color;
  logic owner_busy;
  logic owner_valid;
  fsn_blend_eq_e owner_equation;
  logic [3:0][31:0] owner_source;
  logic [3:0][31:0] owner_destination;

  logic live_q;
  logic [CFG.lanes-1:0] stage_valid;
  retire_t [CFG.lanes-1:0] stage;
  logic [CFG.lanes-1:0] stage_take;

  logic [CFG.lanes-1:0][BankSelWidth-1:0] lane_bank;
  logic [CFG.lanes-1:0][BankQuadWidth-1:0] lane_quad;
  logic [RTS-1:0] targets;
  fsn_color_format_e [RTS-1:0] formats;
  logic [RTS-1:0][63:0] clear_value;

  logic [1:0][RTS-1:0][TILE_QUADS-1:0] cleared_q;
  logic [1:0][CountWidth-1:0] busy_q;
  logic tile_pending_q;
  fsn_tile_done_t tile_q;
  logic tile_rendered_q;

  logic [BankSelWidth-1:0] read_bank;
  logic [BankQuadWidth-1:0] read_quad;
  logic read_accept;
  logic read_cleared_q;
  logic [31:0] read_clear_q;
  logic [31:0] read_clear;
  logic [BankSelWidth-1:0] read_bank_q;
  logic [WordWidth-1:0] read_bank_data;

  // enabled targets and clear values
  for (genvar t = 0; t < RTS; t++) begin : g_target
    assign targets[t] = pass_i.target_enable[t];
    assign formats[t] = pass_i.target[t].format;
    assign clear_value[t] = pass_i.target[t].clear_value;
  end

  // no transfer is taken in reset or in the first cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Each lane's retirement waits in a skid register of two entries, so that the ready towards
  // quad ordering follows registers of this unit alone, and never the bank's state.
  logic [CFG.lanes-1:0] stage_in_ready;

  assign retire_ready_o = {CFG.lanes{live_q}} & stage_in_ready;

  for (genvar l = 0; l < CFG.lanes; l++) begin : g_stage
    fsn_skid #(
        .data_t(retire_t)
    ) u_stage (
        .clk_i,
        .rst_ni,
        .in_valid_i (retire_valid_i[l] && live_q),
        .in_ready_o (stage_in_ready[l]),
        .in_data_i  (retire_i[l]),
        .out_valid_o(stage_valid[l]),
        .out_ready_i(stage_take[l]),
        .out_data_o (stage[l])
    );
  end

  // Quad ordering retires every quad on the lane of its bank, where a 2x2 group of quads spreads
  // over four banks, so lane b feeds bank b.
  for (genvar l = 0; l < CFG.lanes; l++) begin : g_lane
    if (Banks > 1) begin : g_banked
      assign lane_bank[l] = {retire_i[l].quad_y[0], retire_i[l].quad_x[0]};
      assign lane_quad[l] = {stage[l].quad_y[QuadWidth-1:1], stage[l].quad_x[QuadWidth-1:1]};
    end else begin : g_single
      assign lane_bank[l] = '0;
      assign lane_quad[l] = {stage[l].quad_y, stage[l].quad_x};
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    always_comb begin
      bank_in_valid[b] = stage_valid[b];
      bank_in_buffer[b] = stage[b].buffer;
      bank_in_quad[b] = lane_quad[b];
      bank_in_phase[b] = {stage[b].quad_y[0], stage[b].quad_x[0]};
      bank_in_mask[b] = stage[b].mask;
      bank_in_constant[b] = rstate_i[stage[b].slot].blend.constant;
      bank_in_dither[b] = rstate_i[stage[b].slot].blend.dither;
      bank_in_color[b] = stage[b].color;
      for (int t = 0; t < RTS; t++) begin
        bank_in_blend[b][t] = rstate_i[stage[b].slot].blend.target[t];
        bank_in_cleared[b][t] =
            cleared_q[stage[b].buffer][t][quad_index(stage[b].quad_x, stage[b].quad_y)];
      end
    end

    fsn_cbe_bank #(
        .CFG(CFG)
    ) u_bank (
        .clk_i,
        .rst_ni,
        .in_valid_i(bank_in_valid[b]),
        .in_buffer_i(bank_in_buffer[b]),
        .in_quad_i(bank_in_quad[b]),
        .in_phase_i(bank_in_phase[b]),
        .in_mask_i(bank_in_mask[b]),
        .in_targets_i(targets),
        .in_format_i(formats),
        .in_blend_i(bank_in_blend[b]),
        .in_constant_i(bank_in_constant[b]),
        .in_dither_i(bank_in_dither[b]),
        .in_color_i(bank_in_color[b]),
        .in_cleared_i(bank_in_cleared[b]),
        .in_clear_value_i(clear_value),
        .in_ready_o(bank_in_ready[b]),
        .done_o(bank_done[b]),
        .done_buffer_o(bank_done_buffer[b]),
        .write_pending_o(bank_write_pending[b]),
        .read_valid_i(bank_read_valid[b]),
        .read_write_i(cbuf_req_i.write),
        .read_buffer_i(cbuf_req_i.buffer),
        .read_addr_i(BankAddrWidth'({
          cbuf_req_i.target[TargetWidth-1:0], cbuf_req_i.upper, read_quad
        })),
        .read_wdata_i(cbuf_req_i.data),
        .read_data_o(bank_read_data[b]),
        .adv_busy_o(bank_adv_busy[b]),
        .adv_grant_i(bank_adv_grant[b]),
        .adv_req_valid_o(bank_adv_valid[b]),
        .adv_req_ready_i(adv_req_ready && bank_adv_grant[b]),
        .adv_req_equation_o(bank_adv_equation[b]),
        .adv_req_source_o(bank_adv_source[b]),
        .adv_req_destination_o(bank_adv_destination[b]),
        .adv_rsp_valid_i(adv_rsp_valid && bank_adv_grant[b]),
        .adv_rsp_color_i(adv_rsp_color),
        .idle_o(bank_idle[b])
    );
  end

  assign stage_take = bank_in_valid & bank_in_ready;

  // One bank at a time owns the advanced unit, from its first request of a quad until its last
  // response, so responses need no routing tag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adv_owner_valid_q <= 1'b0;
      adv_owner_q <= '0;
    end else if (!adv_owner_valid_q) begin
      for (int b = Banks - 1; b >= 0; b--) begin
        if (bank_adv_busy[b]) begin
          adv_owner_valid_q <= 1'b1;
          adv_owner_q <= BankSelWidth'(b);
        end
      end
    end else if (!owner_busy) begin
      adv_owner_valid_q <= 1'b0;
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_adv_grant
    assign bank_adv_grant[b] = adv_owner_valid_q && (adv_owner_q == BankSelWidth'(b));
  end

  // The build with one bank selects without an index, because a one-bit bank number could
  // read past the end of its one-entry arrays.
  if (Banks > 1) begin : g_owner_banked
    assign owner_busy = bank_adv_busy[adv_owner_q];
    assign owner_valid = bank_adv_valid[adv_owner_q];
    assign owner_equation = bank_adv_equation[adv_owner_q];
    assign owner_source = bank_adv_source[adv_owner_q];
    assign owner_destination = bank_adv_destination[adv_owner_q];
  end else begin : g_owner_single
    assign owner_busy = bank_adv_busy[0];
    assign owner_valid = bank_adv_valid[0];
    assign owner_equation = bank_adv_equation[0];
    assign owner_source = bank_adv_source[0];
    assign owner_destination = bank_adv_destination[0];
  end

  assign adv_req_valid = adv_owner_valid_q && owner_valid;

  fsn_cbe_advanced #(
      .CFG(CFG)
  ) u_advanced (
      .clk_i,
      .rst_ni,
      .req_valid_i(adv_req_valid),
      .req_ready_o(adv_req_ready),
      .req_equation_i(owner_equation),
      .req_source_i(owner_source),
      .req_destination_i(owner_destination),
      .rsp_valid_o(adv_rsp_valid),
      .rsp_ready_i(1'b1),
      .rsp_color_o(adv_rsp_color)
  );

  // The abort clear is registered, so a buffer that write-out takes in the first cycle of an
  // abort is cleared too. That is safe because write-out drops every tile it takes once the
  // abort has begun.
  logic [1:0] abort_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_clear_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        abort_clear_q[b] <= abort_i && !(buffer_held_valid_i && (buffer_held_i == 1'(b)));
      end
    end
  end

  // clear flags and work in flight per buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q <= '1;
      busy_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        automatic logic [CountWidth-1:0] added = '0;
        automatic logic [CountWidth-1:0] finished = '0;
        for (int l = 0; l < CFG.lanes; l++) begin
          if (retire_valid_i[l] && retire_ready_o[l] && (retire_i[l].buffer == 1'(b)) && (targets != '0))
            added++;
        end
        for (int k = 0; k < Banks; k++) begin
          if (bank_done[k] && (bank_done_buffer[k] == 1'(b))) finished++;
        end
        busy_q[b] <= busy_q[b] + added - finished;
      end

      for (int l = 0; l < CFG.lanes; l++) begin
        if (stage_take[l]) begin
          for (int t = 0; t < RTS; t++) begin
            if (targets[t])
              cleared_q[stage[l].buffer][t][quad_index(stage[l].quad_x, stage[l].quad_y)] <= 1'b0;
          end
        end
      end

      if (buffer_free_valid_i) cleared_q[buffer_free_i] <= '1;

      // a reload write replaces the clear of its word, and of both words of an RGBA16F quad
      if (read_accept && cbuf_req_i.write) begin
        cleared_q[cbuf_req_i.buffer][cbuf_req_i.target[TargetWidth-1:0]][cbuf_req_i.word[2*QuadWidth-1:0]] <= 1'b0;
      end

      // An abort drops tiles that write-out never frees, so the buffers are marked clear until
      // it ends, including words that a cut reload writes. The buffer that write-out holds keeps
      // its flags, because the surface under way is still read from it.
      for (int b = 0; b < 2; b++) begin
        if (abort_clear_q[b]) cleared_q[b] <= '1;
      end
    end
  end

  // clear flags of one quad row, for write-out to skip the reads of untouched quads
  // The flags are registered, so they answer the row asked for in the previous cycle.
  logic [TILE_QUADS-1:0] clear_target_flags;

  assign clear_target_flags = cleared_q[clear_buffer_i][clear_target_i[TargetWidth-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_flags_o <= '0;
    end else begin
      clear_flags_o <= clear_target_flags[clear_row_i*(CFG.tile_size/2)+:CFG.tile_size/2];
    end
  end

  // the request carries two target bits whatever the build
  logic unused_clear_target;
  assign unused_clear_target = ^clear_target_i;

  // a tile goes to write-out once every update of its buffer has landed
  assign tile_done_ready_o   = !tile_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_pending_q <= 1'b0;
      tile_q <= '0;
    end else if (tile_done_valid_i && tile_done_ready_o) begin
      tile_pending_q <= 1'b1;
      tile_q <= tile_done_i;
    end else if (tile_ready_valid_o && tile_ready_ready_i) begin
      tile_pending_q <= 1'b0;
    end
  end

  // The count is taken a cycle after the tile end is accepted, so that no path runs from quad
  // ordering's handshake to the counters.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_rendered_q <= 1'b0;
    end else begin
      tile_rendered_q <= tile_done_valid_i && tile_done_ready_o;
    end
  end

  always_comb begin
    write_pending = '0;
    for (int b = 0; b < Banks; b++) write_pending |= bank_write_pending[b];
  end

  assign tile_ready_valid_o = tile_pending_q && (busy_q[tile_q.tile.buffer] == '0) &&
      !write_pending[tile_q.tile.buffer];
  assign tile_ready_o = tile_q;

  // write-out reads
  assign read_bank = (Banks > 1) ? BankSelWidth'({cbuf_req_i.word[QuadWidth], cbuf_req_i.word[0]}) : '0;
  assign read_quad = (Banks > 1) ? BankQuadWidth'({cbuf_req_i.word[2*QuadWidth-1:QuadWidth+1], cbuf_req_i.word[QuadWidth-1:1]})
                                 : BankQuadWidth'(cbuf_req_i.word);

  assign read_clear = cbuf_req_i.upper ? clear_value[cbuf_req_i.target[TargetWidth-1:0]][63:32]
                                       : clear_value[cbuf_req_i.target[TargetWidth-1:0]][31:0];

  // Write-out reads a buffer only once its tile is handed over and loads one only before its
  // tile starts, so its requests never meet the blend engine on the same buffer. The port is
  // therefore always ready, and keeps its fixed read latency of one cycle. The banks check this.
  assign cbuf_req_ready_o = live_q;
  assign read_accept = cbuf_req_valid_i && cbuf_req_ready_o;

  for (genvar b = 0; b < Banks; b++) begin : g_read
    assign bank_read_valid[b] = read_accept && (read_bank == BankSelWidth'(b));
  end

  if (Banks > 1) begin : g_read_banked
    assign read_bank_data = bank_read_data[read_bank_q];
  end else begin : g_read_single
    logic unused_read_bank;
    assign unused_read_bank = ^read_bank_q;
    assign read_bank_data   = bank_read_data[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbuf_rsp_valid_o <= 1'b0;
      read_cleared_q <= 1'b0;
      read_clear_q <= '0;
      read_bank_q <= '0;
    end else begin
      cbuf_rsp_valid_o <= read_accept && !cbuf_req_i.write;
      if (read_accept && !cbuf_req_i.write) begin
        read_cleared_q <= cleared_q[cbuf_req_i.buffer][cbuf_req_i.target[TargetWidth-1:0]][cbuf_req_i.word[2*QuadWidth-1:0]];
        read_clear_q <= read_clear;
        read_bank_q <= read_bank;
      end
    end
  end

  assign cbuf_rsp_o.data = read_cleared_q ? {QUAD_SAMPLES{read_clear_q}} : read_bank_data;

  assign events_o = '{tile_rendered: tile_rendered_q, default: '0};
  assign status_o = '{
          idle: (&bank_idle) && !tile_pending_q && (busy_q == '0) && (stage_valid == '0),
          default: '0
      };

  // helpers
  function automatic logic [2*QuadWidth-1:0] quad_index(logic [QuadWidth-1:0] x,
                                                        logic [QuadWidth-1:0] y);
    return {y, x};
  endfunction

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tile_ready_valid_o && !tile_ready_ready_i |=> tile_ready_valid_o && $stable(
      tile_ready_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cbuf_req_valid_i && !cbuf_req_ready_o |=> cbuf_req_valid_i && $stable(
      cbuf_req_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cbuf_req_valid_i && cbuf_req_i.write |-> !(tile_pending_q && (cbuf_req_i.buffer == tile_q.tile.buffer)));
  for (genvar l = 0; l < CFG.lanes; l++) begin : g_lane_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_valid_i[l] |-> lane_bank[l] == BankSelWidth'(l));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_valid_i[l] && !retire_ready_o[l] |=> retire_valid_i[l] && $stable(
        retire_i[l]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_valid_i[l] |-> !(tile_pending_q && (retire_i[l].buffer == tile_q.tile.buffer)));
  end

endmodule
