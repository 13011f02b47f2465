module fsn_pbm
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pbm_req_valid_i,
    input fsn_bin_req_t pbm_req_i,
    output logic pbm_req_ready_o,
    output logic pbm_rsp_valid_o,
    output fsn_pbm_rsp_t pbm_rsp_o,
    input logic pbm_rsp_ready_i,
    input fsn_state_t [STATE_SETS-1:0] state_i,
    input logic slot_fill_valid_i,
    input slot_t slot_fill_i,
    // the pass descriptor is not needed here and stays for the common port list
    // verilator lint_off UNUSEDSIGNAL
    input fsn_pass_t pass_i,
    // verilator lint_on UNUSEDSIGNAL
    input fsn_ctrl_t ctrl_i,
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

  localparam int unsigned VertexWidth = PB_VERTEX_W;
  localparam int unsigned BlockTriangles = 32;
  localparam int unsigned ChunkSegments = CHUNK_BYTES / 64;
  localparam int unsigned IndexBytes = PB_VERTEX_OFFSET;
  localparam int unsigned BeatAddrWidth = ADDR_W - 4;
  localparam logic [1:0] JobVertex = 2'd0;
  localparam logic [1:0] JobState = 2'd1;
  localparam logic [1:0] JobClose = 2'd2;

  typedef logic [VertexWidth-1:0] vertex_t;

  typedef struct packed {
    logic [1:0] kind;
    logic [35:0] addr;
    logic [VertexWidth-1:0] payload;
    logic bary;
    logic bank;
    logic [5:0] count;
  } job_t;

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_DECIDE,
    STEP_FLUSH,
    STEP_RESPOND
  } step_e;

  // request stage
  step_e step_q;
  fsn_bin_req_t req_q;
  fsn_render_state_t render_q;
  logic [2:0][2:0] same_q;
  logic [2:0][2:0] same_in;
  vertex_t [2:0] ahead;
  vertex_t [2:0] vertex_in;
  vertex_t [2:0] vertex_q;
  logic plain_in;
  logic plain_q;
  logic accept;

  // allocator
  logic start;
  fsn_phase_e phase_q;
  logic [CHUNK_W:0] next_chunk_q;
  logic [CHUNK_W:0] free_chunks;
  logic block_has_q;
  logic [CHUNK_W-1:0] block_chunk_q;
  logic [12:0] block_end_q;
  logic segment_has_q;
  logic [CHUNK_W-1:0] segment_chunk_q;
  logic [6:0] segment_next_q;
  logic fail_q;
  logic admitted_q;

  // open block and state record
  logic open_q;
  logic [31:0] open_base_q;
  slot_t open_slot_q;
  draw_id_t open_draw_q;
  logic open_bary_q;
  logic [5:0] open_triangles_q;
  logic [6:0] open_vertices_q;
  logic bank_q;
  logic [1:0] bank_busy_q;
  logic record_valid_q;
  logic record_stale_q;
  logic record_current;
  slot_t record_slot_q;
  logic [31:0] record_pointer_q;
  vertex_t [2:0] previous_q;
  logic [2:0][6:0] previous_index_q;
  logic previous_valid_q;
  logic [1:0][BlockTriangles-1:0][31:0] index_q;

  // decision
  logic [2:0] duplicate;
  logic [2:0][6:0] vertex_index;
  logic [1:0] new_count;
  logic [5:0] stride;
  logic [12:0] grown_end;
  logic same_block;
  logic need_record;
  logic [8:0] position;
  logic [1:0] chunks_needed;
  logic [CHUNK_W-1:0] record_chunk;
  logic [CHUNK_W-1:0] new_block_chunk;
  logic [7:0] record_at;
  logic [8:0] block_at;
  logic segment_left;
  logic triangle_ok;
  logic segment_ok;
  logic decide_stall;
  logic [CHUNK_W:0] needed;

  // job queue, up to five pushes a cycle
  localparam int unsigned JobDepth = 8;
  localparam int unsigned JobPtrWidth = $clog2(JobDepth);
  job_t [JobDepth-1:0] job_queue_q;
  logic [JobPtrWidth-1:0] job_head_q;
  logic [JobPtrWidth:0] job_count_q;
  job_t [4:0] push_job;
  logic [4:0] push_valid;
  logic [2:0] push_count;
  logic fifo_job_valid;
  job_t fifo_job;
  logic fifo_job_ready;
  logic push_now;
  logic [511:0] record_data_q;
  logic record_busy_q;
  logic record_done;

  logic rsp_push;
  fsn_pbm_rsp_t rsp;
  logic rsp_ready;
  logic [$clog2(3)-1:0] rsp_count;

  logic pack_index_bank;
  logic [2:0] pack_index_beat;
  logic bank_done;
  logic pack_busy;
  logic beat_valid;
  logic beat_ready;
  logic [BeatAddrWidth-1:0] beat_addr;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [AXI_STRB_W-1:0] beat_strb;
  logic burst_close;
  logic burst_busy;

  // pool restart at the start of a pass and on release, not on the return from a partial render
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PHASE_IDLE;
    end else begin
      phase_q <= ctrl_i.phase;
    end
  end
  assign start = ctrl_i.pool_release || ((ctrl_i.phase == PHASE_BIN) && (phase_q != PHASE_BIN) &&
                                         (phase_q != PHASE_PARTIAL));

  // vertex records and their match with the triangle ahead
  // a request is taken while the one ahead is decided, so compare with that one
  assign ahead = (step_q == STEP_DECIDE && req_q.kind == PBM_TRIANGLE) ? vertex_q : previous_q;

  fsn_pbm_vertices u_vertices (
      .triangle_i(pbm_req_i.triangle),
      .ahead_i(ahead),
      .vertex_o(vertex_in),
      .plain_o(plain_in),
      .same_o(same_in)
  );

  assign push_now = (step_q == STEP_DECIDE) && !decide_stall && !ctrl_i.abort;
  assign accept = pbm_req_valid_i && pbm_req_ready_o;
  assign pbm_req_ready_o = !ctrl_i.abort &&
      ((step_q == STEP_IDLE) || (push_now && req_q.kind != PBM_FLUSH));

  always_ff @(posedge clk_i) begin
    if (accept) begin
      req_q <= pbm_req_i;
      render_q <= state_i[pbm_req_i.triangle.slot].render;
      vertex_q <= vertex_in;
      plain_q <= plain_in;
      same_q <= same_in;
    end
  end

  // de-duplication against the previous triangle of the block
  always_comb begin
    logic [6:0] next_index;
    next_index = open_vertices_q;
    new_count  = '0;
    for (int k = 0; k < 3; k++) begin
      duplicate[k] = 1'b0;
      vertex_index[k] = '0;
      for (int m = 2; m >= 0; m--) begin
        if (same_q[k][m] && previous_valid_q) begin
          duplicate[k] = 1'b1;
          vertex_index[k] = previous_index_q[m];
        end
      end
      if (!duplicate[k]) begin
        vertex_index[k] = next_index;
        next_index = next_index + 7'd1;
        new_count = new_count + 2'd1;
      end
    end
  end

  assign stride = plain_q ? 6'(PB_VERTEX_BYTES) : 6'(PB_VERTEX_BARY_BYTES);
  assign grown_end = block_end_q + 13'(stride) * 13'(new_count);
  // the last record holds the state of the request's slot
  assign record_current = record_valid_q && !record_stale_q &&
      (record_slot_q == req_q.triangle.slot);
  assign same_block = open_q && (open_slot_q == req_q.triangle.slot) &&
      (open_draw_q == req_q.triangle.draw_id) && (open_bary_q == !plain_q) &&
      (open_triangles_q != 6'(BlockTriangles)) && (grown_end <= 13'(CHUNK_BYTES)) &&
      record_current;
  assign need_record = !record_current;

  // placement of a new state record and block in the block stream
  assign free_chunks = {1'b0, ctrl_i.pool_chunks} - next_chunk_q;
  assign position = 9'((block_end_q + 13'd15) >> 4);

  fsn_pbm_place u_place (
      .need_record_i(need_record),
      .block_has_i(block_has_q),
      .block_chunk_i(block_chunk_q),
      .position_i(position),
      .next_chunk_i(next_chunk_q[CHUNK_W-1:0]),
      .stride_i(stride),
      .chunks_needed_o(chunks_needed),
      .record_chunk_o(record_chunk),
      .record_at_o(record_at),
      .block_chunk_o(new_block_chunk),
      .block_at_o(block_at)
  );

  assign segment_left = segment_has_q && (segment_next_q != 7'(ChunkSegments));
  assign needed = same_block ? '0 : (CHUNK_W + 1)'(chunks_needed);
  assign triangle_ok = !fail_q && (free_chunks >= needed) && (segment_left || (free_chunks > needed));
  assign segment_ok = !fail_q && (segment_left || (free_chunks != '0));
  assign decide_stall = ((req_q.kind == PBM_TRIANGLE) && !same_block &&
      (bank_busy_q[open_q ? !bank_q : bank_q] || (need_record && record_busy_q))) ||
      (rsp_count == 2'd2) || (job_count_q > (JobPtrWidth + 1)'(JobDepth - 5));

  // response
  always_comb begin
    rsp = '0;
    rsp.kind = req_q.kind;
    case (req_q.kind)
      PBM_TRIANGLE: begin
        rsp.fail  = !triangle_ok || ctrl_i.abort;
        rsp.first = !admitted_q;
        if (same_block) begin
          rsp.pointer = open_base_q;
          rsp.index   = 5'(open_triangles_q);
        end else begin
          rsp.pointer = 32'({new_block_chunk, block_at[7:0]});
          rsp.index   = '0;
        end
      end
      PBM_SEGMENT: begin
        rsp.fail = !segment_ok || ctrl_i.abort;
        rsp.pointer = segment_left ? 32'({segment_chunk_q, segment_next_q[5:0], 2'd0}) :
            32'({next_chunk_q[CHUNK_W-1:0], 8'd0});
      end
      default: ;
    endcase
  end

  assign rsp_push = (push_now && (req_q.kind != PBM_FLUSH)) ||
      ((step_q == STEP_RESPOND) && (rsp_count != 2'd2));

  // request steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= STEP_IDLE;
      next_chunk_q <= '0;
      block_has_q <= 1'b0;
      block_chunk_q <= '0;
      block_end_q <= '0;
      segment_has_q <= 1'b0;
      segment_chunk_q <= '0;
      segment_next_q <= '0;
      fail_q <= 1'b0;
      admitted_q <= 1'b0;
      open_q <= 1'b0;
      open_base_q <= '0;
      open_slot_q <= '0;
      open_draw_q <= '0;
      open_bary_q <= 1'b0;
      open_triangles_q <= '0;
      open_vertices_q <= '0;
      bank_q <= 1'b0;
      bank_busy_q <= '0;
      record_valid_q <= 1'b0;
      record_stale_q <= 1'b0;
      record_slot_q <= '0;
      record_pointer_q <= '0;
      previous_valid_q <= 1'b0;
      previous_index_q <= '0;
      record_busy_q <= 1'b0;
    end else begin
      if (record_done) begin
        record_busy_q <= 1'b0;
      end
      if (bank_done) begin
        bank_busy_q[pack_index_bank] <= 1'b0;
      end

      case (step_q)
        STEP_IDLE: begin
          if (accept) begin
            step_q <= STEP_DECIDE;
          end
        end

        STEP_DECIDE: begin
          if (ctrl_i.abort) begin
            step_q <= STEP_RESPOND;
          end else if (!decide_stall) begin
            step_q <= accept ? STEP_DECIDE : STEP_IDLE;
            case (req_q.kind)
              PBM_TRIANGLE: begin
                if (triangle_ok) begin
                  admitted_q <= 1'b1;
                  if (!same_block) begin
                    if (open_q) begin
                      bank_busy_q[bank_q] <= 1'b1;
                      bank_q <= !bank_q;
                    end
                    if (need_record) begin
                      record_busy_q <= 1'b1;
                      record_valid_q <= 1'b1;
                      record_stale_q <= 1'b0;
                      record_slot_q <= req_q.triangle.slot;
                      record_pointer_q <= 32'({record_chunk, record_at[7:0]});
                    end
                    next_chunk_q <= next_chunk_q + (CHUNK_W + 1)'(chunks_needed);
                    block_has_q <= 1'b1;
                    block_chunk_q <= new_block_chunk;
                    block_end_q <= (13'(block_at) << 4) + 13'(IndexBytes) + 13'(stride) * 13'd3;
                    open_q <= 1'b1;
                    open_base_q <= 32'({new_block_chunk, block_at[7:0]});
                    open_slot_q <= req_q.triangle.slot;
                    open_draw_q <= req_q.triangle.draw_id;
                    open_bary_q <= !plain_q;
                    open_triangles_q <= 6'd1;
                    open_vertices_q <= 7'd3;
                    previous_index_q <= {7'd2, 7'd1, 7'd0};
                  end else begin
                    block_end_q <= grown_end;
                    open_triangles_q <= open_triangles_q + 6'd1;
                    open_vertices_q <= open_vertices_q + 7'(new_count);
                    previous_index_q <= vertex_index;
                  end
                  previous_valid_q <= 1'b1;
                end else begin
                  fail_q <= 1'b1;
                end
              end
              PBM_SEGMENT: begin
                if (segment_ok) begin
                  if (segment_left) begin
                    segment_next_q <= segment_next_q + 7'd1;
                  end else begin
                    segment_has_q <= 1'b1;
                    segment_chunk_q <= next_chunk_q[CHUNK_W-1:0];
                    segment_next_q <= 7'd1;
                    next_chunk_q <= next_chunk_q + 1'b1;
                  end
                end else begin
                  fail_q <= 1'b1;
                end
              end
              default: begin
                if (open_q) begin
                  bank_busy_q[bank_q] <= 1'b1;
                  bank_q <= !bank_q;
                end
                open_q <= 1'b0;
                previous_valid_q <= 1'b0;
                step_q <= STEP_FLUSH;
              end
            endcase
          end
        end

        STEP_FLUSH: begin
          if (ctrl_i.abort) begin
            step_q <= STEP_RESPOND;
          end else if (job_count_q == '0 && !pack_busy && !burst_busy) begin
            step_q <= STEP_RESPOND;
          end
        end

        default: begin
          if (rsp_count != 2'd2) begin
            step_q <= STEP_IDLE;
          end
        end
      endcase

      if (start) begin
        next_chunk_q <= '0;
        block_has_q <= 1'b0;
        block_end_q <= '0;
        segment_has_q <= 1'b0;
        segment_next_q <= '0;
        fail_q <= 1'b0;
        admitted_q <= 1'b0;
        open_q <= 1'b0;
        record_valid_q <= 1'b0;
        previous_valid_q <= 1'b0;
      end
      // a slot filled again holds a later draw's state, so its record no longer serves
      if (slot_fill_valid_i && slot_fill_i == record_slot_q) begin
        record_stale_q <= 1'b1;
      end
      if (ctrl_i.abort) begin
        open_q <= 1'b0;
        previous_valid_q <= 1'b0;
        record_valid_q <= 1'b0;
        bank_busy_q <= '0;
        record_busy_q <= 1'b0;
      end
    end
  end

  // index records and the state record of the decided triangle
  always_ff @(posedge clk_i) begin
    if (push_now && req_q.kind == PBM_TRIANGLE && triangle_ok) begin
      logic target_bank;
      logic [4:0] slot_index;
      target_bank = same_block ? bank_q : (open_q ? !bank_q : bank_q);
      slot_index  = same_block ? 5'(open_triangles_q) : 5'd0;
      index_q[target_bank][slot_index] <= {
        6'd0,
        req_q.triangle.clipped,
        req_q.triangle.front_facing,
        1'b0,
        same_block ? vertex_index[2] : 7'd2,
        1'b0,
        same_block ? vertex_index[1] : 7'd1,
        1'b0,
        same_block ? vertex_index[0] : 7'd0
      };
      previous_q <= vertex_q;
      if (need_record && !same_block) begin
        record_data_q <= 512'(render_q);
      end
    end
  end

  // jobs in order: close the old block, the state record, then new vertex records
  always_comb begin
    push_valid = '0;
    push_job = '0;
    push_job[0].kind = JobClose;
    push_job[0].addr = {open_base_q, 4'd0};
    push_job[0].payload[127:0] = {
      32'd0,
      ctrl_i.epoch,
      open_draw_q,
      8'd0,
      7'd0,
      open_bary_q,
      1'b0,
      open_vertices_q,
      2'd0,
      open_triangles_q,
      record_pointer_q
    };
    push_job[0].bary = open_bary_q;
    push_job[0].bank = bank_q;
    push_job[0].count = open_triangles_q;
    push_job[1].kind = JobState;
    push_job[1].addr = 36'({record_chunk, record_at[7:0], 4'd0});
    for (int k = 0; k < 3; k++) begin
      push_job[2+k].kind = JobVertex;
      push_job[2+k].payload = vertex_q[k];
      push_job[2+k].bary = !plain_q;
      push_job[2+k].bank = same_block ? bank_q : (open_q ? !bank_q : bank_q);
      push_job[2+k].addr = 36'(stride) * 36'(same_block ? vertex_index[k] : 7'(k));
    end
    if (push_now) begin
      case (req_q.kind)
        PBM_TRIANGLE: begin
          if (triangle_ok) begin
            push_valid[0]   = open_q && !same_block;
            push_valid[1]   = need_record && !same_block;
            push_valid[4:2] = same_block ? ~duplicate : 3'b111;
          end
        end
        PBM_FLUSH: push_valid[0] = open_q;
        default:   ;
      endcase
    end
  end

  always_comb begin
    push_count = '0;
    for (int k = 0; k < 5; k++) begin
      push_count = push_count + 3'(push_valid[k]);
    end
  end

  assign fifo_job_valid = (job_count_q != '0) && !ctrl_i.abort;
  assign fifo_job = job_queue_q[job_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_head_q  <= '0;
      job_count_q <= '0;
    end else if (ctrl_i.abort) begin
      job_head_q  <= '0;
      job_count_q <= '0;
    end else begin
      job_head_q <= job_head_q + JobPtrWidth'(fifo_job_valid && fifo_job_ready);
      job_count_q <= job_count_q + (JobPtrWidth + 1)'(push_count) -
          (JobPtrWidth + 1)'(fifo_job_valid && fifo_job_ready);
    end
  end

  always_ff @(posedge clk_i) begin
    logic [JobPtrWidth-1:0] tail;
    tail = job_head_q + JobPtrWidth'(job_count_q);
    for (int k = 0; k < 5; k++) begin
      if (push_valid[k]) begin
        job_queue_q[tail] <= push_job[k];
        tail = tail + 1'b1;
      end
    end
  end

  fsn_fifo #(
      .data_t(fsn_pbm_rsp_t),
      .DEPTH (2)
  ) u_rsp (
      .clk_i,
      .rst_ni,
      .in_valid_i(rsp_push),
      .in_ready_o(rsp_ready),
      .in_data_i(rsp),
      .out_valid_o(pbm_rsp_valid_o),
      .out_ready_i(pbm_rsp_ready_i),
      .out_data_o(pbm_rsp_o),
      .count_o(rsp_count),
      .full_o(),
      .empty_o()
  );

  fsn_pbm_pack #(
      .job_t(job_t)
  ) u_pack (
      .clk_i,
      .rst_ni,
      .abort_i(ctrl_i.abort),
      .pool_base_i(ctrl_i.pool_base),
      .job_valid_i(fifo_job_valid),
      .job_ready_o(fifo_job_ready),
      .job_i(fifo_job),
      .record_i(record_data_q),
      .record_done_o(record_done),
      .index_bank_o(pack_index_bank),
      .index_beat_o(pack_index_beat),
      .index_data_i(index_q[pack_index_bank][pack_index_beat*4+:4]),
      .bank_done_o(bank_done),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_addr_o(beat_addr),
      .beat_data_o(beat_data),
      .beat_strb_o(beat_strb),
      .busy_o(pack_busy)
  );

  // consecutive blocks share their bursts, so an open burst waits longer and the flush ends it
  assign burst_close = ((step_q == STEP_FLUSH) && (job_count_q == '0) && !pack_busy) ||
      ctrl_i.abort;

  fsn_pbm_burst #(
      .IDLE_CLOSE(256)
  ) u_burst (
      .clk_i,
      .rst_ni,
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_addr_i(beat_addr),
      .beat_data_i(beat_data),
      .beat_strb_i(beat_strb),
      .beat_mark_i(1'b0),
      .close_i(burst_close),
      .wr_req_valid_o,
      .wr_req_o,
      .wr_req_ready_i,
      .wr_data_valid_o,
      .wr_data_o,
      .wr_data_ready_i,
      .wr_rsp_valid_i,
      .wr_rsp_i,
      .wr_rsp_ready_o,
      .issued_valid_o(),
      .issued_marks_o(),
      .error_o(),
      .busy_o(burst_busy)
  );

  assign err_valid_o = 1'b0;
  assign err_o = '0;
  assign events_o = '0;

  always_comb begin
    status_o = '0;
    status_o.idle = (step_q == STEP_IDLE) && (job_count_q == '0) && !pack_busy && !burst_busy &&
        (rsp_count == '0);
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pbm_rsp_valid_o && !pbm_rsp_ready_i |=> pbm_rsp_valid_o && $stable(
      pbm_rsp_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_push |-> rsp_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) start || next_chunk_q <= {1'b0, ctrl_i.pool_chunks});
  assert property (@(posedge clk_i) disable iff (!rst_ni) segment_next_q <= 7'(ChunkSegments));
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> block_end_q <= 13'(CHUNK_BYTES));
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> open_triangles_q <= 6'(BlockTriangles));

endmodule
