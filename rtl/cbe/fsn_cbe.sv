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
    input logic buffer_free_valid_i,
    input logic buffer_free_i,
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
  localparam int unsigned BankAddrWidth = $clog2(RTS * BankQuads);
  localparam int unsigned WordWidth = 512;
  localparam int unsigned CountWidth = $clog2(TILE_QUADS + CFG.lanes + 1);
  localparam int unsigned TargetWidth = (RTS > 1) ? $clog2(RTS) : 1;

  typedef logic [RTS-1:0][WordWidth-1:0] colors_t;

  logic [Banks-1:0][CFG.lanes-1:0] bank_request;
  logic [Banks-1:0][CFG.lanes-1:0] bank_grant;
  logic [Banks-1:0] bank_in_valid;
  logic [Banks-1:0] bank_in_ready;
  logic [Banks-1:0] bank_in_buffer;
  logic [Banks-1:0][BankQuadWidth-1:0] bank_in_quad;
  coverage_t [Banks-1:0] bank_in_mask;
  logic [Banks-1:0][RTS-1:0][31:0] bank_in_write_bits;
  colors_t [Banks-1:0] bank_in_color;
  logic [Banks-1:0][RTS-1:0] bank_in_cleared;
  logic [Banks-1:0] bank_done;
  logic [Banks-1:0] bank_done_buffer;
  logic [Banks-1:0] bank_idle;
  logic [Banks-1:0] bank_read_valid;
  logic [Banks-1:0] bank_read_ready;
  logic [Banks-1:0][WordWidth-1:0] bank_read_data;

  logic [CFG.lanes-1:0][BankSelWidth-1:0] lane_bank;
  logic [CFG.lanes-1:0][BankQuadWidth-1:0] lane_quad;
  colors_t [CFG.lanes-1:0] lane_color;
  logic [RTS-1:0] targets;
  logic [RTS-1:0][31:0] clear_value;

  logic [1:0][RTS-1:0][TILE_QUADS-1:0] cleared_q;
  logic [1:0][CountWidth-1:0] busy_q;
  logic tile_pending_q;
  fsn_tile_done_t tile_q;

  logic [BankSelWidth-1:0] read_bank;
  logic [BankQuadWidth-1:0] read_quad;
  logic read_accept;
  logic read_cleared_q;
  logic [31:0] read_clear_q;
  logic [BankSelWidth-1:0] read_bank_q;

  // enabled targets and clear values
  for (genvar t = 0; t < RTS; t++) begin : g_target
    assign targets[t] = pass_i.target_enable[t];
    assign clear_value[t] = pass_i.target[t].clear_value[31:0];
  end

  // lane decode, a 2x2 group of quads spreads over four banks
  for (genvar l = 0; l < CFG.lanes; l++) begin : g_lane
    if (Banks > 1) begin : g_banked
      assign lane_bank[l] = {retire_i[l].quad_y[0], retire_i[l].quad_x[0]};
      assign lane_quad[l] = {retire_i[l].quad_y[QuadWidth-1:1], retire_i[l].quad_x[QuadWidth-1:1]};
    end else begin : g_single
      assign lane_bank[l] = '0;
      assign lane_quad[l] = {retire_i[l].quad_y, retire_i[l].quad_x};
    end

    for (genvar t = 0; t < RTS; t++) begin : g_lane_target
      for (genvar p = 0; p < 4; p++) begin : g_pixel
        logic [31:0] packed_pixel;
        logic [ 4:0] threshold;

        // the tile size is a multiple of 4, so the dither position is known inside the tile
        assign threshold = rstate_i[retire_i[l].slot].blend.dither ? dither_threshold(
            {retire_i[l].quad_x[0], 1'(p % 2)}, {retire_i[l].quad_y[0], 1'(p / 2)}
        ) : 5'd16;
        assign packed_pixel = pack_color(
            pass_i.target[t].format, retire_i[l].color[t][p], threshold
        );

        for (genvar s = 0; s < SAMPLES; s++) begin : g_sample
          assign lane_color[l][t][32*(4*p+s)+:32] = packed_pixel;
        end
      end
    end
  end

  // lanes to banks
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar l = 0; l < CFG.lanes; l++) begin : g_request
      assign bank_request[b][l] = retire_valid_i[l] && (lane_bank[l] == BankSelWidth'(b));
    end

    fsn_rr_arb #(
        .N(CFG.lanes)
    ) u_arb (
        .clk_i,
        .rst_ni,
        .req_i  (bank_request[b]),
        .ready_i(bank_in_ready[b]),
        .hold_i (1'b0),
        .gnt_o  (bank_grant[b])
    );

    always_comb begin
      bank_in_valid[b] = 1'b0;
      bank_in_buffer[b] = 1'b0;
      bank_in_quad[b] = '0;
      bank_in_mask[b] = '0;
      bank_in_write_bits[b] = '0;
      bank_in_color[b] = '0;
      bank_in_cleared[b] = '0;
      for (int l = 0; l < CFG.lanes; l++) begin
        if (bank_grant[b][l]) begin
          bank_in_valid[b]  = 1'b1;
          bank_in_buffer[b] = retire_i[l].buffer;
          bank_in_quad[b]   = lane_quad[l];
          bank_in_mask[b]   = retire_i[l].mask;
          bank_in_color[b]  = lane_color[l];
          for (int t = 0; t < RTS; t++) begin
            bank_in_write_bits[b][t] = write_bits(
                pass_i.target[t].format, rstate_i[retire_i[l].slot].blend.target[t].write_mask);
            bank_in_cleared[b][t] = cleared_q[retire_i[l].buffer][t][
                quad_index(retire_i[l].quad_x, retire_i[l].quad_y)];
          end
        end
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
        .in_mask_i(bank_in_mask[b]),
        .in_targets_i(targets),
        .in_write_bits_i(bank_in_write_bits[b]),
        .in_color_i(bank_in_color[b]),
        .in_cleared_i(bank_in_cleared[b]),
        .in_clear_value_i(clear_value),
        .in_ready_o(bank_in_ready[b]),
        .done_o(bank_done[b]),
        .done_buffer_o(bank_done_buffer[b]),
        .read_valid_i(bank_read_valid[b]),
        .read_write_i(cbuf_req_i.write),
        .read_buffer_i(cbuf_req_i.buffer),
        .read_addr_i(BankAddrWidth'({cbuf_req_i.target[TargetWidth-1:0], read_quad})),
        .read_wdata_i(cbuf_req_i.data),
        .read_ready_o(bank_read_ready[b]),
        .read_data_o(bank_read_data[b]),
        .idle_o(bank_idle[b])
    );
  end

  always_comb begin
    retire_ready_o = '0;
    for (int b = 0; b < Banks; b++) begin
      for (int l = 0; l < CFG.lanes; l++) begin
        if (bank_grant[b][l] && bank_in_ready[b]) retire_ready_o[l] = 1'b1;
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
          if (retire_valid_i[l] && retire_ready_o[l] && (retire_i[l].buffer == 1'(b))) added++;
        end
        for (int k = 0; k < Banks; k++) begin
          if (bank_done[k] && (bank_done_buffer[k] == 1'(b))) finished++;
        end
        busy_q[b] <= busy_q[b] + added - finished;
      end

      for (int l = 0; l < CFG.lanes; l++) begin
        if (retire_valid_i[l] && retire_ready_o[l]) begin
          for (int t = 0; t < RTS; t++) begin
            if (targets[t])
              cleared_q[retire_i[l].buffer][t][quad_index(
                  retire_i[l].quad_x, retire_i[l].quad_y
              )] <= 1'b0;
          end
        end
      end

      if (buffer_free_valid_i) cleared_q[buffer_free_i] <= '1;

      // a reload write replaces the clear of its word
      if (read_accept && cbuf_req_i.write) begin
        cleared_q[cbuf_req_i.buffer][cbuf_req_i.target[TargetWidth-1:0]][cbuf_req_i.word[2*QuadWidth-1:0]] <= 1'b0;
      end
    end
  end

  // clear flags of one quad row, for write-out to skip the reads of untouched quads
  logic [TILE_QUADS-1:0] clear_target_flags;

  assign clear_target_flags = cleared_q[clear_buffer_i][clear_target_i[TargetWidth-1:0]];
  assign clear_flags_o = clear_target_flags[clear_row_i*(CFG.tile_size/2)+:CFG.tile_size/2];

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

  assign tile_ready_valid_o = tile_pending_q && (busy_q[tile_q.tile.buffer] == '0);
  assign tile_ready_o = tile_q;

  // write-out reads
  assign read_bank = (Banks > 1) ? BankSelWidth'({cbuf_req_i.word[QuadWidth], cbuf_req_i.word[0]}) : '0;
  assign read_quad = (Banks > 1) ? BankQuadWidth'({cbuf_req_i.word[2*QuadWidth-1:QuadWidth+1], cbuf_req_i.word[QuadWidth-1:1]})
                                 : BankQuadWidth'(cbuf_req_i.word);

  for (genvar b = 0; b < Banks; b++) begin : g_read
    assign bank_read_valid[b] = cbuf_req_valid_i && (read_bank == BankSelWidth'(b));
  end

  assign cbuf_req_ready_o = bank_read_ready[read_bank];
  assign read_accept = cbuf_req_valid_i && cbuf_req_ready_o;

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
        read_clear_q <= clear_value[cbuf_req_i.target[TargetWidth-1:0]];
        read_bank_q <= read_bank;
      end
    end
  end

  assign cbuf_rsp_o.data = read_cleared_q ? {QUAD_SAMPLES{read_clear_q}} : bank_read_data[read_bank_q];

  assign events_o = '0;
  assign status_o = '{
          idle: (&bank_idle) && !tile_pending_q && (busy_q == '0) && (retire_valid_i == '0),
          default: '0
      };

  // helpers
  function automatic logic [2*QuadWidth-1:0] quad_index(logic [QuadWidth-1:0] x,
                                                        logic [QuadWidth-1:0] y);
    return {y, x};
  endfunction

  // binary16 to an n-bit unorm, floor(clamp(x, 0, 1) * M + threshold / 32)
  function automatic logic [9:0] unorm(f16_t value, int unsigned bits, logic [4:0] threshold);
    logic [4:0] exponent;
    logic [10:0] significand;
    logic [20:0] scaled;
    logic [51:0] shifted;
    logic [9:0] top;
    int unsigned shift;
    top = 10'((1 << bits) - 1);
    exponent = value[14:10];
    significand = (exponent == 0) ? {1'b0, value[9:0]} : {1'b1, value[9:0]};
    if (value[15] || (exponent == 5'h1f && value[9:0] != 0)) return 10'd0;
    if (exponent >= 5'd15) return top;
    // value = significand * 2^(e - 25) with e = max(exponent, 1)
    scaled  = 21'(significand) * 21'(top);
    shift   = 25 - ((exponent == 0) ? 1 : int'(exponent));
    shifted = (52'(scaled) << 5) + (52'(threshold) << shift);
    return 10'(shifted >> (shift + 5));
  endfunction

  // ordered dither threshold 2 * D + 1 at (x mod 4, y mod 4)
  function automatic logic [4:0] dither_threshold(logic [1:0] x, logic [1:0] y);
    logic [3:0] level;
    unique case ({
      y, x
    })
      4'h0: level = 4'd0;
      4'h1: level = 4'd8;
      4'h2: level = 4'd2;
      4'h3: level = 4'd10;
      4'h4: level = 4'd12;
      4'h5: level = 4'd4;
      4'h6: level = 4'd14;
      4'h7: level = 4'd6;
      4'h8: level = 4'd3;
      4'h9: level = 4'd11;
      4'ha: level = 4'd1;
      4'hb: level = 4'd9;
      4'hc: level = 4'd15;
      4'hd: level = 4'd7;
      4'he: level = 4'd13;
      default: level = 4'd5;
    endcase
    return {level, 1'b1};
  endfunction

  // channels packed as the target stores them, red lowest, and only RGB565 dithers
  function automatic logic [31:0] pack_color(fsn_color_format_e format, f16_t [3:0] color,
                                             logic [4:0] threshold);
    logic [31:0] rgba8;
    logic [31:0] rgb10a2;
    logic [31:0] rgb565;
    for (int c = 0; c < 4; c++) rgba8[8*c+:8] = 8'(unorm(color[c], 8, 5'd16));
    rgb10a2 = {
      2'(unorm(color[3], 2, 5'd16)),
      unorm(color[2], 10, 5'd16),
      unorm(color[1], 10, 5'd16),
      unorm(color[0], 10, 5'd16)
    };
    rgb565 = {
      16'h0000,
      5'(unorm(color[2], 5, threshold)),
      6'(unorm(color[1], 6, threshold)),
      5'(unorm(color[0], 5, threshold))
    };
    unique case (format)
      FMT_RGB10A2: return rgb10a2;
      FMT_RGB565: return rgb565;
      default: return rgba8;
    endcase
  endfunction

  // bits of a stored sample that the write mask lets through, and the unused bits of RGB565
  function automatic logic [31:0] write_bits(fsn_color_format_e format, logic [3:0] mask);
    unique case (format)
      FMT_RGB10A2: return {{2{mask[3]}}, {10{mask[2]}}, {10{mask[1]}}, {10{mask[0]}}};
      FMT_RGB565: return {16'hffff, {5{mask[2]}}, {6{mask[1]}}, {5{mask[0]}}};
      default: return {{8{mask[3]}}, {8{mask[2]}}, {8{mask[1]}}, {8{mask[0]}}};
    endcase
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
        retire_valid_i[l] && !retire_ready_o[l] |=> retire_valid_i[l] && $stable(
        retire_i[l]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_valid_i[l] |-> !(tile_pending_q && (retire_i[l].buffer == tile_q.tile.buffer)));
  end

endmodule
