module fsn_wout
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    localparam int unsigned RTS = CFG.render_targets,
    localparam int unsigned TILE = CFG.tile_size,
    localparam int unsigned TILE_W = $clog2(CFG.tile_size)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tile_ready_valid_i,
    input fsn_tile_done_t tile_ready_i,
    output logic tile_ready_ready_o,
    input fsn_pass_t pass_i,
    output logic cbuf_req_valid_o,
    output fsn_cbuf_req_t cbuf_req_o,
    input logic cbuf_req_ready_i,
    input logic cbuf_rsp_valid_i,
    input fsn_cbuf_rsp_t cbuf_rsp_i,
    output logic zbuf_req_valid_o,
    // spill, reload and response errors are not built, so these inputs are unread
    // verilator lint_off UNUSEDSIGNAL
    output fsn_zbuf_req_t zbuf_req_o,
    input logic zbuf_req_ready_i,
    input logic zbuf_rsp_valid_i,
    input fsn_zbuf_rsp_t zbuf_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic buffer_free_valid_o,
    output logic buffer_free_o,
    // verilator lint_off UNUSEDSIGNAL
    output logic rd_req_valid_o,
    output fsn_mem_req_t rd_req_o,
    input logic rd_req_ready_i,
    input logic rd_data_valid_i,
    input fsn_mem_rdata_t rd_data_i,
    output logic rd_data_ready_o,
    // verilator lint_on UNUSEDSIGNAL
    output logic wr_req_valid_o,
    output fsn_mem_req_t wr_req_o,
    input logic wr_req_ready_i,
    output logic wr_data_valid_o,
    output fsn_mem_wdata_t wr_data_o,
    input logic wr_data_ready_i,
    input logic wr_rsp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input fsn_mem_wrsp_t wr_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic wr_rsp_ready_o,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  localparam int unsigned QuadWidth = TILE_W - 1;
  localparam int unsigned RowQuads = CFG.tile_size / 2;
  localparam int unsigned TargetWidth = (RTS > 1) ? $clog2(RTS) : 1;
  localparam int unsigned BeatsMax = TILE;
  localparam int unsigned BeatWidth = $clog2(BeatsMax + 1);
  localparam int unsigned PendingWidth = 10;

  typedef enum logic [2:0] {
    WOUT_IDLE,
    WOUT_TARGET,
    WOUT_READ,
    WOUT_REQUEST,
    WOUT_DATA,
    WOUT_FREE
  } wout_state_e;

  wout_state_e state_q;
  // the reload and partial flags matter once spills are built
  // verilator lint_off UNUSEDSIGNAL
  fsn_tile_t tile_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [TargetWidth-1:0] target_q;
  logic [QuadWidth-1:0] quad_row_q;
  logic [QuadWidth:0] read_count_q;
  logic [QuadWidth-1:0] read_column_q;
  logic [QuadWidth:0] rsp_count_q;
  logic row_q;
  logic second_q;
  logic [BeatWidth-1:0] beat_q;

  // two pixel rows of the quad row, a 16-byte beat per pixel for per-sample targets
  logic [1:0][TILE-1:0][127:0] samples_q;
  logic [1:0][TILE-1:0][31:0] resolved_q;

  logic [PIXEL_W:0] pixel_x0;
  logic [PIXEL_W:0] pixel_y;
  logic [PIXEL_W:0] columns;
  logic row_inside;
  logic per_sample;
  logic [BeatWidth-1:0] beats;
  addr_t row_addr;
  addr_t beat_addr;
  logic [12:0] first_part_bytes;
  logic [BeatWidth-1:0] first_part_beats;
  logic split;
  logic [BeatWidth-1:0] part_first_beat;
  logic [BeatWidth-1:0] part_beats;
  logic [PendingWidth-1:0] pending_q;
  logic last_tile_q;
  logic render_done_q;
  logic [RTS-1:0] targets;
  logic next_target_found;
  logic [TargetWidth-1:0] next_target;
  logic geometry_valid_q;
  logic row_inside_q;
  logic per_sample_q;
  logic split_q;
  logic [PIXEL_W:0] columns_q;
  logic [BeatWidth-1:0] part_first_beat_q;
  logic [BeatWidth-1:0] part_beats_q;
  addr_t beat_addr_q;

  assign targets = pass_i.target_enable[RTS-1:0];

  // first enabled target above the current one
  always_comb begin
    next_target_found = 1'b0;
    next_target = '0;
    for (int t = RTS - 1; t >= 0; t--) begin
      if (targets[t] && ((state_q == WOUT_IDLE) || (TargetWidth'(t) > target_q))) begin
        next_target_found = 1'b1;
        next_target = TargetWidth'(t);
      end
    end
  end

  // row geometry
  assign pixel_x0 = (PIXEL_W + 1)'(tile_q.tile_x) << TILE_W;
  assign pixel_y = ((PIXEL_W + 1)'(tile_q.tile_y) << TILE_W) + (PIXEL_W + 1)'({quad_row_q, row_q});
  assign columns = ((pass_i.width - pixel_x0) < (PIXEL_W + 1)'(TILE)) ? (pass_i.width - pixel_x0)
                                                                       : (PIXEL_W + 1)'(TILE);
  assign row_inside = pixel_y < pass_i.height;
  assign per_sample = pass_i.target[target_q].per_sample;
  assign beats = per_sample ? BeatWidth'(columns) : BeatWidth'((columns + (PIXEL_W + 1)'(3)) >> 2);
  assign row_addr = pass_i.target[target_q].base + addr_t'(pixel_y) * addr_t'(pass_i.target[target_q].pitch)
      + (per_sample ? (addr_t'(pixel_x0) << 4) : (addr_t'(pixel_x0) << 2));

  // a row that crosses 4 KB goes out as two bursts
  assign first_part_bytes = 13'd4096 - 13'(row_addr[11:0]);
  assign first_part_beats = BeatWidth'(first_part_bytes >> 4);
  assign split = (13'(beats) << 4) > first_part_bytes;
  assign part_first_beat = second_q ? first_part_beats : '0;
  assign part_beats = split ? (second_q ? beats - first_part_beats : first_part_beats) : beats;
  assign beat_addr = row_addr + (addr_t'(part_first_beat) << 4);

  // The row geometry is registered, so a burst is offered from the second
  // cycle of WOUT_REQUEST on. The pitch product and the 4 KB split took too
  // long to reach the write ports in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      geometry_valid_q <= 1'b0;
    end else begin
      geometry_valid_q <= (state_q == WOUT_REQUEST) && !(geometry_valid_q && !row_inside_q)
          && !(wr_req_valid_o && wr_req_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    row_inside_q <= row_inside;
    per_sample_q <= per_sample;
    split_q <= split;
    columns_q <= columns;
    part_first_beat_q <= part_first_beat;
    part_beats_q <= part_beats;
    beat_addr_q <= beat_addr;
  end

  // sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WOUT_IDLE;
      tile_q <= '0;
      target_q <= '0;
      quad_row_q <= '0;
      read_count_q <= '0;
      row_q <= 1'b0;
      second_q <= 1'b0;
      beat_q <= '0;
    end else begin
      unique case (state_q)
        WOUT_IDLE: begin
          if (tile_ready_valid_i) begin
            tile_q   <= tile_ready_i.tile;
            state_q  <= next_target_found ? WOUT_TARGET : WOUT_FREE;
            target_q <= next_target;
          end
        end
        WOUT_TARGET: begin
          quad_row_q <= '0;
          read_count_q <= '0;
          state_q <= WOUT_READ;
        end
        WOUT_READ: begin
          if (cbuf_req_valid_o && cbuf_req_ready_i) read_count_q <= read_count_q + 1'b1;
          if ((rsp_count_q == (QuadWidth + 1)'(RowQuads - 1)) && cbuf_rsp_valid_i) begin
            row_q <= 1'b0;
            second_q <= 1'b0;
            state_q <= WOUT_REQUEST;
          end
        end
        WOUT_REQUEST: begin
          if (geometry_valid_q && !row_inside_q) begin
            state_q <= WOUT_FREE;
          end else if (wr_req_valid_o && wr_req_ready_i) begin
            beat_q  <= '0;
            state_q <= WOUT_DATA;
          end
        end
        WOUT_DATA: begin
          if (wr_data_valid_o && wr_data_ready_i) begin
            beat_q <= beat_q + 1'b1;
            if (wr_data_o.last) begin
              if (split_q && !second_q) begin
                second_q <= 1'b1;
                state_q  <= WOUT_REQUEST;
              end else if (!row_q) begin
                row_q <= 1'b1;
                second_q <= 1'b0;
                state_q <= WOUT_REQUEST;
              end else if (quad_row_q != QuadWidth'(RowQuads - 1)) begin
                quad_row_q <= quad_row_q + 1'b1;
                read_count_q <= '0;
                state_q <= WOUT_READ;
              end else if (next_target_found) begin
                target_q <= next_target;
                state_q  <= WOUT_TARGET;
              end else begin
                state_q <= WOUT_FREE;
              end
            end
          end
        end
        WOUT_FREE: begin
          state_q <= WOUT_IDLE;
        end
        default: state_q <= WOUT_IDLE;
      endcase

      // rows below the target end the target early
      if ((state_q == WOUT_REQUEST) && geometry_valid_q && !row_inside_q) begin
        if (next_target_found) begin
          target_q <= next_target;
          state_q  <= WOUT_TARGET;
        end else begin
          state_q <= WOUT_FREE;
        end
      end
    end
  end

  assign tile_ready_ready_o = (state_q == WOUT_IDLE);

  // tile buffer reads, one quad a cycle
  assign cbuf_req_valid_o = (state_q == WOUT_READ) && (read_count_q < (QuadWidth + 1)'(RowQuads));
  assign cbuf_req_o = '{
          write: 1'b0,
          buffer: tile_q.buffer,
          target: 2'(target_q),
          word: 8'({quad_row_q, read_count_q[QuadWidth-1:0]}),
          data: '0
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_column_q <= '0;
      rsp_count_q <= '0;
      samples_q <= '0;
      resolved_q <= '0;
    end else begin
      if (cbuf_req_valid_o && cbuf_req_ready_i) read_column_q <= read_count_q[QuadWidth-1:0];
      if (state_q != WOUT_READ) begin
        rsp_count_q <= '0;
      end else if (cbuf_rsp_valid_i) begin
        rsp_count_q <= rsp_count_q + 1'b1;
      end
      if (cbuf_rsp_valid_i) begin
        for (int dy = 0; dy < 2; dy++) begin
          for (int dx = 0; dx < 2; dx++) begin
            samples_q[dy][2*read_column_q+dx]  <= cbuf_rsp_i.data[128*(2*dy+dx)+:128];
            resolved_q[dy][2*read_column_q+dx] <= resolve8(cbuf_rsp_i.data[128*(2*dy+dx)+:128]);
          end
        end
      end
    end
  end

  // write bursts
  assign wr_req_valid_o = (state_q == WOUT_REQUEST) && geometry_valid_q && row_inside_q;
  assign wr_req_o = '{addr: beat_addr_q, len: BURST_LEN_W'(part_beats_q - 1'b1)};

  logic [BeatWidth-1:0] beat_index;

  assign beat_index = part_first_beat_q + beat_q;

  always_comb begin
    wr_data_o = '0;
    wr_data_o.last = (beat_q == part_beats_q - 1'b1);
    if (per_sample_q) begin
      wr_data_o.data = samples_q[row_q][beat_index[TILE_W-1:0]];
      wr_data_o.strb = '1;
    end else begin
      for (int k = 0; k < 4; k++) begin
        automatic logic [PIXEL_W:0] column = (PIXEL_W + 1)'(4 * int'(beat_index) + k);
        wr_data_o.data[32*k+:32] = resolved_q[row_q][column[TILE_W-1:0]];
        wr_data_o.strb[4*k+:4]   = (column < columns_q) ? 4'hf : 4'h0;
      end
    end
  end

  assign wr_data_valid_o = (state_q == WOUT_DATA);

  // responses and the end of the render
  assign wr_rsp_ready_o  = 1'b1;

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

  // reload and spill are not built, so the read port and depth port stay quiet
  assign rd_req_valid_o = 1'b0;
  assign rd_req_o = '0;
  assign rd_data_ready_o = 1'b1;
  assign zbuf_req_valid_o = 1'b0;
  assign zbuf_req_o = '0;
  assign err_valid_o = 1'b0;
  assign err_o = '0;

  always_comb begin
    events_o = '0;
    events_o.tile_written = (state_q == WOUT_FREE);
  end

  assign status_o = '{
          idle: (state_q == WOUT_IDLE) && (pending_q == '0) && !last_tile_q,
          render_done: render_done_q,
          default: '0
      };

  // rounded mean of four RGBA8 samples
  function automatic logic [31:0] resolve8(logic [127:0] pixel);
    logic [31:0] result;
    for (int c = 0; c < 4; c++) begin
      automatic
      logic [9:0]
      sum = 10'(pixel[8*c+:8]) + 10'(pixel[32+8*c+:8]) + 10'(pixel[64+8*c+:8])
          + 10'(pixel[96+8*c+:8]) + 10'd2;
      result[8*c+:8] = 8'(sum >> 2);
    end
    return result;
  endfunction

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

endmodule
