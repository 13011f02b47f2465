module fsn_tsched_fetch
  import fsn_pkg::*;
#(
    parameter int unsigned READS = 16,
    parameter int unsigned TILES = 4,
    parameter int unsigned BLOCK_BEATS = 32,
    parameter int unsigned VERTEX_BEATS = 256,
    parameter int unsigned VERTEX_MAX = 96,
    parameter int unsigned VERTEX_WIDTH = 7,
    localparam int unsigned BlockCountWidth = $clog2(BLOCK_BEATS + 1),
    localparam int unsigned VertexCountWidth = $clog2(VERTEX_BEATS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic stop_i,
    input logic partial_i,
    input logic [EPOCH_W-1:0] epoch_i,
    input logic [ADDR_W-1:12] pool_base_i,
    input logic [31:0] pool_limit_i,
    input logic [31:0] chain_limit_i,

    input  logic                  tile_valid_i,
    input  logic [TILE_POS_W-1:0] tile_x_i,
    input  logic [TILE_POS_W-1:0] tile_y_i,
    input  logic                  tile_last_i,
    input  logic [         127:0] tile_header_i,
    input  logic                  tile_error_i,
    output logic                  tile_ready_o,

    output logic               req_valid_o,
    output fsn_mem_req_t       req_o,
    output logic         [1:0] req_kind_o,
    input  logic               req_ready_i,

    input logic           segment_valid_i,
    input logic           block_valid_i,
    input fsn_mem_rdata_t rsp_i,
    input logic           block_pop_i,
    input logic           vertex_pop_i,

    output logic                    span_valid_o,
    output logic [VERTEX_WIDTH-1:0] span_low_o,
    output logic [VERTEX_WIDTH-1:0] span_high_o,
    input  logic                    span_ready_i,

    output logic                  rec_valid_o,
    output logic          [  1:0] rec_kind_o,
    output fsn_tile_t             rec_tile_o,
    output logic          [127:0] rec_header_o,
    output logic                  rec_error_o,
    output fsn_err_code_e         rec_code_o,
    input  logic                  rec_ready_i,
    input  logic                  tile_done_i,

    output logic busy_o
);

  localparam logic [1:0] KindSegment = 2'd0;
  localparam logic [1:0] KindBlock = 2'd1;
  localparam logic [1:0] KindVertex = 2'd2;

  localparam logic [1:0] RecTile = 2'd0;
  localparam logic [1:0] RecEntry = 2'd1;
  localparam logic [1:0] RecEnd = 2'd2;
  localparam logic [1:0] RecFault = 2'd3;

  localparam int unsigned RecDepth = 16;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned AheadWidth = $clog2(TILES + 2);
  localparam int unsigned ReadCountWidth = $clog2(READS + 1);

  typedef enum logic [3:0] {
    FETCH_IDLE,
    FETCH_TILE,
    FETCH_END,
    FETCH_SEGMENT,
    FETCH_ENTRY,
    FETCH_FAULT,
    FETCH_HALT,
    FETCH_STOP
  } fetch_state_e;

  typedef struct packed {
    logic [1:0] kind;
    fsn_tile_t tile;
    logic [127:0] header;
    logic error;
    fsn_err_code_e code;
  } record_t;

  typedef struct packed {
    addr_t addr;
    logic [BURST_LEN_W-1:0] len;
    logic [31:0] mask;
  } block_t;

  typedef struct packed {
    addr_t addr;
    logic [BURST_LEN_W-1:0] len;
  } span_t;

  fetch_state_e state_q;
  logic [31:0] segment_q;
  logic [31:0] chain_q;
  logic [511:0] segment_data_q;
  logic [31:0] link_q;
  logic [2:0] entry_q;
  logic [2:0] entry_limit_q;
  logic [31:0] tail_q;
  logic [2:0] tail_count_q;
  fsn_tile_t tile_q;
  logic pending_q;
  logic [AheadWidth-1:0] ahead_q;
  fsn_err_code_e code_q;

  logic rec_push;
  record_t rec_in;
  record_t rec_head;
  logic rec_ready;

  logic block_push;
  block_t block_in;
  logic block_head_valid;
  block_t block_head;
  logic block_queue_ready;
  logic block_issue;
  logic block_drop;

  logic [ReadCountWidth-1:0] span_count;
  logic snoop_busy;

  logic vertex_push;
  span_t vertex_in;
  logic vertex_head_valid;
  span_t vertex_head;
  logic vertex_issue;
  logic vertex_drop;
  logic [ReadCountWidth-1:0] vertex_count;

  logic [BlockCountWidth-1:0] block_reserved_q;
  logic [VertexCountWidth-1:0] vertex_reserved_q;
  logic segment_issue;

  logic tile_valid;
  logic [TILE_POS_W-1:0] tile_x;
  logic [TILE_POS_W-1:0] tile_y;
  logic tile_last;
  logic [127:0] tile_header;
  logic tile_error;
  logic tile_take;
  logic chain_valid;
  logic [511:0] chain_data;
  logic chain_error;
  logic chain_pop;
  logic chain_req_valid;
  fsn_mem_req_t chain_req;
  logic chain_busy;

  logic head_work;
  logic [2:0] segment_count;
  logic [31:0] entry_block;
  logic [31:0] entry_mask;
  logic entry_bad;
  logic entry_push;

  logic halted;
  addr_t vertex_addr;
  logic [BURST_LEN_W-1:0] vertex_len;

  assign head_work = (tile_header[79:64] == epoch_i);
  // the segment shifts down an entry at a time, so the entry read needs no mux
  assign entry_block = segment_data_q[31:0];
  assign entry_mask = segment_data_q[63:32];
  assign entry_bad = (entry_block >= pool_limit_i);

  // slots past the count are never written and can hold an old list's entries
  assign segment_count = chain_data[498:496];

  // segment chains of the next tiles, read ahead of the walk through them
  fsn_tsched_chain #(
      .SLOTS(TILES)
  ) u_chain (
      .clk_i,
      .rst_ni,
      .start_i,
      .stop_i,
      .halt_i(state_q inside {FETCH_FAULT, FETCH_HALT}),
      .epoch_i,
      .pool_base_i,
      .pool_limit_i,
      .chain_limit_i,
      .tile_valid_i,
      .tile_x_i,
      .tile_y_i,
      .tile_last_i,
      .tile_header_i,
      .tile_error_i,
      .tile_ready_o,
      .tile_valid_o(tile_valid),
      .tile_x_o(tile_x),
      .tile_y_o(tile_y),
      .tile_last_o(tile_last),
      .tile_header_o(tile_header),
      .tile_error_o(tile_error),
      .tile_ready_i(tile_take),
      .segment_valid_o(chain_valid),
      .segment_data_o(chain_data),
      .segment_error_o(chain_error),
      .segment_ready_i(chain_pop),
      .req_valid_o(chain_req_valid),
      .req_o(chain_req),
      .offered_i(req_valid_o && req_kind_o == KindSegment),
      .req_ready_i(segment_issue),
      .rsp_valid_i(segment_valid_i),
      .rsp_i,
      .busy_o(chain_busy)
  );

  assign chain_pop = (state_q == FETCH_SEGMENT) && segment_q < pool_limit_i &&
      segment_q[1:0] == 2'b00 && chain_q < chain_limit_i;

  // tiles from the walker
  always_comb begin
    tile_take = 1'b0;
    rec_push = 1'b0;
    rec_in = '0;
    rec_in.tile = '{
        tile_x: tile_x,
        tile_y: tile_y,
        buffer: 1'b0,
        reload: 1'b0,
        last: tile_last,
        partial: partial_i
    };
    rec_in.header = tile_header;
    rec_in.code = ERR_NONE;
    entry_push = 1'b0;
    unique case (state_q)
      FETCH_TILE: begin
        if (tile_valid && rec_ready) begin
          if (tile_error) begin
            tile_take = 1'b1;
            rec_push = 1'b1;
            rec_in.kind = RecTile;
            rec_in.error = 1'b1;
          end else if (partial_i && !head_work) begin
            // a partial render skips the tile, and the walk's last tile closes the one before
            tile_take = 1'b1;
            if (tile_last) begin
              rec_push = 1'b1;
              rec_in.kind = RecEnd;
              rec_in.tile = tile_q;
              rec_in.tile.last = 1'b1;
            end
          end else if (partial_i && pending_q) begin
            rec_push = 1'b1;
            rec_in.kind = RecEnd;
            rec_in.tile = tile_q;
            rec_in.tile.last = 1'b0;
          end else if (ahead_q < AheadWidth'(TILES)) begin
            tile_take = 1'b1;
            rec_push = 1'b1;
            rec_in.kind = RecTile;
          end
        end
      end
      FETCH_END: begin
        rec_push = rec_ready;
        rec_in.kind = RecEnd;
        rec_in.tile = tile_q;
      end
      FETCH_ENTRY: begin
        if (entry_q != entry_limit_q && entry_mask != '0 && !entry_bad) begin
          entry_push = rec_ready && block_queue_ready;
          rec_push = entry_push;
          rec_in.kind = RecEntry;
          rec_in.tile = tile_q;
          rec_in.header = {64'h0, entry_mask, entry_block};
        end
      end
      FETCH_FAULT: begin
        rec_push = rec_ready;
        rec_in.kind = RecFault;
        rec_in.tile = tile_q;
        rec_in.code = code_q;
        rec_in.error = 1'b1;
      end
      // the rest of the walk is dropped
      FETCH_HALT, FETCH_STOP: tile_take = tile_valid;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FETCH_IDLE;
      segment_q <= '0;
      chain_q <= '0;
      segment_data_q <= '0;
      link_q <= '0;
      entry_q <= '0;
      entry_limit_q <= '0;
      tail_q <= '0;
      tail_count_q <= '0;
      tile_q <= '0;
      pending_q <= 1'b0;
      ahead_q <= '0;
      code_q <= ERR_NONE;
    end else begin
      ahead_q <= ahead_q + AheadWidth'(rec_push && rec_in.kind == RecTile && !rec_in.error) -
          AheadWidth'(tile_done_i);

      unique case (state_q)
        FETCH_IDLE: begin
          if (start_i) begin
            state_q   <= FETCH_TILE;
            pending_q <= 1'b0;
            ahead_q   <= '0;
          end
        end

        FETCH_TILE: begin
          if (tile_take && tile_error) begin
            state_q <= FETCH_HALT;
          end else if (tile_take && partial_i && !head_work) begin
            if (tile_last) state_q <= FETCH_IDLE;
          end else if (rec_push && rec_in.kind == RecEnd) begin
            pending_q <= 1'b0;
          end else if (tile_take) begin
            tile_q <= rec_in.tile;
            tail_q <= tile_header[63:32];
            tail_count_q <= tile_header[82:80];
            if (head_work) begin
              segment_q <= tile_header[31:0];
              chain_q   <= '0;
              state_q   <= FETCH_SEGMENT;
            end else begin
              state_q <= FETCH_END;
            end
          end
        end

        FETCH_END: begin
          if (rec_push) state_q <= tile_q.last ? FETCH_IDLE : FETCH_TILE;
        end

        FETCH_SEGMENT: begin
          if (segment_q >= pool_limit_i || segment_q[1:0] != 2'b00) begin
            code_q  <= ERR_POINTER;
            state_q <= FETCH_FAULT;
          end else if (chain_q >= chain_limit_i) begin
            code_q  <= ERR_CHAIN;
            state_q <= FETCH_FAULT;
          end else if (chain_valid) begin
            chain_q <= chain_q + 1'b1;
            segment_data_q <= chain_data;
            link_q <= chain_data[479:448];
            entry_q <= '0;
            entry_limit_q <= (segment_q == tail_q) ? tail_count_q : segment_count;
            code_q <= ERR_NONE;
            state_q <= chain_error ? FETCH_FAULT : FETCH_ENTRY;
          end
        end

        FETCH_ENTRY: begin
          if (entry_q == entry_limit_q) begin
            if (segment_q != tail_q) begin
              segment_q <= link_q;
              state_q   <= FETCH_SEGMENT;
            end else if (partial_i && !tile_q.last) begin
              pending_q <= 1'b1;
              state_q   <= FETCH_TILE;
            end else begin
              state_q <= FETCH_END;
            end
          end else if (entry_mask == '0) begin
            entry_q <= entry_q + 1'b1;
            segment_data_q <= segment_data_q >> 64;
          end else if (entry_bad) begin
            code_q  <= ERR_POINTER;
            state_q <= FETCH_FAULT;
          end else if (entry_push) begin
            entry_q <= entry_q + 1'b1;
            segment_data_q <= segment_data_q >> 64;
          end
        end

        FETCH_FAULT: begin
          if (rec_push) state_q <= FETCH_HALT;
        end

        FETCH_HALT: ;

        FETCH_STOP: begin
          if (!stop_i) state_q <= FETCH_IDLE;
        end

        default: state_q <= FETCH_IDLE;
      endcase

      if (stop_i) state_q <= FETCH_STOP;
    end
  end

  // records towards the list reader
  fsn_fifo #(
      .data_t(record_t),
      .DEPTH (RecDepth)
  ) u_records (
      .clk_i,
      .rst_ni,
      .in_valid_i (rec_push),
      .in_ready_o (rec_ready),
      .in_data_i  (rec_in),
      .out_valid_o(rec_valid_o),
      .out_ready_i(rec_ready_i || (state_q == FETCH_STOP)),
      .out_data_o (rec_head),
      .count_o    (),
      .full_o     (),
      .empty_o    ()
  );

  assign rec_kind_o   = rec_head.kind;
  assign rec_tile_o   = rec_head.tile;
  assign rec_header_o = rec_head.header;
  assign rec_error_o  = rec_head.error;
  assign rec_code_o   = rec_head.code;

  // block reads, with room kept for their beats and their spans
  always_comb begin
    block_in.addr = pool_address(pool_base_i, entry_block);
    block_in.len  = BURST_LEN_W'(1) + BURST_LEN_W'(fsn_highest_bit(entry_mask) >> 2);
    block_in.mask = entry_mask;
  end

  assign block_push = entry_push;

  fsn_fifo #(
      .data_t(block_t),
      .DEPTH (QueueDepth)
  ) u_blocks (
      .clk_i,
      .rst_ni,
      .in_valid_i (block_push),
      .in_ready_o (block_queue_ready),
      .in_data_i  (block_in),
      .out_valid_o(block_head_valid),
      .out_ready_i(block_issue || block_drop),
      .out_data_o (block_head),
      .count_o    (),
      .full_o     (),
      .empty_o    ()
  );

  fsn_fifo #(
      .data_t(span_t),
      .DEPTH (READS)
  ) u_vertices (
      .clk_i,
      .rst_ni,
      .in_valid_i (vertex_push),
      .in_ready_o (),
      .in_data_i  (vertex_in),
      .out_valid_o(vertex_head_valid),
      .out_ready_i(vertex_issue || vertex_drop),
      .out_data_o (vertex_head),
      .count_o    (vertex_count),
      .full_o     (),
      .empty_o    ()
  );

  // spans of the issued blocks, and the vertex reads that they ask for
  fsn_tsched_snoop #(
      .READS(READS),
      .BLOCK_BEATS(BLOCK_BEATS),
      .VERTEX_MAX(VERTEX_MAX),
      .VERTEX_WIDTH(VERTEX_WIDTH)
  ) u_snoop (
      .clk_i,
      .rst_ni,
      .start_i,
      .drop_i(state_q == FETCH_STOP),
      .pool_limit_i,
      .issue_i(block_issue),
      .issue_addr_i(block_head.addr),
      .issue_mask_i(block_head.mask),
      .count_o(span_count),
      .block_valid_i,
      .rsp_i,
      .span_valid_o,
      .span_low_o,
      .span_high_o,
      .span_ready_i,
      .vertex_valid_o(vertex_push),
      .vertex_addr_o(vertex_addr),
      .vertex_len_o(vertex_len),
      .halted_o(halted),
      .busy_o(snoop_busy)
  );

  assign vertex_in = '{addr: vertex_addr, len: vertex_len};

  // one request a cycle, the oldest work first, and an offer is kept until it is taken
  logic vertex_room;
  logic block_room;
  logic vertex_ok;
  logic block_ok;
  logic segment_ok;
  logic lock_q;
  logic [1:0] lock_kind_q;

  assign vertex_room = (32'(vertex_reserved_q) + 32'(vertex_head.len) + 1) <= VERTEX_BEATS;
  assign block_room = (32'(block_reserved_q) + 32'(block_head.len) + 1) <= BLOCK_BEATS &&
      (32'(span_count) + 32'(vertex_count) + 1) < READS;

  // A stop withdraws no read that is already on offer, because the read port holds its client to
  // it. Such a read is still made, and its data is dropped with the rest of the stopped render.
  assign vertex_ok = vertex_head_valid && vertex_room && (!stop_i || lock_q);
  // A vertex span that leaves the snoop's stage while a block read waits for ready fills back the
  // room that the offer was made on, so an offer that is locked no longer looks at the room.
  assign block_ok = block_head_valid && (block_room || lock_q) && (!halted || lock_q) &&
      (!stop_i || lock_q);
  assign segment_ok = chain_req_valid && (!stop_i || lock_q);

  always_comb begin
    if (lock_q) req_kind_o = lock_kind_q;
    else if (vertex_ok) req_kind_o = KindVertex;
    else if (block_ok) req_kind_o = KindBlock;
    else req_kind_o = KindSegment;
    unique case (req_kind_o)
      KindVertex: begin
        req_valid_o = vertex_ok;
        req_o = '{addr: vertex_head.addr, len: vertex_head.len};
      end
      KindBlock: begin
        req_valid_o = block_ok;
        req_o = '{addr: block_head.addr, len: block_head.len};
      end
      default: begin
        req_valid_o = segment_ok;
        req_o = chain_req;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      lock_kind_q <= KindSegment;
    end else begin
      lock_q <= req_valid_o && !req_ready_i;
      lock_kind_q <= req_kind_o;
    end
  end

  assign vertex_issue = req_valid_o && req_ready_i && req_kind_o == KindVertex;
  assign block_issue = req_valid_o && req_ready_i && req_kind_o == KindBlock;
  assign segment_issue = req_valid_o && req_ready_i && req_kind_o == KindSegment;
  assign vertex_drop = vertex_head_valid && (state_q == FETCH_STOP) &&
      !(lock_q && lock_kind_q == KindVertex);
  assign block_drop = block_head_valid && (state_q == FETCH_STOP) &&
      !(lock_q && lock_kind_q == KindBlock);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_reserved_q  <= '0;
      vertex_reserved_q <= '0;
    end else begin
      block_reserved_q <= block_reserved_q +
          (block_issue ? BlockCountWidth'(block_head.len) + 1'b1 : '0) - BlockCountWidth'(block_pop_i);
      vertex_reserved_q <= vertex_reserved_q +
          (vertex_issue ? VertexCountWidth'(vertex_head.len) + 1'b1 : '0) - VertexCountWidth'(vertex_pop_i);
    end
  end

  assign busy_o = (state_q != FETCH_IDLE && state_q != FETCH_STOP) || rec_valid_o ||
      block_head_valid || vertex_head_valid || snoop_busy || chain_busy;

  // the pool base is 4 KB aligned, so only its bits above 11 take part in the add
  function automatic addr_t pool_address(logic [ADDR_W-1:12] base, logic [31:0] offset);
    return {base + (ADDR_W - 12)'(offset[31:8]), offset[7:0], 4'h0};
  endfunction


  // assertions
  // a block read offered before the halt is still taken, as the port requires
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_issue |-> !halted || lock_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(block_reserved_q) <= BLOCK_BEATS && 32'(vertex_reserved_q) <= VERTEX_BEATS);
  assert property (@(posedge clk_i) disable iff (!rst_ni) vertex_push |-> 32'(vertex_count) < READS);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ));

endmodule
