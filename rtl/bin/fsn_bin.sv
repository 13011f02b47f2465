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
  localparam int unsigned BeatAddrWidth = ADDR_W - 4;
  localparam int unsigned TileShift = $clog2(CFG.tile_size);
  localparam int unsigned TilePosWidth = TILE_POS_W + 1;
  localparam int unsigned Tags = 16;
  localparam int unsigned TagWidth = $clog2(Tags);
  localparam int unsigned Releases = 4;
  localparam logic [1:0] VisitPassEnd = 2'd1;
  localparam logic [1:0] VisitFail = 2'd2;
  localparam logic [1:0] VisitSkip = 2'd3;

  typedef logic signed [EdgeWidth-1:0] edge_t;

  typedef struct packed {
    logic pass_end;
    logic empty;
    logic [TILE_POS_W-1:0] tx0;
    logic [TILE_POS_W-1:0] ty0;
    logic [TILE_POS_W-1:0] tx1;
    logic [TILE_POS_W-1:0] ty1;
    logic [TileIndexWidth-1:0] index;
    logic [TagWidth-1:0] tag;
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
    logic fail;
    logic [TagWidth-1:0] tag;
    draw_id_t draw_id;
  } visit_t;

  // manager answer to the triangle with a tag
  typedef struct packed {
    logic valid;
    logic fail;
    logic first;
    logic [4:0] index;
    logic [31:0] pointer;
  } answer_t;

  // a draw end waits for every triangle ahead of it to pass the failure point
  typedef struct packed {
    slot_t slot;
    logic [TagWidth-1:0] tag;
  } draw_end_t;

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
  } item_t;

  logic abort;
  logic start;
  logic halt_q;
  logic [BeatAddrWidth-1:0] header_beat_q;
  logic pass_start;
  fsn_phase_e phase_q;
  logic halt;

  // replay of the triangles behind a failed reservation
  answer_t [Tags-1:0] answer_q;
  logic [TagWidth-1:0] request_tag_q;
  logic [TagWidth-1:0] response_tag_q;
  logic [TagWidth-1:0] fail_tag_q;
  logic [TagWidth-1:0] replay_tag_q;
  logic [TagWidth-1:0] replay_end_q;
  logic replay_q;
  logic replay_fresh_q;
  logic resume_wait_q;
  logic armed_q;
  logic released_q;
  logic overflow_q;
  logic resume;
  logic triangle_request;
  logic replay_request_valid;
  logic replay_request_ready;
  fsn_tri_t replay_triangle;
  logic head_answered;
  logic head_failed;
  answer_t visit_answer;
  logic tile_visit_valid;
  visit_t tile_visit;
  logic tile_visit_ready;
  logic tile_fail;
  logic flush_ended;

  // slot releases
  logic draw_end_valid;
  slot_t draw_end_slot;
  logic draw_end_ready;
  draw_end_t draw_end;
  logic release_valid;
  draw_end_t release_head;
  logic release_ready;
  logic release_due;
  logic [$clog2(Releases+1)-1:0] release_count;
  logic [TagWidth-1:0] newest_tag;
  logic [TagWidth-1:0] oldest_tag;
  logic [TagWidth-1:0] walker_tag_q;

  logic setup_request_valid;
  fsn_tri_t setup_request;
  logic setup_request_ready;
  logic setup_walk_valid;
  walk_t setup_walk;
  logic setup_walk_ready;
  logic walk_valid;
  walk_t walk;
  logic walk_ready;
  walk_t setup_walk_tagged;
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
  logic tile_request_select;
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
  logic header_accepted;
  logic header_hold;
  logic drain;
  logic read_valid;
  logic [BeatAddrWidth-1:0] read_beat;
  logic read_queued;
  logic [BURST_LEN_W-1:0] read_len;
  logic [TileIndexWidth-1:0] header_last_q;
  logic [TilePosWidth-1:0] tiles_across;
  logic [TilePosWidth-1:0] tiles_down;
  logic tile_err_valid;
  fsn_err_t tile_err;
  logic entry_event;
  logic done;
  logic tile_idle;

  logic line_read;
  logic [BufferWidth-1:0] line_read_buffer;
  logic [LineWidth-1:0] line_read_data;
  logic writes_busy;

  assign abort = ctrl_i.abort;

  // binning after a partial render continues the pass, and a release restarts the pool
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PHASE_IDLE;
    end else begin
      phase_q <= ctrl_i.phase;
    end
  end
  assign pass_start = (ctrl_i.phase == PHASE_BIN) && (phase_q != PHASE_BIN) &&
      (phase_q != PHASE_PARTIAL);
  assign start = ctrl_i.pool_release || pass_start;
  assign resume = ctrl_i.pool_release && armed_q && !abort;

  fsn_bin_setup #(
      .CFG(CFG),
      .walk_t(walk_t)
  ) u_setup (
      .clk_i,
      .rst_ni,
      .flush_i(abort),
      .hold_i(halt_q || resume_wait_q),
      .start_i(pass_start),
      .triangle_valid_i,
      .triangle_i,
      .triangle_ready_o,
      .state_i,
      .pass_i,
      .draw_end_valid_o(draw_end_valid),
      .draw_end_slot_o(draw_end_slot),
      .draw_end_ready_i(draw_end_ready),
      .request_valid_o(setup_request_valid),
      .request_o(setup_request),
      .request_ready_i(setup_request_ready),
      .walk_valid_o(setup_walk_valid),
      .walk_o(setup_walk),
      .walk_ready_i(setup_walk_ready),
      .busy_o(setup_busy)
  );

  // requests to the manager: segments and flushes, then replays, then new triangles
  // the request is chosen without abort, which only gates valid, to keep abort off the wide mux
  assign pbm_req_valid_o = tile_request_valid || replay_request_valid ||
      (setup_request_valid && !resume_wait_q);
  always_comb begin
    pbm_req_o = '0;
    if (tile_request_select) begin
      pbm_req_o.kind = tile_request_kind;
    end else if (replay_request_valid) begin
      pbm_req_o.kind = PBM_TRIANGLE;
      pbm_req_o.triangle = replay_triangle;
    end else begin
      pbm_req_o.kind = PBM_TRIANGLE;
      pbm_req_o.triangle = setup_request;
    end
  end
  assign tile_request_ready = pbm_req_ready_i;
  assign replay_request_ready = pbm_req_ready_i && !tile_request_valid;
  assign setup_request_ready = pbm_req_ready_i && !tile_request_valid && !replay_request_valid &&
      !resume_wait_q && setup_walk_ready;
  assign triangle_request = (replay_request_valid && replay_request_ready) ||
      (setup_request_valid && setup_request_ready);
  assign replay_request_valid = replay_q && replay_fresh_q;

  // triangles are kept by tag until a replay can no longer need them
  fsn_ram_1r1w #(
      .WIDTH($bits(fsn_tri_t)),
      .DEPTH(Tags)
  ) u_triangles (
      .clk_i,
      .rst_ni,
      .we_i(setup_request_valid && setup_request_ready),
      .waddr_i(request_tag_q),
      .wdata_i(setup_request),
      .wmask_i(1'b1),
      .re_i(replay_q),
      .raddr_i(replay_tag_q),
      .rdata_o(replay_triangle)
  );

  // answers by tag, in request order
  assign pbm_rsp_ready_o = 1'b1;
  assign head_answered = answer_q[walk.tag].valid;
  assign head_failed = answer_q[walk.tag].fail;
  assign visit_answer = answer_q[visit.tag];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_q <= '0;
      request_tag_q <= '0;
      response_tag_q <= '0;
      fail_tag_q <= '0;
      replay_tag_q <= '0;
      replay_end_q <= '0;
      replay_q <= 1'b0;
      replay_fresh_q <= 1'b0;
      resume_wait_q <= 1'b0;
      armed_q <= 1'b0;
      released_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      replay_fresh_q <= replay_q && !(replay_request_valid && replay_request_ready);
      if (triangle_request) begin
        answer_q[request_tag_q].valid <= 1'b0;
        request_tag_q <= request_tag_q + 1'b1;
      end
      if (replay_request_valid && replay_request_ready) begin
        replay_tag_q <= replay_tag_q + 1'b1;
        if (replay_tag_q + 1'b1 == replay_end_q) begin
          replay_q <= 1'b0;
        end
      end
      if (pbm_rsp_valid_i && pbm_rsp_i.kind == PBM_TRIANGLE) begin
        answer_q[response_tag_q].valid <= 1'b1;
        answer_q[response_tag_q].fail <= pbm_rsp_i.fail;
        answer_q[response_tag_q].first <= pbm_rsp_i.first;
        answer_q[response_tag_q].index <= pbm_rsp_i.index;
        answer_q[response_tag_q].pointer <= pbm_rsp_i.pointer;
        response_tag_q <= response_tag_q + 1'b1;
      end
      if (resume_wait_q && !replay_q && (response_tag_q == request_tag_q)) begin
        resume_wait_q <= 1'b0;
      end

      // the failing visit is the oldest triangle still needed
      if (tile_fail) begin
        armed_q <= 1'b1;
        overflow_q <= 1'b1;
        fail_tag_q <= visit.tag;
      end
      if (ctrl_i.flush) begin
        overflow_q <= 1'b0;
      end

      if (pass_start) begin
        released_q <= 1'b0;
      end
      if (resume) begin
        for (int k = 0; k < Tags; k++) begin
          answer_q[k].valid <= 1'b0;
        end
        armed_q <= 1'b0;
        released_q <= 1'b1;
        overflow_q <= 1'b0;
        replay_q <= 1'b1;
        replay_fresh_q <= 1'b0;
        resume_wait_q <= 1'b1;
        replay_tag_q <= fail_tag_q;
        replay_end_q <= request_tag_q;
        request_tag_q <= fail_tag_q;
        response_tag_q <= fail_tag_q;
      end
      if (abort) begin
        for (int k = 0; k < Tags; k++) begin
          answer_q[k].valid <= 1'b0;
        end
        armed_q <= 1'b0;
        released_q <= 1'b0;
        overflow_q <= 1'b0;
        replay_q <= 1'b0;
        resume_wait_q <= 1'b0;
      end
    end
  end

  // The slot of a draw is held until no triangle of the draw can be reserved again, because a
  // replay after pool_release takes the triangle's state from the slot once more. Triangles
  // are retired in tag order, so a draw end carries the tag that follows its draw's last
  // triangle, and the slot is released once the oldest triangle still needed is at that tag.
  assign newest_tag = resume_wait_q ? replay_end_q : request_tag_q;

  always_comb begin
    oldest_tag = newest_tag;
    if (walk_valid && !walk.pass_end) oldest_tag = walk.tag;
    if (walker_busy) oldest_tag = walker_tag_q;
    if (visit_valid && visit.kind != VisitPassEnd) oldest_tag = visit.tag;
  end

  always_ff @(posedge clk_i) begin
    if (walk_valid && walk_ready && !walk.pass_end) walker_tag_q <= walk.tag;
  end

  assign draw_end.slot = draw_end_slot;
  assign draw_end.tag  = newest_tag;

  fsn_fifo #(
      .data_t(draw_end_t),
      .DEPTH (Releases)
  ) u_releases (
      .clk_i,
      .rst_ni,
      .in_valid_i(draw_end_valid && !abort),
      .in_ready_o(draw_end_ready),
      .in_data_i(draw_end),
      .out_valid_o(release_valid),
      .out_ready_i(release_ready),
      .out_data_o(release_head),
      .count_o(release_count),
      .full_o(),
      .empty_o()
  );

  assign release_due = TagWidth'(newest_tag - oldest_tag) <= TagWidth'(newest_tag - release_head.tag);
  assign release_ready = release_due || abort;

  // an abort drains the queue without releases, since the front end clears every count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_release_valid_o <= 1'b0;
      slot_release_o <= '0;
    end else begin
      slot_release_valid_o <= release_valid && release_due && !abort;
      slot_release_o <= release_head.slot;
    end
  end

  always_comb begin
    setup_walk_tagged = setup_walk;
    setup_walk_tagged.tag = setup_walk.pass_end ? '0 : request_tag_q;
  end

  fsn_fifo #(
      .data_t(walk_t),
      .DEPTH (4)
  ) u_walks (
      .clk_i,
      .rst_ni,
      .in_valid_i(setup_walk_valid),
      .in_ready_o(setup_walk_ready),
      .in_data_i(setup_walk_tagged),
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
      .resume_i(resume),
      .pass_i,
      .walk_valid_i(walk_valid),
      .walk_i(walk),
      .walk_ready_o(walk_ready),
      .answer_valid_i(head_answered),
      .answer_fail_i(head_failed),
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

  // visits take their block from the latest answer, so a replay renames them in place
  always_comb begin
    tile_visit = visit;
    tile_visit.block = visit_answer.pointer;
    tile_visit.index = visit_answer.index;
    tile_visit.first = visit_answer.first && released_q;
    tile_visit.fail = visit_answer.fail;
    if (visit.kind == VisitFail && !visit_answer.fail) begin
      tile_visit.kind = VisitSkip;
    end
  end
  assign tile_visit_valid = visit_valid && !resume_wait_q;
  assign visit_ready = tile_visit_ready && !resume_wait_q;

  fsn_bin_tile #(
      .CFG(CFG),
      .visit_t(visit_t),
      .item_t(item_t)
  ) u_tile (
      .clk_i,
      .rst_ni,
      .abort_i(abort),
      .start_i(start),
      .binning_i(phase_q == PHASE_BIN),
      .epoch_i(ctrl_i.epoch),
      .first_epoch_i(ctrl_i.first_epoch),
      .visit_valid_i(tile_visit_valid),
      .visit_i(tile_visit),
      .visit_ready_o(tile_visit_ready),
      .request_valid_o(tile_request_valid),
      .request_select_o(tile_request_select),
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
      .writer_busy_i(writes_busy),
      .header_accepted_i(header_accepted),
      .header_hold_i(header_hold),
      .drain_o(drain),
      .read_valid_o(read_valid),
      .read_queued_o(read_queued),
      .read_beat_o(read_beat),
      .read_len_o(read_len),
      .header_beat_i(header_beat_q),
      .header_last_i(header_last_q),
      .read_ready_i(rd_req_ready_i),
      .read_data_valid_i(rd_data_valid_i),
      .read_data_i(rd_data_i),
      .read_data_ready_o(rd_data_ready_o),
      .halt_o(halt),
      .err_valid_o(tile_err_valid),
      .err_o(tile_err),
      .entry_event_o(entry_event),
      .done_o(done),
      .flush_ended_o(flush_ended),
      .idle_o(tile_idle)
  );

  // header reads, up to the 256-byte window of the tile inside the header array
  assign rd_req_valid_o = read_valid;
  always_comb begin
    rd_req_o = '0;
    rd_req_o.addr = {read_beat, 4'd0};
    rd_req_o.len = read_len;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_last_q <= '0;
    end else begin
      header_last_q <= TileIndexWidth'(({10'd0, tiles_across} * {10'd0, tiles_down}) - 1'b1);
    end
  end
  assign tiles_across = TilePosWidth'(({1'b0, pass_i.width} + 15'(CFG.tile_size - 1)) >> TileShift);
  assign tiles_down = TilePosWidth'(({1'b0, pass_i.height} + 15'(CFG.tile_size - 1)) >> TileShift);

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

  // segment, link and header writes
  fsn_bin_writes #(
      .item_t(item_t),
      .BufferWidth(BufferWidth)
  ) u_writes (
      .clk_i,
      .rst_ni,
      .abort_i(abort),
      .drain_i(drain),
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
      .read_queued_i(read_queued),
      .read_window_i(read_beat[BeatAddrWidth-1:4]),
      .header_accepted_o(header_accepted),
      .header_hold_o(header_hold),
      .wr_req_valid_o,
      .wr_req_o,
      .wr_req_ready_i,
      .wr_data_valid_o,
      .wr_data_o,
      .wr_data_ready_i,
      .wr_rsp_valid_i,
      .wr_rsp_i,
      .wr_rsp_ready_o,
      .busy_o(writes_busy)
  );

  assign tile_fail = tile_err_valid;

  // registered outputs and setup hold
  // Setup can still take one triangle in the cycle of a reservation failure. It is replayed
  // with the other triangles behind the failed one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o <= '0;
      events_o <= '0;
      halt_q <= 1'b0;
      header_beat_q <= '0;
    end else begin
      err_valid_o <= tile_err_valid;
      if (tile_err_valid) err_o <= tile_err;
      events_o <= '0;
      events_o.bin_entry <= entry_event;
      events_o.tri_binned <= walk_valid && walk_ready && !walk.pass_end && !abort;
      halt_q <= halt;
      header_beat_q <= BeatAddrWidth'(pass_i.header_base >> 4);
    end
  end

  always_comb begin
    status_o = '0;
    status_o.idle = tile_idle && !walker_busy && (walk_count == '0) && (visit_count == '0) &&
        (response_tag_q == request_tag_q) && !replay_q && !resume_wait_q && !writes_busy &&
        !setup_busy && (release_count == '0) && !slot_release_valid_o;
    status_o.overflow = overflow_q;
    status_o.flush_done = flush_ended && ctrl_i.flush;
    status_o.binning_done = done && (release_count == '0) && !slot_release_valid_o;
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pbm_req_valid_o && !pbm_req_ready_i && !abort |=> pbm_req_valid_o || abort);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) pbm_rsp_valid_i |-> pbm_rsp_ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   TagWidth'(request_tag_q - response_tag_q) <= TagWidth'(8));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   setup_walk_valid && setup_walk_ready && !setup_walk.pass_end |-> triangle_request);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   resume |-> !replay_q && (response_tag_q == request_tag_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_q |-> resume_wait_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   TagWidth'(newest_tag - oldest_tag) < TagWidth'(Tags - 1));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tile_visit_valid && !abort && visit.kind != VisitPassEnd |-> visit_answer.valid);

endmodule
