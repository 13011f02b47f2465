module bin_mem
  import fsn_pkg::*;
#(
    parameter int unsigned WRITERS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic rd_req_valid_i,
    input fsn_mem_req_t rd_req_i,
    output logic rd_req_ready_o,
    output logic rd_data_valid_o,
    output fsn_mem_rdata_t rd_data_o,
    input logic rd_data_ready_i,

    input logic [WRITERS-1:0] wr_req_valid_i,
    input fsn_mem_req_t [WRITERS-1:0] wr_req_i,
    output logic [WRITERS-1:0] wr_req_ready_o,
    input logic [WRITERS-1:0] wr_data_valid_i,
    input fsn_mem_wdata_t [WRITERS-1:0] wr_data_i,
    output logic [WRITERS-1:0] wr_data_ready_o,
    output logic [WRITERS-1:0] wr_rsp_valid_o,
    output fsn_mem_wrsp_t [WRITERS-1:0] wr_rsp_o,
    input logic [WRITERS-1:0] wr_rsp_ready_i
);

  typedef struct {
    longint unsigned addr;
    int beats;
    longint seq;
    longint due;
    logic [127:0] data[$];
    logic [15:0] strb[$];
  } write_t;

  typedef struct {
    longint unsigned addr;
    int beats;
    longint due;
    longint waits[$];
  } read_t;

  byte unsigned mem[longint unsigned];

  // settings
  int write_min = 100;
  int write_max = 400;
  int read_min = 20;
  int read_max = 120;
  int ready_percent = 80;
  int write_ready_percent = -1;
  int write_cap = 16;
  int read_cap = 8;

  // address window that writes may touch
  longint unsigned allow_base[2];
  longint unsigned allow_size[2];
  int errors = 0;

  longint now = 0;
  longint seq_next = 1;
  write_t accepted[WRITERS][$];
  write_t landing[WRITERS][$];
  int beat_count[WRITERS];
  read_t reads[$];
  int read_beat = 0;
  int outstanding_reads = 0;
  int peak_writes[WRITERS];
  longint total_bursts[WRITERS];
  longint total_beats[WRITERS];
  longint total_reads = 0;
  longint region_bursts[WRITERS][2];
  longint last_due[WRITERS];

  initial begin
    void'($value$plusargs("write_min=%d", write_min));
    void'($value$plusargs("write_max=%d", write_max));
    void'($value$plusargs("read_min=%d", read_min));
    void'($value$plusargs("read_max=%d", read_max));
    void'($value$plusargs("write_cap=%d", write_cap));
    void'($value$plusargs("read_cap=%d", read_cap));
    void'($value$plusargs("ready_percent=%d", ready_percent));
    void'($value$plusargs("write_ready_percent=%d", write_ready_percent));
  end

  function automatic int write_percent();
    return (write_ready_percent < 0) ? ready_percent : write_ready_percent;
  endfunction

  function automatic int pick(int low, int high);
    return low + $urandom_range(high - low);
  endfunction

  function automatic logic [127:0] read_beat_data(longint unsigned addr);
    logic [127:0] value = '0;
    for (int b = 0; b < 16; b++) begin
      if (mem.exists(addr + b)) value[b*8+:8] = mem[addr+b];
    end
    return value;
  endfunction

  function automatic void write_bytes(longint unsigned addr, logic [127:0] data, logic [15:0] strb);
    for (int b = 0; b < 16; b++) begin
      if (strb[b]) mem[addr+b] = data[b*8+:8];
    end
  endfunction

  function automatic bit allowed(longint unsigned addr, int bytes);
    for (int k = 0; k < 2; k++) begin
      if (addr >= allow_base[k] && addr + bytes <= allow_base[k] + allow_size[k]) return 1;
    end
    return 0;
  endfunction

  function automatic int outstanding_writes(int w);
    return accepted[w].size() + landing[w].size();
  endfunction

  function automatic bit mid_burst();
    for (int w = 0; w < WRITERS; w++) begin
      if (beat_count[w] != 0) return 1;
    end
    return 0;
  endfunction

  function automatic bit idle();
    for (int w = 0; w < WRITERS; w++) begin
      if (outstanding_writes(w) != 0) return 0;
    end
    return reads.size() == 0;
  endfunction

  // handshakes are sampled on the rising edge and outputs change on the falling edge
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int w = 0; w < WRITERS; w++) begin
        accepted[w].delete();
        landing[w].delete();
        beat_count[w] = 0;
        last_due[w]   = 0;
      end
      reads.delete();
      read_beat = 0;
    end else begin
      now++;
      for (int w = 0; w < WRITERS; w++) begin
        if (wr_req_valid_i[w] && wr_req_ready_o[w]) begin
          write_t item;
          item.addr  = longint'(wr_req_i[w].addr);
          item.beats = int'(wr_req_i[w].len) + 1;
          item.seq   = seq_next++;
          item.due   = 0;
          if ((item.addr & 'hf) != 0 || ((item.addr & 'hfff) + item.beats * 16) > 4096 || item.beats > 16) begin
            $error("mem: writer %0d burst at %h of %0d beats is misaligned or crosses 4 KB", w,
                   item.addr, item.beats);
            errors++;
          end
          if (!allowed(item.addr, item.beats * 16)) begin
            $error("mem: writer %0d writes outside the pool and header array at %h", w, item.addr);
            errors++;
          end
          accepted[w].push_back(item);
          total_bursts[w]++;
          region_bursts[w][item.addr>=allow_base[1]&&item.addr<allow_base[1]+allow_size[1]]++;
          total_beats[w] += item.beats;
          if (outstanding_writes(w) > peak_writes[w]) peak_writes[w] = outstanding_writes(w);
        end
        if (wr_data_valid_i[w] && wr_data_ready_o[w]) begin
          if (accepted[w].size() == 0) begin
            $error("mem: writer %0d sent data before its request", w);
            errors++;
          end else begin
            accepted[w][0].data.push_back(wr_data_i[w].data);
            accepted[w][0].strb.push_back(wr_data_i[w].strb);
            beat_count[w]++;
            if (wr_data_i[w].last != (beat_count[w] == accepted[w][0].beats)) begin
              $error("mem: writer %0d last flag wrong on beat %0d of %0d", w, beat_count[w],
                     accepted[w][0].beats);
              errors++;
            end
            if (beat_count[w] == accepted[w][0].beats) begin
              write_t item;
              item = accepted[w].pop_front();
              item.due = now + pick(write_min, write_max);
              if (item.due < last_due[w]) item.due = last_due[w];
              last_due[w] = item.due;
              landing[w].push_back(item);
              beat_count[w] = 0;
            end
          end
        end
        if (wr_rsp_valid_o[w] && wr_rsp_ready_i[w]) begin
          write_t item;
          item = landing[w].pop_front();
          for (int b = 0; b < item.beats; b++) begin
            write_bytes(item.addr + 16 * b, item.data[b], item.strb[b]);
          end
        end
      end
      if (rd_req_valid_i && rd_req_ready_o) begin
        read_t item;
        item.addr  = longint'(rd_req_i.addr);
        item.beats = int'(rd_req_i.len) + 1;
        item.due   = now + pick(read_min, read_max);
        total_reads++;
        for (int w = 0; w < WRITERS; w++) begin
          for (int k = 0; k < accepted[w].size(); k++) begin
            if (accepted[w][k].addr < item.addr + 16 * item.beats &&
                item.addr < accepted[w][k].addr + 16 * accepted[w][k].beats)
              item.waits.push_back(accepted[w][k].seq);
          end
          for (int k = 0; k < landing[w].size(); k++) begin
            if (landing[w][k].addr < item.addr + 16 * item.beats &&
                item.addr < landing[w][k].addr + 16 * landing[w][k].beats)
              item.waits.push_back(landing[w][k].seq);
          end
        end
        reads.push_back(item);
      end
      if (rd_data_valid_o && rd_data_ready_i) begin
        read_beat++;
        if (read_beat == reads[0].beats) begin
          void'(reads.pop_front());
          read_beat = 0;
        end
      end
    end
  end

  function automatic bit read_blocked(read_t item);
    foreach (item.waits[k]) begin
      for (int w = 0; w < WRITERS; w++) begin
        for (int j = 0; j < accepted[w].size(); j++)
        if (accepted[w][j].seq == item.waits[k]) return 1;
        for (int j = 0; j < landing[w].size(); j++)
        if (landing[w][j].seq == item.waits[k]) return 1;
      end
    end
    return 0;
  endfunction

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      rd_req_ready_o <= 1'b0;
      rd_data_valid_o <= 1'b0;
      rd_data_o <= '0;
      wr_req_ready_o <= '0;
      wr_data_ready_o <= '0;
      wr_rsp_valid_o <= '0;
      wr_rsp_o <= '0;
    end else begin
      for (int w = 0; w < WRITERS; w++) begin
        wr_req_ready_o[w] <= (outstanding_writes(
            w
        ) < write_cap) && ($urandom_range(
            99
        ) < ready_percent);
        wr_data_ready_o[w] <= (accepted[w].size() != 0) && ($urandom_range(99) < ready_percent);
        wr_rsp_valid_o[w] <= (landing[w].size() != 0) && (landing[w][0].due <= now);
        wr_rsp_o[w] <= '0;
      end
      rd_req_ready_o <= (reads.size() < read_cap) && ($urandom_range(99) < ready_percent);
      if (reads.size() != 0 && reads[0].due <= now && !read_blocked(reads[0])) begin
        rd_data_valid_o <= 1'b1;
        rd_data_o.data  <= read_beat_data(reads[0].addr + 16 * read_beat);
        rd_data_o.last  <= (read_beat + 1 == reads[0].beats);
        rd_data_o.error <= 1'b0;
      end else begin
        rd_data_valid_o <= 1'b0;
      end
    end
  end

endmodule
