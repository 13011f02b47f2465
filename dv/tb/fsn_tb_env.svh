typedef struct {
  fsn_err_code_e code;
  int source;
  bit abort;
  logic [39:0] info;
} tb_log_entry_t;

// register offsets
localparam logic [11:0] REG_ID = 12'h000;
localparam logic [11:0] REG_BUILD = 12'h004;
localparam logic [11:0] REG_CONTROL = 12'h010;
localparam logic [11:0] REG_STATUS = 12'h014;
localparam logic [11:0] REG_IRQ_STATUS = 12'h018;
localparam logic [11:0] REG_IRQ_ENABLE = 12'h01C;
localparam logic [11:0] REG_POOL_BASE_LO = 12'h020;
localparam logic [11:0] REG_POOL_BASE_HI = 12'h024;
localparam logic [11:0] REG_POOL_CHUNKS = 12'h028;
localparam logic [11:0] REG_AGE_LIMIT = 12'h02C;
localparam logic [11:0] REG_VERTEX_LIMIT = 12'h034;
localparam logic [11:0] REG_LAST_EPOCH = 12'h030;
localparam logic [11:0] REG_LOG_HEAD = 12'h040;
localparam logic [11:0] REG_LOG_INFO_LO = 12'h044;
localparam logic [11:0] REG_LOG_INFO_HI = 12'h048;
localparam logic [11:0] REG_EVENT_0 = 12'h100;
localparam logic [11:0] REG_READ_BYTES_LO = 12'h200;
localparam logic [11:0] REG_WRITE_BYTES_LO = 12'h208;
localparam logic [11:0] REG_ACCESS_TIME_LO = 12'h210;
localparam logic [11:0] REG_READ_BURSTS = 12'h218;
localparam logic [11:0] REG_WRITE_BURSTS = 12'h21C;
localparam logic [11:0] REG_DRAM_T_RP = 12'h240;
localparam logic [11:0] REG_DRAM_T_RCD = 12'h244;
localparam logic [11:0] REG_DRAM_T_AC = 12'h248;
localparam logic [11:0] REG_DRAM_T_CK = 12'h24C;
localparam logic [11:0] REG_DRAM_WIDTH = 12'h250;
localparam logic [11:0] REG_DRAM_COUNTERS[7] = '{
    12'h200,
    12'h204,
    12'h208,
    12'h20C,
    12'h210,
    12'h214,
    12'h218
};

class fsn_tb_env;
  virtual fsn_tb_if vif;
  string name;
  fsn_tb_knobs knobs;
  fsn_tb_scene scene;
  fsn_ref_model model;
  fsn_tb_cmd_driver cmd;
  fsn_tb_vertex_driver vertex;
  fsn_tb_input_monitor monitor;
  fsn_tb_apb apb;
  fsn_tb_shader shader;
  fsn_tb_dram dram;
  fsn_tb_updates updates;
  fsn_tb_axi_monitor axi_monitor;
  bit check_dram_enabled = 1;
  bit dram_extreme;
  int stimulus_shift;
  tb_dram_totals_t dram_at_pass[$];
  fsn_cfg_t cfg = TB_CFG;
  bit check_updates_enabled = 1;
  int reverse_quad_x = -1;
  int reverse_quad_y = -1;
  string bary_dump;
  // model quad of each dispatch, as matched by check_dispatches
  string dispatch_keys[int];
  int age_limit;
  int reverse_hold = 600;

  int failures;
  longint unsigned watchdog_cycles = 300000;
  // the watchdog counts from here, which a test of several streams moves to each stream's start
  longint unsigned watchdog_start;
  longint unsigned idle_cycle;
  bit expect_error_bound;
  // tile signatures are checked by their own tests until write-out computes them
  bit check_signatures_enabled;
  // tiles and targets whose write the model skips, and the tile bytes for zlib
  int skipped_tiles;
  int written_tiles;
  string signature_dump;
  bit targets_defined_after_abort = 1;
  int lost_percent;
  int bogus_returns;
  ref_err_t injected[$];
  bit tolerate_reclaimed_tags;
  tb_log_entry_t log_entries[$];
  // epochs that partial renders took, on top of one a pass
  int epoch_offset;
  // failures are printed and kept, for tests that judge many streams by their share
  bit report_only;
  string failure_notes[$];
  int repeated_entries;

  function new(virtual fsn_tb_if vif, string name);
    this.vif = vif;
    this.name = name;
    knobs = new();
    scene = new();
    model = new();
    apb = new(vif);
    dram = new(vif, knobs);
    axi_monitor = new(vif);
  endfunction

  function void fail(string what);
    failures++;
    failure_notes.push_back(what);
    if (report_only) $display("%s: %s", name, what);
    else $error("%s: %s", name, what);
  endfunction

  // ports idle, then reset for some cycles
  task reset_block(int cycles = 10);
    vif.rst_n <= 0;
    vif.cmd_valid <= 0;
    vif.vertex_valid <= 0;
    vif.ret_valid <= '0;
    vif.disp_ready <= '0;
    vif.apb_req <= '0;
    repeat (cycles) @(posedge vif.clk);
    vif.rst_n <= 1;
    @(posedge vif.clk);
  endtask

  // the stimulus is fixed now; models start
  task start();
    cmd = new(vif, knobs);
    vertex = new(vif, knobs, cmd);
    monitor = new(vif, model);
    shader = new(vif, knobs);
    shader.model = model;
    shader.bogus_returns = bogus_returns;
    shader.lost_percent = lost_percent;
    if (reverse_quad_x >= 0) begin
      shader.reverse_enable = 1;
      shader.reverse_x = reverse_quad_x;
      shader.reverse_y = reverse_quad_y;
      shader.reverse_hold = reverse_hold;
    end
    cmd.packets = scene.packets;
    vertex.items = scene.vertices;
    model.memory = scene.memory;
    model.pool_chunks = scene.pool_chunks;
    model.pool_base = scene.pool_base;
    dram.memory = scene.memory;
    fork
      dram.run();
      shader.run();
      monitor.run();
      axi_monitor.run();
      watch_passes();
    join_none
  endtask

  task program_registers();
    apb.write(REG_POOL_BASE_LO, 32'(scene.pool_base) & 32'hFFFF_F000);
    apb.write(REG_POOL_BASE_HI, 32'(scene.pool_base >> 32));
    apb.write(REG_POOL_CHUNKS, scene.pool_chunks);
    apb.write(REG_IRQ_ENABLE, 32'hF);
    if (age_limit > 0) apb.write(REG_AGE_LIMIT, age_limit);
    program_dram_timing();
    // draws that move the stimulus timing of the streams started after this
    repeat (stimulus_shift) void'($urandom);
  endtask

  // DRAM timing other than the reset values, before any traffic. The values
  // come from a hash of the test name rather than the random generator, to
  // leave the stimulus of the run as it was.
  task program_dram_timing();
    int unsigned value[5];
    int unsigned h = 32'h811C_9DC5;
    foreach (name[i]) h = (h ^ name[i]) * 32'h0100_0193;
    foreach (value[i]) begin
      h ^= h << 13;
      h ^= h >> 17;
      h ^= h << 5;
      value[i] = h;
    end
    axi_monitor.t_rp = dram_extreme ? 65535 : 1 + value[0] % 20000;
    axi_monitor.t_rcd = dram_extreme ? 65535 : 1 + value[1] % 20000;
    axi_monitor.t_ac = dram_extreme ? 65535 : 1 + value[2] % 20000;
    axi_monitor.t_ck = dram_extreme ? 65535 : 1 + value[3] % 20000;
    axi_monitor.width_log2 = dram_extreme ? 0 : value[4] % 4;
    apb.write(REG_DRAM_T_RP, axi_monitor.t_rp);
    apb.write(REG_DRAM_T_RCD, axi_monitor.t_rcd);
    apb.write(REG_DRAM_T_AC, axi_monitor.t_ac);
    apb.write(REG_DRAM_T_CK, axi_monitor.t_ck);
    apb.write(REG_DRAM_WIDTH, axi_monitor.width_log2);
  endtask

  // The counters take their inputs through registers, so a read must equal the
  // testbench's totals at one of the few clocks before its setup phase.
  task check_dram_register(logic [11:0] address, bit wide, string what, int pass_index);
    logic [31:0] lo, hi = 0;
    longint unsigned value, setup, expected[$];
    apb.read(address, lo);
    setup = apb.setup_cycle;
    if (wide) apb.read(address + 4, hi);
    value = {hi[15:0], lo};
    for (int back = 0; back <= 6; back++) begin
      tb_dram_totals_t t = axi_monitor.totals_at(setup - back);
      longint unsigned counted = address == REG_READ_BYTES_LO ? t.read_bytes :
          address == REG_WRITE_BYTES_LO ? t.write_bytes :
          address == REG_ACCESS_TIME_LO ? t.access_time :
          address == REG_READ_BURSTS ? t.read_bursts : t.write_bursts;
      if (!wide) counted = counted & 64'hFFFF_FFFF;
      if (counted == value) return;
      expected.push_back(counted);
    end
    fail($sformatf(
         "%s %0d at pass %0d (read at cycle %0d), expected %0d to %0d",
         what,
         value,
         pass_index,
         setup,
         expected[$],
         expected[0]
         ));
  endtask

  task check_dram(int pass_index);
    if (!check_dram_enabled) return;
    check_dram_register(REG_READ_BYTES_LO, 1, "READ_BYTES", pass_index);
    check_dram_register(REG_WRITE_BYTES_LO, 1, "WRITE_BYTES", pass_index);
    check_dram_register(REG_ACCESS_TIME_LO, 1, "ACCESS_TIME", pass_index);
    check_dram_register(REG_READ_BURSTS, 0, "READ_BURSTS", pass_index);
    check_dram_register(REG_WRITE_BURSTS, 0, "WRITE_BURSTS", pass_index);
  endtask

  // The next pass begins only after the final render of the one before, so
  // the counters are checked and a pass's traffic is taken at each begin.
  task watch_passes();
    int seen = 0;
    forever begin
      @(posedge vif.clk);
      if (model.passes.size() < seen) begin
        seen = 0;
        dram_at_pass.delete();
      end
      if (model.passes.size() > seen) begin
        seen = model.passes.size();
        dram_at_pass.push_back(axi_monitor.totals);
        check_dram(seen - 1);
      end
    end
  endtask

  task finish_dram();
    logic [31:0] value;
    tb_dram_totals_t previous = '{default: 0};
    if (!check_dram_enabled) return;
    check_dram(model.passes.size());
    dram_at_pass.push_back(axi_monitor.totals);
    $display("DRAM timing t_RP %0d t_RCD %0d t_AC %0d t_CK %0d, %0d bytes wide", axi_monitor.t_rp,
             axi_monitor.t_rcd, axi_monitor.t_ac, axi_monitor.t_ck, 1 << axi_monitor.width_log2);
    foreach (dram_at_pass[i]) begin
      if (i > 0)
        $display(
            "pass %0d: %0d bytes read, %0d written, %0d and %0d bursts, access time %0d",
            i - 1,
            dram_at_pass[i].read_bytes - previous.read_bytes,
            dram_at_pass[i].write_bytes - previous.write_bytes,
            dram_at_pass[i].read_bursts - previous.read_bursts,
            dram_at_pass[i].write_bursts - previous.write_bursts,
            dram_at_pass[i].access_time - previous.access_time
        );
      previous = dram_at_pass[i];
    end
    apb.write(REG_CONTROL, 32'h5);
    foreach (REG_DRAM_COUNTERS[i]) begin
      apb.read(REG_DRAM_COUNTERS[i], value);
      if (value != 0)
        fail($sformatf("register %h reads %h after COUNTER_CLEAR", REG_DRAM_COUNTERS[i], value));
    end
  endtask

  task run_streams();
    bit running = 1;
    fork
      begin
        fork
          cmd.run();
          vertex.run();
        join
        running = 0;
      end
      drain_log_while(running);
    join
  endtask

  // every stimulus taken, then STATUS.IDLE with nothing outstanding
  task wait_idle();
    logic [31:0] status;
    forever begin
      repeat (32) @(posedge vif.clk);
      read_log();
      apb.read(REG_STATUS, status);
      if (status[0] && shader.in_flight == 0 && !dram.busy()) begin
        idle_cycle = vif.cycle;
        return;
      end
    end
  endtask

  task watchdog();
    logic [31:0] status;
    while (vif.cycle < watchdog_start + watchdog_cycles) @(posedge vif.clk);
    apb.read(REG_STATUS, status);
    $display("STATUS %h at the watchdog", status);
    fail($sformatf(
         {
           "watchdog at cycle %0d: %0d command words sent of %0d packets (%0d dropped, ",
           "done %0d), vertices done %0d, reads %0d and writes %0d outstanding, ",
           "%0d quads at the shader"
         },
         vif.cycle,
         cmd.words_sent,
         scene.packets.size(),
         cmd.packets_dropped,
         cmd.done,
         vertex.done,
         dram.reads_out,
         dram.writes_out,
         shader.in_flight
         ));
    foreach (log_entries[i])
      $display(
          "log entry read before the watchdog: %s source %0d abort %0d info %h",
          log_entries[i].code.name(),
          log_entries[i].source,
          log_entries[i].abort,
          log_entries[i].info
      );
    report();
    $finish;
  endtask

  // the log holds 16 entries, so it is drained while the streams run
  task drain_log_while(ref bit running);
    while (running) begin
      repeat (300) @(posedge vif.clk);
      read_log();
    end
  endtask

  task read_log();
    logic [31:0] head, lo, hi;
    for (int i = 0; i < 200; i++) begin
      tb_log_entry_t e;
      apb.read(REG_LOG_HEAD, head);
      if (head[16]) return;
      apb.read(REG_LOG_INFO_LO, lo);
      apb.read(REG_LOG_INFO_HI, hi);
      e.code   = fsn_err_code_e'(head[7:0]);
      e.source = head[11:8];
      e.abort  = head[12];
      e.info   = {hi[7:0], lo};
      log_entries.push_back(e);
      if (monitor != null && monitor.trace)
        $display(
            "[%0d] log %s source %0d abort %0d info %h",
            vif.cycle,
            e.code.name(),
            e.source,
            e.abort,
            e.info
        );
    end
    fail("error log never reported empty");
  endtask

  task check_log_overflow();
    logic [31:0] head;
    apb.read(REG_LOG_HEAD, head);
    // Returns of reclaimed tags come in bursts from one source, and the log
    // drops a report that finds its source's capture register still full.
    if (head[17] && tolerate_reclaimed_tags) $display("the error log overflowed");
    else if (head[17]) fail("the error log overflowed, so entries may be missing");
  endtask

  function bit entry_matches(ref_err_t x, tb_log_entry_t e);
    return x.code == e.code && (x.source < 0 || x.source == e.source) && x.abort == e.abort &&
        ((x.info ^ e.info) & x.info_mask) == 0;
  endfunction

  task check_errors();
    ref_err_t expected[$] = model.expected_errors;
    bit used[];
    foreach (injected[i]) expected.push_back(injected[i]);
    used = new[expected.size()];
    foreach (log_entries[i]) begin
      bit found = 0;
      foreach (expected[j]) begin
        if (!used[j] && !expected[j].repeats && entry_matches(expected[j], log_entries[i])) begin
          used[j] = 1;
          found   = 1;
          break;
        end
      end
      // an entry that the model expects any number of times, such as a pool overflow
      foreach (expected[j]) begin
        if (!found && expected[j].repeats && entry_matches(expected[j], log_entries[i])) begin
          repeated_entries++;
          found = 1;
        end
      end
      // returns of quads whose tags an abort reclaimed are dropped and logged
      if (!found && tolerate_reclaimed_tags && log_entries[i].source == 5 &&
          !log_entries[i].abort && (log_entries[i].code == ERR_TAG_UNKNOWN ||
                                    log_entries[i].code == ERR_TAG_GENERATION))
        found = 1;
      if (!found)
        fail($sformatf(
             "unexpected log entry %s (0x%02h) source %0d abort %0d info %h",
             log_entries[i].code.name(),
             log_entries[i].code,
             log_entries[i].source,
             log_entries[i].abort,
             log_entries[i].info
             ));
    end
    $display("%0d log entries read, %0d expected", log_entries.size(), expected.size());
    foreach (expected[j])
      if (!used[j] && !expected[j].optional)
        fail($sformatf(
             "missing log entry %s source %0d abort %0d info %h (mask %h)",
             expected[j].code.name(),
             expected[j].source,
             expected[j].abort,
             expected[j].info,
             expected[j].info_mask
             ));
  endtask

  task check_irq();
    logic [31:0] irq_status;
    bit any_error = injected.size() + repeated_entries > 0;
    bit any_pass = 0, any_abort = 0;
    // an optional entry is known only from the log
    foreach (model.expected_errors[i])
      if (!model.expected_errors[i].repeats && !model.expected_errors[i].optional) any_error = 1;
    if (log_entries.size() > 0) any_error = 1;
    foreach (model.passes[p]) begin
      if (model.passes[p].aborted) any_abort = 1;
      else if (model.passes[p].ended) any_pass = 1;
    end
    apb.read(REG_IRQ_STATUS, irq_status);
    if (irq_status[0] != any_error)
      fail($sformatf("IRQ_STATUS.ERROR %0d, expected %0d", irq_status[0], any_error));
    if (irq_status[1] != any_pass)
      fail($sformatf("IRQ_STATUS.PASS_DONE %0d, expected %0d", irq_status[1], any_pass));
    if (irq_status[2] != any_abort)
      fail($sformatf("IRQ_STATUS.ABORT_DONE %0d, expected %0d", irq_status[2], any_abort));
    if ((irq_status[3:0] != 0) != (vif.irq === 1'b1))
      fail($sformatf("irq_o %b with IRQ_STATUS %h", vif.irq, irq_status));
    apb.write(REG_IRQ_STATUS, irq_status);
    repeat (3) @(posedge vif.clk);
    if (vif.irq !== 1'b0) fail("irq_o still asserted three clocks after clearing IRQ_STATUS");
  endtask

  task check_memory();
    foreach (model.passes[p]) begin
      ref_pass pass = model.passes[p];
      if (!pass.ended && !pass.aborted) continue;
      if (pass.aborted && !targets_defined_after_abort) continue;
      for (int t = 0; t < MAX_RTS; t++) begin
        logic [7:0] expected[longint];
        fsn_target_desc_t d = pass.desc.target[t];
        int mismatches = 0;
        // The padding after the last row can hold the next surface.
        longint last = longint'(d.base) + longint'(d.pitch) * (pass.desc.height - 1) +
            longint'((fsn_ref_stream::target_row(
            d, pass.desc.width
        ) + 15) / 16 * 16);
        if (!pass.desc.target_enable[t]) continue;
        if (!pass.aborted) model.target_bytes(pass, t, expected);
        if (check_signatures_enabled && !pass.aborted) check_signatures(pass, t, expected);
        for (longint a = d.base; a < last; a++) begin
          logic [7:0] want = expected.exists(a) ? expected[a] : model.read_memory(a);
          logic [7:0] got = dram.memory.exists(a) ? dram.memory[a] : 8'h00;
          if (got !== want) begin
            mismatches++;
            if (mismatches <= 5)
              fail($sformatf(
                   "pass %0d target %0d byte %h (row %0d, offset %0d): %h, expected %h%s",
                   p,
                   t,
                   a,
                   (a - d.base) / d.pitch,
                   (a - d.base) % d.pitch,
                   got,
                   want,
                   expected.exists(
                       a
                   ) ? "" : " (untouched)"
                   ));
          end
        end
        if (mismatches > 0)
          fail($sformatf(
               "pass %0d target %0d (%0dx%0d, %s, %s, %s, %s%s): %0d bytes differ",
               p,
               t,
               pass.desc.width,
               pass.desc.height,
               d.format.name(),
               d.per_sample ? "per sample" : "resolved",
               d.load ? "load" : "clear",
               pass.desc.depth_format.name(),
               pass.aborted ? ", aborted" : "",
               mismatches
               ));
      end
    end
  endtask

  // A tile is skipped when the signature of its new bytes equals the stored one,
  // unless the pass has write_all. A skipped tile keeps the bytes that memory
  // held before the pass, so they replace the expected ones. Either way the
  // array ends up holding the new signature.
  task check_signatures(ref_pass pass, int t, ref logic [7:0] expected[longint]);
    fsn_target_desc_t d = pass.desc.target[t];
    int tiles_x = (int'(pass.desc.width) + TILE - 1) / TILE;
    int tiles_y = (int'(pass.desc.height) + TILE - 1) / TILE;
    int bpp = bytes_per_pixel(d.format) * (d.per_sample ? 4 : 1);
    for (int ty = 0; ty < tiles_y; ty++) begin
      for (int tx = 0; tx < tiles_x; tx++) begin
        logic [31:0] want = model.tile_signature(pass, t, tx, ty, TILE, expected);
        logic [31:0] stored, got;
        longint a = longint'(d.signature_base) + 4 * (tiles_x * ty + tx);
        for (int b = 0; b < 4; b++) begin
          stored[8*b+:8] = model.read_memory(a + b);
          got[8*b+:8] = dram.memory.exists(a + b) ? dram.memory[a+b] : 8'h00;
        end
        if (signature_dump != "") dump_tile(pass, t, tx, ty, got, expected);
        if (!pass.desc.write_all && stored == want) begin
          skipped_tiles++;
          for (int y = ty * TILE; y < (ty + 1) * TILE && y < pass.desc.height; y++)
          for (int x = tx * TILE; x < (tx + 1) * TILE && x < pass.desc.width; x++)
          for (int b = 0; b < bpp; b++) begin
            longint pixel = longint'(d.base) + longint'(y) * d.pitch + x * bpp + b;
            expected[pixel] = model.read_memory(pixel);
          end
        end else begin
          written_tiles++;
        end
        if (got !== want)
          fail($sformatf(
               "pass %0d target %0d tile (%0d, %0d) signature %h, expected %h",
               pass.index,
               t,
               tx,
               ty,
               got,
               want
               ));
      end
    end
  endtask

  // the stored signature and the bytes that the tile writes, for zlib.crc32
  function void dump_tile(ref_pass pass, int t, int tx, int ty, logic [31:0] stored,
                          ref logic [7:0] expected[longint]);
    fsn_target_desc_t d = pass.desc.target[t];
    int bpp = bytes_per_pixel(d.format) * (d.per_sample ? 4 : 1);
    int file = $fopen(signature_dump, "a");
    string line = $sformatf("tile %0d %0d %0d %0d %08h ", pass.index, t, tx, ty, stored);
    if (file == 0) begin
      fail({"cannot write ", signature_dump});
      return;
    end
    for (int y = ty * TILE; y < (ty + 1) * TILE && y < pass.desc.height; y++)
    for (int x = tx * TILE; x < (tx + 1) * TILE && x < pass.desc.width; x++)
    for (int b = 0; b < bpp; b++) begin
      longint a = longint'(d.base) + longint'(y) * d.pitch + x * bpp + b;
      line = {line, $sformatf("%02h", expected[a])};
    end
    $fdisplay(file, line);
    $fclose(file);
  endfunction

  // every dispatch is a quad of the model, once, with its coverage and barycentrics
  task check_dispatches();
    bit aborted_draws[int];
    // keys of an earlier stream would name another dispatch at the same index
    dispatch_keys.delete();
    foreach (model.passes[p])
      if (model.passes[p].aborted)
        foreach (model.passes[p].draws[d]) aborted_draws[model.passes[p].draws[d].draw_id] = 1;
    foreach (shader.dispatches[i]) begin
      fsn_dispatch_t d = shader.dispatches[i].quad;
      logic [31:0] handle[3];
      string key;
      ref_quad_t q;
      foreach (handle[k]) handle[k] = d.handle[k];
      key = model.dispatch_key(d.draw_id, handle, d.quad_x, d.quad_y, d.coverage);
      if (!model.quads.exists(key)) begin
        if (aborted_draws.exists(int'(d.draw_id))) continue;
        fail($sformatf(
             "dispatch of no model quad: draw %0d quad (%0d, %0d) handles %h %h %h",
             d.draw_id,
             d.quad_x,
             d.quad_y,
             handle[0],
             handle[1],
             handle[2]
             ));
        continue;
      end
      q = model.quads[key];
      dispatch_keys[i] = key;
      model.quads[key].dispatched++;
      if (q.dispatched > 0) fail({"quad dispatched twice: ", key});
      if (shader.dispatches[i].lane != int'(d.tag.idx) % LANES)
        fail($sformatf("tag %h dispatched on lane %0d", d.tag, shader.dispatches[i].lane));
      if (d.coverage == 0) fail({"quad dispatched without coverage: ", key});
      if (d.coverage != q.raster_coverage && !(q.early_allowed && d.coverage == q.early_coverage))
        fail($sformatf(
             "quad %s coverage %h, expected %h (early %h)",
             key,
             d.coverage,
             q.raster_coverage,
             q.early_coverage
             ));
      if (d.front_facing != q.front_facing) fail({"facing of quad ", key});
      // inside the triangle the bound against float64 applies, outside the exact rule
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < 2; k++) begin
          if (q.inside_triangle[p]) begin
            real got = f32_to_real(d.bary[p][k]);
            real error = got - q.b64[p][k];
            if (f32_is_nan(d.bary[p][k]) || (error < 0.0 ? -error : error) > q.bound[p][k])
              fail($sformatf(
                   "quad %s pixel %0d barycentric %0d: %h, float64 %.17g, bound %.3g",
                   key,
                   p,
                   k,
                   d.bary[p][k],
                   q.b64[p][k],
                   q.bound[p][k]
                   ));
          end else if (d.bary[p][k] !== q.bary[p][k]) begin
            fail($sformatf(
                 "quad %s pixel %0d (outside) barycentric %0d: %h, expected %h",
                 key,
                 p,
                 k,
                 d.bary[p][k],
                 q.bary[p][k]
                 ));
          end
        end
      end
    end
    foreach (model.quads[key]) begin
      ref_quad_t q = model.quads[key];
      if (model.passes[q.pass_index].aborted || q.dispatched > 0) continue;
      if ((!q.early_allowed || q.early_coverage != 0) && !q.hiz_rejectable)
        fail({"quad never dispatched: ", key});
    end
  endtask

  // The snapped triangle of a quad, from its vertices by handle and its draw's
  // viewport, projected as the reference does.
  function bit snapped_triangle(int pass_index, int draw_id, logic [31:0] handle[3],
                                output longint x[3], output longint y[3],
                                output logic [31:0] inv_w[3]);
    fsn_state_t st;
    bit draw_found = 0;
    logic [31:0] hw, hh, cx, cy;
    if (pass_index < 0 || pass_index >= model.passes.size()) return 0;
    foreach (model.passes[pass_index].draws[i])
    if (model.passes[pass_index].draws[i].draw_id == 16'(draw_id)) begin
      st = model.passes[pass_index].draws[i].state;
      draw_found = 1;
    end
    if (!draw_found) return 0;
    hw = f32_from_scaled(wide_t'(st.viewport_width), -1);
    hh = f32_from_scaled(wide_t'(st.viewport_height), -1);
    cx = f32_from_scaled(2 * wide_t'(st.viewport_x) + wide_t'(st.viewport_width), -1);
    cy = f32_from_scaled(2 * wide_t'(st.viewport_y) + wide_t'(st.viewport_height), -1);
    for (int i = 0; i < 3; i++) begin
      ref_vertex_t v;
      bit vertex_found = 0;
      foreach (scene.vertices[k])
      if (scene.vertices[k].v.handle == handle[i]) begin
        v = scene.vertices[k].v;
        vertex_found = 1;
        break;
      end
      // a clipped triangle's sub-triangles have vertices of their own
      if (!vertex_found || fsn_ref_model::needs_clip(v, st)) return 0;
      inv_w[i] = f32_recip(v.w);
      x[i] = f32_to_fix_rne(f32_add(f32_mul(f32_mul(v.x, inv_w[i]), hw), cx), 8, FIX_W);
      y[i] = f32_to_fix_rne(f32_add(f32_mul(f32_mul(v.y, inv_w[i]), hh), cy), 8, FIX_W);
    end
    return 1;
  endfunction

  // every dispatched quad of a finished pass with its triangle, for the float64 check after the run
  function void dump_barycentrics(string path);
    int file = $fopen(path, "w");
    int quads = 0;
    if (file == 0) begin
      fail({"cannot write ", path});
      return;
    end
    $fdisplay(file, "barycentrics 1");
    foreach (shader.dispatches[i]) begin
      fsn_dispatch_t d = shader.dispatches[i].quad;
      logic [31:0] handle[3], inv_w[3];
      longint x[3], y[3];
      string key, line;
      ref_triangle prim;
      int pass_index;
      if (!dispatch_keys.exists(i)) continue;
      key = dispatch_keys[i];
      foreach (handle[k]) handle[k] = d.handle[k];
      pass_index = model.quads[key].pass_index;
      if (model.passes[pass_index].aborted) continue;
      prim = model.quad_triangles[key];
      if (prim.clipped) begin
        line = clipped_record(d, prim);
        if (line == "") begin
          $fdisplay(file, "untraced %0d %0d %0d", d.draw_id, d.quad_x, d.quad_y);
          continue;
        end
        $fdisplay(file, line);
        quads++;
        continue;
      end
      if (!snapped_triangle(pass_index, d.draw_id, handle, x, y, inv_w)) begin
        $fdisplay(file, "untraced %0d %0d %0d", d.draw_id, d.quad_x, d.quad_y);
        continue;
      end
      line = $sformatf("quad %0d %0d %0d", d.draw_id, d.quad_x, d.quad_y);
      for (int v = 0; v < 3; v++) line = {line, $sformatf(" %0d %0d %h", x[v], y[v], inv_w[v])};
      // unclipped vertices carry the barycentrics (0, 0), (1, 0) and (0, 1)
      line = {line, " 00000000 00000000 3f800000 00000000 00000000 3f800000"};
      for (int p = 0; p < 4; p++)
      for (int k = 0; k < 2; k++) line = {line, $sformatf(" %h", d.bary[p][k])};
      $fdisplay(file, line);
      quads++;
    end
    $fdisplay(file, "end %0d", quads);
    $fclose(file);
  endfunction

  // The model's sub-triangle with its vertex barycentrics, then the original
  // clip-space triangle by handle and the draw's viewport, so that the check can
  // trace the barycentrics back to the original vertices. Empty when not found.
  function string clipped_record(fsn_dispatch_t d, ref_triangle prim);
    fsn_state_t st = prim.draw.state;
    string line = $sformatf("clipped %0d %0d %0d", d.draw_id, d.quad_x, d.quad_y);
    for (int v = 0; v < 3; v++)
    line = {line, $sformatf(" %0d %0d %h", prim.x[v], prim.y[v], prim.inv_w[v])};
    for (int v = 0; v < 3; v++)
    line = {line, $sformatf(" %h %h", prim.bary[v][0], prim.bary[v][1])};
    for (int p = 0; p < 4; p++)
    for (int k = 0; k < 2; k++) line = {line, $sformatf(" %h", d.bary[p][k])};
    for (int i = 0; i < 3; i++) begin
      bit found = 0;
      foreach (scene.vertices[k]) begin
        if (scene.vertices[k].v.handle != d.handle[i]) continue;
        line = {
          line,
          $sformatf(
              " %h %h %h", scene.vertices[k].v.x, scene.vertices[k].v.y, scene.vertices[k].v.w
          )
        };
        found = 1;
        break;
      end
      if (!found) return "";
    end
    line = {
      line,
      $sformatf(
          " %0d %0d %0d %0d", st.viewport_x, st.viewport_y, st.viewport_width, st.viewport_height
      )
    };
    return line;
  endfunction

  task check_epoch_and_counters();
    logic [31:0] value;
    bit any_abort = 0;
    apb.read(REG_LAST_EPOCH, value);
    // every partial render takes an epoch of its own
    if (model.epochs_exact() ? value[15:0] != 16'(model.epochs + epoch_offset) :
        value[15:0] < 16'(model.epochs + epoch_offset))
      fail($sformatf(
           "LAST_EPOCH %0d, expected %s%0d",
           value[15:0],
           model.epochs_exact() ? "" : "at least ",
           model.epochs + epoch_offset
           ));
    foreach (model.passes[p]) if (model.passes[p].aborted) any_abort = 1;
    if (any_abort) return;
    check_counter(12'h138, model.counts.assembled, "tri_assembled");
    check_counter(12'h130, model.counts.nonfinite, "tri_culled_nonfinite");
    check_counter(12'h12C, model.counts.frustum, "tri_culled_frustum");
    check_counter(12'h124, model.counts.degenerate, "tri_culled_degenerate");
    check_counter(12'h128, model.counts.facing, "tri_culled_facing");
    check_counter(12'h134, model.counts.needs_clip, "tri_needs_clip");
  endtask

  // per-sample updates of the tile buffers against the model's update log
  function void check_updates();
    updates = new(model, shader, cfg.tile_size, cfg.render_targets);
    updates.check();
    foreach (updates.failures[i]) fail({"update log: ", updates.failures[i]});
  endfunction

  task check_counter(logic [11:0] address, int expected, string what);
    logic [31:0] value;
    apb.read(address, value);
    if (value != expected) fail($sformatf("%s counter %0d, expected %0d", what, value, expected));
  endtask

  // the whole run of a test after its scene is built
  task run_test();
    fork
      watchdog();
    join_none
    start();
    program_registers();
    run_streams();
    wait_idle();
    finish_checks();
  endtask

  task finish_checks();
    model.finish();
    begin
      int updates = 0;
      foreach (model.passes[p]) updates += model.passes[p].log.size();
      $display(
          "model: %0d passes, %0d triangles, %0d quads, %0d sample updates, %0d dispatches seen",
          model.passes.size(), model.counts.assembled, model.quads.size(), updates,
          shader.dispatches.size());
    end
    foreach (model.notes[i]) $display("model: %s", model.notes[i]);
    // the idle bound holds after every logged error, not only the injected ones
    if (expect_error_bound || log_entries.size() > 0) begin
      longint unsigned reference = dram.last_response_cycle > monitor.last_cmd_cycle ?
          dram.last_response_cycle : monitor.last_cmd_cycle;
      if (idle_cycle > reference + 10000)
        fail($sformatf(
             "idle at cycle %0d, more than 10,000 cycles after cycle %0d", idle_cycle, reference));
    end
    if (dram.error_sent) begin
      ref_err_t e;
      e.code = dram.error_resp == AXI_SLVERR ? ERR_AXI_SLVERR : ERR_AXI_DECERR;
      e.source = 7;
      e.abort = 1;
      e.info = dram.error_address;
      e.info_mask = '1;
      e.optional = 0;
      injected.push_back(e);
    end
    for (int i = 0; i < shader.bogus_sent; i++) begin
      ref_err_t e;
      e.code = ERR_TAG_UNKNOWN;
      e.source = 5;
      e.abort = 0;
      e.info = '0;
      e.info_mask = '0;
      e.optional = 0;
      injected.push_back(e);
    end
    if (shader.bogus_returns > 0 && shader.bogus_sent == 0) fail("no spurious return was sent");
    if (shader.lost_count > 0) begin
      ref_err_t e;
      e.code = ERR_QUAD_LOST;
      e.source = 5;
      e.abort = 1;
      e.info = '0;
      e.info_mask = '0;
      e.optional = 0;
      injected.push_back(e);
    end
    read_log();
    check_log_overflow();
    check_errors();
    check_irq();
    check_memory();
    check_dispatches();
    check_epoch_and_counters();
    if (check_updates_enabled) check_updates();
    if (bary_dump != "") dump_barycentrics(bary_dump);
    finish_dram();
    foreach (dram.violations[i]) fail({"AXI: ", dram.violations[i]});
    check_unstrobed();
    if (dram.read_error_at > 0 || dram.write_error_at > 0)
      if (!dram.error_sent) fail("the injected AXI error response was never given");
    if (shader.lost_percent > 0 && shader.lost_count == 0) fail("no quad was dispatched to lose");
    if (reverse_quad_x >= 0 && shader.reversed_quads < 2)
      fail($sformatf(
           "%0d returns at quad (%0d, %0d) were given back in reverse order, expected two or more",
           shader.reversed_quads,
           reverse_quad_x,
           reverse_quad_y
           ));
    if (reverse_quad_x >= 0)
      $display(
          "%0d returns at quad (%0d, %0d) given back youngest first",
          shader.reversed_quads,
          reverse_quad_x,
          reverse_quad_y
      );
  endtask

  // The binner and the manager send a write beat without strobes into the pool
  // or a header array only between two strobed beats of its burst.
  function void check_unstrobed();
    int count = 0;
    longint unsigned pool_low = scene.pool_base & ~longint'(40'hFFF);
    longint unsigned pool_high = pool_low + 4096 * longint'(scene.pool_chunks);
    foreach (dram.unstrobed[i]) begin
      longint unsigned a = dram.unstrobed[i];
      string where = "";
      if (a >= pool_low && a < pool_high) where = "the pool";
      foreach (model.passes[p]) begin
        int tile = TB_CFG.tile_size;
        longint unsigned low = model.passes[p].desc.header_base;
        longint unsigned tiles = longint'((int'(model.passes[p].desc.width) + tile - 1) / tile) *
            ((int'(model.passes[p].desc.height) + tile - 1) / tile);
        if (a >= low && a < low + 16 * tiles) where = $sformatf("the header array of pass %0d", p);
      end
      if (where == "") continue;
      count++;
      if (count <= 5)
        fail($sformatf(
             "write beat at %h in %s has no strobe and no strobed beat on one side (%s)",
             a,
             where,
             dram.unstrobed_bursts[i]
             ));
    end
    if (count > 5) fail($sformatf("%0d such write beats without strobes in all", count));
    dram.unstrobed.delete();
    dram.unstrobed_bursts.delete();
  endfunction

  function void report();
    $display("%0d cycles", vif.cycle);
    if (failures == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d failures", name, failures);
  endfunction
endclass
