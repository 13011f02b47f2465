module fsn_bin_fetch
  import fsn_pkg::*;
#(
    parameter int unsigned TileIndexWidth = 18,
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned PENDING_DEPTH = 16,
    localparam int unsigned BeatAddrWidth = ADDR_W - 4,
    localparam int unsigned HeaderWidth = 84
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic resync_i,
    input logic forget_i,
    input logic [BeatAddrWidth-1:0] header_beat_i,
    input logic [TileIndexWidth-1:0] header_last_i,

    input logic push_i,
    input logic [TileIndexWidth-1:0] push_tile_i,
    output logic push_ready_o,
    output logic queued_o,
    input logic header_push_i,
    input logic [TileIndexWidth-1:0] header_tile_i,
    input logic header_accepted_i,
    input logic header_hold_i,

    output logic read_valid_o,
    output logic [BeatAddrWidth-1:0] read_beat_o,
    output logic [BURST_LEN_W-1:0] read_len_o,
    input logic read_ready_i,
    input logic read_data_valid_i,
    input fsn_mem_rdata_t read_data_i,
    output logic read_data_ready_o,

    output logic pending_any_o,
    output logic pending_valid_o,
    output logic [TileIndexWidth-1:0] pending_tile_o,
    output logic [HeaderWidth-1:0] pending_data_o,
    output logic pending_error_o,
    input logic pending_pop_i
);

  localparam int unsigned StampWidth = 8;
  localparam int unsigned PendingCountWidth = $clog2(PENDING_DEPTH + 1);
  localparam int unsigned WindowWidth = BeatAddrWidth - 4;
  localparam int unsigned Slots = 16;

  typedef struct packed {
    logic [TileIndexWidth-1:0] tile;
    logic memory;
    logic [3:0] slot;
    logic [3:0] first;
    logic [3:0] last;
  } pending_t;

  logic [StampWidth-1:0] header_pushed_q;
  logic [StampWidth-1:0] header_accepted_q;
  logic [StampWidth-1:0] read_stamp;
  logic [StampWidth-1:0] read_behind;
  logic [TileIndexWidth-1:0] read_tile;
  logic [PendingCountWidth-1:0] pending_count;
  logic read_allowed;
  logic read_offered_q;
  logic pending_ready;
  pending_t pending_in;
  pending_t pending_head;
  logic pending_push;
  logic pending_head_valid;

  // window of the request, clamped to the header array
  logic [BeatAddrWidth-1:0] tile_beat;
  logic [BeatAddrWidth-1:0] last_beat;
  logic [WindowWidth-1:0] window;
  logic [3:0] first_slot;
  logic [3:0] last_slot;

  // headers of the last window read
  logic issued_valid_q;
  logic [WindowWidth-1:0] issued_window_q;
  logic [Slots-1:0] usable_q;
  logic [Slots-1:0][HeaderWidth-1:0] slot_data_q;
  logic [Slots-1:0] slot_error_q;
  logic [4:0] received_q;
  logic [4:0] head_beats;
  logic [3:0] fill_slot;
  logic head_done;
  logic served;
  logic invalidate;
  logic [BeatAddrWidth-1:0] invalid_beat;

  // header writes pushed and not yet in the merge stage, which a read issued now misses
  localparam int unsigned PipeDepth = 16;
  localparam int unsigned PipeWidth = $clog2(PipeDepth);
  logic [PipeDepth-1:0][BeatAddrWidth-1:0] pipe_q;
  logic [PipeWidth-1:0] pipe_head_q;
  logic [PipeWidth:0] pipe_count_q;
  logic [Slots-1:0] in_pipe;
  logic [Slots-1:0] written;
  logic [Slots-1:0] written_q;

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
      .out_ready_i(served || (read_valid_o && read_ready_i) || (abort_i && !read_valid_o)),
      .out_data_o({read_stamp, read_tile}),
      .count_o(),
      .full_o(),
      .empty_o()
  );

  assign tile_beat = header_beat_i + BeatAddrWidth'(read_tile);
  assign last_beat = header_beat_i + BeatAddrWidth'(header_last_i);
  assign window = tile_beat[BeatAddrWidth-1:4];
  assign first_slot = (window == header_beat_i[BeatAddrWidth-1:4]) ? header_beat_i[3:0] : 4'd0;
  assign last_slot = (window == last_beat[BeatAddrWidth-1:4]) ? last_beat[3:0] : 4'hf;

  // A request whose header came with the last window read, and was not written since,
  // is answered from here in its turn. Any other reads its window.
  assign served = queued_o && !read_offered_q && !abort_i && issued_valid_q &&
      (issued_window_q == window) && usable_q[tile_beat[3:0]] && pending_ready &&
      (pending_count < PendingCountWidth'(PENDING_DEPTH));

  // a read waits for header writes of its window in the merge stage or on their way
  // a read once offered stays offered, also through an abort
  assign read_behind = header_accepted_q - read_stamp;
  assign read_allowed = ($signed(
      read_behind
  ) >= 0) && !header_hold_i && (pending_count < PendingCountWidth'(PENDING_DEPTH));
  assign read_valid_o = queued_o && !served && (read_offered_q || (!abort_i && read_allowed));
  assign read_beat_o = {window, first_slot};
  assign read_len_o = BURST_LEN_W'(last_slot - first_slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_offered_q <= 1'b0;
    end else begin
      read_offered_q <= read_valid_o && !read_ready_i;
    end
  end

  // requests in order, each answered by its own read or from the last window
  assign pending_push = served || (read_valid_o && read_ready_i);
  always_comb begin
    pending_in = '0;
    pending_in.tile = read_tile;
    pending_in.memory = !served;
    pending_in.slot = tile_beat[3:0];
    pending_in.first = first_slot;
    pending_in.last = last_slot;
  end

  fsn_fifo #(
      .data_t(pending_t),
      .DEPTH (PENDING_DEPTH)
  ) u_pending (
      .clk_i,
      .rst_ni,
      .in_valid_i(pending_push),
      .in_ready_o(pending_ready),
      .in_data_i(pending_in),
      .out_valid_o(pending_head_valid),
      .out_ready_i(pending_valid_o && pending_pop_i),
      .out_data_o(pending_head),
      .count_o(pending_count),
      .full_o(),
      .empty_o()
  );

  // beats of the head read fill the window, later reads wait until the head leaves
  assign head_beats = 5'(pending_head.last - pending_head.first) + 5'd1;
  assign head_done = pending_head.memory && (received_q == head_beats);
  assign read_data_ready_o = pending_head_valid && pending_head.memory && (received_q != head_beats);
  assign fill_slot = pending_head.first + received_q[3:0];
  assign pending_any_o = pending_head_valid;
  assign pending_valid_o = pending_head_valid && (!pending_head.memory || head_done);
  assign pending_tile_o = pending_head.tile;
  assign pending_data_o = slot_data_q[pending_head.slot];
  assign pending_error_o = slot_error_q[pending_head.slot];

  // a header write makes its copy here stale
  assign invalid_beat = header_beat_i + BeatAddrWidth'(header_tile_i);
  assign invalidate = header_push_i && (invalid_beat[BeatAddrWidth-1:4] == issued_window_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_valid_q <= 1'b0;
      issued_window_q <= '0;
      usable_q <= '0;
      received_q <= '0;
    end else begin
      // a write pushed with the read is not in its data
      if (read_valid_o && read_ready_i) begin
        issued_valid_q  <= 1'b1;
        issued_window_q <= window;
        for (int slot = 0; slot < Slots; slot++) begin
          usable_q[slot] <= (4'(slot) >= first_slot) && (4'(slot) <= last_slot) &&
              !written[slot] && !written_q[slot];
        end
      end else if (invalidate) begin
        usable_q[invalid_beat[3:0]] <= 1'b0;
      end
      if (pending_valid_o && pending_pop_i) begin
        received_q <= '0;
      end else if (read_data_valid_i && read_data_ready_o) begin
        received_q <= received_q + 5'd1;
      end
      if (abort_i || forget_i) begin
        issued_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_data_valid_i && read_data_ready_o) begin
      // spilled flag, tail count, epoch, tail and head
      slot_data_q[fill_slot]  <= {read_data_i.data[88], read_data_i.data[82:0]};
      slot_error_q[fill_slot] <= read_data_i.error;
    end
  end

  always_comb begin
    logic [PipeWidth-1:0] offset;
    in_pipe = '0;
    for (int k = 0; k < PipeDepth; k++) begin
      offset = PipeWidth'(k) - pipe_head_q;
      if (({1'b0, offset} < pipe_count_q) && (pipe_q[k][BeatAddrWidth-1:4] == window)) begin
        in_pipe[pipe_q[k][3:0]] = 1'b1;
      end
    end
  end

  // A write of the window pushed while the read is offered can reach the master on either
  // side of the read, so its slot is not taken from the window.
  always_comb begin
    written = in_pipe;
    if (header_push_i && (invalid_beat[BeatAddrWidth-1:4] == window)) begin
      written[invalid_beat[3:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (read_valid_o && !read_ready_i) begin
      written_q <= written_q | written;
    end else begin
      written_q <= '0;
    end
  end

  // the ring keeps its entries in place, so every slot is compared, and the count says
  // which hold writes still on their way
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_head_q  <= '0;
      pipe_count_q <= '0;
    end else if (resync_i) begin
      pipe_head_q  <= '0;
      pipe_count_q <= '0;
    end else begin
      pipe_head_q <= pipe_head_q + PipeWidth'(header_accepted_i);
      pipe_count_q <= pipe_count_q + (PipeWidth + 1)'(header_push_i) -
          (PipeWidth + 1)'(header_accepted_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_push_i) begin
      pipe_q[pipe_head_q+pipe_count_q[PipeWidth-1:0]] <= invalid_beat;
    end
  end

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
      read_beat_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> push_ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_push |-> pending_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_data_valid_i && read_data_ready_o |->
                   read_data_i.last == (received_q + 5'd1 == head_beats));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pending_valid_o |-> pending_head.slot >= pending_head.first &&
                   pending_head.slot <= pending_head.last);
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_slot <= last_slot || !queued_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pipe_count_q <= (PipeWidth + 1)'(PipeDepth));

endmodule
