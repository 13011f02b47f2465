module tb_tsched;
  import fsn_pkg::*;

`ifdef TB_SMALL
  localparam fsn_cfg_t CFG = FSN_CFG_SMALL;
`else
  localparam fsn_cfg_t CFG = FSN_CFG_LARGE;
`endif
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned TILE = CFG.tile_size;

  localparam int unsigned MemBytes = 1 << 21;
  localparam int unsigned PoolBase = 'h10_0000;
  localparam int unsigned PoolChunks = 256;
  localparam int unsigned HeaderBase = 'h1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  fsn_pass_t pass;
  fsn_ctrl_t ctrl;
  logic buffer_free_valid;
  logic buffer_free;
  logic drained;
  logic rd_req_valid;
  fsn_mem_req_t rd_req;
  logic rd_req_ready;
  logic rd_data_valid;
  fsn_mem_rdata_t rd_data;
  logic rd_data_ready;
  logic item_valid;
  fsn_render_item_t item;
  logic item_ready;
  fsn_render_state_t [STATE_SETS-1:0] rstate;
  logic err_valid;
  fsn_err_t err;
  fsn_events_t events;
  fsn_status_t status;
  logic reload_valid;
  fsn_tile_t reload_tile;
  logic reload_ready;
  logic reload_done;

  fsn_tsched #(
      .CFG(CFG)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .pass_i(pass),
      .ctrl_i(ctrl),
      .buffer_free_valid_i(buffer_free_valid),
      .buffer_free_i(buffer_free),
      .drained_i(drained),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_o(rd_req),
      .rd_req_ready_i(rd_req_ready),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_i(rd_data),
      .rd_data_ready_o(rd_data_ready),
      .item_valid_o(item_valid),
      .item_o(item),
      .item_ready_i(item_ready),
      .reload_valid_o(reload_valid),
      .reload_o(reload_tile),
      .reload_ready_i(reload_ready),
      .reload_done_i(reload_done),
      .rstate_o(rstate),
      .err_valid_o(err_valid),
      .err_o(err),
      .events_o(events),
      .status_o(status)
  );

  // memory with in-order reads
  logic [7:0] mem[MemBytes];
  typedef struct {
    fsn_mem_req_t req;
    int unsigned  due;
    logic         error;
  } read_t;
  read_t reads[$];
  int unsigned now;
  int unsigned beat;
  int unsigned stall;
  int unsigned latency_min = 4;
  int unsigned latency_max = 30;
  int unsigned outstanding;
  int unsigned outstanding_max;
  longint unsigned outstanding_sum;
  longint unsigned busy_cycles;
  longint unsigned data_beats;

  // The first segment read of a tile ahead of the fetch that is sent while another
  // slot also reads is answered with an error once armed.
  logic error_armed = 1'b0;
  logic error_sent = 1'b0;
  logic error_returned = 1'b0;
  int unsigned error_tile_x;
  int unsigned error_tile_y;
  int unsigned error_readers;
  int unsigned late_segment_reads = 0;

  // a block read answered with an error once armed, and the items offered while the reader drains
  logic block_error_armed = 1'b0;
  int unsigned drain_offers = 0;
  always @(posedge clk) if (rst_n && dut.list_drain && item_valid) drain_offers++;

  always @(posedge clk) begin
    now <= now + 1;
    rd_req_ready <= $urandom_range(0, 99) >= stall;
    if (rst_n && rd_req_valid && rd_req_ready) begin
      automatic logic failed = 1'b0;
      if (rd_req.addr[3:0] != 0) $error("unaligned read %h", rd_req.addr);
      if (13'(rd_req.addr[11:0]) + ((13'(rd_req.len) + 1) << 4) > 13'd4096)
        $error("read crosses 4 KB");
      if (block_error_armed && dut.u_fetch.block_issue) begin
        failed = 1'b1;
        block_error_armed = 1'b0;
      end
      if (error_armed && dut.u_fetch.segment_issue && dut.u_fetch.u_chain.held_q &&
          dut.u_fetch.u_chain.request_slot_q != dut.u_fetch.u_chain.current_q &&
          $countones(
              dut.u_fetch.u_chain.reading_q
          ) >= 2) begin
        failed = 1'b1;
        error_armed = 1'b0;
        error_sent = 1'b1;
        error_tile_x = dut.u_fetch.u_chain.tile_q[dut.u_fetch.u_chain.request_slot_q].tile_x;
        error_tile_y = dut.u_fetch.u_chain.tile_q[dut.u_fetch.u_chain.request_slot_q].tile_y;
      end
      reads.push_back('{rd_req, now + $urandom_range(latency_min, latency_max), failed});
    end
    if (rst_n && dut.u_fetch.segment_issue &&
        dut.u_fetch.u_chain.chain_q[dut.u_fetch.u_chain.request_slot_q] >= 3)
      late_segment_reads++;
    if (rst_n && rd_data_valid && rd_data_ready && rd_data.last && reads[0].error) begin
      error_returned = 1'b1;
      error_readers  = $countones(dut.u_fetch.u_chain.reading_q);
    end
    // reads between the request and the last beat of data, counted over the cycles with any
    outstanding = reads.size();
    if (outstanding > outstanding_max) outstanding_max = outstanding;
    if (outstanding > 0) begin
      outstanding_sum += outstanding;
      busy_cycles++;
    end
    if (rst_n && rd_data_valid && rd_data_ready) begin
      data_beats++;
      if (rd_data.last) begin
        void'(reads.pop_front());
        beat = 0;
      end else begin
        beat++;
      end
    end
  end

  always_comb begin
    rd_data_valid = 1'b0;
    rd_data = '0;
    if (reads.size() > 0 && reads[0].due <= now) begin
      automatic addr_t addr = reads[0].req.addr + addr_t'(beat) * 16;
      rd_data_valid = 1'b1;
      for (int k = 0; k < 16; k++)
      rd_data.data[8*k+:8] = (addr + k < MemBytes) ? mem[addr+k] : 8'hee;
      rd_data.last  = (beat == int'(reads[0].req.len));
      rd_data.error = reads[0].error;
    end
  end

  // memory writers in the parameter-buffer format
  function automatic void put32(int unsigned addr, logic [31:0] value);
    for (int k = 0; k < 4; k++) mem[addr+k] = value[8*k+:8];
  endfunction

  function automatic void put16(int unsigned addr, logic [15:0] value);
    for (int k = 0; k < 2; k++) mem[addr+k] = value[8*k+:8];
  endfunction

  function automatic void put24(int unsigned addr, logic [23:0] value);
    for (int k = 0; k < 3; k++) mem[addr+k] = value[8*k+:8];
  endfunction

  typedef struct {
    int unsigned addr;
    int unsigned count;
    logic bary;
    int unsigned state;
    logic [15:0] draw_id;
    fsn_tri_t triangle[32];
  } block_t;

  block_t blocks[$];
  int unsigned state_addr[4];
  fsn_render_state_t states[4];
  int unsigned block_cursor;
  int unsigned segment_cursor;
  logic [15:0] epoch;

  function automatic fsn_snap_vertex_t random_vertex(logic bary);
    fsn_snap_vertex_t v;
    v.x = fix_t'($urandom);
    v.y = fix_t'($urandom);
    v.z = $urandom;
    v.inv_w = $urandom;
    v.bary[0] = bary ? $urandom : 32'h0;
    v.bary[1] = bary ? $urandom : 32'h0;
    return v;
  endfunction

  int unsigned separate_percent = 50;

  // Half of the blocks share the first vertex across triangles, as a fan does, and the others
  // give every triangle three records of its own, up to 96, so that records and fields fall at
  // every offset in a beat and across beats.
  function automatic void make_block(int unsigned state);
    block_t b;
    int unsigned vertices = 0;
    logic [31:0] handles[96];
    fsn_snap_vertex_t records[96];
    bit separate = $urandom_range(0, 99) < separate_percent;
    b.addr = block_cursor;
    b.count = (separate && $urandom_range(0, 1)) ? 32 : $urandom_range(1, 32);
    b.bary = $urandom_range(0, 1);
    b.state = state;
    b.draw_id = 16'($urandom);
    if (!separate) begin
      records[0] = random_vertex(b.bary);
      handles[0] = $urandom;
      vertices   = 1;
    end
    for (int i = 0; i < int'(b.count); i++) begin
      automatic int unsigned index[3];
      index[0] = 0;
      for (int k = separate ? 0 : 1; k < 3; k++) begin
        records[vertices] = random_vertex(b.bary);
        handles[vertices] = $urandom;
        index[k] = vertices;
        vertices++;
      end
      b.triangle[i] = '0;
      b.triangle[i].kind = ITEM_TRIANGLE;
      b.triangle[i].front_facing = $urandom_range(0, 1);
      b.triangle[i].clipped = b.bary;
      b.triangle[i].draw_id = b.draw_id;
      for (int k = 0; k < 3; k++) begin
        b.triangle[i].vertex[k] = records[index[k]];
        b.triangle[i].handle[k] = handles[index[k]];
        if (!b.bary) begin
          b.triangle[i].vertex[k].bary[0] = (k == 1) ? 32'h3f80_0000 : 32'h0;
          b.triangle[i].vertex[k].bary[1] = (k == 2) ? 32'h3f80_0000 : 32'h0;
        end
      end
      put32(b.addr + 16 + 4 * i, {
            6'h0,
            b.triangle[i].clipped,
            b.triangle[i].front_facing,
            1'b0,
            7'(index[2]),
            1'b0,
            7'(index[1]),
            1'b0,
            7'(index[0])
            });
    end
    put32(b.addr, (state_addr[state] - PoolBase) / 16);
    mem[b.addr+4] = 8'(b.count);
    mem[b.addr+5] = 8'(vertices);
    mem[b.addr+6] = {7'h0, b.bary};
    mem[b.addr+7] = 8'h0;
    put16(b.addr + 8, b.draw_id);
    put16(b.addr + 10, epoch);
    for (int j = 0; j < vertices; j++) begin
      automatic int unsigned base = b.addr + 144 + (b.bary ? 26 : 18) * j;
      put24(base, records[j].x);
      put24(base + 3, records[j].y);
      put32(base + 6, records[j].z);
      put32(base + 10, records[j].inv_w);
      put32(base + 14, handles[j]);
      if (b.bary) begin
        put32(base + 18, records[j].bary[0]);
        put32(base + 22, records[j].bary[1]);
      end
    end
    // the next block starts in a fresh chunk when this one would not fit
    block_cursor = (b.addr + 144 + (b.bary ? 26 : 18) * vertices + 15) / 16 * 16;
    if ((block_cursor % 4096) + 144 + 26 * 96 > 4096)
      block_cursor = (block_cursor + 4095) / 4096 * 4096;
    blocks.push_back(b);
  endfunction

  // expected stream per tile
  typedef struct {
    int unsigned block;
    int unsigned index;
  } ref_t;

  ref_t expected[int][$];
  int unsigned tiles_x, tiles_y;
  logic [15:0] first_epoch;
  logic has_work[int];
  logic spilled[int];
  int unsigned spill_percent = 0;
  int unsigned stale_percent = 17;
  int unsigned entries_max = 20;
  int unsigned chain_max;
  logic load_pass = 1'b0;
  logic partial = 1'b0;
  int unsigned visits_expected;

  // Slots past a segment's count hold leftovers: entries of real blocks, as an old list in a
  // reused pool has, and garbage pointers.
  int unsigned short_percent = 15;
  int unsigned short_segments;

  function automatic void fill_unused(int unsigned segment, int unsigned used);
    for (int s = used; s < 7; s++) begin
      automatic int unsigned b = $urandom_range(0, blocks.size() - 1);
      if ($urandom_range(0, 2) != 0) begin
        put32(segment + 8 * s, (blocks[b].addr - PoolBase) / 16);
        put32(segment + 8 * s + 4, $urandom | 32'h1);
      end else begin
        put32(segment + 8 * s, $urandom);
        put32(segment + 8 * s + 4, $urandom);
      end
    end
  endfunction

  function automatic void close_segment(int unsigned segment, int unsigned used, int unsigned next);
    fill_unused(segment, used);
    put32(segment + 56, (next - PoolBase) / 16);
    put16(segment + 60, epoch);
    mem[segment+62] = 8'(used);
    if (used < 7) short_segments++;
  endfunction

  function automatic void make_list(int unsigned tile, int unsigned entries, logic corrupt);
    int unsigned segs[$];
    int unsigned tail_count;
    int unsigned slot = 0;
    int unsigned next_block = 0;
    int unsigned header = HeaderBase + 16 * tile;
    segs.push_back(segment_cursor);
    segment_cursor += 64;
    for (int e = 0; e < int'(entries); e++) begin
      automatic int unsigned b;
      automatic logic [31:0] mask = '0;
      if (next_block >= blocks.size()) break;
      b = $urandom_range(next_block,
                         (next_block + 3 < blocks.size()) ? next_block + 3 : blocks.size() - 1);
      next_block = b + 1;
      while (mask == 0)
      mask = $urandom & ((blocks[b].count == 32) ? 32'hffff_ffff : ((32'(1) << blocks[b].count) - 1));
      // a list continued after a tail-cache miss leaves a segment short
      if (slot == 7 || (slot > 0 && $urandom_range(0, 99) < short_percent)) begin
        close_segment(segs[$], slot, segment_cursor);
        segs.push_back(segment_cursor);
        segment_cursor += 64;
        slot = 0;
      end
      // an empty slot now and then, as a resumed list has
      if ($urandom_range(0, 9) == 0 && slot < 6) begin
        put32(segs[$] + 8 * slot, 0);
        put32(segs[$] + 8 * slot + 4, 0);
        slot++;
      end
      put32(segs[$] + 8 * slot, (blocks[b].addr - PoolBase) / 16);
      put32(segs[$] + 8 * slot + 4, mask);
      slot++;
      for (int i = 0; i < 32; i++) if (mask[i]) expected[tile].push_back('{b, i});
    end
    tail_count = slot;
    if (segs.size() > chain_max) chain_max = segs.size();
    if (tail_count == 0) begin
      expected[tile] = {};
      spilled[tile]  = 1'b0;
      return;
    end
    fill_unused(segs[$], slot);
    put32(segs[$] + 56, $urandom);
    put32(segs[$] + 60, $urandom);
    put32(header, (segs[0] - PoolBase) / 16);
    put32(header + 4, (segs[$] - PoolBase) / 16);
    put16(header + 8, epoch);
    mem[header+10] = 8'(tail_count);
    mem[header+11] = {7'h0, spilled[tile]};
    has_work[tile] = 1'b1;
    if (corrupt) put32(segs[0] + 56, 32'hffff_fff0);
    if (corrupt && segs.size() == 1) put32(header, 32'h0fff_fff0);
  endfunction

  // rectangular morton order, as a sort key
  function automatic int unsigned morton(int unsigned x, int unsigned y);
    int unsigned bx = $clog2(tiles_x);
    int unsigned by = $clog2(tiles_y);
    int unsigned shared = (bx < by) ? bx : by;
    int unsigned code = 0;
    for (int k = 0; k < int'(shared); k++) begin
      code |= ((x >> k) & 1) << (2 * k);
      code |= ((y >> k) & 1) << (2 * k + 1);
    end
    for (int k = shared; k < 16; k++) begin
      if (bx > by) code |= ((x >> k) & 1) << (shared + k);
      else code |= ((y >> k) & 1) << (shared + k);
    end
    return code;
  endfunction

  // fake back end: tiles leave in order some time after their end marker
  int unsigned tiles_in_flight[$];
  logic [1:0] buffer_open;
  always @(posedge clk) begin
    buffer_free_valid <= 1'b0;
    if (tiles_in_flight.size() > 0 && $urandom_range(0, 20) == 0) begin
      buffer_free_valid <= 1'b1;
      buffer_free <= 1'(tiles_in_flight.pop_front());
    end
    drained <= (tiles_in_flight.size() == 0) && (buffer_open == '0);
    item_ready <= $urandom_range(0, 99) >= stall;
  end

  // write-out's side of the reload channel
  int unsigned reload_stall = 0;
  int unsigned reload_delay;
  logic reload_busy = 1'b0;
  logic reload_hold = 1'b0;
  fsn_tile_t reload_current;
  int reload_kind[int];
  int unsigned reloads_seen;
  int unsigned reload_waits;
  int unsigned spilled_idle_starts;

  always @(posedge clk) begin
    reload_ready <= $urandom_range(0, 99) >= reload_stall;
    reload_done  <= 1'b0;
    if (rst_n && reload_valid && !reload_ready) reload_waits++;
    if (rst_n && reload_valid && reload_ready) begin
      if (reload_busy) $error("a reload request while one is under way");
      reload_busy = 1'b1;
      reload_current = reload_tile;
      reload_delay = $urandom_range(0, 40);
    end else if (reload_busy && !reload_hold) begin
      if (reload_delay == 0) begin
        automatic int tile = int'(reload_current.tile_y) * tiles_x + int'(reload_current.tile_x);
        reload_done <= 1'b1;
        reload_busy = 1'b0;
        reload_kind[tile] = reload_current.reload ? 2 : 1;
        if (buffer_open[reload_current.buffer]) $error("tile %0d reloads into a busy buffer", tile);
        reloads_seen++;
      end else begin
        reload_delay--;
      end
    end
  end

  // checker
  int unsigned tiles_seen;
  int unsigned triangles_seen;
  int unsigned last_code;
  int current_tile;
  int unsigned position;
  logic saw_last;

  always @(posedge clk) begin
    if (rst_n && item_valid && item_ready) begin
      automatic int tile = int'(item.tile.tile_y) * tiles_x + int'(item.tile.tile_x);
      case (item.kind)
        RITEM_TILE_START: begin
          if (buffer_open[item.tile.buffer]) $error("tile %0d starts in a busy buffer", tile);
          buffer_open[item.tile.buffer] = 1'b1;
          if (tiles_seen > 0 && morton(item.tile.tile_x, item.tile.tile_y) <= last_code)
            $error("tile %0d out of morton order", tile);
          last_code = morton(item.tile.tile_x, item.tile.tile_y);
          current_tile = tile;
          position = 0;
          if (!partial && item.tile.last != (tiles_seen + 1 == tiles_x * tiles_y))
            $error("last flag wrong on tile %0d", tile);
          if (partial && !has_work[tile])
            $error("partial render visits tile %0d without work", tile);
          // a spill reload goes first, then the load operation, and the start waits for either
          begin
            automatic int kind = spilled[tile] ? 2 : (load_pass ? 1 : 0);
            if (spilled[tile] && !has_work[tile]) spilled_idle_starts++;
            automatic int got = reload_kind.exists(tile) ? reload_kind[tile] : 0;
            if (got != kind) $error("tile %0d: reload kind %0d, expected %0d", tile, got, kind);
            if (kind != 0 && reload_busy) $error("tile %0d starts before its reload is done", tile);
            if (item.tile.reload != (kind == 2)) $error("tile %0d: reload flag on its start", tile);
            reload_kind.delete(tile);
          end
        end
        RITEM_TRIANGLE: begin
          automatic ref_t r;
          automatic fsn_tri_t t = item.triangle;
          if (tile != current_tile) $error("triangle outside its tile");
          if (position >= expected[tile].size()) $error("tile %0d: extra triangle", tile);
          else begin
            automatic fsn_tri_t e;
            r = expected[tile][position];
            e = blocks[r.block].triangle[r.index];
            t.slot = '0;
            if (t !== e)
              $error(
                  "tile %0d triangle %0d (block %0d index %0d) differs:\n  %p\n  %p",
                  tile,
                  position,
                  r.block,
                  r.index,
                  t,
                  e
              );
            if (rstate[item.triangle.slot] !== states[blocks[r.block].state])
              $error(
                  "tile %0d triangle %0d: wrong state in slot %0d",
                  tile,
                  position,
                  item.triangle.slot
              );
          end
          position++;
          triangles_seen++;
        end
        RITEM_TILE_END: begin
          if (position != expected[tile].size())
            $error("tile %0d: %0d of %0d triangles", tile, position, expected[tile].size());
          tiles_seen++;
          if (item.tile.partial != partial) $error("tile %0d: partial flag on its end", tile);
          if (item.tile.last != (tiles_seen == visits_expected))
            $error("last flag wrong on the end of tile %0d", tile);
          saw_last = item.tile.last;
          buffer_open[item.tile.buffer] = 1'b0;
          tiles_in_flight.push_back(item.tile.buffer);
        end
        default: $error("unknown item kind");
      endcase
    end
  end

  int unsigned errors_logged;
  string test_name;
  always @(posedge clk) if (rst_n && err_valid) errors_logged++;

  task automatic build_pass(int unsigned w, int unsigned h, int unsigned block_count,
                            logic corrupt);
    blocks = {};
    expected.delete();
    for (int i = 0; i < MemBytes; i++) mem[i] = 8'h0;
    chain_max = 0;
    tiles_x = (w + TILE - 1) / TILE;
    tiles_y = (h + TILE - 1) / TILE;
    epoch = 16'($urandom_range(6, 60000));
    first_epoch = epoch - 16'($urandom_range(0, 4));
    has_work.delete();
    spilled.delete();
    reload_kind.delete();
    block_cursor = PoolBase;
    for (int s = 0; s < 4; s++) begin
      state_addr[s] = block_cursor;
      states[s] = fsn_render_state_t'({
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      });
      for (int k = 0; k < 56; k++) mem[block_cursor+k] = states[s][8*k+:8];
      block_cursor += 64;
    end
    for (int i = 0; i < int'(block_count); i++) make_block($urandom_range(0, 3));
    segment_cursor = (block_cursor + 4095) / 4096 * 4096;
    for (int t = 0; t < int'(tiles_x * tiles_y); t++) expected[t] = {};
    for (int t = 0; t < int'(tiles_x * tiles_y); t++) begin
      has_work[t] = 1'b0;
      spilled[t]  = $urandom_range(0, 99) < spill_percent;
      // stale headers, from an earlier epoch of this pass or from an earlier pass, and never on
      // the tile that holds the bad pointer
      if ($urandom_range(
              0, 99
          ) < stale_percent && !(corrupt && t == int'(tiles_x * tiles_y) / 2)) begin
        automatic
        logic [15:0]
        old = spilled[t] ? 16'($urandom_range(
            first_epoch, epoch - 1
        )) : 16'($urandom_range(
            1, first_epoch - 1
        ));
        if (old == epoch) old = epoch - 1;
        spilled[t] = spilled[t] && old >= first_epoch;
        put32(HeaderBase + 16 * t, 32'h1234);
        put16(HeaderBase + 16 * t + 8, old);
        // a flag of an earlier pass does not count
        mem[HeaderBase+16*t+11] = {7'h0, spilled[t] || old < first_epoch};
      end else begin
        make_list(t, $urandom_range(1, entries_max), corrupt && t == int'(tiles_x * tiles_y) / 2);
      end
    end
    pass = '0;
    for (int k = 0; k < 4; k++) pass.target[k].load = load_pass && k < 2;
    pass.target_enable = load_pass ? 4'b0011 : 4'b0001;
    pass.width = 14'(w);
    pass.height = 14'(h);
    pass.header_base = addr_t'(HeaderBase);
    ctrl = '0;
    ctrl.phase = partial ? PHASE_PARTIAL : PHASE_FINAL;
    ctrl.render_partial = partial;
    ctrl.epoch = epoch;
    ctrl.first_epoch = first_epoch;
    ctrl.pool_base = addr_t'(PoolBase);
    ctrl.pool_chunks = CHUNK_W'(PoolChunks);
  endtask

  // new state records at the old addresses, as the next epoch of a released pool writes them
  task automatic refresh_states();
    for (int s = 0; s < 4; s++) begin
      for (int k = 0; k < $bits(fsn_render_state_t) / 32 + 1; k++) states[s][32*k+:32] = $urandom;
      for (int k = 0; k < 56; k++) mem[state_addr[s]+k] = states[s][8*k+:8];
    end
  endtask

  task automatic render(string name);
    logic done_seen = 1'b0;
    int unsigned start = now;
    outstanding_max = 0;
    outstanding_sum = 0;
    busy_cycles = 0;
    data_beats = 0;
    tiles_seen = 0;
    triangles_seen = 0;
    reloads_seen = 0;
    saw_last = 1'b0;
    visits_expected = 0;
    for (int t = 0; t < int'(tiles_x * tiles_y); t++) begin
      if (!partial || has_work[t]) visits_expected++;
    end
    @(posedge clk);
    ctrl.render_start <= 1'b1;
    @(posedge clk);
    ctrl.render_start <= 1'b0;
    for (
        int i = 0; i < 400000 && !(saw_last && tiles_seen == visits_expected) && !done_seen; i++
    ) begin
      @(posedge clk);
      done_seen = status.render_done;
    end
    if (tiles_seen != visits_expected)
      $fatal(1, "%s: %0d of %0d tiles", name, tiles_seen, visits_expected);
    if (done_seen != (visits_expected == 0))
      $fatal(1, "%s: render_done from the scheduler with %0d tiles", name, visits_expected);
    for (int i = 0; i < 2000 && !status.idle; i++) @(posedge clk);
    if (!status.idle) $fatal(1, "%s: not idle", name);
    // write-out frees every buffer of a render before it reports render_done
    while (tiles_in_flight.size() > 0 || buffer_free_valid) @(posedge clk);
    $display(
        "%s: %0d tiles, %0d triangles, %0d reloads, %0d cycles, reads in flight %0d at most and %0.1f on average, read data on %0.1f%% of cycles",
        name, tiles_seen, triangles_seen, reloads_seen, now - start, outstanding_max,
        busy_cycles == 0 ? 0.0 : real'(outstanding_sum) / real'(busy_cycles),
        100.0 * real'(data_beats) / real'(now - start));
  endtask

  task automatic release_pool();
    @(posedge clk);
    ctrl.pool_release <= 1'b1;
    @(posedge clk);
    ctrl.pool_release <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    ctrl = '0;
    pass = '0;
    buffer_open = '0;
    stall = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // A segment read of a tile ahead returns an error while other slots read. The
    // tiles before it render in full, the fetch stops at that tile, and after the
    // abort the next render is checked.
    // Lists of four or more segments at latency 100 to 400, so that a slot holds two
    // segments and sends its third read only once the fetch has taken the first.
    if ($test$plusargs("long_chains")) begin
      latency_min = 100;
      latency_max = 400;
      entries_max = 50;
      build_pass(6 * TILE, 6 * TILE, 240, 1'b0);
      if (chain_max < 4) $fatal(1, "the longest list has %0d segments", chain_max);
      render($sformatf("lists of up to %0d segments", chain_max));
      release_pool();
      partial = 1'b1;
      stale_percent = 30;
      spill_percent = 30;
      reload_stall = 30;
      stall = 30;
      build_pass(7 * TILE, 5 * TILE, 240, 1'b0);
      if (chain_max < 4) $fatal(1, "the longest partial list has %0d segments", chain_max);
      render($sformatf("partial with lists of up to %0d segments and stalls", chain_max));
      release_pool();
      if (late_segment_reads == 0) $fatal(1, "no slot sent a third segment read");
      $display("%0d segment reads after the second of a list", late_segment_reads);
      if (!$value$plusargs("name=%s", test_name)) test_name = "tsched_long_chains";
      $display("PASS %s", test_name);
      $finish;
    end

    // A reset after three tiles, while three or more slots read and others wait, with
    // the memory model reset as well, then a new pass. Nothing of the old render may show.
    // A pass whose walk ends before such a cycle is rendered in full, and another pass is tried.
    if ($test$plusargs("reset_slots")) begin
      int unsigned reading;
      logic found;
      found = 1'b0;
      latency_min = 100;
      latency_max = 400;
      stale_percent = 0;
      for (int attempt = 0; attempt < 8 && !found; attempt++) begin
        build_pass(6 * TILE, 6 * TILE, 60, 1'b0);
        tiles_seen = 0;
        saw_last = 1'b0;
        visits_expected = tiles_x * tiles_y;
        @(posedge clk);
        ctrl.render_start <= 1'b1;
        @(posedge clk);
        ctrl.render_start <= 1'b0;
        for (int i = 0; i < 400000 && !found && !saw_last; i++) begin
          @(posedge clk);
          found = tiles_seen >= 3 && dut.u_fetch.u_chain.held_q &&
              dut.u_fetch.u_chain.waiting_q >= 2 && $countones(dut.u_fetch.u_chain.reading_q) >= 3;
        end
        if (!found) begin
          for (int i = 0; i < 2000 && !status.idle; i++) @(posedge clk);
          while (tiles_in_flight.size() > 0 || buffer_free_valid) @(posedge clk);
          release_pool();
        end
      end
      reading = $countones(dut.u_fetch.u_chain.reading_q);
      if (reading < 3 || tiles_seen < 3)
        $fatal(1, "no cycle after three tiles had three slots reading");
      @(negedge clk);
      rst_n = 1'b0;
      reads.delete();
      beat = 0;
      tiles_in_flight.delete();
      buffer_open = '0;
      repeat (4) @(posedge clk);
      if (dut.u_fetch.u_chain.route_count != '0 || dut.u_fetch.u_chain.reading_q != '0)
        $fatal(1, "segment reads survive the reset");
      @(negedge clk);
      rst_n = 1'b1;
      @(posedge clk);
      if (rd_req_valid) $fatal(1, "a read is offered in the first cycle after the reset");
      $display("reset with %0d slots reading after %0d tiles", reading, tiles_seen);
      build_pass(5 * TILE, 4 * TILE, 40, 1'b0);
      render("after a reset with the slots full");
      release_pool();
      if (!$value$plusargs("name=%s", test_name)) test_name = "tsched_reset_slots";
      $display("PASS %s", test_name);
      $finish;
    end

    // The AXI master's read port has no abort input and holds its client to an offer
    // that waits for ready. An abort that meets a segment read waiting for ready must
    // therefore leave the read on offer until it is taken.
    if ($test$plusargs("abort_offer")) begin
      logic withdrawn;
      logic found;
      withdrawn = 1'b0;
      found = 1'b0;
      latency_min = 100;
      latency_max = 400;
      stale_percent = 0;
      build_pass(6 * TILE, 6 * TILE, 60, 1'b0);
      tiles_seen = 0;
      @(posedge clk);
      ctrl.render_start <= 1'b1;
      @(posedge clk);
      ctrl.render_start <= 1'b0;
      repeat (3000) @(posedge clk);
      stall = 50;
      for (int i = 0; i < 20000 && !found; i++) begin
        @(posedge clk);
        found = rd_req_valid && !rd_req_ready && rd_req == dut.fetch_req &&
            dut.u_fetch.segment_ok && dut.fetch_req_kind == 2'd0;
      end
      if (!found) $fatal(1, "no segment read waited for ready");
      ctrl.abort <= 1'b1;
      @(posedge clk);
      withdrawn = !rd_req_valid;
      stall = 0;
      for (int i = 0; i < 10000 && !status.idle; i++) @(posedge clk);
      if (!status.idle) $fatal(1, "not idle after the abort");
      ctrl.abort <= 1'b0;
      while (tiles_in_flight.size() > 0) @(posedge clk);
      buffer_open = '0;
      release_pool();
      if (withdrawn) $fatal(1, "a segment read that waited for ready was withdrawn by the abort");
      build_pass(4 * TILE, 4 * TILE, 40, 1'b0);
      render("after an abort that met a waiting segment read");
      release_pool();
      if (!$value$plusargs("name=%s", test_name)) test_name = "tsched_abort_offer";
      $display("PASS %s", test_name);
      $finish;
    end

    // A block read fails while setup holds triangles of the entries before it on offer. The
    // reader drains without withdrawing them, and the next render is checked.
    if ($test$plusargs("block_error")) begin
      int unsigned cut;
      latency_min   = 20;
      latency_max   = 80;
      stale_percent = 0;
      for (cut = 0; cut < 10; cut++) begin
        build_pass(4 * TILE, 4 * TILE, 40, 1'b0);
        tiles_seen = 0;
        triangles_seen = 0;
        visits_expected = tiles_x * tiles_y;
        @(posedge clk);
        ctrl.render_start <= 1'b1;
        @(posedge clk);
        ctrl.render_start <= 1'b0;
        for (int i = 0; i < 100000 && triangles_seen < 20 + 37 * cut; i++) @(posedge clk);
        stall = 90;
        block_error_armed = 1'b1;
        for (int i = 0; i < 100000 && !dut.list_drain; i++) @(posedge clk);
        if (!dut.list_drain) $fatal(1, "the reader did not drain after a failed block read");
        repeat (20) @(posedge clk);
        ctrl.abort <= 1'b1;
        stall = 0;
        for (int i = 0; i < 10000 && !status.idle; i++) @(posedge clk);
        if (!status.idle) $fatal(1, "not idle after the abort that follows a block error");
        ctrl.abort <= 1'b0;
        while (tiles_in_flight.size() > 0) @(posedge clk);
        buffer_open = '0;
        release_pool();
        build_pass(2 * TILE, 2 * TILE, 20, 1'b0);
        render($sformatf("after a block error with items on offer, cut %0d", cut));
        release_pool();
      end
      if (drain_offers == 0) $fatal(1, "no item was on offer while the reader drained");
      $display("%0d cycles with an item on offer while the reader drained", drain_offers);
      if (!$value$plusargs("name=%s", test_name)) test_name = "tsched_block_error";
      $display("PASS %s", test_name);
      $finish;
    end

    if ($test$plusargs("segment_error")) begin
      int unsigned earlier;
      earlier = 0;
      latency_min = 100;
      latency_max = 400;
      stale_percent = 0;
      build_pass(6 * TILE, 6 * TILE, 60, 1'b0);
      tiles_seen  = 0;
      error_armed = 1'b1;
      @(posedge clk);
      ctrl.render_start <= 1'b1;
      @(posedge clk);
      ctrl.render_start <= 1'b0;
      for (int i = 0; i < 100000 && !dut.list_drain; i++) @(posedge clk);
      if (!error_sent) $fatal(1, "no segment read of a tile ahead met another read in flight");
      if (!error_returned) $fatal(1, "the failed segment read never returned");
      if (error_readers < 2)
        $fatal(1, "the failed segment returned with %0d slots reading", error_readers);
      if (!dut.list_drain) $fatal(1, "the render did not stop after the failed segment read");
      if (dut.u_fetch.tile_q.tile_x != error_tile_x || dut.u_fetch.tile_q.tile_y != error_tile_y)
        $fatal(
            1,
            "the fetch stopped at tile (%0d, %0d), the failed segment is of (%0d, %0d)",
            dut.u_fetch.tile_q.tile_x,
            dut.u_fetch.tile_q.tile_y,
            error_tile_x,
            error_tile_y
        );
      for (int t = 0; t < int'(tiles_x * tiles_y); t++)
      if (morton(t % tiles_x, t / tiles_x) < morton(error_tile_x, error_tile_y)) earlier++;
      // the list reader ends the tiles ahead of the fault before it reads the fault
      repeat (100) @(posedge clk);
      if (tiles_seen != earlier)
        $fatal(1, "%0d tiles ended before the failed one, %0d expected", tiles_seen, earlier);
      ctrl.abort <= 1'b1;
      for (int i = 0; i < 10000 && !status.idle; i++) @(posedge clk);
      if (!status.idle) $fatal(1, "not idle after the abort that follows a segment error");
      ctrl.abort <= 1'b0;
      while (tiles_in_flight.size() > 0) @(posedge clk);
      buffer_open = '0;
      release_pool();
      $display("segment error on tile (%0d, %0d) with %0d slots reading, %0d tiles before it",
               error_tile_x, error_tile_y, error_readers, earlier);
      build_pass(4 * TILE, 4 * TILE, 40, 1'b0);
      render("after a segment error on a tile ahead");
      release_pool();
      if (!$value$plusargs("name=%s", test_name)) test_name = "tsched_segment_error";
      $display("PASS %s", test_name);
      $finish;
    end

    short_segments = 0;
    build_pass(3 * TILE, 2 * TILE, 40, 1'b0);
    if (short_segments == 0) $fatal(1, "no list has a short segment");
    render("3x2 tiles");
    release_pool();
    stall = 30;
    build_pass(7 * TILE - 3, 3 * TILE + 1, 60, 1'b0);
    render("7x4 tiles with stalls");
    release_pool();
    stall = 0;
    build_pass(1, 1, 5, 1'b0);
    render("1x1 pixel");
    release_pool();
    build_pass(20 * TILE, 2 * TILE, 30, 1'b0);
    render("20x2 tiles");
    release_pool();

    // partial renders walk the tiles with work, reloading the spilled ones
    partial = 1'b1;
    stale_percent = 40;
    build_pass(6 * TILE, 5 * TILE, 40, 1'b0);
    render("partial walk");
    release_pool();
    spill_percent = 40;
    reload_stall  = 60;
    build_pass(8 * TILE, 4 * TILE - 5, 40, 1'b0);
    reload_waits = 0;
    render("partial with spilled tiles");
    release_pool();
    stall = 30;
    build_pass(5 * TILE, 7 * TILE, 40, 1'b0);
    render("partial with spilled tiles and stalls");
    // a few reloads a pass, each offered while ready is low in 60% of cycles
    if (reload_waits == 0) $fatal(1, "no reload request met backpressure");
    release_pool();
    stall = 0;
    load_pass = 1'b1;
    build_pass(4 * TILE, 4 * TILE, 30, 1'b0);
    render("partial with the load operation");
    release_pool();
    load_pass = 1'b0;
    stale_percent = 100;
    build_pass(3 * TILE, 3 * TILE, 10, 1'b0);
    render("partial without work");
    release_pool();

    // the final render visits every tile, and a spilled one even without work
    partial = 1'b0;
    stale_percent = 50;
    build_pass(6 * TILE, 6 * TILE, 40, 1'b0);
    spilled_idle_starts = 0;
    render("final with spilled tiles");
    if (spilled_idle_starts == 0) $fatal(1, "no spilled tile without work was rendered");
    release_pool();
    load_pass = 1'b1;
    reload_stall = 0;
    build_pass(5 * TILE, 3 * TILE, 40, 1'b0);
    render("final with spilled tiles and the load operation");
    release_pool();
    load_pass = 1'b0;
    spill_percent = 0;
    stale_percent = 17;

    // at memory latency 100 to 400 the fetch keeps many reads in flight, on fan blocks
    latency_min = 100;
    latency_max = 400;
    separate_percent = 0;
    build_pass(8 * TILE, 8 * TILE, 60, 1'b0);
    render("latency 100 to 400");
    separate_percent = 50;
    if (outstanding_max < 12 || real'(outstanding_sum) / real'(busy_cycles) < 6.0)
      $fatal(
          1,
          "reads in flight: %0d at most, %0.1f on average",
          outstanding_max,
          real'(outstanding_sum) / real'(busy_cycles)
      );
    release_pool();
    stall = 30;
    partial = 1'b1;
    spill_percent = 30;
    reload_stall = 30;
    build_pass(6 * TILE, 6 * TILE, 60, 1'b0);
    render("partial at latency 100 to 400 with stalls");
    release_pool();
    stall = 0;
    partial = 1'b0;
    spill_percent = 0;
    reload_stall = 0;
    latency_min = 4;
    latency_max = 30;

    // a pool release drops the cached state records, so new ones at the same place are read
    build_pass(4 * TILE, 4 * TILE, 40, 1'b0);
    render("state records");
    refresh_states();
    release_pool();
    render("state records after a pool release");
    release_pool();

    // a pointer outside the pool ends the render with a logged error
    build_pass(4 * TILE, 4 * TILE, 30, 1'b1);
    errors_logged = 0;
    tiles_seen = 0;
    @(posedge clk);
    ctrl.render_start <= 1'b1;
    @(posedge clk);
    ctrl.render_start <= 1'b0;
    for (int i = 0; i < 100000 && errors_logged == 0; i++) @(posedge clk);
    if (errors_logged != 1 || !(err.code inside {ERR_POINTER, ERR_CHAIN}))
      $fatal(1, "bad pointer not reported");
    ctrl.abort <= 1'b1;
    for (int i = 0; i < 10000 && !status.idle; i++) @(posedge clk);
    if (!status.idle) $fatal(1, "not idle after the pointer error");
    ctrl.abort <= 1'b0;
    while (tiles_in_flight.size() > 0) @(posedge clk);
    buffer_open = '0;

    // and the next render runs normally
    build_pass(2 * TILE, 2 * TILE, 20, 1'b0);
    render("after the error");
    release_pool();

    // an abort during a reload, once the fetch has read the whole walk and gone idle
    if ($test$plusargs("abort_reload")) begin
      partial = 1'b1;
      stale_percent = 0;
      spill_percent = 100;
      build_pass(TILE, TILE, 4, 1'b0);
      reload_hold = 1'b1;
      tiles_seen  = 0;
      @(posedge clk);
      ctrl.render_start <= 1'b1;
      @(posedge clk);
      ctrl.render_start <= 1'b0;
      for (int i = 0; i < 10000 && !reload_busy; i++) @(posedge clk);
      if (!reload_busy) $fatal(1, "no reload before the abort");
      repeat (2000) @(posedge clk);
      ctrl.abort <= 1'b1;
      repeat (100) @(posedge clk);
      reload_hold = 1'b0;
      for (int i = 0; i < 10000 && !status.idle; i++) @(posedge clk);
      if (!status.idle) $fatal(1, "not idle after an abort during a reload");
      ctrl.abort <= 1'b0;
      if (tiles_seen != 0) $fatal(1, "%0d tiles rendered behind an unfinished reload", tiles_seen);
      release_pool();
      partial = 1'b0;
      spill_percent = 0;
      stale_percent = 17;
      build_pass(2 * TILE, 2 * TILE, 20, 1'b0);
      render("after the abort during a reload");
      release_pool();

      // aborts at several points of a list read with reads in flight, each followed by a
      // checked render, so that no beat of the aborted render is taken by the next one
      latency_min = 20;
      latency_max = 80;
      for (int cut = 0; cut < 12; cut++) begin
        build_pass(4 * TILE, 4 * TILE, 40, 1'b0);
        tiles_seen = 0;
        @(posedge clk);
        ctrl.render_start <= 1'b1;
        @(posedge clk);
        ctrl.render_start <= 1'b0;
        repeat (150 + 61 * cut) @(posedge clk);
        // on odd cuts the abort follows a vertex read at once, so that read is the last in flight
        if (cut % 2 == 1) begin
          for (
              int i = 0;
              i < 5000 && !(dut.fetch_req_valid && dut.fetch_req_ready && dut.fetch_req_kind == 2'd2);
              i++
          )
          @(posedge clk);
        end
        ctrl.abort <= 1'b1;
        for (int i = 0; i < 10000 && !status.idle; i++) @(posedge clk);
        if (!status.idle)
          $fatal(1, "not idle after an abort at cycle %0d of a list read", 150 + 61 * cut);
        ctrl.abort <= 1'b0;
        while (tiles_in_flight.size() > 0) @(posedge clk);
        buffer_open = '0;
        release_pool();
        build_pass(2 * TILE, 2 * TILE, 20, 1'b0);
        render($sformatf("after an abort at cycle %0d of a list read", 150 + 61 * cut));
        release_pool();
      end
    end
    if (!$value$plusargs("name=%s", test_name))
      test_name = LANES == 1 ? "tsched_small" : "tsched_large";
    $display("PASS %s", test_name);
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
