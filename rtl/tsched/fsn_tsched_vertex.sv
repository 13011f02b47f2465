module fsn_tsched_vertex
  import fsn_pkg::*;
#(
    parameter int unsigned RECORD_WIDTH = PB_VERTEX_W,
    parameter int unsigned DEPTH = 96,
    localparam int unsigned IndexWidth = $clog2(DEPTH),
    localparam int unsigned TableWidth = $clog2(2 * DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  prepare_i,
    input logic                  start_i,
    input logic                  active_i,
    input logic                  drain_i,
    input logic                  wide_i,
    input logic [IndexWidth-1:0] low_i,
    input logic [IndexWidth-1:0] high_i,

    input  logic           beat_valid_i,
    // vertex data is cut by its span, and a read error aborts the pass through the AXI unit
    // verilator lint_off UNUSEDSIGNAL
    input  fsn_mem_rdata_t beat_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic           beat_pop_o,
    output logic           done_o,

    input  logic                         write_bank_i,
    input  logic                         read_i,
    input  logic                         read_bank_i,
    input  logic [2:0][  IndexWidth-1:0] read_index_i,
    output logic [2:0][RECORD_WIDTH-1:0] read_record_o
);

  localparam int unsigned ParseBytes = 64;
  localparam int unsigned CountWidth = $clog2(ParseBytes);

  logic [5:0] stride;
  logic [11:0] first_byte_q;
  logic [7:0] last_beat_q;
  logic [4:0] skip_q;
  logic [7:0] span_beats_q;
  logic [7:0] span_beat_q;
  logic [IndexWidth-1:0] next_q;
  logic [IndexWidth-1:0] left_q;
  logic [ParseBytes-1:0][7:0] parse_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_less_q;
  logic full_q;
  logic write;
  logic [RECORD_WIDTH-1:0] write_record;

  assign stride = wide_i ? 6'(PB_VERTEX_BARY_BYTES) : 6'(PB_VERTEX_BYTES);

  // byte range of the span, a cycle ahead of its reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_byte_q <= '0;
      last_beat_q  <= '0;
    end else if (prepare_i) begin
      first_byte_q <= 12'(PB_VERTEX_OFFSET) + 12'(stride) * 12'(low_i);
      last_beat_q <= 8'((12'(PB_VERTEX_OFFSET) + 12'(stride) * (12'(high_i) + 12'd1) - 12'd1) >> 4);
    end
  end

  assign beat_pop_o = beat_valid_i && ((active_i && span_beat_q != span_beats_q) || drain_i);
  // the count less one record and whether a record is whole are kept registered, to keep the
  // stride off the path into the parse buffer
  assign write = active_i && full_q && (left_q != '0);
  assign done_o = (left_q == '0) && (span_beat_q == span_beats_q) && (span_beats_q != '0);

  // records arrive as a byte stream and are cut at the stride
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= '0;
      span_beats_q <= '0;
      span_beat_q <= '0;
      next_q <= '0;
      left_q <= '0;
      parse_q <= '0;
      count_q <= '0;
      count_less_q <= '0;
      full_q <= 1'b0;
    end else if (start_i) begin
      skip_q <= 5'(first_byte_q[3:0]);
      span_beats_q <= last_beat_q - first_byte_q[11:4] + 8'd1;
      span_beat_q <= '0;
      next_q <= low_i;
      left_q <= high_i - low_i + 1'b1;
      count_q <= '0;
      full_q <= 1'b0;
    end else if (active_i) begin
      automatic logic [ParseBytes-1:0][7:0] bytes = parse_q;
      automatic logic [CountWidth-1:0] count = count_q;
      if (write) begin
        for (int k = 0; k < ParseBytes - PB_VERTEX_BARY_BYTES; k++) begin
          bytes[k] = wide_i ? bytes[k+PB_VERTEX_BARY_BYTES] : bytes[k+PB_VERTEX_BYTES];
        end
        count = count_less_q;
        next_q <= next_q + 1'b1;
        left_q <= left_q - 1'b1;
      end
      if (beat_pop_o) begin
        span_beat_q <= span_beat_q + 1'b1;
        for (int k = 0; k < 16; k++) begin
          if (k >= int'(skip_q) || span_beat_q != '0) begin
            bytes[count] = beat_i.data[8*k+:8];
            count++;
          end
        end
      end
      parse_q <= bytes;
      count_q <= count;
      count_less_q <= count - CountWidth'(stride);
      full_q <= (32'(count) >= 32'(stride));
    end
  end

  assign write_record = wide_i ? RECORD_WIDTH'({parse_q[PB_VERTEX_BARY_BYTES-1:0]}) :
      RECORD_WIDTH'({parse_q[PB_VERTEX_BYTES-1:0]});

  // Two banks, one loading while the other is read, and a copy of the table for each
  // vertex of a triangle, so that a triangle is read in one cycle. The second bank starts at
  // word DEPTH.
  logic [TableWidth-1:0] write_address;
  logic [2:0][TableWidth-1:0] read_address;

  assign write_address = TableWidth'(next_q) + (write_bank_i ? TableWidth'(DEPTH) : '0);

  for (genvar v = 0; v < 3; v++) begin : g_copy
    assign read_address[v] = TableWidth'(read_index_i[v]) + (read_bank_i ? TableWidth'(DEPTH) : '0);

    fsn_ram_1r1w #(
        .WIDTH(RECORD_WIDTH),
        .DEPTH(2 * DEPTH)
    ) u_table (
        .clk_i,
        .rst_ni,
        .we_i(write),
        .waddr_i(write_address),
        .wdata_i(write_record),
        .wmask_i(1'b1),
        .re_i(read_i),
        .raddr_i(read_address[v]),
        .rdata_o(read_record_o[v])
    );
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_i && beat_pop_o |-> 32'(count_q) + 16 < ParseBytes);
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> 32'(next_q) < DEPTH);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_i |-> 32'(read_index_i[0]) < DEPTH && 32'(read_index_i[1]) < DEPTH &&
                   32'(read_index_i[2]) < DEPTH);

endmodule
