module fsn_tsched_walk
  import fsn_pkg::*;
#(
    parameter int unsigned AHEAD = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic stop_i,
    input logic [TILE_POS_W:0] tiles_x_i,
    input logic [TILE_POS_W:0] tiles_y_i,
    input addr_t header_base_i,

    output logic         req_valid_o,
    output fsn_mem_req_t req_o,
    input  logic         req_ready_i,

    input logic         rsp_valid_i,
    input logic [127:0] rsp_data_i,
    input logic         rsp_error_i,

    output logic                  tile_valid_o,
    output logic [TILE_POS_W-1:0] tile_x_o,
    output logic [TILE_POS_W-1:0] tile_y_o,
    output logic                  tile_last_o,
    output logic [         127:0] tile_header_o,
    output logic                  tile_error_o,
    input  logic                  tile_ready_i,

    output logic busy_o
);

  localparam int unsigned CodeWidth = 2 * TILE_POS_W;
  localparam int unsigned CountWidth = $clog2(AHEAD + 1);

  typedef struct packed {
    logic [TILE_POS_W-1:0] x;
    logic [TILE_POS_W-1:0] y;
    logic last;
  } tile_t;

  typedef struct packed {
    logic [127:0] header;
    logic error;
  } header_t;

  logic active_q;
  logic [CodeWidth:0] code_q;
  logic [CodeWidth:0] code_end;
  logic [3:0] bits_x;
  logic [3:0] bits_y;
  logic [TILE_POS_W-1:0] decode_x;
  logic [TILE_POS_W-1:0] decode_y;
  logic in_grid;
  logic [2*TILE_POS_W+1:0] remaining_q;
  logic [CountWidth-1:0] credits_q;
  logic req_valid_q;
  fsn_mem_req_t req_q;
  tile_t req_tile_q;
  logic load;
  logic issue;
  logic tile_fifo_valid;
  tile_t tile_head;
  logic header_fifo_valid;
  header_t header_head;
  logic take;

  // rectangular morton order: interleave the bits both sides have, then the rest of the longer side
  function automatic logic [3:0] ceil_log2(logic [TILE_POS_W:0] value);
    logic [3:0] result = '0;
    for (int b = 0; b <= TILE_POS_W; b++) begin
      if ((TILE_POS_W + 1)'(1) << b < value) result = 4'(b + 1);
    end
    return result;
  endfunction

  assign bits_x   = ceil_log2(tiles_x_i);
  assign bits_y   = ceil_log2(tiles_y_i);
  assign code_end = (CodeWidth + 1)'(1) << (bits_x + bits_y);

  // the longer side's own bits sit above the shared ones, shifted down to bit k
  always_comb begin
    automatic int unsigned shared = (bits_x < bits_y) ? int'(bits_x) : int'(bits_y);
    automatic logic [CodeWidth:0] rest = code_q >> shared;
    decode_x = '0;
    decode_y = '0;
    for (int k = 0; k < TILE_POS_W; k++) begin
      if (k < shared) begin
        decode_x[k] = code_q[2*k];
        decode_y[k] = code_q[2*k+1];
      end else if (bits_x > bits_y) begin
        if (k < int'(bits_x)) decode_x[k] = rest[k];
      end else begin
        if (k < int'(bits_y)) decode_y[k] = rest[k];
      end
    end
  end

  assign in_grid = ((TILE_POS_W + 1)'(decode_x) < tiles_x_i) && ((TILE_POS_W + 1)'(decode_y) < tiles_y_i);

  // Header reads, a few tiles ahead of the list reader. The request is
  // registered, because the decode, multiply and add leave no time for the
  // read port's arbitration behind them.
  assign load = active_q && in_grid && (credits_q != CountWidth'(req_valid_q)) &&
      (!req_valid_q || req_ready_i);
  assign issue = req_valid_q && req_ready_i;
  assign req_valid_o = req_valid_q;
  assign req_o = req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      req_tile_q <= '0;
    end else begin
      if (issue) req_valid_q <= 1'b0;
      if (load) begin
        req_valid_q <= 1'b1;
        req_q <= '{
            addr:
            header_base_i
            + (
            (addr_t'(decode_y) * addr_t'(tiles_x_i) + addr_t'(decode_x)) << 4
            ),
            len: '0
        };
        req_tile_q <= '{x: decode_x, y: decode_y, last: (remaining_q == 1)};
      end
      // a read on offer is kept through a stop until it is taken
      if (start_i || stop_i) req_valid_q <= req_valid_q && !req_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      code_q <= '0;
      remaining_q <= '0;
      credits_q <= CountWidth'(AHEAD);
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        code_q <= '0;
        remaining_q <= (2 * TILE_POS_W + 2)'(tiles_x_i) * (2 * TILE_POS_W + 2)'(tiles_y_i);
      end else if (stop_i) begin
        active_q <= 1'b0;
      end else if (active_q && (!in_grid || load)) begin
        code_q <= code_q + 1'b1;
        if (load) remaining_q <= remaining_q - 1'b1;
        if (load && remaining_q == 1) active_q <= 1'b0;
        if (code_q + 1'b1 == code_end) active_q <= 1'b0;
      end
      credits_q <= credits_q - CountWidth'(issue) + CountWidth'(take);
    end
  end

  // tiles and their headers meet in two queues
  fsn_fifo #(
      .data_t(tile_t),
      .DEPTH (AHEAD)
  ) u_tile_fifo (
      .clk_i,
      .rst_ni,
      .in_valid_i (issue),
      .in_ready_o (),
      .in_data_i  (req_tile_q),
      .out_valid_o(tile_fifo_valid),
      .out_ready_i(take),
      .out_data_o (tile_head),
      .count_o    (),
      .full_o     (),
      .empty_o    ()
  );

  fsn_fifo #(
      .data_t(header_t),
      .DEPTH (AHEAD)
  ) u_header_fifo (
      .clk_i,
      .rst_ni,
      .in_valid_i (rsp_valid_i),
      .in_ready_o (),
      .in_data_i  ('{header: rsp_data_i, error: rsp_error_i}),
      .out_valid_o(header_fifo_valid),
      .out_ready_i(take),
      .out_data_o (header_head),
      .count_o    (),
      .full_o     (),
      .empty_o    ()
  );

  assign tile_valid_o = tile_fifo_valid && header_fifo_valid;
  assign take = tile_valid_o && tile_ready_i;
  assign tile_x_o = tile_head.x;
  assign tile_y_o = tile_head.y;
  assign tile_last_o = tile_head.last;
  assign tile_header_o = header_head.header;
  assign tile_error_o = header_head.error;
  assign busy_o = active_q || req_valid_q || tile_fifo_valid || (credits_q != CountWidth'(AHEAD));

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_fifo_valid |-> tile_fifo_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_q <= CountWidth'(AHEAD));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_q && !req_ready_i |=> req_valid_q && $stable(
      req_q
  ));

endmodule
