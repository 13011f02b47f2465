module fsn_tsched
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    localparam int unsigned TILE = CFG.tile_size,
    localparam int unsigned TILE_W = $clog2(CFG.tile_size)
) (
    input logic clk_i,
    input logic rst_ni,
    input fsn_pass_t pass_i,
    input fsn_ctrl_t ctrl_i,
    input logic buffer_free_valid_i,
    input logic buffer_free_i,
    input logic drained_i,
    output logic rd_req_valid_o,
    output fsn_mem_req_t rd_req_o,
    input logic rd_req_ready_i,
    input logic rd_data_valid_i,
    input fsn_mem_rdata_t rd_data_i,
    output logic rd_data_ready_o,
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
    output fsn_status_t status_o
);

  localparam int unsigned Slots = STATE_SETS;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned Reads = CFG.list_reads;
  localparam int unsigned TagDepth = Reads;
  localparam int unsigned BlockBeats = 128;
  localparam int unsigned VertexBeats = 256;
  localparam int unsigned VertexMax = 96;
  localparam int unsigned VertexWidth = 7;
  localparam int unsigned RecordWidth = 224;
  localparam int unsigned SpanIndices = 12;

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

  // tile walk and header prefetch
  logic walk_req_valid;
  fsn_mem_req_t walk_req;
  logic walk_req_ready;
  logic walk_rsp_valid;
  logic tile_valid;
  logic [TILE_POS_W-1:0] tile_x;
  logic [TILE_POS_W-1:0] tile_y;
  logic tile_last;
  logic [127:0] tile_header;
  logic tile_error;
  logic tile_take;
  logic walk_busy;
  logic fetch_busy;

  // reads in flight and where their data goes
  typedef enum logic [2:0] {
    TAG_HEADER,
    TAG_SEGMENT,
    TAG_BLOCK,
    TAG_VERTEX,
    TAG_STATE
  } tag_e;

  localparam logic [1:0] RecTile = 2'd0;
  localparam logic [1:0] RecEntry = 2'd1;
  localparam logic [1:0] RecEnd = 2'd2;

  logic fetch_req_valid;
  fsn_mem_req_t fetch_req;
  logic [1:0] fetch_req_kind;
  logic fetch_req_ready;
  logic rec_valid;
  logic [1:0] rec_kind;
  // the reader sets a tile's buffer, reload and partial flags itself
  // verilator lint_off UNUSEDSIGNAL
  fsn_tile_t rec_tile;
  // verilator lint_on UNUSEDSIGNAL
  logic [127:0] rec_header;
  logic rec_error;
  fsn_err_code_e rec_code;
  logic rec_pop;
  logic tile_done;
  logic block_beat_valid;
  fsn_mem_rdata_t block_beat;
  logic block_pop;
  logic vertex_beat_valid;
  // vertex data is cut by its span, and a read error aborts the pass through the AXI unit
  // verilator lint_off UNUSEDSIGNAL
  fsn_mem_rdata_t vertex_beat;
  // verilator lint_on UNUSEDSIGNAL
  logic vertex_pop;
  logic state_req_valid;
  logic state_req_accept;
  tag_e tag_kind;
  logic rsp_segment;
  logic rsp_block;
  logic rsp_vertex;
  logic rsp_state;
  logic [TILE_POS_W:0] tiles_x;
  logic [TILE_POS_W:0] tiles_y;
  logic [EPOCH_W-1:0] head_epoch;
  logic head_spilled;
  logic load_any;
  logic partial_q;
  logic reload_pending_q;
  logic render_done_q;

  logic tag_valid;
  logic [$clog2(TagDepth+1)-1:0] tag_count;

  // list state
  fsn_tile_t tile_q;
  // headers and block headers are kept whole, though not every field is read yet
  // verilator lint_off UNUSEDSIGNAL
  logic [127:0] header_q;
  logic [1:0] beat_q;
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
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0][31:0] slot_pointer_q;
  logic [Slots-1:0][EPOCH_W-1:0] slot_epoch_q;
  logic [Slots-1:0][15:0] slot_tile_q;
  logic [15:0] tiles_started_q;
  logic [15:0] tiles_done_q;
  logic [SlotWidth-1:0] victim;
  logic victim_found;
  logic [SlotWidth-1:0] hit_slot;
  logic hit;
  logic [383:0] record_q;
  logic [6:0] vmin;
  logic [6:0] vmax;
  logic [6:0] vmin_q;
  logic [6:0] vmax_q;
  logic [6:0] beat_vmin;
  logic [6:0] beat_vmax;
  logic [11:0] span_first_q;
  logic [11:0] span_last_q;
  logic [4:0] emit_index;
  logic [1:0] emit_vertex_q;
  logic [2:0][RecordWidth-1:0] emit_record_q;
  logic fault_q;
  fsn_err_code_e fault_code_q;

  // vertex stream parse
  logic [5:0] stride;
  logic [11:0] span_first_byte;
  // verilator lint_off UNUSEDSIGNAL
  logic [11:0] span_last_byte;
  // verilator lint_on UNUSEDSIGNAL
  logic [7:0] span_last_beat;
  logic [7:0] span_first_beat;
  logic [4:0] skip_q;
  logic [7:0] span_beats_q;
  logic [7:0] span_beat_q;
  logic [6:0] vertex_next_q;
  logic [6:0] vertex_left_q;
  logic [63:0][7:0] parse_q;
  logic [6:0] parse_count_q;
  logic vertex_write;
  logic [VertexWidth-1:0] vertex_write_index;
  logic [RecordWidth-1:0] vertex_write_record;
  logic vertex_read;
  logic [VertexWidth-1:0] vertex_read_index;
  logic [RecordWidth-1:0] vertex_read_record;

  logic [31:0] pool_limit;
  logic [31:0] chain_limit;

  assign tiles_x = (TILE_POS_W + 1)'((pass_i.width + (PIXEL_W + 1)'(TILE - 1)) >> TILE_W);
  assign tiles_y = (TILE_POS_W + 1)'((pass_i.height + (PIXEL_W + 1)'(TILE - 1)) >> TILE_W);
  // a spilled flag counts from the pass's first epoch up to the current one
  assign head_epoch = rec_header[79:64];
  assign head_spilled = rec_header[88] && (head_epoch >= ctrl_i.first_epoch) &&
      (head_epoch <= ctrl_i.epoch);
  assign load_any = |(pass_i.target_enable & {
    pass_i.target[3].load, pass_i.target[2].load, pass_i.target[1].load, pass_i.target[0].load
  });

  assign pool_limit = 32'(ctrl_i.pool_chunks) << 8;
  assign chain_limit = 32'(ctrl_i.pool_chunks) << 6;

  fsn_tsched_walk #(
      .AHEAD(CFG.tiles_ahead)
  ) u_walk (
      .clk_i,
      .rst_ni,
      .start_i(ctrl_i.render_start),
      .stop_i(ctrl_i.abort),
      .tiles_x_i(tiles_x),
      .tiles_y_i(tiles_y),
      .header_base_i(pass_i.header_base),
      .req_valid_o(walk_req_valid),
      .req_o(walk_req),
      .req_ready_i(walk_req_ready),
      .rsp_valid_i(walk_rsp_valid),
      .rsp_data_i(rd_data_i.data),
      .rsp_error_i(rd_data_i.error),
      .tile_valid_o(tile_valid),
      .tile_x_o(tile_x),
      .tile_y_o(tile_y),
      .tile_last_o(tile_last),
      .tile_header_o(tile_header),
      .tile_error_o(tile_error),
      .tile_ready_i(tile_take),
      .busy_o(walk_busy)
  );

  // segments, blocks and vertex spans are fetched ahead of the reader
  fsn_tsched_fetch #(
      .READS(Reads),
      .TILES(CFG.tiles_ahead),
      .BLOCK_BEATS(BlockBeats),
      .VERTEX_BEATS(VertexBeats)
  ) u_fetch (
      .clk_i,
      .rst_ni,
      .start_i(ctrl_i.render_start),
      .stop_i(ctrl_i.abort || state_q == LIST_DRAIN),
      .partial_i(partial_q),
      .epoch_i(ctrl_i.epoch),
      .pool_base_i(ctrl_i.pool_base),
      .pool_limit_i(pool_limit),
      .chain_limit_i(chain_limit),
      .tile_valid_i(tile_valid),
      .tile_x_i(tile_x),
      .tile_y_i(tile_y),
      .tile_last_i(tile_last),
      .tile_header_i(tile_header),
      .tile_error_i(tile_error),
      .tile_ready_o(tile_take),
      .req_valid_o(fetch_req_valid),
      .req_o(fetch_req),
      .req_kind_o(fetch_req_kind),
      .req_ready_i(fetch_req_ready),
      .segment_valid_i(rsp_segment),
      .block_valid_i(rsp_block),
      .rsp_i(rd_data_i),
      .block_pop_i(block_pop),
      .vertex_pop_i(vertex_pop),
      .rec_valid_o(rec_valid),
      .rec_kind_o(rec_kind),
      .rec_tile_o(rec_tile),
      .rec_header_o(rec_header),
      .rec_error_o(rec_error),
      .rec_code_o(rec_code),
      .rec_ready_i(rec_pop),
      .tile_done_i(tile_done),
      .busy_o(fetch_busy)
  );

  // one read port: state reads first, then header reads, then the fetch, and an offer is kept
  typedef enum logic [1:0] {
    OWNER_STATE,
    OWNER_WALK,
    OWNER_FETCH
  } owner_e;

  owner_e owner;
  owner_e owner_q;
  logic   owner_lock_q;
  logic   tags_free;
  tag_e   request_tag;

  assign tags_free = tag_count < ($bits(tag_count))'(TagDepth);
  assign state_req_valid = (state_q == LIST_STATE_READ);

  always_comb begin
    if (owner_lock_q) owner = owner_q;
    else if (state_req_valid) owner = OWNER_STATE;
    else if (walk_req_valid) owner = OWNER_WALK;
    else owner = OWNER_FETCH;
    unique case (owner)
      OWNER_STATE: begin
        rd_req_valid_o = state_req_valid && tags_free;
        rd_req_o = '{addr: ctrl_i.pool_base + (addr_t'(block_header_q[31:0]) << 4), len: 8'd3};
        request_tag = TAG_STATE;
      end
      OWNER_WALK: begin
        rd_req_valid_o = walk_req_valid && tags_free;
        rd_req_o = walk_req;
        request_tag = TAG_HEADER;
      end
      default: begin
        rd_req_valid_o = fetch_req_valid && tags_free;
        rd_req_o = fetch_req;
        request_tag = (fetch_req_kind == 2'd2) ? TAG_VERTEX :
            (fetch_req_kind == 2'd1) ? TAG_BLOCK : TAG_SEGMENT;
      end
    endcase
  end

  assign state_req_accept = (owner == OWNER_STATE) && rd_req_valid_o && rd_req_ready_i;
  assign walk_req_ready   = (owner == OWNER_WALK) && rd_req_ready_i && tags_free;
  assign fetch_req_ready  = (owner == OWNER_FETCH) && rd_req_ready_i && tags_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_lock_q <= 1'b0;
      owner_q <= OWNER_STATE;
    end else begin
      owner_lock_q <= rd_req_valid_o && !rd_req_ready_i;
      owner_q <= owner;
    end
  end

  // responses come back in request order
  fsn_fifo #(
      .data_t(tag_e),
      .DEPTH (TagDepth)
  ) u_tag_fifo (
      .clk_i,
      .rst_ni,
      .in_valid_i (rd_req_valid_o && rd_req_ready_i),
      .in_ready_o (),
      .in_data_i  (request_tag),
      .out_valid_o(tag_valid),
      .out_ready_i(rd_data_valid_i && rd_data_ready_o && rd_data_i.last),
      .out_data_o (tag_kind),
      .count_o    (tag_count),
      .full_o     (),
      .empty_o    ()
  );

  assign walk_rsp_valid = rd_data_valid_i && tag_valid && tag_kind == TAG_HEADER;
  assign rsp_segment = rd_data_valid_i && tag_valid && tag_kind == TAG_SEGMENT;
  assign rsp_block = rd_data_valid_i && tag_valid && tag_kind == TAG_BLOCK;
  assign rsp_vertex = rd_data_valid_i && tag_valid && tag_kind == TAG_VERTEX;
  assign rsp_state = rd_data_valid_i && tag_valid && tag_kind == TAG_STATE;
  assign rd_data_ready_o = 1'b1;

  // block and vertex data wait in their own buffers, whose room the fetch reserves
  fsn_tsched_beats #(
      .DEPTH(BlockBeats)
  ) u_block_beats (
      .clk_i,
      .rst_ni,
      .in_valid_i(rsp_block),
      .in_data_i(rd_data_i),
      .out_valid_o(block_beat_valid),
      .out_data_o(block_beat),
      .out_ready_i(block_pop),
      .count_o()
  );

  fsn_tsched_beats #(
      .DEPTH(VertexBeats)
  ) u_vertex_beats (
      .clk_i,
      .rst_ni,
      .in_valid_i(rsp_vertex),
      .in_data_i(rd_data_i),
      .out_valid_o(vertex_beat_valid),
      .out_data_o(vertex_beat),
      .out_ready_i(vertex_pop),
      .count_o()
  );

  assign block_pop = block_beat_valid && (state_q == LIST_BLOCK_DATA || state_q == LIST_DRAIN);
  assign vertex_pop = vertex_beat_valid &&
      ((state_q == LIST_VERTEX_DATA && span_beat_q != span_beats_q) || state_q == LIST_DRAIN);

  // state cache: a slot is reused once every tile that used it has left, or the pipeline is empty
  always_comb begin
    hit = 1'b0;
    hit_slot = '0;
    victim_found = 1'b0;
    victim = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (slot_valid_q[s] && slot_pointer_q[s] == block_header_q[31:0] && slot_epoch_q[s] == ctrl_i.epoch) begin
        hit = 1'b1;
        hit_slot = SlotWidth'(s);
      end
      if (!slot_valid_q[s] || (16'(tiles_done_q - slot_tile_q[s]) < 16'h8000)) begin
        victim_found = 1'b1;
        victim = SlotWidth'(s);
      end
    end
  end

  logic [$bits(fsn_render_state_t)-1:0] record_bits;

  assign record_bits = $bits(fsn_render_state_t)'({rd_data_i.data, record_q});

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    fsn_render_state_t slot_state_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_state_q <= '0;
      end else if (state_q == LIST_STATE_DATA && rsp_state && rd_data_i.last
                   && slot_q == SlotWidth'(s)) begin
        slot_state_q <= record_bits[$bits(fsn_render_state_t)-1:0];
      end
    end

    assign rstate_o[s] = slot_state_q;
  end

  // vertex table
  fsn_ram_1r1w #(
      .WIDTH(RecordWidth),
      .DEPTH(VertexMax + 32)
  ) u_vertices (
      .clk_i,
      .rst_ni,
      .we_i(vertex_write),
      .waddr_i(vertex_write_index),
      .wdata_i(vertex_write_record),
      .wmask_i(1'b1),
      .re_i(vertex_read),
      .raddr_i(vertex_read_index),
      .rdata_o(vertex_read_record)
  );

  // vertex span of the masked triangles, gathered as the index records arrive
  logic [SpanIndices-1:0][VertexWidth-1:0] span_index;
  logic [SpanIndices-1:0] span_valid;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      for (int v = 0; v < 3; v++) begin
        span_index[3*k+v] = block_beat.data[32*k+8*v+:VertexWidth];
        span_valid[3*k+v] = block_beat_valid && block_beat_q != '0 && mask_q[(4*(int'(block_beat_q)-1)+k)%32];
      end
    end
  end

  fsn_tsched_span #(
      .COUNT(SpanIndices),
      .WIDTH(VertexWidth)
  ) u_block_span (
      .clk_i,
      .rst_ni,
      .value_i(span_index),
      .valid_i(span_valid),
      .low_i  (vmin_q),
      .high_i (vmax_q),
      .low_o  (beat_vmin),
      .high_o (beat_vmax)
  );

  assign vmin = vmin_q;
  assign vmax = vmax_q;

  assign stride = block_header_q[48] ? 6'd28 : 6'd20;
  assign span_first_byte = span_first_q;
  assign span_last_byte = span_last_q;
  assign span_last_beat = span_last_byte[11:4];
  assign span_first_beat = span_first_byte[11:4];

  // lowest triangle still to emit
  always_comb begin
    emit_index = '0;
    for (int i = 31; i >= 0; i--) begin
      if (emit_mask_q[i]) emit_index = 5'(i);
    end
  end

  assign vertex_read = (state_q == LIST_EMIT) && (emit_vertex_q != 2'd3);
  assign vertex_read_index = vertex_read ? VertexWidth'(index_q[emit_index][8*emit_vertex_q+:7]) : '0;

  // list reader, taking the fetch's records in order
  always_comb begin
    rec_pop   = 1'b0;
    tile_done = 1'b0;
    unique case (state_q)
      LIST_TILE:
      rec_pop = rec_valid && (rec_kind != RecTile || rec_error || !buffer_busy_q[next_buffer_q]);
      LIST_ENTRY: begin
        rec_pop   = rec_valid;
        tile_done = rec_valid && rec_kind == RecEnd;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LIST_IDLE;
      tile_q <= '0;
      header_q <= '0;
      beat_q <= '0;
      block_q <= '0;
      mask_q <= '0;
      emit_mask_q <= '0;
      block_header_q <= '0;
      index_q <= '0;
      block_beat_q <= '0;
      next_buffer_q <= 1'b0;
      slot_q <= '0;
      slot_valid_q <= '0;
      slot_pointer_q <= '0;
      slot_epoch_q <= '0;
      slot_tile_q <= '0;
      tiles_started_q <= '0;
      record_q <= '0;
      vmin_q <= 7'h7f;
      vmax_q <= '0;
      span_first_q <= '0;
      span_last_q <= '0;
      emit_vertex_q <= '0;
      emit_record_q <= '0;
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
          if (rec_pop) begin
            if (rec_kind == RecTile && rec_error) begin
              state_q <= LIST_DRAIN;
            end else if (rec_kind == RecTile) begin
              tile_q <= '{
                  tile_x: rec_tile.tile_x,
                  tile_y: rec_tile.tile_y,
                  buffer: next_buffer_q,
                  reload: head_spilled,
                  last: rec_tile.last,
                  partial: partial_q
              };
              header_q <= rec_header;
              state_q <= (head_spilled || load_any) ? LIST_RELOAD : LIST_START;
            end else if (rec_kind == RecEnd) begin
              render_done_q <= 1'b1;
              state_q <= LIST_IDLE;
            end else begin
              fault_q <= (rec_code != ERR_NONE);
              fault_code_q <= rec_code;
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
          if (rec_pop) begin
            unique case (rec_kind)
              RecEntry: begin
                block_q <= rec_header[31:0];
                mask_q <= rec_header[63:32];
                vmin_q <= 7'h7f;
                vmax_q <= '0;
                block_beat_q <= '0;
                state_q <= LIST_BLOCK_DATA;
              end
              RecEnd: begin
                tile_q.last <= rec_tile.last;
                state_q <= LIST_END;
              end
              default: begin
                fault_q <= (rec_code != ERR_NONE);
                fault_code_q <= rec_code;
                state_q <= LIST_DRAIN;
              end
            endcase
          end
        end

        LIST_BLOCK_DATA: begin
          if (block_beat_valid) begin
            block_beat_q <= block_beat_q + 1'b1;
            if (block_beat_q == '0) begin
              block_header_q <= block_beat.data;
            end else begin
              for (int k = 0; k < 4; k++) begin
                index_q[4*(int'(block_beat_q)-1)+k] <= block_beat.data[32*k+:26];
              end
              vmin_q <= beat_vmin;
              vmax_q <= beat_vmax;
            end
            if (block_beat.last) state_q <= block_beat.error ? LIST_DRAIN : LIST_STATE;
          end
        end

        LIST_STATE: begin
          span_first_q <= 12'd144 + 12'(stride) * 12'(vmin_q);
          span_last_q  <= 12'd144 + 12'(stride) * (12'(vmax_q) + 12'd1) - 12'd1;
          if (block_header_q[31:0] >= pool_limit || block_header_q[39:32] > 8'd32 || 8'(highest(
                  mask_q
              )) >= block_header_q[39:32] || block_header_q[47:40] > 8'(VertexMax) ||
                  8'(vmax) >= block_header_q[47:40]) begin
            fault_q <= 1'b1;
            fault_code_q <= ERR_POINTER;
            state_q <= LIST_FAULT;
          end else if (hit) begin
            slot_q <= hit_slot;
            slot_tile_q[hit_slot] <= tiles_started_q;
            state_q <= LIST_VERTEX;
          end else if (victim_found) begin
            slot_q <= victim;
            slot_valid_q[victim] <= 1'b0;
            state_q <= LIST_STATE_READ;
          end else begin
            state_q <= LIST_STATE_DRAIN;
          end
        end

        // every slot is held by a tile in flight, so wait for the pipeline to empty
        LIST_STATE_DRAIN: begin
          if (drained_i && !item_valid_o) begin
            slot_valid_q <= '0;
            state_q <= LIST_STATE;
          end
        end

        LIST_STATE_READ: begin
          if (state_req_accept) begin
            beat_q  <= '0;
            state_q <= LIST_STATE_DATA;
          end
        end

        LIST_STATE_DATA: begin
          if (rsp_state) begin
            if (beat_q != 2'd3) record_q[128*beat_q+:128] <= rd_data_i.data;
            beat_q <= beat_q + 1'b1;
            if (rd_data_i.last) begin
              slot_valid_q[slot_q] <= !rd_data_i.error;
              slot_pointer_q[slot_q] <= block_header_q[31:0];
              slot_epoch_q[slot_q] <= ctrl_i.epoch;
              slot_tile_q[slot_q] <= tiles_started_q;
              state_q <= rd_data_i.error ? LIST_DRAIN : LIST_VERTEX;
            end
          end
        end

        LIST_VERTEX: state_q <= LIST_VERTEX_DATA;

        LIST_VERTEX_DATA: begin
          if (vertex_left_q == '0 && span_beat_q == span_beats_q && span_beats_q != '0) begin
            emit_mask_q <= mask_q;
            emit_vertex_q <= '0;
            state_q <= LIST_EMIT;
          end
        end

        // three table reads a triangle
        LIST_EMIT: begin
          emit_vertex_q <= emit_vertex_q + 1'b1;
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
          if (!walk_busy && !fetch_busy && !tag_valid && !reload_pending_q && !block_beat_valid &&
              !vertex_beat_valid && !ctrl_i.render_start) begin
            state_q <= LIST_IDLE;
          end
        end

        default: state_q <= LIST_IDLE;
      endcase

      // a reload request on offer is kept until it is taken
      if (ctrl_i.abort && !(state_q inside {LIST_IDLE, LIST_DRAIN, LIST_RELOAD})) begin
        state_q <= LIST_DRAIN;
      end
      if (ctrl_i.abort && state_q == LIST_RELOAD && reload_ready_i) state_q <= LIST_DRAIN;

      // the state records of a released pool are gone
      if (ctrl_i.pool_release) slot_valid_q <= '0;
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

  // vertex records arrive as a byte stream and are cut at the stride
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= '0;
      span_beats_q <= '0;
      span_beat_q <= '0;
      vertex_next_q <= '0;
      vertex_left_q <= '0;
      parse_q <= '0;
      parse_count_q <= '0;
    end else if (state_q == LIST_VERTEX) begin
      skip_q <= 5'(span_first_byte[3:0]);
      span_beats_q <= 8'(span_last_beat - span_first_beat) + 8'd1;
      span_beat_q <= '0;
      vertex_next_q <= vmin;
      vertex_left_q <= vmax - vmin + 7'd1;
      parse_count_q <= '0;
    end else if (state_q == LIST_VERTEX_DATA) begin
      automatic logic [63:0][7:0] bytes = parse_q;
      automatic int count = int'(parse_count_q);
      if (vertex_write) begin
        for (int k = 0; k < 36; k++) bytes[k] = bytes[k+int'(stride)];
        count -= int'(stride);
        vertex_next_q <= vertex_next_q + 1'b1;
        vertex_left_q <= vertex_left_q - 1'b1;
      end
      if (vertex_pop) begin
        span_beat_q <= span_beat_q + 1'b1;
        for (int k = 0; k < 16; k++) begin
          if (k >= int'(skip_q) || span_beat_q != '0) begin
            bytes[count] = vertex_beat.data[8*k+:8];
            count++;
          end
        end
      end
      parse_q <= bytes;
      parse_count_q <= 7'(count);
    end
  end

  assign vertex_write = (state_q == LIST_VERTEX_DATA) && (int'(parse_count_q) >= int'(stride)) && (vertex_left_q != '0);
  assign vertex_write_index = vertex_next_q;
  assign vertex_write_record = stride == 6'd28 ? RecordWidth'({parse_q[27:0]}) : RecordWidth'({parse_q[19:0]});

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
          item_o.triangle.vertex[v].y = emit_record_q[v][55:32];
          item_o.triangle.vertex[v].z = emit_record_q[v][95:64];
          item_o.triangle.vertex[v].inv_w = emit_record_q[v][127:96];
          item_o.triangle.handle[v] = emit_record_q[v][159:128];
          if (stride == 6'd28) begin
            item_o.triangle.vertex[v].bary[0] = emit_record_q[v][191:160];
            item_o.triangle.vertex[v].bary[1] = emit_record_q[v][223:192];
          end else begin
            item_o.triangle.vertex[v].bary[0] = (v == 1) ? 32'h3f80_0000 : 32'h0;
            item_o.triangle.vertex[v].bary[1] = (v == 2) ? 32'h3f80_0000 : 32'h0;
          end
        end
        item_o.triangle.front_facing = index_q[emit_index][24];
        item_o.triangle.clipped = index_q[emit_index][25];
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

  assign status_o = '{
          idle:
          (
          state_q == LIST_IDLE
          ) && !
          walk_busy
          && !
          fetch_busy
          && !
          tag_valid
          && !
          reload_pending_q,
          render_done: render_done_q,
          default: '0
      };

  // helpers
  function automatic logic [4:0] highest(logic [31:0] mask);
    logic [4:0] result = '0;
    for (int i = 0; i < 32; i++) if (mask[i]) result = 5'(i);
    return result;
  endfunction

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_valid_o && !item_ready_i |=> item_valid_o && $stable(
      item_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i && !ctrl_i.abort && state_q != LIST_DRAIN |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_data_valid_i |-> tag_valid);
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
