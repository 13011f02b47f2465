module fsn_wout
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    localparam int unsigned RowQuads = CFG.tile_size / 2,
    localparam int unsigned QuadWidth = $clog2(CFG.tile_size) - 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tile_ready_valid_i,
    input fsn_tile_done_t tile_ready_i,
    output logic tile_ready_ready_o,
    input fsn_pass_t pass_i,
    input logic abort_i,
    input logic reload_valid_i,
    input fsn_tile_t reload_i,
    output logic reload_ready_o,
    output logic reload_done_o,
    output logic cbuf_req_valid_o,
    output fsn_cbuf_req_t cbuf_req_o,
    input logic cbuf_req_ready_i,
    input logic cbuf_rsp_valid_i,
    input fsn_cbuf_rsp_t cbuf_rsp_i,
    output logic clear_buffer_o,
    output logic [1:0] clear_target_o,
    output logic [QuadWidth-1:0] clear_row_o,
    input logic [RowQuads-1:0] clear_flags_i,
    output logic zbuf_req_valid_o,
    output fsn_zbuf_req_t zbuf_req_o,
    input logic zbuf_req_ready_i,
    input logic zbuf_rsp_valid_i,
    input fsn_zbuf_rsp_t zbuf_rsp_i,
    output logic buffer_free_valid_o,
    output logic buffer_free_o,
    output logic buffer_held_valid_o,
    output logic buffer_held_o,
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
    // write errors reach the log through the AXI master
    // verilator lint_off UNUSEDSIGNAL
    input fsn_mem_wrsp_t wr_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic wr_rsp_ready_o,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  localparam int unsigned Tile = CFG.tile_size;
  localparam int unsigned TileWidth = $clog2(Tile);
  localparam int unsigned Targets = CFG.render_targets;
  localparam int unsigned TargetWidth = (Targets > 1) ? $clog2(Targets) : 1;
  localparam int unsigned EntryWidth = $clog2(4 * Tile);
  localparam int unsigned PendingWidth = 10;
  localparam int unsigned IndexWidth = 2 * TILE_POS_W;
  localparam int unsigned SpilledByte = 11;

  typedef enum logic [3:0] {
    WOUT_IDLE,
    WOUT_INDEX,
    WOUT_SETUP,
    WOUT_ADDRESS,
    WOUT_PASS,
    WOUT_WAIT,
    WOUT_DECIDE,
    WOUT_SIGNATURE,
    WOUT_SIGNATURE_DATA,
    WOUT_NEXT,
    WOUT_HEADER,
    WOUT_HEADER_DATA,
    WOUT_DRAIN,
    WOUT_FREE
  } wout_state_e;

  wout_state_e state_q;
  logic live_q;
  fsn_tile_t tile_q;
  logic [TargetWidth-1:0] target_q;
  logic depth_q;
  logic compare_q;
  logic written_q;
  logic [IndexWidth-1:0] tile_index_q;
  logic [Targets-1:0] targets;
  logic next_target_found;
  logic [TargetWidth-1:0] next_target;
  logic spill;
  logic [TILE_POS_W-1:0] tiles_x;
  logic pass_done;
  logic [31:0] pass_crc;
  logic [31:0] crc_q;
  logic [PendingWidth-1:0] pending_q;
  logic last_tile_q;
  logic render_done_q;
  logic stored;
  logic match;
  logic fetch_idle;
  logic abort_q;
  logic held_q;

  assign targets = pass_i.target_enable[Targets-1:0];
  assign spill   = tile_q.partial;
  assign tiles_x = TILE_POS_W'((pass_i.width + (PIXEL_W + 1)'(Tile - 1)) >> TileWidth);

  // first enabled target above the current one
  always_comb begin
    next_target_found = 1'b0;
    next_target = '0;
    for (int t = Targets - 1; t >= 0; t--) begin
      if (targets[t] && ((state_q == WOUT_IDLE) || (TargetWidth'(t) > target_q))) begin
        next_target_found = 1'b1;
        next_target = TargetWidth'(t);
      end
    end
  end

  // no transfer is taken in reset or in the first cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // An abort holds until the tile under way is left, so that a tile taken in its last cycle is
  // dropped too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_i || (abort_q && (state_q != WOUT_IDLE));
    end
  end

  // surface geometry, over two cycles for the pitch product and the address sum
  fsn_target_desc_t desc;
  fsn_wout_pass_t pass_q;
  logic [PIXEL_W:0] pixel_x0;
  logic [PIXEL_W:0] pixel_y0;
  logic [PIXEL_W:0] columns_left;
  logic [PIXEL_W:0] rows_left;
  logic [1:0] bpp_shift;
  logic per_sample;
  logic [2:0] pixel_shift;
  logic [5:0] columns;
  logic [11:0] row_bytes;
  addr_t surface_base_q;
  addr_t surface_offset_q;
  addr_t signature_addr_q;
  addr_t header_addr_q;

  assign desc = pass_i.target[target_q];
  assign pixel_x0 = (PIXEL_W + 1)'(tile_q.tile_x) << TileWidth;
  assign pixel_y0 = (PIXEL_W + 1)'(tile_q.tile_y) << TileWidth;
  assign columns_left = pass_i.width - pixel_x0;
  assign rows_left = pass_i.height - pixel_y0;
  assign per_sample = spill || depth_q || desc.per_sample;

  always_comb begin
    bpp_shift = 2'd2;
    if (!depth_q && (desc.format == FMT_RGB565)) bpp_shift = 2'd1;
    if (!depth_q && (desc.format == FMT_RGBA16F)) bpp_shift = 2'd3;
  end

  assign pixel_shift = 3'(bpp_shift) + (per_sample ? 3'd2 : 3'd0);
  assign columns = (spill || (columns_left >= (PIXEL_W + 1)'(Tile))) ? 6'(Tile) : 6'(columns_left);
  assign row_bytes = 12'(columns) << pixel_shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= '0;
    end else if (state_q == WOUT_SETUP) begin
      pass_q.crc <= !spill;
      pass_q.write <= !compare_q;
      pass_q.depth <= depth_q;
      pass_q.target <= 2'(target_q);
      pass_q.buffer <= tile_q.buffer;
      pass_q.format <= depth_q ? FMT_RGBA8 : desc.format;
      pass_q.per_sample <= per_sample;
      pass_q.pixel_shift <= pixel_shift;
      pass_q.columns <= columns;
      pass_q.rows <= (spill || (rows_left >= (PIXEL_W + 1)'(Tile))) ? 6'(Tile) : 6'(rows_left);
      pass_q.row_beats <= 7'((row_bytes + 12'd15) >> 4);
      pass_q.last_bytes <= 5'(row_bytes[3:0] == '0 ? 5'd16 : 5'(row_bytes[3:0]));
      pass_q.row_step <= spill ? 20'(1 << (TileWidth + 2 + int'(bpp_shift))) : desc.pitch;
      pass_q.clear_value <= desc.clear_value;
    end else if (state_q == WOUT_ADDRESS) begin
      pass_q.row_addr <= surface_base_q + surface_offset_q;
    end else if ((state_q == WOUT_DECIDE) && stored && !match) begin
      pass_q.crc   <= 1'b0;
      pass_q.write <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == WOUT_SETUP) begin
      if (spill) begin
        surface_base_q   <= depth_q ? pass_i.depth_spill_base : desc.spill_base;
        surface_offset_q <= addr_t'(tile_index_q) << (2 * TileWidth + 2 + int'(bpp_shift));
      end else begin
        surface_base_q   <= desc.base + (addr_t'(pixel_x0) << pixel_shift);
        surface_offset_q <= addr_t'(pixel_y0) * addr_t'(desc.pitch);
      end
      signature_addr_q <= desc.signature_base + (addr_t'(tile_index_q) << 2);
      header_addr_q <= pass_i.header_base + (addr_t'(tile_index_q) << 4);
    end
  end

  // sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WOUT_IDLE;
      tile_q <= '0;
      target_q <= '0;
      depth_q <= 1'b0;
      compare_q <= 1'b0;
      written_q <= 1'b0;
      tile_index_q <= '0;
      crc_q <= '0;
    end else begin
      unique case (state_q)
        WOUT_IDLE: begin
          if (tile_ready_valid_i && tile_ready_ready_o) begin
            tile_q <= tile_ready_i.tile;
            target_q <= next_target;
            depth_q <= !next_target_found;
            compare_q <= !tile_ready_i.tile.partial && !pass_i.write_all;
            written_q <= 1'b0;
            state_q <= (!abort_q && (next_target_found || tile_ready_i.tile.partial)) ?
                WOUT_INDEX : WOUT_FREE;
          end
        end
        WOUT_INDEX: begin
          tile_index_q <= IndexWidth'(tiles_x) * IndexWidth'(tile_q.tile_y)
              + IndexWidth'(tile_q.tile_x);
          state_q <= WOUT_SETUP;
        end
        WOUT_SETUP: state_q <= WOUT_ADDRESS;
        WOUT_ADDRESS: state_q <= WOUT_PASS;
        WOUT_PASS: state_q <= abort_q ? WOUT_DRAIN : WOUT_WAIT;
        WOUT_WAIT: begin
          if (pass_done) begin
            if (pass_q.crc) crc_q <= pass_crc;
            if (abort_q) state_q <= WOUT_DRAIN;
            else if (!pass_q.write) state_q <= WOUT_DECIDE;
            else if (spill) state_q <= WOUT_NEXT;
            else state_q <= WOUT_SIGNATURE;
          end
        end
        WOUT_DECIDE: begin
          if (abort_q) state_q <= WOUT_DRAIN;
          else if (stored) state_q <= match ? WOUT_NEXT : WOUT_PASS;
        end
        WOUT_SIGNATURE: begin
          if (wr_req_ready_i) state_q <= WOUT_SIGNATURE_DATA;
        end
        WOUT_SIGNATURE_DATA: begin
          if (wr_data_ready_i) begin
            written_q <= 1'b1;
            state_q   <= WOUT_NEXT;
          end
        end
        WOUT_NEXT: begin
          if (abort_q) begin
            state_q <= WOUT_DRAIN;
          end else if (next_target_found && !depth_q) begin
            target_q <= next_target;
            state_q  <= WOUT_SETUP;
          end else if (spill && !depth_q) begin
            depth_q <= 1'b1;
            state_q <= WOUT_SETUP;
          end else begin
            state_q <= spill ? WOUT_HEADER : WOUT_FREE;
          end
        end
        WOUT_HEADER: begin
          if (wr_req_ready_i) state_q <= WOUT_HEADER_DATA;
        end
        WOUT_HEADER_DATA: begin
          if (wr_data_ready_i) state_q <= WOUT_DRAIN;
        end
        // a compare tile left by an abort can still have signature reads out
        WOUT_DRAIN: begin
          if ((pending_q == '0) && fetch_idle) state_q <= WOUT_FREE;
        end
        WOUT_FREE: begin
          state_q <= WOUT_IDLE;
        end
        default: state_q <= WOUT_IDLE;
      endcase
    end
  end

  assign tile_ready_ready_o = live_q && (state_q == WOUT_IDLE);

  // passes over a surface, tile buffer to row store to memory
  logic pass_start;
  logic [1:0][2*Tile-1:0] entry_written;
  logic [1:0] slot_free;
  logic store_we;
  logic [EntryWidth-1:0] store_waddr;
  logic [255:0] store_wdata;
  logic store_re;
  logic [EntryWidth-1:0] store_raddr;
  logic [255:0] store_rdata;
  logic fill_idle;
  logic drain_idle;
  logic fill_cbuf_valid;
  fsn_cbuf_req_t fill_cbuf;
  logic fill_cbuf_ready;
  logic fill_zbuf_valid;
  fsn_zbuf_req_t fill_zbuf;
  logic fill_zbuf_ready;
  logic drain_req_valid;
  fsn_mem_req_t drain_req;
  logic drain_data_valid;
  fsn_mem_wdata_t drain_data;

  assign pass_start = (state_q == WOUT_PASS) && !abort_q;

  fsn_wout_fill #(
      .CFG(CFG)
  ) u_fill (
      .clk_i,
      .rst_ni,
      .start_i(pass_start),
      .pass_i(pass_q),
      .d32f_i(pass_i.depth_format == DEPTH_D32F),
      .cbuf_req_valid_o(fill_cbuf_valid),
      .cbuf_req_o(fill_cbuf),
      .cbuf_req_ready_i(fill_cbuf_ready),
      .cbuf_rsp_valid_i,
      .cbuf_rsp_i,
      .zbuf_req_valid_o(fill_zbuf_valid),
      .zbuf_req_o(fill_zbuf),
      .zbuf_req_ready_i(fill_zbuf_ready),
      .zbuf_rsp_valid_i,
      .zbuf_rsp_i,
      .clear_row_o,
      .clear_flags_i,
      .entry_written_o(entry_written),
      .slot_free_i(slot_free),
      .ram_we_o(store_we),
      .ram_waddr_o(store_waddr),
      .ram_wdata_o(store_wdata),
      .idle_o(fill_idle)
  );

  assign clear_buffer_o = pass_q.buffer;
  assign clear_target_o = pass_q.target;

  // two quad rows of the surface as 16-byte beats, both pixel rows of a beat in one entry
  fsn_ram_1r1w #(
      .WIDTH(256),
      .DEPTH(4 * Tile)
  ) u_store (
      .clk_i,
      .rst_ni,
      .we_i(store_we),
      .waddr_i(store_waddr),
      .wdata_i(store_wdata),
      .wmask_i(1'b1),
      .re_i(store_re),
      .raddr_i(store_raddr),
      .rdata_o(store_rdata)
  );

  fsn_wout_drain #(
      .CFG(CFG)
  ) u_drain (
      .clk_i,
      .rst_ni,
      .start_i(pass_start),
      .pass_i(pass_q),
      .entry_written_i(entry_written),
      .slot_free_o(slot_free),
      .ram_re_o(store_re),
      .ram_raddr_o(store_raddr),
      .ram_rdata_i(store_rdata),
      .wr_req_valid_o(drain_req_valid),
      .wr_req_o(drain_req),
      .wr_req_ready_i(wr_req_ready_i && (state_q == WOUT_WAIT)),
      .wr_data_valid_o(drain_data_valid),
      .wr_data_o(drain_data),
      .wr_data_ready_i(wr_data_ready_i && (state_q == WOUT_WAIT)),
      .done_o(pass_done),
      .crc_o(pass_crc),
      .idle_o(drain_idle)
  );

  // pixel bursts, then the signature of a written target, and the header of a spill
  logic [1:0] signature_lane;

  assign signature_lane = signature_addr_q[3:2];

  always_comb begin
    wr_req_valid_o = 1'b0;
    wr_req_o = '0;
    wr_data_valid_o = 1'b0;
    wr_data_o = '0;
    unique case (state_q)
      WOUT_WAIT: begin
        wr_req_valid_o = drain_req_valid;
        wr_req_o = drain_req;
        wr_data_valid_o = drain_data_valid;
        wr_data_o = drain_data;
      end
      WOUT_SIGNATURE: begin
        wr_req_valid_o = 1'b1;
        wr_req_o = '{addr: {signature_addr_q[ADDR_W-1:4], 4'h0}, len: '0};
      end
      WOUT_SIGNATURE_DATA: begin
        wr_data_valid_o = 1'b1;
        wr_data_o.data = {4{crc_q}};
        wr_data_o.strb[4*signature_lane+:4] = 4'hf;
        wr_data_o.last = 1'b1;
      end
      WOUT_HEADER: begin
        wr_req_valid_o = 1'b1;
        wr_req_o = '{addr: header_addr_q, len: '0};
      end
      WOUT_HEADER_DATA: begin
        wr_data_valid_o = 1'b1;
        wr_data_o.data[8*SpilledByte+:8] = 8'h01;
        wr_data_o.strb[SpilledByte] = 1'b1;
        wr_data_o.last = 1'b1;
      end
      default: ;
    endcase
  end

  // responses and the end of the render
  assign wr_rsp_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      last_tile_q <= 1'b0;
      render_done_q <= 1'b0;
    end else begin
      pending_q <= pending_q + PendingWidth'(wr_req_valid_o && wr_req_ready_i)
          - PendingWidth'(wr_rsp_valid_i && wr_rsp_ready_o);
      if (state_q == WOUT_FREE && tile_q.last) last_tile_q <= 1'b1;
      render_done_q <= 1'b0;
      if (last_tile_q && (state_q == WOUT_IDLE) && (pending_q == '0)) begin
        last_tile_q   <= 1'b0;
        render_done_q <= 1'b1;
      end
    end
  end

  assign buffer_free_valid_o = (state_q == WOUT_FREE);
  assign buffer_free_o = tile_q.buffer;

  // the buffer read from, which an abort must leave intact
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (tile_ready_valid_i && tile_ready_ready_o) begin
      held_q <= 1'b1;
    end else if (state_q == WOUT_FREE) begin
      held_q <= 1'b0;
    end
  end

  assign buffer_held_valid_o = held_q;
  assign buffer_held_o = tile_q.buffer;

  // signature reads, reload and load
  logic read_idle;
  logic idle;

  fsn_wout_read #(
      .CFG(CFG)
  ) u_read (
      .clk_i,
      .rst_ni,
      .pass_i,
      .fetch_start_i((state_q == WOUT_INDEX) && compare_q),
      .fetch_wait_i(state_q == WOUT_INDEX),
      .tile_index_i(tile_index_q),
      .clear_i((state_q == WOUT_IDLE) && tile_ready_valid_i && tile_ready_ready_o),
      .target_i(target_q),
      .crc_i(crc_q),
      .stored_o(stored),
      .match_o(match),
      .fetch_idle_o(fetch_idle),
      .reload_valid_i,
      .reload_i,
      .reload_ready_o,
      .reload_done_o,
      .rd_req_valid_o,
      .rd_req_o,
      .rd_req_ready_i,
      .rd_data_valid_i,
      .rd_data_i,
      .rd_data_ready_o,
      .fill_cbuf_valid_i(fill_cbuf_valid),
      .fill_cbuf_i(fill_cbuf),
      .fill_cbuf_ready_o(fill_cbuf_ready),
      .fill_zbuf_valid_i(fill_zbuf_valid),
      .fill_zbuf_i(fill_zbuf),
      .fill_zbuf_ready_o(fill_zbuf_ready),
      .cbuf_req_valid_o,
      .cbuf_req_o,
      .cbuf_req_ready_i,
      .zbuf_req_valid_o,
      .zbuf_req_o,
      .zbuf_req_ready_i,
      .idle_o(read_idle)
  );

  assign err_valid_o = 1'b0;
  assign err_o = '0;

  always_comb begin
    events_o = '0;
    events_o.tile_written = (state_q == WOUT_FREE) && !spill && written_q;
    events_o.tile_skipped = (state_q == WOUT_DECIDE) && match && !abort_q;
  end

  // the reload flag and the load bit belong to the load engine, and entries are word aligned
  logic unused_fields;
  assign unused_fields = ^{tile_q.reload, desc.load, signature_addr_q[1:0]};

  assign idle = (state_q == WOUT_IDLE) && (pending_q == '0) && !last_tile_q && read_idle &&
      fill_idle && drain_idle;
  assign status_o = '{idle: idle, render_done: render_done_q, default: '0};

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_data_valid_o && !wr_data_ready_i |=> wr_data_valid_o && $stable(
      wr_data_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_o |-> (13'(wr_req_o.addr[11:0]) + ((13'(wr_req_o.len) + 13'd1) << 4) <= 13'd4096));
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_i |-> (pending_q != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == WOUT_WAIT) || (state_q == WOUT_PASS) || (fill_idle && drain_idle));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reload_valid_i && reload_ready_o |-> (reload_i.buffer != tile_q.buffer) || (state_q == WOUT_IDLE));

endmodule
