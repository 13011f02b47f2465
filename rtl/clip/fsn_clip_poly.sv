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
  localparam int unsigned AreaWidth = 2 * FIX_W + 6;
  localparam f32_t One = 32'h3f80_0000;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic signed [AreaWidth-1:0] area_t;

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
    STATE_FAN,
    STATE_FAN_END,
    STATE_PAIR,
    STATE_PAIR_END,
    STATE_EMIT,
    STATE_EAR,
    STATE_CULL,
    STATE_DRAIN
  } state_e;

  function automatic logic is_inside(f32_t value);
    return !value[31] || (value[30:0] == '0);
  endfunction

  // vertex reads with an index past the last vertex give zero
  function automatic clip_vertex_t vertex_at(clip_vertex_t [MaxVertices-1:0] list, index_t index);
    vertex_at = '0;
    for (int i = 0; i < MaxVertices; i++) begin
      if (index == index_t'(i)) vertex_at = list[i];
    end
  endfunction

  function automatic fsn_clip_pos_t position_at(clip_vertex_t [MaxVertices-1:0] list,
                                                index_t index);
    position_at = '0;
    for (int i = 0; i < MaxVertices; i++) begin
      if (index == index_t'(i))
        position_at = '{x: list[i].x, y: list[i].y, z: list[i].z, w: list[i].w};
    end
  endfunction

  function automatic fix_t [1:0] point_at(fsn_snap_vertex_t [MaxVertices-1:0] list, index_t index);
    point_at = '0;
    for (int i = 0; i < MaxVertices; i++) begin
      if (index == index_t'(i)) point_at = {list[i].x, list[i].y};
    end
  endfunction

  function automatic f32_t distance_at(f32_t [MaxVertices-1:0] list, index_t index);
    distance_at = '0;
    for (int i = 0; i < MaxVertices; i++) begin
      if (index == index_t'(i)) distance_at = list[i];
    end
  endfunction

  function automatic fsn_snap_vertex_t snapped_at(fsn_snap_vertex_t [MaxVertices-1:0] list,
                                                  index_t index);
    snapped_at = '0;
    for (int i = 0; i < MaxVertices; i++) begin
      if (index == index_t'(i)) snapped_at = list[i];
    end
  endfunction

  function automatic index_t wrap(logic [IndexWidth:0] index, index_t count);
    return (index >= {1'b0, count}) ? index_t'(index - {1'b0, count}) : index_t'(index);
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
  logic cull_facing_q;

  clip_vertex_t [MaxVertices-1:0] current;
  fsn_clip_pos_t vertex;

  clip_vertex_t indexed;

  assign current = polygon_q[side_q];
  assign indexed = vertex_at(current, index_q);
  assign vertex  = position_at(current, index_q);

  // plane distances
  logic distance_issue;
  f32_t plane_scale;
  f32_t plane_operand;
  logic plane_subtract;
  logic scaled_valid;
  f32_t scaled;
  f32_t operand_delayed;
  logic subtract_delayed;
  logic distance_valid;
  f32_t distance;

  always_comb begin
    plane_scale = One;
    plane_operand = vertex.z;
    plane_subtract = 1'b1;
    case (plane_q)
      3'd2, 3'd3: begin
        plane_scale = guard_x_i;
        plane_operand = vertex.x;
        plane_subtract = plane_q[0];
      end
      3'd4, 3'd5: begin
        plane_scale = guard_y_i;
        plane_operand = vertex.y;
        plane_subtract = plane_q[0];
      end
      default: begin
      end
    endcase
  end

  assign distance_issue = (state_q == STATE_DISTANCE) && (index_q < count_q) && !abort_i;

  fsn_f32_mul u_distance_scale (
      .clk_i,
      .rst_ni,
      .valid_i (distance_issue && (plane_q != '0)),
      .a_i     (vertex.w),
      .b_i     (plane_scale),
      .valid_o (scaled_valid),
      .result_o(scaled)
  );

  fsn_pa_delay #(
      .data_t(logic [32:0]),
      .DEPTH (MulLatency)
  ) u_operand (
      .clk_i,
      .rst_ni,
      .valid_i(1'b0),
      .data_i ({plane_subtract, plane_operand}),
      .valid_o(),
      .data_o ({subtract_delayed, operand_delayed})
  );

  fsn_f32_add u_distance (
      .clk_i,
      .rst_ni,
      .valid_i (scaled_valid),
      .a_i     (scaled),
      .b_i     (operand_delayed),
      .sub_i   (subtract_delayed),
      .valid_o (distance_valid),
      .result_o(distance)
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

  // edge walk
  index_t next_index;
  logic edge_cut;
  logic last_edge;
  clip_vertex_t inner;
  clip_vertex_t outer;
  f32_t inner_distance;
  f32_t outer_distance;
  logic cut_issue;
  logic cut_busy;
  logic cut_valid;
  logic [2:0] cut_component;
  logic cut_last;
  f32_t cut_value;

  assign last_edge  = (index_q == count_q - 1'b1);
  assign next_index = last_edge ? '0 : index_q + 1'b1;
  assign edge_cut   = (inside_flags[index_q] != inside_flags[next_index]);

  always_comb begin
    if (inside_flags[index_q]) begin
      inner = indexed;
      outer = vertex_at(current, next_index);
      inner_distance = distance_at(distance_q, index_q);
      outer_distance = distance_at(distance_q, next_index);
    end else begin
      inner = vertex_at(current, next_index);
      outer = indexed;
      inner_distance = distance_at(distance_q, next_index);
      outer_distance = distance_at(distance_q, index_q);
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

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      logic [IndexWidth:0] source;
      source = {1'b0, index_q} + (IndexWidth + 1)'(k);
      if (source >= {1'b0, count_q}) begin
        source = '0;
      end
      inject_pos_o[k] = position_at(current, index_t'(source));
    end
  end

  // repeated vertices are removed in place after every vertex is back
  fsn_snap_vertex_t snapped_index;
  fix_t [1:0] kept_point;

  always_comb begin
    snapped_index = snapped_at(snapped_q, index_q);
    kept_point = point_at(snapped_q, kept_q - 1'b1);
    repeated = (kept_q != '0) && ({snapped_index.x, snapped_index.y} == kept_point);
    closing = (kept_q > index_t'(1)) && ({snapped_q[0].x, snapped_q[0].y} == kept_point);
  end

  // fan areas
  index_t apex_q;
  index_t step_q;
  logic area_issue;
  logic pair_issue;
  index_t pair_first_q;
  index_t pair_second_q;
  index_t take_first_q;
  index_t take_second_q;
  fsn_snap_vertex_t corner_a;
  fsn_snap_vertex_t corner_b;
  fsn_snap_vertex_t corner_c;
  logic area_valid;
  index_t area_step;
  area_t area;

  // ear clipping of a polygon that no fan apex suits
  logic ear_start;
  logic ear_area_valid;
  index_t [2:0] ear_area_index;
  index_t ear_area_tag;
  logic ear_push_valid;
  index_t [2:0] ear_push_index;
  logic ear_push_last;
  logic ear_push_empty;
  logic ear_done;
  logic ear_culled;
  logic ear_state;
  index_t [2:0] corner;

  assign ear_state = (state_q == STATE_EAR);

  always_comb begin
    corner[0] = apex_q;
    corner[1] = wrap({1'b0, apex_q} + {1'b0, step_q}, kept_q);
    corner[2] = wrap({1'b0, apex_q} + {1'b0, step_q} + 1'b1, kept_q);
    if (state_q == STATE_PAIR) begin
      corner[1] = wrap({1'b0, apex_q} + {1'b0, pair_first_q}, kept_q);
      corner[2] = wrap({1'b0, apex_q} + {1'b0, pair_second_q}, kept_q);
    end
    if (ear_state && ear_push_valid) begin
      corner = ear_push_index;
    end else if (ear_state) begin
      corner = ear_area_index;
    end
  end

  assign corner_a = snapped_at(snapped_q, corner[0]);
  assign corner_b = snapped_at(snapped_q, corner[1]);
  assign corner_c = snapped_at(snapped_q, corner[2]);
  assign pair_issue = (state_q == STATE_PAIR) && (pair_second_q < kept_q) && !abort_i;
  assign area_issue = ((state_q == STATE_FAN) && (step_q < kept_q - 1'b1) && !abort_i)
                      || pair_issue || (ear_state && ear_area_valid);

  fsn_clip_area #(
      .tag_t(index_t)
  ) u_area (
      .clk_i,
      .rst_ni,
      .valid_i(area_issue),
      .tag_i  (ear_state ? ear_area_tag : step_q),
      .x_i    ({corner_c.x, corner_b.x, corner_a.x}),
      .y_i    ({corner_c.y, corner_b.y, corner_a.y}),
      .valid_o(area_valid),
      .tag_o  (area_step),
      .area_o (area)
  );

  // fan bookkeeping
  area_t sum_q;
  logic positive_q;
  logic negative_q;
  logic [MaxVertices-1:0] zero_q;
  logic [Slots-1:0] zero_flags;
  logic sign_q;
  logic front_q;
  logic polygon_positive;
  logic fan_usable;
  logic facing_cull;
  logic [MaxVertices-1:0][MaxVertices-1:0] pair_positive_q;
  logic [MaxVertices-1:0][MaxVertices-1:0] pair_negative_q;
  logic [MaxVertices-1:0][MaxVertices-1:0] pair_ahead;
  logic [MaxVertices-1:0][MaxVertices-1:0] pair_behind;
  logic fan_separated;

  assign zero_flags = Slots'(zero_q);
  assign polygon_positive = (apex_q == '0) ? (sum_q > 0) : sign_q;
  assign fan_usable = polygon_positive ? !negative_q : !positive_q;
  assign facing_cull = (cull_i == CULL_BOTH)
                       || (cull_i == CULL_FRONT && ((sum_q > 0) == front_ccw_i))
                       || (cull_i == CULL_BACK && ((sum_q > 0) != front_ccw_i));

  // Two fan triangles j < k can only be separated by an edge through the apex, so the signs of
  // the areas (apex, Pa, Pb) of every pair of rays decide it. Neighbouring triangles always are.
  assign pair_ahead = sign_q ? pair_positive_q : pair_negative_q;
  assign pair_behind = sign_q ? pair_negative_q : pair_positive_q;

  always_comb begin
    fan_separated = 1'b1;
    for (int j = 1; j < MaxVertices - 1; j++) begin
      for (int k = j + 2; k < MaxVertices - 1; k++) begin
        if (index_t'(k) < kept_q - 1'b1 && !zero_q[j] && !zero_q[k]
            && !(!pair_behind[j+1][k] && !pair_behind[j+1][k+1])
            && !(!pair_ahead[j][k] && !pair_ahead[j][k+1])
            && !(!pair_ahead[j][k+1] && !pair_ahead[j+1][k+1])
            && !(!pair_behind[j][k] && !pair_behind[j+1][k])) begin
          fan_separated = 1'b0;
        end
      end
    end
  end

  // sub-triangles
  logic   out_push;
  logic   out_room;
  logic   out_empty;
  out_t   out_data;
  out_t   out_head;
  index_t last_step;

  always_comb begin
    last_step = '0;
    for (int j = 1; j < MaxVertices - 1; j++) begin
      if (index_t'(j) < kept_q - 1'b1 && !zero_q[j]) begin
        last_step = index_t'(j);
      end
    end
  end

  always_comb begin
    out_push = 1'b0;
    out_data = '0;
    if (state_q == STATE_EMIT && !zero_flags[step_q]) begin
      out_push = out_room;
      out_data.vertex = {corner_c, corner_b, corner_a};
      out_data.front = front_q;
      out_data.last = (step_q == last_step);
    end else if (state_q == STATE_CULL) begin
      out_push = out_room;
      out_data.last = 1'b1;
      out_data.empty = 1'b1;
    end else if (ear_state && ear_push_valid) begin
      out_push = out_room;
      out_data.vertex = {corner_c, corner_b, corner_a};
      out_data.front = front_q;
      out_data.last = ear_push_last;
      out_data.empty = ear_push_empty;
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

  fsn_clip_ear #(
      .VERTICES(MaxVertices),
      .INDEX_W (IndexWidth)
  ) u_ear (
      .clk_i,
      .rst_ni,
      .abort_i,
      .start_i     (ear_start),
      .count_i     (kept_q),
      .positive_i  (sign_q),
      .area_valid_o(ear_area_valid),
      .area_index_o(ear_area_index),
      .area_tag_o  (ear_area_tag),
      .area_valid_i(area_valid && ear_state),
      .area_tag_i  (area_step),
      .area_i      (area),
      .push_valid_o(ear_push_valid),
      .push_index_o(ear_push_index),
      .push_last_o (ear_push_last),
      .push_empty_o(ear_push_empty),
      .push_ready_i(out_room),
      .done_o      (ear_done),
      .culled_o    (ear_culled)
  );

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
      apex_q <= '0;
      step_q <= '0;
      pair_first_q <= '0;
      pair_second_q <= '0;
      take_first_q <= '0;
      take_second_q <= '0;
      drain_q <= '0;
      cull_facing_q <= 1'b0;
      sum_q <= '0;
      positive_q <= 1'b0;
      negative_q <= 1'b0;
      zero_q <= '0;
      sign_q <= 1'b0;
      front_q <= 1'b0;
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
          cull_facing_q <= 1'b0;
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
            apex_q <= '0;
            step_q <= index_t'(1);
            received_q <= '0;
            sum_q <= '0;
            positive_q <= 1'b0;
            negative_q <= 1'b0;
            zero_q <= '0;
            if (closing) begin
              kept_q <= kept_q - 1'b1;
            end
            if (kept_q - index_t'(closing) < index_t'(3)) begin
              state_q <= STATE_CULL;
            end else begin
              state_q <= STATE_FAN;
            end
          end
        end

        STATE_FAN: begin
          if (area_issue) begin
            step_q <= step_q + 1'b1;
          end
          if (area_valid) begin
            received_q <= received_q + 1'b1;
            sum_q <= sum_q + area;
            positive_q <= positive_q || (area > 0);
            negative_q <= negative_q || (area < 0);
            zero_q[area_step] <= (area == 0);
          end
          if (received_q == kept_q - index_t'(2)) begin
            state_q <= STATE_FAN_END;
          end
        end

        STATE_FAN_END: begin
          step_q <= index_t'(1);
          received_q <= '0;
          sum_q <= '0;
          positive_q <= 1'b0;
          negative_q <= 1'b0;
          if (apex_q == '0) begin
            sign_q  <= (sum_q > 0);
            front_q <= ((sum_q > 0) == front_ccw_i);
          end
          if (apex_q == '0 && sum_q == '0) begin
            state_q <= STATE_CULL;
          end else if (apex_q == '0 && facing_cull) begin
            cull_facing_q <= 1'b1;
            state_q <= STATE_CULL;
          end else if (fan_usable) begin
            state_q <= (kept_q > index_t'(3)) ? STATE_PAIR : STATE_EMIT;
            pair_first_q <= index_t'(1);
            pair_second_q <= index_t'(3);
            take_first_q <= index_t'(1);
            take_second_q <= index_t'(3);
          end else if (apex_q == kept_q - 1'b1) begin
            state_q <= STATE_EAR;
          end else begin
            apex_q  <= apex_q + 1'b1;
            zero_q  <= '0;
            state_q <= STATE_FAN;
          end
        end

        STATE_PAIR: begin
          if (pair_issue) begin
            if (pair_second_q == kept_q - 1'b1) begin
              pair_first_q  <= pair_first_q + 1'b1;
              pair_second_q <= pair_first_q + index_t'(3);
            end else begin
              pair_second_q <= pair_second_q + 1'b1;
            end
          end
          if (area_valid) begin
            if (take_second_q == kept_q - 1'b1) begin
              take_first_q  <= take_first_q + 1'b1;
              take_second_q <= take_first_q + index_t'(3);
            end else begin
              take_second_q <= take_second_q + 1'b1;
            end
          end
          if (take_second_q >= kept_q) begin
            state_q <= STATE_PAIR_END;
          end
        end

        STATE_PAIR_END: begin
          if (fan_separated) begin
            state_q <= STATE_EMIT;
          end else if (apex_q == kept_q - 1'b1) begin
            state_q <= STATE_EAR;
          end else begin
            apex_q  <= apex_q + 1'b1;
            zero_q  <= '0;
            state_q <= STATE_FAN;
          end
        end

        STATE_EMIT: begin
          if (zero_flags[step_q] || out_room) begin
            step_q <= step_q + 1'b1;
            if (step_q == last_step && !zero_flags[step_q]) begin
              state_q <= STATE_IDLE;
            end
          end
        end

        STATE_EAR: begin
          if (ear_done) begin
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
    for (int a = 1; a < MaxVertices - 1; a++) begin
      if (state_q == STATE_FAN && area_valid && area_step == index_t'(a)) begin
        pair_positive_q[a][a+1] <= (area > 0);
        pair_negative_q[a][a+1] <= (area < 0);
      end
      for (int b = a + 2; b < MaxVertices; b++) begin
        if (state_q == STATE_PAIR && area_valid && take_first_q == index_t'(a)
            && take_second_q == index_t'(b)) begin
          pair_positive_q[a][b] <= (area > 0);
          pair_negative_q[a][b] <= (area < 0);
        end
      end
    end
  end

  assign ear_start = !abort_i && (apex_q == kept_q - 1'b1)
                     && (((state_q == STATE_FAN_END) && !(apex_q == '0 && sum_q == '0)
                          && !(apex_q == '0 && facing_cull) && !fan_usable)
                         || (state_q == STATE_PAIR_END && !fan_separated));
  assign job_done_o = !abort_i && (ear_done || (state_q == STATE_CULL && out_room)
                                   || (state_q == STATE_EMIT && out_room && !zero_flags[step_q]
                                       && step_q == last_step));
  assign culled_degenerate_o = (state_q == STATE_CULL && out_room && !abort_i && !cull_facing_q)
                               || ear_culled;
  assign culled_facing_o = state_q == STATE_CULL && out_room && !abort_i && cull_facing_q;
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
