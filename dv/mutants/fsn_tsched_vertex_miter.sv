module fsn_tsched_vertex_miter
  import fsn_pkg::*;
#(
    localparam int unsigned IndexWidth = 7
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            prepare_i,
    input logic                                            start_i,
    input logic                                            active_i,
    input logic                                            drain_i,
    input logic                                            wide_i,
    input logic           [IndexWidth-1:0]                 low_i,
    input logic           [IndexWidth-1:0]                 high_i,
    input logic                                            beat_valid_i,
    input fsn_mem_rdata_t                                  beat_i,
    input logic                                            write_bank_i,
    input logic                                            read_i,
    input logic                                            read_bank_i,
    input logic           [           2:0][IndexWidth-1:0] read_index_i
);

  logic gold_pop;
  logic gate_pop;
  logic gold_done;
  logic gate_done;

  fsn_tsched_vertex u_gold (
      .clk_i,
      .rst_ni,
      .prepare_i,
      .start_i,
      .active_i,
      .drain_i,
      .wide_i,
      .low_i,
      .high_i,
      .beat_valid_i,
      .beat_i,
      .beat_pop_o(gold_pop),
      .done_o(gold_done),
      .write_bank_i,
      .read_i,
      .read_bank_i,
      .read_index_i,
      .read_record_o()
  );

  fsn_tsched_vertex_mutant u_gate (
      .clk_i,
      .rst_ni,
      .prepare_i,
      .start_i,
      .active_i,
      .drain_i,
      .wide_i,
      .low_i,
      .high_i,
      .beat_valid_i,
      .beat_i,
      .beat_pop_o(gate_pop),
      .done_o(gate_done),
      .write_bank_i,
      .read_i,
      .read_bank_i,
      .read_index_i,
      .read_record_o()
  );

  // outputs, and the vertex table's writes, which stand for its contents and read data
  always_comb begin
    assert (gold_pop == gate_pop);
    assert (gold_done == gate_done);
    assert (u_gold.write == u_gate.write);
    assert (!u_gold.write || (u_gold.next_q == u_gate.next_q));
    assert (!u_gold.write || (u_gold.write_record == u_gate.write_record));
  end

  // The stride changes only when a span starts after the last one has taken all its records,
  // as the list reader holds the block's barycentric flag for the whole span.
  logic wide_q;

  logic [5:0] stride_q;

  always_ff @(posedge clk_i) wide_q <= wide_i;

  assign stride_q = wide_q ? 6'(PB_VERTEX_BARY_BYTES) : 6'(PB_VERTEX_BYTES);

  always_comb begin
    if (!start_i || (u_gold.left_q != '0)) assume (wide_i == wide_q);
  end

  // The copies may differ only in parse bytes past the count, which a beat overwrites before they
  // count. Fewer than 42 bytes are counted while records are left, so a shift leaves fewer than
  // 24, and byte 38 is never counted when the mutant writes it.
  always_comb begin
    assert (u_gold.count_q == u_gate.count_q);
    assert (u_gold.left_q == u_gate.left_q);
    assert (u_gold.next_q == u_gate.next_q);
    assert (u_gold.skip_q == u_gate.skip_q);
    assert (u_gold.span_beat_q == u_gate.span_beat_q);
    assert (u_gold.span_beats_q == u_gate.span_beats_q);
    assert (u_gold.first_byte_q == u_gate.first_byte_q);
    assert (u_gold.last_beat_q == u_gate.last_beat_q);
    assert (u_gold.count_less_q == u_gate.count_less_q);
    assert (u_gold.full_q == u_gate.full_q);
    assert ((u_gold.left_q == '0) || (u_gold.full_q == (u_gold.count_q >= stride_q)));
    assert ((u_gold.left_q == '0) || !u_gold.full_q ||
            (u_gold.count_less_q == u_gold.count_q - stride_q));
    assert ((u_gold.left_q == '0) || (u_gold.count_q < 6'd42));
    for (int p = 0; p < 64; p++) begin
      assert ((6'(p) >= u_gold.count_q) || (u_gold.parse_q[p] == u_gate.parse_q[p]));
    end
  end

endmodule
