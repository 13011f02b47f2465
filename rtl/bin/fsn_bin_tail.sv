module fsn_bin_tail
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type entry_t = logic,
    parameter type line_t = logic,
    parameter int unsigned TileIndexWidth = 18,
    localparam int unsigned TailEntries = CFG.tail_entries,
    localparam int unsigned TailWidth = $clog2(TailEntries)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic [TileIndexWidth-1:0] visit_tile_i,
    // the block, mask and buffer of a line stay in the line table
    // verilator lint_off UNUSEDSIGNAL
    input line_t visit_line_i,
    input line_t scan_line_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [TailWidth-1:0] scan_index_i,
    output logic scan_valid_o,
    input logic [TailWidth-1:0] merge_index_i,

    input  logic   visit_read_i,
    input  logic   merge_read_i,
    input  logic   scan_read_i,
    input  logic   fresh_i,
    input  logic   capture_i,
    input  logic   load_i,
    input  logic   scan_header_i,
    output logic   effective_valid_o,
    output entry_t effective_o,
    output logic   hit_o,
    output entry_t entry_o,

    input logic evict_write_i,
    input logic merge_write_i,
    input logic merge_list_i,
    input logic merge_spill_i,
    input logic [31:0] merge_head_i,
    input logic line_write_i,

    input logic open_i,
    input logic close_i,
    input logic retire_i
);

  logic [TailEntries-1:0] tail_valid_q;
  entry_t entry_q;
  logic [TailWidth-1:0] visit_index;
  logic [TailWidth-1:0] evict_index;
  logic [TailWidth-1:0] line_index;
  entry_t evict_entry;
  entry_t merge_entry;
  entry_t line_entry;
  entry_t read_entry;
  entry_t entry_now;
  logic read;
  logic [TailWidth-1:0] read_index;
  logic scan_fresh_q;
  logic write;
  logic [TailWidth-1:0] write_index;
  entry_t write_entry;

  assign visit_index = visit_tile_i[TailWidth-1:0];
  assign evict_index = visit_line_i.tile[TailWidth-1:0];
  assign line_index = scan_line_i.tile[TailWidth-1:0];
  assign scan_valid_o = tail_valid_q[scan_index_i];
  // The scan writes a header straight from the entry read in the cycle before. The read
  // data lasts one cycle, so the entry is also captured for a header that has to wait.
  assign entry_o = (scan_header_i && scan_fresh_q) ? read_entry : entry_q;

  // entries written back
  always_comb begin
    evict_entry.tag = visit_line_i.tile[TileIndexWidth-1:TailWidth];
    evict_entry.head = visit_line_i.head;
    evict_entry.tail = visit_line_i.segment;
    evict_entry.count = visit_line_i.count;
    evict_entry.spilled = visit_line_i.spilled;
    evict_entry.pending = visit_line_i.pending;

    merge_entry = entry_q;
    merge_entry.pending = 1'b0;
    merge_entry.spilled = merge_spill_i;
    if (merge_list_i) begin
      merge_entry.head = merge_head_i;
    end

    line_entry.tag = scan_line_i.tile[TileIndexWidth-1:TailWidth];
    line_entry.head = scan_line_i.head;
    line_entry.tail = scan_line_i.segment;
    line_entry.count = scan_line_i.count;
    line_entry.spilled = scan_line_i.spilled;
    line_entry.pending = 1'b0;
  end

  // the entry a missing tile sees, which is the displaced line when both share an index
  assign entry_now = fresh_i ? read_entry : entry_q;

  always_comb begin
    if (visit_line_i.valid && (evict_index == visit_index)) begin
      effective_valid_o = 1'b1;
      effective_o = evict_entry;
    end else begin
      effective_valid_o = tail_valid_q[visit_index];
      effective_o = entry_now;
    end
    hit_o = effective_valid_o && (effective_o.tag == visit_tile_i[TileIndexWidth-1:TailWidth]);
  end

  // ports
  always_comb begin
    read = 1'b0;
    read_index = visit_index;
    if (merge_read_i) begin
      read = 1'b1;
      read_index = merge_index_i;
    end else if (scan_read_i) begin
      read = scan_valid_o;
      read_index = scan_index_i;
    end else if (visit_read_i) begin
      read = 1'b1;
    end
  end

  always_comb begin
    write = evict_write_i && visit_line_i.valid;
    write_index = evict_index;
    write_entry = evict_entry;
    if (merge_write_i) begin
      write = 1'b1;
      write_index = merge_index_i;
      write_entry = merge_entry;
    end else if (line_write_i) begin
      write = scan_line_i.valid;
      write_index = line_index;
      write_entry = line_entry;
    end
  end

  fsn_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(TailEntries)
  ) u_tail (
      .clk_i,
      .rst_ni,
      .we_i(write),
      .waddr_i(write_index),
      .wdata_i(write_entry),
      .wmask_i(1'b1),
      .re_i(read),
      .raddr_i(read_index),
      .rdata_o(read_entry)
  );

  // captured entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_fresh_q <= 1'b0;
    end else begin
      scan_fresh_q <= scan_read_i && scan_valid_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else if (capture_i) begin
      entry_q <= entry_now;
    end else if (load_i || scan_fresh_q) begin
      entry_q <= read_entry;
    end
  end

  // valid entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= '0;
    end else if (clear_i) begin
      tail_valid_q <= '0;
    end else begin
      if (open_i) begin
        tail_valid_q[visit_index] <= 1'b1;
      end
      if (close_i && scan_line_i.valid) begin
        tail_valid_q[line_index] <= 1'b1;
      end
      if (retire_i) begin
        tail_valid_q[scan_index_i] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {evict_write_i, merge_write_i, line_write_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {visit_read_i || merge_read_i, scan_read_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(capture_i && load_i));

endmodule
