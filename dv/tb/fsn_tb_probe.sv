module fsn_tb_cbe_probe
  import fsn_pkg::*;
  import fsn_tb_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type retire_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CFG.lanes-1:0] retire_valid_i,
    input retire_t [CFG.lanes-1:0] retire_i,
    input logic [CFG.lanes-1:0] retire_ready_o,
    input logic tile_done_valid_i,
    input fsn_tile_done_t tile_done_i,
    input logic tile_done_ready_o
);

  longint unsigned cycle = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_ni === 1'b1) begin
      for (int lane = 0; lane < CFG.lanes; lane++) begin
        if (retire_valid_i[lane] === 1'b1 && retire_ready_o[lane] === 1'b1) begin
          tb_retire_event_t e;
          e.cycle  = cycle;
          e.lane   = lane;
          e.buffer = retire_i[lane].buffer;
          e.quad_x = retire_i[lane].quad_x;
          e.quad_y = retire_i[lane].quad_y;
          e.mask   = retire_i[lane].mask;
          for (int t = 0; t < MAX_RTS; t++)
          for (int p = 0; p < 4; p++)
          for (int c = 0; c < 4; c++)
          e.color[t][p][c] = t < CFG.render_targets ? retire_i[lane].color[t][p][c] : 16'h0;
          fsn_tb_updates::retires.push_back(e);
        end
      end
      if (tile_done_valid_i === 1'b1 && tile_done_ready_o === 1'b1) begin
        tb_tile_event_t e;
        e.cycle = cycle;
        e.tile_x = tile_done_i.tile.tile_x;
        e.tile_y = tile_done_i.tile.tile_y;
        e.buffer = tile_done_i.tile.buffer;
        e.last = tile_done_i.tile.last;
        e.partial = tile_done_i.tile.partial;
        fsn_tb_updates::tiles.push_back(e);
      end
    end
  end

endmodule

module fsn_tb_zs_probe
  import fsn_pkg::*;
  import fsn_tb_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type zs_req_t = logic,
    parameter type zs_rsp_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CFG.lanes-1:0] zs_req_valid_i,
    input zs_req_t [CFG.lanes-1:0] zs_req_i,
    input logic [CFG.lanes-1:0] zs_req_ready_o,
    input logic [CFG.lanes-1:0] zs_rsp_valid_o,
    input zs_rsp_t [CFG.lanes-1:0] zs_rsp_o,
    input logic [CFG.lanes-1:0] zs_rsp_ready_i
);

  longint unsigned cycle = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_ni === 1'b1) begin
      for (int lane = 0; lane < CFG.lanes; lane++) begin
        if (zs_req_valid_i[lane] === 1'b1 && zs_req_ready_o[lane] === 1'b1) begin
          tb_zs_event_t e;
          e.cycle = cycle;
          e.lane = lane;
          e.response = 0;
          e.op = zs_req_i[lane].op;
          e.tag_idx = zs_req_i[lane].tag.idx;
          e.tag_gen = zs_req_i[lane].tag.gen;
          e.buffer = zs_req_i[lane].buffer;
          e.quad_x = zs_req_i[lane].quad_x;
          e.quad_y = zs_req_i[lane].quad_y;
          e.mask = zs_req_i[lane].coverage;
          fsn_tb_updates::depth_events.push_back(e);
        end
        if (zs_rsp_valid_o[lane] === 1'b1 && zs_rsp_ready_i[lane] === 1'b1) begin
          tb_zs_event_t e;
          e.cycle = cycle;
          e.lane = lane;
          e.response = 1;
          e.op = zs_rsp_o[lane].retire ? ZS_RETIRE : ZS_EARLY;
          e.tag_idx = zs_rsp_o[lane].tag.idx;
          e.tag_gen = zs_rsp_o[lane].tag.gen;
          e.mask = zs_rsp_o[lane].pass;
          fsn_tb_updates::depth_events.push_back(e);
        end
      end
    end
  end

endmodule

module fsn_tb_abort_probe
  import fsn_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i
);

  longint unsigned cycle = 0;
  logic abort_q = 1'b0;

  always @(posedge clk_i) begin
    cycle   <= cycle + 1;
    abort_q <= rst_ni === 1'b1 && abort_i === 1'b1;
    if (rst_ni === 1'b1 && abort_i === 1'b1 && !abort_q) fsn_tb_updates::aborts.push_back(cycle);
  end

endmodule

// Per-tile timeline of the render side and the cycles that each unit stalls, by cause.
module fsn_tb_timeline_probe
  import fsn_pkg::*;
  import fsn_tb_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic [4:0] list_state_i,
    input logic list_rec_valid_i,
    input logic list_rec_tile_i,
    input logic list_buffer_busy_i,
    input logic list_block_beat_i,
    input logic list_block_busy_i,
    input logic list_vertex_beat_i,
    input logic list_bank_wait_i,
    input logic [3:0] fetch_state_i,
    input logic fetch_tile_valid_i,
    input logic fetch_ahead_full_i,
    input logic [4:0] reads_in_flight_i,
    input logic fetch_vertex_waiting_i,
    input logic fetch_vertex_no_room_i,
    input logic fetch_block_waiting_i,
    input logic fetch_block_no_room_i,
    input logic fetch_block_halted_i,
    input logic fetch_offer_held_i,
    input logic fetch_records_full_i,
    input logic item_valid_i,
    input logic item_ready_i,
    input fsn_ritem_e item_kind_i,
    input fsn_tile_t item_tile_i,
    input logic beat_valid_i,
    input logic beat_ready_i,
    input logic beat_quads_i,
    input fsn_ritem_e beat_kind_i,
    input logic [2:0] beat_quad_count_i,
    input fsn_tile_t beat_tile_i,
    input logic raster_issue_i,
    input logic raster_walking_i,
    input logic raster_setup_wait_i,
    input logic [CFG.lanes-1:0] alloc_blocked_i,
    input logic [CFG.lanes-1:0] early_killed_i,
    input logic [CFG.lanes-1:0] zs_req_valid_i,
    input logic [CFG.lanes-1:0] zs_req_ready_i,
    input logic [CFG.lanes-1:0] retire_valid_i,
    input logic [CFG.lanes-1:0] retire_ready_i,
    input logic [CFG.lanes-1:0] disp_valid_i,
    input logic [CFG.lanes-1:0] disp_ready_i,
    input logic tile_done_valid_i,
    input logic tile_done_ready_i,
    input fsn_tile_t tile_done_i,
    input logic tile_ready_valid_i,
    input logic tile_ready_ready_i,
    input fsn_tile_t tile_ready_i,
    input logic buffer_free_valid_i,
    input logic buffer_free_i,
    input logic [3:0] wout_state_i,
    input logic wout_stored_i,
    input logic wout_wr_valid_i,
    input logic wout_wr_ready_i,
    input logic wout_data_valid_i,
    input logic wout_data_ready_i,
    input logic wout_cbuf_valid_i,
    input logic wout_cbuf_ready_i
);

  // Encodings of the state enums of the list reader, the fetch and write-out. They are
  // given here because Verilator cannot reference an enum item across the hierarchy.
  localparam int ListTile = 1, ListReload = 2, ListReloadWait = 3, ListEntry = 5;
  localparam int ListStateDrain = 7, ListStateRead = 8, ListStateData = 9;
  localparam int ListVertex = 10, ListVertexData = 11;
  localparam int FetchTile = 1, FetchSegment = 3;
  localparam int WoutDecide = 6;

  logic list_tile_wait;
  logic list_tile_offered;
  logic list_entry_wait;
  logic list_block_wait;
  logic list_vertex_wait;
  logic list_state_wait;
  logic list_reload_wait;
  logic fetch_segment_wait;
  logic fetch_tile_ahead;
  logic fetch_tile_wait;
  logic wout_signature_wait;

  assign list_tile_wait = list_state_i == ListTile;
  assign list_tile_offered = list_tile_wait && list_rec_valid_i && list_rec_tile_i;
  assign list_entry_wait = list_state_i == ListEntry && !list_rec_valid_i;
  assign list_block_wait = list_block_busy_i && !list_block_beat_i;
  assign list_vertex_wait = list_state_i inside {ListVertex, ListVertexData};
  assign list_state_wait = list_state_i inside {ListStateDrain, ListStateRead, ListStateData};
  assign list_reload_wait = list_state_i inside {ListReload, ListReloadWait};
  assign fetch_segment_wait = fetch_state_i == FetchSegment;
  assign fetch_tile_ahead = fetch_state_i == FetchTile && fetch_tile_valid_i && fetch_ahead_full_i;
  assign fetch_tile_wait = fetch_state_i == FetchTile && !fetch_tile_valid_i;
  assign wout_signature_wait = wout_state_i == WoutDecide && !wout_stored_i;

  longint unsigned cycle = 0;
  int offered = -1;
  longint unsigned offered_cycle = 0;

  function automatic void count(string cause, logic hit);
    if (hit === 1'b1) begin
      if (!fsn_tb_updates::stalls.exists(cause)) fsn_tb_updates::stalls[cause] = 0;
      fsn_tb_updates::stalls[cause]++;
    end
  endfunction

  function automatic int find(fsn_tile_t tile);
    for (int i = fsn_tb_updates::tile_times.size() - 1; i >= 0; i--) begin
      if (fsn_tb_updates::tile_times[i].tile_x == int'(tile.tile_x) &&
          fsn_tb_updates::tile_times[i].tile_y == int'(tile.tile_y) &&
          fsn_tb_updates::tile_times[i].buffer == tile.buffer)
        return i;
    end
    return -1;
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_ni === 1'b1 && abort_i !== 1'b1) begin
      int i;

      // list reader
      if (list_tile_offered === 1'b1 && offered < 0) begin
        offered = 1;
        offered_cycle = cycle;
      end
      count("list: tile offered, both buffer pairs busy", list_tile_offered && list_buffer_busy_i);
      count("list: waiting for a tile record", list_tile_wait && !list_tile_offered);
      count("list: waiting for an entry record", list_entry_wait);
      count("list: waiting for index records", list_block_wait);
      count("list: loading a vertex span", list_vertex_wait);
      count("list: loading a vertex span, beat on hand", list_vertex_wait && list_vertex_beat_i);
      count("list: entry record waiting for the block stage", list_bank_wait_i);
      count("fetch: 16 reads in flight", reads_in_flight_i == 5'd16);
      count("fetch: 8 to 15 reads in flight",
            reads_in_flight_i >= 5'd8 && reads_in_flight_i < 5'd16);
      count("fetch: offer held", fetch_offer_held_i);
      count("fetch: segment read outstanding", fetch_segment_wait);
      count("fetch: record queue full", fetch_records_full_i);
      count("fetch: tiles ahead at the limit", fetch_tile_ahead);
      count("fetch: waiting for a header", fetch_tile_wait);
      count("fetch: vertex read queued", fetch_vertex_waiting_i);
      count("fetch: vertex read without beat room", fetch_vertex_no_room_i);
      count("fetch: block read queued", fetch_block_waiting_i);
      count("fetch: block read without room", fetch_block_no_room_i);
      count("fetch: block read halted", fetch_block_halted_i);
      count("list: state record read", list_state_wait);
      count("list: reload", list_reload_wait);
      count("list: item held by setup", item_valid_i && !item_ready_i);

      if (item_valid_i === 1'b1 && item_ready_i === 1'b1 && item_kind_i == RITEM_TILE_START) begin
        tb_tile_time_t t;
        t = '{default: 0};
        t.tile_x = item_tile_i.tile_x;
        t.tile_y = item_tile_i.tile_y;
        t.buffer = item_tile_i.buffer;
        t.list_ready = offered >= 0 ? offered_cycle : cycle;
        t.start = cycle;
        fsn_tb_updates::tile_times.push_back(t);
        offered = -1;
      end

      // rasterizer to ordering
      count("raster: beat held by ordering", beat_valid_i && !beat_ready_i);
      count("raster: no group issued while a triangle is walked",
            !raster_issue_i && raster_walking_i);
      count("raster: idle, no triangle from setup, binning included", raster_setup_wait_i);
      if (beat_valid_i === 1'b1 && beat_ready_i === 1'b1) begin
        tb_beat_event_t b;
        b.cycle = cycle;
        b.kind  = beat_kind_i;
        b.quads = beat_kind_i == RITEM_TRIANGLE ? int'(beat_quad_count_i) : 0;
        fsn_tb_updates::raster_beats.push_back(b);
      end
      if (item_valid_i === 1'b1 && item_ready_i === 1'b1 && item_kind_i == RITEM_TILE_END)
        fsn_tb_updates::setup_tile_ends.push_back(cycle);
      if (beat_valid_i === 1'b1 && beat_ready_i === 1'b1 && beat_quads_i === 1'b1) begin
        i = find(beat_tile_i);
        if (i >= 0) begin
          if (fsn_tb_updates::tile_times[i].raster_first == 0)
            fsn_tb_updates::tile_times[i].raster_first = cycle;
          fsn_tb_updates::tile_times[i].raster_last = cycle;
        end
      end
      for (int lane = 0; lane < CFG.lanes; lane++) begin
        count($sformatf("ordering: lane %0d without a tag or a free slot", lane),
              alloc_blocked_i[lane]);
        if (early_killed_i[lane] === 1'b1) fsn_tb_updates::early_kills.push_back(cycle);
        count($sformatf("depth: lane %0d request held", lane),
              zs_req_valid_i[lane] && !zs_req_ready_i[lane]);
        count($sformatf("color: lane %0d retirement held", lane),
              retire_valid_i[lane] && !retire_ready_i[lane]);
        if (disp_valid_i[lane] === 1'b1 && disp_ready_i[lane] === 1'b1) begin
          if (fsn_tb_updates::dispatch_count == 0) fsn_tb_updates::first_dispatch = cycle;
          fsn_tb_updates::dispatch_count++;
        end
        if (retire_valid_i[lane] === 1'b1 && retire_ready_i[lane] === 1'b1)
          fsn_tb_updates::last_retire = cycle;
      end

      // tile ends, write-out and release
      if (tile_done_valid_i === 1'b1 && tile_done_ready_i === 1'b1) begin
        i = find(tile_done_i);
        if (i >= 0) fsn_tb_updates::tile_times[i].retired = cycle;
      end
      count("color: finished tile held by write-out", tile_ready_valid_i && !tile_ready_ready_i);
      if (tile_ready_valid_i === 1'b1 && tile_ready_ready_i === 1'b1) begin
        i = find(tile_ready_i);
        if (i >= 0) fsn_tb_updates::tile_times[i].wout_start = cycle;
      end
      if (buffer_free_valid_i === 1'b1) begin
        for (int k = fsn_tb_updates::tile_times.size() - 1; k >= 0; k--) begin
          if (fsn_tb_updates::tile_times[k].buffer == buffer_free_i &&
              fsn_tb_updates::tile_times[k].free == 0) begin
            fsn_tb_updates::tile_times[k].free = cycle;
            break;
          end
        end
      end
      count("write-out: signature read outstanding", wout_signature_wait);
      count("write-out: burst address held", wout_wr_valid_i && !wout_wr_ready_i);
      count("write-out: write data held", wout_data_valid_i && !wout_data_ready_i);
      count("write-out: tile buffer read held", wout_cbuf_valid_i && !wout_cbuf_ready_i);
    end
  end

endmodule
