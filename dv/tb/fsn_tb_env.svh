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
localparam logic [11:0] REG_LAST_EPOCH = 12'h030;
localparam logic [11:0] REG_LOG_HEAD = 12'h040;
localparam logic [11:0] REG_LOG_INFO_LO = 12'h044;
localparam logic [11:0] REG_LOG_INFO_HI = 12'h048;
localparam logic [11:0] REG_EVENT_0 = 12'h100;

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

  int failures;
  longint unsigned watchdog_cycles = 300000;
  longint unsigned idle_cycle;
  bit expect_error_bound;
  // tile signatures are checked by their own test until write-out computes them
  bit check_signatures_enabled;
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

  function new(virtual fsn_tb_if vif, string name);
    this.vif = vif;
    this.name = name;
    knobs = new();
    scene = new();
    model = new();
    apb = new(vif);
    dram = new(vif, knobs);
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
    cmd.packets = scene.packets;
    vertex.items = scene.vertices;
    model.memory = scene.memory;
    model.pool_chunks = scene.pool_chunks;
    dram.memory = scene.memory;
    fork
      dram.run();
      shader.run();
      monitor.run();
    join_none
  endtask

  task program_registers();
    apb.write(REG_POOL_BASE_LO, 32'(scene.pool_base) & 32'hFFFF_F000);
    apb.write(REG_POOL_BASE_HI, 32'(scene.pool_base >> 32));
    apb.write(REG_POOL_CHUNKS, scene.pool_chunks);
    apb.write(REG_IRQ_ENABLE, 32'hF);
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
    while (vif.cycle < watchdog_cycles) @(posedge vif.clk);
    apb.read(REG_STATUS, status);
    $display("STATUS %h at the watchdog", status);
    fail($sformatf(
         {
           "watchdog at cycle %0d: commands %0d of %0d packets sent (%0d dropped, ",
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
    if (head[17]) fail("the error log overflowed, so entries may be missing");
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
        if (!used[j] && entry_matches(expected[j], log_entries[i])) begin
          used[j] = 1;
          found   = 1;
          break;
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
    bit any_error = model.expected_errors.size() + injected.size() > 0;
    bit any_pass = 0, any_abort = 0;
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
        if (!pass.desc.target_enable[t]) continue;
        if (!pass.aborted) model.target_bytes(pass, t, expected);
        for (
            longint a = d.base; a < longint'(d.base) + longint'(d.pitch) * pass.desc.height; a++
        ) begin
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
        if (check_signatures_enabled && !pass.aborted && pass.desc.write_all)
          check_signatures(pass, t, expected);
      end
    end
  endtask

  task check_signatures(ref_pass pass, int t, ref logic [7:0] expected[longint]);
    int tiles_x = (int'(pass.desc.width) + TILE - 1) / TILE;
    int tiles_y = (int'(pass.desc.height) + TILE - 1) / TILE;
    for (int ty = 0; ty < tiles_y; ty++) begin
      for (int tx = 0; tx < tiles_x; tx++) begin
        logic [31:0] want = model.tile_signature(pass, t, tx, ty, TILE, expected);
        logic [31:0] got;
        longint a = longint'(pass.desc.target[t].signature_base) + 4 * (tiles_x * ty + tx);
        for (int b = 0; b < 4; b++)
        got[8*b+:8] = dram.memory.exists(a + b) ? dram.memory[a+b] : 8'h00;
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

  // every dispatch is a quad of the model, once, with its coverage and barycentrics
  task check_dispatches();
    bit aborted_draws[int];
    foreach (model.passes[p])
      if (model.passes[p].aborted)
        foreach (model.passes[p].draws[d]) aborted_draws[model.passes[p].draws[d].draw_id] = 1;
    foreach (shader.dispatches[i]) begin
      fsn_dispatch_t d = shader.dispatches[i].quad;
      logic [31:0] handle[3];
      string key;
      ref_quad_t q;
      foreach (handle[k]) handle[k] = d.handle[k];
      key = fsn_ref_model::quad_key(d.draw_id, handle, d.quad_x, d.quad_y);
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
      if (!q.early_allowed || q.early_coverage != 0) fail({"quad never dispatched: ", key});
    end
  endtask

  task check_epoch_and_counters();
    logic [31:0] value;
    bit any_abort = 0;
    apb.read(REG_LAST_EPOCH, value);
    if (value[15:0] != 16'(model.epochs + epoch_offset))
      fail($sformatf("LAST_EPOCH %0d, expected %0d", value[15:0], model.epochs + epoch_offset));
    foreach (model.passes[p]) if (model.passes[p].aborted) any_abort = 1;
    if (any_abort) return;
    check_counter(12'h138, model.counts.assembled, "tri_assembled");
    check_counter(12'h130, model.counts.nonfinite, "tri_culled_nonfinite");
    check_counter(12'h12C, model.counts.frustum, "tri_culled_frustum");
    check_counter(12'h124, model.counts.degenerate, "tri_culled_degenerate");
    check_counter(12'h128, model.counts.facing, "tri_culled_facing");
    check_counter(12'h134, model.counts.needs_clip, "tri_needs_clip");
  endtask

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
    if (expect_error_bound) begin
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
    foreach (dram.violations[i]) fail({"AXI: ", dram.violations[i]});
    if (dram.read_error_at > 0 || dram.write_error_at > 0)
      if (!dram.error_sent) fail("the injected AXI error response was never given");
    if (shader.lost_percent > 0 && shader.lost_count == 0) fail("no quad was dispatched to lose");
  endtask

  function void report();
    $display("%0d cycles", vif.cycle);
    if (failures == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d failures", name, failures);
  endfunction
endclass
