module fsn_tsched_slots
  import fsn_pkg::*;
#(
    localparam int unsigned Slots = STATE_SETS,
    localparam int unsigned SlotWidth = $clog2(STATE_SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [         31:0] pointer_i,
    input logic [  EPOCH_W-1:0] epoch_i,
    input logic [         15:0] tiles_started_i,
    input logic [         15:0] tiles_done_i,
    input logic [SlotWidth-1:0] slot_i,

    output logic                 hit_o,
    output logic [SlotWidth-1:0] hit_slot_o,
    output logic                 victim_found_o,
    output logic [SlotWidth-1:0] victim_o,

    input logic use_i,
    input logic evict_i,
    input logic read_start_i,
    input logic beat_valid_i,
    input fsn_mem_rdata_t beat_i,
    input logic flush_i,

    output fsn_render_state_t [Slots-1:0] rstate_o
);

  logic [Slots-1:0] valid_q;
  logic [Slots-1:0][31:0] pointer_q;
  logic [Slots-1:0][EPOCH_W-1:0] epoch_q;
  logic [Slots-1:0][15:0] tile_q;
  logic [1:0] beat_q;
  logic [383:0] record_q;
  logic [$bits(fsn_render_state_t)-1:0] record_bits;
  logic fill;

  // a slot is reused once every tile that used it has left
  always_comb begin
    hit_o = 1'b0;
    hit_slot_o = '0;
    victim_found_o = 1'b0;
    victim_o = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (valid_q[s] && pointer_q[s] == pointer_i && epoch_q[s] == epoch_i) begin
        hit_o = 1'b1;
        hit_slot_o = SlotWidth'(s);
      end
      if (!valid_q[s] || (16'(tiles_done_i - tile_q[s]) < 16'h8000)) begin
        victim_found_o = 1'b1;
        victim_o = SlotWidth'(s);
      end
    end
  end

  assign fill = beat_valid_i && beat_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      pointer_q <= '0;
      epoch_q <= '0;
      tile_q <= '0;
      beat_q <= '0;
      record_q <= '0;
    end else begin
      if (use_i) tile_q[hit_slot_o] <= tiles_started_i;
      if (evict_i) valid_q[victim_o] <= 1'b0;
      if (read_start_i) beat_q <= '0;

      // record beats
      if (beat_valid_i) begin
        if (beat_q != 2'd3) record_q[128*beat_q+:128] <= beat_i.data;
        beat_q <= beat_q + 1'b1;
      end
      if (fill) begin
        valid_q[slot_i] <= !beat_i.error;
        pointer_q[slot_i] <= pointer_i;
        epoch_q[slot_i] <= epoch_i;
        tile_q[slot_i] <= tiles_started_i;
      end

      // every slot is dropped when the pipeline is empty or the pool is released
      if (flush_i) valid_q <= '0;
    end
  end

  assign record_bits = $bits(fsn_render_state_t)'({beat_i.data, record_q});

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    fsn_render_state_t state_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q <= '0;
      end else if (fill && slot_i == SlotWidth'(s)) begin
        state_q <= record_bits[$bits(fsn_render_state_t)-1:0];
      end
    end

    assign rstate_o[s] = state_q;
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) use_i |-> hit_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) evict_i |-> victim_found_o);

endmodule
