module fsn_tsched_chain
  import fsn_pkg::*;
#(
    parameter int unsigned SLOTS = 4,
    localparam int unsigned SlotWidth = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned CountWidth = $clog2(SLOTS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic stop_i,
    input logic halt_i,
    input logic [EPOCH_W-1:0] epoch_i,
    input logic [ADDR_W-1:12] pool_base_i,
    input logic [31:0] pool_limit_i,
    input logic [31:0] chain_limit_i,

    input  logic                  tile_valid_i,
    input  logic [TILE_POS_W-1:0] tile_x_i,
    input  logic [TILE_POS_W-1:0] tile_y_i,
    input  logic                  tile_last_i,
    input  logic [         127:0] tile_header_i,
    input  logic                  tile_error_i,
    output logic                  tile_ready_o,

    output logic                  tile_valid_o,
    output logic [TILE_POS_W-1:0] tile_x_o,
    output logic [TILE_POS_W-1:0] tile_y_o,
    output logic                  tile_last_o,
    output logic [         127:0] tile_header_o,
    output logic                  tile_error_o,
    input  logic                  tile_ready_i,

    output logic         segment_valid_o,
    output logic [511:0] segment_data_o,
    output logic         segment_error_o,
    input  logic         segment_ready_i,

    output logic           req_valid_o,
    output fsn_mem_req_t   req_o,
    input  logic           offered_i,
    input  logic           req_ready_i,
    input  logic           rsp_valid_i,
    input  fsn_mem_rdata_t rsp_i,

    output logic busy_o
);

  localparam int unsigned RouteDepth = 2 * SLOTS;
  localparam int unsigned RouteCountWidth = $clog2(RouteDepth + 1);

  typedef struct packed {
    logic [TILE_POS_W-1:0] tile_x;
    logic [TILE_POS_W-1:0] tile_y;
    logic last;
    logic [127:0] header;
    logic error;
  } tile_t;

  typedef struct packed {
    logic generation;
    logic [SlotWidth-1:0] slot;
  } route_t;

  // Each slot holds one tile of the walk and up to two segments of its chain, so the
  // chains of the next tiles are read while the fetch works on the current one.
  tile_t [SLOTS-1:0] tile_q;
  logic [SLOTS-1:0][31:0] pointer_q;
  logic [SLOTS-1:0][31:0] chain_q;
  logic [SLOTS-1:0] more_q;
  logic [SLOTS-1:0] pointer_ok_q;
  logic [SLOTS-1:0] reading_q;
  logic [SLOTS-1:0][1:0][511:0] data_q;
  logic [SLOTS-1:0][1:0] full_q;
  logic [SLOTS-1:0][1:0] error_q;
  logic [SLOTS-1:0] write_side_q;
  logic [SLOTS-1:0] read_side_q;

  logic active_q;
  logic generation_q;
  logic [SlotWidth-1:0] write_slot_q;
  logic [SlotWidth-1:0] offer_slot_q;
  logic [SlotWidth-1:0] current_q;
  logic held_q;
  logic [CountWidth-1:0] waiting_q;

  logic admit;
  logic take;
  logic [CountWidth:0] in_use;

  assign in_use = (CountWidth + 1)'(waiting_q) + (CountWidth + 1)'(held_q);
  assign admit = active_q && !stop_i && !halt_i && tile_valid_i &&
      (in_use < (CountWidth + 1)'(SLOTS));
  assign take = tile_valid_o && tile_ready_i;

  // a stopped or halted render drains the walker as the fetch did
  assign tile_ready_o = (stop_i || halt_i) ? tile_valid_i : admit;

  // tiles in walk order
  assign tile_valid_o = active_q && !stop_i && !halt_i && (waiting_q != '0);
  assign tile_x_o = tile_q[offer_slot_q].tile_x;
  assign tile_y_o = tile_q[offer_slot_q].tile_y;
  assign tile_last_o = tile_q[offer_slot_q].last;
  assign tile_header_o = tile_q[offer_slot_q].header;
  assign tile_error_o = tile_q[offer_slot_q].error;

  // segments of the tile that the fetch took last
  assign segment_valid_o = held_q && full_q[current_q][read_side_q[current_q]];
  assign segment_data_o = data_q[current_q][read_side_q[current_q]];
  assign segment_error_o = error_q[current_q][read_side_q[current_q]];

  // read picks, oldest tile first, one request held until it is taken
  logic pick_found;
  logic [SlotWidth-1:0] pick_slot;
  logic [SlotWidth-1:0] oldest;
  logic request_q;
  logic [SlotWidth-1:0] request_slot_q;
  addr_t request_addr_q;
  logic route_ready;
  logic [RouteCountWidth-1:0] route_count;
  logic route_valid;
  route_t route_head;
  logic route_pop;

  assign oldest = held_q ? current_q : offer_slot_q;

  always_comb begin
    pick_found = 1'b0;
    pick_slot  = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      automatic logic [SlotWidth-1:0] candidate = oldest + SlotWidth'(k);
      automatic logic used = (k < int'(in_use));
      if (used && more_q[candidate] && pointer_ok_q[candidate] && !reading_q[candidate] &&
          !full_q[candidate][write_side_q[candidate]]) begin
        pick_found = 1'b1;
        pick_slot  = candidate;
      end
    end
  end

  assign req_valid_o = request_q;
  assign req_o = '{addr: request_addr_q, len: 8'd3};

  // reads return in order, so the slot of each read waits in a queue
  fsn_fifo #(
      .data_t(route_t),
      .DEPTH (RouteDepth)
  ) u_routes (
      .clk_i,
      .rst_ni,
      .in_valid_i (req_valid_o && req_ready_i),
      .in_ready_o (route_ready),
      .in_data_i  ('{generation: generation_q, slot: request_slot_q}),
      .out_valid_o(route_valid),
      .out_ready_i(route_pop),
      .out_data_o (route_head),
      .count_o    (route_count),
      .full_o     (),
      .empty_o    ()
  );

  assign route_pop = rsp_valid_i && rsp_i.last;

  // Responses of a render that was stopped can arrive after the next start, and
  // their generation bit keeps them out of its slots.
  logic route_live;
  logic [1:0] beat_q;
  logic beat_error_q;
  logic [31:0] link;

  assign route_live = route_valid && (route_head.generation == generation_q) && active_q;
  assign link = rsp_i.data[95:64];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_q <= '0;
      pointer_q <= '0;
      chain_q <= '0;
      more_q <= '0;
      pointer_ok_q <= '0;
      reading_q <= '0;
      full_q <= '0;
      error_q <= '0;
      write_side_q <= '0;
      read_side_q <= '0;
      active_q <= 1'b0;
      generation_q <= 1'b0;
      write_slot_q <= '0;
      offer_slot_q <= '0;
      current_q <= '0;
      held_q <= 1'b0;
      waiting_q <= '0;
      request_q <= 1'b0;
      request_slot_q <= '0;
      request_addr_q <= '0;
      beat_q <= '0;
      beat_error_q <= 1'b0;
    end else begin
      // admission
      if (admit) begin
        automatic logic [31:0] head = tile_header_i[31:0];
        tile_q[write_slot_q] <= '{
            tile_x: tile_x_i,
            tile_y: tile_y_i,
            last: tile_last_i,
            header: tile_header_i,
            error: tile_error_i
        };
        pointer_q[write_slot_q] <= head;
        chain_q[write_slot_q] <= '0;
        more_q[write_slot_q] <= !tile_error_i && (tile_header_i[79:64] == epoch_i);
        pointer_ok_q[write_slot_q] <= head < pool_limit_i && head[1:0] == 2'b00 &&
            chain_limit_i != '0;
        reading_q[write_slot_q] <= 1'b0;
        full_q[write_slot_q] <= '0;
        write_side_q[write_slot_q] <= 1'b0;
        read_side_q[write_slot_q] <= 1'b0;
        write_slot_q <= write_slot_q + 1'b1;
      end

      // the take frees the slot of the tile before
      if (take) begin
        current_q <= offer_slot_q;
        held_q <= 1'b1;
        offer_slot_q <= offer_slot_q + 1'b1;
      end
      waiting_q <= waiting_q + CountWidth'(admit) - CountWidth'(take);

      if (segment_valid_o && segment_ready_i) begin
        full_q[current_q][read_side_q[current_q]] <= 1'b0;
        read_side_q[current_q] <= !read_side_q[current_q];
      end

      // requests
      if (req_valid_o && req_ready_i) request_q <= 1'b0;
      if (!request_q && pick_found && !halt_i && !stop_i && active_q &&
          32'(route_count) + 1 < RouteDepth && route_ready) begin
        request_q <= 1'b1;
        request_slot_q <= pick_slot;
        request_addr_q <= {
          pool_base_i + (ADDR_W - 12)'(pointer_q[pick_slot][31:8]), pointer_q[pick_slot][7:0], 4'h0
        };
        reading_q[pick_slot] <= 1'b1;
        chain_q[pick_slot] <= chain_q[pick_slot] + 1'b1;
      end

      // responses
      if (rsp_valid_i) begin
        beat_q <= rsp_i.last ? '0 : beat_q + 1'b1;
        beat_error_q <= rsp_i.last ? 1'b0 : beat_error_q || rsp_i.error;
        if (route_live) begin
          automatic logic [SlotWidth-1:0] landing = route_head.slot;
          data_q[landing][write_side_q[landing]][128*beat_q+:128] <= rsp_i.data;
          if (rsp_i.last) begin
            automatic logic failed = beat_error_q || rsp_i.error;
            full_q[landing][write_side_q[landing]] <= 1'b1;
            error_q[landing][write_side_q[landing]] <= failed;
            write_side_q[landing] <= !write_side_q[landing];
            reading_q[landing] <= 1'b0;
            if (failed || pointer_q[landing] == tile_q[landing].header[63:32]) begin
              more_q[landing] <= 1'b0;
            end else begin
              pointer_q[landing] <= link;
              pointer_ok_q[landing] <= link < pool_limit_i && link[1:0] == 2'b00 &&
                  chain_q[landing] < chain_limit_i;
            end
          end
        end
      end

      // a start or a stop empties every slot
      if (start_i || stop_i) begin
        active_q <= start_i;
        waiting_q <= '0;
        held_q <= 1'b0;
        write_slot_q <= '0;
        offer_slot_q <= '0;
        current_q <= '0;
        more_q <= '0;
        reading_q <= '0;
        full_q <= '0;
        // a request that the fetch shows on the read port stays until it is taken
        request_q <= request_q && offered_i && !req_ready_i;
      end
      if (start_i) generation_q <= !generation_q;
    end
  end

  assign busy_o = request_q || route_count != '0 || waiting_q != '0;

  // slot indices wrap by their width
  if ((SLOTS & (SLOTS - 1)) != 0 || SLOTS < 2) begin : g_slots_check
    $error("fsn_tsched_chain: SLOTS must be a power of two of at least 2");
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o && !req_ready_i && (offered_i || !stop_i) |=> req_valid_o && $stable(
      req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tile_valid_o && !tile_ready_i |=> stop_i || halt_i || start_i ||
      (tile_valid_o && $stable(
      tile_header_o
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && held_q |-> !reading_q[current_q] && !segment_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_use <= (CountWidth + 1)'(SLOTS));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      route_live && rsp_valid_i |-> reading_q[route_head.slot]);

endmodule
