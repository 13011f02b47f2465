module fsn_bin_items
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type item_t = logic,
    parameter type entry_t = logic,
    parameter type line_t = logic,
    parameter int unsigned TileIndexWidth = 18,
    localparam int unsigned TailWidth = $clog2(CFG.tail_entries)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic renew_i,
    input logic commit_i,
    // the block and mask of a line do not go into items
    // verilator lint_off UNUSEDSIGNAL
    input line_t visit_line_i,
    input line_t scan_line_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [31:0] segment_i,
    input logic [TailWidth-1:0] tail_index_i,
    input logic effective_valid_i,
    input logic entry_hit_i,

    input logic merge_write_i,
    input logic merge_apply_i,
    input logic header_list_i,
    input logic [31:0] header_tail_i,
    input logic [2:0] header_count_i,
    input logic [31:0] merge_line_head_i,
    // the pending flag of an entry stays in the tail cache
    // verilator lint_off UNUSEDSIGNAL
    input entry_t effective_i,
    input entry_t entry_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic flush_line_i,
    input logic flush_header_i,
    input logic [TailWidth-1:0] scan_index_i,

    output logic header_push_o,
    output logic [TileIndexWidth-1:0] header_tile_o,

    output logic  room_o,
    output logic  merge_room_o,
    output logic  empty_o,
    output logic  item_valid_o,
    output item_t item_o,
    input  logic  item_ready_i
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueWidth = $clog2(QueueDepth);
  localparam logic [1:0] ItemSegment = 2'd0;
  localparam logic [1:0] ItemLink = 2'd1;
  localparam logic [1:0] ItemHeader = 2'd2;

  item_t [QueueDepth-1:0] queue_q;
  logic [QueueWidth-1:0] queue_head_q;
  logic [QueueWidth:0] queue_count_q;
  logic [1:0] push_count;
  item_t [2:0] push_item;
  logic queue_pop;

  assign room_o = (queue_count_q <= (QueueWidth + 1)'(QueueDepth - 2));
  assign merge_room_o = (queue_count_q <= (QueueWidth + 1)'(QueueDepth - 3));
  assign empty_o = (queue_count_q == '0);

  // items of a commit, up to three a cycle
  always_comb begin
    push_count = '0;
    push_item = '0;
    header_push_o = 1'b0;
    header_tile_o = '0;

    if (renew_i) begin
      push_count = 2'd1;
      push_item[0].kind = ItemSegment;
      push_item[0].pointer = visit_line_i.segment;
      push_item[0].buffer = visit_line_i.buffer;
      push_item[0].base = visit_line_i.base;
      push_item[0].count = visit_line_i.count;
      push_item[0].link_valid = 1'b1;
      push_item[0].link = segment_i;
    end

    if (commit_i) begin
      if (visit_line_i.valid) begin
        push_item[push_count].kind = ItemSegment;
        push_item[push_count].pointer = visit_line_i.segment;
        push_item[push_count].buffer = visit_line_i.buffer;
        push_item[push_count].base = visit_line_i.base;
        push_item[push_count].count = visit_line_i.count;
        push_count = push_count + 2'd1;
      end
      if (effective_valid_i && !entry_hit_i) begin
        push_item[push_count].kind = ItemHeader;
        push_item[push_count].pointer = 32'({effective_i.tag, tail_index_i});
        header_tile_o = {effective_i.tag, tail_index_i};
        push_item[push_count].head = effective_i.head;
        push_item[push_count].link = effective_i.tail;
        push_item[push_count].count = effective_i.count;
        push_item[push_count].spilled = effective_i.spilled;
        push_count = push_count + 2'd1;
        header_push_o = 1'b1;
      end else if (entry_hit_i && effective_i.count == 3'd7) begin
        push_item[push_count].kind = ItemLink;
        push_item[push_count].pointer = effective_i.tail;
        push_item[push_count].link = segment_i;
        push_item[push_count].count = 3'd7;
        push_count = push_count + 2'd1;
      end
    end

    if (merge_write_i && room_o && header_list_i) begin
      push_count = 2'd1;
      push_item[0].kind = ItemLink;
      push_item[0].pointer = header_tail_i;
      push_item[0].link = entry_i.head;
      push_item[0].count = header_count_i;
    end

    if (flush_line_i && scan_line_i.valid && room_o) begin
      push_count = 2'd1;
      push_item[0].kind = ItemSegment;
      push_item[0].pointer = scan_line_i.segment;
      push_item[0].buffer = scan_line_i.buffer;
      push_item[0].base = scan_line_i.base;
      push_item[0].count = scan_line_i.count;
    end

    if (flush_header_i && room_o) begin
      push_count = 2'd1;
      push_item[0].kind = ItemHeader;
      push_item[0].pointer = 32'({entry_i.tag, scan_index_i});
      header_tile_o = {entry_i.tag, scan_index_i};
      push_item[0].head = entry_i.head;
      push_item[0].link = entry_i.tail;
      push_item[0].count = entry_i.count;
      push_item[0].spilled = entry_i.spilled;
      header_push_o = 1'b1;
    end

    // a merge into an open line rides along with the work of the cycle
    if (merge_apply_i && header_list_i) begin
      push_item[push_count].kind = ItemLink;
      push_item[push_count].pointer = header_tail_i;
      push_item[push_count].link = merge_line_head_i;
      push_item[push_count].count = header_count_i;
      push_count = push_count + 2'd1;
    end
  end

  // queue
  assign item_valid_o = !empty_o && !clear_i;
  assign item_o = queue_q[queue_head_q];
  assign queue_pop = item_valid_o && item_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_count_q <= '0;
    end else if (clear_i) begin
      queue_head_q  <= '0;
      queue_count_q <= '0;
    end else begin
      queue_head_q <= queue_head_q + QueueWidth'(queue_pop);
      queue_count_q <= queue_count_q + (QueueWidth + 1)'(push_count) - (QueueWidth + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    logic [QueueWidth-1:0] tail;
    tail = queue_head_q + QueueWidth'(queue_count_q);
    for (int k = 0; k < 3; k++) begin
      if (2'(k) < push_count) begin
        queue_q[tail+QueueWidth'(k)] <= push_item[k];
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count_q <= (QueueWidth + 1)'(QueueDepth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {renew_i, commit_i, merge_write_i, flush_line_i, flush_header_i}
  ));

endmodule
