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
    LIST_STATE,
    LIST_STATE_DRAIN,
    LIST_STATE_READ,
    LIST_STATE_DATA,
    LIST_VERTEX,
    LIST_VERTEX_DATA,
    LIST_END,
    LIST_FAULT,
    LIST_DRAIN
  } list_state_e;

  list_state_e state_q;

  fsn_tile_t tile_q;
  // headers and block headers are kept whole, though not every field is read yet
  // verilator lint_off UNUSEDSIGNAL
  logic [127:0] header_q;
  logic [31:0] mask_q;
  logic [127:0] block_header_q;
  // verilator lint_on UNUSEDSIGNAL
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
  logic end_last_q;
  logic fault_q;
  logic state_fault;
  fsn_err_code_e fault_code_q;
  logic partial_q;
  logic reload_pending_q;
  logic render_done_q;
  logic wide;
  logic vertex_done;

  // block stage, three index banks
  logic block_take;
  logic block_busy_q;
  logic [3:0] block_beat_q;
  logic [1:0] block_bank_q;
  logic [31:0] block_mask_q;
  logic [2:0] index_held_q;
  logic [2:0][31:0][25:0] index_q;
  logic ready_q;
  logic [1:0] ready_bank_q;
  logic [31:0] ready_mask_q;
  logic [127:0] ready_header_q;
  logic [VertexWidth-1:0] ready_vmin_q;
  logic [VertexWidth-1:0] ready_vmax_q;
  logic ready_error_q;
  logic ready_take;
  logic [1:0] index_bank_q;
  logic [2:0] block_select;
  logic [2:0] emit_select;
  logic block_bank_free;

  // entry banks of the vertex table, one loading while the other is emitted
  logic [1:0] bank_full_q;
  logic load_bank_q;
  logic emit_bank_q;
  logic [1:0][1:0] bank_index_q;
  logic [1:0][31:0] bank_mask_q;
  logic [1:0][SlotWidth-1:0] bank_slot_q;
  logic [1:0][15:0] bank_draw_q;
  logic [1:0] bank_wide_q;

  // emitter
  logic [31:0] emit_mask;
  logic [31:0] emit_rest;
  logic emit_last;
  logic [4:0] emit_index;
  // the top bit of each vertex index is not read, as a block holds at most 96 records
  // verilator lint_off UNUSEDSIGNAL
  logic [25:0] emit_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic emit_issue;
  logic emit_idle;
  logic [2:0][VertexWidth-1:0] vertex_read_index;
  logic [2:0][RecordWidth-1:0] vertex_read_record;
  logic read_q;
  logic [1:0] read_flags_q;
  logic [SlotWidth-1:0] read_slot_q;
  logic [15:0] read_draw_q;
  logic read_wide_q;
  fsn_tri_t read_triangle;
  logic queue_valid;
  logic queue_pop;
  logic list_clear;
  fsn_tri_t queue_head;
  logic [1:0] queue_count;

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
      .flush_i((state_q == LIST_STATE_DRAIN && drained_i && emit_idle) || ctrl_i.pool_release),
      .rstate_o
  );

  // vertex table, filled from the span of the block's masked triangles
  assign wide = block_header_q[48];

  fsn_tsched_vertex #(
      .RECORD_WIDTH(RecordWidth),
      .DEPTH(VertexMax)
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
      .write_bank_i(load_bank_q),
      .read_i(emit_issue),
      .read_bank_i(emit_bank_q),
      .read_index_i(vertex_read_index),
      .read_record_o(vertex_read_record)
  );

  // lowest triangle still to emit in the bank, and the triangles after it
  assign emit_mask  = bank_mask_q[emit_bank_q];
  assign emit_rest  = emit_mask & (emit_mask - 32'd1);
  assign emit_last  = (emit_rest == '0);
  assign list_clear = (state_q == LIST_DRAIN) || (state_q == LIST_IDLE);

  always_comb begin
    emit_index = '0;
    for (int i = 31; i >= 0; i--) begin
      if (emit_mask[i]) emit_index = 5'(i);
    end
  end

  // Bank indices run from 0 to 2, and the unused code 3 selects the last bank, so that no read
  // falls past the banks.
  function automatic logic [2:0] bank_select(logic [1:0] bank);
    unique case (bank)
      2'd0: return 3'b001;
      2'd1: return 3'b010;
      default: return 3'b100;
    endcase
  endfunction

  assign block_select = bank_select(block_bank_q);
  assign block_bank_free = (index_held_q & block_select) == '0;
  assign emit_select = bank_select(bank_index_q[emit_bank_q]);

  always_comb begin
    emit_entry = '0;
    for (int b = 0; b < 3; b++) begin
      if (emit_select[b]) emit_entry = index_q[b][emit_index];
    end
  end

  for (genvar v = 0; v < 3; v++) begin : g_read_index
    assign vertex_read_index[v] = emit_entry[8*v+:VertexWidth];
  end

  // A triangle is read only when the queue will have room for it, counting the one in flight, so
  // the emitter never holds a record that it cannot place.
  assign emit_issue = bank_full_q[emit_bank_q] && (32'(queue_count) + 32'(read_q) < 3) &&
      state_q != LIST_DRAIN;
  assign emit_idle = bank_full_q == '0 && !read_q && !queue_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_bank_q <= 1'b0;
      read_q <= 1'b0;
      read_flags_q <= '0;
      read_slot_q <= '0;
      read_draw_q <= '0;
      read_wide_q <= 1'b0;
    end else begin
      read_q <= emit_issue;
      if (emit_issue) begin
        read_flags_q <= emit_entry[25:24];
        read_slot_q  <= bank_slot_q[emit_bank_q];
        read_draw_q  <= bank_draw_q[emit_bank_q];
        read_wide_q  <= bank_wide_q[emit_bank_q];
        if (emit_last) emit_bank_q <= !emit_bank_q;
      end
      if (list_clear) begin
        read_q <= 1'b0;
        emit_bank_q <= 1'b0;
      end
    end
  end

  always_comb begin
    read_triangle = '0;
    read_triangle.kind = ITEM_TRIANGLE;
    for (int v = 0; v < 3; v++) begin
      read_triangle.vertex[v].x = vertex_read_record[v][23:0];
      read_triangle.vertex[v].y = vertex_read_record[v][47:24];
      read_triangle.vertex[v].z = vertex_read_record[v][79:48];
      read_triangle.vertex[v].inv_w = vertex_read_record[v][111:80];
      read_triangle.handle[v] = vertex_read_record[v][143:112];
      if (read_wide_q) begin
        read_triangle.vertex[v].bary[0] = vertex_read_record[v][175:144];
        read_triangle.vertex[v].bary[1] = vertex_read_record[v][207:176];
      end else begin
        read_triangle.vertex[v].bary[0] = (v == 1) ? 32'h3f80_0000 : 32'h0;
        read_triangle.vertex[v].bary[1] = (v == 2) ? 32'h3f80_0000 : 32'h0;
      end
    end
    read_triangle.front_facing = read_flags_q[0];
    read_triangle.clipped = read_flags_q[1];
    read_triangle.slot = slot_t'(read_slot_q);
    read_triangle.draw_id = read_draw_q;
  end

  // A drain takes nothing more into the queue, and what the queue holds stays offered until setup
  // takes it, because an item on offer must not be withdrawn.
  assign queue_pop = queue_valid && item_ready_i;

  fsn_fifo #(
      .data_t(fsn_tri_t),
      .DEPTH (3)
  ) u_queue (
      .clk_i,
      .rst_ni,
      .in_valid_i (read_q && state_q != LIST_DRAIN),
      .in_ready_o (),
      .in_data_i  (read_triangle),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (queue_count),
      .full_o     (),
      .empty_o    ()
  );

  // The block stage takes a tile's entries once the tile has started, and writes an entry's
  // index records into a bank that no later stage holds.
  assign block_take = rec_valid_i && rec_kind_i == RecEntry && !block_busy_q && !ready_q &&
      block_bank_free && state_q inside {LIST_ENTRY, LIST_STATE, LIST_STATE_DRAIN,
      LIST_STATE_READ, LIST_STATE_DATA, LIST_VERTEX, LIST_VERTEX_DATA};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_busy_q <= 1'b0;
      block_beat_q <= '0;
      block_bank_q <= '0;
      block_mask_q <= '0;
      index_q <= '0;
      ready_q <= 1'b0;
      ready_bank_q <= '0;
      ready_mask_q <= '0;
      ready_header_q <= '0;
      ready_vmin_q <= '0;
      ready_vmax_q <= '0;
      ready_error_q <= 1'b0;
    end else begin
      if (block_take) begin
        block_busy_q <= 1'b1;
        block_beat_q <= '0;
        block_mask_q <= rec_header_i[63:32];
      end
      if (block_busy_q && block_beat_valid_i) begin
        block_beat_q <= block_beat_q + 1'b1;
        if (block_beat_q == '0) begin
          ready_header_q <= block_beat_i.data;
        end else begin
          for (int k = 0; k < 4; k++) begin
            index_q[block_bank_q][{3'(block_beat_q-1'b1), 2'(k)}] <= block_beat_i.data[32*k+:26];
          end
        end
        if (block_beat_i.last) begin
          block_busy_q <= 1'b0;
          block_bank_q <= (block_bank_q == 2'd2) ? 2'd0 : block_bank_q + 2'd1;
          ready_q <= 1'b1;
          ready_bank_q <= block_bank_q;
          ready_mask_q <= block_mask_q;
          ready_vmin_q <= span_low_i;
          ready_vmax_q <= span_high_i;
          ready_error_q <= block_beat_i.error;
        end
      end
      if (ready_take) ready_q <= 1'b0;
      if (list_clear) begin
        block_busy_q <= 1'b0;
        block_bank_q <= '0;
        ready_q <= 1'b0;
      end
    end
  end

  // an index bank is held from its block read to the last triangle emitted from it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_held_q <= '0;
    end else begin
      index_held_q <= (index_held_q | ({3{block_take}} & block_select)) &
          ~({3{emit_issue && emit_last}} & emit_select);
      if (list_clear) index_held_q <= '0;
    end
  end

  // The loader takes the block stage's entries, and every other record only when the block
  // stage is empty, so records keep their order.
  assign ready_take = state_q == LIST_ENTRY && ready_q && !bank_full_q[load_bank_q];

  always_comb begin
    rec_ready_o = block_take;
    tile_done_o = 1'b0;
    unique case (state_q)
      LIST_TILE:
      rec_ready_o = rec_valid_i && (rec_kind_i != RecTile || rec_error_i || !buffer_busy_q[next_buffer_q]);
      LIST_ENTRY: begin
        if (rec_valid_i && rec_kind_i != RecEntry && !block_busy_q && !ready_q) begin
          rec_ready_o = 1'b1;
          tile_done_o = rec_kind_i == RecEnd;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LIST_IDLE;
      tile_q <= '0;
      header_q <= '0;
      mask_q <= '0;
      block_header_q <= '0;
      index_bank_q <= '0;
      bank_index_q <= '0;
      bank_full_q <= '0;
      load_bank_q <= 1'b0;
      bank_mask_q <= '0;
      bank_slot_q <= '0;
      bank_draw_q <= '0;
      bank_wide_q <= '0;
      next_buffer_q <= 1'b0;
      slot_q <= '0;
      state_addr_q <= '0;
      tiles_started_q <= '0;
      vmin_q <= '0;
      vmax_q <= '0;
      end_last_q <= 1'b0;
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
              fault_code_q <= rec_code_i;
              state_q <= LIST_FAULT;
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
          if (ready_take) begin
            block_header_q <= ready_header_q;
            mask_q <= ready_mask_q;
            vmin_q <= ready_vmin_q;
            vmax_q <= ready_vmax_q;
            index_bank_q <= ready_bank_q;
            state_q <= ready_error_q ? LIST_DRAIN : LIST_STATE;
          end else if (rec_ready_o && rec_kind_i == RecEnd) begin
            // triangles still queued carry the tile as it was, so the flag waits for the end
            end_last_q <= rec_tile_i.last;
            state_q <= LIST_END;
          end else if (rec_ready_o && rec_kind_i != RecEntry) begin
            fault_code_q <= rec_code_i;
            state_q <= LIST_FAULT;
          end
        end

        // the state record's address is taken here, a cycle before its read
        LIST_STATE: begin
          state_addr_q <= {
            pool_base_i + (ADDR_W - 12)'(block_header_q[31:8]), block_header_q[7:0], 4'h0
          };
          if (state_fault) begin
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
          if (drained_i && emit_idle) state_q <= LIST_STATE;
        end

        LIST_STATE_READ: begin
          if (state_req_accept_i) state_q <= LIST_STATE_DATA;
        end

        LIST_STATE_DATA: begin
          if (state_rsp_valid_i && rd_data_i.last)
            state_q <= rd_data_i.error ? LIST_DRAIN : LIST_VERTEX;
        end

        LIST_VERTEX: state_q <= LIST_VERTEX_DATA;

        // the bank is handed to the emitter once its whole span is in the table
        LIST_VERTEX_DATA: begin
          if (vertex_done) begin
            bank_full_q[load_bank_q] <= 1'b1;
            bank_index_q[load_bank_q] <= index_bank_q;
            bank_mask_q[load_bank_q] <= mask_q;
            bank_slot_q[load_bank_q] <= slot_q;
            bank_draw_q[load_bank_q] <= block_header_q[79:64];
            bank_wide_q[load_bank_q] <= wide;
            load_bank_q <= !load_bank_q;
            state_q <= LIST_ENTRY;
          end
        end

        LIST_END: begin
          if (emit_idle && item_ready_i) state_q <= end_last_q ? LIST_IDLE : LIST_TILE;
        end

        // a fault is logged after the triangles ahead of it have left
        LIST_FAULT: begin
          if (emit_idle) begin
            fault_q <= (fault_code_q != ERR_NONE);
            state_q <= LIST_DRAIN;
          end
        end

        // an abort or a fault drops the rest of the render
        LIST_DRAIN: begin
          if (fetch_empty_i && !reload_pending_q && !ctrl_i.render_start && emit_idle) begin
            state_q <= LIST_IDLE;
          end
        end

        default: state_q <= LIST_IDLE;
      endcase

      // the emitter takes the lowest triangle of its bank and frees the bank after the last
      if (emit_issue) begin
        bank_mask_q[emit_bank_q] <= emit_rest;
        if (emit_last) bank_full_q[emit_bank_q] <= 1'b0;
      end
      if (list_clear) begin
        bank_full_q <= '0;
        load_bank_q <= 1'b0;
      end

      // a reload request on offer is kept until it is taken
      if (ctrl_i.abort && !(state_q inside {LIST_IDLE, LIST_DRAIN, LIST_RELOAD, LIST_STATE_READ}))
      begin
        state_q <= LIST_DRAIN;
      end
      if (ctrl_i.abort && state_q == LIST_RELOAD && reload_ready_i) state_q <= LIST_DRAIN;
      if (ctrl_i.abort && state_q == LIST_STATE_READ && state_req_accept_i) state_q <= LIST_DRAIN;
      if (ctrl_i.abort && state_q == LIST_FAULT) fault_q <= (fault_code_q != ERR_NONE);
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
        item_valid_o = emit_idle;
        item_o.kind = RITEM_TILE_END;
        item_o.tile.last = end_last_q;
      end
      default: ;
    endcase
    if (queue_valid) begin
      item_valid_o = 1'b1;
      item_o.kind = RITEM_TRIANGLE;
      item_o.triangle = queue_head;
      item_o.tile.last = tile_q.last;
    end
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
    events_o.tile_rendered = (state_q == LIST_END) && emit_idle && item_ready_i;
  end

  assign block_pop_o = block_beat_valid_i && (block_busy_q || state_q == LIST_DRAIN);
  assign state_req_valid_o = (state_q == LIST_STATE_READ);
  assign state_req_addr_o = state_addr_q;
  assign drain_o = (state_q == LIST_DRAIN);
  assign partial_o = partial_q;
  assign idle_o = (state_q == LIST_IDLE) && !reload_pending_q && emit_idle;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_valid_o && item_o.kind != RITEM_TRIANGLE |-> emit_idle);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == LIST_VERTEX_DATA |-> !bank_full_q[load_bank_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_busy_q |-> !block_bank_free && block_bank_q != 2'd3);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_index_q[0] != 2'd3 && bank_index_q[1] != 2'd3 && index_bank_q != 2'd3 &&
      ready_bank_q != 2'd3);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit_issue |-> (index_held_q & emit_select) != '0 &&
      !(block_busy_q && block_bank_q == bank_index_q[emit_bank_q]));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_i.render_start && state_q == LIST_IDLE |-> emit_idle);
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == LIST_DRAIN |-> !emit_issue);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_q && state_q != LIST_DRAIN |-> !queue_valid || queue_count < 2'd3);

endmodule
