// stall knobs shared by every port model, in percent
class fsn_tb_knobs;
  int cmd_gap = 10;
  int vertex_gap = 10;
  int disp_stall = 10;
  int ret_gap = 10;
  int axi_stall = 10;
  int read_latency_min = 100;
  int read_latency_max = 400;
  int write_latency_min = 100;
  int write_latency_max = 400;
  int shader_latency_min = 50;
  int shader_latency_max = 300;
  // hierarchical Z enable forced into every DEPTH packet when 0 or 1
  int hiz = -1;
endclass

// command processor: packets with last, drops the rest of an aborted pass
class fsn_tb_cmd_driver;
  virtual fsn_tb_if vif;
  fsn_tb_knobs knobs;
  fsn_packet packets[$];
  int begun_pass = -1;
  int drop_through = -1;
  bit dropping;
  bit done;
  int words_sent;
  int packets_dropped;
  bit stop;
  // a packet that waits, once reached, until the test releases it
  int hold_packet = -1;
  bit release_packet;
  bit waiting;
  local bit current_is_begin;
  local bit header_accepted;
  local bit abort_noted;

  function new(virtual fsn_tb_if vif, fsn_tb_knobs knobs);
    this.vif   = vif;
    this.knobs = knobs;
  endfunction

  local task send_word(logic [63:0] data, bit last);
    vif.cmd_valid <= 1;
    vif.cmd <= '{data: data, last: last};
    do @(posedge vif.clk); while (!(vif.cmd_ready === 1'b1));
    vif.cmd_valid <= 0;
    words_sent++;
  endtask

  // An abort that rises while a begin packet is under way belongs to the pass
  // before it, so that packet and its pass go on.
  local function void note_abort();
    if (vif.abort !== 1'b1 || abort_noted) return;
    abort_noted = 1;
    if (current_is_begin && header_accepted) begin
      drop_through = begun_pass - 1;
    end else if (current_is_begin) begin
      drop_through = begun_pass;
    end else begin
      drop_through = begun_pass;
      dropping = 1;
    end
  endfunction

  local task watch_abort();
    while (!stop) begin
      @(posedge vif.clk);
      note_abort();
      if (vif.abort !== 1'b1) abort_noted = 0;
    end
  endtask

  task run();
    int index = 0;
    done = 0;
    fork
      watch_abort();
    join_none
    while (index < packets.size()) begin
      fsn_packet p = packets[index];
      note_abort();
      if (dropping && !p.pass_begin) begin
        packets_dropped++;
        index++;
        continue;
      end
      if (p.pass_begin) begin
        while (vif.abort === 1'b1) @(posedge vif.clk);
        dropping = 0;
      end
      if (knobs.hiz >= 0 && p.data[0][7:0] == 8'h13) p.data[0][22] = knobs.hiz[0];
      if (index == hold_packet) begin
        waiting = 1;
        while (!release_packet && !stop) @(posedge vif.clk);
        waiting = 0;
      end
      current_is_begin = p.pass_begin;
      header_accepted  = 0;
      foreach (p.data[i]) begin
        while ($urandom_range(0, 99) < knobs.cmd_gap) @(posedge vif.clk);
        send_word(p.data[i], p.last[i]);
        if (p.pass_begin && i == 0) begin
          begun_pass = p.pass_index;
          header_accepted = 1;
        end
      end
      index++;
    end
    current_is_begin = 0;
    done = 1;
  endtask
endclass

// vertex source: a pass's vertices follow its begin packet, dropped when that pass aborts
class fsn_tb_vertex_driver;
  virtual fsn_tb_if vif;
  fsn_tb_knobs knobs;
  fsn_tb_cmd_driver cmd;
  fsn_tb_vertex_item items[$];
  bit done;
  int dropped;
  // a vertex that waits, once reached, until the test releases it
  int hold_item = -1;
  bit release_item;
  bit waiting;

  function new(virtual fsn_tb_if vif, fsn_tb_knobs knobs, fsn_tb_cmd_driver cmd);
    this.vif   = vif;
    this.knobs = knobs;
    this.cmd   = cmd;
  endfunction

  task run();
    int index = 0;
    done = 0;
    while (index < items.size()) begin
      fsn_tb_vertex_item item = items[index];
      if (item.pass_index <= cmd.drop_through) begin
        dropped++;
        index++;
        continue;
      end
      waiting = index == hold_item && !release_item;
      if (waiting) begin
        @(posedge vif.clk);
        continue;
      end
      if (item.pass_index > cmd.begun_pass || vif.abort === 1'b1 || $urandom_range(
              0, 99
          ) < knobs.vertex_gap) begin
        @(posedge vif.clk);
        continue;
      end
      vif.vertex_valid <= 1;
      vif.vertex <= '{
          x: item.v.x,
          y: item.v.y,
          z: item.v.z,
          w: item.v.w,
          handle: item.v.handle,
          last: item.v.last,
          seq: item.v.seq
      };
      do @(posedge vif.clk); while (!(vif.vertex_ready === 1'b1));
      vif.vertex_valid <= 0;
      index++;
    end
    done = 1;
  endtask
endclass

// monitor of the input streams and abort_o, feeding the reference model in order
class fsn_tb_input_monitor;
  virtual fsn_tb_if vif;
  fsn_ref_model model;
  longint unsigned last_cmd_cycle;
  int abort_edges;
  bit stop;
  bit trace;

  function new(virtual fsn_tb_if vif, fsn_ref_model model);
    this.vif = vif;
    this.model = model;
    trace = $test$plusargs("TRACE");
  endfunction

  task run();
    bit abort_before = 0;
    // a vertex presented while abort_o is high is dropped also when it is taken after
    bit vertex_offered_in_abort = 0;
    while (!stop) begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        abort_before = 0;
        vertex_offered_in_abort = 0;
        continue;
      end
      if (trace && (vif.abort === 1'b1) != abort_before)
        $display("[%0d] abort_o %b", vif.cycle, vif.abort);
      if (vif.abort === 1'b1 && !abort_before) begin
        abort_edges++;
        model.abort_event();
      end
      if (vif.cmd_valid === 1'b1 && vif.cmd_ready === 1'b1) begin
        if (trace)
          $display(
              "[%0d] cmd %h last %b abort %b", vif.cycle, vif.cmd.data, vif.cmd.last, vif.abort
          );
        model.push_word(vif.cmd.data, vif.cmd.last, vif.abort === 1'b1);
        last_cmd_cycle = vif.cycle;
      end
      if (vif.vertex_valid === 1'b1 && vif.vertex_ready === 1'b1) begin
        ref_vertex_t v;
        v.x = vif.vertex.x;
        v.y = vif.vertex.y;
        v.z = vif.vertex.z;
        v.w = vif.vertex.w;
        v.handle = vif.vertex.handle;
        v.last = vif.vertex.last;
        v.seq = vif.vertex.seq;
        if (trace)
          $display(
              "[%0d] vertex seq %0d handle %h last %b abort %b",
              vif.cycle,
              v.seq,
              v.handle,
              v.last,
              vif.abort
          );
        model.push_vertex(v, vif.abort === 1'b1 || vertex_offered_in_abort);
        vertex_offered_in_abort = 0;
      end else if (vif.vertex_valid === 1'b1 && vif.abort === 1'b1) begin
        vertex_offered_in_abort = 1;
      end
      abort_before = vif.abort === 1'b1;
    end
  endtask
endclass

// APB4 requester, one access at a time
class fsn_tb_apb;
  virtual fsn_tb_if vif;
  int waits;
  longint unsigned setup_cycle;
  semaphore lock = new(1);

  function new(virtual fsn_tb_if vif);
    this.vif = vif;
  endfunction

  task access (bit write, logic [11:0] address, logic [31:0] wdata, logic [3:0] strb,
               output logic [31:0] rdata, output bit slverr);
    lock.get();
    vif.apb_req <= '{
        psel: 1'b1,
        penable: 1'b0,
        pwrite: write,
        paddr: address,
        pwdata: wdata,
        pstrb: write ? strb : 4'h0,
        pprot: 3'b000
    };
    @(posedge vif.clk);
    setup_cycle = vif.cycle;
    vif.apb_req.penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge vif.clk);
      waits++;
    end while (!(vif.apb_rsp.pready === 1'b1) && waits < 1000);
    rdata  = vif.apb_rsp.prdata;
    slverr = vif.apb_rsp.pslverr;
    vif.apb_req <= '0;
    @(posedge vif.clk);
    lock.put();
  endtask

  task read(logic [11:0] address, output logic [31:0] data);
    bit slverr;
    access (0, address, 32'h0, 4'h0, data, slverr);
  endtask

  task write(logic [11:0] address, logic [31:0] data);
    logic [31:0] unused;
    bit slverr;
    access (1, address, data, 4'hF, unused, slverr);
  endtask
endclass

// AXI traffic as the DRAM accounting counts it, with the clock of each event
typedef struct {
  longint unsigned cycle;
  longint unsigned read_bytes;
  longint unsigned write_bytes;
  longint unsigned read_bursts;
  longint unsigned write_bursts;
  longint unsigned access_time;
} tb_dram_totals_t;

class fsn_tb_axi_monitor;
  virtual fsn_tb_if vif;
  int unsigned t_rp = 15000;
  int unsigned t_rcd = 15000;
  int unsigned t_ac = 5000;
  int unsigned t_ck = 5000;
  int unsigned width_log2 = 2;
  tb_dram_totals_t totals;
  tb_dram_totals_t history[$];
  bit stop;

  function new(virtual fsn_tb_if vif);
    this.vif = vif;
  endfunction

  // access time of one burst, equation (4) of the display-processor paper
  function longint unsigned burst_time(int len);
    longint unsigned transfers = 16 * (longint'(len) + 1) / (1 << width_log2);
    return longint'(t_rp) + t_rcd + t_ac + 2 * longint'(t_ck) + longint'(t_ck) * transfers / 2;
  endfunction

  // the totals of every event up to and including the cycle
  function tb_dram_totals_t totals_at(longint unsigned cycle);
    tb_dram_totals_t none;
    none = '{default: 0};
    for (int i = history.size() - 1; i >= 0; i--) if (history[i].cycle <= cycle) return history[i];
    return none;
  endfunction

  task run();
    while (!stop) begin
      bit any = 0;
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        totals = '{default: 0};
        history.delete();
        continue;
      end
      if (vif.axi_req.ar_valid === 1'b1 && vif.axi_rsp.ar_ready === 1'b1) begin
        totals.read_bursts++;
        totals.access_time += burst_time(vif.axi_req.ar.len);
        any = 1;
      end
      if (vif.axi_req.aw_valid === 1'b1 && vif.axi_rsp.aw_ready === 1'b1) begin
        totals.write_bursts++;
        totals.access_time += burst_time(vif.axi_req.aw.len);
        any = 1;
      end
      if (vif.axi_rsp.r_valid === 1'b1 && vif.axi_req.r_ready === 1'b1) begin
        totals.read_bytes += 16;
        any = 1;
      end
      if (vif.axi_req.w_valid === 1'b1 && vif.axi_rsp.w_ready === 1'b1) begin
        totals.write_bytes += $countones(vif.axi_req.w.strb);
        any = 1;
      end
      if (any) begin
        totals.cycle = vif.cycle;
        history.push_back(totals);
      end
    end
  endtask
endclass
