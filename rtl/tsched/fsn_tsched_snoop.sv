module fsn_tsched_snoop
  import fsn_pkg::*;
#(
    parameter int unsigned READS = 16,
    parameter int unsigned BLOCK_BEATS = 32,
    parameter int unsigned VERTEX_MAX = 96,
    parameter int unsigned VERTEX_WIDTH = 7,
    localparam int unsigned ReadCountWidth = $clog2(READS + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic drop_i,
    input logic [31:0] pool_limit_i,
    input logic issue_i,
    input addr_t issue_addr_i,
    input logic [31:0] issue_mask_i,
    output logic [ReadCountWidth-1:0] count_o,
    input logic block_valid_i,
    input fsn_mem_rdata_t rsp_i,
    output logic span_valid_o,
    output logic [VERTEX_WIDTH-1:0] span_low_o,
    output logic [VERTEX_WIDTH-1:0] span_high_o,
    input logic span_ready_i,
    output logic vertex_valid_o,
    output addr_t vertex_addr_o,
    output logic [BURST_LEN_W-1:0] vertex_len_o,
    output logic halted_o,
    output logic busy_o
);

  localparam int unsigned VertexMax = VERTEX_MAX;
  localparam int unsigned VertexWidth = VERTEX_WIDTH;
  localparam int unsigned SpanIndices = 12;

  typedef struct packed {
    addr_t addr;
    logic [31:0] mask;
  } block_t;

  typedef struct packed {
    logic [VertexWidth-1:0] low;
    logic [VertexWidth-1:0] high;
  } range_t;

  block_t issued;
  logic span_head_valid;
  block_t span_head;
  logic span_pop;
  logic [3:0] snoop_beat_q;
  logic [48:0] snoop_header_q;
  logic [VertexWidth-1:0] vmin_q;
  logic [VertexWidth-1:0] vmax_q;
  logic [VertexWidth-1:0] beat_vmin;
  logic [VertexWidth-1:0] beat_vmax;
  logic span_stage_q;
  addr_t span_addr_q;
  logic [31:0] span_mask_q;
  logic span_bad_q;
  logic [5:0] stride;
  // only the beats of the span are read, so the low byte bits go unused
  // verilator lint_off UNUSEDSIGNAL
  logic [11:0] first_byte;
  logic [11:0] last_byte;
  // verilator lint_on UNUSEDSIGNAL
  logic halted_q;

  // blocks in the order of their reads
  assign issued = '{addr: issue_addr_i, mask: issue_mask_i};

  fsn_fifo #(
      .data_t(block_t),
      .DEPTH (READS)
  ) u_spans (
      .clk_i,
      .rst_ni,
      .in_valid_i (issue_i),
      .in_ready_o (),
      .in_data_i  (issued),
      .out_valid_o(span_head_valid),
      .out_ready_i(span_pop),
      .out_data_o (span_head),
      .count_o    (count_o),
      .full_o     (),
      .empty_o    ()
  );

  // block beats pass to the reader, and the span of the masked triangles is taken on the way
  logic [SpanIndices-1:0][VertexWidth-1:0] span_index;
  logic [SpanIndices-1:0] span_valid;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      for (int v = 0; v < 3; v++) begin
        span_index[3*k+v] = rsp_i.data[32*k+8*v+:VertexWidth];
        span_valid[3*k+v] = block_valid_i && snoop_beat_q != '0 &&
            span_head.mask[{3'(snoop_beat_q-1'b1), 2'(k)}];
      end
    end
  end

  fsn_tsched_span #(
      .COUNT(SpanIndices),
      .WIDTH(VertexWidth)
  ) u_span (
      .clk_i,
      .rst_ni,
      .value_i(span_index),
      .valid_i(span_valid),
      .low_i  (vmin_q),
      .high_i (vmax_q),
      .low_o  (beat_vmin),
      .high_o (beat_vmax)
  );

  assign span_pop = block_valid_i && rsp_i.last;

  // The reader takes each block's span from here with the block's last beat,
  // so the compare is made once. Every block has at least two beats.
  range_t range_head;
  logic   range_room;

  fsn_fifo #(
      .data_t(range_t),
      .DEPTH (BLOCK_BEATS / 2)
  ) u_ranges (
      .clk_i,
      .rst_ni,
      .in_valid_i (span_pop),
      .in_ready_o (range_room),
      .in_data_i  ('{low: beat_vmin, high: beat_vmax}),
      .out_valid_o(span_valid_o),
      .out_ready_i(span_ready_i),
      .out_data_o (range_head),
      .count_o    (),
      .full_o     (),
      .empty_o    ()
  );

  assign span_low_o = range_head.low;
  assign span_high_o = range_head.high;
  assign stride = snoop_header_q[48] ? 6'(PB_VERTEX_BARY_BYTES) : 6'(PB_VERTEX_BYTES);
  assign first_byte = 12'(PB_VERTEX_OFFSET) + 12'(stride) * 12'(vmin_q);
  assign last_byte = 12'(PB_VERTEX_OFFSET) + 12'(stride) * (12'(vmax_q) + 12'd1) - 12'd1;
  assign vertex_valid_o = span_stage_q && !span_bad_q && !halted_q && !drop_i;
  assign vertex_addr_o = span_addr_q + addr_t'({first_byte[11:4], 4'h0});
  assign vertex_len_o = BURST_LEN_W'(last_byte[11:4] - first_byte[11:4]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_beat_q <= '0;
      snoop_header_q <= '0;
      vmin_q <= 7'h7f;
      vmax_q <= '0;
      span_stage_q <= 1'b0;
      span_addr_q <= '0;
      span_mask_q <= '0;
      span_bad_q <= 1'b0;
      halted_q <= 1'b0;
    end else begin
      span_stage_q <= 1'b0;
      if (block_valid_i) begin
        snoop_beat_q <= rsp_i.last ? '0 : snoop_beat_q + 1'b1;
        if (snoop_beat_q == '0) snoop_header_q <= rsp_i.data[48:0];
        else begin
          vmin_q <= beat_vmin;
          vmax_q <= beat_vmax;
        end
        if (rsp_i.last) begin
          span_stage_q <= 1'b1;
          span_addr_q  <= span_head.addr;
          span_mask_q  <= span_head.mask;
          span_bad_q   <= rsp_i.error;
        end
      end
      if (span_stage_q) begin
        vmin_q <= 7'h7f;
        vmax_q <= '0;
      end

      // a bad block stops the fetch, and the reader reports it when it gets there
      if (span_stage_q && (span_bad_q || snoop_header_q[31:0] >= pool_limit_i ||
          snoop_header_q[39:32] > 8'd32 || 8'(fsn_highest_bit(
              span_mask_q
          )) >= snoop_header_q[39:32] || snoop_header_q[47:40] > 8'(VertexMax) ||
              8'(vmax_q) >= snoop_header_q[47:40])) begin
        halted_q <= 1'b1;
      end
      if (start_i) halted_q <= 1'b0;
    end
  end

  assign halted_o = halted_q;
  assign busy_o   = span_head_valid || span_stage_q;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_valid_i |-> span_head_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) span_pop |-> range_room);

endmodule
