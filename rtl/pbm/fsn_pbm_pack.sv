module fsn_pbm_pack
  import fsn_pkg::*;
#(
    parameter type job_t = logic,
    localparam int unsigned BeatAddrWidth = ADDR_W - 4
) (
    input logic  clk_i,
    input logic  rst_ni,
    input logic  abort_i,
    input addr_t pool_base_i,

    input logic job_valid_i,
    output logic job_ready_o,
    input job_t job_i,
    input logic [511:0] record_i,
    output logic record_done_o,

    output logic index_bank_o,
    output logic [2:0] index_beat_o,
    input logic [127:0] index_data_i,
    output logic bank_done_o,

    output logic beat_valid_o,
    input logic beat_ready_i,
    output logic [BeatAddrWidth-1:0] beat_addr_o,
    output logic [AXI_DATA_W-1:0] beat_data_o,
    output logic [AXI_STRB_W-1:0] beat_strb_o,

    output logic busy_o
);

  localparam int unsigned WindowBytes = 48;
  localparam int unsigned OffsetWidth = 12;
  localparam int unsigned BlockBeats = (96 * PB_VERTEX_BARY_BYTES + 15) / 16;
  localparam int unsigned HeadBeats = PB_VERTEX_OFFSET / 16;
  localparam int unsigned BufferAddrWidth = $clog2(2 * BlockBeats);
  localparam logic [1:0] JobVertex = 2'd0;
  localparam logic [1:0] JobState = 2'd1;
  localparam logic [1:0] JobClose = 2'd2;

  typedef struct packed {
    logic [BeatAddrWidth-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } beat_t;

  // vertex window
  logic [WindowBytes*8-1:0] window_q;
  logic [WindowBytes-1:0] strobe_q;
  logic [7:0] window_beat_q;
  logic window_bank_q;

  logic window_empty;
  logic head_vertex;
  logic head_other;
  logic drain;
  logic emit_window;
  logic shift;
  logic [WindowBytes*8-1:0] shifted_data;
  logic [WindowBytes-1:0] shifted_strobe;
  logic [7:0] shifted_beat;
  logic shifted_empty;
  logic [OffsetWidth:0] vertex_offset;
  logic [5:0] vertex_bytes;
  logic [5:0] insert_at;
  logic insert;
  logic [WindowBytes*8-1:0] keep_mask;

  // block buffers
  logic buffer_we;
  logic [BufferAddrWidth-1:0] buffer_waddr;
  logic buffer_re;
  logic [BufferAddrWidth-1:0] buffer_raddr;
  logic [AXI_DATA_W-1:0] buffer_rdata;

  // block and record writer
  logic op_push;
  logic op_push_ready;
  logic op_valid;
  job_t op;
  logic op_pop;
  logic [7:0] op_beat_q;
  logic [7:0] op_beat_next;
  logic [7:0] op_last;
  logic read_q;
  logic [BufferAddrWidth-1:0] read_addr_q;
  logic [11:0] vertex_section;
  logic [7:0] vertex_beats;
  logic issue;
  logic issue_last;
  beat_t issue_beat;
  logic issue_buffer;
  logic stage_valid_q;
  logic stage_buffer_q;
  beat_t stage_q;
  beat_t staged;
  logic out_valid;
  logic out_pop;
  beat_t out_beat;
  logic [1:0] out_count;

  assign window_empty = (strobe_q == '0);
  assign head_vertex = job_valid_i && (job_i.kind == JobVertex);
  assign head_other = job_valid_i && (job_i.kind != JobVertex);
  assign drain = head_other || abort_i;

  // full beats of the window go to the block buffer, and a drain writes the last part beat
  assign emit_window = !abort_i && ((&strobe_q[15:0]) || (drain && (strobe_q[15:0] != '0)));
  assign buffer_we = emit_window;
  assign buffer_waddr = window_bank_q ? BufferAddrWidth'(BlockBeats + window_beat_q) :
      BufferAddrWidth'(window_beat_q);

  assign shift = emit_window || (abort_i && !window_empty);
  assign shifted_data = shift ? {128'd0, window_q[WindowBytes*8-1:128]} : window_q;
  assign shifted_strobe = abort_i ? '0 : (shift ? {16'd0, strobe_q[WindowBytes-1:16]} : strobe_q);
  assign shifted_beat = shift ? window_beat_q + 8'd1 : window_beat_q;
  assign shifted_empty = (shifted_strobe == '0);

  // vertex insertion, at a byte offset into the vertex section of the block
  assign vertex_bytes = job_i.bary ? 6'(PB_VERTEX_BARY_BYTES) : 6'(PB_VERTEX_BYTES);
  assign vertex_offset = (OffsetWidth + 1)'(job_i.addr[OffsetWidth-1:0]) -
      (OffsetWidth + 1)'({shifted_beat, 4'd0});
  assign insert_at = shifted_empty ? {2'd0, job_i.addr[3:0]} : vertex_offset[5:0];
  assign insert = head_vertex && !abort_i &&
      (shifted_empty || vertex_offset[OffsetWidth:6] == '0) &&
      (7'(insert_at) + 7'(vertex_bytes) <= 7'(WindowBytes));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= '0;
      window_beat_q <= '0;
      window_bank_q <= 1'b0;
    end else begin
      strobe_q <= shifted_strobe;
      window_beat_q <= shifted_beat;
      if (insert) begin
        strobe_q <= shifted_strobe | (WindowBytes'((64'd1 << vertex_bytes) - 64'd1) << insert_at);
        if (shifted_empty) begin
          window_beat_q <= job_i.addr[11:4];
          window_bank_q <= job_i.bank;
        end
      end
    end
  end

  // bytes without a strobe are kept at zero, so insertion can OR
  for (genvar b = 0; b < WindowBytes; b++) begin : g_keep
    assign keep_mask[b*8+:8] = {8{shifted_strobe[b]}};
  end

  always_ff @(posedge clk_i) begin
    if (insert) begin
      window_q <= (shifted_data & keep_mask) |
          ((WindowBytes * 8)'(job_i.payload[PB_VERTEX_W-1:0]) << (insert_at * 8));
    end else begin
      window_q <= shifted_data & keep_mask;
    end
  end

  fsn_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(2 * BlockBeats)
  ) u_buffers (
      .clk_i,
      .rst_ni,
      .we_i(buffer_we),
      .waddr_i(buffer_waddr),
      .wdata_i(window_q[127:0]),
      .wmask_i(1'b1),
      .re_i(buffer_re),
      .raddr_i(buffer_raddr),
      .rdata_o(buffer_rdata)
  );

  // a block close or a state record waits until the window has reached the buffer
  assign op_push = head_other && window_empty && !abort_i;
  assign job_ready_o = abort_i || insert || (op_push && op_push_ready);

  fsn_fifo #(
      .data_t(job_t),
      .DEPTH (2)
  ) u_ops (
      .clk_i,
      .rst_ni,
      .in_valid_i(op_push),
      .in_ready_o(op_push_ready),
      .in_data_i(job_i),
      .out_valid_o(op_valid),
      .out_ready_i(op_pop),
      .out_data_o(op),
      .count_o(),
      .full_o(),
      .empty_o()
  );

  // a closed block goes out whole in address order: header, index records, then vertices
  assign vertex_section = 12'(op.payload[46:40]) *
      (op.bary ? 12'(PB_VERTEX_BARY_BYTES) : 12'(PB_VERTEX_BYTES));
  assign vertex_beats = 8'((vertex_section + 12'd15) >> 4);
  assign op_last = (op.kind == JobState) ? 8'd3 : 8'(HeadBeats - 1) + vertex_beats;

  assign issue = op_valid && !abort_i &&
      ((3'(out_count) + 3'(stage_valid_q) - 3'(out_pop)) <= 3'd1);
  assign issue_last = (op_beat_q == op_last);
  assign op_pop = (issue && issue_last) || (abort_i && op_valid);

  always_comb begin
    op_beat_next = op_beat_q;
    if (abort_i || (issue && issue_last)) begin
      op_beat_next = '0;
    end else if (issue) begin
      op_beat_next = op_beat_q + 8'd1;
    end
  end

  assign index_bank_o = op.bank;
  assign index_beat_o = 3'(op_beat_q - 8'd1);

  // The read address is registered next to the buffer, one beat ahead. The buffer is read
  // whenever the writer stands on a vertex beat, also while it waits, because the data is
  // taken only in the cycle after an issue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_addr_q <= '0;
    end else begin
      read_q <= (op_beat_next >= 8'(HeadBeats));
      read_addr_q <= BufferAddrWidth'(op_beat_next - 8'(HeadBeats)) +
          (op.bank ? BufferAddrWidth'(BlockBeats) : '0);
    end
  end

  assign buffer_re = read_q;
  assign buffer_raddr = read_addr_q;

  always_comb begin
    issue_beat = '0;
    issue_buffer = 1'b0;
    issue_beat.addr = BeatAddrWidth'(pool_base_i >> 4) + BeatAddrWidth'(op.addr >> 4) +
        BeatAddrWidth'(op_beat_q);
    issue_beat.strb = '1;
    if (op.kind == JobState) begin
      issue_beat.data = record_i[op_beat_q[1:0]*128+:128];
    end else if (op_beat_q == 8'd0) begin
      issue_beat.data = op.payload[127:0];
    end else if (op_beat_q < 8'(HeadBeats)) begin
      // records past the block's last triangle are written as zero, so no beat goes without strobes
      for (int k = 0; k < 4; k++) begin
        issue_beat.data[32*k+:32] = ((6'(op_beat_q - 8'd1) * 6'd4 + 6'(k)) < op.count) ?
            index_data_i[32*k+:32] : 32'd0;
      end
    end else begin
      issue_buffer = 1'b1;
    end
  end

  assign bank_done_o   = issue && issue_last && (op.kind == JobClose);
  assign record_done_o = issue && issue_last && (op.kind == JobState);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_beat_q <= '0;
      stage_valid_q <= 1'b0;
      stage_buffer_q <= 1'b0;
    end else begin
      stage_valid_q <= issue;
      stage_buffer_q <= issue && issue_buffer;
      op_beat_q <= op_beat_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      stage_q <= issue_beat;
    end
  end

  // buffer data arrives one clock after its read
  always_comb begin
    staged = stage_q;
    if (stage_buffer_q) begin
      staged.data = buffer_rdata;
    end
  end

  fsn_fifo #(
      .data_t(beat_t),
      .DEPTH (2)
  ) u_out (
      .clk_i,
      .rst_ni,
      .in_valid_i(stage_valid_q && !abort_i),
      .in_ready_o(),
      .in_data_i(staged),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o(out_beat),
      .count_o(out_count),
      .full_o(),
      .empty_o()
  );

  assign out_pop = out_valid && (beat_ready_i || abort_i);
  assign beat_valid_o = out_valid && !abort_i;
  assign beat_addr_o = out_beat.addr;
  assign beat_data_o = out_beat.data;
  assign beat_strb_o = out_beat.strb;

  assign busy_o = !window_empty || job_valid_i || op_valid || stage_valid_q || out_valid;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_o && !beat_ready_i && !abort_i |=> (beat_valid_o && $stable(
      beat_addr_o
  )) || abort_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_vertex && !shifted_empty |-> vertex_offset[OffsetWidth:6] == '0 || !insert);
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid_q && !abort_i |-> out_count != 2'd2);
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffer_we |-> window_beat_q < 8'(BlockBeats));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   buffer_we && buffer_re |-> buffer_waddr != buffer_raddr);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue && issue_buffer |-> read_q && buffer_raddr == BufferAddrWidth'(
      op_beat_q - 8'(HeadBeats)
  ) + (op.bank ? BufferAddrWidth'(BlockBeats) : '0));

endmodule
