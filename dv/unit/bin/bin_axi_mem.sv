// The binner's memory through the AXI master, with an AXI memory that has no
// read-after-write hold of its own, so the master's hold is the only one.
module bin_axi_mem
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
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
    fsn_axi_ax_t ax;
    longint due;
    logic [127:0] data[$];
    logic [15:0] strb[$];
  } burst_t;

  byte unsigned mem[longint unsigned];

  // settings, with the names of the client-side model
  int write_min = 300;
  int write_max = 600;
  int read_min = 5;
  int read_max = 20;
  int ready_percent = 100;
  int write_cap = 32;
  int read_cap = 32;

  longint unsigned allow_base[2];
  longint unsigned allow_size[2];
  int errors = 0;

  longint now = 0;
  int peak_writes[WRITERS];
  longint total_bursts[WRITERS];
  longint total_beats[WRITERS];
  longint region_bursts[WRITERS][2];
  longint total_reads = 0;
  int client_writes[WRITERS];
  int held_reads = 0;
  fsn_mem_req_t in_flight[WRITERS][$];

  initial begin
    void'($value$plusargs("write_min=%d", write_min));
    void'($value$plusargs("write_max=%d", write_max));
    void'($value$plusargs("read_min=%d", read_min));
    void'($value$plusargs("read_max=%d", read_max));
    void'($value$plusargs("ready_percent=%d", ready_percent));
  end

  // the master, with the binner and the manager as its only clients
  logic [RD_CLIENTS-1:0] rd_req_valid;
  fsn_mem_req_t [RD_CLIENTS-1:0] rd_req;
  logic [RD_CLIENTS-1:0] rd_req_ready;
  logic [RD_CLIENTS-1:0] rd_data_valid;
  fsn_mem_rdata_t [RD_CLIENTS-1:0] rd_data;
  logic [WR_CLIENTS-1:0] wr_req_valid;
  fsn_mem_req_t [WR_CLIENTS-1:0] wr_req;
  logic [WR_CLIENTS-1:0] wr_req_ready;
  logic [WR_CLIENTS-1:0] wr_data_valid;
  fsn_mem_wdata_t [WR_CLIENTS-1:0] wr_data;
  logic [WR_CLIENTS-1:0] wr_data_ready;
  logic [WR_CLIENTS-1:0] wr_rsp_valid;
  fsn_mem_wrsp_t [WR_CLIENTS-1:0] wr_rsp;
  fsn_axi_req_t axi_req;
  fsn_axi_rsp_t axi_rsp;
  fsn_mem_stats_t mem_stats;
  logic err_valid;
  fsn_err_t err;
  fsn_status_t status;

  always_comb begin
    rd_req_valid = '0;
    rd_req = '0;
    rd_req_valid[RD_BIN] = rd_req_valid_i;
    rd_req[RD_BIN] = rd_req_i;
    wr_req_valid = '0;
    wr_req = '0;
    wr_data_valid = '0;
    wr_data = '0;
    for (int w = 0; w < WRITERS; w++) begin
      wr_req_valid[w] = wr_req_valid_i[w];
      wr_req[w] = wr_req_i[w];
      wr_data_valid[w] = wr_data_valid_i[w];
      wr_data[w] = wr_data_i[w];
      wr_req_ready_o[w] = wr_req_ready[w];
      wr_data_ready_o[w] = wr_data_ready[w];
      wr_rsp_valid_o[w] = wr_rsp_valid[w];
      wr_rsp_o[w] = wr_rsp[w];
    end
    rd_req_ready_o = rd_req_ready[RD_BIN];
    rd_data_valid_o = rd_data_valid[RD_BIN];
    rd_data_o = rd_data[RD_BIN];
  end

  fsn_axi #(
      .CFG(CFG)
  ) u_axi (
      .clk_i,
      .rst_ni,
      .rd_req_valid_i(rd_req_valid),
      .rd_req_i(rd_req),
      .rd_req_ready_o(rd_req_ready),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_o(rd_data),
      .rd_data_ready_i({{(RD_CLIENTS - 1) {1'b1}}, rd_data_ready_i}),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_i(wr_req),
      .wr_req_ready_o(wr_req_ready),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_i(wr_data),
      .wr_data_ready_o(wr_data_ready),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_o(wr_rsp),
      .wr_rsp_ready_i({{(WR_CLIENTS - WRITERS) {1'b1}}, wr_rsp_ready_i}),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .mem_stats_o(mem_stats),
      .err_valid_o(err_valid),
      .err_o(err),
      .status_o(status)
  );

  function automatic int pick(int low, int high);
    return low + $urandom_range(high - low);
  endfunction

  function automatic bit allowed(longint unsigned addr, int bytes);
    for (int k = 0; k < 2; k++) begin
      if (addr >= allow_base[k] && addr + bytes <= allow_base[k] + allow_size[k]) return 1;
    end
    return 0;
  endfunction

  function automatic int outstanding_writes(int w);
    return client_writes[w];
  endfunction

  function automatic bit bursts_overlap(fsn_axi_ax_t a, fsn_axi_ax_t b);
    return (a.addr[ADDR_W-1:12] == b.addr[ADDR_W-1:12])
        && ({1'b0, a.addr[11:4]} < {1'b0, b.addr[11:4]} + 9'(b.len) + 9'd1)
        && ({1'b0, b.addr[11:4]} < {1'b0, a.addr[11:4]} + 9'(a.len) + 9'd1);
  endfunction

  function automatic bit mid_burst();
    return w_data.size() != 0;
  endfunction

  function automatic bit idle();
    return status.idle && aw_queue.size() == 0 && w_bursts.size() == 0 && landing.size() == 0 &&
        reads.size() == 0;
  endfunction

  // client-side counts and checks, the peer of the port resets with it
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int w = 0; w < WRITERS; w++) begin
        client_writes[w] = 0;
        in_flight[w].delete();
      end
    end else begin
      for (int w = 0; w < WRITERS; w++) begin
        if (wr_req_valid_i[w] && wr_req_ready_o[w]) begin
          automatic longint unsigned addr = longint'(wr_req_i[w].addr);
          automatic int beats = int'(wr_req_i[w].len) + 1;
          if (!allowed(addr, 16 * beats)) begin
            $error("mem: writer %0d writes outside the pool and header array at %h", w, addr);
            errors++;
          end
          total_bursts[w]++;
          total_beats[w] += beats;
          region_bursts[w][addr>=allow_base[1]&&addr<allow_base[1]+allow_size[1]]++;
          client_writes[w]++;
          if (client_writes[w] > peak_writes[w]) peak_writes[w] = client_writes[w];
          in_flight[w].push_back(wr_req_i[w]);
        end
        if (wr_rsp_valid_o[w] && wr_rsp_ready_i[w]) begin
          client_writes[w]--;
          void'(in_flight[w].pop_front());
        end
      end
      // a read that meets a write in flight relies on the master's hold
      if (rd_req_valid_i && rd_req_ready_o) begin
        total_reads++;
        for (int w = 0; w < WRITERS; w++) begin
          foreach (in_flight[w][k]) begin
            if (in_flight[w][k].addr < rd_req_i.addr + 16 * (rd_req_i.len + 1) &&
                rd_req_i.addr < in_flight[w][k].addr + 16 * (in_flight[w][k].len + 1))
              held_reads++;
          end
        end
      end
    end
  end

  // AXI memory: writes land with their response, reads are answered from what has landed
  burst_t aw_queue[$];
  burst_t landing[$];
  burst_t w_bursts[$];
  burst_t reads[$];
  logic [127:0] w_data[$];
  logic [15:0] w_strb[$];
  int r_beat = 0;
  bit b_taken = 0;
  bit r_taken = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_queue.delete();
      w_bursts.delete();
      landing.delete();
      reads.delete();
      w_data.delete();
      w_strb.delete();
      r_beat = 0;
    end else begin
      now++;
      b_taken = axi_rsp.b_valid && axi_req.b_ready;
      r_taken = axi_rsp.r_valid && axi_req.r_ready;
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        burst_t b;
        b.ax = axi_req.aw;
        aw_queue.push_back(b);
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        w_data.push_back(axi_req.w.data);
        w_strb.push_back(axi_req.w.strb);
        if (axi_req.w.last) begin
          burst_t b;
          b.data = w_data;
          b.strb = w_strb;
          w_bursts.push_back(b);
          w_data.delete();
          w_strb.delete();
        end
      end
      // write data may come before its address
      while (aw_queue.size() != 0 && w_bursts.size() != 0) begin
        automatic burst_t b = aw_queue.pop_front();
        automatic burst_t data = w_bursts.pop_front();
        if (data.data.size() != int'(b.ax.len) + 1) begin
          $error("mem: write data of %0d beats for a burst of %0d", data.data.size(),
                 int'(b.ax.len) + 1);
          errors++;
        end
        b.data = data.data;
        b.strb = data.strb;
        b.due  = now + pick(write_min, write_max);
        landing.push_back(b);
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        for (int k = 0; k < landing.size(); k++) begin
          if (landing[k].ax.id == axi_rsp.b.id) begin
            for (int beat = 0; beat < landing[k].data.size(); beat++) begin
              for (int b = 0; b < 16; b++) begin
                if (landing[k].strb[beat][b])
                  mem[longint'(landing[k].ax.addr)+16*beat+b] = landing[k].data[beat][b*8+:8];
              end
            end
            landing.delete(k);
            break;
          end
        end
      end
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        burst_t b;
        // a read must not leave with or after an overlapping write that has no response yet
        foreach (aw_queue[k]) begin
          if (bursts_overlap(aw_queue[k].ax, axi_req.ar)) begin
            $error("mem: read at %h overlaps the outstanding write at %h", axi_req.ar.addr,
                   aw_queue[k].ax.addr);
            errors++;
          end
        end
        foreach (landing[k]) begin
          if (bursts_overlap(landing[k].ax, axi_req.ar)) begin
            $error("mem: read at %h overlaps the outstanding write at %h", axi_req.ar.addr,
                   landing[k].ax.addr);
            errors++;
          end
        end
        b.ax  = axi_req.ar;
        b.due = now + pick(read_min, read_max);
        reads.push_back(b);
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        r_beat++;
        if (axi_rsp.r.last) begin
          void'(reads.pop_front());
          r_beat = 0;
        end
      end
    end
  end

  // responses in order within an id
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      axi_rsp <= '0;
    end else begin
      automatic int pick_b = -1;
      axi_rsp.aw_ready <= ($urandom_range(99) < ready_percent);
      axi_rsp.w_ready  <= ($urandom_range(99) < ready_percent);
      axi_rsp.ar_ready <= (reads.size() < read_cap) && ($urandom_range(99) < ready_percent);
      // an offered response stays as it is until taken
      if (!axi_rsp.b_valid || b_taken) begin
        for (int k = 0; k < landing.size() && pick_b < 0; k++) begin
          automatic bit older = 0;
          for (int j = 0; j < k; j++) if (landing[j].ax.id == landing[k].ax.id) older = 1;
          if (!older && landing[k].due <= now) pick_b = k;
        end
        axi_rsp.b_valid <= (pick_b >= 0);
        axi_rsp.b <= '0;
        if (pick_b >= 0) axi_rsp.b.id <= landing[pick_b].ax.id;
      end
      if (axi_rsp.r_valid && !r_taken) begin
        axi_rsp.r_valid <= 1'b1;
      end else if (reads.size() == 0 || reads[0].due > now) begin
        axi_rsp.r_valid <= 1'b0;
      end else begin
        automatic logic [127:0] value = '0;
        automatic longint unsigned addr = longint'(reads[0].ax.addr) + 16 * r_beat;
        for (int b = 0; b < 16; b++) if (mem.exists(addr + b)) value[b*8+:8] = mem[addr+b];
        axi_rsp.r_valid <= 1'b1;
        axi_rsp.r.id <= reads[0].ax.id;
        axi_rsp.r.data <= value;
        axi_rsp.r.last <= (r_beat == int'(reads[0].ax.len));
      end
    end
  end

endmodule
