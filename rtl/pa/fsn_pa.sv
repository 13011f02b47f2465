module fsn_pa
  import fsn_pkg::*;
  import fsn_pa_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type vertex_t = fsn_vertex_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic vertex_valid_i,
    input vertex_t vertex_i,
    output logic vertex_ready_o,
    input logic draw_valid_i,
    input fsn_draw_t draw_i,
    output logic draw_ready_o,
    input fsn_state_t [STATE_SETS-1:0] state_i,
    input fsn_ctrl_t ctrl_i,
    input logic [15:0] vertex_limit_i,
    output logic prim_valid_o,
    output fsn_prim_t prim_o,
    input logic prim_ready_i,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  localparam logic [31:0] RestartHandle = 32'hffff_ffff;

  typedef enum logic [1:0] {
    DRAW_IDLE,
    DRAW_ACTIVE,
    DRAW_ENDING
  } draw_state_e;

  // float helpers
  function automatic logic signed [32:0] order_key(f32_t value);
    return value[31] ? -$signed({2'b00, value[30:0]}) : $signed({2'b00, value[30:0]});
  endfunction

  function automatic logic less(f32_t a, f32_t b);
    return order_key(a) < order_key(b);
  endfunction

  function automatic logic [3:0] guard_exponent(logic [PIXEL_W:0] size);
    logic [3:0] exponent;
    exponent = 4'd0;
    for (int k = 1; k <= 14; k++) begin
      if ((32'(size) << k) <= 32'd16384) begin
        exponent = 4'(k);
      end
    end
    return exponent;
  endfunction

  function automatic logic beyond_guard(logic [30:0] value, logic [30:0] w, logic [3:0] exponent);
    return {1'b0, value} > {({1'b0, w[30:23]} + 9'(exponent)), w[22:0]};
  endfunction

  function automatic logic usable_component(logic [30:0] value);
    return (value == '0) || (value[30:23] >= 8'd64);
  endfunction

  // draw tracking
  draw_state_e state_q;
  logic [31:0] taken_q;
  logic logged_q;

  // only some fields of these structs are used here
  /* verilator lint_off UNUSEDSIGNAL */
  fsn_draw_t draw_q;
  fsn_state_t draw_state;
  fsn_ctrl_t unused_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_ctrl = ctrl_i;

  logic stage_valid_q;
  token_t stage_q;
  logic token_valid;
  token_t token;

  logic [CountWidth-1:0] queue_count;
  logic space;
  logic abort;

  assign abort = ctrl_i.abort;
  assign draw_state = state_i[draw_q.slot];
  assign space = (32'(queue_count) + 32'(stage_valid_q)) < QueueDepth;

  // no transfer is taken in the first cycle after reset
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // vertex skid
  // The rules below act on the skid's head, a cycle after the port.
  logic skid_ready;
  logic head_valid;
  logic head_drop;
  logic vertex_valid;
  vertex_t vertex;
  logic vertex_ready;

  assign vertex_ready_o = started_q && skid_ready;

  fsn_skid #(
      .data_t(vertex_t)
  ) u_vertex_skid (
      .clk_i,
      .rst_ni,
      .in_valid_i (vertex_valid_i && started_q),
      .in_ready_o (skid_ready),
      .in_data_i  (vertex_i),
      .out_valid_o(head_valid),
      .out_ready_i(vertex_ready),
      .out_data_o (vertex)
  );

  // abort drop
  // Every vertex that the skid holds or the port takes while abort is asserted is dropped, and so
  // is one still presented when it falls, which the port takes later. These are always the oldest
  // vertices in the skid, so a count of them is kept instead of a flag an entry.
  logic port_take;
  logic head_pop;
  logic [1:0] held;
  logic [1:0] held_next;
  logic [1:0] drop_q;
  logic presented_drop_q;

  assign port_take = vertex_valid_i && vertex_ready_o;
  assign head_pop = head_valid && vertex_ready;
  assign held = !skid_ready ? 2'd2 : {1'b0, head_valid};
  assign held_next = held + {1'b0, port_take} - {1'b0, head_pop};
  assign head_drop = (drop_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
      presented_drop_q <= 1'b0;
    end else begin
      if (abort) begin
        drop_q <= held_next;
      end else begin
        drop_q <= drop_q - {1'b0, head_pop && head_drop} + {1'b0, port_take && presented_drop_q};
      end
      presented_drop_q <= vertex_valid_i && !vertex_ready_o && (abort || presented_drop_q);
    end
  end

  assign vertex_valid = head_valid && !head_drop;

  logic seq_match;
  logic seq_ahead;
  logic [DRAW_SEQ_W-1:0] seq_diff;

  assign seq_diff  = vertex.seq - draw_q.seq;
  assign seq_match = (seq_diff == '0);
  assign seq_ahead = (seq_diff != '0) && !seq_diff[DRAW_SEQ_W-1];

  // discard mark
  // A vertex at or behind the newest dropped draw is dropped whether or not a draw is open, so
  // that a stray draw's vertices never end a draw of the next pass. The mark clears once a later
  // vertex is taken, because vertices come in draw order and an old mark would capture new draws
  // after the numbers wrap.
  // A cut draw that had dropped left-over vertices may carry a number ahead of its vertices, so
  // the mark then goes to the newest left-over number, and the cut draw's own number is dropped
  // only exactly, until an open draw takes a vertex. Otherwise the next pass's vertices, which
  // can arrive ahead of their header, would lie behind the mark and be lost.
  logic draw_take;
  logic header_dropped;
  logic draw_cut;
  logic [DRAW_SEQ_W-1:0] mark_q;
  logic mark_valid_q;
  logic [DRAW_SEQ_W-1:0] mark_diff;
  logic mark_behind;
  logic [DRAW_SEQ_W-1:0] cut_seq_q;
  logic cut_valid_q;
  logic [DRAW_SEQ_W-1:0] leftover_seq_q;
  logic leftover_valid_q;
  logic leftover_take;
  logic [15:0] wait_q;
  logic wait_expired;
  logic limit_end;
  logic own;
  logic stray;
  logic vertex_take;

  assign header_dropped = draw_valid_i && draw_ready_o && !draw_i.pass_end &&
      (draw_i.discard || abort);
  assign draw_cut = abort && (state_q != DRAW_IDLE);
  assign mark_diff = vertex.seq - mark_q;
  assign mark_behind = (mark_diff == '0) || mark_diff[DRAW_SEQ_W-1];
  assign own = (state_q == DRAW_ACTIVE) && seq_match;
  assign stray = ((mark_valid_q && mark_behind) || (cut_valid_q && (vertex.seq == cut_seq_q)))
      && !own;
  assign leftover_take = vertex_take && (state_q == DRAW_ACTIVE) && !seq_match && !stray;

  // A draw that the wait limit ends has its ITEM_DRAW_END out before the abort that its error
  // raises, so it sets the mark here as a cut draw would.
  assign limit_end = !abort && (state_q == DRAW_ACTIVE) && wait_expired;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
      mark_valid_q <= 1'b0;
      cut_seq_q <= '0;
      cut_valid_q <= 1'b0;
    end else if (header_dropped) begin
      mark_q <= draw_i.seq;
      mark_valid_q <= 1'b1;
    end else if (draw_cut || limit_end) begin
      mark_q <= leftover_valid_q ? leftover_seq_q : draw_q.seq;
      mark_valid_q <= 1'b1;
      cut_seq_q <= draw_q.seq;
      cut_valid_q <= leftover_valid_q;
    end else if (vertex_take) begin
      if (!mark_behind) begin
        mark_valid_q <= 1'b0;
      end
      if (own) begin
        cut_valid_q <= 1'b0;
      end
    end
  end

  // newest left-over number of the open draw
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leftover_seq_q   <= '0;
      leftover_valid_q <= 1'b0;
    end else if (draw_take) begin
      leftover_valid_q <= 1'b0;
    end else if (leftover_take) begin
      leftover_seq_q   <= vertex.seq;
      leftover_valid_q <= 1'b1;
    end
  end

  assign draw_ready_o = started_q && (abort || ((state_q == DRAW_IDLE) && space));
  assign vertex_ready = abort || head_drop || stray
      || ((state_q == DRAW_ACTIVE) && space && !seq_ahead);

  logic vertex_ends;
  logic count_reached;
  logic count_mismatch;
  logic err_set;

  // vertex wait limit
  // An open draw that is offered no vertex for vertex_limit_i cycles while assembly has room
  // is malformed, so a draw whose vertices never come cannot hold the pass for ever. A vertex
  // that waits at the skid's head counts as offered, and one that leaves it does not, so the
  // limit counts the cycles of the port and is reached in the last of them.
  logic vertex_offered;
  logic [16:0] wait_next;

  assign vertex_offered = vertex_valid_i || (head_valid && !vertex_ready);
  assign wait_next = {1'b0, wait_q} + 17'd1;
  assign wait_expired = !vertex_offered && space && (vertex_limit_i != '0)
      && (wait_next >= {1'b0, vertex_limit_i});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (abort || (state_q != DRAW_ACTIVE) || vertex_offered) begin
      wait_q <= '0;
    end else if (space && !wait_expired) begin
      wait_q <= wait_q + 16'd1;
    end
  end

  assign draw_take = draw_valid_i && draw_ready_o && !abort;
  assign vertex_take = vertex_valid && vertex_ready && !abort;
  assign count_reached = (taken_q + 32'd1 == draw_q.count);
  assign vertex_ends = seq_match && (vertex.last || count_reached);
  assign count_mismatch = seq_match && (vertex.last != count_reached);

  // vertex classification
  vertex_flags_t flags;
  logic [3:0] guard_x;
  logic [3:0] guard_y;

  // guard-band exponents are taken once per draw, from the slot of the header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_x <= '0;
      guard_y <= '0;
    end else if (draw_take) begin
      guard_x <= guard_exponent(state_i[draw_i.slot].viewport_width);
      guard_y <= guard_exponent(state_i[draw_i.slot].viewport_height);
    end
  end

  always_comb begin
    f32_t w_neg;
    w_neg = {!vertex.w[31], vertex.w[30:0]};
    flags.nonfinite = (vertex.x[30:23] == 8'hff) || (vertex.y[30:23] == 8'hff)
                      || (vertex.z[30:23] == 8'hff) || (vertex.w[30:23] == 8'hff);
    flags.outcode[0] = less(vertex.x, w_neg);
    flags.outcode[1] = less(vertex.w, vertex.x);
    flags.outcode[2] = less(vertex.y, w_neg);
    flags.outcode[3] = less(vertex.w, vertex.y);
    flags.outcode[4] = less(vertex.z, 32'd0);
    flags.outcode[5] = less(vertex.w, vertex.z);
    flags.needs_clip = vertex.w[31] || (vertex.w[30:23] == '0) || flags.outcode[4]
                       || flags.outcode[5] || beyond_guard(vertex.x[30:0], vertex.w[30:0], guard_x)
        || beyond_guard(vertex.y[30:0], vertex.w[30:0], guard_y);
    flags.usable = usable_component(vertex.y[30:0]) && usable_component(vertex.w[30:0]);
  end

  // token towards assembly
  always_comb begin
    token_valid = 1'b0;
    token = '0;
    token.topology = draw_q.topology;
    token.provoking_last = draw_state.provoking_last;
    token.cull = draw_state.cull;
    token.cull_ccw = (draw_state.cull == CULL_FRONT) ? draw_state.front_ccw : !draw_state.front_ccw;
    token.slot = draw_q.slot;
    token.draw_id = draw_q.draw_id;
    token.vertex.pos = '{x: vertex.x, y: vertex.y, z: vertex.z, w: vertex.w};
    token.vertex.handle = vertex.handle;
    token.vertex.flags = flags;
    token.restart = draw_q.restart && (vertex.handle == RestartHandle);
    if (draw_take && draw_i.pass_end) begin
      token_valid = !draw_i.discard;
      token.kind = TOKEN_PASS_END;
      token.slot = draw_i.slot;
      token.draw_id = draw_i.draw_id;
    end else if (state_q == DRAW_ENDING && space && !abort) begin
      token_valid = !draw_q.discard;
      token.kind  = TOKEN_DRAW_END;
    end else if (vertex_take && (state_q == DRAW_ACTIVE) && seq_match && !draw_q.discard) begin
      token_valid = 1'b1;
      token.kind  = TOKEN_VERTEX;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= DRAW_IDLE;
      draw_q   <= '0;
      taken_q  <= '0;
      logged_q <= 1'b0;
    end else if (abort) begin
      state_q <= DRAW_IDLE;
    end else begin
      case (state_q)
        // a discarded draw waits for no vertex, its vertices go through the mark
        DRAW_IDLE: begin
          if (draw_take && !draw_i.pass_end && !draw_i.discard) begin
            draw_q   <= draw_i;
            taken_q  <= '0;
            logged_q <= 1'b0;
            state_q  <= (draw_i.count == '0) ? DRAW_ENDING : DRAW_ACTIVE;
          end
        end
        DRAW_ACTIVE: begin
          if (vertex_valid && space && seq_ahead && !stray) begin
            state_q <= DRAW_ENDING;
          end else if (vertex_take && seq_match) begin
            taken_q <= taken_q + 32'd1;
            if (vertex_ends) begin
              state_q <= DRAW_ENDING;
            end
          end else if (wait_expired) begin
            state_q <= DRAW_ENDING;
          end
          if (err_set) begin
            logged_q <= 1'b1;
          end
        end
        default: begin
          if (space) begin
            state_q <= DRAW_IDLE;
          end
        end
      endcase
    end
  end

  // malformed draw report
  assign err_set = !abort && (state_q == DRAW_ACTIVE) && !logged_q && (wait_expired ||
      (vertex_valid && space && !stray &&
       (seq_ahead || (vertex_take && (!seq_match || count_mismatch)))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o <= '0;
    end else begin
      err_valid_o <= err_set;
      if (err_set) begin
        err_o.code  <= ERR_VERTEX_COUNT;
        err_o.abort <= 1'b1;
        err_o.info  <= {7'd0, wait_expired, draw_q.draw_id, draw_q.seq};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= token_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_valid) begin
      stage_q <= token;
    end
  end

  // assembly, culling and release in order
  fsn_pa_assemble u_assemble (
      .clk_i,
      .rst_ni,
      .abort_i(abort),
      .stage_valid_i(stage_valid_q),
      .stage_i(stage_q),
      .prim_valid_o,
      .prim_o,
      .prim_ready_i,
      .queue_count_o(queue_count),
      .events_o
  );

  assign status_o = '{
          idle: (state_q == DRAW_IDLE) && !stage_valid_q && (queue_count == '0) && !prim_valid_o,
          default: '0
      };

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   vertex_valid_i && !vertex_ready_o |=> vertex_valid_i && $stable(
      vertex_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   draw_valid_i && !draw_ready_o |=> draw_valid_i && $stable(
      draw_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(draw_take && vertex_take && !stray));
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_q <= held);
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_drop |-> head_valid && vertex_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) presented_drop_q |-> vertex_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !started_q |-> !vertex_ready_o);

endmodule
