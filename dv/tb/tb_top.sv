module tb_top;

  import fsn_pkg::*;
  import fsn_tb_cfg_pkg::*;
  import fsn_ref_pkg::*;
  import fsn_tb_cmd_pkg::*;
  import fsn_tb_pkg::*;

  // The reset falls before the first clock edge, so that its asynchronous
  // assertion is seen also when the design starts in random two-state values.
  logic clk = 0;
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  fsn_tb_if vif (.clk(clk));

  // shortest reset that the block accepts
  localparam int MinimumResetCycles = 1;

  // The synthesized netlist of the small build has no parameters and no
  // inner signals for the probes, so the update log is not checked on it.
`ifdef GATE_LEVEL
  fsn_top_small dut (
      .clk_i         (clk),
      .rst_ni        (vif.rst_n),
      .cmd_valid_i   (vif.cmd_valid),
      .cmd_i         (vif.cmd),
      .cmd_ready_o   (vif.cmd_ready),
      .vertex_valid_i(vif.vertex_valid),
      .vertex_i      (vif.vertex),
      .vertex_ready_o(vif.vertex_ready),
      .disp_valid_o  (vif.disp_valid),
      .disp_o        (vif.disp),
      .disp_ready_i  (vif.disp_ready),
      .ret_valid_i   (vif.ret_valid),
      .ret_i         (vif.ret),
      .ret_ready_o   (vif.ret_ready),
      .apb_req_i     (vif.apb_req),
      .apb_rsp_o     (vif.apb_rsp),
      .axi_req_o     (vif.axi_req),
      .axi_rsp_i     (vif.axi_rsp),
      .irq_o         (vif.irq),
      .abort_o       (vif.abort)
  );

`else
  fsn_top #(
      .CFG(TB_CFG)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (vif.rst_n),
      .cmd_valid_i   (vif.cmd_valid),
      .cmd_i         (vif.cmd),
      .cmd_ready_o   (vif.cmd_ready),
      .vertex_valid_i(vif.vertex_valid),
      .vertex_i      (vif.vertex),
      .vertex_ready_o(vif.vertex_ready),
      .disp_valid_o  (vif.disp_valid),
      .disp_o        (vif.disp),
      .disp_ready_i  (vif.disp_ready),
      .ret_valid_i   (vif.ret_valid),
      .ret_i         (vif.ret),
      .ret_ready_o   (vif.ret_ready),
      .apb_req_i     (vif.apb_req),
      .apb_rsp_o     (vif.apb_rsp),
      .axi_req_o     (vif.axi_req),
      .axi_rsp_i     (vif.axi_rsp),
      .irq_o         (vif.irq),
      .abort_o       (vif.abort)
  );

  bind fsn_cbe fsn_tb_cbe_probe #(
      .CFG(CFG),
      .retire_t(retire_t)
  ) update_probe (.*);
  bind fsn_zs fsn_tb_zs_probe #(
      .CFG(CFG),
      .zs_req_t(zs_req_t),
      .zs_rsp_t(zs_rsp_t)
  ) update_probe (.*);
  bind fsn_top fsn_tb_timeline_probe #(
      .CFG(CFG)
  ) timeline_probe (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .abort_i(ctrl.abort),
      .list_state_i(5'(u_tsched.u_list.state_q)),
      .list_rec_valid_i(u_tsched.u_list.rec_valid_i),
      .list_rec_tile_i(u_tsched.u_list.rec_kind_i == 2'd0 && !u_tsched.u_list.rec_error_i),
      .list_buffer_busy_i(u_tsched.u_list.buffer_busy_q[u_tsched.u_list.next_buffer_q]),
      .list_block_beat_i(u_tsched.u_list.block_beat_valid_i),
      .list_block_busy_i(u_tsched.u_list.block_busy_q),
      .list_vertex_beat_i(u_tsched.u_list.vertex_beat_valid_i),
      .list_bank_wait_i(u_tsched.u_list.rec_valid_i && u_tsched.u_list.rec_kind_i == 2'd1 &&
                        5'(u_tsched.u_list.state_q) == 5'd5 && !u_tsched.u_list.rec_ready_o),
      .fetch_state_i(4'(u_tsched.u_fetch.state_q)),
      .fetch_tile_valid_i(u_tsched.u_fetch.tile_valid_i),
      .fetch_ahead_full_i(u_tsched.u_fetch.ahead_q >= CFG.tiles_ahead),
      .reads_in_flight_i(5'(u_tsched.u_port.tag_count)),
      .fetch_vertex_waiting_i(u_tsched.u_fetch.vertex_head_valid),
      .fetch_vertex_no_room_i(u_tsched.u_fetch.vertex_head_valid && !u_tsched.u_fetch.vertex_room),
      .fetch_block_waiting_i(u_tsched.u_fetch.block_head_valid),
      .fetch_block_no_room_i(u_tsched.u_fetch.block_head_valid && !u_tsched.u_fetch.block_room),
      .fetch_block_halted_i(u_tsched.u_fetch.block_head_valid && u_tsched.u_fetch.halted),
      .fetch_offer_held_i(u_tsched.u_fetch.req_valid_o && !u_tsched.u_fetch.req_ready_i),
      .fetch_records_full_i(!u_tsched.u_fetch.rec_ready),
      .item_valid_i(item_valid),
      .item_ready_i(item_ready),
      .item_kind_i(item.kind),
      .item_tile_i(item.tile),
      .beat_valid_i(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_quads_i(beat.kind == RITEM_TRIANGLE && |beat.lane_valid),
      .beat_kind_i(beat.kind),
      .beat_quad_count_i(3'($countones(beat.lane_valid))),
      .beat_tile_i(beat.tile),
      .raster_issue_i(u_rast.u_walk.group_valid_q && u_rast.adv),
      .raster_walking_i((u_rast.u_walk.walk_valid_q && !u_rast.u_walk.walk_marker_q &&
                         !u_rast.u_walk.walk_skip_q || u_rast.u_walk.queue_valid) && u_rast.adv),
      .raster_setup_wait_i(u_rast.u_walk.idle_o && !setup_valid),
      .alloc_blocked_i({CFG.lanes{u_qord.beat_valid && u_qord.is_quads}} & u_qord.beat.lane_valid &
                       ~u_qord.alloc_ready),
      .early_killed_i(u_qord.killed),
      .zs_req_valid_i(zs_req_valid),
      .zs_req_ready_i(zs_req_ready),
      .retire_valid_i(retire_valid),
      .retire_ready_i(retire_ready),
      .disp_valid_i(disp_valid_o),
      .disp_ready_i(disp_ready_i),
      .tile_done_valid_i(tile_done_valid),
      .tile_done_ready_i(tile_done_ready),
      .tile_done_i(tile_done.tile),
      .tile_ready_valid_i(tile_ready_valid),
      .tile_ready_ready_i(tile_ready_ready),
      .tile_ready_i(tile_ready.tile),
      .buffer_free_valid_i(buffer_free_valid),
      .buffer_free_i(buffer_free),
      .wout_state_i(4'(u_wout.state_q)),
      .wout_stored_i(u_wout.stored),
      .wout_wr_valid_i(wr_req_valid[WR_WOUT]),
      .wout_wr_ready_i(wr_req_ready[WR_WOUT]),
      .wout_data_valid_i(wr_data_valid[WR_WOUT]),
      .wout_data_ready_i(wr_data_ready[WR_WOUT]),
      .wout_cbuf_valid_i(cbuf_req_valid),
      .wout_cbuf_ready_i(cbuf_req_ready)
  );
  bind fsn_top fsn_tb_abort_probe abort_probe (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .abort_i(ctrl.abort)
  );

`endif

  initial vif.cycle = 0;
  always @(posedge clk) vif.cycle <= vif.cycle + 1;

  // no transfer in reset and in the first cycle after it
  logic rst_q = 0;
  int   reset_faults = 0;
  always @(posedge clk) begin
    if (vif.rst_n !== 1'b1 || rst_q !== 1'b1) begin
      if (vif.cmd_ready !== 1'b0 || vif.vertex_ready !== 1'b0 || vif.ret_ready !== '0 ||
          vif.apb_rsp.pready !== 1'b0 || vif.disp_valid !== '0 ||
          vif.axi_req.aw_valid !== 1'b0 || vif.axi_req.w_valid !== 1'b0 ||
          vif.axi_req.ar_valid !== 1'b0 || vif.irq !== 1'b0 || vif.abort !== 1'b0) begin
        reset_faults++;
        if (reset_faults <= 5)
          $error(
              "cycle %0d: %s: cmd_ready %b vertex_ready %b ret_ready %b pready %b disp_valid %b aw %b w %b ar %b irq %b abort %b",
              vif.cycle,
              vif.rst_n === 1'b1 ? "first cycle after reset" : "in reset",
              vif.cmd_ready,
              vif.vertex_ready,
              vif.ret_ready,
              vif.apb_rsp.pready,
              vif.disp_valid,
              vif.axi_req.aw_valid,
              vif.axi_req.w_valid,
              vif.axi_req.ar_valid,
              vif.irq,
              vif.abort
          );
      end
    end
    rst_q <= vif.rst_n === 1'b1;
  end

  // outputs hold valid and data until ready, and an abort withdraws every dispatch offer
  for (genvar lane = 0; lane < LANES; lane++) begin : g_disp
    assert property (@(posedge clk) disable iff (vif.rst_n !== 1'b1)
        vif.disp_valid[lane] && !vif.disp_ready[lane] |=> vif.abort || (vif.disp_valid[lane] &&
        $stable(
        vif.disp[lane]
    )));
    assert property (@(posedge clk) disable iff (vif.rst_n !== 1'b1)
        vif.abort |-> !vif.disp_valid[lane]);
  end
  assert property (@(posedge clk) disable iff (vif.rst_n !== 1'b1)
      vif.axi_req.aw_valid && !vif.axi_rsp.aw_ready |=> vif.axi_req.aw_valid && $stable(
      vif.axi_req.aw
  ));
  assert property (@(posedge clk) disable iff (vif.rst_n !== 1'b1)
      vif.axi_req.w_valid && !vif.axi_rsp.w_ready |=> vif.axi_req.w_valid && $stable(
      vif.axi_req.w
  ));
  assert property (@(posedge clk) disable iff (vif.rst_n !== 1'b1)
      vif.axi_req.ar_valid && !vif.axi_rsp.ar_ready |=> vif.axi_req.ar_valid && $stable(
      vif.axi_req.ar
  ));

  fsn_tb_env env;

  // reset with an ID read whose access phase falls in the first cycle after it
  task automatic first_cycle_access(fsn_tb_env e, int cycles = 10);
    int waits = 0;
    vif.rst_n <= 0;
    vif.cmd_valid <= 0;
    vif.vertex_valid <= 0;
    vif.ret_valid <= '0;
    vif.disp_ready <= '0;
    vif.apb_req <= '0;
    repeat (cycles) @(posedge clk);
    vif.apb_req <= '{
        psel: 1'b1,
        penable: 1'b0,
        pwrite: 1'b0,
        paddr: REG_ID,
        pwdata: 32'h0,
        pstrb: 4'h0,
        pprot: 3'b000
    };
    @(posedge clk);
    vif.rst_n <= 1;
    vif.apb_req.penable <= 1'b1;
    do begin
      @(posedge clk);
      waits++;
    end while (vif.apb_rsp.pready !== 1'b1 && waits < 100);
    if (vif.apb_rsp.prdata !== 32'h4653_4E01 || vif.apb_rsp.pslverr !== 1'b0)
      e.fail($sformatf(
             "ID read across the reset release gave %h (pslverr %b)",
             vif.apb_rsp.prdata,
             vif.apb_rsp.pslverr
             ));
    if (waits < 2) e.fail("APB access completed in the first cycle after reset");
    vif.apb_req <= '0;
    @(posedge clk);
  endtask

  task automatic check_registers(fsn_tb_env e);
    logic [31:0] value;
    bit slverr;
    logic [31:0] build = {16'(TB_CFG.tags), 8'(TILE), 4'(RTS), 4'(LANES)};
    e.apb.read(REG_BUILD, value);
    if (value !== build) e.fail($sformatf("BUILD %h, expected %h", value, build));
    // STATUS reads 0 while the units initialize after reset, at most 132 cycles, then 1
    begin
      longint unsigned first = vif.cycle;
      e.apb.read(REG_STATUS, value);
      while (value === 32'h0 && vif.cycle - first < 132) e.apb.read(REG_STATUS, value);
      if (value !== 32'h1) begin
        e.fail($sformatf("STATUS %h %0d cycles after reset, expected 1", value, vif.cycle - first));
      end
    end
    e.apb.read(REG_CONTROL, value);
    if (value !== 32'h1) e.fail($sformatf("CONTROL %h after reset, expected 1", value));
    e.apb.read(REG_AGE_LIMIT, value);
    if (value !== 32'd1024) e.fail($sformatf("AGE_LIMIT %h after reset, expected 1024", value));
    e.apb.read(REG_VERTEX_LIMIT, value);
    if (value !== 32'd4096) e.fail($sformatf("VERTEX_LIMIT %h after reset, expected 4096", value));
    e.apb.read(REG_LOG_HEAD, value);
    if (value !== 32'h0001_0000) e.fail($sformatf("LOG_HEAD %h after reset", value));
    e.apb.read(REG_LAST_EPOCH, value);
    if (value !== 32'h0) e.fail($sformatf("LAST_EPOCH %h after reset", value));
    e.apb.read(12'h240, value);
    if (value !== 32'd15000) e.fail($sformatf("DRAM_T_RP %h after reset", value));
    e.apb.access(1, REG_AGE_LIMIT, 32'h1234_5678, 4'b0001, value, slverr);
    e.apb.read(REG_AGE_LIMIT, value);
    if (value !== 32'h0000_0478 || slverr)
      e.fail($sformatf("AGE_LIMIT %h after a strobed write (pslverr %0d)", value, slverr));
    e.apb.write(REG_AGE_LIMIT, 32'd1024);
    e.apb.access(0, 12'h00C, 0, 0, value, slverr);
    if (!slverr) e.fail("no PSLVERR on a read of an unmapped offset");
    e.apb.access(1, REG_ID, 32'hFFFF_FFFF, 4'hF, value, slverr);
    if (!slverr) e.fail("no PSLVERR on a write to ID");
    e.apb.read(REG_ID, value);
    if (value !== 32'h4653_4E01) e.fail($sformatf("ID %h after a write to it", value));
    e.apb.access(0, 12'h0F0, 0, 0, value, slverr);
    if (!slverr) e.fail("no PSLVERR on a read of offset 0x0F0");
  endtask

  task automatic build_scene(string test, fsn_tb_env e);
    case (test)
      "smoke": fsn_tb_tests::smoke(e.scene);
      "list": fsn_tb_tests::lists(e.scene);
      "strip": fsn_tb_tests::strips(e.scene);
      "fan": fsn_tb_tests::fans(e.scene);
      "depth": fsn_tb_tests::depth(e.scene);
      "wmask": fsn_tb_tests::write_masks(e.scene);
      "sizes": fsn_tb_tests::sizes(e.scene);
      "formats": fsn_tb_tests::formats(e.scene);
      "odd_edge": fsn_tb_tests::odd_edge(e.scene);
      "edges": fsn_tb_tests::edges(e.scene);
      "stencil": fsn_tb_tests::stencil(e.scene);
      "malformed": begin
        fsn_tb_tests::malformed(e.scene);
        e.expect_error_bound = 1;
      end
      "pool": begin
        fsn_tb_tests::smoke(e.scene);
        e.scene.pool_chunks = 2;
      end
      "random": fsn_tb_tests::random_scene(e.scene, 4);
      "backpressure": fsn_tb_tests::random_scene(e.scene, 4, 0);
      "load": fsn_tb_tests::load(e.scene);
      "stretch": begin
        fsn_tb_tests::stretch(e.scene);
        e.expect_error_bound = 1;
      end
      "axi_read_error", "axi_write_error": begin
        fsn_tb_tests::lists(e.scene);
        e.targets_defined_after_abort = 0;
        e.expect_error_bound = 1;
        e.tolerate_reclaimed_tags = 1;
        if (test == "axi_read_error") e.dram.read_error_at = 1;
        else begin
          e.dram.write_error_at = 1;
          e.dram.error_resp = AXI_DECERR;
        end
      end
      "bogus": begin
        fsn_tb_tests::depth(e.scene);
        e.bogus_returns = 6;
      end
      "lost": begin
        fsn_tb_tests::lists(e.scene);
        e.lost_percent = 3;
        e.tolerate_reclaimed_tags = 1;
        e.targets_defined_after_abort = 0;
        e.expect_error_bound = 1;
      end
      default: e.fail({"unknown test ", test});
    endcase
  endtask

  // reset in the middle of a random scene, then a smoke pass on fresh surfaces
  task automatic reset_in_traffic(fsn_tb_env e);
    fsn_tb_scene after;
    fsn_ref_model model;
    int wait_cycles = $urandom_range(200, 2000);
    fsn_tb_tests::random_scene(e.scene, 3, 0);
    fork
      e.watchdog();
    join_none
    e.start();
    e.program_registers();
    fork
      begin
        fork
          e.run_streams();
          repeat (wait_cycles) @(posedge clk);
        join_any
        disable fork;
      end
    join
    $display("reset after %0d cycles, %0d command words sent", wait_cycles, e.cmd.words_sent);
    e.cmd.stop = 1;
    // the task holds the reset one cycle beyond its count, for the access phase
    first_cycle_access(e, MinimumResetCycles - 1);
    fsn_tb_updates::clear();

    after = new();
    after.next_address = e.scene.next_address + 40'h100_0000;
    fsn_tb_tests::smoke(after);
    foreach (after.memory[a]) e.dram.memory[a] = after.memory[a];
    model = new();
    e.scene = after;
    e.model = model;
    e.monitor.model = model;
    e.shader.model = model;
    e.cmd = new(vif, e.knobs);
    e.vertex = new(vif, e.knobs, e.cmd);
    e.cmd.packets = after.packets;
    e.vertex.items = after.vertices;
    model.memory = after.memory;
    model.pool_chunks = after.pool_chunks;
    e.shader.dispatches.delete();
    e.program_registers();
    e.run_streams();
    e.wait_idle();
    e.finish_checks();
  endtask

  initial begin
    string test, name;
    vif.rst_n = 1;
    vif.cmd_valid = 0;
    vif.vertex_valid = 0;
    vif.ret_valid = '0;
    vif.disp_ready = '0;
    vif.apb_req = '0;
    vif.axi_rsp = '0;
    if (!$value$plusargs("TEST=%s", test)) test = "smoke";
    if (!$value$plusargs("NAME=%s", name)) name = {"tb_", test};
    fsn_ref_planes::scaled_rule = !$test$plusargs("PLANES_ORIGINAL");
    env = new(vif, name);
    env.check_signatures_enabled = $test$plusargs("SIGNATURES");
`ifdef GATE_LEVEL
    env.check_updates_enabled = 0;
`endif
    void'($value$plusargs("SIGNATURE_DUMP=%s", env.signature_dump));
    void'($value$plusargs("HIZ=%d", env.knobs.hiz));
    void'($value$plusargs("WATCHDOG=%d", env.watchdog_cycles));
    void'($value$plusargs("REVERSE_X=%d", env.reverse_quad_x));
    void'($value$plusargs("REVERSE_Y=%d", env.reverse_quad_y));
    void'($value$plusargs("BARY_DUMP=%s", env.bary_dump));
    void'($value$plusargs("AGE_LIMIT=%d", env.age_limit));
    void'($value$plusargs("REVERSE_HOLD=%d", env.reverse_hold));
    env.dram_extreme = $test$plusargs("DRAM_EXTREME");
    void'($value$plusargs("STIMULUS_SHIFT=%d", env.stimulus_shift));
    if (test == "backpressure") begin
      env.knobs.cmd_gap = 60;
      env.knobs.vertex_gap = 60;
      env.knobs.disp_stall = 70;
      env.knobs.ret_gap = 70;
      env.knobs.axi_stall = 60;
    end
    #1;
    first_cycle_access(env);
    if (test == "regs") begin
      check_registers(env);
    end else if (test == "reset") begin
      reset_in_traffic(env);
    end else if (fsn_tb_tests::runs(test)) begin
      fsn_tb_tests::run(test, env);
    end else if (fsn_tb_color::runs(test)) begin
      fsn_tb_color::run(test, env);
    end else if (fsn_tb_cover::runs(test)) begin
      fsn_tb_cover::run(test, env);
    end else if (test == "clip_slivers") begin
      fsn_tb_slivers::run(env);
    end else if (test == "clip_mesh") begin
      fsn_tb_mesh::run(env);
    end else if (test == "corner_ring") begin
      fsn_tb_mesh::corner_ring(env);
    end else if (test == "stray_draw") begin
      fsn_tb_stray::run(env);
    end else if (fsn_tb_bandwidth::runs(test)) begin
      fsn_tb_bandwidth::run(test, env);
    end else if (test == "surfaces") begin
      fsn_tb_surfaces::run(env);
    end else if (fsn_tb_vport::runs(test)) begin
      fsn_tb_vport::run(test, env);
    end else if (fsn_tb_render::runs(test)) begin
      fsn_tb_render::run(test, env);
    end else if (fsn_tb_holds::runs(test)) begin
      fsn_tb_holds::run(test, env);
    end else if (fsn_tb_corners::runs(test)) begin
      fsn_tb_corners::run(test, env);
    end else if (fsn_tb_counters::runs(test)) begin
      fsn_tb_counters::run(test, env);
    end else begin
      build_scene(test, env);
      env.run_test();
    end
    if (reset_faults > 0) env.fail($sformatf("%0d cycles broke the reset rules", reset_faults));
    env.report();
    if (env.failures > 0) $error("%s failed", name);
    $finish;
  end

endmodule
