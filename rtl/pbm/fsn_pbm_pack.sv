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
    output logic close_o,

    output logic busy_o
);

  localparam int unsigned WindowBytes = 48;
  localparam logic [1:0] JobVertex = 2'd0;
  localparam logic [1:0] JobState = 2'd1;
  localparam logic [1:0] JobClose = 2'd2;

  logic [WindowBytes*8-1:0] window_q;
  logic [WindowBytes-1:0] strobe_q;
  logic [31:0] window_beat_q;
  logic [3:0] count_q;

  logic [BeatAddrWidth-1:0] pool_beat;
  logic window_empty;
  logic head_vertex;
  logic head_other;
  logic drain;
  logic emit_window;
  logic emit_job;
  logic shift;
  logic [WindowBytes*8-1:0] shifted_data;
  logic [WindowBytes-1:0] shifted_strobe;
  logic [31:0] shifted_beat;
  logic shifted_empty;
  logic [35:0] vertex_offset;
  logic [5:0] vertex_bytes;
  logic [5:0] insert_at;
  logic insert;
  logic [3:0] job_beats;
  logic [WindowBytes*8-1:0] keep_mask;
  logic job_last;

  assign pool_beat = BeatAddrWidth'(pool_base_i >> 4);
  assign window_empty = (strobe_q == '0);
  assign head_vertex = job_valid_i && (job_i.kind == JobVertex);
  assign head_other = job_valid_i && (job_i.kind != JobVertex);
  assign drain = head_other || abort_i;

  // window output
  assign emit_window = !abort_i && ((&strobe_q[15:0]) || (drain && (strobe_q[15:0] != '0)));
  assign job_beats = (job_i.kind == JobState) ? 4'd3 :
      4'(job_i.count >> 2) + 4'(job_i.count[1:0] != 2'd0);
  assign emit_job = !abort_i && head_other && window_empty;
  assign job_last = (count_q == job_beats);

  always_comb begin
    beat_valid_o = 1'b0;
    beat_addr_o = '0;
    beat_data_o = '0;
    beat_strb_o = '0;
    close_o = 1'b0;
    index_bank_o = job_i.bank;
    index_beat_o = 3'(count_q - 4'd1);
    if (emit_window) begin
      beat_valid_o = 1'b1;
      beat_addr_o  = pool_beat + BeatAddrWidth'(window_beat_q);
      beat_data_o  = window_q[127:0];
      beat_strb_o  = strobe_q[15:0];
    end else if (emit_job) begin
      beat_valid_o = 1'b1;
      beat_addr_o = pool_beat + (job_i.addr >> 4) + BeatAddrWidth'(count_q);
      close_o = job_last;
      beat_strb_o = '1;
      if (job_i.kind == JobState) begin
        beat_data_o = record_i[count_q[1:0]*128+:128];
      end else if (count_q == 4'd0) begin
        beat_data_o = job_i.payload[127:0];
      end else begin
        beat_data_o = index_data_i;
      end
    end
  end

  assign shift = (emit_window && beat_ready_i) || (abort_i && !window_empty);
  assign shifted_data = shift ? {128'd0, window_q[WindowBytes*8-1:128]} : window_q;
  assign shifted_strobe = abort_i ? '0 : (shift ? {16'd0, strobe_q[WindowBytes-1:16]} : strobe_q);
  assign shifted_beat = shift ? window_beat_q + 32'd1 : window_beat_q;
  assign shifted_empty = (shifted_strobe == '0);

  // vertex insertion
  assign vertex_bytes = job_i.bary ? 6'd28 : 6'd20;
  assign vertex_offset = job_i.addr - {shifted_beat, 4'd0};
  assign insert_at = shifted_empty ? {2'd0, job_i.addr[3:0]} : vertex_offset[5:0];
  assign insert = head_vertex && !abort_i && (shifted_empty || vertex_offset[35:6] == '0) &&
      (7'(insert_at) + 7'(vertex_bytes) <= 7'(WindowBytes));

  assign job_ready_o = abort_i || insert || (emit_job && beat_ready_i && job_last);
  assign bank_done_o = emit_job && beat_ready_i && job_last && (job_i.kind == JobClose);
  assign record_done_o = emit_job && beat_ready_i && job_last && (job_i.kind == JobState);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= '0;
      window_beat_q <= '0;
      count_q <= '0;
    end else begin
      strobe_q <= shifted_strobe;
      window_beat_q <= shifted_beat;
      if (insert) begin
        strobe_q <= shifted_strobe | (WindowBytes'((64'd1 << vertex_bytes) - 64'd1) << insert_at);
        if (shifted_empty) begin
          window_beat_q <= job_i.addr[35:4];
        end
      end
      if (abort_i) begin
        count_q <= '0;
      end else if (emit_job && beat_ready_i) begin
        count_q <= job_last ? 4'd0 : count_q + 4'd1;
      end
    end
  end

  // bytes without a strobe are kept at zero, so insertion can OR
  for (genvar b = 0; b < WindowBytes; b++) begin : g_keep
    assign keep_mask[b*8+:8] = {8{shifted_strobe[b]}};
  end

  always_ff @(posedge clk_i) begin
    if (insert) begin
      window_q <= (shifted_data & keep_mask) | ((WindowBytes * 8)'(job_i.payload[223:0]) << (insert_at * 8));
    end else begin
      window_q <= shifted_data & keep_mask;
    end
  end

  assign busy_o = !window_empty || job_valid_i;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_o && !beat_ready_i && !abort_i |=> (beat_valid_o && $stable(
      beat_addr_o
  )) || abort_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_vertex && !shifted_empty |-> vertex_offset[35:6] == '0 || !insert);

endmodule
