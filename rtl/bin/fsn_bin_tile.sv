module fsn_bin_tile
  import fsn_pkg::*;
  import fsn_bin_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type visit_t = logic,
    parameter type item_t = logic,
    localparam int unsigned TileIndexWidth = 18,
    localparam int unsigned Lines = CFG.open_lists,
    localparam int unsigned LineWidth = $clog2(Lines),
    localparam int unsigned Buffers = 2 * Lines,
    localparam int unsigned BufferWidth = $clog2(Buffers),
    localparam int unsigned TailEntries = CFG.tail_entries,
    localparam int unsigned TailWidth = $clog2(TailEntries)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic start_i,
    input logic binning_i,
    input logic [EPOCH_W-1:0] epoch_i,
    input logic [EPOCH_W-1:0] first_epoch_i,

    input  logic   visit_valid_i,
    // the tag of a visit is used by the binner alone
    // verilator lint_off UNUSEDSIGNAL
    input  visit_t visit_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic   visit_ready_o,

    output logic request_valid_o,
    output logic request_select_o,
    output fsn_pbm_op_e request_kind_o,
    input logic request_ready_i,
    input logic response_valid_i,
    input fsn_pbm_op_e response_kind_i,
    input logic [31:0] response_pointer_i,
    input logic response_fail_i,

    output logic entry_write_o,
    output logic [BufferWidth-1:0] entry_buffer_o,
    output logic [6:0] entry_lane_o,
    output logic [63:0] entry_data_o,

    output logic item_valid_o,
    output item_t item_o,
    input logic item_ready_i,
    input logic buffer_free_valid_i,
    input logic [BufferWidth-1:0] buffer_free_i,
    input logic writer_busy_i,
    input logic header_accepted_i,
    input logic header_hold_i,
    output logic drain_o,

    output logic read_valid_o,
    output logic read_queued_o,
    output logic [ADDR_W-5:0] read_beat_o,
    output logic [BURST_LEN_W-1:0] read_len_o,
    input logic [ADDR_W-5:0] header_beat_i,
    input logic [TileIndexWidth-1:0] header_last_i,
    input logic read_ready_i,
    input logic read_data_valid_i,
    input fsn_mem_rdata_t read_data_i,
    output logic read_data_ready_o,

    output logic halt_o,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output logic entry_event_o,
    output logic done_o,
    output logic flush_ended_o,
    output logic idle_o
);

  localparam int unsigned TagWidth = TileIndexWidth - TailWidth;
  localparam int unsigned MergeDepth = 32;
  localparam int unsigned ReadDepth = 16;
  localparam logic [1:0] VisitTile = 2'd0;
  localparam logic [1:0] VisitFail = 2'd2;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    logic [31:0] head;
    logic [31:0] tail;
    logic [2:0] count;
    logic spilled;
    logic pending;
  } entry_t;

  tile_state_e state_q;
  logic overflow_mode_q;
  logic done_q;
  logic overflow_q;

  typedef struct packed {
    logic valid;
    logic [TileIndexWidth-1:0] tile;
    logic [31:0] head;
    logic [31:0] segment;
    logic [2:0] base;
    logic [2:0] count;
    logic [31:0] last_block;
    logic [31:0] mask;
    logic spilled;
    logic pending;
    logic [BufferWidth-1:0] buffer;
  } line_t;

  // open lines
  // the block and mask of a line are compared and merged inside the line table
  // verilator lint_off UNUSEDSIGNAL
  line_t visit_line;
  line_t scan_line;
  // verilator lint_on UNUSEDSIGNAL
  logic line_take;
  logic line_open;
  logic line_close;
  logic [31:0] merge_line_head;
  logic merge_same_line;

  // tail cache
  logic tail_scan_valid;
  logic fresh_q;
  entry_t entry;

  // flush scan
  logic [TailWidth-1:0] scan_q;
  logic [LineWidth-1:0] line_scan_q;

  // segment from the manager
  logic have_segment_q;
  logic [31:0] segment_q;
  logic consume;
  logic segment_failed_q;
  logic request_owed;

  // item queue
  logic queue_room;
  logic queue_room_merge;
  logic queue_empty;

  // spare buffers
  logic free_available;
  logic [BufferWidth-1:0] free_buffer;
  logic free_take;
  logic init_done;

  // header reads
  logic read_push;
  logic read_queue_ready;
  logic merge_valid;
  logic reads_pending;
  logic [TileIndexWidth-1:0] merge_tile;
  logic merge_pop;
  logic read_queue_valid;
  logic header_push;
  logic [TileIndexWidth-1:0] header_tile;
  logic [83:0] fetched_data;
  logic fetched_error;
  logic drained;

  // visit decode
  logic [TailWidth-1:0] tail_index;
  logic line_hit;
  logic [2:0] count;
  logic merge_last;
  logic line_full;
  logic [31:0] bit_mask;

  // decide
  logic effective_valid;
  entry_t effective;
  logic entry_hit;
  logic replace_pending;
  logic read_needed;
  logic decide_need_segment;
  logic decide_stall;

  // merge
  logic merge_here;
  logic merge_blocks_visit;
  logic merge_apply;
  logic [31:0] header_head;
  logic [31:0] header_tail;
  logic [EPOCH_W-1:0] header_epoch;
  logic header_spilled;
  logic [2:0] header_count;
  logic header_list;
  logic header_spill;
  logic merge_in_line;

  // failure
  logic need_fail_idle;
  logic need_fail_decide;
  logic fail_now;
  logic [TileIndexWidth-1:0] fail_tile;
  logic visit_failed;

  assign tail_index = visit_i.tile[TailWidth-1:0];
  assign count = visit_line.count;
  assign bit_mask = 32'd1 << visit_i.index;
  assign visit_failed = (visit_i.kind == VisitTile) && visit_i.fail;

  assign merge_here = ((state_q == S_IDLE) || (state_q == S_DECIDE) || (state_q == S_FLUSH_MERGES)) &&
      !abort_i && merge_valid;

  // header fields of a returned read
  assign header_head = fetched_data[31:0];
  assign header_tail = fetched_data[63:32];
  assign header_epoch = fetched_data[79:64];
  assign header_spilled = fetched_data[83];
  assign header_count = fetched_data[82:80];
  assign header_list = !fetched_error && (header_epoch == epoch_i);
  assign header_spill = !fetched_error && (header_epoch >= first_epoch_i) && header_spilled;

  // decision on a line miss
  always_comb begin
    replace_pending = effective_valid && !entry_hit && effective.pending;
    read_needed = !entry_hit && (effective_valid || (epoch_i != first_epoch_i));
    decide_need_segment = !entry_hit || (effective.count == 3'd7);
    decide_stall = replace_pending || !queue_room || !free_available ||
        (read_needed && !read_queue_ready);
  end

  // a returned header of a tile in a line is merged alongside the work on another line
  assign merge_blocks_visit = merge_valid &&
      (!merge_in_line || merge_same_line || !queue_room_merge);
  assign merge_apply = merge_here && merge_in_line && queue_room_merge &&
      !(visit_ready_o && (visit_i.kind == VisitTile) && merge_same_line);

  assign visit_ready_o = (state_q == S_ABORT) ||
      ((state_q == S_IDLE) && !abort_i && !merge_blocks_visit && visit_valid_i && !visit_failed &&
       ((visit_i.kind != VisitTile) ||
        (line_hit && (merge_last || !line_full || (have_segment_q && queue_room && free_available))))) ||
      ((state_q == S_DECIDE) && !abort_i && !decide_stall && (!decide_need_segment || have_segment_q));

  assign line_take = (state_q == S_IDLE) && visit_ready_o && (visit_i.kind == VisitTile);
  assign line_open = (state_q == S_DECIDE) && visit_ready_o;
  assign line_close = (state_q == S_FLUSH_LINES) && !abort_i && (!scan_line.valid || queue_room);

  fsn_bin_lines #(
      .CFG(CFG),
      .line_t(line_t),
      .entry_t(entry_t),
      .TileIndexWidth(TileIndexWidth),
      .BufferWidth(BufferWidth)
  ) u_lines (
      .clk_i,
      .rst_ni,
      .clear_i(state_q == S_ABORT),
      .visit_tile_i(visit_i.tile),
      .visit_block_i(visit_i.block),
      .visit_mask_i(bit_mask),
      .visit_line_o(visit_line),
      .hit_o(line_hit),
      .merge_last_o(merge_last),
      .full_o(line_full),
      .take_i(line_take),
      .segment_i(segment_q),
      .buffer_i(free_buffer),
      .open_i(line_open),
      .entry_hit_i(entry_hit),
      .entry_i(effective),
      .read_needed_i(read_needed),
      .merge_tile_i(merge_tile),
      .merge_in_line_o(merge_in_line),
      .merge_same_o(merge_same_line),
      .merge_head_o(merge_line_head),
      .merge_i(merge_apply),
      .merge_list_i(header_list),
      .merge_spill_i(header_spill),
      .merge_list_head_i(header_head),
      .scan_i(line_scan_q),
      .scan_line_o(scan_line),
      .close_i(line_close)
  );

  fsn_bin_tail #(
      .CFG(CFG),
      .entry_t(entry_t),
      .line_t(line_t),
      .TileIndexWidth(TileIndexWidth)
  ) u_tail (
      .clk_i,
      .rst_ni,
      .clear_i((state_q == S_ABORT) || start_i),
      .visit_tile_i(visit_i.tile),
      .visit_line_i(visit_line),
      .scan_line_i(scan_line),
      .scan_index_i(scan_q),
      .scan_valid_o(tail_scan_valid),
      .merge_index_i(merge_tile[TailWidth-1:0]),
      .visit_read_i((state_q == S_IDLE) && !abort_i && visit_valid_i && (visit_i.kind == VisitTile) &&
                    !line_hit && !merge_blocks_visit),
      .merge_read_i(((state_q == S_IDLE) || (state_q == S_FLUSH_MERGES)) && merge_here && !merge_in_line),
      .scan_read_i(state_q == S_FLUSH_READ),
      .fresh_i(fresh_q),
      .capture_i(state_q == S_DECIDE),
      .load_i(state_q == S_MERGE_LOOK),
      .scan_header_i(state_q == S_FLUSH_HEADER),
      .effective_valid_o(effective_valid),
      .effective_o(effective),
      .hit_o(entry_hit),
      .entry_o(entry),
      .evict_write_i(line_open),
      .merge_write_i((state_q == S_MERGE_WRITE) && queue_room),
      .merge_list_i(header_list),
      .merge_spill_i(header_spill),
      .merge_head_i(header_head),
      .line_write_i((state_q == S_FLUSH_LINES) && queue_room),
      .open_i(line_open),
      .close_i(line_close),
      .retire_i((state_q == S_FLUSH_HEADER) && !abort_i && queue_room)
  );

  // items
  fsn_bin_items #(
      .CFG(CFG),
      .item_t(item_t),
      .entry_t(entry_t),
      .line_t(line_t),
      .TileIndexWidth(TileIndexWidth)
  ) u_items (
      .clk_i,
      .rst_ni,
      .clear_i(state_q == S_ABORT),
      .renew_i(line_take && !merge_last && line_full),
      .commit_i(line_open),
      .visit_line_i(visit_line),
      .scan_line_i(scan_line),
      .segment_i(segment_q),
      .tail_index_i(tail_index),
      .effective_valid_i(effective_valid),
      .entry_hit_i(entry_hit),
      .effective_i(effective),
      .merge_write_i(state_q == S_MERGE_WRITE),
      .merge_apply_i(merge_apply),
      .header_list_i(header_list),
      .header_tail_i(header_tail),
      .header_count_i(header_count),
      .merge_line_head_i(merge_line_head),
      .entry_i(entry),
      .flush_line_i(state_q == S_FLUSH_LINES),
      .flush_header_i(state_q == S_FLUSH_HEADER),
      .scan_index_i(scan_q),
      .header_push_o(header_push),
      .header_tile_o(header_tile),
      .room_o(queue_room),
      .merge_room_o(queue_room_merge),
      .empty_o(queue_empty),
      .item_valid_o,
      .item_o,
      .item_ready_i
  );

  // entry written into the line buffer
  always_comb begin
    entry_write_o  = 1'b0;
    entry_buffer_o = visit_line.buffer;
    entry_lane_o   = '0;
    entry_data_o   = {visit_line.mask | bit_mask, visit_i.block};
    if (visit_ready_o && visit_i.kind == VisitTile && state_q != S_ABORT) begin
      entry_write_o = 1'b1;
      if (state_q == S_IDLE) begin
        if (merge_last) begin
          entry_lane_o = 7'd1 << (count - 3'd1);
        end else if (!line_full) begin
          entry_lane_o = 7'd1 << count;
          entry_data_o = {bit_mask, visit_i.block};
        end else begin
          entry_buffer_o = free_buffer;
          entry_lane_o   = 7'd1;
          entry_data_o   = {bit_mask, visit_i.block};
        end
      end else begin
        entry_buffer_o = free_buffer;
        entry_data_o   = {bit_mask, visit_i.block};
        if (entry_hit && effective.count != 3'd7) begin
          entry_lane_o = 7'd1 << effective.count;
        end else begin
          entry_lane_o = 7'd1;
        end
      end
    end
  end

  assign entry_event_o = visit_ready_o && visit_i.kind == VisitTile && state_q != S_ABORT;

  // merges wait for the matching read data
  assign merge_pop = merge_valid && (merge_apply ||
      ((state_q == S_MERGE_WRITE) && queue_room) || (state_q == S_ABORT));

  // failure of a reservation
  assign need_fail_idle = (state_q == S_IDLE) && !abort_i && visit_valid_i && !merge_blocks_visit &&
      ((visit_i.kind == VisitFail) || visit_failed ||
       ((visit_i.kind == VisitTile) && line_hit && !merge_last && line_full && !have_segment_q &&
        segment_failed_q));
  assign need_fail_decide = (state_q == S_DECIDE) && !abort_i && !decide_stall && decide_need_segment &&
      !have_segment_q && segment_failed_q;
  assign fail_now = !overflow_mode_q && (need_fail_idle || need_fail_decide);
  assign fail_tile = visit_i.tile;

  always_comb begin
    err_valid_o = fail_now && !overflow_mode_q;
    err_o = '0;
    err_o.code = visit_i.first ? ERR_POOL_PRIMITIVE : ERR_POOL_OVERFLOW;
    err_o.abort = 1'b0;
    err_o.info = ADDR_W'({visit_i.draw_id, fail_tile});
  end

  // segments and flushes from the manager
  // Spares are refilled only while a pass bins, from the clock after its start. A refill
  // outside binning would reach the manager with no sampled pool, or while its pool starts.
  assign consume = !abort_i && visit_ready_o && visit_i.kind == VisitTile &&
      (((state_q == S_IDLE) && line_hit && !merge_last && line_full) ||
       ((state_q == S_DECIDE) && decide_need_segment));

  fsn_bin_spares u_spares (
      .clk_i,
      .rst_ni,
      .abort_i,
      .clear_i((state_q == S_ABORT) || start_i),
      .refill_i(binning_i && !overflow_mode_q &&
                ((state_q == S_IDLE) || (state_q == S_DECIDE) || (state_q == S_MERGE_LOOK) ||
                 (state_q == S_MERGE_WRITE))),
      .flush_i(state_q == S_FLUSH_PBM),
      .consume_i(consume),
      .request_valid_o,
      .request_select_o,
      .request_kind_o,
      .request_ready_i,
      .response_valid_i,
      .response_kind_i,
      .response_pointer_i,
      .response_fail_i,
      .have_o(have_segment_q),
      .segment_o(segment_q),
      .failed_o(segment_failed_q),
      .owed_o(request_owed)
  );

  // main sequence
  fsn_bin_sequence #(
      .Lines(Lines),
      .TailEntries(TailEntries)
  ) u_sequence (
      .clk_i,
      .rst_ni,
      .abort_i,
      .start_i,
      .init_done_i(init_done),
      .drained_i(drained),
      .visit_valid_i,
      .visit_kind_i(visit_i.kind),
      .visit_failed_i(visit_failed),
      .line_hit_i(line_hit),
      .merge_last_i(merge_last),
      .line_full_i(line_full),
      .have_segment_i(have_segment_q),
      .segment_failed_i(segment_failed_q),
      .decide_stall_i(decide_stall),
      .decide_need_segment_i(decide_need_segment),
      .merge_valid_i(merge_valid),
      .merge_in_line_i(merge_in_line),
      .merge_blocks_visit_i(merge_blocks_visit),
      .queue_room_i(queue_room),
      .queue_empty_i(queue_empty),
      .writer_busy_i,
      .read_queue_valid_i(read_queue_valid),
      .reads_pending_i(reads_pending),
      .line_close_i(line_close),
      .tail_scan_valid_i(tail_scan_valid),
      .pbm_flushed_i(response_valid_i && response_kind_i == PBM_FLUSH),
      .state_o(state_q),
      .fresh_o(fresh_q),
      .overflow_mode_o(overflow_mode_q),
      .done_o(done_q),
      .overflow_o(overflow_q),
      .scan_o(scan_q),
      .line_scan_o(line_scan_q)
  );

  // spare buffers
  assign free_take = entry_write_o && ((state_q == S_IDLE) ? (!merge_last && line_full) : 1'b1);

  fsn_bin_buffers #(
      .Buffers(Buffers)
  ) u_buffers (
      .clk_i,
      .rst_ni,
      .init_i(state_q == S_INIT),
      .restart_i((state_q == S_ABORT) && !abort_i && drained),
      .init_done_o(init_done),
      .clear_i(state_q == S_ABORT),
      .take_i(free_take),
      .available_o(free_available),
      .next_o(free_buffer),
      .free_valid_i(buffer_free_valid_i),
      .free_i(buffer_free_i)
  );

  // header reads, once every earlier header write has reached the merge stage
  assign read_push = (state_q == S_DECIDE) && visit_ready_o && read_needed;

  fsn_bin_fetch #(
      .TileIndexWidth(TileIndexWidth),
      .QUEUE_DEPTH(ReadDepth),
      .PENDING_DEPTH(MergeDepth)
  ) u_fetch (
      .clk_i,
      .rst_ni,
      .abort_i(state_q == S_ABORT),
      .resync_i((state_q == S_ABORT) && !abort_i && drained),
      .forget_i(start_i),
      .header_beat_i,
      .header_last_i,
      .push_i(read_push),
      .push_tile_i(visit_i.tile),
      .push_ready_o(read_queue_ready),
      .queued_o(read_queue_valid),
      .header_push_i(header_push),
      .header_tile_i(header_tile),
      .header_accepted_i,
      .header_hold_i,
      .read_valid_o,
      .read_beat_o,
      .read_len_o,
      .read_ready_i,
      .read_data_valid_i,
      .read_data_i,
      .read_data_ready_o,
      .pending_any_o(reads_pending),
      .pending_valid_o(merge_valid),
      .pending_tile_o(merge_tile),
      .pending_data_o(fetched_data),
      .pending_error_o(fetched_error),
      .pending_pop_i(merge_pop)
  );

  assign halt_o = overflow_mode_q || fail_now;
  assign drain_o = (state_q == S_FLUSH_PBM) || (state_q == S_FLUSH_WAIT);
  assign done_o = done_q;
  assign flush_ended_o = overflow_q;
  assign read_queued_o = read_queue_valid;

  assign drained = !request_owed && !reads_pending && !read_queue_valid &&
      !writer_busy_i && queue_empty;
  assign idle_o = ((state_q == S_IDLE) || (state_q == S_DONE) || (state_q == S_ABORT)) && drained &&
      !visit_valid_i && !read_queue_valid;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !overflow_mode_q && !fail_now |=> !overflow_mode_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == S_MERGE_WRITE |-> entry.tag == merge_tile[TileIndexWidth-1:TailWidth]);

endmodule
