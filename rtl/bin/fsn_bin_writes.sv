module fsn_bin_writes
  import fsn_pkg::*;
#(
    parameter type item_t = logic,
    parameter int unsigned BufferWidth = 7,
    localparam int unsigned BeatAddrWidth = ADDR_W - 4,
    localparam int unsigned LineWidth = 7 * 64
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic drain_i,
    input addr_t pool_base_i,
    input addr_t header_base_i,
    input logic [EPOCH_W-1:0] epoch_i,

    input  logic  item_valid_i,
    input  item_t item_i,
    output logic  item_ready_o,

    output logic line_read_o,
    output logic [BufferWidth-1:0] line_buffer_o,
    input logic [LineWidth-1:0] line_data_i,
    output logic buffer_free_valid_o,
    output logic [BufferWidth-1:0] buffer_free_o,

    input logic read_queued_i,
    input logic [BeatAddrWidth-5:0] read_window_i,
    output logic header_accepted_o,
    output logic header_hold_o,

    output logic wr_req_valid_o,
    output fsn_mem_req_t wr_req_o,
    input logic wr_req_ready_i,
    output logic wr_data_valid_o,
    output fsn_mem_wdata_t wr_data_o,
    input logic wr_data_ready_i,
    input logic wr_rsp_valid_i,
    input fsn_mem_wrsp_t wr_rsp_i,
    output logic wr_rsp_ready_o,

    output logic busy_o
);

  logic writer_busy;
  logic beat_valid;
  logic beat_ready;
  logic [BeatAddrWidth-1:0] beat_addr;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [AXI_STRB_W-1:0] beat_strb;
  logic beat_mark;
  logic beat_close;

  logic merged_valid;
  logic merged_ready;
  logic [BeatAddrWidth-1:0] merged_addr;
  logic [AXI_DATA_W-1:0] merged_data;
  logic [AXI_STRB_W-1:0] merged_strb;
  logic merged_mark;
  logic merged_close;
  logic merged_run;
  logic merge_busy;
  logic header_hit;
  logic header_drained;
  logic [7:0] header_drained_q;

  logic gathered_valid;
  logic gathered_ready;
  logic [BeatAddrWidth-1:0] gathered_addr;
  logic [AXI_DATA_W-1:0] gathered_data;
  logic [AXI_STRB_W-1:0] gathered_strb;
  logic gathered_mark;
  logic gathered_close;
  logic gather_busy;

  logic [4:0] header_issued;
  logic header_issued_valid;
  logic [7:0] header_issued_q;
  logic burst_busy;

  fsn_bin_write #(
      .item_t(item_t),
      .BufferWidth(BufferWidth)
  ) u_write (
      .clk_i,
      .rst_ni,
      .pool_base_i,
      .header_base_i,
      .epoch_i,
      .item_valid_i,
      .item_i,
      .item_ready_o,
      .line_read_o,
      .line_buffer_o,
      .line_data_i,
      .buffer_free_valid_o,
      .buffer_free_o,
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_addr_o(beat_addr),
      .beat_data_o(beat_data),
      .beat_strb_o(beat_strb),
      .beat_mark_o(beat_mark),
      .beat_close_o(beat_close),
      .busy_o(writer_busy)
  );

  // neighbouring header writes wait here to leave as one burst
  fsn_bin_merge u_merge (
      .clk_i,
      .rst_ni,
      .abort_i,
      .drain_i,
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_addr_i(beat_addr),
      .beat_data_i(beat_data),
      .beat_strb_i(beat_strb),
      .beat_mark_i(beat_mark),
      .beat_close_i(beat_close),
      .beat_valid_o(merged_valid),
      .beat_ready_i(merged_ready),
      .beat_addr_o(merged_addr),
      .beat_data_o(merged_data),
      .beat_strb_o(merged_strb),
      .beat_mark_o(merged_mark),
      .beat_close_o(merged_close),
      .beat_run_o(merged_run),
      .check_valid_i(read_queued_i),
      .check_window_i(read_window_i),
      .check_hit_o(header_hit),
      .accepted_o(header_accepted_o),
      .drained_o(header_drained),
      .busy_o(merge_busy)
  );

  // a header read waits for a write of its tile in the merge stage or on its way to the master
  assign header_hold_o = header_hit || (header_drained_q != header_issued_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_drained_q <= '0;
      header_issued_q  <= '0;
    end else begin
      header_drained_q <= header_drained_q + 8'(header_drained);
      if (header_issued_valid) begin
        header_issued_q <= header_issued_q + 8'(header_issued);
      end
    end
  end

  // segment and link writes of neighbouring segments wait here to leave as one burst
  fsn_bin_gather u_gather (
      .clk_i,
      .rst_ni,
      .abort_i,
      .drain_i,
      .beat_valid_i(merged_valid),
      .beat_ready_o(merged_ready),
      .beat_addr_i(merged_addr),
      .beat_data_i(merged_data),
      .beat_strb_i(merged_strb),
      .beat_mark_i(merged_mark),
      .beat_close_i(merged_close),
      .beat_run_i(merged_run),
      .beat_valid_o(gathered_valid),
      .beat_ready_i(gathered_ready),
      .beat_addr_o(gathered_addr),
      .beat_data_o(gathered_data),
      .beat_strb_o(gathered_strb),
      .beat_mark_o(gathered_mark),
      .beat_close_o(gathered_close),
      .busy_o(gather_busy)
  );

  fsn_pbm_burst u_burst (
      .clk_i,
      .rst_ni,
      .beat_valid_i(gathered_valid),
      .beat_ready_o(gathered_ready),
      .beat_addr_i(gathered_addr),
      .beat_data_i(gathered_data),
      .beat_strb_i(gathered_strb),
      .beat_mark_i(gathered_mark),
      .close_i(abort_i || gathered_close),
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

  assign busy_o = writer_busy || merge_busy || gather_busy || burst_busy;

endmodule
