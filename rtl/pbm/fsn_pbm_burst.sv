module fsn_pbm_burst
  import fsn_pkg::*;
#(
    parameter int unsigned BEATS = 32,
    parameter int unsigned IDLE_CLOSE = 64,
    parameter type req_t = fsn_mem_req_t,
    parameter type wdata_t = fsn_mem_wdata_t,
    parameter type wrsp_t = fsn_mem_wrsp_t,
    localparam int unsigned BeatAddrWidth = ADDR_W - 4,
    localparam int unsigned MarkWidth = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic beat_valid_i,
    output logic beat_ready_o,
    input logic [BeatAddrWidth-1:0] beat_addr_i,
    input logic [AXI_DATA_W-1:0] beat_data_i,
    input logic [AXI_STRB_W-1:0] beat_strb_i,
    input logic beat_mark_i,
    input logic close_i,

    output logic   wr_req_valid_o,
    output req_t   wr_req_o,
    input  logic   wr_req_ready_i,
    output logic   wr_data_valid_o,
    output wdata_t wr_data_o,
    input  logic   wr_data_ready_i,
    input  logic   wr_rsp_valid_i,
    input  wrsp_t  wr_rsp_i,
    output logic   wr_rsp_ready_o,

    output logic issued_valid_o,
    output logic [MarkWidth-1:0] issued_marks_o,
    output logic error_o,
    output logic [7:0] outstanding_o,
    output logic busy_o
);

  localparam int unsigned ReqDepth = 4;
  localparam int unsigned OutstandingWidth = 8;
  localparam int unsigned IdleWidth = $clog2(IDLE_CLOSE + 1);

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } beat_t;

  typedef struct packed {
    logic [BeatAddrWidth-1:0] addr;
    logic [3:0] len;
    logic [MarkWidth-1:0] marks;
  } burst_t;

  logic open_q;
  logic [BeatAddrWidth-1:0] start_q;
  logic [4:0] count_q;
  logic [MarkWidth-1:0] marks_q;
  logic [IdleWidth-1:0] idle_q;

  logic beat_push;
  logic beat_fifo_ready;
  logic beat_fifo_valid;
  beat_t beat_fifo_data;
  logic [$clog2(BEATS+1)-1:0] beat_count;
  logic beat_pop;

  logic burst_push;
  burst_t burst_in;
  logic burst_fifo_ready;
  logic burst_fifo_valid;
  burst_t burst_fifo_data;

  logic owed_push;
  logic owed_ready;
  logic owed_valid;
  logic [3:0] owed_len;
  logic [3:0] sent_q;

  logic [OutstandingWidth-1:0] outstanding_q;
  logic extend;
  logic closing_q;
  logic beat_close;
  logic close_open;

  // burst tracking, a burst is queued the cycle after its last beat at the earliest
  assign extend = open_q && !closing_q && (beat_addr_i == start_q + BeatAddrWidth'(count_q)) &&
      (beat_addr_i[3:0] != 4'd0);
  assign beat_close = close_i || (beat_addr_i[3:0] == 4'hf);
  assign close_open = open_q && (closing_q || (beat_valid_i && !extend) ||
      (!beat_valid_i && (close_i || (idle_q == IdleWidth'(IDLE_CLOSE)))));
  assign beat_ready_o = beat_fifo_ready && (extend || !open_q || (close_open && burst_fifo_ready));
  assign beat_push = beat_valid_i && beat_ready_o;

  always_comb begin
    burst_push = close_open && burst_fifo_ready;
    burst_in = '0;
    burst_in.addr = start_q;
    burst_in.len = 4'(count_q - 5'd1);
    burst_in.marks = marks_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      closing_q <= 1'b0;
      start_q <= '0;
      count_q <= '0;
      marks_q <= '0;
      idle_q <= '0;
    end else begin
      if (beat_push || !open_q) begin
        idle_q <= '0;
      end else if (idle_q != IdleWidth'(IDLE_CLOSE)) begin
        idle_q <= idle_q + 1'b1;
      end
      if (beat_push && extend) begin
        count_q   <= count_q + 5'd1;
        marks_q   <= marks_q + MarkWidth'(beat_mark_i);
        closing_q <= beat_close;
      end else if (beat_push) begin
        open_q <= 1'b1;
        closing_q <= beat_close;
        start_q <= beat_addr_i;
        count_q <= 5'd1;
        marks_q <= MarkWidth'(beat_mark_i);
      end else if (burst_push) begin
        open_q <= 1'b0;
        closing_q <= 1'b0;
      end
    end
  end

  fsn_fifo #(
      .data_t(beat_t),
      .DEPTH (BEATS)
  ) u_beats (
      .clk_i,
      .rst_ni,
      .in_valid_i(beat_push),
      .in_ready_o(beat_fifo_ready),
      .in_data_i('{data: beat_data_i, strb: beat_strb_i}),
      .out_valid_o(beat_fifo_valid),
      .out_ready_i(beat_pop),
      .out_data_o(beat_fifo_data),
      .count_o(beat_count),
      .full_o(),
      .empty_o()
  );

  fsn_fifo #(
      .data_t(burst_t),
      .DEPTH (ReqDepth)
  ) u_bursts (
      .clk_i,
      .rst_ni,
      .in_valid_i(burst_push),
      .in_ready_o(burst_fifo_ready),
      .in_data_i(burst_in),
      .out_valid_o(burst_fifo_valid),
      .out_ready_i(wr_req_valid_o && wr_req_ready_i),
      .out_data_o(burst_fifo_data),
      .count_o(),
      .full_o(),
      .empty_o()
  );

  // requests
  assign wr_req_valid_o = burst_fifo_valid && owed_ready && (outstanding_q != '1);
  always_comb begin
    wr_req_o = '0;
    wr_req_o.addr = {burst_fifo_data.addr, 4'd0};
    wr_req_o.len = BURST_LEN_W'(burst_fifo_data.len);
  end
  assign owed_push = wr_req_valid_o && wr_req_ready_i;
  assign issued_valid_o = owed_push;
  assign issued_marks_o = burst_fifo_data.marks;

  fsn_fifo #(
      .data_t(logic [3:0]),
      .DEPTH (ReqDepth)
  ) u_owed (
      .clk_i,
      .rst_ni,
      .in_valid_i(owed_push),
      .in_ready_o(owed_ready),
      .in_data_i(burst_fifo_data.len),
      .out_valid_o(owed_valid),
      .out_ready_i(beat_pop && wr_data_o.last),
      .out_data_o(owed_len),
      .count_o(),
      .full_o(),
      .empty_o()
  );

  // data of accepted requests
  assign wr_data_valid_o = owed_valid && beat_fifo_valid;
  assign beat_pop = wr_data_valid_o && wr_data_ready_i;
  always_comb begin
    wr_data_o = '0;
    wr_data_o.data = beat_fifo_data.data;
    wr_data_o.strb = beat_fifo_data.strb;
    wr_data_o.last = (sent_q == owed_len);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (beat_pop) begin
      sent_q <= wr_data_o.last ? 4'd0 : sent_q + 4'd1;
    end
  end

  // responses
  assign wr_rsp_ready_o = 1'b1;
  assign error_o = wr_rsp_valid_i && wr_rsp_i.error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingWidth'(owed_push) - OutstandingWidth'(wr_rsp_valid_i);
    end
  end

  assign outstanding_o = outstanding_q;
  assign busy_o = open_q || burst_fifo_valid || owed_valid || (beat_count != '0) || (outstanding_q != '0);

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_data_valid_o && !wr_data_ready_i |=> wr_data_valid_o && $stable(
      wr_data_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_i |-> outstanding_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o |-> ({4'd0, wr_req_o.addr[7:4]} + wr_req_o.len) < 8'd16);
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> count_q != '0 && count_q <= 5'd16);

endmodule
