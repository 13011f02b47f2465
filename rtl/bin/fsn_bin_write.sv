module fsn_bin_write
  import fsn_pkg::*;
#(
    parameter type item_t = logic,
    parameter int unsigned BufferWidth = 7,
    localparam int unsigned BeatAddrWidth = ADDR_W - 4,
    localparam int unsigned LineWidth = 7 * 64
) (
    input logic clk_i,
    input logic rst_ni,
    input addr_t pool_base_i,
    input addr_t header_base_i,
    input logic [EPOCH_W-1:0] epoch_i,

    input  logic  item_valid_i,
    input  item_t item_i,
    output logic  item_ready_o,

    output logic line_read_o,
    output logic [BufferWidth-1:0] line_buffer_o,
    input logic [LineWidth-1:0] line_data_i,
    output logic buffer_free_valid_o,
    output logic [BufferWidth-1:0] buffer_free_o,

    output logic beat_valid_o,
    input logic beat_ready_i,
    output logic [BeatAddrWidth-1:0] beat_addr_o,
    output logic [AXI_DATA_W-1:0] beat_data_o,
    output logic [AXI_STRB_W-1:0] beat_strb_o,
    output logic beat_mark_o,
    output logic beat_close_o,

    output logic busy_o
);

  localparam logic [1:0] ItemSegment = 2'd0;
  localparam logic [1:0] ItemLink = 2'd1;

  logic read_valid_q;
  logic read_fresh_q;
  item_t read_item_q;
  logic [LineWidth-1:0] read_data_q;
  logic [LineWidth-1:0] read_data;

  logic emit_valid_q;
  item_t emit_item_q;
  logic [LineWidth-1:0] emit_data_q;
  logic [1:0] beat_q;
  logic [7:0][63:0] emit_entries;
  logic [1:0] first_beat;
  logic [1:0] last_beat;
  logic emit_done;
  logic emit_free;
  logic read_move;

  assign read_data = read_fresh_q ? line_data_i : read_data_q;

  // the line buffer is read when the item is taken
  assign emit_done = emit_valid_q && beat_ready_i && (beat_q == last_beat);
  assign emit_free = !emit_valid_q || emit_done;
  assign read_move = read_valid_q && emit_free;
  assign item_ready_o = !read_valid_q || read_move;
  assign line_read_o = item_valid_i && item_ready_o && (item_i.kind == ItemSegment);
  assign line_buffer_o = item_i.buffer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_fresh_q <= 1'b0;
      emit_valid_q <= 1'b0;
      beat_q <= '0;
    end else begin
      read_fresh_q <= item_valid_i && item_ready_o;
      if (item_ready_o) begin
        read_valid_q <= item_valid_i;
      end
      if (read_move) begin
        emit_valid_q <= 1'b1;
      end else if (emit_done) begin
        emit_valid_q <= 1'b0;
      end
      if (read_move) begin
        beat_q <= next_first(read_item_q.kind, read_item_q.base);
      end else if (emit_valid_q && beat_ready_i) begin
        beat_q <= beat_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_valid_i && item_ready_o) begin
      read_item_q <= item_i;
    end
    if (read_fresh_q) begin
      read_data_q <= line_data_i;
    end
    if (read_move) begin
      emit_item_q <= read_item_q;
      emit_data_q <= read_data;
    end
  end

  function automatic logic [1:0] next_first(logic [1:0] kind, logic [2:0] base);
    return (kind == ItemSegment) ? 2'(base >> 1) : 2'd0;
  endfunction

  // beats of the current item
  assign emit_entries = {64'd0, emit_data_q};
  assign first_beat = next_first(emit_item_q.kind, emit_item_q.base);
  assign last_beat = (emit_item_q.kind != ItemSegment) ? first_beat :
      (emit_item_q.link_valid ? 2'd3 : 2'((emit_item_q.count - 3'd1) >> 1));

  always_comb begin
    logic [2:0] entry;
    entry = '0;
    beat_valid_o = emit_valid_q;
    beat_data_o = '0;
    beat_strb_o = '0;
    beat_mark_o = 1'b0;
    beat_close_o = 1'b0;
    beat_addr_o = BeatAddrWidth'(pool_base_i >> 4) + BeatAddrWidth'(emit_item_q.pointer) +
        BeatAddrWidth'(beat_q);
    case (emit_item_q.kind)
      ItemSegment: begin
        for (int half = 0; half < 2; half++) begin
          entry = {beat_q, 1'b0} + 3'(half);
          if (entry != 3'd7 && entry >= emit_item_q.base && entry < emit_item_q.count) begin
            beat_data_o[half*64+:64] = emit_entries[entry];
            beat_strb_o[half*8+:8]   = '1;
          end
        end
        if (beat_q == 2'd3 && emit_item_q.link_valid) begin
          beat_data_o[95:64] = emit_item_q.link;
          beat_data_o[111:96] = epoch_i;
          beat_data_o[114:112] = emit_item_q.count;
          beat_strb_o[14:8] = '1;
        end
      end
      ItemLink: begin
        beat_addr_o = BeatAddrWidth'(pool_base_i >> 4) + BeatAddrWidth'(emit_item_q.pointer) +
            BeatAddrWidth'(3);
        beat_data_o[95:64] = emit_item_q.link;
        beat_data_o[111:96] = epoch_i;
        beat_data_o[114:112] = emit_item_q.count;
        beat_strb_o[14:8] = '1;
      end
      default: begin
        beat_addr_o = BeatAddrWidth'(header_base_i >> 4) + BeatAddrWidth'(emit_item_q.pointer);
        beat_data_o[31:0] = emit_item_q.head;
        beat_data_o[63:32] = emit_item_q.link;
        beat_data_o[79:64] = epoch_i;
        beat_data_o[82:80] = emit_item_q.count;
        beat_data_o[88] = emit_item_q.spilled;
        beat_strb_o = '1;
        beat_mark_o = 1'b1;
      end
    endcase
  end

  assign buffer_free_valid_o = emit_done && (emit_item_q.kind == ItemSegment);
  assign buffer_free_o = emit_item_q.buffer;
  assign busy_o = read_valid_q || emit_valid_q;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_addr_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   emit_valid_q && emit_item_q.kind == ItemSegment |-> emit_item_q.count > emit_item_q.base);

endmodule
