module fsn_bin_gather
  import fsn_pkg::*;
#(
    parameter int unsigned IDLE_CLOSE = 64,
    localparam int unsigned BeatAddrWidth = ADDR_W - 4,
    localparam int unsigned WindowWidth = BeatAddrWidth - 4,
    localparam int unsigned Windows = 2,
    localparam int unsigned Slots = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic drain_i,

    input logic beat_valid_i,
    output logic beat_ready_o,
    input logic [BeatAddrWidth-1:0] beat_addr_i,
    input logic [AXI_DATA_W-1:0] beat_data_i,
    input logic [AXI_STRB_W-1:0] beat_strb_i,
    input logic beat_mark_i,
    input logic beat_close_i,
    input logic beat_run_i,

    output logic beat_valid_o,
    input logic beat_ready_i,
    output logic [BeatAddrWidth-1:0] beat_addr_o,
    output logic [AXI_DATA_W-1:0] beat_data_o,
    output logic [AXI_STRB_W-1:0] beat_strb_o,
    output logic beat_mark_o,
    output logic beat_close_o,

    output logic busy_o
);

  localparam int unsigned IdleWidth = $clog2(IDLE_CLOSE + 1);

  logic [Windows-1:0][WindowWidth-1:0] window_q;
  logic [Windows-1:0][Slots-1:0][AXI_STRB_W-1:0] strb_q;
  logic [Windows-1:0][Slots-1:0][AXI_DATA_W-1:0] data_q;
  logic [Windows-1:0] held;
  logic [Windows-1:0] ended_q;
  logic oldest_q;
  logic draining_q;
  logic drain_window_q;
  logic [3:0] drain_slot_q;
  logic [3:0] drain_last_q;
  logic run_q;
  logic [IdleWidth-1:0] idle_q;

  logic header;
  logic segment;
  logic [Windows-1:0] hit;
  logic any_hit;
  logic hit_window;
  logic free_window;
  logic any_free;
  logic take;
  logic take_window;
  logic close;
  logic close_window;
  logic [Windows-1:0][3:0] first_slot;
  logic [Windows-1:0][3:0] last_slot;
  logic drain_step;

  assign header  = beat_valid_i && beat_run_i;
  assign segment = beat_valid_i && !beat_run_i && (beat_strb_i != '0);

  for (genvar w = 0; w < Windows; w++) begin : g_window
    assign held[w] = (strb_q[w] != '0);
    assign hit[w]  = held[w] && (window_q[w] == beat_addr_i[BeatAddrWidth-1:4]);
  end
  assign any_hit = |hit;
  assign hit_window = hit[1];
  assign any_free = !(&held);
  assign free_window = held[0];

  // segment and link beats wait in a window of 16 beats, header runs pass while no window drains
  assign take = segment && !abort_i && !(draining_q && drain_window_q == hit_window && any_hit) &&
      (any_hit || (any_free && !(draining_q && drain_window_q == free_window)));
  assign take_window = any_hit ? hit_window : free_window;
  assign beat_ready_o = abort_i || (beat_run_i ? (!draining_q && beat_ready_i) :
      (take || (beat_strb_i == '0)));

  // a window goes once its last segment is written, since segments are handed out in address
  // order, and otherwise when a third one is needed, after a quiet spell, and on a drain
  always_comb begin
    close = 1'b0;
    close_window = oldest_q;
    if (!draining_q && !run_q && !header && !abort_i) begin
      if (segment && !any_hit && !any_free) begin
        close = 1'b1;
      end else if (|ended_q) begin
        close = 1'b1;
        close_window = ended_q[1];
      end else if (drain_i || (idle_q == IdleWidth'(IDLE_CLOSE))) begin
        close = |held;
        close_window = (held[oldest_q]) ? oldest_q : !oldest_q;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < Windows; w++) begin
      first_slot[w] = '0;
      last_slot[w]  = '0;
      for (int slot = Slots - 1; slot >= 0; slot--) begin
        if (strb_q[w][slot] != '0) begin
          first_slot[w] = 4'(slot);
        end
      end
      for (int slot = 0; slot < Slots; slot++) begin
        if (strb_q[w][slot] != '0) begin
          last_slot[w] = 4'(slot);
        end
      end
    end
  end

  always_comb begin
    beat_valid_o = 1'b0;
    beat_addr_o  = beat_addr_i;
    beat_data_o  = beat_data_i;
    beat_strb_o  = beat_strb_i;
    beat_mark_o  = beat_mark_i;
    beat_close_o = beat_close_i;
    if (draining_q && !abort_i) begin
      beat_valid_o = 1'b1;
      beat_addr_o  = {window_q[drain_window_q], drain_slot_q};
      beat_data_o  = data_q[drain_window_q][drain_slot_q];
      beat_strb_o  = strb_q[drain_window_q][drain_slot_q];
      beat_mark_o  = 1'b0;
      beat_close_o = (drain_slot_q == drain_last_q);
    end else if (header && !abort_i) begin
      beat_valid_o = 1'b1;
    end
  end

  assign drain_step = draining_q && beat_ready_i && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
      strb_q <= '0;
      oldest_q <= 1'b0;
      ended_q <= '0;
      draining_q <= 1'b0;
      drain_window_q <= 1'b0;
      drain_slot_q <= '0;
      drain_last_q <= '0;
      run_q <= 1'b0;
      idle_q <= '0;
    end else if (abort_i) begin
      strb_q <= '0;
      ended_q <= '0;
      draining_q <= 1'b0;
      run_q <= 1'b0;
      idle_q <= '0;
    end else begin
      if (take || !(|held)) begin
        idle_q <= '0;
      end else if (idle_q != IdleWidth'(IDLE_CLOSE)) begin
        idle_q <= idle_q + 1'b1;
      end

      // a run of the header merge stage is not cut by a window
      if (header && beat_ready_o) begin
        run_q <= !beat_close_i;
      end

      if (take) begin
        strb_q[take_window][beat_addr_i[3:0]] <= strb_q[take_window][beat_addr_i[3:0]] |
            beat_strb_i;
        if (!any_hit) begin
          window_q[take_window] <= beat_addr_i[BeatAddrWidth-1:4];
          oldest_q <= !take_window;
        end
      end
      if (close) begin
        ended_q[close_window] <= 1'b0;
        draining_q <= 1'b1;
        drain_window_q <= close_window;
        drain_slot_q <= first_slot[close_window];
        drain_last_q <= last_slot[close_window];
      end
      if (drain_step) begin
        strb_q[drain_window_q][drain_slot_q] <= '0;
        drain_slot_q <= drain_slot_q + 1'b1;
        if (drain_slot_q == drain_last_q) begin
          draining_q <= 1'b0;
        end
      end
      if (take && beat_addr_i[3:2] == 2'd3) begin
        ended_q[take_window] <= 1'b1;
      end
    end
  end

  // a later write of a byte replaces the earlier one
  always_ff @(posedge clk_i) begin
    if (take) begin
      for (int b = 0; b < AXI_STRB_W; b++) begin
        if (beat_strb_i[b]) begin
          data_q[take_window][beat_addr_i[3:0]][b*8+:8] <= beat_data_i[b*8+:8];
        end
      end
    end
  end

  assign busy_o = (|held) || draining_q;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) draining_q |-> drain_slot_q <= drain_last_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(hit[0] && hit[1]));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   draining_q && !abort_i |-> held[drain_window_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_o && !beat_ready_i && draining_q && !abort_i |=> $stable(
      beat_addr_o
  ) || abort_i);

endmodule
