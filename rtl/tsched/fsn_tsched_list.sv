module fsn_tsched_list
  import fsn_pkg::*;
#(
    parameter int unsigned VERTEX_MAX = 96,
    parameter int unsigned VERTEX_WIDTH = 7,
    localparam int unsigned Slots = STATE_SETS,
    localparam int unsigned SlotWidth = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,
    input fsn_ctrl_t ctrl_i,
    input logic [ADDR_W-1:12] pool_base_i,
    input logic [31:0] pool_limit_i,
    input logic [EPOCH_W-1:0] epoch_i,
    input logic load_any_i,
    input logic drained_i,
    input logic buffer_free_valid_i,
    input logic buffer_free_i,
    input logic rec_valid_i,
    input logic [1:0] rec_kind_i,
    // the reader sets a tile's buffer, reload and partial flags itself
    // verilator lint_off UNUSEDSIGNAL
    input fsn_tile_t rec_tile_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [127:0] rec_header_i,
    input logic rec_error_i,
    input fsn_err_code_e rec_code_i,
    input logic rec_spilled_i,
    output logic rec_ready_o,
    output logic tile_done_o,
    input logic block_beat_valid_i,
    input fsn_mem_rdata_t block_beat_i,
    output logic block_pop_o,
    input logic [VERTEX_WIDTH-1:0] span_low_i,
    input logic [VERTEX_WIDTH-1:0] span_high_i,
    input logic vertex_beat_valid_i,
    input fsn_mem_rdata_t vertex_beat_i,
    output logic vertex_pop_o,
    output logic state_req_valid_o,
    output addr_t state_req_addr_o,
    input logic state_req_accept_i,
    input logic state_rsp_valid_i,
    input fsn_mem_rdata_t rd_data_i,
    input logic fetch_empty_i,
    output logic drain_o,
    output logic partial_o,
    output logic item_valid_o,
    output fsn_render_item_t item_o,
    input logic item_ready_i,
    output logic reload_valid_o,
    output fsn_tile_t reload_o,
    input logic reload_ready_i,
    input logic reload_done_i,
    output fsn_render_state_t [STATE_SETS-1:0] rstate_o,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_events_t events_o,
    output logic idle_o,
    output logic render_done_o
);

  localparam int unsigned RecordWidth = PB_VERTEX_W;
  localparam int unsigned VertexWidth = VERTEX_WIDTH;
  localparam int unsigned VertexMax = VERTEX_MAX;

  localparam logic [1:0] RecTile = 2'd0;
  localparam logic [1:0] RecEntry = 2'd1;
  localparam logic [1:0] RecEnd = 2'd2;

  typedef enum logic [4:0] {
    LIST_IDLE,
    LIST_TILE,
    LIST_RELOAD,
    LIST_RELOAD_WAIT,
    LIST_START,
    LIST_ENTRY,
    LIST_BLOCK_DATA,
    LIST_STATE,
    LIST_STATE_DRAIN,
    LIST_STATE_READ,
    LIST_STATE_DATA,
    LIST_VERTEX,
    LIST_VERTEX_DATA,
    LIST_EMIT,
    LIST_EMIT_WAIT,
    LIST_END,
    LIST_FAULT,
    LIST_DRAIN
  } list_state_e;

  list_state_e state_q;

  fsn_tile_t tile_q;
  // headers and block headers are kept whole, though not every field is read yet
  // verilator lint_off UNUSEDSIGNAL
  logic [127:0] header_q;
  logic [31:0] block_q;
  logic [31:0] mask_q;
  logic [31:0] emit_mask_q;
  logic [127:0] block_header_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [31:0][25:0] index_q;
  logic [3:0] block_beat_q;
  logic [1:0] buffer_busy_q;
  logic next_buffer_q;
  logic [SlotWidth-1:0] slot_q;
  addr_t state_addr_q;
  logic [15:0] tiles_started_q;
  logic [15:0] tiles_done_q;
  logic [SlotWidth-1:0] victim;
  logic victim_found;
  logic [SlotWidth-1:0] hit_slot;
  logic hit;
  logic [VertexWidth-1:0] vmin_q;
  logic [VertexWidth-1:0] vmax_q;
  logic [4:0] emit_index;
  logic [1:0] emit_vertex_q;
  logic [2:0][RecordWidth-1:0] emit_record_q;
  logic [1:0] emit_flags_q;
  logic fault_q;
  logic state_fault;
  fsn_err_code_e fault_code_q;
  logic partial_q;
  logic reload_pending_q;
  logic render_done_q;
  logic wide;
  logic vertex_done;
  logic vertex_read;
  logic [VertexWidth-1:0] vertex_read_index;
  logic [RecordWidth-1:0] vertex_read_record;

  // a block header that does not fit the pool or its own counts
  assign state_fault = block_header_q[31:0] >= pool_limit_i || block_header_q[39:32] > 8'd32 ||
      8'(fsn_highest_bit(
      mask_q
  )) >= block_header_q[39:32] || block_header_q[47:40] > 8'(VertexMax) ||
      8'(vmax_q) >= block_header_q[47:40];

  // render-side state cache
  fsn_tsched_slots u_slots (
      .clk_i,
      .rst_ni,
      .pointer_i(block_header_q[31:0]),
      .epoch_i(epoch_i),
      .tiles_started_i(tiles_started_q),
      .tiles_done_i(tiles_done_q),
      .slot_i(slot_q),
      .hit_o(hit),
      .hit_slot_o(hit_slot),
      .victim_found_o(victim_found),
      .victim_o(victim),
      .use_i(state_q == LIST_STATE && !state_fault && hit),
      .evict_i(state_q == LIST_STATE && !state_fault && !hit && victim_found),
      .read_start_i(state_req_accept_i),
      .beat_valid_i(state_q == LIST_STATE_DATA && state_rsp_valid_i),
      .beat_i(rd_data_i),
      .flush_i((state_q == LIST_STATE_DRAIN && drained_i && !item_valid_o) || ctrl_i.pool_release),
      .rstate_o
  );

  // vertex table, filled from the span of the block's masked triangles
  assign wide = block_header_q[48];

  fsn_tsched_vertex #(
      .RECORD_WIDTH(RecordWidth),
      .DEPTH(VertexMax + 32)
  ) u_vertex (
      .clk_i,
      .rst_ni,
      .prepare_i(state_q == LIST_STATE),
      .start_i(state_q == LIST_VERTEX),
      .active_i(state_q == LIST_VERTEX_DATA),
      .drain_i(state_q == LIST_DRAIN),
      .wide_i(wide),
      .low_i(vmin_q),
      .high_i(vmax_q),
      .beat_valid_i(vertex_beat_valid_i),
      .beat_i(vertex_beat_i),
      .beat_pop_o(vertex_pop_o),
      .done_o(vertex_done),
      .read_i(vertex_read),
      .read_index_i(vertex_read_index),
      .read_record_o(vertex_read_record)
  );

  // lowest triangle still to emit
  always_comb begin
    emit_index = '0;
    for (int i = 31; i >= 0; i--) begin
      if (emit_mask_q[i]) emit_index = 5'(i);
    end
  end

  assign vertex_read = (state_q == LIST_EMIT) && (emit_vertex_q != 2'd3);

  always_comb begin
    unique case (emit_vertex_q)
      2'd0: vertex_read_index = index_q[emit_index][VertexWidth-1:0];
      2'd1: vertex_read_index = index_q[emit_index][8+:VertexWidth];
      2'd2: vertex_read_index = index_q[emit_index][16+:VertexWidth];
      default: vertex_read_index = '0;
    endcase
  end

  // list reader, taking the fetch's records in order
  always_comb begin
    rec_ready_o = 1'b0;
    tile_done_o = 1'b0;
    unique case (state_q)
      LIST_TILE:
      rec_ready_o = rec_valid_i && (rec_kind_i != RecTile || rec_error_i || !buffer_busy_q[next_buffer_q]);
      LIST_ENTRY: begin
        rec_ready_o = rec_valid_i;
        tile_done_o = rec_valid_i && rec_kind_i == RecEnd;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LIST_IDLE;
      tile_q <= '0;
      header_q <= '0;
      block_q <= '0;
      mask_q <= '0;
      emit_mask_q <= '0;
      block_header_q <= '0;
      index_q <= '0;
      block_beat_q <= '0;
      next_buffer_q <= 1'b0;
      slot_q <= '0;
      state_addr_q <= '0;
      tiles_started_q <= '0;
      vmin_q <= '0;
      vmax_q <= '0;
      emit_vertex_q <= '0;
      emit_record_q <= '0;
      emit_flags_q <= '0;
      fault_q <= 1'b0;
      fault_code_q <= ERR_NONE;
      partial_q <= 1'b0;
      render_done_q <= 1'b0;
    end else begin
      fault_q <= 1'b0;
      render_done_q <= 1'b0;

      unique case (state_q)
        LIST_IDLE: begin
          if (ctrl_i.render_start) begin
            state_q <= LIST_TILE;
            next_buffer_q <= 1'b0;
            tiles_started_q <= '0;
            partial_q <= ctrl_i.render_partial;
          end
        end

        // an end with no tile open closes a partial render without work
        LIST_TILE: begin
          if (rec_ready_o) begin
            if (rec_kind_i == RecTile && rec_error_i) begin
              state_q <= LIST_DRAIN;
            end else if (rec_kind_i == RecTile) begin
              tile_q <= '{
                  tile_x: rec_tile_i.tile_x,
                  tile_y: rec_tile_i.tile_y,
                  buffer: next_buffer_q,
                  reload: rec_spilled_i,
                  last: rec_tile_i.last,
                  partial: partial_q
              };
              header_q <= rec_header_i;
              state_q <= (rec_spilled_i || load_any_i) ? LIST_RELOAD : LIST_START;
            end else if (rec_kind_i == RecEnd) begin
              render_done_q <= 1'b1;
              state_q <= LIST_IDLE;
            end else begin
              fault_q <= (rec_code_i != ERR_NONE);
              fault_code_q <= rec_code_i;
              state_q <= LIST_DRAIN;
            end
          end
        end

        // the tile start waits until the buffer holds the reloaded tile
        LIST_RELOAD: begin
          if (reload_ready_i) state_q <= LIST_RELOAD_WAIT;
        end

        LIST_RELOAD_WAIT: begin
          if (reload_done_i) state_q <= LIST_START;
        end

        LIST_START: begin
          if (item_ready_i) begin
            tiles_started_q <= tiles_started_q + 1'b1;
            next_buffer_q <= !next_buffer_q;
            state_q <= LIST_ENTRY;
          end
        end

        LIST_ENTRY: begin
          if (rec_ready_o) begin
            unique case (rec_kind_i)
              RecEntry: begin
                block_q <= rec_header_i[31:0];
                mask_q <= rec_header_i[63:32];
                block_beat_q <= '0;
                state_q <= LIST_BLOCK_DATA;
              end
              RecEnd: begin
                tile_q.last <= rec_tile_i.last;
                state_q <= LIST_END;
              end
              default: begin
                fault_q <= (rec_code_i != ERR_NONE);
                fault_code_q <= rec_code_i;
                state_q <= LIST_DRAIN;
              end
            endcase
          end
        end

        LIST_BLOCK_DATA: begin
          if (block_beat_valid_i) begin
            block_beat_q <= block_beat_q + 1'b1;
            if (block_beat_q == '0) begin
              block_header_q <= block_beat_i.data;
            end else begin
              for (int k = 0; k < 4; k++) begin
                index_q[{3'(block_beat_q-1'b1), 2'(k)}] <= block_beat_i.data[32*k+:26];
              end
            end
            if (block_beat_i.last) begin
              vmin_q  <= span_low_i;
              vmax_q  <= span_high_i;
              state_q <= block_beat_i.error ? LIST_DRAIN : LIST_STATE;
            end
          end
        end

        // the state record's address is taken here, a cycle before its read
        LIST_STATE: begin
          state_addr_q <= {
            pool_base_i + (ADDR_W - 12)'(block_header_q[31:8]), block_header_q[7:0], 4'h0
          };
          if (state_fault) begin
            fault_q <= 1'b1;
            fault_code_q <= ERR_POINTER;
            state_q <= LIST_FAULT;
          end else if (hit) begin
            slot_q  <= hit_slot;
            state_q <= LIST_VERTEX;
          end else if (victim_found) begin
            slot_q  <= victim;
            state_q <= LIST_STATE_READ;
          end else begin
            state_q <= LIST_STATE_DRAIN;
          end
        end

        // every slot is held by a tile in flight, so wait for the pipeline to empty
        LIST_STATE_DRAIN: begin
          if (drained_i && !item_valid_o) state_q <= LIST_STATE;
        end

        LIST_STATE_READ: begin
          if (state_req_accept_i) state_q <= LIST_STATE_DATA;
        end

        LIST_STATE_DATA: begin
          if (state_rsp_valid_i && rd_data_i.last)
            state_q <= rd_data_i.error ? LIST_DRAIN : LIST_VERTEX;
        end

        LIST_VERTEX: state_q <= LIST_VERTEX_DATA;

        LIST_VERTEX_DATA: begin
          if (vertex_done) begin
            emit_mask_q <= mask_q;
            emit_vertex_q <= '0;
            state_q <= LIST_EMIT;
          end
        end

        // three table reads a triangle
        LIST_EMIT: begin
          emit_vertex_q <= emit_vertex_q + 1'b1;
          emit_flags_q  <= index_q[emit_index][25:24];
          if (emit_vertex_q != '0) emit_record_q[emit_vertex_q-1] <= vertex_read_record;
          if (emit_vertex_q == 2'd3) begin
            emit_vertex_q <= '0;
            state_q <= LIST_EMIT_WAIT;
          end
        end

        LIST_EMIT_WAIT: begin
          if (item_ready_i) begin
            emit_mask_q[emit_index] <= 1'b0;
            if (emit_mask_q == (32'(1) << emit_index)) begin
              state_q <= LIST_ENTRY;
            end else begin
              state_q <= LIST_EMIT;
            end
          end
        end

        LIST_END: begin
          if (item_ready_i) state_q <= tile_q.last ? LIST_IDLE : LIST_TILE;
        end

        LIST_FAULT: begin
          state_q <= LIST_DRAIN;
        end

        // an abort or a fault drops the rest of the render
        LIST_DRAIN: begin
          if (fetch_empty_i && !reload_pending_q && !ctrl_i.render_start) begin
            state_q <= LIST_IDLE;
          end
        end

        default: state_q <= LIST_IDLE;
      endcase

      // a reload request on offer is kept until it is taken
      if (ctrl_i.abort && !(state_q inside {LIST_IDLE, LIST_DRAIN, LIST_RELOAD, LIST_STATE_READ}))
      begin
        state_q <= LIST_DRAIN;
      end
      if (ctrl_i.abort && state_q == LIST_RELOAD && reload_ready_i) state_q <= LIST_DRAIN;
      if (ctrl_i.abort && state_q == LIST_STATE_READ && state_req_accept_i) state_q <= LIST_DRAIN;
    end
  end

  // reload requests, one at a time, each answered by one done pulse
  assign reload_valid_o = (state_q == LIST_RELOAD);

  always_comb begin
    reload_o = tile_q;
    reload_o.last = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reload_pending_q <= 1'b0;
    end else if (reload_valid_o && reload_ready_i) begin
      reload_pending_q <= 1'b1;
    end else if (reload_done_i) begin
      reload_pending_q <= 1'b0;
    end
  end

  // render items
  always_comb begin
    item_valid_o = 1'b0;
    item_o = '0;
    item_o.tile = tile_q;
    unique case (state_q)
      LIST_START: begin
        item_valid_o = 1'b1;
        item_o.kind  = RITEM_TILE_START;
      end
      LIST_END: begin
        item_valid_o = 1'b1;
        item_o.kind  = RITEM_TILE_END;
      end
      LIST_EMIT_WAIT: begin
        item_valid_o = 1'b1;
        item_o.kind = RITEM_TRIANGLE;
        item_o.triangle.kind = ITEM_TRIANGLE;
        for (int v = 0; v < 3; v++) begin
          item_o.triangle.vertex[v].x = emit_record_q[v][23:0];
          item_o.triangle.vertex[v].y = emit_record_q[v][47:24];
          item_o.triangle.vertex[v].z = emit_record_q[v][79:48];
          item_o.triangle.vertex[v].inv_w = emit_record_q[v][111:80];
          item_o.triangle.handle[v] = emit_record_q[v][143:112];
          if (wide) begin
            item_o.triangle.vertex[v].bary[0] = emit_record_q[v][175:144];
            item_o.triangle.vertex[v].bary[1] = emit_record_q[v][207:176];
          end else begin
            item_o.triangle.vertex[v].bary[0] = (v == 1) ? 32'h3f80_0000 : 32'h0;
            item_o.triangle.vertex[v].bary[1] = (v == 2) ? 32'h3f80_0000 : 32'h0;
          end
        end
        item_o.triangle.front_facing = emit_flags_q[0];
        item_o.triangle.clipped = emit_flags_q[1];
        item_o.triangle.slot = slot_t'(slot_q);
        item_o.triangle.draw_id = block_header_q[79:64];
      end
      default: ;
    endcase
  end

  // buffers in use between tile start and write-out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_busy_q <= '0;
      tiles_done_q  <= '0;
    end else begin
      if (buffer_free_valid_i) begin
        buffer_busy_q[buffer_free_i] <= 1'b0;
        tiles_done_q <= tiles_done_q + 1'b1;
      end
      if (state_q == LIST_START && item_ready_i) buffer_busy_q[tile_q.buffer] <= 1'b1;
      if (ctrl_i.render_start) begin
        tiles_done_q  <= '0;
        buffer_busy_q <= '0;
      end
    end
  end

  assign err_valid_o = fault_q;
  assign err_o = '{
          code: fault_code_q,
          abort: 1'b1,
          info: ADDR_W'({tile_q.tile_y, tile_q.tile_x})
      };

  always_comb begin
    events_o = '0;
    events_o.tile_rendered = (state_q == LIST_END) && item_valid_o && item_ready_i;
  end

  assign block_pop_o = block_beat_valid_i && (state_q == LIST_BLOCK_DATA || state_q == LIST_DRAIN);
  assign state_req_valid_o = (state_q == LIST_STATE_READ);
  assign state_req_addr_o = state_addr_q;
  assign drain_o = (state_q == LIST_DRAIN);
  assign partial_o = partial_q;
  assign idle_o = (state_q == LIST_IDLE) && !reload_pending_q;
  assign render_done_o = render_done_q;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_valid_o && !item_ready_i |=> item_valid_o && $stable(
      item_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == LIST_START) |-> !buffer_busy_q[tile_q.buffer]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reload_valid_o && !reload_ready_i |=> reload_valid_o && $stable(
      reload_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) reload_done_i |-> reload_pending_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == LIST_START) && item_valid_o |-> !reload_pending_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_valid_o && item_o.kind == RITEM_TILE_END |-> item_o.tile.partial == partial_q);

endmodule
