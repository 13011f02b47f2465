module fsn_bin_lines
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type line_t = logic,
    parameter type entry_t = logic,
    parameter int unsigned TileIndexWidth = 18,
    parameter int unsigned BufferWidth = 7,
    localparam int unsigned Lines = CFG.open_lists,
    localparam int unsigned LineWidth = $clog2(Lines)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic [TileIndexWidth-1:0] visit_tile_i,
    input logic [31:0] visit_block_i,
    input logic [31:0] visit_mask_i,
    output line_t visit_line_o,
    output logic hit_o,
    output logic merge_last_o,
    output logic full_o,

    input logic take_i,
    input logic [31:0] segment_i,
    input logic [BufferWidth-1:0] buffer_i,
    input logic open_i,
    input logic entry_hit_i,
    // the tag of the entry was matched before the line is opened
    // verilator lint_off UNUSEDSIGNAL
    input entry_t entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic read_needed_i,

    input logic [TileIndexWidth-1:0] merge_tile_i,
    output logic merge_in_line_o,
    output logic merge_same_o,
    output logic [31:0] merge_head_o,
    input logic merge_i,
    input logic merge_list_i,
    input logic merge_spill_i,
    input logic [31:0] merge_list_head_i,

    input logic [LineWidth-1:0] scan_i,
    output line_t scan_line_o,
    input logic close_i
);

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

  logic [LineWidth-1:0] line;
  logic [LineWidth-1:0] merge_line;
  line_t open_line;

  // lookups
  assign line = visit_tile_i[LineWidth-1:0];

  always_comb begin
    visit_line_o = '0;
    visit_line_o.valid = line_valid_q[line];
    visit_line_o.tile = line_tile_q[line];
    visit_line_o.head = line_head_q[line];
    visit_line_o.segment = line_segment_q[line];
    visit_line_o.base = line_base_q[line];
    visit_line_o.count = line_count_q[line];
    visit_line_o.last_block = line_block_q[line];
    visit_line_o.mask = line_mask_q[line];
    visit_line_o.spilled = line_spilled_q[line];
    visit_line_o.pending = line_pending_q[line];
    visit_line_o.buffer = line_buffer_q[line];
  end
  assign hit_o = line_valid_q[line] && (line_tile_q[line] == visit_tile_i);
  assign merge_last_o = (line_count_q[line] != line_base_q[line]) &&
      (line_block_q[line] == visit_block_i);
  assign full_o = (line_count_q[line] == 3'd7);

  assign merge_line = merge_tile_i[LineWidth-1:0];
  assign merge_in_line_o = line_valid_q[merge_line] && (line_tile_q[merge_line] == merge_tile_i);
  assign merge_same_o = (merge_line == line);
  assign merge_head_o = line_head_q[merge_line];

  always_comb begin
    scan_line_o = '0;
    scan_line_o.valid = line_valid_q[scan_i];
    scan_line_o.tile = line_tile_q[scan_i];
    scan_line_o.head = line_head_q[scan_i];
    scan_line_o.segment = line_segment_q[scan_i];
    scan_line_o.base = line_base_q[scan_i];
    scan_line_o.count = line_count_q[scan_i];
    scan_line_o.last_block = line_block_q[scan_i];
    scan_line_o.mask = line_mask_q[scan_i];
    scan_line_o.spilled = line_spilled_q[scan_i];
    scan_line_o.pending = line_pending_q[scan_i];
    scan_line_o.buffer = line_buffer_q[scan_i];
  end

  // a line opened on a tail entry carries on its list, and one opened without starts a list
  always_comb begin
    open_line = '0;
    open_line.valid = 1'b1;
    open_line.tile = visit_tile_i;
    open_line.last_block = visit_block_i;
    open_line.mask = visit_mask_i;
    open_line.buffer = buffer_i;
    if (entry_hit_i) begin
      open_line.head = entry_i.head;
      open_line.spilled = entry_i.spilled;
      open_line.pending = entry_i.pending;
      if (entry_i.count == 3'd7) begin
        open_line.segment = segment_i;
        open_line.count   = 3'd1;
      end else begin
        open_line.segment = entry_i.tail;
        open_line.base = entry_i.count;
        open_line.count = entry_i.count + 3'd1;
      end
    end else begin
      open_line.head = segment_i;
      open_line.segment = segment_i;
      open_line.count = 3'd1;
      open_line.pending = read_needed_i;
    end
  end

  // updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
    end else begin
      if (take_i) begin
        if (merge_last_o) begin
          line_mask_q[line] <= line_mask_q[line] | visit_mask_i;
        end else if (!full_o) begin
          line_count_q[line] <= line_count_q[line] + 3'd1;
          line_block_q[line] <= visit_block_i;
          line_mask_q[line]  <= visit_mask_i;
        end else begin
          line_segment_q[line] <= segment_i;
          line_base_q[line] <= '0;
          line_count_q[line] <= 3'd1;
          line_block_q[line] <= visit_block_i;
          line_mask_q[line] <= visit_mask_i;
          line_buffer_q[line] <= buffer_i;
        end
      end

      if (open_i) begin
        line_valid_q[line] <= open_line.valid;
        line_tile_q[line] <= open_line.tile;
        line_head_q[line] <= open_line.head;
        line_segment_q[line] <= open_line.segment;
        line_base_q[line] <= open_line.base;
        line_count_q[line] <= open_line.count;
        line_block_q[line] <= open_line.last_block;
        line_mask_q[line] <= open_line.mask;
        line_spilled_q[line] <= open_line.spilled;
        line_pending_q[line] <= open_line.pending;
        line_buffer_q[line] <= open_line.buffer;
      end

      if (close_i) begin
        line_valid_q[scan_i] <= 1'b0;
      end

      if (clear_i) begin
        line_valid_q <= '0;
      end

      // a merge never lands on the line of a visit taken in the same cycle
      if (merge_i) begin
        line_pending_q[merge_line] <= 1'b0;
        line_spilled_q[merge_line] <= merge_spill_i;
        if (merge_list_i) begin
          line_head_q[merge_line] <= merge_list_head_i;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_o |-> line_count_q[line] >= line_base_q[line]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {take_i, open_i, close_i, clear_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> hit_o);

endmodule
