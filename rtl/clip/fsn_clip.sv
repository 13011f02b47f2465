module fsn_clip
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE
) (
    input logic clk_i,
    input logic rst_ni,
    input logic prim_valid_i,
    input fsn_prim_t prim_i,
    output logic prim_ready_o,
    input fsn_state_t [STATE_SETS-1:0] state_i,
    input fsn_ctrl_t ctrl_i,
    output logic triangle_valid_o,
    output fsn_tri_t triangle_o,
    input logic triangle_ready_i,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  localparam int unsigned QueueDepth = 28;
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned FlightWidth = 7;
  localparam int unsigned VertexLatency = 36;
  localparam logic signed [FIX_W-1:0] GuardLow = -(FIX_W'(16384) << SUBPIXEL_BITS);
  localparam logic signed [FIX_W-1:0] GuardHigh = (FIX_W'(16384) << SUBPIXEL_BITS) - 1;
  localparam int unsigned JobDepth = 2;
  localparam f32_t One = 32'h3f80_0000;

  typedef struct packed {
    fsn_item_e kind;
    logic needs_clip;
    logic projection;
    logic [2:0][31:0] handle;
    slot_t slot;
    draw_id_t draw_id;
  } meta_t;

  typedef struct packed {
    fix_t x;
    fix_t y;
    f32_t z;
    f32_t inv_w;
  } projected_t;

  // a clipped triangle holds its place in the queue while the polygon is cut
  typedef struct packed {
    fsn_item_e kind;
    logic polygon;
    logic clipped;
    projected_t [2:0] vertex;
    logic [2:0][31:0] handle;
    logic front_facing;
    slot_t slot;
    draw_id_t draw_id;
  } queued_t;

  typedef struct packed {
    fsn_clip_pos_t [2:0] pos;
    slot_t slot;
  } job_t;

  typedef logic signed [FIX_W:0] delta_t;
  typedef logic signed [2*FIX_W+1:0] product_t;

  // 2^g for the largest g in 0 to 14 with size * 2^g <= 16384
  function automatic f32_t guard_scale(logic [PIXEL_W:0] size);
    logic [3:0] exponent;
    exponent = '0;
    for (int k = 1; k < 15; k++) begin
      if ((32'(size) << k) <= 32'd16384) begin
        exponent = 4'(k);
      end
    end
    return {1'b0, 8'(127 + 32'(exponent)), 23'd0};
  endfunction

  function automatic fix_t clamp(fix_t value);
    if (value < GuardLow) begin
      return GuardLow;
    end
    if (value > GuardHigh) begin
      return GuardHigh;
    end
    return value;
  endfunction

  // admission
  logic abort;
  logic [FlightWidth-1:0] flight_q;
  logic [CountWidth-1:0] queue_count;
  logic issue;
  logic job_valid;
  job_t job;
  logic job_done;
  logic job_pop;
  logic inject;
  logic inject_valid;
  fsn_clip_pos_t [2:0] inject_pos;
  logic enter;
  fsn_clip_pos_t [2:0] enter_pos;
  slot_t enter_slot;
  logic retire;
  logic job_full;

  // no transfer is taken in the first cycle after reset
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  assign abort = ctrl_i.abort;
  // polygon vertices borrow the projection pipeline and take the cycle from the input
  assign prim_ready_o = started_q && (abort || (32'(flight_q) + 32'(queue_count) < QueueDepth
                                                && !job_full && !inject_valid));
  assign issue = prim_valid_i && prim_ready_o && !abort;
  // an injected item never enters the output queue, so it needs no room there
  assign inject = inject_valid && started_q && !abort;
  assign enter = issue || inject;
  assign enter_pos = inject ? inject_pos : prim_i.pos;
  assign enter_slot = inject ? job.slot : prim_i.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FlightWidth'(enter) - FlightWidth'(retire);
    end
  end

  // viewport and depth constants of each vertex's slot
  f32_t scale_x;
  f32_t scale_y;
  f32_t scale_z;
  f32_t offset_x;
  f32_t offset_y;
  f32_t offset_z;

  fsn_clip_viewport u_viewport (
      .clk_i,
      .rst_ni,
      .valid_i   (enter),
      .slot_i    (enter_slot),
      .state_i,
      .scale_x_o (scale_x),
      .scale_y_o (scale_y),
      .scale_z_o (scale_z),
      .offset_x_o(offset_x),
      .offset_y_o(offset_y),
      .offset_z_o(offset_z)
  );

  // only some fields of these structs are used here
  /* verilator lint_off UNUSEDSIGNAL */
  fsn_state_t area_state;
  fsn_ctrl_t unused_ctrl;
  logic [2:0] projected_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_ctrl = ctrl_i;

  // projection of the three vertices
  projected_t [2:0] projected;

  for (genvar i = 0; i < 3; i++) begin : g_vertex
    fsn_clip_vertex u_vertex (
        .clk_i,
        .rst_ni,
        .valid_i   (enter),
        .pos_i     (enter_pos[i]),
        .scale_x_i (scale_x),
        .scale_y_i (scale_y),
        .scale_z_i (scale_z),
        .offset_x_i(offset_x),
        .offset_y_i(offset_y),
        .offset_z_i(offset_z),
        .valid_o   (projected_valid[i]),
        .x_o       (projected[i].x),
        .y_o       (projected[i].y),
        .z_o       (projected[i].z),
        .inv_w_o   (projected[i].inv_w)
    );
  end

  // the item fields wait in a RAM ring until the area decision, four stages past the vertices
  logic  meta_valid;
  logic  meta_projection;
  meta_t area_meta;

  fsn_pa_delay #(
      .data_t(logic),
      .DEPTH (VertexLatency)
  ) u_projection (
      .clk_i,
      .rst_ni,
      .valid_i(enter),
      .data_i (inject),
      .valid_o(meta_valid),
      .data_o (meta_projection)
  );

  fsn_pa_delay #(
      .data_t(meta_t),
      .DEPTH (VertexLatency + 4)
  ) u_meta (
      .clk_i,
      .rst_ni,
      .valid_i(1'b0),
      .data_i(
      '{
          kind: inject ? ITEM_TRIANGLE : prim_i.kind,
          needs_clip: !inject && prim_i.needs_clip,
          projection: inject,
          handle: prim_i.handle,
          slot: enter_slot,
          draw_id: prim_i.draw_id
      }
      ),
      .valid_o(),
      .data_o(area_meta)
  );

  logic delta_valid_q;
  logic delta_projection_q;
  projected_t [2:0] delta_vertex_q;

  // clipping jobs

  fsn_fifo #(
      .data_t(job_t),
      .DEPTH (JobDepth)
  ) u_job (
      .clk_i,
      .rst_ni,
      .in_valid_i (issue && prim_i.kind == ITEM_TRIANGLE && prim_i.needs_clip),
      .in_ready_o (),
      .in_data_i  ('{pos: prim_i.pos, slot: prim_i.slot}),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      .count_o    (),
      .full_o     (job_full),
      .empty_o    ()
  );

  assign job_pop = job_valid && (abort || job_done);

  // the slot of the head job stays put until its polygon is finished
  /* verilator lint_off UNUSEDSIGNAL */
  fsn_state_t job_state;
  /* verilator lint_on UNUSEDSIGNAL */
  f32_t job_guard_x;
  f32_t job_guard_y;
  fsn_cull_e job_cull;
  logic job_front_ccw;

  assign job_state = state_i[job.slot];

  always_ff @(posedge clk_i) begin
    job_guard_x <= guard_scale(job_state.viewport_width);
    job_guard_y <= guard_scale(job_state.viewport_height);
    job_cull <= job_state.cull;
    job_front_ccw <= job_state.front_ccw;
  end

  logic polygon_valid;
  fsn_snap_vertex_t [2:0] polygon_vertex;
  logic polygon_front;
  logic polygon_last;
  logic polygon_empty;
  logic polygon_ready;
  logic polygon_degenerate;
  logic polygon_facing;
  logic polygon_idle;

  fsn_clip_poly u_poly (
      .clk_i,
      .rst_ni,
      .abort_i(abort),
      .job_valid_i(job_valid),
      .job_pos_i(job.pos),
      .job_done_o(job_done),
      .guard_x_i(job_guard_x),
      .guard_y_i(job_guard_y),
      .cull_i(job_cull),
      .front_ccw_i(job_front_ccw),
      .inject_valid_o(inject_valid),
      .inject_pos_o(inject_pos),
      .inject_ready_i(inject),
      .project_valid_i(delta_valid_q && delta_projection_q),
      .project_x_i({delta_vertex_q[2].x, delta_vertex_q[1].x, delta_vertex_q[0].x}),
      .project_y_i({delta_vertex_q[2].y, delta_vertex_q[1].y, delta_vertex_q[0].y}),
      .project_z_i({delta_vertex_q[2].z, delta_vertex_q[1].z, delta_vertex_q[0].z}),
      .project_inv_w_i({delta_vertex_q[2].inv_w, delta_vertex_q[1].inv_w, delta_vertex_q[0].inv_w}),
      .out_valid_o(polygon_valid),
      .out_vertex_o(polygon_vertex),
      .out_front_o(polygon_front),
      .out_last_o(polygon_last),
      .out_empty_o(polygon_empty),
      .out_ready_i(polygon_ready),
      .culled_degenerate_o(polygon_degenerate),
      .culled_facing_o(polygon_facing),
      .idle_o(polygon_idle)
  );

  // clamp to the guard band, edge vectors
  delta_t [3:0] delta_q;
  logic in_range_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_valid_q <= 1'b0;
    end else begin
      delta_valid_q <= meta_valid;
    end
  end

  projected_t [2:0] clamped;
  logic in_range;

  always_comb begin
    in_range = 1'b1;
    for (int i = 0; i < 3; i++) begin
      clamped[i]   = projected[i];
      clamped[i].x = clamp(projected[i].x);
      clamped[i].y = clamp(projected[i].y);
      if (clamped[i].x != projected[i].x || clamped[i].y != projected[i].y) begin
        in_range = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    delta_projection_q <= meta_projection;
    delta_vertex_q <= clamped;
    delta_q[0] <= delta_t'(clamped[1].x) - delta_t'(clamped[0].x);
    delta_q[1] <= delta_t'(clamped[2].y) - delta_t'(clamped[0].y);
    delta_q[2] <= delta_t'(clamped[2].x) - delta_t'(clamped[0].x);
    delta_q[3] <= delta_t'(clamped[1].y) - delta_t'(clamped[0].y);
    in_range_q <= in_range;
  end

  // area products in carry-save form
  logic partial_valid_q;
  projected_t [2:0] partial_vertex_q;
  product_t [1:0] partial_sum_q;
  product_t [1:0] partial_carry_q;
  logic partial_in_range_q;
  product_t [1:0] partial_sum;
  product_t [1:0] partial_carry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_valid_q <= 1'b0;
    end else begin
      partial_valid_q <= delta_valid_q;
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_product
    fsn_mul_tree #(
        .AW($bits(delta_t)),
        .BW($bits(delta_t)),
        .PW($bits(product_t)),
        .Signed(1'b1)
    ) u_tree (
        .a_i(delta_q[2*i]),
        .b_i(delta_q[2*i+1]),
        .sum_o(partial_sum[i]),
        .carry_o(partial_carry[i])
    );
  end

  always_ff @(posedge clk_i) begin
    partial_vertex_q   <= delta_vertex_q;
    partial_in_range_q <= in_range_q;
    partial_sum_q      <= partial_sum;
    partial_carry_q    <= partial_carry;
  end

  // difference of the products, a - b as a + ~b + 1 for both rows of b
  logic product_valid_q;
  projected_t [2:0] product_vertex_q;
  product_t difference_q;
  logic product_in_range_q;
  product_t product_first_sum;
  product_t product_first_carry;
  product_t product_sum;
  product_t product_carry;

  always_comb begin
    product_t x;
    product_t y;
    product_t z;
    x = partial_sum_q[0];
    y = partial_carry_q[0];
    z = ~partial_sum_q[1];
    product_first_sum = x ^ y ^ z;
    product_first_carry = ((x & y) | (x & z) | (y & z)) << 1;
    x = product_first_sum;
    y = product_first_carry;
    z = ~partial_carry_q[1];
    product_sum = x ^ y ^ z;
    product_carry = (((x & y) | (x & z) | (y & z)) << 1) | product_t'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= partial_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    product_vertex_q   <= partial_vertex_q;
    product_in_range_q <= partial_in_range_q;
    difference_q       <= product_sum + product_carry + product_t'(1);
  end

  // doubled area
  logic area_valid_q;
  projected_t [2:0] area_vertex_q;
  logic area_in_range_q;
  logic area_zero_q;
  logic area_positive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      area_valid_q <= 1'b0;
    end else begin
      area_valid_q <= product_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    area_vertex_q <= product_vertex_q;
    area_in_range_q <= product_in_range_q;
    area_zero_q <= (difference_q == '0);
    area_positive_q <= (difference_q > 0);
  end

  // final decision
  typedef enum logic [2:0] {
    FATE_PUSH,
    FATE_DEGENERATE,
    FATE_FACING,
    FATE_DROP
  } fate_e;

  logic counter_clockwise;
  logic front;
  fate_e fate;
  queued_t result;

  assign area_state = state_i[area_meta.slot];
  assign counter_clockwise = area_positive_q;
  assign front = (counter_clockwise == area_state.front_ccw);
  assign retire = area_valid_q;

  always_comb begin
    fate = FATE_PUSH;
    if (abort || area_meta.projection) begin
      fate = FATE_DROP;
    end else if (area_meta.kind != ITEM_TRIANGLE) begin
      fate = FATE_PUSH;
    end else if (area_meta.needs_clip) begin
      fate = FATE_PUSH;
    end else if (area_zero_q) begin
      fate = FATE_DEGENERATE;
    end else if (area_state.cull == CULL_BOTH || (area_state.cull == CULL_FRONT && front)
                 || (area_state.cull == CULL_BACK && !front)) begin
      fate = FATE_FACING;
    end

    result = '0;
    result.kind = area_meta.kind;
    result.slot = area_meta.slot;
    result.draw_id = area_meta.draw_id;
    if (area_meta.kind == ITEM_TRIANGLE) begin
      result.polygon = area_meta.needs_clip;
      result.clipped = area_meta.needs_clip || !area_in_range_q;
      result.handle = area_meta.handle;
      result.front_facing = front;
      result.vertex = area_vertex_q;
    end
  end

  // output queue
  logic push;
  logic queue_ready;
  logic head_valid;
  queued_t head;
  logic head_pop;
  logic load;

  assign push = area_valid_q && (fate == FATE_PUSH);

  fsn_fifo #(
      .data_t(queued_t),
      .DEPTH (QueueDepth)
  ) u_queue (
      .clk_i,
      .rst_ni,
      .in_valid_i (push),
      .in_ready_o (queue_ready),
      .in_data_i  (result),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (queue_count),
      .full_o     (),
      .empty_o    ()
  );

  // a placeholder takes the polygon's sub-triangles, then leaves with the last of them
  logic head_wait;
  logic polygon_take;

  assign head_wait = head.polygon && (!polygon_valid || polygon_empty);
  assign load = head_valid && !abort && !head_wait && (!triangle_valid_o || triangle_ready_i);
  assign polygon_take = head_valid && head.polygon && polygon_valid && !abort
                        && (polygon_empty || load);
  assign polygon_ready = polygon_valid && (abort || polygon_take);
  assign head_pop = head_valid && (abort || (load && !head.polygon)
                                   || (polygon_take && polygon_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      triangle_valid_o <= 1'b0;
    end else if (load) begin
      triangle_valid_o <= 1'b1;
    end else if (triangle_ready_i) begin
      triangle_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      triangle_o <= '0;
      triangle_o.kind <= head.kind;
      triangle_o.handle <= head.handle;
      triangle_o.front_facing <= head.front_facing;
      triangle_o.clipped <= head.clipped;
      triangle_o.slot <= head.slot;
      triangle_o.draw_id <= head.draw_id;
      for (int i = 0; i < 3; i++) begin
        triangle_o.vertex[i].x <= head.vertex[i].x;
        triangle_o.vertex[i].y <= head.vertex[i].y;
        triangle_o.vertex[i].z <= head.vertex[i].z;
        triangle_o.vertex[i].inv_w <= head.vertex[i].inv_w;
      end
      if (head.kind == ITEM_TRIANGLE) begin
        triangle_o.vertex[1].bary[0] <= One;
        triangle_o.vertex[2].bary[1] <= One;
      end
      if (head.polygon) begin
        triangle_o.vertex <= polygon_vertex;
        triangle_o.front_facing <= polygon_front;
      end
    end
  end

  // events and errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o <= '0;
      events_o.tri_needs_clip <= area_valid_q && !abort && area_meta.kind == ITEM_TRIANGLE
                                 && !area_meta.projection
                                 && (area_meta.needs_clip || !area_in_range_q);
      events_o.tri_culled_degenerate <= 2'(area_valid_q && (fate == FATE_DEGENERATE))
                                        + 2'(polygon_degenerate);
      events_o.tri_culled_facing <= 2'(area_valid_q && (fate == FATE_FACING)) + 2'(polygon_facing);
    end
  end

  // projection logs no error
  assign err_valid_o = 1'b0;
  assign err_o = '0;

  assign status_o = '{
          idle:
          (
          flight_q == '0
          ) && (
          queue_count == '0
          ) && !
          triangle_valid_o
          && !
          job_valid
          &&
          polygon_idle,
          default: '0
      };

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> queue_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue && prim_i.kind == ITEM_TRIANGLE && prim_i.needs_clip |-> !job_full);
  assert property (@(posedge clk_i) disable iff (!rst_ni) meta_valid == projected_valid[0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> flight_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flight_q <= FlightWidth'(VertexLatency + 8));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   triangle_valid_o && !triangle_ready_i |=> triangle_valid_o && $stable(
      triangle_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prim_valid_i && !prim_ready_o |=> prim_valid_i && $stable(
      prim_i
  ));

endmodule
