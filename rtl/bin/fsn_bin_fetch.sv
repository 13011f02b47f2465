module fsn_bin_fetch #(
    parameter int unsigned TileIndexWidth = 18,
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned PENDING_DEPTH = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic resync_i,

    input logic push_i,
    input logic [TileIndexWidth-1:0] push_tile_i,
    output logic push_ready_o,
    output logic queued_o,
    input logic header_push_i,
    input logic header_accepted_i,
    input logic header_hold_i,

    output logic read_valid_o,
    output logic [TileIndexWidth-1:0] read_tile_o,
    input logic read_ready_i,

    output logic pending_valid_o,
    output logic [TileIndexWidth-1:0] pending_tile_o,
    input logic pending_pop_i
);

  localparam int unsigned StampWidth = 8;
  localparam int unsigned PendingCountWidth = $clog2(PENDING_DEPTH + 1);

  logic [StampWidth-1:0] header_pushed_q;
  logic [StampWidth-1:0] header_accepted_q;
  logic [StampWidth-1:0] read_stamp;
  logic [StampWidth-1:0] read_behind;
  logic [PendingCountWidth-1:0] pending_count;
  logic read_allowed;
  logic read_offered_q;

  // each read carries the count of header writes pushed before it
  fsn_fifo #(
      .data_t(logic [TileIndexWidth+StampWidth-1:0]),
      .DEPTH (QUEUE_DEPTH)
  ) u_queue (
      .clk_i,
      .rst_ni,
      .in_valid_i(push_i),
      .in_ready_o(push_ready_o),
      .in_data_i({header_pushed_q + StampWidth'(header_push_i), push_tile_i}),
      .out_valid_o(queued_o),
      .out_ready_i((read_valid_o && read_ready_i) || (abort_i && !read_valid_o)),
      .out_data_o({read_stamp, read_tile_o}),
      .count_o(),
      .full_o(),
      .empty_o()
  );

  // a read of a header still in the merge stage waits until that write is issued
  // a read once offered stays offered, also through an abort
  assign read_behind = header_accepted_q - read_stamp;
  assign read_allowed = ($signed(read_behind) >= 0) && !header_hold_i &&
      (pending_count < PendingCountWidth'(PENDING_DEPTH));
  assign read_valid_o = queued_o && (read_offered_q || (!abort_i && read_allowed));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_offered_q <= 1'b0;
    end else begin
      read_offered_q <= read_valid_o && !read_ready_i;
    end
  end

  // issued reads wait here for their data, in order
  fsn_fifo #(
      .data_t(logic [TileIndexWidth-1:0]),
      .DEPTH (PENDING_DEPTH)
  ) u_pending (
      .clk_i,
      .rst_ni,
      .in_valid_i(read_valid_o && read_ready_i),
      .in_ready_o(),
      .in_data_i(read_tile_o),
      .out_valid_o(pending_valid_o),
      .out_ready_i(pending_pop_i),
      .out_data_o(pending_tile_o),
      .count_o(pending_count),
      .full_o(),
      .empty_o()
  );

  // header writes dropped by an abort never reach the merge stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_pushed_q   <= '0;
      header_accepted_q <= '0;
    end else begin
      if (resync_i) begin
        header_pushed_q <= header_accepted_q;
      end else begin
        header_pushed_q <= header_pushed_q + StampWidth'(header_push_i);
      end
      header_accepted_q <= header_accepted_q + StampWidth'(header_accepted_i);
    end
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_valid_o && !read_ready_i |=> read_valid_o && $stable(
      read_tile_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_valid_o && read_ready_i |-> pending_count < PendingCountWidth'(PENDING_DEPTH));
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> push_ready_o);

endmodule
