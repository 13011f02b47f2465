module tb_axi;
  import fsn_pkg::*;

  localparam int unsigned MemWords = 1 << 14;
  localparam int unsigned Cycles = 60000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [RD_CLIENTS-1:0] rd_req_valid;
  fsn_mem_req_t [RD_CLIENTS-1:0] rd_req;
  logic [RD_CLIENTS-1:0] rd_req_ready;
  logic [RD_CLIENTS-1:0] rd_data_valid;
  fsn_mem_rdata_t [RD_CLIENTS-1:0] rd_data;
  logic [RD_CLIENTS-1:0] rd_data_ready;
  logic [WR_CLIENTS-1:0] wr_req_valid;
  fsn_mem_req_t [WR_CLIENTS-1:0] wr_req;
  logic [WR_CLIENTS-1:0] wr_req_ready;
  logic [WR_CLIENTS-1:0] wr_data_valid;
  fsn_mem_wdata_t [WR_CLIENTS-1:0] wr_data;
  logic [WR_CLIENTS-1:0] wr_data_ready;
  logic [WR_CLIENTS-1:0] wr_rsp_valid;
  fsn_mem_wrsp_t [WR_CLIENTS-1:0] wr_rsp;
  logic [WR_CLIENTS-1:0] wr_rsp_ready;
  fsn_axi_req_t axi_req;
  fsn_axi_rsp_t axi_rsp;
  fsn_mem_stats_t mem_stats;
  logic err_valid;
  fsn_err_t err;
  fsn_status_t status;

  fsn_axi dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_i(rd_req),
      .rd_req_ready_o(rd_req_ready),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_o(rd_data),
      .rd_data_ready_i(rd_data_ready),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_i(wr_req),
      .wr_req_ready_o(wr_req_ready),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_i(wr_data),
      .wr_data_ready_o(wr_data_ready),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_o(wr_rsp),
      .wr_rsp_ready_i(wr_rsp_ready),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .mem_stats_o(mem_stats),
      .err_valid_o(err_valid),
      .err_o(err),
      .status_o(status)
  );

  // settings
  int unsigned read_lat_min, read_lat_max, write_lat_min, write_lat_max;
  int unsigned error_every;
  int unsigned stall_percent;
  logic ar_block;
  logic keep_data;
  int unsigned order_errors;

  // dram model: 16-byte words, writes land when their response is sent
  logic [127:0] mem[MemWords];
  logic [127:0] shadow[MemWords];

  typedef struct {
    fsn_axi_ax_t   ax;
    int unsigned   due;
    fsn_axi_resp_e resp;
    logic [127:0]  beats[$];
  } burst_t;

  burst_t ar_queue[$];
  burst_t aw_queue[$];
  burst_t w_done[$];
  logic [127:0] w_beats[$][$];
  int unsigned now;
  int unsigned reads_out, writes_out, max_reads_out, max_writes_out;
  int unsigned errors_seen, errors_expected, checks, read_bursts, write_bursts;
  int unsigned r_beat;
  burst_t r_cur;
  logic r_busy;
  logic [127:0] w_collect[$];
  int unsigned bursts_total;

  function automatic fsn_axi_resp_e pick_resp();
    bursts_total++;
    if (error_every != 0 && (bursts_total % error_every) == 0) begin
      errors_expected++;
      return ($urandom_range(0, 1) != 0) ? AXI_SLVERR : AXI_DECERR;
    end
    return AXI_OKAY;
  endfunction

  function automatic int unsigned word_of(addr_t addr);
    return int'(addr[17:4]);
  endfunction

  // the binner and write-out read and write on the same ID, the scheduler and the manager do not
  function automatic logic same_unit(int unsigned read_client, int unsigned write_client);
    return read_client == write_client && read_client != 1;
  endfunction

  function automatic logic bursts_overlap(fsn_axi_ax_t a, fsn_axi_ax_t b);
    return (a.addr[ADDR_W-1:12] == b.addr[ADDR_W-1:12])
        && ({1'b0, a.addr[11:4]} < {1'b0, b.addr[11:4]} + 9'(b.len) + 9'd1)
        && ({1'b0, b.addr[11:4]} < {1'b0, a.addr[11:4]} + 9'(a.len) + 9'd1);
  endfunction

  // address and data channels
  always @(posedge clk) begin
    if (rst_n) begin
      now <= now + 1;
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        automatic burst_t b;
        b.ax   = axi_req.ar;
        b.due  = now + $urandom_range(read_lat_min, read_lat_max);
        b.resp = pick_resp();
        ar_queue.push_back(b);
        reads_out++;
        if (reads_out > max_reads_out) max_reads_out = reads_out;
        if ({1'b0, axi_req.ar.addr[11:4]} + 9'(axi_req.ar.len) >= 9'd256)
          $error("read burst crosses 4 KB at %h", axi_req.ar.addr);

        // no read leaves with or after an overlapping write that has no response yet
        foreach (aw_queue[i]) begin
          if (bursts_overlap(aw_queue[i].ax, axi_req.ar)) begin
            order_errors++;
            $error("read at %h overlaps the outstanding write at %h", axi_req.ar.addr,
                   aw_queue[i].ax.addr);
          end
        end
        foreach (w_done[i]) begin
          if (bursts_overlap(w_done[i].ax, axi_req.ar)) begin
            order_errors++;
            $error("read at %h overlaps the outstanding write at %h", axi_req.ar.addr,
                   w_done[i].ax.addr);
          end
        end
        if (axi_req.aw_valid && axi_rsp.aw_ready && bursts_overlap(axi_req.aw, axi_req.ar)) begin
          order_errors++;
          $error("read at %h leaves with the overlapping write at %h", axi_req.ar.addr,
                 axi_req.aw.addr);
        end
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        automatic burst_t b;

        // no write leaves while an overlapping read of another unit has beats to come
        foreach (ar_queue[i]) begin
          if (!same_unit(
                  ar_queue[i].ax.id, axi_req.aw.id
              ) && bursts_overlap(
                  ar_queue[i].ax, axi_req.aw
              )) begin
            order_errors++;
            $error("write at %h overtakes the outstanding read at %h", axi_req.aw.addr,
                   ar_queue[i].ax.addr);
          end
        end
        if (r_busy && !(axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last) && !same_unit(
                r_cur.ax.id, axi_req.aw.id
            ) && bursts_overlap(
                r_cur.ax, axi_req.aw
            )) begin
          order_errors++;
          $error("write at %h overtakes the read at %h in its data phase", axi_req.aw.addr,
                 r_cur.ax.addr);
        end

        b.ax   = axi_req.aw;
        b.resp = pick_resp();
        aw_queue.push_back(b);
        writes_out++;
        if (writes_out > max_writes_out) max_writes_out = writes_out;
        if ({1'b0, axi_req.aw.addr[11:4]} + 9'(axi_req.aw.len) >= 9'd256)
          $error("write burst crosses 4 KB at %h", axi_req.aw.addr);
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        w_collect.push_back(axi_req.w.data);
        if (axi_req.w.last) begin
          w_beats.push_back(w_collect);
          w_collect = {};
        end
      end
    end
  end

  // write completion, late on purpose
  always @(posedge clk) begin
    if (rst_n) begin
      if (aw_queue.size() > 0 && w_beats.size() > 0) begin
        automatic burst_t b;
        b = aw_queue.pop_front();
        if (w_beats[0].size() != int'(b.ax.len) + 1)
          $error("write beats %0d for len %0d", w_beats[0].size(), b.ax.len);
        b.beats = w_beats.pop_front();
        b.due   = now + $urandom_range(write_lat_min, write_lat_max);
        w_done.push_back(b);
      end
    end
  end

  // responses out of order across ids, in order within one id
  function automatic int find_ready(ref burst_t q[$]);
    for (int i = 0; i < q.size(); i++) begin
      if (q[i].due <= now) begin
        logic older_same_id = 1'b0;
        for (int j = 0; j < i; j++) if (q[j].ax.id == q[i].ax.id) older_same_id = 1'b1;
        if (!older_same_id) return i;
      end
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rsp.b_valid <= 1'b0;
      axi_rsp.b <= '0;
      axi_rsp.r_valid <= 1'b0;
      axi_rsp.r <= '0;
      r_busy <= 1'b0;
      r_beat <= 0;
    end else begin
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        axi_rsp.b_valid <= 1'b0;
        writes_out--;
      end
      if (!axi_rsp.b_valid || axi_req.b_ready) begin
        automatic int i = find_ready(w_done);
        if (i >= 0 && ($urandom_range(0, 99) >= stall_percent)) begin
          axi_rsp.b_valid <= 1'b1;
          axi_rsp.b <= '{id: w_done[i].ax.id, resp: w_done[i].resp};
          foreach (w_done[i].beats[k]) mem[word_of(w_done[i].ax.addr)+k] = w_done[i].beats[k];
          w_done.delete(i);
        end
      end

      if (axi_rsp.r_valid && axi_req.r_ready) begin
        axi_rsp.r_valid <= 1'b0;
        if (axi_rsp.r.last) begin
          r_busy <= 1'b0;
          reads_out--;
        end
      end
      if ((!axi_rsp.r_valid || axi_req.r_ready) && ($urandom_range(0, 99) >= stall_percent)) begin
        automatic burst_t cur;
        automatic logic have = 1'b0;
        automatic int unsigned beat = r_beat;
        if (r_busy && !(axi_rsp.r_valid && axi_rsp.r.last)) begin
          cur  = r_cur;
          have = 1'b1;
        end else begin
          automatic int i = find_ready(ar_queue);
          if (i >= 0) begin
            cur = ar_queue[i];
            ar_queue.delete(i);
            have = 1'b1;
            beat = 0;
            r_cur  <= cur;
            r_busy <= 1'b1;
          end
        end
        if (have) begin
          axi_rsp.r_valid <= 1'b1;
          axi_rsp.r <= '{
              id: cur.ax.id,
              data: mem[word_of(cur.ax.addr)+beat],
              resp: cur.resp,
              last: (beat == int'(cur.ax.len))
          };
          r_beat <= beat + 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    axi_rsp.aw_ready <= ($urandom_range(0, 99) >= stall_percent);
    axi_rsp.w_ready  <= ($urandom_range(0, 99) >= stall_percent);
    axi_rsp.ar_ready <= !ar_block && ($urandom_range(0, 99) >= stall_percent);
  end

  // clients: each writes its own region, reads anywhere that no write is in flight to
  typedef struct {
    int unsigned first;
    int unsigned len;
  } range_t;

  range_t reads_in_flight[RD_CLIENTS][$];
  range_t reads_accepted[RD_CLIENTS][$];
  range_t writes_in_flight[$];
  logic [127:0] read_expect[RD_CLIENTS][$];
  logic read_expect_error[RD_CLIENTS][$];
  logic [127:0] write_payload[WR_CLIENTS][$];
  int unsigned write_responses_due[WR_CLIENTS];
  logic running;

  function automatic logic overlaps(int unsigned a, int unsigned alen, int unsigned b,
                                    int unsigned blen);
    return (a < b + blen) && (b < a + alen);
  endfunction

  function automatic fsn_mem_req_t random_burst(int unsigned region_base,
                                                int unsigned region_words);
    fsn_mem_req_t r;
    int unsigned  first = region_base + $urandom_range(0, region_words - 1);
    int unsigned  room = 256 - (first % 256);
    int unsigned  len = $urandom_range(1, (room < 16) ? room : 16);
    r.addr = addr_t'(first) << 4;
    r.len  = 8'(len - 1);
    return r;
  endfunction

  // read clients
  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_reader
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_req_valid[c] <= 1'b0;
        rd_req[c] <= '0;
      end else begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          automatic int unsigned first = word_of(rd_req[c].addr);
          reads_accepted[c].push_back('{first, int'(rd_req[c].len) + 1});
          reads_in_flight[c].push_back('{first, int'(rd_req[c].len) + 1});
          rd_req_valid[c] <= 1'b0;
        end else if (!rd_req_valid[c] && running && $urandom_range(0, 3) == 0) begin
          automatic fsn_mem_req_t r = random_burst(0, 3 * 1024);
          automatic logic clash = 1'b0;
          // a unit never reads over its own write on offer
          for (int k = 0; k < WR_CLIENTS; k++)
          if (same_unit(
                  c, k
              ) && wr_req_valid[k] && overlaps(
                  word_of(r.addr), int'(r.len) + 1, word_of(wr_req[k].addr), int'(wr_req[k].len) + 1
              ))
            clash = 1'b1;
          if (!clash) begin
            rd_req_valid[c] <= 1'b1;
            rd_req[c] <= r;
          end
        end
      end
    end

    // A write accepted in the same cycle as the read counts as earlier, so the expected data is
    // taken once every write of that edge has updated the shadow.
    always @(negedge clk) begin
      while (reads_accepted[c].size() > 0) begin
        automatic range_t r = reads_accepted[c].pop_front();
        for (int i = 0; i < int'(r.len); i++) read_expect[c].push_back(shadow[r.first+i]);
      end
    end

    always @(posedge clk) rd_data_ready[c] <= ($urandom_range(0, 99) >= stall_percent);

    always @(posedge clk) begin
      if (rst_n && rd_data_valid[c] && rd_data_ready[c]) begin
        automatic logic [127:0] expected;
        if (read_expect[c].size() == 0) $error("client %0d: read data with nothing outstanding", c);
        expected = read_expect[c].pop_front();
        checks++;
        if (!rd_data[c].error && rd_data[c].data !== expected)
          $error("client %0d: read %h, expected %h", c, rd_data[c].data, expected);
        if (rd_data[c].error) errors_seen++;
        if (rd_data[c].last) begin
          automatic range_t done = reads_in_flight[c].pop_front();
          if (read_expect[c].size() != 0 && reads_in_flight[c].size() == 0)
            $error("client %0d: last beat early", c);
          read_bursts++;
        end
      end
    end
  end

  // write clients
  logic [WR_CLIENTS-1:0][127:0] wdata_q;
  logic [WR_CLIENTS-1:0] wlast;

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_writer
    assign wr_data[c] = '{data: wdata_q[c], strb: '1, last: wlast[c]};

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_req_valid[c] <= 1'b0;
        wr_req[c] <= '0;
        wr_data_valid[c] <= 1'b0;
        wdata_q[c] <= '0;
      end else begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          automatic int unsigned first = word_of(wr_req[c].addr);
          for (int i = 0; i <= int'(wr_req[c].len); i++) begin
            automatic logic [127:0] value = {$urandom, $urandom, $urandom, $urandom};
            if (keep_data) value = shadow[first+i];
            shadow[first+i] = value;
            write_payload[c].push_back(value);
          end
          writes_in_flight.push_back('{first, int'(wr_req[c].len) + 1});
          write_responses_due[c]++;
          wr_req_valid[c] <= 1'b0;
        end

        if (wr_data_valid[c] && wr_data_ready[c]) wr_data_valid[c] <= 1'b0;
        if ((!wr_data_valid[c] || wr_data_ready[c]) && write_payload[c].size() > 0
            && ($urandom_range(
                0, 99
            ) >= stall_percent)) begin
          wr_data_valid[c] <= 1'b1;
          wdata_q[c] <= write_payload[c].pop_front();
        end
      end
    end
  end

  // A unit never writes over its own read in flight or on offer, which it orders itself. Writes
  // are offered at the falling edge, so that they see every read offered at the rising edge
  // before, and reads of other units meet them in any order.
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_write_offer
    always @(negedge clk) begin
      if (rst_n && !wr_req_valid[c] && running && $urandom_range(0, 2) == 0) begin
        automatic fsn_mem_req_t r = random_burst(c * 1024, 1024);
        automatic logic clash = 1'b0;
        for (int k = 0; k < RD_CLIENTS; k++) begin
          if (same_unit(k, c)) begin
            foreach (reads_in_flight[k][i])
            if (overlaps(
                    word_of(
                        r.addr
                    ),
                    int'(r.len) + 1,
                    reads_in_flight[k][i].first,
                    reads_in_flight[k][i].len
                ))
              clash = 1'b1;
            if (rd_req_valid[k] && overlaps(
                    word_of(
                        r.addr
                    ),
                    int'(r.len) + 1,
                    word_of(
                        rd_req[k].addr
                    ),
                    int'(rd_req[k].len) + 1
                ))
              clash = 1'b1;
          end
        end
        if (!clash) begin
          wr_req_valid[c] <= 1'b1;
          wr_req[c] <= r;
        end
      end
    end
  end

  // last flags come from the burst lengths in acceptance order per client
  int unsigned burst_len_q  [WR_CLIENTS] [$];
  int unsigned beat_in_burst[WR_CLIENTS];
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_last
    always @(posedge clk) begin
      if (rst_n && wr_req_valid[c] && wr_req_ready[c])
        burst_len_q[c].push_back(int'(wr_req[c].len) + 1);
    end
    always_comb begin
      wlast[c] = (burst_len_q[c].size() > 0) && (beat_in_burst[c] + 1 == burst_len_q[c][0]);
    end
    always @(posedge clk) begin
      if (rst_n && wr_data_valid[c] && wr_data_ready[c]) begin
        if (wr_data[c].last) begin
          beat_in_burst[c] <= 0;
          void'(burst_len_q[c].pop_front());
        end else begin
          beat_in_burst[c] <= beat_in_burst[c] + 1;
        end
      end
    end

    always @(posedge clk) wr_rsp_ready[c] <= ($urandom_range(0, 99) >= stall_percent);

    always @(posedge clk) begin
      if (rst_n && wr_rsp_valid[c] && wr_rsp_ready[c]) begin
        if (write_responses_due[c] == 0)
          $error("client %0d: write response with nothing outstanding", c);
        write_responses_due[c]--;
        if (wr_rsp[c].error) errors_seen++;
        write_bursts++;
        foreach (writes_in_flight[i]) begin
          if (writes_in_flight[i].first / 1024 == c) begin
            writes_in_flight.delete(i);
            break;
          end
        end
      end
    end
  end

  // error log side
  int unsigned err_pulses;
  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      err_pulses++;
      if (!(err.code inside {ERR_AXI_SLVERR, ERR_AXI_DECERR}) || !err.abort)
        $error("bad error event %p", err);
    end
    if (rst_n) begin
      if (reads_out > 32) $error("more than 32 reads outstanding");
      if (writes_out > 32) $error("more than 32 writes outstanding");
    end
  end

  task automatic run(string name, int unsigned rmin, int unsigned rmax, int unsigned wmin,
                     int unsigned wmax, int unsigned errors, int unsigned stall);
    read_lat_min = rmin;
    read_lat_max = rmax;
    write_lat_min = wmin;
    write_lat_max = wmax;
    error_every = errors;
    stall_percent = stall;
    running = 1'b1;
    repeat (Cycles / 3) @(posedge clk);
    running = 1'b0;
    for (
        int i = 0;
        i < 20000 && !(status.idle && rd_req_valid == '0 && wr_req_valid == '0
         && writes_in_flight.size() == 0 && write_payload[0].size() == 0 && write_payload[1].size() == 0
         && write_payload[2].size() == 0 && read_expect[0].size() == 0 && read_expect[1].size() == 0
         && read_expect[2].size() == 0);
        i++
    )
      @(posedge clk);
    if (!status.idle)
      $fatal(
          1,
          "%s: not idle after the traffic stopped (rd idle %0d, wr idle %0d, wr count %0d, rd count %0d, in flight %0d)",
          name,
          dut.read_idle,
          dut.write_idle,
          dut.u_wr.total_count_q,
          dut.u_rd.total_count_q,
          writes_in_flight.size()
      );
    $display(
        "%s: %0d read bursts, %0d write bursts, %0d beats checked, peak %0d reads and %0d writes outstanding",
        name, read_bursts, write_bursts, checks, max_reads_out, max_writes_out);
  endtask

  task automatic drain(string name);
    for (
        int i = 0;
        i < 20000 && !(status.idle && rd_req_valid == '0 && wr_req_valid == '0
         && writes_in_flight.size() == 0 && write_payload[0].size() == 0
         && read_expect[0].size() == 0);
        i++
    )
      @(posedge clk);
    if (!status.idle) $fatal(1, "%s: not idle", name);
  endtask

  // A read of client 0 waits in the unit, either to issue or on a stalled AR, when client 0
  // offers an overlapping write. The write keeps the data in memory, so only the order is checked.
  task automatic clash(string name, logic stall_ar);
    int unsigned reads_before = read_bursts;
    int unsigned writes_before = write_bursts;
    read_lat_min = 1;
    read_lat_max = 5;
    write_lat_min = 100;
    write_lat_max = 200;
    error_every = 0;
    stall_percent = 0;
    keep_data = 1'b1;
    ar_block = stall_ar;
    @(posedge clk);
    rd_req_valid[0] <= 1'b1;
    rd_req[0] <= '{addr: addr_t'(100) << 4, len: 8'd3};
    do @(posedge clk); while (!(rd_req_valid[0] && rd_req_ready[0]));
    if (stall_ar) begin
      do @(posedge clk); while (!axi_req.ar_valid);
    end
    wr_req_valid[0] <= 1'b1;
    wr_req[0] <= '{addr: addr_t'(102) << 4, len: 8'd3};
    repeat (20) @(posedge clk);
    ar_block = 1'b0;
    drain(name);
    keep_data = 1'b0;
    if (read_bursts != reads_before + 1 || write_bursts != writes_before + 1)
      $fatal(
          1,
          "%s: %0d reads and %0d writes done",
          name,
          read_bursts - reads_before,
          write_bursts - writes_before
      );
    $display("%s: read and write done, %0d order errors", name, order_errors);
  endtask

  // A binner write is offered once an overlapping scheduler read has left on AR. Its response
  // comes long before the read data, so the read returns the written data if the write is let go.
  task automatic overtake(string name);
    int unsigned reads_before = read_bursts;
    int unsigned writes_before = write_bursts;
    read_lat_min = 300;
    read_lat_max = 400;
    write_lat_min = 1;
    write_lat_max = 5;
    error_every = 0;
    stall_percent = 0;
    keep_data = 1'b0;
    ar_block = 1'b0;
    @(posedge clk);
    rd_req_valid[1] <= 1'b1;
    rd_req[1] <= '{addr: addr_t'(200) << 4, len: 8'd3};
    do @(posedge clk); while (!(axi_req.ar_valid && axi_rsp.ar_ready));
    wr_req_valid[0] <= 1'b1;
    wr_req[0] <= '{addr: addr_t'(202) << 4, len: 8'd3};
    drain(name);
    if (read_bursts != reads_before + 1 || write_bursts != writes_before + 1)
      $fatal(
          1,
          "%s: %0d reads and %0d writes done",
          name,
          read_bursts - reads_before,
          write_bursts - writes_before
      );
    $display("%s: read and write done, %0d order errors", name, order_errors);
  endtask

  initial begin
    ar_block = 1'b0;
    keep_data = 1'b0;
    order_errors = 0;
    for (int i = 0; i < MemWords; i++) begin
      mem[i] = '0;
      shadow[i] = '0;
    end
    running = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // writes land late, reads come back early
    run("hold", 1, 20, 100, 400, 0, 10);
    if (checks == 0 || read_bursts == 0 || write_bursts == 0) $fatal(1, "no traffic");
    if (max_writes_out < 8) $fatal(1, "write pipelining not reached: %0d", max_writes_out);

    // long latency, full outstanding windows
    run("latency", 100, 400, 100, 400, 0, 0);
    if (max_reads_out < 24) $fatal(1, "read window not used: peak %0d", max_reads_out);
    if (max_writes_out < 32) $fatal(1, "write window not used: peak %0d", max_writes_out);

    // injected slave and decode errors
    errors_seen = 0;
    run("errors", 5, 60, 5, 60, 7, 20);
    if (errors_expected == 0 || errors_seen == 0) $fatal(1, "no error was injected or seen");
    if (err_pulses == 0) $fatal(1, "no error reached the log");

    // overlapping write offered while the read has not left on AR
    clash("clash at issue", 1'b0);
    clash("clash on AR", 1'b1);
    overtake("write after an outstanding read");
    if (order_errors != 0)
      $fatal(1, "%0d bursts left ahead of an overlapping earlier one", order_errors);

    $display("PASS axi_random");
    $finish;
  end

  initial begin
    #(2 * 400000);
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
