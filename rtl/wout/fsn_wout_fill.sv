module fsn_wout_fill
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    localparam int unsigned Tile = CFG.tile_size,
    localparam int unsigned RowQuads = Tile / 2,
    localparam int unsigned QuadWidth = $clog2(Tile) - 1,
    localparam int unsigned EntryWidth = $clog2(4 * Tile)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic           start_i,
    input fsn_wout_pass_t pass_i,
    input logic           d32f_i,

    output logic          cbuf_req_valid_o,
    output fsn_cbuf_req_t cbuf_req_o,
    input  logic          cbuf_req_ready_i,
    input  logic          cbuf_rsp_valid_i,
    input  fsn_cbuf_rsp_t cbuf_rsp_i,
    output logic          zbuf_req_valid_o,
    output fsn_zbuf_req_t zbuf_req_o,
    input  logic          zbuf_req_ready_i,
    input  logic          zbuf_rsp_valid_i,
    input  fsn_zbuf_rsp_t zbuf_rsp_i,

    output logic [QuadWidth-1:0] clear_row_o,
    input  logic [ RowQuads-1:0] clear_flags_i,

    output logic [1:0][2*Tile-1:0] entry_written_o,
    input  logic [1:0]             slot_free_i,

    output logic                  ram_we_o,
    output logic [EntryWidth-1:0] ram_waddr_o,
    output logic [         255:0] ram_wdata_o,

    output logic idle_o
);

  localparam int unsigned BeatWidth = EntryWidth - 1;
  localparam int unsigned ColorLatency = 1;
  localparam int unsigned DepthLatency = 3;
  localparam int unsigned ResolveLatency = 15;
  localparam int unsigned MetaDepth = DepthLatency + ResolveLatency + 1;

  typedef logic [3:0][SAMPLES-1:0][31:0] quad_word_t;

  typedef struct packed {
    logic valid;
    logic [QuadWidth-1:0] quad;
    logic upper;
    logic slot;
    logic row_end;
    logic elided;
  } meta_t;

  // pass constants
  logic active_q;
  logic two_words;
  logic resolved;
  logic resolve_float;
  logic [QuadWidth:0] quad_rows;
  logic [QuadWidth:0] quads;
  logic [2:0] quad_cycles;
  logic [2:0] gap_cycles;

  assign two_words = !pass_i.depth && (pass_i.format == FMT_RGBA16F);
  assign resolved = !pass_i.per_sample;
  assign resolve_float = two_words && resolved;
  assign quad_rows = (QuadWidth + 1)'((pass_i.rows + 6'd1) >> 1);
  assign quads = (QuadWidth + 1)'((pass_i.columns + 6'd1) >> 1);
  assign quad_cycles = (pass_i.pixel_shift >= 3'd4) ? 3'(1 << (pass_i.pixel_shift - 3'd3))
      : (two_words ? 3'd2 : 3'd1);
  assign gap_cycles = quad_cycles - (two_words ? 3'd2 : 3'd1);

  // walk over quad rows, quads and words
  logic [QuadWidth-1:0] row_q;
  logic [QuadWidth-1:0] quad_q;
  logic upper_q;
  logic [2:0] gap_q;
  logic started_q;
  logic [RowQuads-1:0] flags_q;
  logic [1:0] owned_q;
  logic [1:0][2*Tile-1:0] written_q;
  logic slot;
  logic next_slot;
  logic last_word;
  logic last_quad;
  logic last_row;
  logic elide;
  logic want;
  logic issue;
  logic port_ready;
  logic begin_row;
  logic begin_next;
  logic lookup_valid_q;
  logic [QuadWidth-1:0] lookup_row_q;
  logic flags_match;

  assign slot = row_q[0];
  assign next_slot = !row_q[0];
  assign last_word = !two_words || upper_q;
  assign last_quad = (QuadWidth + 1)'(quad_q) == quads - 1'b1;
  assign last_row = (QuadWidth + 1)'(row_q) == quad_rows - 1'b1;
  assign elide = !pass_i.depth && flags_q[quad_q];
  assign want = active_q && started_q && (gap_q == '0);
  assign port_ready = pass_i.depth ? zbuf_req_ready_i : cbuf_req_ready_i;
  assign issue = want && (elide || port_ready);
  assign begin_row = active_q && !started_q && !owned_q[slot] && flags_match;
  assign begin_next = issue && last_word && last_quad && !last_row && !owned_q[next_slot] &&
      flags_match;
  assign clear_row_o = started_q ? row_q + 1'b1 : row_q;

  // The colour back end answers the clear flags of the row asked for a cycle earlier, so a
  // row begins only once the row asked for has stood for a cycle. The walk returns to row 0
  // at the end of a pass, so the first row of the next pass is asked for before its start.
  assign flags_match = lookup_valid_q && (lookup_row_q == clear_row_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      lookup_row_q   <= '0;
    end else begin
      lookup_valid_q <= start_i || active_q;
      lookup_row_q   <= clear_row_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      row_q <= '0;
      quad_q <= '0;
      upper_q <= 1'b0;
      gap_q <= '0;
      started_q <= 1'b0;
      flags_q <= '0;
      owned_q <= '0;
    end else begin
      owned_q <= owned_q & ~slot_free_i;
      if (gap_q != '0) gap_q <= gap_q - 1'b1;

      if (start_i) begin
        active_q <= 1'b1;
        row_q <= '0;
        quad_q <= '0;
        upper_q <= 1'b0;
        gap_q <= '0;
        started_q <= 1'b0;
      end else if (begin_row) begin
        started_q <= 1'b1;
        flags_q <= clear_flags_i;
        owned_q[slot] <= 1'b1;
      end else if (issue) begin
        upper_q <= two_words && !upper_q;
        if (last_word) begin
          gap_q  <= gap_cycles;
          quad_q <= last_quad ? '0 : quad_q + 1'b1;
        end
        if (last_word && last_quad) begin
          if (last_row) begin
            active_q <= 1'b0;
            started_q <= 1'b0;
            row_q <= '0;
          end else begin
            row_q <= row_q + 1'b1;
            started_q <= begin_next;
            if (begin_next) begin
              flags_q <= clear_flags_i;
              owned_q[next_slot] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // tile buffer reads
  assign cbuf_req_valid_o = want && !pass_i.depth && !elide;
  assign cbuf_req_o = '{
          write: 1'b0,
          buffer: pass_i.buffer,
          target: pass_i.target,
          upper: upper_q,
          word: 8'({row_q, quad_q}),
          data: '0
      };
  assign zbuf_req_valid_o = want && pass_i.depth;
  assign zbuf_req_o = '{
          write: 1'b0,
          buffer: pass_i.buffer,
          word: 8'({row_q, quad_q}),
          data: '0
      };

  // quad context down to the response and past the resolve
  meta_t issued;
  meta_t [MetaDepth-1:0] meta_q;
  meta_t response_meta;
  int unsigned meta_used;

  // an entry is dropped past the tap that the pass uses
  always_comb begin
    meta_used = ColorLatency;
    if (pass_i.depth) meta_used = DepthLatency;
    if (resolve_float) meta_used = ColorLatency + ResolveLatency;
  end

  assign issued = '{
          valid: issue,
          quad: quad_q,
          upper: upper_q,
          slot: slot,
          row_end: last_quad && last_word,
          elided: elide
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
    end else begin
      meta_q <= {meta_q[MetaDepth-2:0], issued};
      for (int k = 0; k < MetaDepth; k++) if (k >= meta_used) meta_q[k].valid <= 1'b0;
    end
  end

  assign response_meta = pass_i.depth ? meta_q[DepthLatency-1] : meta_q[ColorLatency-1];

  // response word, the clear value stands in for an elided read
  quad_word_t word;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      for (int s = 0; s < SAMPLES; s++) begin
        automatic logic [39:0] stored = zbuf_rsp_i.data[40*(4*p+s)+:40];
        if (pass_i.depth) begin
          word[p][s] = d32f_i ? stored[31:0] : {stored[39:32], stored[23:0]};
        end else if (response_meta.elided) begin
          word[p][s] = response_meta.upper ? pass_i.clear_value[63:32] : pass_i.clear_value[31:0];
        end else begin
          word[p][s] = cbuf_rsp_i.data[128*p+32*s+:32];
        end
      end
    end
  end

  // fixed-point resolve and sample packing
  logic fixed_valid_q;
  logic [3:0][127:0] fixed_q;
  meta_t fixed_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fixed_valid_q <= 1'b0;
    end else begin
      fixed_valid_q <= response_meta.valid && !resolve_float;
    end
  end

  always_ff @(posedge clk_i) begin
    if (response_meta.valid && !resolve_float) begin
      fixed_meta_q <= response_meta;
      for (int p = 0; p < 4; p++) begin
        fixed_q[p] <= '0;
        if (resolved) begin
          fixed_q[p][31:0] <= resolve_fixed(pass_i.format, word[p]);
        end else if (!pass_i.depth && (pass_i.format == FMT_RGB565)) begin
          for (int s = 0; s < SAMPLES; s++) fixed_q[p][16*s+:16] <= word[p][s][15:0];
        end else begin
          fixed_q[p] <= word[p];
        end
      end
    end
  end

  // binary16 resolve
  logic float_valid;
  logic [3:0][31:0] float_pixels;

  fsn_wout_resolve u_resolve (
      .clk_i,
      .rst_ni,
      .valid_i (response_meta.valid && resolve_float),
      .word_i  (word),
      .valid_o (float_valid),
      .pixels_o(float_pixels)
  );

  // converted word
  logic converted_valid;
  meta_t converted_meta;
  logic [3:0][127:0] converted;

  assign converted_meta  = resolve_float ? meta_q[ColorLatency+ResolveLatency-1] : fixed_meta_q;
  assign converted_valid = resolve_float ? float_valid : fixed_valid_q;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      converted[p] = resolve_float ? 128'(float_pixels[p]) : fixed_q[p];
    end
  end

  logic unused_meta;
  assign unused_meta = ^{converted_meta.valid, converted_meta.elided};

  // both words of an RGBA16F quad
  logic [3:0][127:0] lower_q;
  logic quad_valid;
  logic [3:0][255:0] pixel_bytes;
  logic [1:0][511:0] row_bytes;

  always_ff @(posedge clk_i) begin
    if (converted_valid && two_words && !converted_meta.upper) lower_q <= converted;
  end

  assign quad_valid = converted_valid && (!two_words || converted_meta.upper);

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      pixel_bytes[p] = 256'(converted[p]);
      if (two_words && resolved) begin
        pixel_bytes[p] = 256'({converted[p][31:0], lower_q[p][31:0]});
      end else if (two_words) begin
        for (int s = 0; s < SAMPLES; s++) begin
          pixel_bytes[p][64*s+:64] = {converted[p][32*s+:32], lower_q[p][32*s+:32]};
        end
      end
    end
    for (int dy = 0; dy < 2; dy++) begin
      row_bytes[dy] = 512'(pixel_bytes[2*dy]) | (512'(pixel_bytes[2*dy+1]) << (8 << pass_i.pixel_shift));
    end
  end

  // packing into row store entries, one entry a cycle
  logic [1:0][127:0] gather_q;
  logic [1:0][127:0] gathered;
  logic [1:0][511:0] spread_q;
  logic [1:0] spread_left_q;
  logic [1:0] spread_part_q;
  logic [BeatWidth-1:0] spread_beat_q;
  logic spread_slot_q;
  logic [2:0] per_entry_shift;
  logic [1:0] quad_in_entry;
  logic [2:0] entry_shift;
  logic gather_write;

  assign per_entry_shift = 3'd3 - pass_i.pixel_shift;
  assign quad_in_entry = 2'(converted_meta.quad & QuadWidth'((1 << per_entry_shift) - 1));
  assign entry_shift = pass_i.pixel_shift - 3'd3;

  always_comb begin
    for (int dy = 0; dy < 2; dy++) begin
      gathered[dy] = gather_q[dy]
          | (128'(row_bytes[dy]) << ((16 << pass_i.pixel_shift) * int'(quad_in_entry)));
    end
  end

  assign gather_write = quad_valid && (pass_i.pixel_shift < 3'd3)
      && ((quad_in_entry == 2'((1 << per_entry_shift) - 1)) || converted_meta.row_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_q <= '0;
      spread_left_q <= '0;
      spread_part_q <= '0;
      spread_beat_q <= '0;
      spread_slot_q <= 1'b0;
      written_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) if (slot_free_i[s]) written_q[s] <= '0;
      if (ram_we_o) written_q[ram_waddr_o[EntryWidth-1]][ram_waddr_o[BeatWidth-1:0]] <= 1'b1;

      if (quad_valid && (pass_i.pixel_shift < 3'd3)) gather_q <= gather_write ? '0 : gathered;

      if (quad_valid && (pass_i.pixel_shift > 3'd3)) begin
        spread_left_q <= 2'((1 << entry_shift) - 1);
        spread_part_q <= 2'd1;
        spread_beat_q <= BeatWidth'(converted_meta.quad) << entry_shift;
        spread_slot_q <= converted_meta.slot;
      end else if (spread_left_q != '0) begin
        spread_left_q <= spread_left_q - 1'b1;
        spread_part_q <= spread_part_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (quad_valid && (pass_i.pixel_shift > 3'd3)) spread_q <= row_bytes;
  end

  // The second pixel of the last quad past an odd column count has no beat in the row, so it is
  // not written. Its written flag would outlive the release of the slot and let the next pass
  // read that entry ahead of its fill.
  logic spread_in_row;

  assign spread_in_row = (7'(spread_beat_q) + 7'(spread_part_q)) < pass_i.row_beats;

  always_comb begin
    ram_we_o = 1'b0;
    ram_waddr_o = '0;
    ram_wdata_o = '0;
    if (spread_left_q != '0) begin
      ram_we_o = spread_in_row;
      ram_waddr_o = {spread_slot_q, spread_beat_q + BeatWidth'(spread_part_q)};
      ram_wdata_o = {spread_q[1][128*spread_part_q+:128], spread_q[0][128*spread_part_q+:128]};
    end else if (gather_write) begin
      ram_we_o = 1'b1;
      ram_waddr_o = {converted_meta.slot, BeatWidth'(converted_meta.quad >> per_entry_shift)};
      ram_wdata_o = {gathered[1], gathered[0]};
    end else if (quad_valid && (pass_i.pixel_shift >= 3'd3)) begin
      ram_we_o = 1'b1;
      ram_waddr_o = {converted_meta.slot, BeatWidth'(converted_meta.quad) << entry_shift};
      ram_wdata_o = {row_bytes[1][127:0], row_bytes[0][127:0]};
    end
  end

  assign entry_written_o = written_q;
  logic [MetaDepth-1:0] meta_valid;

  for (genvar k = 0; k < MetaDepth; k++) begin : g_meta_valid
    assign meta_valid[k] = meta_q[k].valid;
  end

  assign idle_o = !active_q && (meta_valid == '0) && !fixed_valid_q && (spread_left_q == '0);

  // rounded mean of one channel over four samples
  function automatic logic [9:0] channel_mean(logic [SAMPLES-1:0][31:0] pixel, int unsigned lsb,
                                              int unsigned bits);
    logic [11:0] sum;
    logic [ 9:0] field_mask;
    field_mask = 10'((1 << bits) - 1);
    sum = 12'd2;
    for (int s = 0; s < SAMPLES; s++) sum += 12'(10'(pixel[s] >> lsb) & field_mask);
    return 10'(sum >> 2);
  endfunction

  function automatic logic [31:0] resolve_fixed(fsn_color_format_e format,
                                                logic [SAMPLES-1:0][31:0] pixel);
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
      meta_q[ColorLatency-1].valid && !pass_i.depth && !meta_q[ColorLatency-1].elided |-> cbuf_rsp_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cbuf_rsp_valid_i |-> meta_q[ColorLatency-1].valid && !meta_q[ColorLatency-1].elided);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      zbuf_rsp_valid_i |-> meta_q[DepthLatency-1].valid && pass_i.depth);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      meta_q[DepthLatency-1].valid && pass_i.depth |-> zbuf_rsp_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      float_valid |-> meta_q[ColorLatency+ResolveLatency-1].valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quad_valid && (pass_i.pixel_shift > 3'd3) |-> (spread_left_q == '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (written_q == '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_we_o |-> (7'(ram_waddr_o[BeatWidth-1:0]) < pass_i.row_beats));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cbuf_req_valid_o && !cbuf_req_ready_i |=> cbuf_req_valid_o && $stable(
      cbuf_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      zbuf_req_valid_o && !zbuf_req_ready_i |=> zbuf_req_valid_o && $stable(
      zbuf_req_o
  ));

endmodule
