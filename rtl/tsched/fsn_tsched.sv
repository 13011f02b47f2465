module fsn_tsched
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    localparam int unsigned TILE = CFG.tile_size,
    localparam int unsigned TILE_W = $clog2(CFG.tile_size)
) (
    input logic clk_i,
    input logic rst_ni,
    input fsn_pass_t pass_i,
    input fsn_ctrl_t ctrl_i,
    input logic buffer_free_valid_i,
    input logic buffer_free_i,
    input logic drained_i,
    output logic rd_req_valid_o,
    output fsn_mem_req_t rd_req_o,
    input logic rd_req_ready_i,
    input logic rd_data_valid_i,
    input fsn_mem_rdata_t rd_data_i,
    output logic rd_data_ready_o,
    output logic item_valid_o,
    output fsn_render_item_t item_o,
    input logic item_ready_i,
    output logic reload_valid_o,
    output fsn_tile_t reload_o,
    input logic reload_ready_i,
    input logic reload_done_i,
    output fsn_render_state_t [STATE_SETS-1:0] rstate_o,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  localparam int unsigned Reads = CFG.list_reads;
  localparam int unsigned BlockBeats = 128;
  // The room for vertex reads must cover an in-order read latency of up to 400 cycles at the
  // loader's pace of about 0.63 beats a clock, hence 384 beats rather than a power of two.
  localparam int unsigned VertexBeats = 384;
  localparam int unsigned VertexMax = 96;
  localparam int unsigned VertexWidth = 7;

  // tile walk and header prefetch
  logic walk_req_valid;
  fsn_mem_req_t walk_req;
  logic walk_req_ready;
  logic walk_rsp_valid;
  logic tile_valid;
  logic [TILE_POS_W-1:0] tile_x;
  logic [TILE_POS_W-1:0] tile_y;
  logic tile_last;
  logic [127:0] tile_header;
  logic tile_error;
  logic tile_take;
  logic walk_busy;
  logic fetch_busy;

  logic fetch_req_valid;
  fsn_mem_req_t fetch_req;
  logic [1:0] fetch_req_kind;
  logic fetch_req_ready;
  logic rec_valid;
  logic [1:0] rec_kind;
  fsn_tile_t rec_tile;
  logic [127:0] rec_header;
  logic rec_error;
  fsn_err_code_e rec_code;
  logic rec_pop;
  logic tile_done;
  logic block_beat_valid;
  fsn_mem_rdata_t block_beat;
  logic block_pop;
  logic vertex_beat_valid;
  logic [$clog2(BlockBeats+1)-1:0] block_beats;
  logic [$clog2(VertexBeats+1)-1:0] vertex_beats;
  fsn_mem_rdata_t vertex_beat;
  logic vertex_pop;
  logic span_valid;
  logic [VertexWidth-1:0] span_low;
  logic [VertexWidth-1:0] span_high;
  logic span_pop;
  logic list_drain;
  logic list_partial;
  logic list_idle;
  logic list_render_done;
  logic fetch_empty;
  logic state_req_valid;
  logic state_req_accept;
  addr_t state_addr;
  logic port_busy;
  logic rsp_header;
  logic rsp_segment;
  logic rsp_block;
  logic rsp_vertex;
  logic rsp_state;
  logic [TILE_POS_W:0] tiles_x_q;
  logic [TILE_POS_W:0] tiles_y_q;
  addr_t header_base_q;
  logic [ADDR_W-1:12] pool_base_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic [EPOCH_W-1:0] first_epoch_q;
  logic [EPOCH_W-1:0] head_epoch;
  logic head_spilled;
  logic load_any_q;

  logic [31:0] pool_limit_q;
  logic [31:0] chain_limit_q;

  // The pass and pool figures hold still from the pass start to the end of its
  // renders, so they are taken a cycle late to keep the input ports off the
  // address adders and compares.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tiles_x_q <= '0;
      tiles_y_q <= '0;
      header_base_q <= '0;
      load_any_q <= 1'b0;
      pool_base_q <= '0;
      pool_limit_q <= '0;
      chain_limit_q <= '0;
      epoch_q <= '0;
      first_epoch_q <= '0;
    end else begin
      tiles_x_q <= (TILE_POS_W + 1)'((pass_i.width + (PIXEL_W + 1)'(TILE - 1)) >> TILE_W);
      tiles_y_q <= (TILE_POS_W + 1)'((pass_i.height + (PIXEL_W + 1)'(TILE - 1)) >> TILE_W);
      header_base_q <= pass_i.header_base;
      load_any_q <= |(pass_i.target_enable & {
        pass_i.target[3].load, pass_i.target[2].load, pass_i.target[1].load, pass_i.target[0].load
      });
      pool_base_q <= ctrl_i.pool_base[ADDR_W-1:12];
      pool_limit_q <= 32'(ctrl_i.pool_chunks) << 8;
      chain_limit_q <= 32'(ctrl_i.pool_chunks) << 6;
      epoch_q <= ctrl_i.epoch;
      first_epoch_q <= ctrl_i.first_epoch;
    end
  end

  // a spilled flag counts from the pass's first epoch up to the current one
  assign head_epoch   = rec_header[79:64];
  assign head_spilled = rec_header[88] && (head_epoch >= first_epoch_q) && (head_epoch <= epoch_q);

  fsn_tsched_walk #(
      .AHEAD(CFG.tiles_ahead)
  ) u_walk (
      .clk_i,
      .rst_ni,
      .start_i(ctrl_i.render_start),
      .stop_i(ctrl_i.abort),
      .tiles_x_i(tiles_x_q),
      .tiles_y_i(tiles_y_q),
      .header_base_i(header_base_q),
      .req_valid_o(walk_req_valid),
      .req_o(walk_req),
      .req_ready_i(walk_req_ready),
      .rsp_valid_i(walk_rsp_valid),
      .rsp_data_i(rd_data_i.data),
      .rsp_error_i(rd_data_i.error),
      .tile_valid_o(tile_valid),
      .tile_x_o(tile_x),
      .tile_y_o(tile_y),
      .tile_last_o(tile_last),
      .tile_header_o(tile_header),
      .tile_error_o(tile_error),
      .tile_ready_i(tile_take),
      .busy_o(walk_busy)
  );

  // segments, blocks and vertex spans are fetched ahead of the reader
  fsn_tsched_fetch #(
      .READS(Reads),
      .TILES(CFG.tiles_ahead),
      .BLOCK_BEATS(BlockBeats),
      .VERTEX_BEATS(VertexBeats),
      .VERTEX_MAX(VertexMax),
      .VERTEX_WIDTH(VertexWidth)
  ) u_fetch (
      .clk_i,
      .rst_ni,
      .start_i(ctrl_i.render_start),
      .stop_i(ctrl_i.abort || list_drain),
      .partial_i(list_partial),
      .epoch_i(epoch_q),
      .pool_base_i(pool_base_q),
      .pool_limit_i(pool_limit_q),
      .chain_limit_i(chain_limit_q),
      .tile_valid_i(tile_valid),
      .tile_x_i(tile_x),
      .tile_y_i(tile_y),
      .tile_last_i(tile_last),
      .tile_header_i(tile_header),
      .tile_error_i(tile_error),
      .tile_ready_o(tile_take),
      .req_valid_o(fetch_req_valid),
      .req_o(fetch_req),
      .req_kind_o(fetch_req_kind),
      .req_ready_i(fetch_req_ready),
      .segment_valid_i(rsp_segment),
      .block_valid_i(rsp_block),
      .rsp_i(rd_data_i),
      .block_pop_i(block_pop),
      .vertex_pop_i(vertex_pop),
      .span_valid_o(span_valid),
      .span_low_o(span_low),
      .span_high_o(span_high),
      .span_ready_i(span_pop),
      .rec_valid_o(rec_valid),
      .rec_kind_o(rec_kind),
      .rec_tile_o(rec_tile),
      .rec_header_o(rec_header),
      .rec_error_o(rec_error),
      .rec_code_o(rec_code),
      .rec_ready_i(rec_pop),
      .tile_done_i(tile_done),
      .busy_o(fetch_busy)
  );

  // one read port for state records, headers and the fetch

  fsn_tsched_port #(
      .READS(Reads)
  ) u_port (
      .clk_i,
      .rst_ni,
      .state_req_valid_i(state_req_valid),
      .state_req_addr_i(state_addr),
      .state_req_accept_o(state_req_accept),
      .walk_req_valid_i(walk_req_valid),
      .walk_req_i(walk_req),
      .walk_req_ready_o(walk_req_ready),
      .fetch_req_valid_i(fetch_req_valid),
      .fetch_req_i(fetch_req),
      .fetch_req_kind_i(fetch_req_kind),
      .fetch_req_ready_o(fetch_req_ready),
      .rd_req_valid_o,
      .rd_req_o,
      .rd_req_ready_i,
      .rd_data_valid_i,
      .rd_data_last_i(rd_data_i.last),
      .rsp_header_o(rsp_header),
      .rsp_segment_o(rsp_segment),
      .rsp_block_o(rsp_block),
      .rsp_vertex_o(rsp_vertex),
      .rsp_state_o(rsp_state),
      .busy_o(port_busy)
  );

  assign walk_rsp_valid  = rsp_header;
  assign rd_data_ready_o = 1'b1;

  // Block and vertex data wait in their own buffers, whose room the fetch reserves.
  // The top two bits of a block beat are never read by the list reader and are not
  // stored, so a block beat fits two RAM slices and no slice is built for nothing.
  fsn_tsched_beats #(
      .DEPTH(BlockBeats),
      .DATA_WIDTH(AXI_DATA_W - 2)
  ) u_block_beats (
      .clk_i,
      .rst_ni,
      .in_valid_i(rsp_block),
      .in_data_i(rd_data_i),
      .out_valid_o(block_beat_valid),
      .out_data_o(block_beat),
      .out_ready_i(block_pop),
      .count_o(block_beats)
  );

  // The loader reads neither the last nor the error flag of a vertex beat, so they are not
  // stored either, and a vertex beat fits two RAM slices as well.
  fsn_tsched_beats #(
      .DEPTH(VertexBeats),
      .FLAGS(1'b0)
  ) u_vertex_beats (
      .clk_i,
      .rst_ni,
      .in_valid_i(rsp_vertex),
      .in_data_i(rd_data_i),
      .out_valid_o(vertex_beat_valid),
      .out_data_o(vertex_beat),
      .out_ready_i(vertex_pop),
      .count_o(vertex_beats)
  );

  assign span_pop = block_pop && block_beat.last;

  // A beat reaches the output of its buffer a few cycles after its read has
  // ended, so the buffers' counts, not their outputs, show that they are empty.
  assign fetch_empty = !walk_busy && !fetch_busy && !port_busy && block_beats == '0 &&
      vertex_beats == '0 && !span_valid;

  // list reader, with its state cache and vertex table
  fsn_tsched_list #(
      .VERTEX_MAX  (VertexMax),
      .VERTEX_WIDTH(VertexWidth)
  ) u_list (
      .clk_i,
      .rst_ni,
      .ctrl_i,
      .pool_base_i(pool_base_q),
      .pool_limit_i(pool_limit_q),
      .epoch_i(epoch_q),
      .load_any_i(load_any_q),
      .drained_i,
      .buffer_free_valid_i,
      .buffer_free_i,
      .rec_valid_i(rec_valid),
      .rec_kind_i(rec_kind),
      .rec_tile_i(rec_tile),
      .rec_header_i(rec_header),
      .rec_error_i(rec_error),
      .rec_code_i(rec_code),
      .rec_spilled_i(head_spilled),
      .rec_ready_o(rec_pop),
      .tile_done_o(tile_done),
      .block_beat_valid_i(block_beat_valid),
      .block_beat_i(block_beat),
      .block_pop_o(block_pop),
      .span_low_i(span_low),
      .span_high_i(span_high),
      .vertex_beat_valid_i(vertex_beat_valid),
      .vertex_beat_i(vertex_beat),
      .vertex_pop_o(vertex_pop),
      .state_req_valid_o(state_req_valid),
      .state_req_addr_o(state_addr),
      .state_req_accept_i(state_req_accept),
      .state_rsp_valid_i(rsp_state),
      .rd_data_i,
      .fetch_empty_i(fetch_empty),
      .drain_o(list_drain),
      .partial_o(list_partial),
      .item_valid_o,
      .item_o,
      .item_ready_i,
      .reload_valid_o,
      .reload_o,
      .reload_ready_i,
      .reload_done_i,
      .rstate_o,
      .err_valid_o,
      .err_o,
      .events_o,
      .idle_o(list_idle),
      .render_done_o(list_render_done)
  );

  assign status_o = '{
          idle: list_idle && !walk_busy && !fetch_busy && !port_busy,
          render_done: list_render_done,
          default: '0
      };

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) span_pop |-> span_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_i.pool_base[11:0] == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_i.render_start |-> block_beats == '0 && vertex_beats == '0 && !span_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_i.render_start |-> epoch_q == ctrl_i.epoch && pool_base_q == ctrl_i.pool_base[ADDR_W-1:12] &&
      header_base_q == pass_i.header_base);

endmodule
