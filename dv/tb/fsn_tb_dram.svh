typedef struct {
  fsn_axi_ax_t ax;
  longint unsigned due;
  int beat;
  logic [127:0] data[$];
  fsn_axi_resp_e resp;
  bit write;
} tb_burst_t;

// memory behind the AXI4 port, with protocol checks and injectable error responses
class fsn_tb_dram;
  virtual fsn_tb_if vif;
  fsn_tb_knobs knobs;
  logic [7:0] memory[longint];

  fsn_axi_ax_t aw_queue[$];
  int aw_ordinals[$];
  fsn_axi_w_t w_queue[$];
  tb_burst_t writes[$];
  tb_burst_t reads[$];
  int reads_out;
  int writes_out;
  int read_bursts;
  int write_bursts;
  longint unsigned last_response_cycle;

  // error injection: the n-th burst (from 1) of each kind gets the response
  int read_error_at;
  int write_error_at;
  fsn_axi_resp_e error_resp = AXI_SLVERR;
  logic [39:0] error_address;
  bit error_sent;

  // address window, such as the spill surfaces: its bursts are counted, and the
  // n-th read or write burst (from 1) inside it can get the error response
  longint unsigned window_low;
  longint unsigned window_high;
  int window_reads;
  int window_writes;
  longint unsigned window_first_read;
  int window_read_error_at;
  int window_write_error_at;

  // address of every write beat without strobes that is not between two strobed
  // beats of its burst
  longint unsigned unstrobed[$];
  string unstrobed_bursts[$];

  string violations[$];
  bit stop;

  function new(virtual fsn_tb_if vif, fsn_tb_knobs knobs);
    this.vif   = vif;
    this.knobs = knobs;
  endfunction

  function void violation(string what);
    if (violations.size() < 20) $display("[%0d] AXI: %s", vif.cycle, what);
    violations.push_back(what);
  endfunction

  function void check_address(fsn_axi_ax_t ax, string channel);
    longint unsigned first = ax.addr;
    longint unsigned bytes = 16 * (longint'(ax.len) + 1);
    if (ax.addr[3:0] != 0)
      violation($sformatf("%s address %h not 16-byte aligned", channel, ax.addr));
    if ((first & 12'hFFF) + bytes > 4096)
      violation($sformatf("%s burst at %h of %0d beats crosses 4 KB", channel, ax.addr, ax.len + 1
                ));
    if (ax.size != 3'd4) violation($sformatf("%s size %0d", channel, ax.size));
    if (ax.burst != 2'b01) violation($sformatf("%s burst type %0d", channel, ax.burst));
    if (ax.cache != 4'b0011) violation($sformatf("%s cache %b", channel, ax.cache));
    if (ax.prot != 3'b000) violation($sformatf("%s prot %b", channel, ax.prot));
  endfunction

  static function bit overlaps(fsn_axi_ax_t a, fsn_axi_ax_t b);
    longint unsigned a0 = a.addr, a1 = a.addr + 16 * (longint'(a.len) + 1);
    longint unsigned b0 = b.addr, b1 = b.addr + 16 * (longint'(b.len) + 1);
    return a0 < b1 && b0 < a1;
  endfunction

  function bit in_window(fsn_axi_ax_t ax);
    return window_high > window_low && longint'(ax.addr) < window_high &&
        longint'(ax.addr) + 16 * (longint'(ax.len) + 1) > window_low;
  endfunction

  function void reset();
    aw_queue.delete();
    aw_ordinals.delete();
    w_queue.delete();
    writes.delete();
    reads.delete();
    reads_out  = 0;
    writes_out = 0;
  endfunction

  function bit busy();
    return reads_out != 0 || writes_out != 0 || aw_queue.size() != 0 || w_queue.size() != 0;
  endfunction

  // oldest due burst of an id that no older burst of the same id is ahead of
  function int pick_due(ref tb_burst_t list[$]);
    int candidates[$];
    foreach (list[i]) begin
      bit blocked = 0;
      if (list[i].due > vif.cycle) continue;
      for (int j = 0; j < i; j++) if (list[j].ax.id == list[i].ax.id) blocked = 1;
      if (!blocked) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  task run();
    int b_index = -1;
    int r_index = -1;
    bit r_presenting = 0;
    while (!stop) begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        reset();
        b_index = -1;
        r_index = -1;
        r_presenting = 0;
        vif.axi_rsp <= '0;
        continue;
      end

      // address and data handshakes of this edge
      if (vif.axi_req.aw_valid === 1'b1 && vif.axi_rsp.aw_ready === 1'b1) begin
        check_address(vif.axi_req.aw, "AW");
        aw_queue.push_back(vif.axi_req.aw);
        writes_out++;
        write_bursts++;
        aw_ordinals.push_back(write_bursts);
        if (writes_out > 32) violation($sformatf("%0d writes outstanding", writes_out));
      end
      if (vif.axi_req.w_valid === 1'b1 && vif.axi_rsp.w_ready === 1'b1)
        w_queue.push_back(vif.axi_req.w);
      if (vif.axi_req.ar_valid === 1'b1 && vif.axi_rsp.ar_ready === 1'b1) begin
        tb_burst_t r;
        r.ax = vif.axi_req.ar;
        r.write = 0;
        r.beat = 0;
        check_address(r.ax, "AR");
        foreach (writes[i])
        if (overlaps(writes[i].ax, r.ax))
          violation($sformatf(
                    "read at %h overlaps the outstanding write at %h", r.ax.addr, writes[i].ax.addr
                    ));
        foreach (aw_queue[i])
        if (overlaps(aw_queue[i], r.ax))
          violation($sformatf(
                    "read at %h overlaps the outstanding write at %h", r.ax.addr, aw_queue[i].addr
                    ));
        for (int beat = 0; beat <= r.ax.len; beat++) begin
          logic [127:0] data;
          for (int b = 0; b < 16; b++) begin
            longint a = longint'(r.ax.addr) + 16 * beat + b;
            data[8*b+:8] = memory.exists(a) ? memory[a] : 8'h00;
          end
          r.data.push_back(data);
        end
        read_bursts++;
        r.resp = AXI_OKAY;
        if (read_bursts == read_error_at) begin
          r.resp = error_resp;
          error_address = r.ax.addr;
        end
        if (in_window(r.ax)) begin
          window_reads++;
          if (window_reads == 1) window_first_read = vif.cycle;
          if (window_reads == window_read_error_at) begin
            r.resp = error_resp;
            error_address = r.ax.addr;
          end
        end
        r.due = vif.cycle + $urandom_range(knobs.read_latency_min, knobs.read_latency_max);
        reads.push_back(r);
        reads_out++;
        if (reads_out > 32) violation($sformatf("%0d reads outstanding", reads_out));
      end

      // a write burst is complete once its address and all beats are in
      while (aw_queue.size() > 0 && w_queue.size() > aw_queue[0].len) begin
        tb_burst_t w;
        int ordinal;
        bit strobed[$];
        int first_strobed = -1, last_strobed = -1;
        w.ax = aw_queue.pop_front();
        ordinal = aw_ordinals.pop_front();
        w.write = 1;
        strobed.delete();
        for (int beat = 0; beat <= w.ax.len; beat++) begin
          fsn_axi_w_t wb = w_queue.pop_front();
          if (wb.last != (beat == w.ax.len))
            violation($sformatf("write at %h beat %0d has last %0d", w.ax.addr, beat, wb.last));
          strobed.push_back(wb.strb != '0);
          for (int b = 0; b < 16; b++)
          if (wb.strb[b]) w.data.push_back({wb.data[8*b+:8], 64'(16 * beat + b)});
        end
        foreach (strobed[beat]) begin
          if (strobed[beat] && first_strobed < 0) first_strobed = beat;
          if (strobed[beat]) last_strobed = beat;
        end
        foreach (strobed[beat])
        if (!strobed[beat] && !(beat > first_strobed && beat < last_strobed && first_strobed >= 0))
        begin
          string pattern = "";
          foreach (strobed[b]) pattern = {pattern, strobed[b] ? "1" : "0"};
          unstrobed.push_back(longint'(w.ax.addr) + 16 * beat);
          unstrobed_bursts.push_back(
              $sformatf(
              "beat %0d of the burst at %h with strobed beats %s", beat, w.ax.addr, pattern));
        end
        w.resp = AXI_OKAY;
        if (ordinal == write_error_at) begin
          w.resp = error_resp;
          error_address = w.ax.addr;
        end
        if (in_window(w.ax)) begin
          window_writes++;
          if (window_writes == window_write_error_at) begin
            w.resp = error_resp;
            error_address = w.ax.addr;
          end
        end
        w.due = vif.cycle + $urandom_range(knobs.write_latency_min, knobs.write_latency_max);
        writes.push_back(w);
      end

      // write responses, the data lands as the response is given
      if (b_index >= 0 && vif.axi_req.b_ready === 1'b1) begin
        writes.delete(b_index);
        writes_out--;
        last_response_cycle = vif.cycle;
        b_index = -1;
      end
      if (b_index < 0) begin
        if ($urandom_range(0, 99) >= knobs.axi_stall) b_index = pick_due(writes);
        if (b_index >= 0) begin
          foreach (writes[b_index].data[i])
          memory[longint'(writes[b_index].ax.addr)+longint'(writes[b_index].data[i][63:0])] =
                writes[b_index].data[i][71:64];
          if (writes[b_index].resp != AXI_OKAY) error_sent = 1;
          vif.axi_rsp.b <= '{id: writes[b_index].ax.id, resp: writes[b_index].resp};
          vif.axi_rsp.b_valid <= 1'b1;
        end else begin
          vif.axi_rsp.b_valid <= 1'b0;
        end
      end

      // read data, the beats of one burst in order
      if (r_presenting && vif.axi_req.r_ready === 1'b1) begin
        r_presenting = 0;
        reads[r_index].beat++;
        if (reads[r_index].beat > reads[r_index].ax.len) begin
          reads.delete(r_index);
          reads_out--;
          last_response_cycle = vif.cycle;
          r_index = -1;
        end
      end
      if (!r_presenting) begin
        bit go = $urandom_range(0, 99) >= knobs.axi_stall;
        if (go && r_index < 0) r_index = pick_due(reads);
        if (go && r_index >= 0) begin
          tb_burst_t r = reads[r_index];
          vif.axi_rsp.r <= '{
              id: r.ax.id,
              data: r.data[r.beat],
              resp: r.resp,
              last: r.beat == r.ax.len
          };
          vif.axi_rsp.r_valid <= 1'b1;
          r_presenting = 1;
          if (r.resp != AXI_OKAY) error_sent = 1;
        end else begin
          vif.axi_rsp.r_valid <= 1'b0;
        end
      end

      vif.axi_rsp.aw_ready <= $urandom_range(0, 99) >= knobs.axi_stall;
      vif.axi_rsp.w_ready  <= $urandom_range(0, 99) >= knobs.axi_stall;
      vif.axi_rsp.ar_ready <= $urandom_range(0, 99) >= knobs.axi_stall;
    end
  endtask
endclass
