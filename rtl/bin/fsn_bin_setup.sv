module fsn_bin_setup
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type walk_t = logic,
    localparam int unsigned EdgeWidth = 56,
    localparam int unsigned TileIndexWidth = 18
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic hold_i,
    input logic start_i,

    input logic triangle_valid_i,
    input fsn_tri_t triangle_i,
    output logic triangle_ready_o,
    input fsn_state_t [STATE_SETS-1:0] state_i,
    input fsn_pass_t pass_i,

    output logic  draw_end_valid_o,
    output slot_t draw_end_slot_o,
    input  logic  draw_end_ready_i,

    output logic request_valid_o,
    output fsn_tri_t request_o,
    input logic request_ready_i,

    output logic  walk_valid_o,
    output walk_t walk_o,
    input  logic  walk_ready_i,

    output logic busy_o
);

  localparam int unsigned TileShift = $clog2(CFG.tile_size);
  localparam int unsigned GridShift = TileShift + 8;
  localparam int unsigned Stages = 7;
  localparam int unsigned RingWidth = $clog2(Stages + 1);
  localparam int unsigned CoordWidth = 27;
  localparam int unsigned HalfWidth = 14;

  // samples of the 4x pattern lie from 32 to 224 of each pixel, in 1/256 units
  localparam int unsigned SampleLow = 32;
  localparam int unsigned SampleSpanShift = 6;

  typedef logic signed [CoordWidth-1:0] coord_t;
  typedef logic signed [EdgeWidth-1:0] edge_t;
  typedef logic [TILE_POS_W:0] tile_pos_t;

  typedef struct packed {
    logic [PIXEL_W:0] clamp_x0;
    logic [PIXEL_W:0] clamp_y0;
    logic [PIXEL_W:0] clamp_x1;
    logic [PIXEL_W:0] clamp_y1;
    logic [TILE_POS_W:0] tiles_x;
    coord_t x_min;
    coord_t x_max;
    coord_t y_min;
    coord_t y_max;
    coord_t [2:0] dx;
    coord_t [2:0] dy;
    coord_t [2:0] px;
    coord_t [2:0] py;
  } first_t;

  typedef struct packed {
    logic empty;
    tile_pos_t tx0;
    tile_pos_t ty0;
    tile_pos_t tx1;
    tile_pos_t ty1;
    logic [TileIndexWidth-1:0] index;
  } range_t;

  typedef struct packed {
    range_t range;
    edge_t [3:0] low_x;
    edge_t [3:0] high_x;
    edge_t [3:0] low_y;
    edge_t [3:0] high_y;
  } product_t;

  typedef struct packed {
    fsn_item_e kind;
    slot_t slot;
    draw_id_t draw_id;
  } marker_t;

  logic advance;
  logic [Stages-1:0] valid_q;
  marker_t [Stages-1:0] marker_q;
  logic [RingWidth-1:0] ring_write_q;
  logic [RingWidth-1:0] ring_read;
  fsn_tri_t ring_data;
  first_t first_q;

  logic empty_q2;
  tile_pos_t tx0_q2;
  tile_pos_t ty0_q2;
  tile_pos_t tx1_q2;
  tile_pos_t ty1_q2;
  logic [TILE_POS_W:0] tiles_x_q2;
  coord_t [2:0] dx_q2;
  coord_t [2:0] dy_q2;
  coord_t [2:0] ex_q2;
  coord_t [2:0] ey_q2;
  coord_t ax_q2;
  coord_t ay_q2;

  product_t product_q3;
  coord_t [2:0] dx_q3;
  coord_t [2:0] dy_q3;

  range_t range_q4;
  edge_t [3:0] first_sum_q4;
  edge_t [3:0] second_sum_q4;
  coord_t [2:0] dx_q4;
  coord_t [2:0] dy_q4;

  edge_t [2:0] edge_q5;
  edge_t area_q5;
  range_t range_q5;
  coord_t [2:0] dx_q5;
  coord_t [2:0] dy_q5;

  edge_t [2:0] edge_q6;
  edge_t [2:0] offset_q6;
  edge_t [2:0] step_x_q6;
  edge_t [2:0] step_y_q6;
  logic zero_q6;
  range_t range_q6;

  walk_t walk_q7;
  logic zero_q7;
  logic out_valid;
  logic keep;
  logic is_triangle;
  logic pass_end_q;

  logic spare_valid_q;
  fsn_tri_t spare_q;
  logic triangle_valid;
  fsn_tri_t triangle;
  logic triangle_take;

  // the pipeline moves as a whole
  assign out_valid = valid_q[Stages-1];
  assign is_triangle = (marker_q[Stages-1].kind == ITEM_TRIANGLE);
  assign keep = is_triangle && !walk_q7.empty && !zero_q7;

  always_comb begin
    logic done;
    done = 1'b0;
    if (out_valid) begin
      case (marker_q[Stages-1].kind)
        ITEM_TRIANGLE: done = !keep || (request_ready_i && walk_ready_i);
        ITEM_PASS_END: done = walk_ready_i;
        ITEM_DRAW_END: done = draw_end_ready_i;
        default: done = 1'b1;
      endcase
    end
    advance = !out_valid || done;
  end

  assign triangle_take = (advance && !hold_i && !pass_end_q) || flush_i;

  // The input takes a triangle into a spare register when the pipeline cannot, so that
  // the ready of the port does not follow the manager's ready. Hold and the pass end still
  // stop the port at once.
  assign triangle_ready_o = (!spare_valid_q && !hold_i && !pass_end_q) || flush_i;
  assign triangle_valid = spare_valid_q || triangle_valid_i;
  assign triangle = spare_valid_q ? spare_q : triangle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spare_valid_q <= 1'b0;
    end else if (flush_i || triangle_take) begin
      spare_valid_q <= 1'b0;
    end else if (triangle_valid_i && triangle_ready_o) begin
      spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!spare_valid_q && !triangle_take) spare_q <= triangle_i;
  end

  assign request_valid_o = out_valid && keep && walk_ready_i && !flush_i;
  assign request_o = ring_data;
  assign walk_valid_o = out_valid && !flush_i &&
      ((keep && request_ready_i) || (marker_q[Stages-1].kind == ITEM_PASS_END));
  assign walk_o = walk_q7;
  assign draw_end_valid_o = out_valid && !flush_i && (marker_q[Stages-1].kind == ITEM_DRAW_END);
  assign draw_end_slot_o = marker_q[Stages-1].slot;

  // triangles after a pass end wait for the next pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_end_q <= 1'b0;
    end else if (flush_i || start_i) begin
      pass_end_q <= 1'b0;
    end else if (triangle_valid && triangle_take && triangle.kind == ITEM_PASS_END) begin
      pass_end_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-2:0], triangle_valid && triangle_take};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      marker_q <= {
        marker_q[Stages-2:0],
        marker_t'{kind: triangle.kind, slot: triangle.slot, draw_id: triangle.draw_id}
      };
    end
  end

  // The whole triangle waits beside the arithmetic in a RAM ring. Each advance writes one entry,
  // and the entry of the last stage is read every cycle, since the macro does not hold its output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_write_q <= '0;
    end else if (advance) begin
      ring_write_q <= ring_write_q + 1'b1;
    end
  end

  assign ring_read = ring_write_q - RingWidth'(advance ? Stages - 1 : Stages);

  fsn_ram_1r1w #(
      .WIDTH($bits(fsn_tri_t)),
      .DEPTH(2 ** RingWidth)
  ) u_ring (
      .clk_i,
      .rst_ni,
      .we_i   (advance),
      .waddr_i(ring_write_q),
      .wdata_i(triangle),
      .wmask_i(1'b1),
      .re_i   (1'b1),
      .raddr_i(ring_read),
      .rdata_o(ring_data)
  );

  // stage 1: deltas, bounds and the clamp rectangle
  always_ff @(posedge clk_i) begin
    if (advance) begin
      fsn_rect_t viewport;
      fsn_rect_t scissor;
      logic scissor_enable;
      logic [PIXEL_W:0] x0;
      logic [PIXEL_W:0] y0;
      logic [PIXEL_W:0] x1;
      logic [PIXEL_W:0] y1;
      coord_t [2:0] x;
      coord_t [2:0] y;
      viewport = state_i[triangle.slot].render.viewport_rect;
      scissor = state_i[triangle.slot].render.scissor;
      scissor_enable = state_i[triangle.slot].render.scissor_enable;
      x0 = viewport.x0;
      y0 = viewport.y0;
      x1 = (viewport.x1 < pass_i.width) ? viewport.x1 : pass_i.width;
      y1 = (viewport.y1 < pass_i.height) ? viewport.y1 : pass_i.height;
      if (scissor_enable) begin
        x0 = (scissor.x0 > x0) ? scissor.x0 : x0;
        y0 = (scissor.y0 > y0) ? scissor.y0 : y0;
        x1 = (scissor.x1 < x1) ? scissor.x1 : x1;
        y1 = (scissor.y1 < y1) ? scissor.y1 : y1;
      end
      for (int i = 0; i < 3; i++) begin
        x[i] = coord_t'(triangle.vertex[i].x);
        y[i] = coord_t'(triangle.vertex[i].y);
      end
      first_q.clamp_x0 <= x0;
      first_q.clamp_y0 <= y0;
      first_q.clamp_x1 <= x1;
      first_q.clamp_y1 <= y1;
      first_q.tiles_x <= (TILE_POS_W + 1)'((pass_i.width + (PIXEL_W + 1)'(CFG.tile_size - 1)) >> TileShift);
      first_q.x_min <= (x[0] < x[1]) ? ((x[0] < x[2]) ? x[0] : x[2]) : ((x[1] < x[2]) ? x[1] : x[2]);
      first_q.x_max <= (x[0] > x[1]) ? ((x[0] > x[2]) ? x[0] : x[2]) : ((x[1] > x[2]) ? x[1] : x[2]);
      first_q.y_min <= (y[0] < y[1]) ? ((y[0] < y[2]) ? y[0] : y[2]) : ((y[1] < y[2]) ? y[1] : y[2]);
      first_q.y_max <= (y[0] > y[1]) ? ((y[0] > y[2]) ? y[0] : y[2]) : ((y[1] > y[2]) ? y[1] : y[2]);
      for (int i = 0; i < 3; i++) begin
        first_q.dx[i] <= x[(i+1)%3] - x[i];
        first_q.dy[i] <= y[(i+1)%3] - y[i];
      end
      first_q.px <= x;
      first_q.py <= y;
    end
  end

  // stage 2: tile range and distances from the first tile corner
  always_ff @(posedge clk_i) begin
    if (advance) begin
      coord_t low_x;
      coord_t high_x;
      coord_t low_y;
      coord_t high_y;
      coord_t clamp_low_x;
      coord_t clamp_high_x;
      coord_t clamp_low_y;
      coord_t clamp_high_y;
      coord_t corner_x;
      coord_t corner_y;
      low_x = (first_q.x_min + coord_t'(SampleLow - 1)) >>> GridShift;
      high_x = (first_q.x_max - coord_t'(SampleLow)) >>> GridShift;
      low_y = (first_q.y_min + coord_t'(SampleLow - 1)) >>> GridShift;
      high_y = (first_q.y_max - coord_t'(SampleLow)) >>> GridShift;
      clamp_low_x = coord_t'(first_q.clamp_x0) >>> TileShift;
      clamp_low_y = coord_t'(first_q.clamp_y0) >>> TileShift;
      clamp_high_x = (coord_t'(first_q.clamp_x1) - coord_t'(1)) >>> TileShift;
      clamp_high_y = (coord_t'(first_q.clamp_y1) - coord_t'(1)) >>> TileShift;
      if (clamp_low_x > low_x) low_x = clamp_low_x;
      if (clamp_low_y > low_y) low_y = clamp_low_y;
      if (clamp_high_x < high_x) high_x = clamp_high_x;
      if (clamp_high_y < high_y) high_y = clamp_high_y;
      empty_q2 <= (first_q.clamp_x1 <= first_q.clamp_x0) || (first_q.clamp_y1 <= first_q.clamp_y0) ||
          (low_x > high_x) || (low_y > high_y);
      tx0_q2 <= tile_pos_t'(low_x);
      ty0_q2 <= tile_pos_t'(low_y);
      tx1_q2 <= tile_pos_t'(high_x);
      ty1_q2 <= tile_pos_t'(high_y);
      tiles_x_q2 <= first_q.tiles_x;
      corner_x = (low_x <<< GridShift) + coord_t'(SampleLow);
      corner_y = (low_y <<< GridShift) + coord_t'(SampleLow);
      for (int i = 0; i < 3; i++) begin
        ex_q2[i] <= corner_x - first_q.px[i];
        ey_q2[i] <= corner_y - first_q.py[i];
      end
      ax_q2 <= first_q.px[2] - first_q.px[0];
      ay_q2 <= first_q.py[2] - first_q.py[0];
      dx_q2 <= first_q.dx;
      dy_q2 <= first_q.dy;
    end
  end

  // stage 3: partial products, E_i = dx_i * ey_i - dy_i * ex_i and the area
  always_ff @(posedge clk_i) begin
    if (advance) begin
      coord_t [3:0] left_x;
      coord_t [3:0] right_x;
      coord_t [3:0] left_y;
      coord_t [3:0] right_y;
      for (int i = 0; i < 3; i++) begin
        left_x[i]  = dy_q2[i];
        right_x[i] = ex_q2[i];
        left_y[i]  = dx_q2[i];
        right_y[i] = ey_q2[i];
      end
      left_x[3]  = dy_q2[0];
      right_x[3] = ax_q2;
      left_y[3]  = dx_q2[0];
      right_y[3] = ay_q2;
      for (int i = 0; i < 4; i++) begin
        product_q3.low_x[i]  <= edge_t'(times_low(left_x[i], right_x[i][HalfWidth-1:0]));
        product_q3.high_x[i] <= edge_t'(times_high(left_x[i], right_x[i][CoordWidth-1:HalfWidth]));
        product_q3.low_y[i]  <= edge_t'(times_low(left_y[i], right_y[i][HalfWidth-1:0]));
        product_q3.high_y[i] <= edge_t'(times_high(left_y[i], right_y[i][CoordWidth-1:HalfWidth]));
      end
      product_q3.range.empty <= empty_q2;
      product_q3.range.tx0 <= tx0_q2;
      product_q3.range.ty0 <= ty0_q2;
      product_q3.range.tx1 <= tx1_q2;
      product_q3.range.ty1 <= ty1_q2;
      product_q3.range.index <= TileIndexWidth'(ty0_q2 * tiles_x_q2) + TileIndexWidth'(tx0_q2);
      dx_q3 <= dx_q2;
      dy_q3 <= dy_q2;
    end
  end

  // stage 4: products
  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int i = 0; i < 4; i++) begin
        first_sum_q4[i]  <= product_sum(product_q3.low_y[i], product_q3.high_y[i]);
        second_sum_q4[i] <= product_sum(product_q3.low_x[i], product_q3.high_x[i]);
      end
      range_q4 <= product_q3.range;
      dx_q4 <= dx_q3;
      dy_q4 <= dy_q3;
    end
  end

  // stage 5: edge values at the first corner and the doubled area
  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int i = 0; i < 3; i++) begin
        edge_q5[i] <= split_difference(first_sum_q4[i], second_sum_q4[i]);
      end
      area_q5 <= split_difference(first_sum_q4[3], second_sum_q4[3]);
      range_q5 <= range_q4;
      dx_q5 <= dx_q4;
      dy_q5 <= dy_q4;
    end
  end

  // stage 6: orientation, most-inside corner offsets and steps
  always_ff @(posedge clk_i) begin
    if (advance) begin
      logic  negative;
      edge_t a;
      edge_t b;
      edge_t offset;
      negative = area_q5[EdgeWidth-1];
      for (int i = 0; i < 3; i++) begin
        a = negative ? edge_t'(dy_q5[i]) : -edge_t'(dy_q5[i]);
        b = negative ? -edge_t'(dx_q5[i]) : edge_t'(dx_q5[i]);
        offset = '0;
        if (!a[EdgeWidth-1]) offset = offset + (a <<< GridShift) - (a <<< SampleSpanShift);
        if (!b[EdgeWidth-1]) offset = offset + (b <<< GridShift) - (b <<< SampleSpanShift);
        edge_q6[i]   <= negative ? -edge_q5[i] : edge_q5[i];
        offset_q6[i] <= offset;
        step_x_q6[i] <= a <<< GridShift;
        step_y_q6[i] <= b <<< GridShift;
      end
      zero_q6  <= (area_q5 == '0);
      range_q6 <= range_q5;
    end
  end

  // stage 7: walk descriptor
  always_ff @(posedge clk_i) begin
    if (advance) begin
      walk_q7 <= '0;
      zero_q7 <= zero_q6;
      walk_q7.pass_end <= (marker_q[Stages-2].kind == ITEM_PASS_END);
      walk_q7.empty <= range_q6.empty;
      walk_q7.tx0 <= range_q6.tx0[TILE_POS_W-1:0];
      walk_q7.ty0 <= range_q6.ty0[TILE_POS_W-1:0];
      walk_q7.tx1 <= range_q6.tx1[TILE_POS_W-1:0];
      walk_q7.ty1 <= range_q6.ty1[TILE_POS_W-1:0];
      walk_q7.index <= range_q6.index;
      walk_q7.draw_id <= marker_q[Stages-2].draw_id;
      for (int i = 0; i < 3; i++) begin
        walk_q7.edge_value[i] <= edge_q6[i] + offset_q6[i];
        walk_q7.step_x[i] <= step_x_q6[i];
        walk_q7.step_y[i] <= step_y_q6[i];
      end
    end
  end

  assign busy_o = (valid_q != '0) || spare_valid_q;

  // The partial products are summed as a carry-select pair of halves, because
  // one 42-bit adder left the stage without margin.
  localparam int unsigned SumLow = HalfWidth + (EdgeWidth - HalfWidth) / 2;
  localparam int unsigned SumHigh = EdgeWidth - SumLow;

  function automatic edge_t product_sum(edge_t low_product, edge_t high_product);
    edge_t shifted;
    logic [SumLow:0] low;
    logic [SumHigh-1:0] high;
    logic [SumHigh-1:0] high_carry;
    shifted = high_product <<< HalfWidth;
    low = {1'b0, low_product[SumLow-1:0]} + {1'b0, shifted[SumLow-1:0]};
    high = low_product[EdgeWidth-1:SumLow] + shifted[EdgeWidth-1:SumLow];
    high_carry = low_product[EdgeWidth-1:SumLow] + shifted[EdgeWidth-1:SumLow] + 1'b1;
    return {low[SumLow] ? high_carry : high, low[SumLow-1:0]};
  endfunction

  // The products are sized to their operands, as a product of the full edge width was
  // built as a wider multiplier than the stage has time for.
  localparam int unsigned LowWidth = CoordWidth + HalfWidth + 1;
  localparam int unsigned HighWidth = 2 * CoordWidth - HalfWidth;

  function automatic logic signed [LowWidth-1:0] times_low(coord_t left,
                                                           logic [HalfWidth-1:0] right);
    logic signed [HalfWidth:0] low;
    low = {1'b0, right};
    return LowWidth'(left) * LowWidth'(low);
  endfunction

  function automatic logic signed [HighWidth-1:0] times_high(
      coord_t left, logic signed [CoordWidth-HalfWidth-1:0] right);
    return HighWidth'(left) * HighWidth'(right);
  endfunction

  // difference of two sums as a carry-select pair of halves
  function automatic edge_t split_difference(edge_t minuend, edge_t subtrahend);
    edge_t inverted;
    logic [SumLow:0] low;
    logic [SumHigh-1:0] high;
    logic [SumHigh-1:0] high_carry;
    inverted = ~subtrahend;
    low = {1'b0, minuend[SumLow-1:0]} + {1'b0, inverted[SumLow-1:0]} + 1'b1;
    high = minuend[EdgeWidth-1:SumLow] + inverted[EdgeWidth-1:SumLow];
    high_carry = minuend[EdgeWidth-1:SumLow] + inverted[EdgeWidth-1:SumLow] + 1'b1;
    return {low[SumLow] ? high_carry : high, low[SumLow-1:0]};
  endfunction

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   request_valid_o && !request_ready_i && !flush_i |=> request_valid_o || flush_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   walk_valid_o && !walk_ready_i && !flush_i |=> walk_valid_o || flush_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   draw_end_valid_o && !draw_end_ready_i && !flush_i |=> draw_end_valid_o || flush_i);

endmodule
