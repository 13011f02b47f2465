module fsn_clip_fan
  import fsn_pkg::*;
#(
    parameter int unsigned VERTICES = 9,
    parameter int unsigned INDEX_W  = 4
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            abort_i,
    input  logic                            start_i,
    input  logic             [ INDEX_W-1:0] count_i,
    input  fsn_snap_vertex_t [VERTICES-1:0] vertex_i,
    input  fsn_cull_e                       cull_i,
    input  logic                            front_ccw_i,
    output logic                            push_valid_o,
    output fsn_snap_vertex_t [         2:0] push_vertex_o,
    output logic                            push_front_o,
    output logic                            push_last_o,
    output logic                            push_empty_o,
    input  logic                            push_ready_i,
    output logic                            done_o,
    output logic                            culled_degenerate_o,
    output logic                            culled_facing_o
);

  localparam int unsigned Slots = 2 ** INDEX_W;
  localparam int unsigned AreaWidth = 2 * FIX_W + 6;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic signed [AreaWidth-1:0] area_t;

  typedef enum logic [2:0] {
    FAN_IDLE,
    FAN_AREAS,
    FAN_DECIDE,
    FAN_PAIRS,
    FAN_PAIRS_DECIDE,
    FAN_EMIT,
    FAN_EARS,
    FAN_CULL
  } state_e;

  function automatic index_t wrap(logic [INDEX_W:0] index, index_t count);
    return (index >= {1'b0, count}) ? index_t'(index - {1'b0, count}) : index_t'(index);
  endfunction

  state_e state_q;
  index_t count_q;
  index_t apex_q;
  index_t step_q;
  index_t received_q;
  logic cull_facing_q;

  // fan areas
  logic area_issue;
  logic pair_issue;
  index_t pair_first_q;
  index_t pair_second_q;
  index_t take_first_q;
  index_t take_second_q;
  fsn_snap_vertex_t [2:0] corner_vertex;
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

  assign ear_state = (state_q == FAN_EARS);

  always_comb begin
    corner[0] = apex_q;
    corner[1] = wrap({1'b0, apex_q} + {1'b0, step_q}, count_q);
    corner[2] = wrap({1'b0, apex_q} + {1'b0, step_q} + 1'b1, count_q);
    if (state_q == FAN_PAIRS) begin
      corner[1] = wrap({1'b0, apex_q} + {1'b0, pair_first_q}, count_q);
      corner[2] = wrap({1'b0, apex_q} + {1'b0, pair_second_q}, count_q);
    end
    if (ear_state && ear_push_valid) begin
      corner = ear_push_index;
    end else if (ear_state) begin
      corner = ear_area_index;
    end
  end

  for (genvar k = 0; k < 3; k++) begin : gen_corner
    fsn_clip_pick #(
        .element_t(fsn_snap_vertex_t),
        .COUNT    (VERTICES),
        .INDEX_W  (INDEX_W)
    ) u_pick (
        .list_i   (vertex_i),
        .index_i  (corner[k]),
        .element_o(corner_vertex[k])
    );
  end

  assign pair_issue = (state_q == FAN_PAIRS) && (pair_second_q < count_q) && !abort_i;
  assign area_issue = ((state_q == FAN_AREAS) && (step_q < count_q - 1'b1) && !abort_i)
                      || pair_issue || (ear_state && ear_area_valid);

  fsn_clip_area #(
      .tag_t(index_t)
  ) u_area (
      .clk_i,
      .rst_ni,
      .valid_i(area_issue),
      .tag_i  (ear_state ? ear_area_tag : step_q),
      .x_i    ({corner_vertex[2].x, corner_vertex[1].x, corner_vertex[0].x}),
      .y_i    ({corner_vertex[2].y, corner_vertex[1].y, corner_vertex[0].y}),
      .valid_o(area_valid),
      .tag_o  (area_step),
      .area_o (area)
  );

  // fan bookkeeping
  area_t sum_q;
  logic positive_q;
  logic negative_q;
  logic [VERTICES-1:0] zero_q;
  logic [Slots-1:0] zero_flags;
  logic sign_q;
  logic front_q;
  logic polygon_positive;
  logic fan_usable;
  logic facing_cull;
  logic [VERTICES-1:0][VERTICES-1:0] pair_positive_q;
  logic [VERTICES-1:0][VERTICES-1:0] pair_negative_q;
  logic [VERTICES-1:0][VERTICES-1:0] pair_ahead;
  logic [VERTICES-1:0][VERTICES-1:0] pair_behind;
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
    for (int j = 1; j < VERTICES - 1; j++) begin
      for (int k = j + 2; k < VERTICES - 1; k++) begin
        if (index_t'(k) < count_q - 1'b1 && !zero_q[j] && !zero_q[k]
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
  index_t last_step;

  always_comb begin
    last_step = '0;
    for (int j = 1; j < VERTICES - 1; j++) begin
      if (index_t'(j) < count_q - 1'b1 && !zero_q[j]) begin
        last_step = index_t'(j);
      end
    end
  end

  always_comb begin
    push_valid_o  = 1'b0;
    push_vertex_o = '0;
    push_front_o  = 1'b0;
    push_last_o   = 1'b0;
    push_empty_o  = 1'b0;
    if (state_q == FAN_EMIT && !zero_flags[step_q]) begin
      push_valid_o  = 1'b1;
      push_vertex_o = corner_vertex;
      push_front_o  = front_q;
      push_last_o   = (step_q == last_step);
    end else if (state_q == FAN_CULL) begin
      push_valid_o = 1'b1;
      push_last_o  = 1'b1;
      push_empty_o = 1'b1;
    end else if (ear_state && ear_push_valid) begin
      push_valid_o  = 1'b1;
      push_vertex_o = corner_vertex;
      push_front_o  = front_q;
      push_last_o   = ear_push_last;
      push_empty_o  = ear_push_empty;
    end
  end

  fsn_clip_ear #(
      .VERTICES(VERTICES),
      .INDEX_W (INDEX_W)
  ) u_ear (
      .clk_i,
      .rst_ni,
      .abort_i,
      .start_i     (ear_start),
      .count_i     (count_q),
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
      .push_ready_i(push_ready_i),
      .done_o      (ear_done),
      .culled_o    (ear_culled)
  );

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FAN_IDLE;
      count_q <= '0;
      apex_q <= '0;
      step_q <= '0;
      received_q <= '0;
      cull_facing_q <= 1'b0;
      pair_first_q <= '0;
      pair_second_q <= '0;
      take_first_q <= '0;
      take_second_q <= '0;
      sum_q <= '0;
      positive_q <= 1'b0;
      negative_q <= 1'b0;
      zero_q <= '0;
      sign_q <= 1'b0;
      front_q <= 1'b0;
    end else if (abort_i) begin
      state_q <= FAN_IDLE;
    end else begin
      case (state_q)
        FAN_IDLE: begin
          if (start_i) begin
            state_q <= FAN_AREAS;
            count_q <= count_i;
            apex_q <= '0;
            step_q <= index_t'(1);
            received_q <= '0;
            cull_facing_q <= 1'b0;
            sum_q <= '0;
            positive_q <= 1'b0;
            negative_q <= 1'b0;
            zero_q <= '0;
          end
        end

        FAN_AREAS: begin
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
          if (received_q == count_q - index_t'(2)) begin
            state_q <= FAN_DECIDE;
          end
        end

        FAN_DECIDE: begin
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
            state_q <= FAN_CULL;
          end else if (apex_q == '0 && facing_cull) begin
            cull_facing_q <= 1'b1;
            state_q <= FAN_CULL;
          end else if (fan_usable) begin
            state_q <= (count_q > index_t'(3)) ? FAN_PAIRS : FAN_EMIT;
            pair_first_q <= index_t'(1);
            pair_second_q <= index_t'(3);
            take_first_q <= index_t'(1);
            take_second_q <= index_t'(3);
          end else if (apex_q == count_q - 1'b1) begin
            state_q <= FAN_EARS;
          end else begin
            apex_q  <= apex_q + 1'b1;
            zero_q  <= '0;
            state_q <= FAN_AREAS;
          end
        end

        FAN_PAIRS: begin
          if (pair_issue) begin
            if (pair_second_q == count_q - 1'b1) begin
              pair_first_q  <= pair_first_q + 1'b1;
              pair_second_q <= pair_first_q + index_t'(3);
            end else begin
              pair_second_q <= pair_second_q + 1'b1;
            end
          end
          if (area_valid) begin
            if (take_second_q == count_q - 1'b1) begin
              take_first_q  <= take_first_q + 1'b1;
              take_second_q <= take_first_q + index_t'(3);
            end else begin
              take_second_q <= take_second_q + 1'b1;
            end
          end
          if (take_second_q >= count_q) begin
            state_q <= FAN_PAIRS_DECIDE;
          end
        end

        FAN_PAIRS_DECIDE: begin
          if (fan_separated) begin
            state_q <= FAN_EMIT;
          end else if (apex_q == count_q - 1'b1) begin
            state_q <= FAN_EARS;
          end else begin
            apex_q  <= apex_q + 1'b1;
            zero_q  <= '0;
            state_q <= FAN_AREAS;
          end
        end

        FAN_EMIT: begin
          if (zero_flags[step_q] || push_ready_i) begin
            step_q <= step_q + 1'b1;
            if (step_q == last_step && !zero_flags[step_q]) begin
              state_q <= FAN_IDLE;
            end
          end
        end

        FAN_EARS: begin
          if (ear_done) begin
            state_q <= FAN_IDLE;
          end
        end

        FAN_CULL: begin
          if (push_ready_i) begin
            state_q <= FAN_IDLE;
          end
        end

        default: begin
          state_q <= FAN_IDLE;
        end
      endcase
    end
  end

  // area signs of the ray pairs
  always_ff @(posedge clk_i) begin
    for (int a = 1; a < VERTICES - 1; a++) begin
      if (state_q == FAN_AREAS && area_valid && area_step == index_t'(a)) begin
        pair_positive_q[a][a+1] <= (area > 0);
        pair_negative_q[a][a+1] <= (area < 0);
      end
      for (int b = a + 2; b < VERTICES; b++) begin
        if (state_q == FAN_PAIRS && area_valid && take_first_q == index_t'(a)
            && take_second_q == index_t'(b)) begin
          pair_positive_q[a][b] <= (area > 0);
          pair_negative_q[a][b] <= (area < 0);
        end
      end
    end
  end

  assign ear_start = !abort_i && (apex_q == count_q - 1'b1)
                     && (((state_q == FAN_DECIDE) && !(apex_q == '0 && sum_q == '0)
                          && !(apex_q == '0 && facing_cull) && !fan_usable)
                         || (state_q == FAN_PAIRS_DECIDE && !fan_separated));
  assign done_o = !abort_i && push_ready_i
                  && (ear_done || (state_q == FAN_CULL)
                      || (state_q == FAN_EMIT && !zero_flags[step_q] && step_q == last_step));
  assign culled_degenerate_o = (!abort_i && push_ready_i && state_q == FAN_CULL && !cull_facing_q)
                               || ear_culled;
  assign culled_facing_o = !abort_i && push_ready_i && state_q == FAN_CULL && cull_facing_q;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == FAN_IDLE);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> count_i >= index_t'(3) && count_i <= index_t'(VERTICES));
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= index_t'(VERTICES));

endmodule
