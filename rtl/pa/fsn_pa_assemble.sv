module fsn_pa_assemble
  import fsn_pkg::*;
  import fsn_pa_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic stage_valid_i,
    input token_t stage_i,
    output logic prim_valid_o,
    output fsn_prim_t prim_o,
    input logic prim_ready_i,
    output logic [CountWidth-1:0] queue_count_o,
    output fsn_events_t events_o
);

  typedef enum logic [2:0] {
    CULL_KEEP,
    CULL_NONFINITE,
    CULL_FRUSTUM,
    CULL_DEGENERATE,
    CULL_FACING
  } cull_e;

  typedef struct packed {
    fsn_prim_t prim;
    cull_e early;
    logic facing_test;
    logic cull_ccw;
  } entry_t;

  typedef struct packed {
    logic decisive;
    logic positive;
  } decision_t;

  // assembly
  logic [1:0] seen_q;
  logic [1:0] list_phase_q;
  logic odd_q;
  assembly_vertex_t hub_q;
  assembly_vertex_t older_q;
  assembly_vertex_t newer_q;

  logic assembling;
  logic form;
  assembly_vertex_t [2:0] wound;
  logic [1:0] provoking;
  assembly_vertex_t [2:0] ordered;
  entry_t entry;
  logic entry_valid;

  assign assembling = stage_valid_i && !abort_i && (stage_i.kind == TOKEN_VERTEX) && !stage_i.restart;

  always_comb begin
    form = 1'b0;
    wound = '0;
    provoking = '0;
    case (stage_i.topology)
      TOPO_STRIP: begin
        form = (seen_q == 2'd2);
        wound[0] = older_q;
        wound[1] = odd_q ? stage_i.vertex : newer_q;
        wound[2] = odd_q ? newer_q : stage_i.vertex;
        provoking = !stage_i.provoking_last ? 2'd0 : (odd_q ? 2'd1 : 2'd2);
      end
      TOPO_FAN: begin
        form = (seen_q == 2'd2);
        wound[0] = hub_q;
        wound[1] = newer_q;
        wound[2] = stage_i.vertex;
        provoking = stage_i.provoking_last ? 2'd2 : 2'd1;
      end
      default: begin
        form = (list_phase_q == 2'd2);
        wound[0] = older_q;
        wound[1] = newer_q;
        wound[2] = stage_i.vertex;
        provoking = stage_i.provoking_last ? 2'd2 : 2'd0;
      end
    endcase
    form = form && assembling;
    case (provoking)
      2'd1: ordered = {wound[0], wound[2], wound[1]};
      2'd2: ordered = {wound[1], wound[0], wound[2]};
      default: ordered = wound;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      list_phase_q <= '0;
      odd_q <= 1'b0;
    end else if (abort_i || (stage_valid_i && (stage_i.kind != TOKEN_VERTEX || stage_i.restart)))
    begin
      seen_q <= '0;
      list_phase_q <= '0;
      odd_q <= 1'b0;
    end else if (assembling) begin
      if (seen_q != 2'd2) begin
        seen_q <= seen_q + 2'd1;
      end
      list_phase_q <= (list_phase_q == 2'd2) ? 2'd0 : list_phase_q + 2'd1;
      if (seen_q == 2'd2) begin
        odd_q <= !odd_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (assembling) begin
      if (seen_q == 2'd0) begin
        hub_q <= stage_i.vertex;
      end
      if (stage_i.topology == TOPO_LIST) begin
        if (list_phase_q == 2'd0) begin
          older_q <= stage_i.vertex;
        end
        if (list_phase_q == 2'd1) begin
          newer_q <= stage_i.vertex;
        end
      end else begin
        older_q <= newer_q;
        newer_q <= stage_i.vertex;
      end
    end
  end

  // cull decisions known at assembly
  logic [5:0] common_outcode;
  logic repeated;
  logic any_nonfinite;


  always_comb begin
    any_nonfinite = ordered[0].flags.nonfinite || ordered[1].flags.nonfinite
                    || ordered[2].flags.nonfinite;
    common_outcode = ordered[0].flags.outcode & ordered[1].flags.outcode & ordered[2].flags.outcode;
    repeated = ({ordered[0].pos.x, ordered[0].pos.y, ordered[0].pos.w}
                == {ordered[1].pos.x, ordered[1].pos.y, ordered[1].pos.w})
               || ({ordered[1].pos.x, ordered[1].pos.y, ordered[1].pos.w}
                == {ordered[2].pos.x, ordered[2].pos.y, ordered[2].pos.w})
               || ({ordered[2].pos.x, ordered[2].pos.y, ordered[2].pos.w}
                == {ordered[0].pos.x, ordered[0].pos.y, ordered[0].pos.w});

    entry = '0;
    entry_valid = 1'b0;
    entry.prim.slot = stage_i.slot;
    entry.prim.draw_id = stage_i.draw_id;
    entry.cull_ccw = stage_i.cull_ccw;
    if (stage_valid_i && !abort_i && stage_i.kind == TOKEN_DRAW_END) begin
      entry_valid = 1'b1;
      entry.prim.kind = ITEM_DRAW_END;
    end else if (stage_valid_i && !abort_i && stage_i.kind == TOKEN_PASS_END) begin
      entry_valid = 1'b1;
      entry.prim.kind = ITEM_PASS_END;
    end else if (form) begin
      entry_valid = 1'b1;
      entry.prim.kind = ITEM_TRIANGLE;
      for (int i = 0; i < 3; i++) begin
        entry.prim.pos[i] = ordered[i].pos;
        entry.prim.handle[i] = ordered[i].handle;
      end
      entry.prim.needs_clip = ordered[0].flags.needs_clip || ordered[1].flags.needs_clip
                              || ordered[2].flags.needs_clip;
      entry.facing_test = (stage_i.cull == CULL_FRONT) || (stage_i.cull == CULL_BACK);
      if (any_nonfinite) begin
        entry.early = CULL_NONFINITE;
      end else if (common_outcode != '0) begin
        entry.early = CULL_FRUSTUM;
      end else if (repeated) begin
        entry.early = CULL_DEGENERATE;
      end else if (stage_i.cull == CULL_BOTH) begin
        entry.early = CULL_FACING;
      end else begin
        entry.early = CULL_KEEP;
      end
    end
  end

  // determinant
  logic det_valid;
  decision_t det_result;

  fsn_pa_det u_det (
      .clk_i,
      .rst_ni,
      .valid_i(entry_valid),
      .x_i({entry.prim.pos[2].x, entry.prim.pos[1].x, entry.prim.pos[0].x}),
      .y_i({entry.prim.pos[2].y, entry.prim.pos[1].y, entry.prim.pos[0].y}),
      .w_i({entry.prim.pos[2].w, entry.prim.pos[1].w, entry.prim.pos[0].w}),
      .usable_i(ordered[0].flags.usable && ordered[1].flags.usable && ordered[2].flags.usable),
      .valid_o(det_valid),
      .decisive_o(det_result.decisive),
      .positive_o(det_result.positive)
  );

  // queues
  logic entry_ready;
  logic head_valid;
  entry_t head;
  logic head_pop;
  logic decision_valid;
  decision_t decision;
  logic decision_ready;

  fsn_fifo #(
      .data_t(entry_t),
      .DEPTH (QueueDepth)
  ) u_queue (
      .clk_i,
      .rst_ni,
      .in_valid_i (entry_valid),
      .in_ready_o (entry_ready),
      .in_data_i  (entry),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (queue_count_o),
      .full_o     (),
      .empty_o    ()
  );

  fsn_fifo #(
      .data_t(decision_t),
      .DEPTH (QueueDepth)
  ) u_decisions (
      .clk_i,
      .rst_ni,
      .in_valid_i (det_valid),
      .in_ready_o (decision_ready),
      .in_data_i  (det_result),
      .out_valid_o(decision_valid),
      .out_ready_i(head_pop),
      .out_data_o (decision),
      .count_o    (),
      .full_o     (),
      .empty_o    ()
  );

  // release in order
  cull_e verdict;
  logic  load;

  always_comb begin
    verdict = head.early;
    if (head.early == CULL_KEEP && head.facing_test && decision.decisive
        && decision.positive == head.cull_ccw) begin
      verdict = CULL_FACING;
    end
  end

  assign load = head_valid && decision_valid && !abort_i && verdict == CULL_KEEP
                && (!prim_valid_o || prim_ready_i);
  assign head_pop = head_valid && decision_valid && (abort_i || verdict != CULL_KEEP || load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prim_valid_o <= 1'b0;
    end else if (load) begin
      prim_valid_o <= 1'b1;
    end else if (prim_ready_i) begin
      prim_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      prim_o <= head.prim;
    end
  end

  // events
  logic culled;

  assign culled = head_pop && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o <= '0;
      events_o.tri_assembled <= form;
      events_o.tri_culled_nonfinite <= culled && (verdict == CULL_NONFINITE);
      events_o.tri_culled_frustum <= culled && (verdict == CULL_FRUSTUM);
      events_o.tri_culled_degenerate <= 2'(culled && (verdict == CULL_DEGENERATE));
      events_o.tri_culled_facing <= 2'(culled && (verdict == CULL_FACING));
    end
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_valid |-> entry_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) det_valid |-> decision_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) decision_valid |-> head_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prim_valid_o && !prim_ready_i |=> prim_valid_o && $stable(
      prim_o
  ));

endmodule
