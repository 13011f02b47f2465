module fsn_wout
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tile_ready_valid_i,
    input fsn_tile_done_t tile_ready_i,
    output logic tile_ready_ready_o,
    input fsn_pass_t pass_i,
    input logic reload_valid_i,
    input fsn_tile_t reload_i,
    output logic reload_ready_o,
    output logic reload_done_o,
    output logic cbuf_req_valid_o,
    output fsn_cbuf_req_t cbuf_req_o,
    input logic cbuf_req_ready_i,
    input logic cbuf_rsp_valid_i,
    input fsn_cbuf_rsp_t cbuf_rsp_i,
    output logic zbuf_req_valid_o,
    output fsn_zbuf_req_t zbuf_req_o,
    input logic zbuf_req_ready_i,
    input logic zbuf_rsp_valid_i,
    input fsn_zbuf_rsp_t zbuf_rsp_i,
    output logic buffer_free_valid_o,
    output logic buffer_free_o,
    output logic rd_req_valid_o,
    output fsn_mem_req_t rd_req_o,
    input logic rd_req_ready_i,
    input logic rd_data_valid_i,
    input fsn_mem_rdata_t rd_data_i,
    output logic rd_data_ready_o,
    output logic wr_req_valid_o,
    output fsn_mem_req_t wr_req_o,
    input logic wr_req_ready_i,
    output logic wr_data_valid_o,
    output fsn_mem_wdata_t wr_data_o,
    input logic wr_data_ready_i,
    input logic wr_rsp_valid_i,
    // write errors reach the log through the AXI master
    // verilator lint_off UNUSEDSIGNAL
    input fsn_mem_wrsp_t wr_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic wr_rsp_ready_o,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  localparam int unsigned Tile = CFG.tile_size;
  localparam int unsigned TileWidth = $clog2(Tile);
  localparam int unsigned Targets = CFG.render_targets;
  localparam int unsigned QuadWidth = TileWidth - 1;
  localparam int unsigned RowQuads = Tile / 2;
  localparam int unsigned TargetWidth = (Targets > 1) ? $clog2(Targets) : 1;
  localparam int unsigned BeatsMax = Tile;
  localparam int unsigned BeatWidth = $clog2(BeatsMax + 1);
  localparam int unsigned PendingWidth = 10;
  localparam int unsigned IndexWidth = 2 * TILE_POS_W;
  localparam int unsigned SpillShift = 2 * TileWidth + 4;
  localparam int unsigned SpilledByte = 11;

  typedef enum logic [3:0] {
    WOUT_IDLE,
    WOUT_TARGET,
    WOUT_READ,
    WOUT_REQUEST,
    WOUT_DATA,
    WOUT_HEADER,
    WOUT_HEADER_DATA,
    WOUT_DRAIN,
    WOUT_FREE
  } wout_state_e;

  wout_state_e state_q;
  fsn_tile_t tile_q;
  logic [TargetWidth-1:0] target_q;
  logic depth_q;
  logic [QuadWidth-1:0] quad_row_q;
  logic [QuadWidth:0] read_count_q;
  logic [QuadWidth:0] rsp_count_q;
  logic read_valid;
  logic read_ready;
  logic depth_read_valid;
  logic depth_read_ready;
  logic rsp_valid;
  logic [3:0][SAMPLES-1:0][31:0] rsp_pixels;
  logic [IndexWidth-1:0] tile_index_q;
  addr_t spill_tile_base_q;
  addr_t header_addr_q;
  logic [TILE_POS_W-1:0] tiles_x;
  logic unused_reload;
  logic spill;
  logic last_surface;
  logic row_q;
  logic second_q;
  logic [BeatWidth-1:0] beat_q;

  // two pixel rows of the quad row, a 16-byte beat per pixel for per-sample targets
  logic [1:0][Tile-1:0][127:0] samples_q;
  logic [1:0][Tile-1:0][31:0] resolved_q;

  logic [PIXEL_W:0] pixel_x0;
  logic [PIXEL_W:0] pixel_y;
  logic [PIXEL_W:0] columns;
  logic row_inside;
  logic per_sample;
  logic narrow;
  logic narrow_q;
  logic [BeatWidth-1:0] beats;
  addr_t row_addr;
  addr_t beat_addr;
  logic [12:0] first_part_bytes;
  logic [BeatWidth-1:0] first_part_beats;
  logic split;
  logic [BeatWidth-1:0] part_first_beat;
  logic [BeatWidth-1:0] part_beats;
  logic [PendingWidth-1:0] pending_q;
  logic last_tile_q;
  logic render_done_q;
  logic [Targets-1:0] targets;
  logic next_target_found;
  logic [TargetWidth-1:0] next_target;
  logic geometry_valid_q;
  logic row_inside_q;
  logic per_sample_q;
  logic split_q;
  logic [PIXEL_W:0] columns_q;
  logic [BeatWidth-1:0] part_first_beat_q;
  logic [BeatWidth-1:0] part_beats_q;
  addr_t beat_addr_q;

  assign targets = pass_i.target_enable[Targets-1:0];
  assign spill   = tile_q.partial;

  // first enabled target above the current one
  always_comb begin
    next_target_found = 1'b0;
    next_target = '0;
    for (int t = Targets - 1; t >= 0; t--) begin
      if (targets[t] && ((state_q == WOUT_IDLE) || (TargetWidth'(t) > target_q))) begin
        next_target_found = 1'b1;
        next_target = TargetWidth'(t);
      end
    end
  end

  // after the last color target a spill takes depth, then the header
  assign last_surface = !next_target_found && (!spill || depth_q);

  // spill surfaces and header entry of the tile
  assign tiles_x = TILE_POS_W'((pass_i.width + (PIXEL_W + 1)'(Tile - 1)) >> TileWidth);
  assign unused_reload = tile_q.reload;

  always_ff @(posedge clk_i) begin
    tile_index_q <= IndexWidth'(tiles_x) * IndexWidth'(tile_q.tile_y) + IndexWidth'(tile_q.tile_x);
    spill_tile_base_q <= (depth_q ? pass_i.depth_spill_base : pass_i.target[target_q].spill_base)
        + (narrow ? (addr_t'(tile_index_q) << (SpillShift - 1)) : (addr_t'(tile_index_q) << SpillShift));
    header_addr_q <= pass_i.header_base + (addr_t'(tile_index_q) << 4);
  end

  // row geometry, a spill row is a full per-sample row of the tile
  assign pixel_x0 = (PIXEL_W + 1)'(tile_q.tile_x) << TileWidth;
  assign pixel_y = ((PIXEL_W + 1)'(tile_q.tile_y) << TileWidth) + (PIXEL_W + 1)'({quad_row_q, row_q});
  assign columns = (!spill && ((pass_i.width - pixel_x0) < (PIXEL_W + 1)'(Tile))) ?
      (pass_i.width - pixel_x0) : (PIXEL_W + 1)'(Tile);
  assign row_inside = spill || (pixel_y < pass_i.height);
  assign per_sample = spill || pass_i.target[target_q].per_sample;
  assign narrow = !depth_q && (pass_i.target[target_q].format == FMT_RGB565);

  // RGB565 takes 2 bytes a sample, so a beat holds 8 resolved pixels or 2 per-sample pixels
  always_comb begin
    unique case ({
      per_sample, narrow
    })
      2'b00:   beats = BeatWidth'((columns + (PIXEL_W + 1)'(3)) >> 2);
      2'b01:   beats = BeatWidth'((columns + (PIXEL_W + 1)'(7)) >> 3);
      2'b10:   beats = BeatWidth'(columns);
      default: beats = BeatWidth'((columns + (PIXEL_W + 1)'(1)) >> 1);
    endcase
  end

  assign row_addr = spill ?
      spill_tile_base_q + (addr_t'({quad_row_q, row_q}) << (narrow ? TileWidth + 3 : TileWidth + 4))
      : pass_i.target[target_q].base + addr_t'(pixel_y) * addr_t'(pass_i.target[target_q].pitch)
      + (addr_t'(pixel_x0) << ({1'b0, per_sample, !narrow} + 3'd1));

  // a row that crosses 4 KB goes out as two bursts
  assign first_part_bytes = 13'd4096 - 13'(row_addr[11:0]);
  assign first_part_beats = BeatWidth'(first_part_bytes >> 4);
  assign split = (13'(beats) << 4) > first_part_bytes;
  assign part_first_beat = second_q ? first_part_beats : '0;
  assign part_beats = split ? (second_q ? beats - first_part_beats : first_part_beats) : beats;
  assign beat_addr = row_addr + (addr_t'(part_first_beat) << 4);

  // The row geometry is registered, so a burst is offered from the second
  // cycle of WOUT_REQUEST on. The pitch product and the 4 KB split took too
  // long to reach the write ports in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      geometry_valid_q <= 1'b0;
    end else begin
      geometry_valid_q <= (state_q == WOUT_REQUEST) && !(geometry_valid_q && !row_inside_q)
          && !(wr_req_valid_o && wr_req_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    row_inside_q <= row_inside;
    per_sample_q <= per_sample;
    narrow_q <= narrow;
    split_q <= split;
    columns_q <= columns;
    part_first_beat_q <= part_first_beat;
    part_beats_q <= part_beats;
    beat_addr_q <= beat_addr;
  end

  // sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WOUT_IDLE;
      tile_q <= '0;
      target_q <= '0;
      depth_q <= 1'b0;
      quad_row_q <= '0;
      read_count_q <= '0;
      row_q <= 1'b0;
      second_q <= 1'b0;
      beat_q <= '0;
    end else begin
      unique case (state_q)
        WOUT_IDLE: begin
          if (tile_ready_valid_i) begin
            tile_q   <= tile_ready_i.tile;
            depth_q  <= !next_target_found;
            state_q  <= (next_target_found || tile_ready_i.tile.partial) ? WOUT_TARGET : WOUT_FREE;
            target_q <= next_target;
          end
        end
        WOUT_TARGET: begin
          quad_row_q <= '0;
          read_count_q <= '0;
          state_q <= WOUT_READ;
        end
        WOUT_READ: begin
          if ((read_valid && read_ready) || (depth_read_valid && depth_read_ready)) begin
            read_count_q <= read_count_q + 1'b1;
          end
          if ((rsp_count_q == (QuadWidth + 1)'(RowQuads - 1)) && rsp_valid) begin
            row_q <= 1'b0;
            second_q <= 1'b0;
            state_q <= WOUT_REQUEST;
          end
        end
        WOUT_REQUEST: begin
          if (geometry_valid_q && !row_inside_q) begin
            state_q <= WOUT_FREE;
          end else if (wr_req_valid_o && wr_req_ready_i) begin
            beat_q  <= '0;
            state_q <= WOUT_DATA;
          end
        end
        WOUT_DATA: begin
          if (wr_data_valid_o && wr_data_ready_i) begin
            beat_q <= beat_q + 1'b1;
            if (wr_data_o.last) begin
              if (split_q && !second_q) begin
                second_q <= 1'b1;
                state_q  <= WOUT_REQUEST;
              end else if (!row_q) begin
                row_q <= 1'b1;
                second_q <= 1'b0;
                state_q <= WOUT_REQUEST;
              end else if (quad_row_q != QuadWidth'(RowQuads - 1)) begin
                quad_row_q <= quad_row_q + 1'b1;
                read_count_q <= '0;
                state_q <= WOUT_READ;
              end else if (next_target_found) begin
                target_q <= next_target;
                state_q  <= WOUT_TARGET;
              end else if (!last_surface) begin
                depth_q <= 1'b1;
                state_q <= WOUT_TARGET;
              end else begin
                state_q <= spill ? WOUT_HEADER : WOUT_FREE;
              end
            end
          end
        end
        WOUT_HEADER: begin
          if (wr_req_ready_i) state_q <= WOUT_HEADER_DATA;
        end
        WOUT_HEADER_DATA: begin
          if (wr_data_ready_i) state_q <= WOUT_DRAIN;
        end
        WOUT_DRAIN: begin
          if (pending_q == '0) state_q <= WOUT_FREE;
        end
        WOUT_FREE: begin
          state_q <= WOUT_IDLE;
        end
        default: state_q <= WOUT_IDLE;
      endcase

      // rows below the target end the target early
      if ((state_q == WOUT_REQUEST) && geometry_valid_q && !row_inside_q) begin
        if (next_target_found) begin
          target_q <= next_target;
          state_q  <= WOUT_TARGET;
        end else begin
          state_q <= WOUT_FREE;
        end
      end
    end
  end

  assign tile_ready_ready_o = (state_q == WOUT_IDLE);

  // tile buffer reads, one quad a cycle, answered in order
  assign read_valid = (state_q == WOUT_READ) && !depth_q && (read_count_q < (QuadWidth + 1)'(RowQuads));
  assign depth_read_valid = (state_q == WOUT_READ) && depth_q
      && (read_count_q < (QuadWidth + 1)'(RowQuads));
  assign rsp_valid = depth_q ? zbuf_rsp_valid_i : cbuf_rsp_valid_i;

  // depth samples spill as D24S8 or D32F words
  always_comb begin
    for (int p = 0; p < 4; p++) begin
      for (int s = 0; s < SAMPLES; s++) begin
        automatic logic [39:0] stored = zbuf_rsp_i.data[40*(4*p+s)+:40];
        if (!depth_q) rsp_pixels[p][s] = cbuf_rsp_i.data[128*p+32*s+:32];
        else if (pass_i.depth_format == DEPTH_D32F) rsp_pixels[p][s] = stored[31:0];
        else rsp_pixels[p][s] = {stored[39:32], stored[23:0]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_count_q <= '0;
      samples_q   <= '0;
      resolved_q  <= '0;
    end else begin
      if (state_q != WOUT_READ) begin
        rsp_count_q <= '0;
      end else if (rsp_valid) begin
        rsp_count_q <= rsp_count_q + 1'b1;
      end
      if ((state_q == WOUT_READ) && rsp_valid) begin
        for (int dy = 0; dy < 2; dy++) begin
          for (int dx = 0; dx < 2; dx++) begin
            samples_q[dy][2*rsp_count_q[QuadWidth-1:0]+dx] <= rsp_pixels[2*dy+dx];
            resolved_q[dy][2*rsp_count_q[QuadWidth-1:0]+dx] <= resolve(
                pass_i.target[target_q].format, rsp_pixels[2*dy+dx]
            );
          end
        end
      end
    end
  end

  // write bursts, and the one-beat header write of a spill
  assign wr_req_valid_o = ((state_q == WOUT_REQUEST) && geometry_valid_q && row_inside_q)
      || (state_q == WOUT_HEADER);
  assign wr_req_o = (state_q == WOUT_HEADER) ?
      '{addr: header_addr_q, len: '0}
      : '{addr: beat_addr_q, len: BURST_LEN_W'(part_beats_q - 1'b1)};

  logic [BeatWidth-1:0] beat_index;

  assign beat_index = part_first_beat_q + beat_q;

  always_comb begin
    wr_data_o = '0;
    wr_data_o.last = (beat_q == part_beats_q - 1'b1);
    if (state_q == WOUT_HEADER_DATA) begin
      wr_data_o.data[8*SpilledByte+:8] = 8'h01;
      wr_data_o.strb[SpilledByte] = 1'b1;
      wr_data_o.last = 1'b1;
    end else if (per_sample_q && narrow_q) begin
      for (int k = 0; k < 2; k++) begin
        automatic logic [PIXEL_W:0] column = (PIXEL_W + 1)'(2 * int'(beat_index) + k);
        for (int s = 0; s < SAMPLES; s++) begin
          wr_data_o.data[64*k+16*s+:16] = samples_q[row_q][column[TileWidth-1:0]][32*s+:16];
        end
        wr_data_o.strb[8*k+:8] = (column < columns_q) ? 8'hff : 8'h00;
      end
    end else if (per_sample_q) begin
      wr_data_o.data = samples_q[row_q][beat_index[TileWidth-1:0]];
      wr_data_o.strb = '1;
    end else if (narrow_q) begin
      for (int k = 0; k < 8; k++) begin
        automatic logic [PIXEL_W:0] column = (PIXEL_W + 1)'(8 * int'(beat_index) + k);
        wr_data_o.data[16*k+:16] = resolved_q[row_q][column[TileWidth-1:0]][15:0];
        wr_data_o.strb[2*k+:2]   = (column < columns_q) ? 2'b11 : 2'b00;
      end
    end else begin
      for (int k = 0; k < 4; k++) begin
        automatic logic [PIXEL_W:0] column = (PIXEL_W + 1)'(4 * int'(beat_index) + k);
        wr_data_o.data[32*k+:32] = resolved_q[row_q][column[TileWidth-1:0]];
        wr_data_o.strb[4*k+:4]   = (column < columns_q) ? 4'hf : 4'h0;
      end
    end
  end

  assign wr_data_valid_o = (state_q == WOUT_DATA) || (state_q == WOUT_HEADER_DATA);

  // responses and the end of the render
  assign wr_rsp_ready_o  = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      last_tile_q <= 1'b0;
      render_done_q <= 1'b0;
    end else begin
      pending_q <= pending_q + PendingWidth'(wr_req_valid_o && wr_req_ready_i)
          - PendingWidth'(wr_rsp_valid_i && wr_rsp_ready_o);
      if (state_q == WOUT_FREE && tile_q.last) last_tile_q <= 1'b1;
      render_done_q <= 1'b0;
      if (last_tile_q && (state_q == WOUT_IDLE) && (pending_q == '0)) begin
        last_tile_q   <= 1'b0;
        render_done_q <= 1'b1;
      end
    end
  end

  assign buffer_free_valid_o = (state_q == WOUT_FREE);
  assign buffer_free_o = tile_q.buffer;

  // reload and load
  logic load_cbuf_valid;
  fsn_cbuf_req_t load_cbuf;
  logic load_cbuf_ready;
  logic load_zbuf_valid;
  fsn_zbuf_req_t load_zbuf;
  logic load_zbuf_ready;
  logic load_idle;

  fsn_wout_load #(
      .CFG(CFG)
  ) u_load (
      .clk_i,
      .rst_ni,
      .reload_valid_i,
      .reload_i,
      .reload_ready_o,
      .reload_done_o,
      .pass_i,
      .rd_req_valid_o,
      .rd_req_o,
      .rd_req_ready_i,
      .rd_data_valid_i,
      .rd_data_i,
      .rd_data_ready_o,
      .cbuf_valid_o(load_cbuf_valid),
      .cbuf_o(load_cbuf),
      .cbuf_ready_i(load_cbuf_ready),
      .zbuf_valid_o(load_zbuf_valid),
      .zbuf_o(load_zbuf),
      .zbuf_ready_i(load_zbuf_ready),
      .idle_o(load_idle)
  );

  // The write-out reads and the reload writes take turns on each buffer port.
  // An offer that waits keeps the port, so the request stays stable.
  logic cbuf_hold_q;
  logic cbuf_hold_load_q;
  logic cbuf_last_load_q;
  logic cbuf_pick_load;
  logic zbuf_hold_q;
  logic zbuf_hold_load_q;
  logic zbuf_last_load_q;
  logic zbuf_pick_load;

  assign cbuf_pick_load = cbuf_hold_q ? cbuf_hold_load_q
      : (load_cbuf_valid && (!read_valid || !cbuf_last_load_q));
  assign cbuf_req_valid_o = cbuf_pick_load ? load_cbuf_valid : read_valid;
  assign cbuf_req_o = cbuf_pick_load ? load_cbuf : '{
          write: 1'b0,
          buffer: tile_q.buffer,
          target: 2'(target_q),
          upper: 1'b0,
          word: 8'({quad_row_q, read_count_q[QuadWidth-1:0]}),
          data: '0
      };
  assign load_cbuf_ready = cbuf_pick_load && cbuf_req_ready_i;
  assign read_ready = !cbuf_pick_load && cbuf_req_ready_i;

  assign zbuf_pick_load = zbuf_hold_q ? zbuf_hold_load_q
      : (load_zbuf_valid && (!depth_read_valid || !zbuf_last_load_q));
  assign zbuf_req_valid_o = zbuf_pick_load ? load_zbuf_valid : depth_read_valid;
  assign zbuf_req_o = zbuf_pick_load ? load_zbuf : '{
          write: 1'b0,
          buffer: tile_q.buffer,
          word: 8'({quad_row_q, read_count_q[QuadWidth-1:0]}),
          data: '0
      };
  assign load_zbuf_ready = zbuf_pick_load && zbuf_req_ready_i;
  assign depth_read_ready = !zbuf_pick_load && zbuf_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbuf_hold_q <= 1'b0;
      cbuf_hold_load_q <= 1'b0;
      cbuf_last_load_q <= 1'b0;
      zbuf_hold_q <= 1'b0;
      zbuf_hold_load_q <= 1'b0;
      zbuf_last_load_q <= 1'b0;
    end else begin
      cbuf_hold_q <= cbuf_req_valid_o && !cbuf_req_ready_i;
      cbuf_hold_load_q <= cbuf_pick_load;
      if (cbuf_req_valid_o && cbuf_req_ready_i) cbuf_last_load_q <= cbuf_pick_load;
      zbuf_hold_q <= zbuf_req_valid_o && !zbuf_req_ready_i;
      zbuf_hold_load_q <= zbuf_pick_load;
      if (zbuf_req_valid_o && zbuf_req_ready_i) zbuf_last_load_q <= zbuf_pick_load;
    end
  end

  assign err_valid_o = 1'b0;
  assign err_o = '0;

  always_comb begin
    events_o = '0;
    events_o.tile_written = (state_q == WOUT_FREE) && !spill;
  end

  assign status_o = '{
          idle: (state_q == WOUT_IDLE) && (pending_q == '0) && !last_tile_q && load_idle,
          render_done: render_done_q,
          default: '0
      };

  // rounded mean of one channel over four samples
  function automatic logic [9:0] channel_mean(logic [127:0] pixel, int unsigned lsb,
                                              int unsigned bits);
    logic [11:0] sum;
    logic [ 9:0] field_mask;
    field_mask = 10'((1 << bits) - 1);
    sum = 12'd2;
    for (int s = 0; s < SAMPLES; s++) sum += 12'(10'(pixel[32*s+:32] >> lsb) & field_mask);
    return 10'(sum >> 2);
  endfunction

  function automatic logic [31:0] resolve(fsn_color_format_e format, logic [127:0] pixel);
    logic [31:0] rgba8;
    logic [31:0] rgb10a2;
    logic [31:0] rgb565;
    for (int c = 0; c < 4; c++) rgba8[8*c+:8] = 8'(channel_mean(pixel, 8 * c, 8));
    rgb10a2 = {
      2'(channel_mean(pixel, 30, 2)),
      channel_mean(pixel, 20, 10),
      channel_mean(pixel, 10, 10),
      channel_mean(pixel, 0, 10)
    };
    rgb565 = {
      16'h0000,
      5'(channel_mean(pixel, 11, 5)),
      6'(channel_mean(pixel, 5, 6)),
      5'(channel_mean(pixel, 0, 5))
    };
    unique case (format)
      FMT_RGB10A2: return rgb10a2;
      FMT_RGB565: return rgb565;
      default: return rgba8;
    endcase
  endfunction

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_data_valid_o && !wr_data_ready_i |=> wr_data_valid_o && $stable(
      wr_data_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_o |-> (13'(wr_req_o.addr[11:0]) + ((13'(wr_req_o.len) + 13'd1) << 4) <= 13'd4096));
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_i |-> (pending_q != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cbuf_req_valid_o && !cbuf_req_ready_i |=> cbuf_req_valid_o && $stable(
      cbuf_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      zbuf_req_valid_o && !zbuf_req_ready_i |=> zbuf_req_valid_o && $stable(
      zbuf_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reload_valid_i && reload_ready_o |-> (reload_i.buffer != tile_q.buffer) || (state_q == WOUT_IDLE));

endmodule
