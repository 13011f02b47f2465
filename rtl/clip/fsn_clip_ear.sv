module fsn_clip_ear
  import fsn_pkg::*;
#(
    parameter  int unsigned VERTICES  = 9,
    parameter  int unsigned INDEX_W   = 4,
    localparam int unsigned AreaWidth = 2 * FIX_W + 6
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     abort_i,
    input  logic                                     start_i,
    input  logic        [  INDEX_W-1:0]              count_i,
    input  logic                                     positive_i,
    output logic                                     area_valid_o,
    output logic        [          2:0][INDEX_W-1:0] area_index_o,
    output logic        [  INDEX_W-1:0]              area_tag_o,
    input  logic                                     area_valid_i,
    input  logic        [  INDEX_W-1:0]              area_tag_i,
    input  logic signed [AreaWidth-1:0]              area_i,
    output logic                                     push_valid_o,
    output logic        [          2:0][INDEX_W-1:0] push_index_o,
    output logic                                     push_last_o,
    output logic                                     push_empty_o,
    input  logic                                     push_ready_i,
    output logic                                     done_o,
    output logic                                     culled_o
);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [VERTICES-1:0] mask_t;

  // area tags: the ear itself, the three edges of the ear against one vertex, then the three
  // vertices of one triangle against an edge of the other
  localparam index_t TagEar = index_t'(0);
  localparam index_t TagEdge0 = index_t'(1);
  localparam index_t TagEdge1 = index_t'(2);
  localparam index_t TagEdge2 = index_t'(3);
  localparam index_t TagSide0 = index_t'(4);
  localparam index_t TagSide1 = index_t'(5);
  localparam index_t TagSide2 = index_t'(6);
  localparam index_t TagSideLast = index_t'(7);
  localparam int unsigned MaxSent = VERTICES - 3;

  typedef enum logic [2:0] {
    EAR_IDLE,
    EAR_TEST,
    EAR_WAIT,
    EAR_DECIDE,
    EAR_SEND,
    EAR_FINAL,
    EAR_FINAL_SEND,
    EAR_GIVE_UP
  } state_e;

  function automatic index_t first_alive(mask_t mask);
    for (int i = 0; i < VERTICES; i++) begin
      if (mask[i]) begin
        return index_t'(i);
      end
    end
    return '0;
  endfunction

  function automatic index_t last_alive(mask_t mask);
    for (int i = VERTICES - 1; i >= 0; i--) begin
      if (mask[i]) begin
        return index_t'(i);
      end
    end
    return '0;
  endfunction

  function automatic logic later_exists(mask_t mask, index_t index);
    for (int i = 0; i < VERTICES; i++) begin
      if (mask[i] && index_t'(i) > index) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic index_t later_alive(mask_t mask, index_t index);
    for (int i = 0; i < VERTICES; i++) begin
      if (mask[i] && index_t'(i) > index) begin
        return index_t'(i);
      end
    end
    return first_alive(mask);
  endfunction

  function automatic index_t earlier_alive(mask_t mask, index_t index);
    for (int i = VERTICES - 1; i >= 0; i--) begin
      if (mask[i] && index_t'(i) < index) begin
        return index_t'(i);
      end
    end
    return last_alive(mask);
  endfunction

  // the two-bit corner numbers never reach 3
  function automatic index_t corner_of(index_t [2:0] corners, logic [1:0] which);
    case (which)
      2'd1: return corners[1];
      2'd2: return corners[2];
      default: return corners[0];
    endcase
  endfunction

  state_e state_q;
  mask_t alive_q;
  index_t remaining_q;
  index_t count_q;
  logic positive_q;
  index_t tip_q;
  logic scan_q;
  index_t vertex_q;
  logic [1:0] edge_q;
  logic [2:0] pending_q;
  logic ear_ok_q;
  logic contained_q;
  logic run_q;
  index_t [MaxSent-1:0][2:0] sent_q;
  index_t sent_count_q;
  logic separate_q;
  index_t pick_q;
  logic [2:0] side_edge_q;
  logic [1:0] side_vertex_q;
  logic side_run_q;
  logic side_found_q;
  logic overlap_q;

  index_t prev;
  index_t next;
  logic candidate;
  logic nonnegative;
  mask_t removed;
  logic [2**INDEX_W-1:0] alive_flags;
  index_t [2:0] ear;
  index_t [2:0] sent;
  index_t [2:0] side_index;
  index_t side_tag;
  logic outside;
  logic side_scan_end;
  logic [1:0] side_first;
  logic [1:0] side_second;

  assign prev = earlier_alive(alive_q, tip_q);
  assign next = later_alive(alive_q, tip_q);
  assign alive_flags = (2 ** INDEX_W)'(alive_q);
  assign candidate = (vertex_q < count_q) && alive_flags[vertex_q] && vertex_q != prev
                     && vertex_q != tip_q && vertex_q != next;
  assign nonnegative = positive_q ? (area_i >= 0) : (area_i <= 0);
  assign removed = alive_q & ~(mask_t'(1) << tip_q);
  assign ear = {next, tip_q, prev};
  assign outside = positive_q ? (area_i <= 0) : (area_i >= 0);

  // one vertex of a sent sub-triangle against an edge of the ear, or the reverse
  always_comb begin
    sent = '0;
    for (int i = 0; i < MaxSent; i++) begin
      if (pick_q == index_t'(i)) begin
        sent = sent_q[i];
      end
    end
    side_first  = (side_edge_q < 3'd3) ? side_edge_q[1:0] : 2'(side_edge_q - 3'd3);
    side_second = (side_first == 2'd2) ? 2'd0 : side_first + 2'd1;
    if (side_edge_q < 3'd3) begin
      side_index = {
        corner_of(sent, side_vertex_q), corner_of(ear, side_second), corner_of(ear, side_first)
      };
    end else begin
      side_index = {
        corner_of(ear, side_vertex_q), corner_of(sent, side_second), corner_of(sent, side_first)
      };
    end
    case (side_vertex_q)
      2'd0: side_tag = TagSide0;
      2'd1: side_tag = TagSide1;
      default: side_tag = (side_edge_q == 3'd5) ? TagSideLast : TagSide2;
    endcase
  end

  // area requests
  always_comb begin
    area_valid_o = 1'b0;
    area_tag_o   = TagEar;
    area_index_o = {next, tip_q, prev};
    if (!abort_i && (state_q == EAR_TEST || state_q == EAR_FINAL) && scan_q && separate_q) begin
      area_valid_o = 1'b1;
      area_tag_o   = side_tag;
      area_index_o = side_index;
    end else if (!abort_i && state_q == EAR_TEST) begin
      if (!scan_q) begin
        area_valid_o = 1'b1;
      end else if (candidate) begin
        area_valid_o = 1'b1;
        case (edge_q)
          2'd0: begin
            area_tag_o   = TagEdge0;
            area_index_o = {vertex_q, tip_q, prev};
          end
          2'd1: begin
            area_tag_o   = TagEdge1;
            area_index_o = {vertex_q, next, tip_q};
          end
          default: begin
            area_tag_o   = TagEdge2;
            area_index_o = {vertex_q, prev, next};
          end
        endcase
      end
    end else if (!abort_i && state_q == EAR_FINAL && !scan_q) begin
      area_valid_o = 1'b1;
    end
  end

  // sub-triangle pushes
  always_comb begin
    push_valid_o = 1'b0;
    push_index_o = {next, tip_q, prev};
    push_last_o  = 1'b0;
    push_empty_o = 1'b0;
    case (state_q)
      EAR_SEND: begin
        push_valid_o = !abort_i;
      end
      EAR_FINAL_SEND: begin
        push_valid_o = !abort_i;
        push_last_o  = 1'b1;
        push_empty_o = !ear_ok_q || overlap_q;
      end
      EAR_GIVE_UP: begin
        push_valid_o = !abort_i;
        push_last_o  = 1'b1;
        push_empty_o = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign side_scan_end = (side_vertex_q == 2'd2) && (side_edge_q == 3'd5)
                         && (pick_q == sent_count_q - 1'b1);

  assign done_o = push_valid_o && push_ready_i && push_last_o;
  assign culled_o = push_valid_o && push_ready_i && state_q == EAR_GIVE_UP;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EAR_IDLE;
      alive_q <= '0;
      remaining_q <= '0;
      count_q <= '0;
      positive_q <= 1'b0;
      tip_q <= '0;
      scan_q <= 1'b0;
      vertex_q <= '0;
      edge_q <= '0;
      pending_q <= '0;
      ear_ok_q <= 1'b0;
      contained_q <= 1'b0;
      run_q <= 1'b0;
      sent_q <= '0;
      sent_count_q <= '0;
      separate_q <= 1'b0;
      pick_q <= '0;
      side_edge_q <= '0;
      side_vertex_q <= '0;
      side_run_q <= 1'b0;
      side_found_q <= 1'b0;
      overlap_q <= 1'b0;
    end else if (abort_i) begin
      state_q <= EAR_IDLE;
    end else begin
      pending_q <= pending_q + 3'(area_valid_o) - 3'(area_valid_i);

      // results
      if (area_valid_i) begin
        case (area_tag_i)
          TagEar:   ear_ok_q <= positive_q ? (area_i > 0) : (area_i < 0);
          TagEdge0: run_q <= nonnegative;
          TagEdge1: run_q <= run_q && nonnegative;
          TagEdge2: begin
            if (run_q && nonnegative) begin
              contained_q <= 1'b1;
            end
          end
          TagSide0: side_run_q <= outside;
          TagSide1: side_run_q <= side_run_q && outside;
          TagSide2: side_found_q <= side_found_q || (side_run_q && outside);
          default: begin
            if (!side_found_q && !(side_run_q && outside)) begin
              overlap_q <= 1'b1;
            end
            side_found_q <= 1'b0;
          end
        endcase
      end

      if (scan_q && separate_q && (state_q == EAR_TEST || state_q == EAR_FINAL)) begin
        if (side_vertex_q != 2'd2) begin
          side_vertex_q <= side_vertex_q + 1'b1;
        end else begin
          side_vertex_q <= '0;
          if (side_edge_q != 3'd5) begin
            side_edge_q <= side_edge_q + 1'b1;
          end else begin
            side_edge_q <= '0;
            pick_q <= pick_q + 1'b1;
          end
        end
      end

      case (state_q)
        EAR_IDLE: begin
          if (start_i) begin
            state_q <= EAR_TEST;
            alive_q <= mask_t'((1 << count_i) - 1);
            remaining_q <= count_i;
            count_q <= count_i;
            positive_q <= positive_i;
            tip_q <= '0;
            scan_q <= 1'b0;
            pending_q <= '0;
            sent_count_q <= '0;
          end
        end

        EAR_TEST: begin
          if (!scan_q) begin
            scan_q <= 1'b1;
            vertex_q <= '0;
            edge_q <= '0;
            contained_q <= 1'b0;
            separate_q <= 1'b0;
            pick_q <= '0;
            side_edge_q <= '0;
            side_vertex_q <= '0;
            side_found_q <= 1'b0;
            overlap_q <= 1'b0;
          end else if (separate_q) begin
            if (side_scan_end) begin
              separate_q <= 1'b0;
              state_q <= EAR_WAIT;
            end
          end else if (vertex_q >= count_q) begin
            if (sent_count_q == '0) begin
              state_q <= EAR_WAIT;
            end else begin
              separate_q <= 1'b1;
            end
          end else if (candidate && edge_q != 2'd2) begin
            edge_q <= edge_q + 1'b1;
          end else begin
            edge_q   <= '0;
            vertex_q <= vertex_q + 1'b1;
          end
        end

        EAR_WAIT: begin
          if (pending_q == 3'(area_valid_i)) begin
            state_q <= EAR_DECIDE;
          end
        end

        EAR_DECIDE: begin
          scan_q <= 1'b0;
          if (ear_ok_q && !contained_q && !overlap_q) begin
            state_q <= EAR_SEND;
          end else if (later_exists(alive_q, tip_q)) begin
            tip_q   <= later_alive(alive_q, tip_q);
            state_q <= EAR_TEST;
          end else begin
            state_q <= EAR_GIVE_UP;
          end
        end

        EAR_SEND: begin
          if (push_ready_i) begin
            for (int i = 0; i < MaxSent; i++) begin
              if (sent_count_q == index_t'(i)) begin
                sent_q[i] <= ear;
              end
            end
            sent_count_q <= sent_count_q + 1'b1;
            alive_q <= removed;
            remaining_q <= remaining_q - 1'b1;
            if (remaining_q == index_t'(4)) begin
              tip_q   <= later_alive(removed, first_alive(removed));
              state_q <= EAR_FINAL;
            end else begin
              tip_q   <= first_alive(removed);
              state_q <= EAR_TEST;
            end
          end
        end

        EAR_FINAL: begin
          if (!scan_q) begin
            scan_q <= 1'b1;
            separate_q <= 1'b1;
            pick_q <= '0;
            side_edge_q <= '0;
            side_vertex_q <= '0;
            side_found_q <= 1'b0;
            overlap_q <= 1'b0;
          end else if (separate_q) begin
            if (side_scan_end) begin
              separate_q <= 1'b0;
            end
          end else if (pending_q == 3'(area_valid_i)) begin
            scan_q  <= 1'b0;
            state_q <= EAR_FINAL_SEND;
          end
        end

        EAR_FINAL_SEND, EAR_GIVE_UP: begin
          if (push_ready_i) begin
            state_q <= EAR_IDLE;
          end
        end

        default: begin
          state_q <= EAR_IDLE;
        end
      endcase
    end
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == EAR_IDLE);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> count_i > index_t'(3) && count_i <= index_t'(VERTICES));
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q <= 3'd4);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == EAR_TEST || state_q == EAR_SEND |-> remaining_q > index_t'(3));

endmodule
