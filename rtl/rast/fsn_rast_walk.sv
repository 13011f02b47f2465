module fsn_rast_walk
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type setup_t = logic,
    parameter type tri_t = logic,
    localparam int unsigned GroupPx = (CFG.lanes == 4) ? 4 : 2,
    localparam int unsigned ColW = $clog2(CFG.tile_size / GroupPx)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic started_i,
    input logic adv_i,

    input logic setup_valid_i,
    input setup_t setup_i,
    output logic setup_ready_o,
    input fsn_render_state_t [STATE_SETS-1:0] rstate_i,
    input fsn_pass_t pass_i,

    // group stage output
    output logic issue_valid_o,
    output logic issue_marker_o,
    output logic [ColW-1:0] issue_col_o,
    output logic [ColW-1:0] issue_row_o,
    output tri_t issue_tri_o,

    output logic idle_o
);

  localparam int unsigned TileW = $clog2(CFG.tile_size);
  localparam int unsigned EdgeW = EDGE_W + 1;
  localparam int unsigned GroupPxW = $clog2(GroupPx);
  localparam int unsigned BlockPx = 8;
  localparam int unsigned GroupsSide = BlockPx / GroupPx;
  localparam int unsigned GroupsSideW = $clog2(GroupsSide);
  localparam int unsigned Groups = GroupsSide * GroupsSide;
  localparam int unsigned BlockW = ColW - GroupsSideW;
  localparam int unsigned GroupIdxW = $clog2(Groups);
  localparam int unsigned RectW = PIXEL_W + 3;
  localparam int unsigned Blocks = CFG.tile_size / BlockPx;
  localparam int unsigned BlockShift = SUBPIXEL_BITS + 3;
  localparam int unsigned GroupShift = SUBPIXEL_BITS + GroupPxW;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);

  typedef logic signed [RectW-1:0] rect_t;

  // a live block between the walk and the group stage
  typedef struct packed {
    logic marker;
    logic first;
    logic [Groups-1:0] mask;
    logic [BlockW-1:0] bx;
    logic [BlockW-1:0] by;
  } block_t;

  // load stage
  logic load_valid_q;
  setup_t load_q;
  tri_t load_tri;
  logic load_marker;
  rect_t load_lo_x;
  rect_t load_lo_y;
  rect_t load_hi_x;
  rect_t load_hi_y;
  logic [2:0][Blocks-1:0][EdgeW-1:0] load_reach_x;
  logic [2:0][Blocks-1:0][EdgeW-1:0] load_reach_y;

  always_comb begin
    fsn_rect_t viewport;
    fsn_rect_t scissor;
    logic scissor_enable;
    rect_t origin_x;
    rect_t origin_y;

    viewport = rstate_i[load_q.slot].viewport_rect;
    scissor = rstate_i[load_q.slot].scissor;
    scissor_enable = rstate_i[load_q.slot].scissor_enable;
    origin_x = rect_t'({load_q.tile.tile_x, TileW'(0)});
    origin_y = rect_t'({load_q.tile.tile_y, TileW'(0)});

    load_lo_x = rect_t'(load_q.box_x0);
    load_lo_y = rect_t'(load_q.box_y0);
    load_hi_x = rect_t'(load_q.box_x1);
    load_hi_y = rect_t'(load_q.box_y1);
    if (rect_t'(viewport.x0) - origin_x > load_lo_x) load_lo_x = rect_t'(viewport.x0) - origin_x;
    if (rect_t'(viewport.y0) - origin_y > load_lo_y) load_lo_y = rect_t'(viewport.y0) - origin_y;
    if (rect_t'(viewport.x1) - origin_x - 1 < load_hi_x)
      load_hi_x = rect_t'(viewport.x1) - origin_x - 1;
    if (rect_t'(viewport.y1) - origin_y - 1 < load_hi_y)
      load_hi_y = rect_t'(viewport.y1) - origin_y - 1;
    if (scissor_enable) begin
      if (rect_t'(scissor.x0) - origin_x > load_lo_x) load_lo_x = rect_t'(scissor.x0) - origin_x;
      if (rect_t'(scissor.y0) - origin_y > load_lo_y) load_lo_y = rect_t'(scissor.y0) - origin_y;
      if (rect_t'(scissor.x1) - origin_x - 1 < load_hi_x)
        load_hi_x = rect_t'(scissor.x1) - origin_x - 1;
      if (rect_t'(scissor.y1) - origin_y - 1 < load_hi_y)
        load_hi_y = rect_t'(scissor.y1) - origin_y - 1;
    end
    if (rect_t'(pass_i.width) - origin_x - 1 < load_hi_x)
      load_hi_x = rect_t'(pass_i.width) - origin_x - 1;
    if (rect_t'(pass_i.height) - origin_y - 1 < load_hi_y)
      load_hi_y = rect_t'(pass_i.height) - origin_y - 1;

    load_marker = (load_q.kind != RITEM_TRIANGLE);

    load_tri.kind = load_q.kind;
    load_tri.tile = load_q.tile;
    load_tri.edge_a = load_q.edge_a;
    load_tri.edge_b = load_q.edge_b;
    load_tri.edge_c = load_q.edge_c;
    load_tri.depth_c = load_q.depth_c;
    load_tri.depth_x = load_q.depth_x;
    load_tri.depth_y = load_q.depth_y;
    load_tri.interp_c = load_q.interp_c;
    load_tri.interp_x = load_q.interp_x;
    load_tri.interp_y = load_q.interp_y;
    load_tri.handle = load_q.handle;
    load_tri.front_facing = load_q.front_facing;
    load_tri.slot = load_q.slot;
    load_tri.draw_id = load_q.draw_id;
    load_tri.lo_x = TileW'(load_lo_x);
    load_tri.lo_y = TileW'(load_lo_y);
    load_tri.hi_x = TileW'(load_hi_x);
    load_tri.hi_y = TileW'(load_hi_y);
  end

  // Each edge is taken at the farthest sample of a group, which lies 32 subpixels in from the
  // group's near or far side by the sign of the gradient. Its x and y parts are formed for every
  // block column and row of the tile, for the walk to start at any block.
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      logic signed [EdgeW-1:0] a;
      logic signed [EdgeW-1:0] b;
      logic signed [EdgeW-1:0] far_x;
      logic signed [EdgeW-1:0] far_y;
      a = EdgeW'($signed(load_q.edge_a[i]));
      b = EdgeW'($signed(load_q.edge_b[i]));
      far_x = (a < 0) ? (a <<< 5) : (a <<< GroupShift) - (a <<< 5);
      far_y = (b < 0) ? (b <<< 5) : (b <<< GroupShift) - (b <<< 5);
      for (int k = 0; k < Blocks; k++) begin
        load_reach_x[i][k] = far_x + (EdgeW'(a * k) <<< BlockShift);
        load_reach_y[i][k] = far_y + (EdgeW'(b * k) <<< BlockShift);
      end
    end
  end

  // prepare stage, the first block of each item
  logic prep_valid_q;
  logic prep_empty_q;
  logic prep_marker_q;
  tri_t prep_tri_q;
  rect_t prep_lo_x_q;
  rect_t prep_lo_y_q;
  rect_t prep_hi_x_q;
  rect_t prep_hi_y_q;
  logic [2:0][Blocks-1:0][EdgeW-1:0] prep_reach_x_q;
  logic [2:0][Blocks-1:0][EdgeW-1:0] prep_reach_y_q;
  logic prep_skip;
  logic [BlockW-1:0] prep_bx;
  logic [BlockW-1:0] prep_by;
  logic [2:0][EdgeW-1:0] prep_base;
  logic [2:0][Groups-1:0][EdgeW-1:0] prep_offset;

  assign prep_skip = prep_empty_q || (prep_lo_x_q > prep_hi_x_q) || (prep_lo_y_q > prep_hi_y_q);
  assign prep_bx   = BlockW'(prep_tri_q.lo_x >> 3);
  assign prep_by   = BlockW'(prep_tri_q.lo_y >> 3);

  // edges at the first block, and the offset of each group within a block
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      logic signed [EdgeW-1:0] a;
      logic signed [EdgeW-1:0] b;
      a = EdgeW'($signed(prep_tri_q.edge_a[i]));
      b = EdgeW'($signed(prep_tri_q.edge_b[i]));
      prep_base[i] = EdgeW'($signed(prep_tri_q.edge_c[i])) + prep_reach_x_q[i][prep_bx] +
          prep_reach_y_q[i][prep_by];
      for (int g = 0; g < Groups; g++) begin
        prep_offset[i][g] = (EdgeW'(a * EdgeW'(g % GroupsSide)) <<< GroupShift) +
            (EdgeW'(b * EdgeW'(g / GroupsSide)) <<< GroupShift);
      end
    end
  end

  // walk stage, one 8x8 block per cycle
  // The edges are kept at the current block and at the first block of its row, and step by
  // one block at a time, so that a block's mask is one add per group away from registers.
  logic walk_valid_q;
  logic walk_marker_q;
  logic walk_first_q;
  logic walk_spent_q;
  logic walk_skip_q;
  tri_t walk_tri_q;
  logic [2:0][EdgeW-1:0] walk_base_q;
  logic [2:0][EdgeW-1:0] walk_row_base_q;
  logic [2:0][Groups-1:0][EdgeW-1:0] walk_offset_q;
  logic [BlockW-1:0] walk_bx_q;
  logic [BlockW-1:0] walk_by_q;
  logic [Groups-1:0] block_mask;
  logic walk_last_block;
  logic walk_row_end;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      logic [ColW-1:0] col;
      logic [ColW-1:0] row;
      logic [TileW:0] x0;
      logic [TileW:0] y0;
      logic live;
      col = {walk_bx_q, GroupsSideW'(g % GroupsSide)};
      row = {walk_by_q, GroupsSideW'(g / GroupsSide)};
      x0 = (TileW + 1)'(col) << GroupPxW;
      y0 = (TileW + 1)'(row) << GroupPxW;
      live = (x0 <= (TileW + 1)'(walk_tri_q.hi_x)) && (x0 + (TileW + 1)'(GroupPx - 1) >= (TileW + 1)'(walk_tri_q.lo_x)) &&
          (y0 <= (TileW + 1)'(walk_tri_q.hi_y)) && (y0 + (TileW + 1)'(GroupPx - 1) >= (TileW + 1)'(walk_tri_q.lo_y));
      for (int i = 0; i < 3; i++) begin
        logic [EdgeW-1:0] reach;
        reach = walk_base_q[i] + walk_offset_q[i][g];
        live &= !reach[EdgeW-1];
      end
      block_mask[g] = live;
    end
  end

  assign walk_row_end = (walk_bx_q == BlockW'(walk_tri_q.hi_x >> 3));
  assign walk_last_block = walk_row_end && (walk_by_q == BlockW'(walk_tri_q.hi_y >> 3));

  // group stage, one group of quads per cycle
  logic group_valid_q;
  logic group_marker_q;
  logic [Groups-1:0] group_mask_q;
  logic [BlockW-1:0] group_bx_q;
  logic [BlockW-1:0] group_by_q;
  tri_t group_tri_q;
  logic [GroupIdxW-1:0] group_pick_q;
  logic [Groups-1:0] group_rest;
  logic group_last;
  logic group_free;

  function automatic logic [GroupIdxW-1:0] lowest(logic [Groups-1:0] mask);
    lowest = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (mask[g]) lowest = GroupIdxW'(g);
    end
  endfunction

  assign group_rest = group_mask_q & ~(Groups'(1) << group_pick_q);
  assign group_last = (group_rest == '0);
  assign group_free = !group_valid_q || group_last;

  // block queue
  // The walk runs ahead of the group stage through a short queue, so that the empty blocks at the
  // end of one triangle and the start of the next are stepped over while the group stage still
  // issues. A block goes straight to the group stage when the queue is empty. The queue names
  // its triangle only by the first-block flag, because the walk keeps that triangle until the
  // group stage has taken its first block.
  block_t [QueueDepth-1:0] queue_q;
  logic [QueuePtrW-1:0] queue_rptr_q;
  logic [QueuePtrW-1:0] queue_wptr_q;
  logic [QueuePtrW:0] queue_count_q;
  logic queue_first_q;
  logic queue_valid;
  logic queue_full;
  block_t queue_head;
  block_t walk_block;
  logic walk_live;
  logic direct;
  logic queue_push;
  logic queue_pop;
  logic walk_handoff;
  logic walk_tri_free;

  assign queue_valid = (queue_count_q != '0);
  assign queue_full = (queue_count_q == (QueuePtrW + 1)'(QueueDepth));
  assign queue_head = queue_q[queue_rptr_q];

  assign walk_block = '{
          marker: walk_marker_q,
          first: walk_first_q,
          mask: walk_marker_q ? Groups'(1) : block_mask,
          bx: walk_bx_q,
          by: walk_by_q
      };

  assign walk_live = walk_valid_q && !walk_spent_q &&
      (walk_marker_q || (!walk_skip_q && (block_mask != '0)));
  assign queue_pop = queue_valid && group_free;
  assign direct = walk_live && !queue_valid && group_free;
  assign queue_push = walk_live && !direct && !queue_full;
  assign walk_handoff = direct || queue_push;

  // the walk moves to the next item only once no queued block needs its triangle
  assign walk_tri_free = !(queue_first_q && !(queue_pop && queue_head.first)) &&
      !(queue_push && walk_first_q);

  // stepping decisions
  logic walk_block_done;
  logic walk_end;
  logic walk_move;
  logic prep_free;

  always_comb begin
    walk_block_done = 1'b0;
    walk_end = 1'b0;
    walk_move = 1'b1;
    if (walk_valid_q) begin
      if (walk_spent_q) begin
        walk_move = walk_tri_free;
      end else if (walk_marker_q) begin
        walk_end  = walk_handoff;
        walk_move = walk_handoff && walk_tri_free;
      end else if (!walk_skip_q) begin
        walk_block_done = !walk_live || walk_handoff;
        walk_end = walk_block_done && walk_last_block;
        walk_move = walk_end && walk_tri_free;
      end
    end
  end

  assign prep_free = !prep_valid_q || walk_move;

  // input skid
  // Ready comes straight from a register, because it sets the stall of the whole setup unit.
  // An abort clears the skid, so ready is back a cycle after the abort starts, and whatever
  // is taken during the abort is dropped.
  logic   skid_valid_q;
  logic   skid_next;
  logic   ready_q;
  setup_t skid_q;
  logic   setup_fire;
  logic   load_take;
  logic   load_next_valid;
  setup_t load_next;

  assign setup_ready_o = ready_q;
  assign setup_fire = setup_valid_i && setup_ready_o;
  assign load_take = adv_i && (!load_valid_q || prep_free);
  assign load_next_valid = skid_valid_q || setup_fire;
  assign load_next = skid_valid_q ? skid_q : setup_i;

  always_comb begin
    skid_next = skid_valid_q;
    if (abort_i || load_take) begin
      skid_next = 1'b0;
    end else if (setup_fire) begin
      skid_next = 1'b1;
    end
  end

  // control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q       <= 1'b0;
      skid_valid_q  <= 1'b0;
      load_valid_q  <= 1'b0;
      prep_valid_q  <= 1'b0;
      walk_valid_q  <= 1'b0;
      walk_spent_q  <= 1'b0;
      group_valid_q <= 1'b0;
      queue_rptr_q  <= '0;
      queue_wptr_q  <= '0;
      queue_count_q <= '0;
      queue_first_q <= 1'b0;
    end else if (abort_i) begin
      ready_q       <= 1'b1;
      skid_valid_q  <= 1'b0;
      load_valid_q  <= 1'b0;
      prep_valid_q  <= 1'b0;
      walk_valid_q  <= 1'b0;
      walk_spent_q  <= 1'b0;
      group_valid_q <= 1'b0;
      queue_rptr_q  <= '0;
      queue_wptr_q  <= '0;
      queue_count_q <= '0;
      queue_first_q <= 1'b0;
    end else begin
      ready_q <= !skid_next;
      skid_valid_q <= skid_next;
      if (load_take) begin
        load_valid_q <= load_next_valid;
      end
      if (adv_i && prep_free) begin
        prep_valid_q <= load_valid_q;
      end
      if (adv_i && walk_move) begin
        walk_valid_q <= prep_valid_q;
        walk_spent_q <= 1'b0;
      end else if (adv_i && walk_end) begin
        walk_spent_q <= 1'b1;
      end
      if (adv_i && (direct || queue_pop)) begin
        group_valid_q <= 1'b1;
      end else if (adv_i && group_valid_q && group_last) begin
        group_valid_q <= 1'b0;
      end
      if (adv_i) begin
        if (queue_push) begin
          queue_wptr_q <= (queue_wptr_q == QueuePtrW'(QueueDepth - 1)) ? '0 : queue_wptr_q + 1'b1;
        end
        if (queue_pop) begin
          queue_rptr_q <= (queue_rptr_q == QueuePtrW'(QueueDepth - 1)) ? '0 : queue_rptr_q + 1'b1;
        end
        queue_count_q <= queue_count_q + (QueuePtrW + 1)'(queue_push) - (QueuePtrW + 1)'(queue_pop);
        if (queue_push && walk_first_q) begin
          queue_first_q <= 1'b1;
        end else if (queue_pop && queue_head.first) begin
          queue_first_q <= 1'b0;
        end
      end
    end
  end

  // datapath registers
  always_ff @(posedge clk_i) begin
    if (setup_fire && !load_take) begin
      skid_q <= setup_i;
    end
    if (load_take) begin
      load_q <= load_next;
    end

    if (adv_i && prep_free) begin
      prep_empty_q <= load_q.empty;
      prep_marker_q <= load_marker;
      prep_tri_q <= load_tri;
      prep_lo_x_q <= load_lo_x;
      prep_lo_y_q <= load_lo_y;
      prep_hi_x_q <= load_hi_x;
      prep_hi_y_q <= load_hi_y;
      prep_reach_x_q <= load_reach_x;
      prep_reach_y_q <= load_reach_y;
    end

    if (adv_i) begin
      if (walk_move) begin
        walk_first_q <= 1'b1;
        walk_marker_q <= prep_marker_q;
        walk_skip_q <= prep_skip;
        walk_tri_q <= prep_tri_q;
        walk_base_q <= prep_base;
        walk_row_base_q <= prep_base;
        walk_offset_q <= prep_offset;
        walk_bx_q <= prep_bx;
        walk_by_q <= prep_by;
      end else begin
        if (walk_handoff) begin
          walk_first_q <= 1'b0;
        end
        if (walk_block_done) begin
          for (int i = 0; i < 3; i++) begin
            if (walk_row_end) begin
              walk_base_q[i] <= walk_row_base_q[i] + (EdgeW'($signed(
                  walk_tri_q.edge_b[i]
              )) <<< BlockShift);
              walk_row_base_q[i] <= walk_row_base_q[i] + (EdgeW'($signed(
                  walk_tri_q.edge_b[i]
              )) <<< BlockShift);
            end else begin
              walk_base_q[i] <= walk_base_q[i] +
                  (EdgeW'($signed(walk_tri_q.edge_a[i])) <<< BlockShift);
            end
          end
          if (walk_row_end) begin
            walk_bx_q <= BlockW'(walk_tri_q.lo_x >> 3);
            walk_by_q <= walk_by_q + 1'b1;
          end else begin
            walk_bx_q <= walk_bx_q + 1'b1;
          end
        end
      end

      if (queue_push) begin
        queue_q[queue_wptr_q] <= walk_block;
      end

      if (queue_pop) begin
        group_marker_q <= queue_head.marker;
        group_mask_q <= queue_head.mask;
        group_pick_q <= lowest(queue_head.mask);
        group_bx_q <= queue_head.bx;
        group_by_q <= queue_head.by;
        if (queue_head.first) begin
          group_tri_q <= walk_tri_q;
        end
      end else if (direct) begin
        group_marker_q <= walk_block.marker;
        group_mask_q <= walk_block.mask;
        group_pick_q <= lowest(walk_block.mask);
        group_bx_q <= walk_bx_q;
        group_by_q <= walk_by_q;
        group_tri_q <= walk_tri_q;
      end else if (group_valid_q) begin
        group_mask_q <= group_rest;
        group_pick_q <= lowest(group_rest);
      end
    end
  end

  // The picked group goes to the lanes straight from the group stage. The pick is kept in a
  // register of its own, because the first lane stage multiplies the position by the gradients.
  assign issue_valid_o = group_valid_q;
  assign issue_marker_o = group_marker_q;
  assign issue_col_o = {group_bx_q, GroupsSideW'(group_pick_q % GroupsSide)};
  assign issue_row_o = {group_by_q, GroupsSideW'(group_pick_q / GroupsSide)};
  assign issue_tri_o = group_tri_q;
  assign idle_o = !skid_valid_q && !load_valid_q && !prep_valid_q && !walk_valid_q && !queue_valid &&
      !group_valid_q;

  logic unused_inputs;
  assign unused_inputs = ^{pass_i, group_tri_q.kind};

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !started_i |-> !setup_ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   setup_ready_o == (started_i && !skid_valid_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_valid_q |-> group_mask_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_first_q |-> queue_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> !queue_full);
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_valid_q |-> group_pick_q == lowest(
      group_mask_q
  ));

endmodule
