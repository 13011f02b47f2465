module fsn_wout_load
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      reload_valid_i,
    input  fsn_tile_t reload_i,
    output logic      reload_ready_o,
    output logic      reload_done_o,

    input fsn_pass_t pass_i,

    output logic           rd_req_valid_o,
    output fsn_mem_req_t   rd_req_o,
    input  logic           rd_req_ready_i,
    input  logic           rd_data_valid_i,
    input  fsn_mem_rdata_t rd_data_i,
    output logic           rd_data_ready_o,

    output logic          cbuf_valid_o,
    output fsn_cbuf_req_t cbuf_o,
    input  logic          cbuf_ready_i,
    output logic          zbuf_valid_o,
    output fsn_zbuf_req_t zbuf_o,
    input  logic          zbuf_ready_i,

    output logic idle_o
);

  localparam int unsigned Tile = CFG.tile_size;
  localparam int unsigned TileWidth = $clog2(Tile);
  localparam int unsigned QuadWidth = TileWidth - 1;
  localparam int unsigned Targets = CFG.render_targets;
  localparam int unsigned Surfaces = Targets + 1;
  localparam int unsigned SurfaceWidth = $clog2(Surfaces);
  localparam int unsigned TargetWidth = (Targets > 1) ? $clog2(Targets) : 1;
  localparam int unsigned RowWidth = TileWidth + 1;
  localparam int unsigned BeatWidth = TileWidth + 2;
  localparam int unsigned SpillShift = 2 * TileWidth + 4;
  localparam int unsigned IndexWidth = 2 * TILE_POS_W;
  localparam int unsigned Depth = Targets;
  localparam int unsigned ProductWidth = PIXEL_W + 1 + 20;

  typedef enum logic [2:0] {
    GEN_IDLE,
    GEN_INDEX,
    GEN_BASE,
    GEN_FIRST,
    GEN_ROW,
    GEN_ISSUE
  } gen_state_e;

  typedef logic [3:0][SAMPLES-1:0][31:0] quad_samples_t;

  logic live_q;
  logic busy_q;
  logic done_q;
  fsn_tile_t tile_q;
  logic [Surfaces-1:0] todo_q;
  logic [RowWidth-1:0] rows_q;
  logic [BeatWidth-1:0] columns_q;
  logic [IndexWidth-1:0] tile_index_q;
  logic accept;
  logic [Surfaces-1:0] todo;
  logic [PIXEL_W:0] accept_x0;
  logic [PIXEL_W:0] accept_y0;
  logic [PIXEL_W:0] accept_columns;
  logic [PIXEL_W:0] accept_rows;

  // accept
  assign reload_ready_o = live_q && !busy_q;
  assign accept = reload_valid_i && reload_ready_o;

  always_comb begin
    for (int t = 0; t < Targets; t++) begin
      todo[t] = pass_i.target_enable[t] && (reload_i.reload || pass_i.target[t].load);
    end
    todo[Depth] = reload_i.reload;
  end

  assign accept_x0 = (PIXEL_W + 1)'(reload_i.tile_x) << TileWidth;
  assign accept_y0 = (PIXEL_W + 1)'(reload_i.tile_y) << TileWidth;
  assign accept_columns = pass_i.width - accept_x0;
  assign accept_rows = pass_i.height - accept_y0;

  // no transfer is taken in reset or in the first cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Spill reloads read the whole tile. A load clips at the target's edges,
  // and the samples beyond them keep the clear value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_q <= '0;
      rows_q <= '0;
      columns_q <= '0;
    end else if (accept) begin
      tile_q <= reload_i;
      if (reload_i.reload || (accept_rows >= (PIXEL_W + 1)'(Tile))) rows_q <= RowWidth'(Tile);
      else if (accept_y0 >= pass_i.height) rows_q <= '0;
      else rows_q <= RowWidth'(accept_rows);
      if (reload_i.reload || (accept_columns >= (PIXEL_W + 1)'(Tile)))
        columns_q <= BeatWidth'(Tile);
      else if (accept_x0 >= pass_i.width) columns_q <= '0;
      else columns_q <= BeatWidth'(accept_columns);
    end
  end

  // Pixels a beat holds, as a power of two. A resolved beat holds 4 pixels,
  // or 8 of RGB565, and a per-sample beat 1 pixel, or 2 of RGB565. The
  // surface kinds are registered at the accept, to keep the pass port off
  // the read data ready.
  logic [(1 << SurfaceWidth)-1:0] resolved_q;
  logic [(1 << SurfaceWidth)-1:0] narrow_q;
  logic [(1 << SurfaceWidth)-1:0] float_q;
  logic [(1 << SurfaceWidth)-1:0][1:0] pixel_shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolved_q <= '0;
      narrow_q   <= '0;
      float_q    <= '0;
    end else if (accept) begin
      for (int t = 0; t < Targets; t++) begin
        resolved_q[t] <= !reload_i.reload && !pass_i.target[t].per_sample;
        narrow_q[t]   <= (pass_i.target[t].format == FMT_RGB565);
        float_q[t]    <= (pass_i.target[t].format == FMT_RGBA16F);
      end
    end
  end

  // An RGBA16F surface is read twice, once for each word of its quads. A
  // resolved beat then holds 2 pixels, and two per-sample beats make one.
  always_comb begin
    for (int t = 0; t < (1 << SurfaceWidth); t++) begin
      pixel_shift[t] = float_q[t] ? {1'b0, resolved_q[t]} : {resolved_q[t], narrow_q[t]};
    end
  end

  function automatic logic [SurfaceWidth-1:0] next_surface(
      logic [Surfaces-1:0] mask, logic [SurfaceWidth-1:0] current, logic first);
    logic [SurfaceWidth-1:0] found;
    found = '0;
    for (int s = Surfaces - 1; s >= 0; s--) begin
      if (mask[s] && (first || (s > int'(current)))) found = SurfaceWidth'(s);
    end
    return found;
  endfunction

  function automatic logic more_surfaces(logic [Surfaces-1:0] mask,
                                         logic [SurfaceWidth-1:0] current);
    logic found;
    found = 1'b0;
    for (int s = 0; s < Surfaces; s++) begin
      if (mask[s] && (s > int'(current))) found = 1'b1;
    end
    return found;
  endfunction

  // read requests, a row at a time, split where a row crosses 4 KB
  gen_state_e gen_state_q;
  logic [SurfaceWidth-1:0] gen_surface_q;
  logic gen_half_q;
  logic [RowWidth-1:0] gen_row_q;
  addr_t gen_surface_base_q;
  addr_t gen_offset_q;
  addr_t gen_row_addr_q;
  addr_t gen_step_q;
  logic gen_split_q;
  logic gen_second_q;
  logic [BeatWidth-1:0] gen_first_beats_q;
  logic [BeatWidth-1:0] gen_beats_q;
  logic [BeatWidth-1:0] gen_row_beats;
  logic [12:0] gen_room;
  logic gen_more;
  logic [SurfaceWidth-1:0] gen_next;
  logic [TILE_POS_W-1:0] tiles_x;

  assign tiles_x = TILE_POS_W'((pass_i.width + (PIXEL_W + 1)'(Tile - 1)) >> TileWidth);
  assign gen_row_beats = (float_q[gen_surface_q] && !resolved_q[gen_surface_q]) ? columns_q << 1
      : (columns_q + BeatWidth'((1 << pixel_shift[gen_surface_q]) - 1)) >> pixel_shift[gen_surface_q];
  assign gen_room = 13'd4096 - 13'(gen_row_addr_q[11:0]);
  assign gen_more = more_surfaces(todo_q, gen_surface_q);
  assign gen_next = next_surface(todo_q, gen_surface_q, 1'b0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_state_q <= GEN_IDLE;
      gen_surface_q <= '0;
      gen_half_q <= 1'b0;
      gen_row_q <= '0;
      gen_second_q <= 1'b0;
      tile_index_q <= '0;
    end else begin
      unique case (gen_state_q)
        GEN_IDLE: begin
          if (accept && (todo != '0)) gen_state_q <= GEN_INDEX;
        end
        GEN_INDEX: begin
          tile_index_q <= IndexWidth'(tiles_x) * IndexWidth'(tile_q.tile_y)
              + IndexWidth'(tile_q.tile_x);
          gen_surface_q <= next_surface(todo_q, '0, 1'b1);
          gen_half_q <= 1'b0;
          gen_state_q <= GEN_BASE;
        end
        GEN_BASE: begin
          gen_state_q <= GEN_FIRST;
        end
        GEN_FIRST: begin
          gen_row_q   <= '0;
          gen_state_q <= GEN_ROW;
        end
        GEN_ROW: begin
          gen_second_q <= 1'b0;
          if (gen_row_q < rows_q) begin
            gen_state_q <= GEN_ISSUE;
          end else if (float_q[gen_surface_q] && !gen_half_q) begin
            gen_half_q  <= 1'b1;
            gen_state_q <= GEN_BASE;
          end else if (gen_more) begin
            gen_surface_q <= gen_next;
            gen_half_q <= 1'b0;
            gen_state_q <= GEN_BASE;
          end else begin
            gen_state_q <= GEN_IDLE;
          end
        end
        GEN_ISSUE: begin
          if (rd_req_ready_i) begin
            if (gen_split_q && !gen_second_q) begin
              gen_second_q <= 1'b1;
            end else begin
              gen_row_q   <= gen_row_q + 1'b1;
              gen_state_q <= GEN_ROW;
            end
          end
        end
        default: gen_state_q <= GEN_IDLE;
      endcase
    end
  end

  // The base and offset of a surface are registered apart from their sum
  // because the pitch product and the 40-bit add do not fit one cycle.
  always_ff @(posedge clk_i) begin
    if (gen_state_q == GEN_BASE) begin
      if (tile_q.reload) begin
        gen_surface_base_q <= (int'(gen_surface_q) >= Targets) ? pass_i.depth_spill_base
            : pass_i.target[TargetWidth'(gen_surface_q)].spill_base;
        gen_offset_q <= addr_t'(tile_index_q) << (SpillShift - (narrow_q[gen_surface_q] ? 1 : 0)
                                                  + (float_q[gen_surface_q] ? 1 : 0));
        gen_step_q <= addr_t'(Tile * 16) >> narrow_q[gen_surface_q] << float_q[gen_surface_q];
      end else begin
        gen_surface_base_q <= pass_i.target[TargetWidth'(gen_surface_q)].base
            + (addr_t'(tile_q.tile_x) << (TileWidth + (resolved_q[gen_surface_q] ? 2 : 4)
                                           - (narrow_q[gen_surface_q] ? 1 : 0)
                                           + (float_q[gen_surface_q] ? 1 : 0)));
        gen_offset_q <= addr_t'(ProductWidth'((PIXEL_W + 1)'(tile_q.tile_y) << TileWidth)
            * ProductWidth'(pass_i.target[TargetWidth'(gen_surface_q)].pitch));
        gen_step_q <= addr_t'(pass_i.target[TargetWidth'(gen_surface_q)].pitch);
      end
    end
    if (gen_state_q == GEN_FIRST) begin
      gen_row_addr_q <= gen_surface_base_q + gen_offset_q;
    end
    if (gen_state_q == GEN_ROW) begin
      gen_split_q <= (13'(gen_row_beats) << 4) > gen_room;
      gen_first_beats_q <= ((13'(gen_row_beats) << 4) > gen_room) ? BeatWidth'(gen_room >> 4)
                                                                    : gen_row_beats;
      gen_beats_q <= gen_row_beats;
    end
    if ((gen_state_q == GEN_ISSUE) && rd_req_ready_i && !(gen_split_q && !gen_second_q)) begin
      gen_row_addr_q <= gen_row_addr_q + gen_step_q;
    end
  end

  assign rd_req_valid_o = (gen_state_q == GEN_ISSUE);
  assign rd_req_o = '{
          addr: gen_second_q ? gen_row_addr_q + (addr_t'(gen_first_beats_q) << 4) : gen_row_addr_q,
          len:
          gen_second_q
          ?
          BURST_LEN_W'(BeatWidth'(gen_beats_q - gen_first_beats_q - 1'b1))
          :
          BURST_LEN_W
          '(
          BeatWidth'(gen_first_beats_q - 1'b1)
          )
      };

  // data, a beat is one pixel's samples or four resolved pixels
  logic con_active_q;
  logic [SurfaceWidth-1:0] con_surface_q;
  logic con_half_q;
  logic [RowWidth-1:0] con_row_q;
  logic [BeatWidth-1:0] con_beat_q;
  logic [1:0] con_part_q;
  logic [Tile-1:0][SAMPLES-1:0][31:0] first_row_q;
  logic [SAMPLES-1:0][31:0] held_q;

  logic [1:0] con_shift;
  logic con_last_part;
  logic con_from_memory;
  logic con_available;
  logic con_odd_row;
  logic con_emit;
  logic con_step;
  logic con_beat_end;
  logic con_row_end;
  logic con_beat_done;
  logic con_row_done;
  logic [BeatWidth-1:0] con_row_beats;
  logic [31:0] con_clear;
  logic [7:0][SAMPLES-1:0][31:0] beat_pixels;
  logic [BeatWidth-1:0] pixel_first;
  quad_samples_t word_samples;
  logic [QuadWidth-1:0] word_x;

  typedef struct packed {
    logic depth;
    logic [TargetWidth-1:0] target;
    logic [7:0] word;
    logic half;
    logic last;
    quad_samples_t samples;
  } out_word_t;

  logic out_ready;
  logic con_more;
  logic out_last;
  out_word_t out_in;
  logic out_valid;
  logic out_take;
  out_word_t out;
  logic con_float;
  logic con_split;
  logic con_last_half;
  logic pair_valid_q;
  logic [127:0] pair_q;
  logic pair_ready;
  logic pair_take;
  logic beat_ready;
  logic [127:0] beat_data;

  assign con_shift = pixel_shift[con_surface_q];
  assign con_row_beats = BeatWidth'(Tile) >> con_shift;
  assign con_from_memory = (con_row_q < rows_q)
      && (con_beat_q < ((columns_q + BeatWidth'((1 << con_shift) - 1)) >> con_shift));
  assign con_float = float_q[con_surface_q];
  assign con_split = con_float && !resolved_q[con_surface_q];
  assign con_last_half = !con_float || con_half_q;

  // the first beat of a per-sample RGBA16F pixel waits for the second
  assign pair_ready = con_active_q && con_split && con_from_memory && !pair_valid_q;
  assign pair_take = pair_ready && rd_data_valid_i;

  always_comb begin
    beat_data = rd_data_i.data;
    if (con_split) begin
      for (int s = 0; s < 2; s++) begin
        beat_data[32*s+:32] = pair_q[64*s+32*con_half_q+:32];
        beat_data[32*(s+2)+:32] = rd_data_i.data[64*s+32*con_half_q+:32];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
    end else if (pair_take) begin
      pair_valid_q <= 1'b1;
    end else if (rd_data_ready_o && rd_data_valid_i) begin
      pair_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_take) pair_q <= rd_data_i.data;
  end

  assign con_available = !con_from_memory || (rd_data_valid_i && (!con_split || pair_valid_q));
  assign con_odd_row = con_row_q[0];
  assign con_clear = (int'(con_surface_q) >= Targets) ? 32'h0 :
      pass_i.target[TargetWidth'(con_surface_q)].clear_value[32*con_half_q+:32];
  assign pixel_first = con_beat_q << con_shift;

  // pixels of the beat, clear where they fall outside the target
  always_comb begin
    beat_pixels = '0;
    for (int k = 0; k < 8; k++) begin
      automatic logic [BeatWidth-1:0] column = pixel_first + BeatWidth'(k);
      automatic logic in_target = con_from_memory && (column < columns_q);
      for (int s = 0; s < SAMPLES; s++) begin
        automatic logic [31:0] value;
        unique case (con_shift)
          2'd0: value = beat_data[32*s+:32];
          2'd1:
          value = con_float ? rd_data_i.data[64*(k%2)+32*con_half_q+:32]
              : 32'(rd_data_i.data[64*(k%2)+16*s+:16]);
          2'd2: value = rd_data_i.data[32*(k%4)+:32];
          default: value = 32'(rd_data_i.data[16*k+:16]);
        endcase
        beat_pixels[k][s] = in_target ? value : con_clear;
      end
    end
  end

  // a quad word leaves on every second pixel of an odd row
  always_comb begin
    word_samples = '0;
    word_x = '0;
    if (con_shift != 2'd0) begin
      word_x = QuadWidth'((con_beat_q << (con_shift - 2'd1)) + BeatWidth'(con_part_q));
      word_samples[0] = first_row_q[{word_x, 1'b0}];
      word_samples[1] = first_row_q[{word_x, 1'b1}];
      word_samples[2] = beat_pixels[{con_part_q, 1'b0}];
      word_samples[3] = beat_pixels[{con_part_q, 1'b1}];
    end else begin
      word_x = QuadWidth'(con_beat_q >> 1);
      word_samples[0] = first_row_q[{word_x, 1'b0}];
      word_samples[1] = first_row_q[{word_x, 1'b1}];
      word_samples[2] = held_q;
      word_samples[3] = beat_pixels[0];
    end
  end

  assign con_emit = con_odd_row && ((con_shift != 2'd0) || con_beat_q[0]);
  assign con_last_part = (con_shift < 2'd2) || (con_part_q == 2'((1 << (con_shift - 2'd1)) - 1));
  assign con_step = con_active_q && con_available && (!con_emit || out_ready);
  assign con_beat_end = !con_odd_row || con_last_part;
  assign con_row_end = con_beat_end && (con_beat_q == con_row_beats - 1'b1);
  assign con_beat_done = con_step && con_beat_end;
  assign con_row_done = con_step && con_row_end;
  // The read data ready does not wait for its valid, to keep the input off the output.
  assign beat_ready = con_active_q && con_from_memory && (!con_split || pair_valid_q)
      && (!con_emit || out_ready) && con_beat_end;
  assign rd_data_ready_o = pair_ready || beat_ready;

  // read errors reach the log through the AXI master, and the data is written as it came
  logic unused_data;
  assign unused_data = ^{rd_data_i.last, rd_data_i.error, tile_q.last, tile_q.partial};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      con_active_q <= 1'b0;
      con_surface_q <= '0;
      con_half_q <= 1'b0;
      con_row_q <= '0;
      con_beat_q <= '0;
      con_part_q <= '0;
    end else begin
      if (accept && (todo != '0)) begin
        con_active_q <= 1'b1;
        con_surface_q <= next_surface(todo, '0, 1'b1);
        con_half_q <= 1'b0;
        con_row_q <= '0;
        con_beat_q <= '0;
        con_part_q <= '0;
      end else if (con_step) begin
        con_part_q <= (con_odd_row && !con_last_part) ? con_part_q + 1'b1 : '0;
        if (con_row_done) begin
          con_beat_q <= '0;
          if (con_row_q != RowWidth'(Tile - 1)) begin
            con_row_q <= con_row_q + 1'b1;
          end else if (!con_last_half) begin
            con_row_q  <= '0;
            con_half_q <= 1'b1;
          end else if (more_surfaces(todo_q, con_surface_q)) begin
            con_row_q <= '0;
            con_half_q <= 1'b0;
            con_surface_q <= next_surface(todo_q, con_surface_q, 1'b0);
          end else begin
            con_active_q <= 1'b0;
          end
        end else if (con_beat_done) begin
          con_beat_q <= con_beat_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (con_step && !con_odd_row) begin
      for (int k = 0; k < 8; k++) begin
        if (k < (1 << con_shift))
          first_row_q[pixel_first[TileWidth-1:0]+TileWidth'(k)] <= beat_pixels[k];
      end
    end
    if (con_step && con_odd_row && (con_shift == 2'd0) && !con_beat_q[0]) held_q <= beat_pixels[0];
  end

  // buffer writes
  // The words pass a skid buffer, so the buffer ports' ready does not reach the read data
  // ready of the same cycle.
  assign con_more = more_surfaces(todo_q, con_surface_q);
  assign out_last = con_row_end && (con_row_q == RowWidth'(Tile - 1)) && con_last_half && !con_more;
  assign out_in = '{
          depth: (int'(con_surface_q) >= Targets),
          target: TargetWidth'(con_surface_q),
          word: 8'({QuadWidth'(con_row_q >> 1), word_x}),
          half: con_half_q,
          last: out_last,
          samples: word_samples
      };

  fsn_skid #(
      .data_t(out_word_t)
  ) u_out (
      .clk_i,
      .rst_ni,
      .in_valid_i (con_active_q && con_available && con_emit),
      .in_ready_o (out_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_take),
      .out_data_o (out)
  );

  assign out_take = out.depth ? zbuf_ready_i : cbuf_ready_i;

  assign cbuf_valid_o = out_valid && !out.depth;
  assign cbuf_o = '{
          write: 1'b1,
          buffer: tile_q.buffer,
          target: 2'(out.target),
          upper: out.half,
          word: out.word,
          data: out.samples
      };

  // depth samples as stored, D24S8 keeps depth below its stencil
  always_comb begin
    zbuf_o = '0;
    zbuf_o.write = 1'b1;
    zbuf_o.buffer = tile_q.buffer;
    zbuf_o.word = out.word;
    for (int p = 0; p < 4; p++) begin
      for (int s = 0; s < SAMPLES; s++) begin
        automatic logic [31:0] stored = out.samples[p][s];
        if (pass_i.depth_format == DEPTH_D32F) begin
          zbuf_o.data[40*(4*p+s)+:40] = {8'h00, stored};
        end else begin
          zbuf_o.data[40*(4*p+s)+:40] = {stored[31:24], 8'h00, stored[23:0]};
        end
      end
    end
  end

  assign zbuf_valid_o = out_valid && out.depth;

  // done once the last word is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      todo_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (accept) begin
        todo_q <= todo;
        busy_q <= (todo != '0);
        done_q <= (todo == '0);
      end else if (out_valid && out.last && out_take) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  assign reload_done_o = done_q;
  assign idle_o = !busy_q && (gen_state_q == GEN_IDLE);

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cbuf_valid_o && !cbuf_ready_i |=> cbuf_valid_o && $stable(
      cbuf_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      zbuf_valid_o && !zbuf_ready_i |=> zbuf_valid_o && $stable(
      zbuf_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o |-> (13'(rd_req_o.addr[11:0]) + ((13'(rd_req_o.len) + 13'd1) << 4) <= 13'd4096));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_data_valid_i |-> busy_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> !reload_ready_o);

endmodule
