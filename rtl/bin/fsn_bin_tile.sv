module fsn_bin_tile
  import fsn_pkg::*;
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
    input logic [EPOCH_W-1:0] epoch_i,
    input logic [EPOCH_W-1:0] first_epoch_i,

    input  logic   visit_valid_i,
    // the tag of a visit is used by the binner alone
    // verilator lint_off UNUSEDSIGNAL
    input  visit_t visit_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic   visit_ready_o,

    output logic request_valid_o,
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
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned MergeDepth = 16;
  localparam int unsigned ReadDepth = 8;
  localparam logic [1:0] VisitTile = 2'd0;
  localparam logic [1:0] VisitPassEnd = 2'd1;
  localparam logic [1:0] VisitFail = 2'd2;
  localparam logic [1:0] VisitSkip = 2'd3;
  localparam logic [1:0] ItemSegment = 2'd0;
  localparam logic [1:0] ItemLink = 2'd1;
  localparam logic [1:0] ItemHeader = 2'd2;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    logic [31:0] head;
    logic [31:0] tail;
    logic [2:0] count;
    logic spilled;
    logic pending;
  } entry_t;

  typedef enum logic [3:0] {
    S_INIT,
    S_IDLE,
    S_DECIDE,
    S_MERGE_LOOK,
    S_MERGE_WRITE,
    S_FLUSH_MERGES,
    S_FLUSH_LINES,
    S_FLUSH_READ,
    S_FLUSH_CAPTURE,
    S_FLUSH_HEADER,
    S_FLUSH_PBM,
    S_FLUSH_WAIT,
    S_DONE,
    S_ABORT
  } state_e;

  state_e state_q;
  state_e return_q;
  logic overflow_mode_q;
  logic done_q;
  logic overflow_q;

  // open lines
  logic [Lines-1:0] line_valid_q;
  logic [Lines-1:0][TileIndexWidth-1:0] line_tile_q;
  logic [Lines-1:0][31:0] line_head_q;
  logic [Lines-1:0][31:0] line_segment_q;
  logic [Lines-1:0][2:0] line_base_q;
  logic [Lines-1:0][2:0] line_count_q;
  logic [Lines-1:0][31:0] line_block_q;
  logic [Lines-1:0][31:0] line_mask_q;
  logic [Lines-1:0] line_spilled_q;
  logic [Lines-1:0] line_pending_q;
  logic [Lines-1:0][BufferWidth-1:0] line_buffer_q;
  logic free_available;

  // tail cache
  logic [TailEntries-1:0] tail_valid_q;
  logic tail_read;
  logic [TailWidth-1:0] tail_read_index;
  entry_t tail_read_data;
  logic tail_write;
  logic [TailWidth-1:0] tail_write_index;
  entry_t tail_write_data;
  entry_t entry_q;
  logic [TailWidth-1:0] scan_q;
  logic [LineWidth-1:0] line_scan_q;

  // segment from the manager
  logic have_segment_q;
  logic [31:0] segment_q;
  logic consume;
  logic segment_failed_q;
  logic request_owed;
  logic fresh_q;
  entry_t entry_now;
  logic need_fail_idle;
  logic need_fail_decide;

  // item queue, up to three pushes a cycle
  item_t [QueueDepth-1:0] queue_q;
  logic [$clog2(QueueDepth)-1:0] queue_head_q;
  logic [$clog2(QueueDepth):0] queue_count_q;
  logic [1:0] push_count;
  item_t [2:0] push_item;
  logic queue_pop;
  logic queue_room;

  // spare buffers
  logic [Buffers-1:0][BufferWidth-1:0] free_q;
  logic [BufferWidth-1:0] free_head_q;
  logic [BufferWidth:0] free_count_q;
  logic [BufferWidth:0] init_q;
  logic merge_here;
  logic merge_blocks_visit;
  logic merge_apply;
  logic queue_room_merge;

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
  logic [LineWidth-1:0] line;
  logic [TailWidth-1:0] tail_index;
  logic [TagWidth-1:0] tag;
  logic line_hit;
  logic [2:0] count;
  logic [2:0] base;
  logic merge_last;
  logic line_full;
  logic [31:0] bit_mask;

  // decide
  logic evict_valid;
  logic [TileIndexWidth-1:0] evict_tile;
  entry_t evict_entry;
  logic effective_valid;
  entry_t effective;
  logic entry_hit;
  logic replace_pending;
  logic read_needed;
  logic decide_need_segment;
  logic decide_stall;

  // merge
  logic [31:0] header_head;
  logic [31:0] header_tail;
  logic [EPOCH_W-1:0] header_epoch;
  logic header_spilled;
  logic [2:0] header_count;
  logic header_list;
  logic header_spill;
  logic [LineWidth-1:0] merge_line;
  logic merge_in_line;

  logic fail_now;
  logic [TileIndexWidth-1:0] fail_tile;
  logic visit_failed;

  assign line = visit_i.tile[LineWidth-1:0];
  assign tail_index = visit_i.tile[TailWidth-1:0];
  assign tag = visit_i.tile[TileIndexWidth-1:TailWidth];
  assign line_hit = line_valid_q[line] && (line_tile_q[line] == visit_i.tile);
  assign count = line_count_q[line];
  assign base = line_base_q[line];
  assign merge_last = (count != base) && (line_block_q[line] == visit_i.block);
  assign line_full = (count == 3'd7);
  assign bit_mask = 32'd1 << visit_i.index;
  assign visit_failed = (visit_i.kind == VisitTile) && visit_i.fail;

  assign free_available = (free_count_q != '0);
  assign merge_here = ((state_q == S_IDLE) || (state_q == S_DECIDE) || (state_q == S_FLUSH_MERGES)) &&
      !abort_i && merge_valid;
  assign queue_room = (queue_count_q <= ($clog2(QueueDepth) + 1)'(QueueDepth - 2));
  assign queue_room_merge = (queue_count_q <= ($clog2(QueueDepth) + 1)'(QueueDepth - 3));

  // header fields of a returned read
  assign header_head = fetched_data[31:0];
  assign header_tail = fetched_data[63:32];
  assign header_epoch = fetched_data[79:64];
  assign header_spilled = fetched_data[83];
  assign header_count = fetched_data[82:80];
  assign header_list = !fetched_error && (header_epoch == epoch_i);
  assign header_spill = !fetched_error && (header_epoch >= first_epoch_i) && header_spilled;
  assign merge_line = merge_tile[LineWidth-1:0];
  assign merge_in_line = line_valid_q[merge_line] && (line_tile_q[merge_line] == merge_tile);

  // the line being displaced and the tail entry of the new tile
  assign entry_now = fresh_q ? tail_read_data : entry_q;

  always_comb begin
    evict_valid = line_valid_q[line];
    evict_tile = line_tile_q[line];
    evict_entry.tag = evict_tile[TileIndexWidth-1:TailWidth];
    evict_entry.head = line_head_q[line];
    evict_entry.tail = line_segment_q[line];
    evict_entry.count = line_count_q[line];
    evict_entry.spilled = line_spilled_q[line];
    evict_entry.pending = line_pending_q[line];
    if (evict_valid && (evict_tile[TailWidth-1:0] == tail_index)) begin
      effective_valid = 1'b1;
      effective = evict_entry;
    end else begin
      effective_valid = tail_valid_q[tail_index];
      effective = entry_now;
    end
    entry_hit = effective_valid && (effective.tag == tag);
    replace_pending = effective_valid && !entry_hit && effective.pending;
    read_needed = !entry_hit && (effective_valid || (epoch_i != first_epoch_i));
    decide_need_segment = !entry_hit || (effective.count == 3'd7);
    decide_stall = replace_pending || !queue_room || !free_available ||
        (read_needed && !read_queue_ready);
  end

  // a returned header of a tile in a line is merged alongside the work on another line
  assign merge_blocks_visit = merge_valid &&
      (!merge_in_line || (merge_line == line) || !queue_room_merge);
  assign merge_apply = merge_here && merge_in_line && queue_room_merge &&
      !(visit_ready_o && (visit_i.kind == VisitTile) && (merge_line == line));

  assign visit_ready_o = (state_q == S_ABORT) ||
      ((state_q == S_IDLE) && !abort_i && !merge_blocks_visit && visit_valid_i && !visit_failed &&
       ((visit_i.kind != VisitTile) ||
        (line_hit && (merge_last || !line_full || (have_segment_q && queue_room && free_available))))) ||
      ((state_q == S_DECIDE) && !abort_i && !decide_stall && (!decide_need_segment || have_segment_q));

  // tail cache read and write ports
  always_comb begin
    tail_read = 1'b0;
    tail_read_index = tail_index;
    tail_write = 1'b0;
    tail_write_index = evict_tile[TailWidth-1:0];
    tail_write_data = evict_entry;
    case (state_q)
      S_IDLE, S_FLUSH_MERGES: begin
        if (merge_here && !merge_in_line) begin
          tail_read = 1'b1;
          tail_read_index = merge_tile[TailWidth-1:0];
        end else if (state_q == S_IDLE && !abort_i && visit_valid_i && visit_i.kind == VisitTile &&
                     !line_hit && !merge_blocks_visit) begin
          tail_read = 1'b1;
        end
      end
      S_DECIDE: begin
        tail_write = visit_ready_o && evict_valid;
      end
      S_MERGE_WRITE: begin
        tail_write = queue_room;
        tail_write_index = merge_tile[TailWidth-1:0];
        tail_write_data = entry_q;
        tail_write_data.pending = 1'b0;
        tail_write_data.spilled = header_spill;
        if (header_list) begin
          tail_write_data.head = header_head;
        end
      end
      S_FLUSH_LINES: begin
        tail_write = line_valid_q[line_scan_q] && queue_room;
        tail_write_index = line_tile_q[line_scan_q][TailWidth-1:0];
        tail_write_data.tag = line_tile_q[line_scan_q][TileIndexWidth-1:TailWidth];
        tail_write_data.head = line_head_q[line_scan_q];
        tail_write_data.tail = line_segment_q[line_scan_q];
        tail_write_data.count = line_count_q[line_scan_q];
        tail_write_data.spilled = line_spilled_q[line_scan_q];
        tail_write_data.pending = 1'b0;
      end
      S_FLUSH_READ: begin
        tail_read = tail_valid_q[scan_q];
        tail_read_index = scan_q;
      end
      default: ;
    endcase
  end

  fsn_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(TailEntries)
  ) u_tail (
      .clk_i,
      .rst_ni,
      .we_i(tail_write),
      .waddr_i(tail_write_index),
      .wdata_i(tail_write_data),
      .wmask_i(1'b1),
      .re_i(tail_read),
      .raddr_i(tail_read_index),
      .rdata_o(tail_read_data)
  );

  // items of a commit
  always_comb begin
    push_count  = '0;
    push_item   = '0;
    header_push = 1'b0;
    header_tile = '0;
    for (int k = 0; k < 3; k++) begin
      push_item[k].pointer = '0;
    end
    case (state_q)
      S_IDLE, S_FLUSH_MERGES: begin
        if (state_q == S_IDLE && visit_ready_o && visit_i.kind == VisitTile && line_hit && !merge_last &&
            line_full) begin
          push_count = 2'd1;
          push_item[0].kind = ItemSegment;
          push_item[0].pointer = line_segment_q[line];
          push_item[0].buffer = line_buffer_q[line];
          push_item[0].base = base;
          push_item[0].count = count;
          push_item[0].link_valid = 1'b1;
          push_item[0].link = segment_q;
        end
      end
      S_DECIDE: begin
        if (visit_ready_o) begin
          if (evict_valid) begin
            push_item[push_count].kind = ItemSegment;
            push_item[push_count].pointer = evict_entry.tail;
            push_item[push_count].buffer = line_buffer_q[line];
            push_item[push_count].base = line_base_q[line];
            push_item[push_count].count = evict_entry.count;
            push_count = push_count + 2'd1;
          end
          if (effective_valid && !entry_hit) begin
            push_item[push_count].kind = ItemHeader;
            push_item[push_count].pointer = 32'({effective.tag, tail_index});
            header_tile = {effective.tag, tail_index};
            push_item[push_count].head = effective.head;
            push_item[push_count].link = effective.tail;
            push_item[push_count].count = effective.count;
            push_item[push_count].spilled = effective.spilled;
            push_count = push_count + 2'd1;
            header_push = 1'b1;
          end else if (entry_hit && effective.count == 3'd7) begin
            push_item[push_count].kind = ItemLink;
            push_item[push_count].pointer = effective.tail;
            push_item[push_count].link = segment_q;
            push_item[push_count].count = 3'd7;
            push_count = push_count + 2'd1;
          end
        end
      end
      S_MERGE_WRITE: begin
        if (queue_room && header_list) begin
          push_count = 2'd1;
          push_item[0].kind = ItemLink;
          push_item[0].pointer = header_tail;
          push_item[0].link = entry_q.head;
          push_item[0].count = header_count;
        end
      end
      S_FLUSH_LINES: begin
        if (line_valid_q[line_scan_q] && queue_room) begin
          push_count = 2'd1;
          push_item[0].kind = ItemSegment;
          push_item[0].pointer = line_segment_q[line_scan_q];
          push_item[0].buffer = line_buffer_q[line_scan_q];
          push_item[0].base = line_base_q[line_scan_q];
          push_item[0].count = line_count_q[line_scan_q];
        end
      end
      S_FLUSH_HEADER: begin
        if (queue_room) begin
          push_count = 2'd1;
          push_item[0].kind = ItemHeader;
          push_item[0].pointer = 32'({entry_q.tag, scan_q});
          header_tile = {entry_q.tag, scan_q};
          push_item[0].head = entry_q.head;
          push_item[0].link = entry_q.tail;
          push_item[0].count = entry_q.count;
          push_item[0].spilled = entry_q.spilled;
          header_push = 1'b1;
        end
      end
      default: ;
    endcase
    if (merge_apply && header_list) begin
      push_item[push_count].kind = ItemLink;
      push_item[push_count].pointer = header_tail;
      push_item[push_count].link = line_head_q[merge_line];
      push_item[push_count].count = header_count;
      push_count = push_count + 2'd1;
    end
  end

  // entry written into the line buffer
  always_comb begin
    entry_write_o  = 1'b0;
    entry_buffer_o = line_buffer_q[line];
    entry_lane_o   = '0;
    entry_data_o   = {line_mask_q[line] | bit_mask, visit_i.block};
    if (visit_ready_o && visit_i.kind == VisitTile && state_q != S_ABORT) begin
      entry_write_o = 1'b1;
      if (state_q == S_IDLE) begin
        if (merge_last) begin
          entry_lane_o = 7'd1 << (count - 3'd1);
        end else if (!line_full) begin
          entry_lane_o = 7'd1 << count;
          entry_data_o = {bit_mask, visit_i.block};
        end else begin
          entry_buffer_o = free_q[free_head_q];
          entry_lane_o   = 7'd1;
          entry_data_o   = {bit_mask, visit_i.block};
        end
      end else begin
        entry_buffer_o = free_q[free_head_q];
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
  assign need_fail_idle = (state_q == S_IDLE) && !abort_i && visit_valid_i && !merge_valid &&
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
  assign consume = !abort_i && visit_ready_o && visit_i.kind == VisitTile &&
      (((state_q == S_IDLE) && line_hit && !merge_last && line_full) ||
       ((state_q == S_DECIDE) && decide_need_segment));

  fsn_bin_spares u_spares (
      .clk_i,
      .rst_ni,
      .abort_i,
      .clear_i((state_q == S_ABORT) || start_i),
      .refill_i(!overflow_mode_q && ((state_q == S_IDLE) || (state_q == S_DECIDE) ||
                                     (state_q == S_MERGE_LOOK) || (state_q == S_MERGE_WRITE))),
      .flush_i(state_q == S_FLUSH_PBM),
      .consume_i(consume),
      .request_valid_o,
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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_INIT;
      return_q <= S_IDLE;
      overflow_mode_q <= 1'b0;
      done_q <= 1'b0;
      overflow_q <= 1'b0;
      line_valid_q <= '0;
      line_tile_q <= '0;
      line_head_q <= '0;
      line_segment_q <= '0;
      line_base_q <= '0;
      line_count_q <= '0;
      line_block_q <= '0;
      line_mask_q <= '0;
      line_spilled_q <= '0;
      line_pending_q <= '0;
      line_buffer_q <= '0;
      tail_valid_q <= '0;
      entry_q <= '0;
      scan_q <= '0;
      line_scan_q <= '0;
      fresh_q <= 1'b0;
      init_q <= '0;
    end else begin
      fresh_q <= 1'b0;

      case (state_q)
        S_INIT: begin
          init_q <= init_q + 1'b1;
          if (init_q == (BufferWidth + 1)'(Buffers - 1)) begin
            state_q <= S_IDLE;
          end
        end

        S_IDLE: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (merge_valid && !merge_in_line) begin
            state_q  <= S_MERGE_LOOK;
            return_q <= S_IDLE;
          end else if (visit_valid_i && !merge_blocks_visit) begin
            case (visit_i.kind)
              VisitTile: begin
                if (visit_failed) begin
                  overflow_mode_q <= 1'b1;
                  state_q <= S_FLUSH_MERGES;
                end else if (line_hit) begin
                  if (merge_last) begin
                    line_mask_q[line] <= line_mask_q[line] | bit_mask;
                  end else if (!line_full) begin
                    line_count_q[line] <= count + 3'd1;
                    line_block_q[line] <= visit_i.block;
                    line_mask_q[line]  <= bit_mask;
                  end else if (!have_segment_q) begin
                    if (segment_failed_q) begin
                      overflow_mode_q <= 1'b1;
                      state_q <= S_FLUSH_MERGES;
                    end
                  end else if (queue_room && free_available) begin
                    line_segment_q[line] <= segment_q;
                    line_base_q[line] <= '0;
                    line_count_q[line] <= 3'd1;
                    line_block_q[line] <= visit_i.block;
                    line_mask_q[line] <= bit_mask;
                    line_buffer_q[line] <= free_q[free_head_q];
                  end
                end else begin
                  state_q <= S_DECIDE;
                  fresh_q <= 1'b1;
                end
              end
              VisitPassEnd: begin
                overflow_mode_q <= 1'b0;
                state_q <= S_FLUSH_MERGES;
              end
              VisitSkip: ;
              default: begin
                overflow_mode_q <= 1'b1;
                state_q <= S_FLUSH_MERGES;
              end
            endcase
          end
        end

        S_DECIDE: begin
          entry_q <= entry_now;
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (decide_stall) begin
            state_q <= S_IDLE;
          end else if (decide_need_segment && !have_segment_q) begin
            if (segment_failed_q) begin
              overflow_mode_q <= 1'b1;
              state_q <= S_FLUSH_MERGES;
            end
          end else begin
            state_q <= S_IDLE;
            tail_valid_q[tail_index] <= 1'b1;
            line_valid_q[line] <= 1'b1;
            line_tile_q[line] <= visit_i.tile;
            line_block_q[line] <= visit_i.block;
            line_mask_q[line] <= bit_mask;
            line_buffer_q[line] <= free_q[free_head_q];
            if (entry_hit) begin
              line_head_q[line] <= effective.head;
              line_spilled_q[line] <= effective.spilled;
              line_pending_q[line] <= effective.pending;
              if (effective.count == 3'd7) begin
                line_segment_q[line] <= segment_q;
                line_base_q[line] <= '0;
                line_count_q[line] <= 3'd1;
              end else begin
                line_segment_q[line] <= effective.tail;
                line_base_q[line] <= effective.count;
                line_count_q[line] <= effective.count + 3'd1;
              end
            end else begin
              line_head_q[line] <= segment_q;
              line_segment_q[line] <= segment_q;
              line_base_q[line] <= '0;
              line_count_q[line] <= 3'd1;
              line_spilled_q[line] <= 1'b0;
              line_pending_q[line] <= read_needed;
            end
          end
        end

        S_MERGE_LOOK: begin
          entry_q <= tail_read_data;
          state_q <= S_MERGE_WRITE;
        end

        S_MERGE_WRITE: begin
          if (queue_room) begin
            state_q <= return_q == S_FLUSH_MERGES ? S_FLUSH_MERGES : S_IDLE;
          end
        end

        S_FLUSH_MERGES: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (merge_valid && !merge_in_line) begin
            state_q  <= S_MERGE_LOOK;
            return_q <= S_FLUSH_MERGES;
          end else if (!read_queue_valid && !reads_pending) begin
            state_q <= S_FLUSH_LINES;
            line_scan_q <= '0;
          end
        end

        S_FLUSH_LINES: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (!line_valid_q[line_scan_q] || queue_room) begin
            line_valid_q[line_scan_q] <= 1'b0;
            if (line_valid_q[line_scan_q]) begin
              tail_valid_q[line_tile_q[line_scan_q][TailWidth-1:0]] <= 1'b1;
            end
            line_scan_q <= line_scan_q + 1'b1;
            if (line_scan_q == LineWidth'(Lines - 1)) begin
              state_q <= S_FLUSH_READ;
              scan_q  <= '0;
            end
          end
        end

        S_FLUSH_READ: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (tail_valid_q[scan_q]) begin
            state_q <= S_FLUSH_CAPTURE;
          end else begin
            scan_q <= scan_q + 1'b1;
            if (scan_q == TailWidth'(TailEntries - 1)) begin
              state_q <= S_FLUSH_PBM;
            end
          end
        end

        S_FLUSH_CAPTURE: begin
          entry_q <= tail_read_data;
          state_q <= S_FLUSH_HEADER;
        end

        S_FLUSH_HEADER: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (queue_room) begin
            tail_valid_q[scan_q] <= 1'b0;
            scan_q <= scan_q + 1'b1;
            state_q <= (scan_q == TailWidth'(TailEntries - 1)) ? S_FLUSH_PBM : S_FLUSH_READ;
          end
        end

        S_FLUSH_PBM: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (response_valid_i && response_kind_i == PBM_FLUSH) begin
            state_q <= S_FLUSH_WAIT;
          end
        end

        S_FLUSH_WAIT: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (queue_count_q == '0 && !writer_busy_i) begin
            state_q <= S_DONE;
            done_q <= !overflow_mode_q;
            overflow_q <= overflow_mode_q;
          end
        end

        S_DONE: begin
          if (abort_i) begin
            state_q <= S_ABORT;
          end else if (start_i || (visit_valid_i && !overflow_q)) begin
            done_q <= 1'b0;
            overflow_q <= 1'b0;
            overflow_mode_q <= 1'b0;
            state_q <= S_IDLE;
          end
        end

        default: begin
          done_q <= 1'b0;
          overflow_q <= 1'b0;
          overflow_mode_q <= 1'b0;
          line_valid_q <= '0;
          tail_valid_q <= '0;
          if (!abort_i && drained) begin
            init_q  <= '0;
            state_q <= S_INIT;
          end
        end
      endcase

      if (merge_apply) begin
        line_pending_q[merge_line] <= 1'b0;
        line_spilled_q[merge_line] <= header_spill;
        if (header_list) begin
          line_head_q[merge_line] <= header_head;
        end
      end

      if (start_i && state_q != S_ABORT) begin
        tail_valid_q <= '0;
      end
    end
  end

  // item queue
  assign item_valid_o = (queue_count_q != '0) && (state_q != S_ABORT);
  assign item_o = queue_q[queue_head_q];
  assign queue_pop = item_valid_o && item_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_count_q <= '0;
    end else if (state_q == S_ABORT) begin
      queue_head_q  <= '0;
      queue_count_q <= '0;
    end else begin
      queue_head_q <= queue_head_q + $clog2(QueueDepth)'(queue_pop);
      queue_count_q <= queue_count_q + ($clog2(
          QueueDepth
      ) + 1)'(push_count) - ($clog2(
          QueueDepth
      ) + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    logic [$clog2(QueueDepth)-1:0] tail;
    tail = queue_head_q + $clog2(QueueDepth)'(queue_count_q);
    for (int k = 0; k < 3; k++) begin
      if (2'(k) < push_count) begin
        queue_q[tail+$clog2(QueueDepth)'(k)] <= push_item[k];
      end
    end
  end

  // spare buffers, refilled after reset and abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    logic take;
    if (!rst_ni) begin
      free_head_q  <= '0;
      free_count_q <= '0;
    end else if (state_q == S_INIT) begin
      free_head_q  <= '0;
      free_count_q <= init_q + 1'b1;
    end else if (state_q == S_ABORT) begin
      free_count_q <= '0;
    end else begin
      take = entry_write_o && ((state_q == S_IDLE) ? (!merge_last && line_full) : 1'b1);
      free_head_q <= free_head_q + BufferWidth'(take);
      free_count_q <= free_count_q + (BufferWidth + 1)'(buffer_free_valid_i) - (BufferWidth + 1)'(take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == S_INIT) begin
      free_q[init_q[BufferWidth-1:0]] <= init_q[BufferWidth-1:0];
    end else if (buffer_free_valid_i) begin
      free_q[free_head_q+free_count_q[BufferWidth-1:0]] <= buffer_free_i;
    end
  end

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
  assign drained = !request_owed && !reads_pending && !read_queue_valid &&
      !writer_busy_i && (queue_count_q == '0);
  assign idle_o = ((state_q == S_IDLE) || (state_q == S_DONE) || (state_q == S_ABORT)) && drained &&
      !visit_valid_i && !read_queue_valid;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count_q <= ($clog2(
      QueueDepth
  ) + 1)'(QueueDepth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count_q <= (BufferWidth + 1)'(Buffers));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == S_MERGE_WRITE |-> entry_q.tag == merge_tile[TileIndexWidth-1:TailWidth]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == S_IDLE && line_hit |-> line_count_q[line] >= line_base_q[line]);

endmodule
