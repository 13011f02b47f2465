module fsn_clip_poly
  import fsn_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   abort_i,
    input  logic                   job_valid_i,
    input  fsn_clip_pos_t    [2:0] job_pos_i,
    output logic                   job_done_o,
    input  f32_t                   guard_x_i,
    input  f32_t                   guard_y_i,
    input  fsn_cull_e              cull_i,
    input  logic                   front_ccw_i,
    output logic                   inject_valid_o,
    output fsn_clip_pos_t    [2:0] inject_pos_o,
    input  logic                   inject_ready_i,
    input  logic                   project_valid_i,
    input  fix_t             [2:0] project_x_i,
    input  fix_t             [2:0] project_y_i,
    input  f32_t             [2:0] project_z_i,
    input  f32_t             [2:0] project_inv_w_i,
    output logic                   out_valid_o,
    output fsn_snap_vertex_t [2:0] out_vertex_o,
    output logic                   out_front_o,
    output logic                   out_last_o,
    output logic                   out_empty_o,
    input  logic                   out_ready_i,
    output logic                   culled_degenerate_o,
    output logic                   culled_facing_o,
    output logic                   idle_o
);

  localparam int unsigned MaxVertices = 9;
  localparam int unsigned IndexWidth = 4;
  localparam int unsigned Slots = 2 ** IndexWidth;
  localparam int unsigned Planes = 6;
  localparam int unsigned MulLatency = 5;
  localparam int unsigned DrainCycles = 48;
  localparam f32_t One = 32'h3f80_0000;

  typedef logic [IndexWidth-1:0] index_t;
  typedef fix_t [1:0] point_t;

  typedef struct packed {
    f32_t x;
    f32_t y;
    f32_t z;
    f32_t w;
    f32_t [1:0] bary;
  } clip_vertex_t;

  typedef struct packed {
    fsn_snap_vertex_t [2:0] vertex;
    logic front;
    logic last;
    logic empty;
  } out_t;

  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_DISTANCE,
    STATE_DECIDE,
    STATE_WALK,
    STATE_CUT,
    STATE_CHECK,
    STATE_PROJECT,
    STATE_COMPACT,
    STATE_TRIANGLES,
    STATE_CULL,
    STATE_DRAIN
  } state_e;

  function automatic logic is_inside(f32_t value);
    return !value[31] || (value[30:0] == '0);
  endfunction

  state_e state_q;
  logic side_q;
  index_t count_q;
  index_t out_count_q;
  logic overflow_q;
  logic [2:0] plane_q;
  index_t index_q;
  index_t received_q;
  clip_vertex_t [1:0][MaxVertices-1:0] polygon_q;
  f32_t [MaxVertices-1:0] distance_q;
  logic [5:0] drain_q;

  clip_vertex_t [MaxVertices-1:0] current;
  fsn_clip_pos_t vertex;

  clip_vertex_t indexed;

  assign current = polygon_q[side_q];
  assign vertex  = '{x: indexed.x, y: indexed.y, z: indexed.z, w: indexed.w};

  fsn_clip_pick #(
      .element_t(clip_vertex_t),
      .COUNT    (MaxVertices),
      .INDEX_W  (IndexWidth)
  ) u_indexed (
      .list_i   (current),
      .index_i  (index_q),
      .element_o(indexed)
  );

  // plane distances
  logic distance_issue;
  logic distance_valid;
  f32_t distance;

  assign distance_issue = (state_q == STATE_DISTANCE) && (index_q < count_q) && !abort_i;

  fsn_clip_plane #(
      .MUL_LATENCY(MulLatency)
  ) u_plane (
      .clk_i,
      .rst_ni,
      .valid_i   (distance_issue && (plane_q != '0)),
      .plane_i   (plane_q),
      .vertex_i  (vertex),
      .guard_x_i,
      .guard_y_i,
      .valid_o   (distance_valid),
      .distance_o(distance)
  );

  // inside flags of the current polygon
  logic [MaxVertices-1:0] on_inside;
  logic [Slots-1:0] inside_flags;
  logic [MaxVertices-1:0] counted;
  logic all_inside;
  logic none_inside;

  always_comb begin
    for (int i = 0; i < MaxVertices; i++) begin
      counted[i]   = (index_t'(i) < count_q);
      on_inside[i] = is_inside(distance_q[i]);
    end
    inside_flags = Slots'(on_inside);
    all_inside   = ((on_inside | ~counted) == '1);
    none_inside  = ((on_inside & counted) == '0);
  end

  // Each cut starts from the endpoint whose distance is smaller in magnitude, the inside one on a
  // tie, so that a far endpoint cannot swamp a near one in the rounding. It starts from the inside
  // one when either distance reaches 2^127, where their difference can overflow. The choice is
  // registered per edge while the polygon waits in STATE_DECIDE.
  logic [MaxVertices-1:0] starts_next_q;
  logic [MaxVertices-1:0] starts_first_q;
  logic [MaxVertices-1:0] starts_next;
  logic [MaxVertices-1:0] starts_first;

  always_comb begin
    for (int i = 0; i < MaxVertices; i++) begin
      logic [30:0] magnitude;
      logic [30:0] next_magnitude;
      logic [30:0] first_magnitude;
      logic huge;
      logic next_huge;
      logic first_huge;
      magnitude = distance_q[i][30:0];
      next_magnitude = distance_q[(i+1)%MaxVertices][30:0];
      first_magnitude = distance_q[0][30:0];
      huge = &magnitude[30:24];
      next_huge = &next_magnitude[30:24];
      first_huge = &first_magnitude[30:24];
      starts_next[i] = (huge || next_huge) ? on_inside[i]
                       : (magnitude < next_magnitude)
                         || (magnitude == next_magnitude && on_inside[i]);
      starts_first[i] = (huge || first_huge) ? on_inside[i]
                        : (magnitude < first_magnitude)
                          || (magnitude == first_magnitude && on_inside[i]);
    end
  end

  // edge walk
  index_t next_index;
  logic edge_cut;
  logic last_edge;
  clip_vertex_t inner;
  clip_vertex_t outer;
  f32_t inner_distance;
  f32_t outer_distance;
  clip_vertex_t following;
  f32_t distance_this;
  f32_t distance_next;
  logic cut_issue;
  logic cut_busy;
  logic cut_valid;
  logic [2:0] cut_component;
  logic cut_last;
  f32_t cut_value;

  assign last_edge  = (index_q == count_q - 1'b1);
  assign next_index = last_edge ? '0 : index_q + 1'b1;
  assign edge_cut   = (inside_flags[index_q] != inside_flags[next_index]);

  fsn_clip_pick #(
      .element_t(clip_vertex_t),
      .COUNT    (MaxVertices),
      .INDEX_W  (IndexWidth)
  ) u_following (
      .list_i   (current),
      .index_i  (next_index),
      .element_o(following)
  );

  fsn_clip_pick #(
      .element_t(f32_t),
      .COUNT    (MaxVertices),
      .INDEX_W  (IndexWidth)
  ) u_distance_this (
      .list_i   (distance_q),
      .index_i  (index_q),
      .element_o(distance_this)
  );

  fsn_clip_pick #(
      .element_t(f32_t),
      .COUNT    (MaxVertices),
      .INDEX_W  (IndexWidth)
  ) u_distance_next (
      .list_i   (distance_q),
      .index_i  (next_index),
      .element_o(distance_next)
  );

  logic [Slots-1:0] starts_next_flags;
  logic [Slots-1:0] starts_first_flags;
  logic starts_here;

  assign starts_next_flags = Slots'(starts_next_q);
  assign starts_first_flags = Slots'(starts_first_q);
  assign starts_here = last_edge ? starts_first_flags[index_q] : starts_next_flags[index_q];

  always_comb begin
    if (starts_here) begin
      inner = indexed;
      outer = following;
      inner_distance = distance_this;
      outer_distance = distance_next;
    end else begin
      inner = following;
      outer = indexed;
      inner_distance = distance_next;
      outer_distance = distance_this;
    end
  end

  assign cut_issue = (state_q == STATE_WALK) && edge_cut && !abort_i;

  fsn_clip_cut u_cut (
      .clk_i,
      .rst_ni,
      .valid_i(cut_issue),
      .inner_i(inner),
      .outer_i(outer),
      .inner_distance_i(inner_distance),
      .outer_distance_i(outer_distance),
      .busy_o(cut_busy),
      .valid_o(cut_valid),
      .component_o(cut_component),
      .last_o(cut_last),
      .value_o(cut_value)
  );

  // vertex checks after the last plane
  logic usable;

  always_comb begin
    usable = 1'b1;
    for (int i = 0; i < MaxVertices; i++) begin
      if (counted[i]) begin
        if (current[i].w[31] || current[i].w[30:23] == '0 || current[i].w[30:23] == '1
            || current[i].x[30:23] == '1 || current[i].y[30:23] == '1
            || current[i].z[30:23] == '1) begin
          usable = 1'b0;
        end
      end
    end
  end

  // projection and snapping in the main pipeline, three vertices at a time
  fsn_snap_vertex_t [MaxVertices-1:0] snapped_q;
  index_t kept_q;
  logic repeated;
  logic closing;

  assign inject_valid_o = (state_q == STATE_PROJECT) && (index_q < count_q) && !abort_i;

  fsn_clip_pos_t [MaxVertices-1:0] positions;

  always_comb begin
    for (int i = 0; i < MaxVertices; i++) begin
      positions[i] = '{x: current[i].x, y: current[i].y, z: current[i].z, w: current[i].w};
    end
  end

  for (genvar k = 0; k < 3; k++) begin : gen_inject
    logic [IndexWidth:0] position;
    index_t source;

    assign position = {1'b0, index_q} + (IndexWidth + 1)'(k);
    assign source   = (position >= {1'b0, count_q}) ? '0 : index_t'(position);

    fsn_clip_pick #(
        .element_t(fsn_clip_pos_t),
        .COUNT    (MaxVertices),
        .INDEX_W  (IndexWidth)
    ) u_pick (
        .list_i   (positions),
        .index_i  (source),
        .element_o(inject_pos_o[k])
    );
  end

  // repeated vertices are removed in place after every vertex is back
  fsn_snap_vertex_t snapped_index;
  point_t [MaxVertices-1:0] points;
  point_t kept_last;

  always_comb begin
    for (int i = 0; i < MaxVertices; i++) begin
      points[i] = {snapped_q[i].x, snapped_q[i].y};
    end
  end

  fsn_clip_pick #(
      .element_t(fsn_snap_vertex_t),
      .COUNT    (MaxVertices),
      .INDEX_W  (IndexWidth)
  ) u_snapped_index (
      .list_i   (snapped_q),
      .index_i  (index_q),
      .element_o(snapped_index)
  );

  fsn_clip_pick #(
      .element_t(point_t),
      .COUNT    (MaxVertices),
      .INDEX_W  (IndexWidth)
  ) u_kept_last (
      .list_i   (points),
      .index_i  (kept_q - 1'b1),
      .element_o(kept_last)
  );

  assign repeated = (kept_q != '0) && ({snapped_index.x, snapped_index.y} == kept_last);
  assign closing  = (kept_q > index_t'(1)) && (points[0] == kept_last);

  // sub-triangles
  logic fan_start;
  logic fan_push_valid;
  fsn_snap_vertex_t [2:0] fan_push_vertex;
  logic fan_push_front;
  logic fan_push_last;
  logic fan_push_empty;
  logic fan_done;
  logic fan_culled_degenerate;
  logic fan_culled_facing;
  logic out_push;
  logic out_room;
  logic out_empty;
  out_t out_data;
  out_t out_head;

  assign fan_start = (state_q == STATE_COMPACT) && !(index_q < count_q)
                     && !(kept_q - index_t'(closing) < index_t'(3)) && !abort_i;

  fsn_clip_fan #(
      .VERTICES(MaxVertices),
      .INDEX_W (IndexWidth)
  ) u_fan (
      .clk_i,
      .rst_ni,
      .abort_i,
      .start_i            (fan_start),
      .count_i            (kept_q - index_t'(closing)),
      .vertex_i           (snapped_q),
      .cull_i,
      .front_ccw_i,
      .push_valid_o       (fan_push_valid),
      .push_vertex_o      (fan_push_vertex),
      .push_front_o       (fan_push_front),
      .push_last_o        (fan_push_last),
      .push_empty_o       (fan_push_empty),
      .push_ready_i       (out_room),
      .done_o             (fan_done),
      .culled_degenerate_o(fan_culled_degenerate),
      .culled_facing_o    (fan_culled_facing)
  );

  always_comb begin
    out_push = 1'b0;
    out_data = '0;
    if (state_q == STATE_CULL) begin
      out_push = out_room;
      out_data.last = 1'b1;
      out_data.empty = 1'b1;
    end else if (state_q == STATE_TRIANGLES && fan_push_valid) begin
      out_push = out_room;
      out_data.vertex = fan_push_vertex;
      out_data.front = fan_push_front;
      out_data.last = fan_push_last;
      out_data.empty = fan_push_empty;
    end
  end

  fsn_fifo #(
      .data_t(out_t),
      .DEPTH (2)
  ) u_out (
      .clk_i,
      .rst_ni,
      .in_valid_i (out_push && !abort_i),
      .in_ready_o (out_room),
      .in_data_i  (out_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_head),
      .count_o    (),
      .full_o     (),
      .empty_o    (out_empty)
  );

  assign out_vertex_o = out_head.vertex;
  assign out_front_o  = out_head.front;
  assign out_last_o   = out_head.last;
  assign out_empty_o  = out_head.empty;

  // control
  index_t next_count;
  logic   write_vertex;
  logic   write_full;
  logic   walk_end;
  logic   cut_end;
  logic   plane_end;
  logic   plane_overflow;
  logic   last_plane;

  assign write_vertex = (state_q == STATE_WALK && inside_flags[index_q])
                        || (state_q == STATE_CUT && cut_valid && cut_last);
  assign write_full = (out_count_q == index_t'(MaxVertices));
  assign next_count = out_count_q + index_t'(write_vertex && !write_full);
  assign walk_end = (state_q == STATE_WALK) && !edge_cut && last_edge;
  assign cut_end = (state_q == STATE_CUT) && cut_valid && cut_last && last_edge;
  assign plane_end = walk_end || cut_end || (state_q == STATE_DECIDE && all_inside);
  assign plane_overflow = (walk_end || cut_end) && (overflow_q || (write_vertex && write_full));
  assign last_plane = (plane_q == 3'(Planes - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_IDLE;
      side_q <= 1'b0;
      count_q <= '0;
      out_count_q <= '0;
      overflow_q <= 1'b0;
      plane_q <= '0;
      index_q <= '0;
      received_q <= '0;
      kept_q <= '0;
      drain_q <= '0;
    end else if (abort_i && state_q != STATE_IDLE && state_q != STATE_DRAIN) begin
      state_q <= STATE_DRAIN;
      drain_q <= 6'(DrainCycles);
    end else begin
      case (state_q)
        STATE_IDLE: begin
          if (job_valid_i && !abort_i) begin
            state_q <= STATE_DISTANCE;
            side_q <= 1'b0;
            count_q <= index_t'(3);
            plane_q <= '0;
            index_q <= '0;
            received_q <= '0;
          end
        end

        STATE_DISTANCE: begin
          if (distance_issue) begin
            index_q <= index_q + 1'b1;
          end
          if ((plane_q == '0 && distance_issue) || (plane_q != '0 && distance_valid)) begin
            received_q <= received_q + 1'b1;
          end
          if (received_q == count_q) begin
            state_q <= STATE_DECIDE;
          end
        end

        STATE_DECIDE: begin
          index_q <= '0;
          out_count_q <= '0;
          overflow_q <= 1'b0;
          if (none_inside) begin
            state_q <= STATE_CULL;
          end else if (!all_inside) begin
            state_q <= STATE_WALK;
          end
        end

        STATE_WALK: begin
          out_count_q <= next_count;
          if (inside_flags[index_q] && write_full) begin
            overflow_q <= 1'b1;
          end
          if (edge_cut) begin
            state_q <= STATE_CUT;
          end else if (!last_edge) begin
            index_q <= next_index;
          end
        end

        STATE_CUT: begin
          if (cut_valid && cut_last) begin
            out_count_q <= next_count;
            if (write_full) begin
              overflow_q <= 1'b1;
            end
            if (!last_edge) begin
              index_q <= next_index;
              state_q <= STATE_WALK;
            end
          end
        end

        STATE_CHECK: begin
          index_q <= '0;
          received_q <= '0;
          kept_q <= '0;
          state_q <= usable ? STATE_PROJECT : STATE_CULL;
        end

        STATE_PROJECT: begin
          if (inject_valid_o && inject_ready_i) begin
            index_q <= index_q + index_t'(3);
          end
          if (project_valid_i) begin
            received_q <= received_q + index_t'(3);
          end
          if (received_q >= count_q) begin
            index_q <= '0;
            kept_q  <= '0;
            state_q <= STATE_COMPACT;
          end
        end

        STATE_COMPACT: begin
          if (index_q < count_q) begin
            index_q <= index_q + 1'b1;
            if (!repeated) begin
              kept_q <= kept_q + 1'b1;
            end
          end else begin
            received_q <= '0;
            if (closing) begin
              kept_q <= kept_q - 1'b1;
            end
            if (kept_q - index_t'(closing) < index_t'(3)) begin
              state_q <= STATE_CULL;
            end else begin
              state_q <= STATE_TRIANGLES;
            end
          end
        end

        STATE_TRIANGLES: begin
          if (fan_done) begin
            state_q <= STATE_IDLE;
          end
        end

        STATE_CULL: begin
          if (out_room) begin
            state_q <= STATE_IDLE;
          end
        end

        STATE_DRAIN: begin
          drain_q <= drain_q - 1'b1;
          if (drain_q == '0) begin
            state_q <= STATE_IDLE;
          end
        end

        default: begin
          state_q <= STATE_IDLE;
        end
      endcase

      if (plane_end) begin
        index_q <= '0;
        received_q <= '0;
        if (walk_end || cut_end) begin
          side_q  <= !side_q;
          count_q <= next_count;
        end
        if (plane_overflow) begin
          state_q <= STATE_CULL;
        end else if (last_plane) begin
          state_q <= STATE_CHECK;
        end else begin
          plane_q <= plane_q + 1'b1;
          state_q <= STATE_DISTANCE;
        end
      end
    end
  end

  // polygon storage
  always_ff @(posedge clk_i) begin
    if (state_q == STATE_IDLE && job_valid_i && !abort_i) begin
      for (int i = 0; i < 3; i++) begin
        polygon_q[0][i].x <= job_pos_i[i].x;
        polygon_q[0][i].y <= job_pos_i[i].y;
        polygon_q[0][i].z <= job_pos_i[i].z;
        polygon_q[0][i].w <= job_pos_i[i].w;
        polygon_q[0][i].bary <= '0;
      end
      polygon_q[0][1].bary[0] <= One;
      polygon_q[0][2].bary[1] <= One;
    end
    if (state_q == STATE_WALK && inside_flags[index_q] && !write_full) begin
      polygon_q[!side_q][out_count_q] <= indexed;
    end
    if (state_q == STATE_CUT && cut_valid && !write_full) begin
      polygon_q[!side_q][out_count_q][32*cut_component+:32] <= cut_value;
    end
    if (state_q == STATE_DISTANCE) begin
      if (plane_q == '0 && distance_issue) begin
        distance_q[index_q] <= vertex.z;
      end else if (plane_q != '0 && distance_valid) begin
        distance_q[received_q] <= distance;
      end
    end
    if (state_q == STATE_DECIDE) begin
      starts_next_q  <= starts_next;
      starts_first_q <= starts_first;
    end
    if (state_q == STATE_PROJECT && project_valid_i) begin
      for (int k = 0; k < 3; k++) begin
        if (32'(received_q) + k < MaxVertices) begin
          snapped_q[32'(received_q)+k] <= '{
              x: project_x_i[k],
              y: project_y_i[k],
              z: project_z_i[k],
              inv_w: project_inv_w_i[k],
              bary: current[32'(received_q)+k].bary
          };
        end
      end
    end
    if (state_q == STATE_COMPACT && index_q < count_q && !repeated) begin
      snapped_q[kept_q] <= snapped_index;
    end
  end

  assign job_done_o = !abort_i && (fan_done || (state_q == STATE_CULL && out_room));
  assign culled_degenerate_o = (state_q == STATE_CULL && out_room && !abort_i)
                               || fan_culled_degenerate;
  assign culled_facing_o = fan_culled_facing;
  assign idle_o = (state_q == STATE_IDLE) && out_empty;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_issue |-> !cut_busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == STATE_WALK || state_q == STATE_CUT) |-> count_q >= index_t'(3));
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= index_t'(MaxVertices));
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept_q <= index_t'(MaxVertices));
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_valid |-> state_q == STATE_CUT
                   || state_q == STATE_DRAIN);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_head
  ));

endmodule
