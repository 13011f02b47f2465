module fsn_bin_walk
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type walk_t = logic,
    parameter type visit_t = logic,
    localparam int unsigned EdgeWidth = 56,
    localparam int unsigned TileIndexWidth = 18
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic halt_i,
    input logic resume_i,
    input fsn_pass_t pass_i,

    input  logic  walk_valid_i,
    input  walk_t walk_i,
    output logic  walk_ready_o,

    input logic answer_valid_i,
    input logic answer_fail_i,

    output logic   visit_valid_o,
    output visit_t visit_o,
    input  logic   visit_ready_i,

    output logic busy_o
);

  localparam int unsigned TileShift = $clog2(CFG.tile_size);
  localparam logic [1:0] VisitTile = 2'd0;
  localparam logic [1:0] VisitPassEnd = 2'd1;
  localparam logic [1:0] VisitFail = 2'd2;

  typedef logic signed [EdgeWidth-1:0] edge_t;

  logic active_q;
  logic halted_q;
  logic [TILE_POS_W-1:0] tx_q;
  logic [TILE_POS_W-1:0] ty_q;
  logic [TILE_POS_W-1:0] tx0_q;
  logic [TILE_POS_W-1:0] tx1_q;
  logic [TILE_POS_W-1:0] ty1_q;
  logic [TileIndexWidth-1:0] index_q;
  logic [TileIndexWidth-1:0] row_index_q;
  edge_t [2:0] edge_q;
  edge_t [2:0] row_edge_q;
  edge_t [2:0] step_x_q;
  edge_t [2:0] step_y_q;
  logic [$bits(walk_i.tag)-1:0] tag_q;
  draw_id_t draw_q;

  logic [TileIndexWidth-1:0] tiles_x;
  logic in_triangle;
  logic last_tile;
  logic step;
  logic load;
  logic head_pass_end;
  logic head_ready;
  logic head_marker;
  logic take;
  logic marker;
  logic tile_offer;
  logic tile_offered_q;
  logic marker_offered_q;
  logic marker_stale_q;

  assign tiles_x = (TileIndexWidth'(pass_i.width) + TileIndexWidth'(CFG.tile_size - 1)) >> TileShift;
  assign in_triangle = !edge_q[0][EdgeWidth-1] && !edge_q[1][EdgeWidth-1] && !edge_q[2][EdgeWidth-1];
  assign last_tile = (tx_q == tx1_q) && (ty_q == ty1_q);

  // one candidate tile a cycle, and an offered visit stays offered until taken
  // a halt pauses the walk where it is, so that it can resume after a partial render
  assign tile_offer = active_q && in_triangle && (tile_offered_q || (!halt_i && !flush_i));
  assign step = active_q && (tile_offer ? visit_ready_i : (!halt_i && !flush_i));

  assign head_pass_end = walk_valid_i && walk_i.pass_end;
  assign head_ready = walk_valid_i && (walk_i.pass_end || answer_valid_i);
  assign head_marker = head_pass_end || (walk_valid_i && answer_valid_i && answer_fail_i);
  assign take = !halted_q && !halt_i && !flush_i && !marker_offered_q && head_ready &&
      (!active_q || (step && last_tile));
  assign load = take && !head_marker;
  assign marker = marker_offered_q || (take && head_marker && !tile_offer);

  always_comb begin
    visit_valid_o = 1'b0;
    visit_o = '0;
    visit_o.tag = tag_q;
    visit_o.draw_id = draw_q;
    visit_o.tile = index_q;
    visit_o.kind = VisitTile;
    if (tile_offer) begin
      visit_valid_o = 1'b1;
    end else if (marker) begin
      visit_valid_o = 1'b1;
      visit_o.kind = head_pass_end ? VisitPassEnd : VisitFail;
      visit_o.tag = walk_i.tag;
      visit_o.tile = walk_i.index;
      visit_o.draw_id = walk_i.draw_id;
    end
  end

  // a failed triangle stays at the head, to be walked once its reservation is made again
  assign walk_ready_o = (flush_i && !marker) || load || (marker && head_pass_end && visit_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_offered_q   <= 1'b0;
      marker_offered_q <= 1'b0;
      marker_stale_q   <= 1'b0;
    end else begin
      tile_offered_q   <= tile_offer && !visit_ready_i;
      marker_offered_q <= marker && !visit_ready_i;
      marker_stale_q   <= marker && !visit_ready_i && (marker_stale_q || resume_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      halted_q <= 1'b0;
    end else begin
      if (flush_i && !tile_offer) begin
        active_q <= 1'b0;
      end else if (flush_i && !in_triangle) begin
        active_q <= 1'b0;
      end else if (load) begin
        active_q <= !walk_i.empty;
      end else if (step && (last_tile || flush_i)) begin
        active_q <= 1'b0;
      end
      // a failure marker still offered at a resume belongs to the released pool, and the
      // walk goes on once it is taken, with the answer of the replay
      if (flush_i || resume_i) begin
        halted_q <= 1'b0;
      end else if (marker && visit_ready_i && !head_pass_end && !marker_stale_q) begin
        halted_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      tx_q <= walk_i.tx0;
      ty_q <= walk_i.ty0;
      tx0_q <= walk_i.tx0;
      tx1_q <= walk_i.tx1;
      ty1_q <= walk_i.ty1;
      index_q <= walk_i.index;
      row_index_q <= walk_i.index;
      edge_q <= walk_i.edge_value;
      row_edge_q <= walk_i.edge_value;
      step_x_q <= walk_i.step_x;
      step_y_q <= walk_i.step_y;
      tag_q <= walk_i.tag;
      draw_q <= walk_i.draw_id;
    end else if (step && !last_tile) begin
      if (tx_q == tx1_q) begin
        tx_q <= tx0_q;
        ty_q <= ty_q + 1'b1;
        index_q <= row_index_q + tiles_x;
        row_index_q <= row_index_q + tiles_x;
        for (int i = 0; i < 3; i++) begin
          edge_q[i] <= edge_step(row_edge_q[i], step_y_q[i]);
          row_edge_q[i] <= edge_step(row_edge_q[i], step_y_q[i]);
        end
      end else begin
        tx_q <= tx_q + 1'b1;
        index_q <= index_q + 1'b1;
        for (int i = 0; i < 3; i++) begin
          edge_q[i] <= edge_step(edge_q[i], step_x_q[i]);
        end
      end
    end
  end

  assign busy_o = active_q;

  // Edges step as carry-select sums of two halves, because one 56-bit adder
  // missed the clock and the walk steps a tile every cycle.
  localparam int unsigned EdgeLow = EdgeWidth / 2;
  localparam int unsigned EdgeHigh = EdgeWidth - EdgeLow;

  function automatic edge_t edge_step(edge_t value, edge_t delta);
    logic [EdgeLow:0] low;
    logic [EdgeHigh-1:0] high;
    logic [EdgeHigh-1:0] high_carry;
    low = {1'b0, value[EdgeLow-1:0]} + {1'b0, delta[EdgeLow-1:0]};
    high = value[EdgeWidth-1:EdgeLow] + delta[EdgeWidth-1:EdgeLow];
    high_carry = value[EdgeWidth-1:EdgeLow] + delta[EdgeWidth-1:EdgeLow] + 1'b1;
    return {low[EdgeLow] ? high_carry : high, low[EdgeLow-1:0]};
  endfunction

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !answer_fail_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |-> tx_q <= tx1_q && ty_q <= ty1_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   visit_valid_o && !visit_ready_i |=> visit_valid_o && $stable(
      visit_o
  ));

endmodule
