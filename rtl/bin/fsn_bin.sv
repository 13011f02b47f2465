module fsn_bin
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE
) (
    input logic clk_i,
    input logic rst_ni,
    input logic triangle_valid_i,
    input fsn_tri_t triangle_i,
    output logic triangle_ready_o,
    input fsn_state_t [STATE_SETS-1:0] state_i,
    input fsn_pass_t pass_i,
    input fsn_ctrl_t ctrl_i,
    output logic slot_release_valid_o,
    output slot_t slot_release_o,
    output logic pbm_req_valid_o,
    output fsn_bin_req_t pbm_req_o,
    input logic pbm_req_ready_i,
    input logic pbm_rsp_valid_i,
    input fsn_pbm_rsp_t pbm_rsp_i,
    output logic pbm_rsp_ready_o,
    output logic rd_req_valid_o,
    output fsn_mem_req_t rd_req_o,
    input logic rd_req_ready_i,
    input logic rd_data_valid_i,
    input fsn_mem_rdata_t rd_data_i,
    output logic rd_data_ready_o,
    output logic wr_req_valid_o,
    output fsn_mem_req_t wr_req_o,
    input logic wr_req_ready_i,
    output logic wr_data_valid_o,
    output fsn_mem_wdata_t wr_data_o,
    input logic wr_data_ready_i,
    input logic wr_rsp_valid_i,
    input fsn_mem_wrsp_t wr_rsp_i,
    output logic wr_rsp_ready_o,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  localparam int unsigned EdgeWidth = 56;
  localparam int unsigned TileIndexWidth = 18;
  localparam int unsigned Buffers = 2 * CFG.open_lists;
  localparam int unsigned BufferWidth = $clog2(Buffers);
  localparam int unsigned LineWidth = 7 * 64;
  localparam int unsigned Credits = 4;
  localparam int unsigned BeatAddrWidth = ADDR_W - 4;

  typedef logic signed [EdgeWidth-1:0] edge_t;

  typedef struct packed {
    logic pass_end;
    logic empty;
    logic [TILE_POS_W-1:0] tx0;
    logic [TILE_POS_W-1:0] ty0;
    logic [TILE_POS_W-1:0] tx1;
    logic [TILE_POS_W-1:0] ty1;
    logic [TileIndexWidth-1:0] index;
    draw_id_t draw_id;
    edge_t [2:0] edge_value;
    edge_t [2:0] step_x;
    edge_t [2:0] step_y;
  } walk_t;

  typedef struct packed {
    logic [1:0] kind;
    logic [TileIndexWidth-1:0] tile;
    logic [31:0] block;
    logic [4:0] index;
    logic first;
    draw_id_t draw_id;
  } visit_t;

  typedef struct packed {
    logic [1:0] kind;
    logic [31:0] pointer;
    logic [BufferWidth-1:0] buffer;
    logic [2:0] base;
    logic [2:0] count;
    logic link_valid;
    logic [31:0] link;
    logic [31:0] head;
    logic spilled;
    logic urgent;
  } item_t;

  logic abort;
  logic start;
  logic phase_bin_q;
  logic halt;

  logic setup_request_valid;
  fsn_tri_t setup_request;
  logic setup_request_ready;
  logic setup_walk_valid;
  walk_t setup_walk;
  logic setup_walk_ready;
  logic walk_valid;
  walk_t walk;
  logic walk_ready;
  logic [$clog2(Credits+1)-1:0] credits_used_q;
  logic response_valid;
  fsn_pbm_rsp_t response;
  logic response_ready;
  logic [$clog2(Credits+1)-1:0] response_count;
  logic walk_visit_valid;
  visit_t walk_visit;
  logic walk_visit_ready;
  logic visit_valid;
  visit_t visit;
  logic visit_ready;
  logic walker_busy;
  logic setup_busy;
  logic [$clog2(5)-1:0] walk_count;
  logic [$clog2(5)-1:0] visit_count;

  logic tile_request_valid;
  fsn_pbm_op_e tile_request_kind;
  logic tile_request_ready;
  logic entry_write;
  logic [BufferWidth-1:0] entry_buffer;
  logic [6:0] entry_lane;
  logic [63:0] entry_data;
  logic item_valid;
  item_t item;
  logic item_ready;
  logic buffer_free_valid;
  logic [BufferWidth-1:0] buffer_free;
  logic writer_busy;
  logic [4:0] header_issued;
  logic header_issued_valid;
  logic read_valid;
  logic [TileIndexWidth-1:0] read_tile;
  logic tile_err_valid;
  fsn_err_t tile_err;
  logic entry_event;
  logic done;
  logic overflow;
  logic tile_idle;

  logic line_read;
  logic [BufferWidth-1:0] line_read_buffer;
  logic [LineWidth-1:0] line_read_data;
  logic beat_valid;
  logic beat_ready;
  logic [BeatAddrWidth-1:0] beat_addr;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [AXI_STRB_W-1:0] beat_strb;
  logic beat_mark;
  logic beat_close;
  logic burst_busy;

  assign abort = ctrl_i.abort;

  // a pass starts when binning begins or the pool is released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_bin_q <= 1'b0;
    end else begin
      phase_bin_q <= (ctrl_i.phase == PHASE_BIN);
    end
  end
  assign start = ctrl_i.pool_release || ((ctrl_i.phase == PHASE_BIN) && !phase_bin_q);

  fsn_bin_setup #(
      .CFG(CFG),
      .walk_t(walk_t)
  ) u_setup (
      .clk_i,
      .rst_ni,
      .flush_i(abort),
      .hold_i(halt),
      .start_i(start),
      .triangle_valid_i,
      .triangle_i,
      .triangle_ready_o,
      .state_i,
      .pass_i,
      .slot_release_valid_o,
      .slot_release_o,
      .request_valid_o(setup_request_valid),
      .request_o(setup_request),
      .request_ready_i(setup_request_ready),
      .walk_valid_o(setup_walk_valid),
      .walk_o(setup_walk),
      .walk_ready_i(setup_walk_ready),
      .busy_o(setup_busy)
  );

  // requests to the manager, segment and flush requests first
  assign pbm_req_valid_o = tile_request_valid || (setup_request_valid && credits_used_q != $bits(
      credits_used_q
  )'(Credits));
  always_comb begin
    pbm_req_o = '0;
    if (tile_request_valid) begin
      pbm_req_o.kind = tile_request_kind;
    end else begin
      pbm_req_o.kind = PBM_TRIANGLE;
      pbm_req_o.triangle = setup_request;
    end
  end
  assign tile_request_ready = pbm_req_ready_i;
  assign setup_request_ready = pbm_req_ready_i && !tile_request_valid && (credits_used_q != $bits(
      credits_used_q
  )'(Credits));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_used_q <= '0;
    end else begin
      credits_used_q <=
          credits_used_q + $bits(credits_used_q)'(setup_request_valid && setup_request_ready) -
          $bits(credits_used_q)'(response_valid && response_ready);
    end
  end

  // responses to triangles go to the walker, the rest to the tile stage
  assign pbm_rsp_ready_o = 1'b1;

  fsn_fifo #(
      .data_t(fsn_pbm_rsp_t),
      .DEPTH (Credits)
  ) u_responses (
      .clk_i,
      .rst_ni,
      .in_valid_i(pbm_rsp_valid_i && pbm_rsp_i.kind == PBM_TRIANGLE),
      .in_ready_o(),
      .in_data_i(pbm_rsp_i),
      .out_valid_o(response_valid),
      .out_ready_i(response_ready),
      .out_data_o(response),
      .count_o(response_count),
      .full_o(),
      .empty_o()
  );

  fsn_fifo #(
      .data_t(walk_t),
      .DEPTH (4)
  ) u_walks (
      .clk_i,
      .rst_ni,
      .in_valid_i(setup_walk_valid),
      .in_ready_o(setup_walk_ready),
      .in_data_i(setup_walk),
      .out_valid_o(walk_valid),
      .out_ready_i(walk_ready),
      .out_data_o(walk),
      .count_o(walk_count),
      .full_o(),
      .empty_o()
  );

  fsn_bin_walk #(
      .CFG(CFG),
      .walk_t(walk_t),
      .visit_t(visit_t)
  ) u_walk (
      .clk_i,
      .rst_ni,
      .flush_i(abort),
      .halt_i(halt),
      .pass_i,
      .walk_valid_i(walk_valid),
      .walk_i(walk),
      .walk_ready_o(walk_ready),
      .response_valid_i(response_valid),
      .response_i(response),
      .response_ready_o(response_ready),
      .visit_valid_o(walk_visit_valid),
      .visit_o(walk_visit),
      .visit_ready_i(walk_visit_ready),
      .busy_o(walker_busy)
  );

  fsn_fifo #(
      .data_t(visit_t),
      .DEPTH (4)
  ) u_visits (
      .clk_i,
      .rst_ni,
      .in_valid_i(walk_visit_valid),
      .in_ready_o(walk_visit_ready),
      .in_data_i(walk_visit),
      .out_valid_o(visit_valid),
      .out_ready_i(visit_ready),
      .out_data_o(visit),
      .count_o(visit_count),
      .full_o(),
      .empty_o()
  );

  fsn_bin_tile #(
      .CFG(CFG),
      .visit_t(visit_t),
      .item_t(item_t)
  ) u_tile (
      .clk_i,
      .rst_ni,
      .abort_i(abort),
      .start_i(start),
      .epoch_i(ctrl_i.epoch),
      .first_epoch_i(ctrl_i.first_epoch),
      .visit_valid_i(visit_valid),
      .visit_i(visit),
      .visit_ready_o(visit_ready),
      .request_valid_o(tile_request_valid),
      .request_kind_o(tile_request_kind),
      .request_ready_i(tile_request_ready),
      .response_valid_i(pbm_rsp_valid_i && pbm_rsp_i.kind != PBM_TRIANGLE),
      .response_kind_i(pbm_rsp_i.kind),
      .response_pointer_i(pbm_rsp_i.pointer),
      .response_fail_i(pbm_rsp_i.fail),
      .entry_write_o(entry_write),
      .entry_buffer_o(entry_buffer),
      .entry_lane_o(entry_lane),
      .entry_data_o(entry_data),
      .item_valid_o(item_valid),
      .item_o(item),
      .item_ready_i(item_ready),
      .buffer_free_valid_i(buffer_free_valid),
      .buffer_free_i(buffer_free),
      .writer_busy_i(writer_busy || burst_busy),
      .header_issued_i(header_issued_valid ? header_issued : 5'd0),
      .read_valid_o(read_valid),
      .read_tile_o(read_tile),
      .read_ready_i(rd_req_ready_i),
      .read_data_valid_i(rd_data_valid_i),
      .read_data_i(rd_data_i),
      .read_data_ready_o(rd_data_ready_o),
      .halt_o(halt),
      .err_valid_o(tile_err_valid),
      .err_o(tile_err),
      .entry_event_o(entry_event),
      .done_o(done),
      .overflow_o(overflow),
      .idle_o(tile_idle)
  );

  // header reads
  assign rd_req_valid_o = read_valid;
  always_comb begin
    rd_req_o = '0;
    rd_req_o.addr = pass_i.header_base + (ADDR_W'(read_tile) << 4);
    rd_req_o.len = '0;
  end

  // open lines
  fsn_ram_1r1w #(
      .WIDTH(LineWidth),
      .DEPTH(Buffers),
      .LANES(7)
  ) u_lines (
      .clk_i,
      .rst_ni,
      .we_i(entry_write),
      .waddr_i(entry_buffer),
      .wdata_i({7{entry_data}}),
      .wmask_i(entry_lane),
      .re_i(line_read),
      .raddr_i(line_read_buffer),
      .rdata_o(line_read_data)
  );

  fsn_bin_write #(
      .item_t(item_t),
      .BufferWidth(BufferWidth)
  ) u_write (
      .clk_i,
      .rst_ni,
      .pool_base_i(ctrl_i.pool_base),
      .header_base_i(pass_i.header_base),
      .epoch_i(ctrl_i.epoch),
      .item_valid_i(item_valid),
      .item_i(item),
      .item_ready_o(item_ready),
      .line_read_o(line_read),
      .line_buffer_o(line_read_buffer),
      .line_data_i(line_read_data),
      .buffer_free_valid_o(buffer_free_valid),
      .buffer_free_o(buffer_free),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_addr_o(beat_addr),
      .beat_data_o(beat_data),
      .beat_strb_o(beat_strb),
      .beat_mark_o(beat_mark),
      .beat_close_o(beat_close),
      .busy_o(writer_busy)
  );

  fsn_pbm_burst u_burst (
      .clk_i,
      .rst_ni,
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_addr_i(beat_addr),
      .beat_data_i(beat_data),
      .beat_strb_i(beat_strb),
      .beat_mark_i(beat_mark),
      .close_i(abort || beat_close),
      .wr_req_valid_o,
      .wr_req_o,
      .wr_req_ready_i,
      .wr_data_valid_o,
      .wr_data_o,
      .wr_data_ready_i,
      .wr_rsp_valid_i,
      .wr_rsp_i,
      .wr_rsp_ready_o,
      .issued_valid_o(header_issued_valid),
      .issued_marks_o(header_issued),
      .error_o(),
      .busy_o(burst_busy)
  );

  assign err_valid_o = tile_err_valid;
  assign err_o = tile_err;

  always_comb begin
    events_o = '0;
    events_o.bin_entry = entry_event;
    events_o.tri_binned = response_valid && response_ready && !response.fail && !abort;
  end

  always_comb begin
    status_o = '0;
    status_o.idle = tile_idle && !walker_busy && (walk_count == '0) && (visit_count == '0) &&
        (response_count == '0) && (credits_used_q == '0) && !burst_busy && !setup_busy;
    status_o.overflow = overflow;
    status_o.binning_done = done;
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_used_q <= $bits(
      credits_used_q
  )'(Credits));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pbm_req_valid_o && !pbm_req_ready_i && !abort |=> pbm_req_valid_o || abort);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) pbm_rsp_valid_i |-> pbm_rsp_ready_o);

endmodule
