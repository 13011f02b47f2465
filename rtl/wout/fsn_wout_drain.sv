module fsn_wout_drain
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    localparam int unsigned EntryWidth = $clog2(4 * CFG.tile_size)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic           start_i,
    input fsn_wout_pass_t pass_i,

    input  logic [1:0][2*CFG.tile_size-1:0] entry_written_i,
    output logic [1:0]                      slot_free_o,

    output logic                  ram_re_o,
    output logic [EntryWidth-1:0] ram_raddr_o,
    input  logic [         255:0] ram_rdata_i,

    output logic           wr_req_valid_o,
    output fsn_mem_req_t   wr_req_o,
    input  logic           wr_req_ready_i,
    output logic           wr_data_valid_o,
    output fsn_mem_wdata_t wr_data_o,
    input  logic           wr_data_ready_i,

    output logic        done_o,
    output logic [31:0] crc_o,
    output logic        idle_o
);

  localparam int unsigned BeatWidth = EntryWidth - 1;
  localparam int unsigned OutDepth = 4;

  typedef struct packed {
    addr_t addr;
    logic [BURST_LEN_W-1:0] len;
    logic [6:0] first_beat;
    logic [6:0] beats;
    logic [5:0] row;
    logic row_end;
    logic pass_end;
  } burst_t;

  typedef struct packed {
    logic [127:0] data;
    logic [4:0] bytes;
    logic last;
    logic pass_end;
  } beat_t;

  // bursts of each row, two where the row crosses 4 KB
  logic gen_active_q;
  logic [5:0] gen_row_q;
  logic gen_second_q;
  addr_t gen_addr_q;
  logic [12:0] room;
  logic split;
  logic [6:0] first_beats;
  logic gen_last_row;
  logic gen_row_end;
  burst_t gen_burst;
  logic gen_push;
  logic burst_ready;

  assign room = 13'd4096 - 13'(gen_addr_q[11:0]);
  assign split = {6'd0, pass_i.row_beats} > (room >> 4);
  assign first_beats = 7'(room >> 4);
  assign gen_last_row = (gen_row_q == pass_i.rows - 1'b1);
  assign gen_row_end = !split || gen_second_q;

  always_comb begin
    gen_burst = '0;
    gen_burst.row = gen_row_q;
    gen_burst.row_end = gen_row_end;
    gen_burst.pass_end = gen_row_end && gen_last_row;
    if (gen_second_q) begin
      gen_burst.addr = {gen_addr_q[ADDR_W-1:12] + 1'b1, 12'h000};
      gen_burst.first_beat = first_beats;
      gen_burst.beats = pass_i.row_beats - first_beats;
    end else begin
      gen_burst.addr = gen_addr_q;
      gen_burst.first_beat = '0;
      gen_burst.beats = split ? first_beats : pass_i.row_beats;
    end
    gen_burst.len = BURST_LEN_W'(gen_burst.beats - 1'b1);
  end

  assign gen_push = gen_active_q && burst_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_active_q <= 1'b0;
      gen_row_q <= '0;
      gen_second_q <= 1'b0;
      gen_addr_q <= '0;
    end else if (start_i) begin
      gen_active_q <= 1'b1;
      gen_row_q <= '0;
      gen_second_q <= 1'b0;
      gen_addr_q <= pass_i.row_addr;
    end else if (gen_push) begin
      gen_second_q <= !gen_row_end;
      if (gen_row_end) begin
        gen_row_q  <= gen_row_q + 1'b1;
        gen_addr_q <= gen_addr_q + addr_t'(pass_i.row_step);
        if (gen_last_row) gen_active_q <= 1'b0;
      end
    end
  end

  logic   burst_valid;
  burst_t burst;
  logic   burst_pop;

  fsn_fifo #(
      .data_t(burst_t),
      .DEPTH (2)
  ) u_bursts (
      .clk_i,
      .rst_ni,
      .in_valid_i (gen_push),
      .in_ready_o (burst_ready),
      .in_data_i  (gen_burst),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_pop),
      .out_data_o (burst),
      .count_o    (),
      .full_o     (),
      .empty_o    ()
  );

  // addresses go out ahead of the data, a pass without writes only counts
  logic   issued_ready;
  logic   issued_valid;
  burst_t issued;
  logic   issued_pop;

  assign wr_req_valid_o = burst_valid && pass_i.write && issued_ready;
  assign wr_req_o = '{addr: burst.addr, len: burst.len};
  assign burst_pop = burst_valid && issued_ready && (!pass_i.write || wr_req_ready_i);

  fsn_fifo #(
      .data_t(burst_t),
      .DEPTH (4)
  ) u_issued (
      .clk_i,
      .rst_ni,
      .in_valid_i (burst_pop),
      .in_ready_o (issued_ready),
      .in_data_i  (burst),
      .out_valid_o(issued_valid),
      .out_ready_i(issued_pop),
      .out_data_o (issued),
      .count_o    (),
      .full_o     (),
      .empty_o    ()
  );

  // the streamer needs no address
  logic unused_issued;
  assign unused_issued = ^{issued.addr, issued.len};

  // row store reads, one beat a clock while the output has room
  logic [6:0] beat_q;
  logic read_slot;
  logic last_beat;
  logic read;
  logic read_valid_q;
  logic read_upper_q;
  logic [4:0] read_bytes_q;
  logic read_last_q;
  logic read_pass_end_q;
  logic [$clog2(OutDepth+1)-1:0] out_count;

  assign read_slot = issued.row[1];
  assign last_beat = (beat_q == issued.beats - 1'b1);
  // a beat is read once the fill has written it, so a row streams right behind its fill
  assign read = issued_valid && entry_written_i[read_slot][BeatWidth'(issued.first_beat + beat_q)]
      && ((32'(out_count) + 32'(read_valid_q)) < OutDepth);
  assign issued_pop = read && last_beat;
  assign ram_re_o = read;
  assign ram_raddr_o = {read_slot, BeatWidth'(issued.first_beat + beat_q)};

  always_comb begin
    slot_free_o = '0;
    if (issued_pop && issued.row_end && (issued.row[0] || (issued.row == pass_i.rows - 1'b1))) begin
      slot_free_o[read_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read;
      if (read) beat_q <= last_beat ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      read_upper_q <= issued.row[0];
      read_bytes_q <= (issued.row_end && last_beat) ? pass_i.last_bytes : 5'd16;
      read_last_q <= last_beat;
      read_pass_end_q <= issued.pass_end && last_beat;
    end
  end

  // beats out
  beat_t beat_in;
  beat_t out;
  logic  out_valid;
  logic  out_pop;

  assign beat_in = '{
          data: read_upper_q ? ram_rdata_i[255:128] : ram_rdata_i[127:0],
          bytes: read_bytes_q,
          last: read_last_q,
          pass_end: read_pass_end_q
      };

  fsn_fifo #(
      .data_t(beat_t),
      .DEPTH (OutDepth)
  ) u_out (
      .clk_i,
      .rst_ni,
      .in_valid_i (read_valid_q),
      .in_ready_o (),
      .in_data_i  (beat_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out),
      .count_o    (out_count),
      .full_o     (),
      .empty_o    ()
  );

  assign wr_data_valid_o = out_valid && pass_i.write;
  assign wr_data_o = '{
          data: out.data,
          strb: AXI_STRB_W'(17'h0ffff >> (5'd16 - out.bytes)),
          last: out.last
      };
  assign out_pop = out_valid && (!pass_i.write || wr_data_ready_i);

  // signature
  logic crc_done;

  fsn_wout_crc u_crc (
      .clk_i,
      .rst_ni,
      .start_i(start_i),
      .valid_i(out_pop && pass_i.crc),
      .data_i (out.data),
      .bytes_i(out.bytes),
      .last_i (out.pass_end),
      .done_o (crc_done),
      .crc_o  (crc_o)
  );

  assign done_o = pass_i.crc ? crc_done : (out_pop && out.pass_end);
  assign idle_o = !gen_active_q && !burst_valid && !issued_valid && !read_valid_q && !out_valid;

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_q |-> (32'(out_count) < OutDepth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) gen_active_q |-> (gen_burst.beats != '0));

endmodule
