module fsn_pbm_place
  import fsn_pkg::*;
(
    input logic need_record_i,
    input logic block_has_i,
    input logic [CHUNK_W-1:0] block_chunk_i,
    input logic [8:0] position_i,
    input logic [CHUNK_W-1:0] next_chunk_i,
    input logic [5:0] stride_i,
    output logic [1:0] chunks_needed_o,
    output logic [CHUNK_W-1:0] record_chunk_o,
    output logic [7:0] record_at_o,
    output logic [CHUNK_W-1:0] block_chunk_o,
    output logic [8:0] block_at_o
);

  localparam int unsigned ChunkUnits = CHUNK_BYTES / 16;
  localparam int unsigned IndexBytes = PB_VERTEX_OFFSET;
  localparam int unsigned StateUnits = 4;

  // a state record, then the block with room for three new vertex records
  always_comb begin
    logic [12:0] block_bytes;
    logic [CHUNK_W-1:0] chunk;
    logic has;
    logic [8:0] at;
    logic fits;
    chunks_needed_o = '0;
    chunk = block_chunk_i;
    has = block_has_i;
    at = position_i;
    record_chunk_o = chunk;
    record_at_o = 8'(at);
    if (need_record_i) begin
      if (!has || (at + 9'(StateUnits) > 9'(ChunkUnits))) begin
        chunk = next_chunk_i;
        chunks_needed_o = chunks_needed_o + 2'd1;
        has = 1'b1;
        at = '0;
      end
      record_chunk_o = chunk;
      record_at_o = 8'(at);
      at = at + 9'(StateUnits);
    end
    block_bytes = 13'(IndexBytes) + 13'(stride_i) * 13'd3;
    fits = has && ((13'(at) << 4) + block_bytes <= 13'(CHUNK_BYTES));
    if (!fits) begin
      chunk = next_chunk_i + CHUNK_W'(chunks_needed_o);
      chunks_needed_o = chunks_needed_o + 2'd1;
      at = '0;
    end
    block_chunk_o = chunk;
    block_at_o = at;
  end

endmodule
