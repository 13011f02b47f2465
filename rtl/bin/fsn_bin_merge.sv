module fsn_bin_merge
  import fsn_pkg::*;
#(
    parameter int unsigned IDLE_CLOSE = 64,
    localparam int unsigned BeatAddrWidth = ADDR_W - 4,
    localparam int unsigned WindowWidth = BeatAddrWidth - 4,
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

    output logic beat_valid_o,
    input logic beat_ready_i,
    output logic [BeatAddrWidth-1:0] beat_addr_o,
    output logic [AXI_DATA_W-1:0] beat_data_o,
    output logic [AXI_STRB_W-1:0] beat_strb_o,
    output logic beat_mark_o,
    output logic beat_close_o,
    output logic beat_run_o,

    input logic check_valid_i,
    input logic [WindowWidth-1:0] check_window_i,
    output logic check_hit_o,
    output logic accepted_o,
    output logic drained_o,
    output logic busy_o
);

  localparam int unsigned IdleWidth = $clog2(IDLE_CLOSE + 1);

  logic [WindowWidth-1:0] window_q;
  logic [Slots-1:0] valid_q;
  logic [Slots-1:0][AXI_DATA_W-1:0] data_q;
  logic draining_q;
  logic [3:0] drain_beat_q;
  logic [3:0] drain_last_q;
  logic [IdleWidth-1:0] idle_q;

  logic empty;
  logic in_window;
  logic take;
  logic close;
  logic [3:0] first_slot;
  logic [3:0] last_slot;
  logic drain_step;

  assign empty = (valid_q == '0);
  assign in_window = (beat_addr_i[BeatAddrWidth-1:4] == window_q);
  // The window of the read queue's head is unknown while the queue is empty, and
  // would close a run from there on the gates, so it counts only while a read waits.
  assign check_hit_o = check_valid_i && !empty && (check_window_i == window_q);

  // header beats are parked, every other beat passes while no run drains
  // an abort drops header beats and lets the others through, so the writer empties
  assign take = beat_valid_i && beat_mark_i && !draining_q && !abort_i && (empty || in_window);
  assign beat_ready_o = abort_i ? (beat_mark_i || beat_ready_i) :
      (!draining_q && (beat_mark_i ? (empty || in_window) : beat_ready_i));
  assign accepted_o = take;

  // a run of the window's headers goes out whole, holes with no strobe
  assign close = !draining_q && !empty && !abort_i &&
      ((valid_q == '1) || check_hit_o || drain_i || (idle_q == IdleWidth'(IDLE_CLOSE)) ||
       (beat_valid_i && beat_mark_i && !in_window));

  always_comb begin
    first_slot = '0;
    last_slot  = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (valid_q[slot]) begin
        first_slot = 4'(slot);
      end
    end
    for (int slot = 0; slot < Slots; slot++) begin
      if (valid_q[slot]) begin
        last_slot = 4'(slot);
      end
    end
  end

  always_comb begin
    beat_valid_o = 1'b0;
    beat_addr_o  = beat_addr_i;
    beat_data_o  = beat_data_i;
    beat_strb_o  = beat_strb_i;
    beat_mark_o  = 1'b0;
    beat_close_o = beat_close_i;
    beat_run_o   = 1'b0;
    if (draining_q && !abort_i) begin
      beat_valid_o = 1'b1;
      beat_addr_o  = {window_q, drain_beat_q};
      beat_data_o  = data_q[drain_beat_q];
      beat_strb_o  = valid_q[drain_beat_q] ? '1 : '0;
      beat_mark_o  = valid_q[drain_beat_q];
      beat_close_o = (drain_beat_q == drain_last_q);
      beat_run_o   = 1'b1;
    end else if (beat_valid_i && !beat_mark_i) begin
      beat_valid_o = 1'b1;
    end
  end

  assign drain_step = draining_q && beat_ready_i && !abort_i;
  assign drained_o  = drain_step && valid_q[drain_beat_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
      valid_q <= '0;
      draining_q <= 1'b0;
      drain_beat_q <= '0;
      drain_last_q <= '0;
      idle_q <= '0;
    end else if (abort_i) begin
      valid_q <= '0;
      draining_q <= 1'b0;
      idle_q <= '0;
    end else begin
      if (take || empty) begin
        idle_q <= '0;
      end else if (idle_q != IdleWidth'(IDLE_CLOSE)) begin
        idle_q <= idle_q + 1'b1;
      end
      if (take) begin
        window_q <= beat_addr_i[BeatAddrWidth-1:4];
        valid_q[beat_addr_i[3:0]] <= 1'b1;
      end
      if (close) begin
        draining_q   <= 1'b1;
        drain_beat_q <= first_slot;
        drain_last_q <= last_slot;
      end
      if (drain_step) begin
        valid_q[drain_beat_q] <= 1'b0;
        drain_beat_q <= drain_beat_q + 1'b1;
        if (drain_beat_q == drain_last_q) begin
          draining_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      data_q[beat_addr_i[3:0]] <= beat_data_i;
    end
  end

  assign busy_o = !empty || draining_q;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> beat_strb_i == '1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      check_hit_o
  ) && !$isunknown(
      close
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) draining_q |-> drain_beat_q <= drain_last_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   draining_q && !abort_i |-> valid_q[drain_last_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_o && !beat_ready_i && draining_q && !abort_i |=> $stable(
      beat_addr_o
  ));

endmodule
