module tb_cfe;
  import fsn_pkg::*;
  import tb_cfe_pkg::*;

`ifdef TB_SMALL
  localparam fsn_cfg_t CFG = FSN_CFG_SMALL;
`else
  localparam fsn_cfg_t CFG = FSN_CFG_LARGE;
`endif
  localparam int Targets = CFG.render_targets;
  localparam int Slots = STATE_SETS;

  // register offsets
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegBuild = 12'h004;
  localparam bit [11:0] RegControl = 12'h010;
  localparam bit [11:0] RegStatus = 12'h014;
  localparam bit [11:0] RegIrqStatus = 12'h018;
  localparam bit [11:0] RegIrqEnable = 12'h01C;
  localparam bit [11:0] RegPoolBaseLo = 12'h020;
  localparam bit [11:0] RegPoolBaseHi = 12'h024;
  localparam bit [11:0] RegPoolChunks = 12'h028;
  localparam bit [11:0] RegAgeLimit = 12'h02C;
  localparam bit [11:0] RegLastEpoch = 12'h030;
  localparam bit [11:0] RegLogHead = 12'h040;
  localparam bit [11:0] RegLogInfoLo = 12'h044;
  localparam bit [11:0] RegLogInfoHi = 12'h048;
  localparam bit [11:0] RegEventBase = 12'h100;
  localparam bit [11:0] RegReadBytesLo = 12'h200;
  localparam bit [11:0] RegTimeLo = 12'h210;
  localparam bit [11:0] RegReadBursts = 12'h218;
  localparam bit [11:0] RegTrp = 12'h240;
  localparam bit [11:0] RegDramWidth = 12'h250;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cmd_valid;
  fsn_cmd_t cmd;
  logic cmd_ready;
  fsn_apb_req_t apb_req;
  fsn_apb_rsp_t apb_rsp;
  logic irq;
  logic abort;
  logic draw_valid;
  fsn_draw_t draw;
  logic draw_ready;
  fsn_state_t [Slots-1:0] state;
  logic release_valid;
  slot_t release_slot;
  fsn_ctrl_t ctrl;
  fsn_pass_t pass;
  fsn_status_t [UNITS-1:0] status;
  logic [ERR_SOURCES-1:0] err_valid;
  fsn_err_t [ERR_SOURCES-1:0] err;
  fsn_events_t events;
  fsn_mem_stats_t mem_stats;

  always #1 clk = !clk;

  fsn_cfe #(
      .CFG(CFG)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cmd_valid_i(cmd_valid),
      .cmd_i(cmd),
      .cmd_ready_o(cmd_ready),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .irq_o(irq),
      .abort_o(abort),
      .draw_valid_o(draw_valid),
      .draw_o(draw),
      .draw_ready_i(draw_ready),
      .state_o(state),
      .slot_release_valid_i(release_valid),
      .slot_release_i(release_slot),
      .slot_fill_valid_o(),
      .slot_fill_o(),
      .ctrl_o(ctrl),
      .pass_o(pass),
      .vertex_limit_o(),
      .status_i(status),
      .err_valid_i(err_valid),
      .err_i(err),
      .events_i(events),
      .mem_stats_i(mem_stats)
  );

  cfe_model model;
  string test_name;
  string pass_name;
  int failures = 0;
  int unsigned cycle = 0;

  // knobs
  int unsigned watchdog = 1_000_000;
  int cmd_idle_percent = 20;
  int draw_stall_percent = 30;
  bit hold_releases = 0;
  bit poll_log = 1;
  bit expect_log_overflow = 0;

  task automatic fail(string message);
    failures++;
    $error("%0t: %s", $time, message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $fatal(1, "watchdog: no end after %0d cycles", watchdog);
    end
  end

  // command driver
  word_t stream[$];

  initial begin
    cmd_valid = 1'b0;
    cmd = '0;
    forever begin
      @(posedge clk);
      if (cmd_valid && cmd_ready) void'(stream.pop_front());
      if (!rst_n) begin
        cmd_valid <= 1'b0;
      end else if (!cmd_valid || cmd_ready) begin
        if (rst_n && stream.size() > 0 && $urandom_range(0, 99) >= cmd_idle_percent) begin
          cmd_valid <= 1'b1;
          cmd.data  <= stream[0].data;
          cmd.last  <= stream[0].last;
        end else begin
          cmd_valid <= 1'b0;
        end
      end
    end
  end

  task automatic send(packet_t packet);
    model.packet(packet);
    foreach (packet[i]) stream.push_back(packet[i]);
  endtask

  task automatic wait_stream();
    while (stream.size() > 0 || cmd_valid) @(posedge clk);
  endtask

  // primitive assembly responder
  int draws_seen = 0;
  int discards_seen = 0;
  int pass_ends_seen = 0;
  int slot_count[Slots];
  int last_slot = -1;
  bit abort_seen = 0;
  bit abort_due = 0;
  bit [15:0] abort_due_seq;
  int unsigned abort_deadline;
  bit end_handed = 0;

  typedef struct {
    int slot;
    int unsigned due;
  } release_t;
  release_t releases[$];

  initial begin
    draw_ready = 1'b0;
    forever begin
      @(posedge clk);
      draw_ready <= ($urandom_range(0, 99) >= draw_stall_percent);
    end
  end

  always @(posedge clk) begin
    if (abort) abort_seen = 1;
    if (abort) begin
      abort_due = 0;
    end else if (abort_due && cycle > abort_deadline) begin
      fail($sformatf("discarded draw %0d of a pass without abort_o", abort_due_seq));
      abort_due = 0;
    end
    // a pool release after a partial render keeps the pass's state slots
    if (rst_n && ctrl.pool_release && ctrl.phase == PHASE_IDLE) begin
      foreach (slot_count[s]) slot_count[s] = 0;
      last_slot = -1;
    end
    if (rst_n && draw_valid && draw_ready) begin
      exp_draw_t e;
      if (model.draws.size() == 0) begin
        fail($sformatf("draw header seq %0d without an expected one", draw.seq));
      end else begin
        e = model.draws.pop_front();
        if (draw.pass_end != e.pass_end || draw.discard != e.discard) begin
          fail($sformatf(
               "draw header pass_end %0b discard %0b, expected %0b %0b (seq %0d, expected %0d)",
               draw.pass_end,
               draw.discard,
               e.pass_end,
               e.discard,
               draw.seq,
               e.seq
               ));
        end else if (!e.pass_end && (draw.seq != e.seq || draw.draw_id != e.draw_id)) begin
          fail($sformatf(
               "draw seq %0d id %0d, expected %0d %0d", draw.seq, draw.draw_id, e.seq, e.draw_id));
        end else if (!e.pass_end && !e.discard) begin
          if (draw.topology != e.topology || draw.restart != e.restart || draw.count != e.count) begin
            fail($sformatf("draw %0d fields differ", e.seq));
          end
          if (e.new_slot && (slot_count[draw.slot] != 0 || int'(draw.slot) == last_slot)) begin
            fail($sformatf("draw %0d took slot %0d, which is not free", e.seq, draw.slot));
          end
          if (!e.new_slot && int'(draw.slot) != last_slot) begin
            fail($sformatf(
                 "draw %0d took slot %0d, expected the previous slot %0d",
                 e.seq,
                 draw.slot,
                 last_slot
                 ));
          end
          if (state[draw.slot] !== e.state) begin
            fail($sformatf(
                 "draw %0d slot %0d state %h, expected %h",
                 e.seq,
                 draw.slot,
                 state[draw.slot],
                 e.state
                 ));
          end
          slot_count[draw.slot]++;
          last_slot = draw.slot;
          releases.push_back('{slot: draw.slot, due: cycle + $urandom_range(2, 40)});
          draws_seen++;
        end else if (e.discard && !e.pass_end) begin
          // abort_o falls once the units have drained, so it need not last until the draw, and it
          // rises with ctrl_o.abort, up to two cycles after the header of a malformed draw
          if (e.in_pass && !abort_seen && !abort_due) begin
            abort_due = 1;
            abort_due_seq = e.seq;
            abort_deadline = cycle + 4;
          end
          discards_seen++;
        end
        if (e.pass_end) begin
          abort_seen = 0;
          pass_ends_seen++;
          if (!e.discard) end_handed = 1;
        end
      end
    end
  end

  // binner and tile scheduler responders
  int binning_delay;
  bit binning_busy = 0;
  bit rendering = 0;
  int render_delay;
  int abort_rises = 0;
  int abort_out_rises = 0;
  logic abort_q = 1'b0;
  logic abort_out_q = 1'b0;
  int passes_done = 0;
  fsn_phase_e phase_q = PHASE_IDLE;

  // overflows: a number at the end of binning per pass, or one now on request
  int pass_overflows[$];
  int overflows_left = 0;
  bit overflow_now = 0;
  bit overflowing = 0;
  bit flushing = 0;
  int flush_delay;
  bit rebin = 0;
  bit render_partial = 0;
  int partials_done = 0;
  int partial_epoch_errors = 0;
  logic [15:0] pass_first_epoch;
  logic [15:0] partial_epoch;
  addr_t pool_base_expected = '0;
  int pool_chunks_expected = 0;

  initial begin
    release_valid = 1'b0;
    release_slot = '0;
    status = '0;
    foreach (status[u]) status[u].idle = 1'b1;
  end

  always @(posedge clk) begin
    release_valid <= 1'b0;
    status[UNIT_BIN].binning_done <= 1'b0;
    status[UNIT_BIN].flush_done <= 1'b0;
    status[UNIT_TSCHED].render_done <= 1'b0;
    abort_q <= ctrl.abort;
    phase_q <= ctrl.phase;
    // the first clock edge resets a register that started at a random value
    if (rst_n && ctrl.abort && !abort_q) abort_rises++;
    abort_out_q <= abort;
    if (rst_n && abort && !abort_out_q) abort_out_rises++;

    // releases in order of their due time
    if (ctrl.abort) begin
      releases.delete();
      end_handed = 0;
      binning_busy = 0;
      rendering = 0;
      overflowing = 0;
      overflow_now = 0;
      flushing = 0;
      rebin = 0;
    end else if (!hold_releases && releases.size() > 0 && releases[0].due <= cycle) begin
      automatic release_t r = releases.pop_front();
      release_valid <= 1'b1;
      release_slot  <= slot_t'(r.slot);
      slot_count[r.slot]--;
    end

    if (end_handed && releases.size() == 0 && !binning_busy) begin
      binning_busy = 1;
      binning_delay = $urandom_range(1, 20);
      end_handed = 0;
    end
    if (binning_busy) begin
      if (binning_delay == 0 && overflows_left > 0) begin
        overflows_left--;
        overflow_now = 1;
        binning_busy = 0;
        rebin = 1;
      end else if (binning_delay == 0) begin
        status[UNIT_BIN].binning_done <= 1'b1;
        binning_busy = 0;
      end else begin
        binning_delay--;
      end
    end

    // overflow until the flush starts, then the flush
    if (ctrl.phase == PHASE_BIN && !ctrl.abort && overflow_now && !overflowing && !flushing) begin
      overflowing  = 1;
      overflow_now = 0;
    end
    if (overflowing && ctrl.flush) begin
      overflowing = 0;
      flushing = 1;
      flush_delay = $urandom_range(0, 20);
    end else if (flushing) begin
      if (!ctrl.flush) fail("flush dropped before flush_done");
      if (flush_delay == 0) begin
        status[UNIT_BIN].flush_done <= 1'b1;
        flushing = 0;
      end else begin
        flush_delay--;
      end
    end
    status[UNIT_BIN].overflow <= overflowing && !ctrl.flush;

    // resumed binning after a partial render
    if (rst_n && ctrl.pool_release && ctrl.phase == PHASE_BIN) begin
      if (ctrl.epoch != partial_epoch + 16'd1 || ctrl.first_epoch != pass_first_epoch) begin
        fail($sformatf(
             "resumed in epoch %0d (first %0d), expected %0d (first %0d)",
             ctrl.epoch,
             ctrl.first_epoch,
             partial_epoch + 16'd1,
             pass_first_epoch
             ));
      end
      if (rebin) begin
        binning_busy = 1;
        binning_delay = $urandom_range(1, 20);
        rebin = 0;
      end
    end
    if (rst_n && ctrl.render_start) begin
      rendering = 1;
      render_partial = ctrl.render_partial;
      render_delay = $urandom_range(1, 30);
      if (ctrl.render_partial != (ctrl.phase == PHASE_PARTIAL))
        fail("render_partial differs from the phase");
      if (ctrl.render_partial) partial_epoch = ctrl.epoch;
    end
    if (rendering) begin
      if (render_delay == 0) begin
        status[UNIT_TSCHED].render_done <= 1'b1;
        rendering = 0;
        if (render_partial) partials_done++;
        else passes_done++;
      end else begin
        render_delay--;
      end
    end
    status[UNIT_BIN].idle <= releases.size() == 0 && !binning_busy && !end_handed;
    status[UNIT_TSCHED].idle <= !rendering;
    status[UNIT_PBM].idle <= !flushing && !overflowing;

    // pass start
    if (rst_n && ctrl.phase == PHASE_BIN && phase_q == PHASE_IDLE) begin
      if (model.epochs.size() == 0) begin
        fail("a pass started that the model did not start");
      end else begin
        automatic int e = model.epochs.pop_front();
        if (ctrl.epoch != 16'(e) || ctrl.first_epoch != 16'(e)) begin
          fail($sformatf("pass epoch %0d, expected %0d", ctrl.epoch, e));
        end
      end
      pass_first_epoch = ctrl.first_epoch;
      overflows_left   = (pass_overflows.size() > 0) ? pass_overflows.pop_front() : 0;
      if (ctrl.pool_base != pool_base_expected || ctrl.pool_chunks != CHUNK_W'(pool_chunks_expected)) begin
        fail("pool in ctrl differs from the registers");
      end
    end
  end

  // APB master
  semaphore apb_lock = new(1);

  initial begin
    apb_req = '0;
  end

  task automatic apb_access(bit write, bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                            output bit [31:0] rdata, output bit error);
    apb_lock.get(1);
    @(posedge clk);
    apb_req.psel <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite <= write;
    apb_req.paddr <= address;
    apb_req.pwdata <= data;
    apb_req.pstrb <= write ? strobe : 4'h0;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    do @(posedge clk); while (!apb_rsp.pready);
    rdata = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    apb_req.psel <= 1'b0;
    apb_req.penable <= 1'b0;
    apb_lock.put(1);
  endtask

  task automatic reg_write(bit [11:0] address, bit [31:0] data, bit expect_error = 0,
                           bit [3:0] strobe = 4'hF);
    bit [31:0] rdata;
    bit error;
    apb_access(1, address, data, strobe, rdata, error);
    if (error != expect_error)
      fail($sformatf("write %h: pslverr %0b, expected %0b", address, error, expect_error));
  endtask

  task automatic reg_read(bit [11:0] address, output bit [31:0] data, input bit expect_error = 0);
    bit error;
    apb_access(0, address, '0, '0, data, error);
    if (error != expect_error)
      fail($sformatf("read %h: pslverr %0b, expected %0b", address, error, expect_error));
  endtask

  task automatic reg_check(bit [11:0] address, bit [31:0] expected, bit [31:0] mask = '1);
    bit [31:0] data;
    reg_read(address, data);
    if ((data & mask) != (expected & mask)) begin
      fail($sformatf("register %h reads %h, expected %h (mask %h)", address, data, expected, mask));
    end
  endtask

  // error log reader
  typedef struct {
    byte unsigned code;
    int source;
    bit abort;
    bit [39:0] info;
  } log_entry_t;

  log_entry_t other_errors[$];
  int command_errors_seen = 0;
  int sequence_errors_seen = 0;

  task automatic drain_log();
    bit [31:0] head;
    bit [31:0] low;
    bit [31:0] high;
    forever begin
      reg_read(RegLogHead, head);
      if (head[17] && !expect_log_overflow) fail("error log overflow");
      if (head[16]) break;
      if (!irq) fail("an error is logged but irq is low");
      reg_read(RegLogInfoLo, low);
      reg_read(RegLogInfoHi, high);
      if (int'(head[11:8]) == SourceCommand) begin
        exp_err_t e;
        command_errors_seen++;
        if (model.errors.size() == 0) begin
          fail($sformatf(
               "command error %h info %h without an expected one", head[7:0], {high[7:0], low}));
        end else begin
          e = model.errors.pop_front();
          if (head[7:0] != e.code || {high[7:0], low} != e.info || head[12] != e.abort) begin
            fail($sformatf(
                 "command error %h info %h abort %0b, expected %h %h %0b",
                 head[7:0],
                 {
                   high[7:0], low
                 },
                 head[12],
                 e.code,
                 e.info,
                 e.abort
                 ));
          end
        end
      end else begin
        if (int'(head[11:8]) == SourceSequence) sequence_errors_seen++;
        other_errors.push_back('{code: head[7:0], source: head[11:8], abort: head[12],
                               info: {high[7:0], low}});
      end
    end
  endtask

  initial begin
    wait (rst_n);
    forever begin
      repeat (40) @(posedge clk);
      if (poll_log) begin
        drain_log();
      end
    end
  end

  // one pass of a few draws, state packets in between
  bit [15:0] seq = 0;

  task automatic send_pass(int draws, int state_percent = 50);
    send(begin_packet(random_pass(Targets)));
    for (int d = 0; d < draws; d++) begin
      while ($urandom_range(0, 99) < state_percent) send(random_state_packet(Targets));
      send(draw_packet(
           2'($urandom_range(
               0, 2
           )),
           1'($urandom),
           1'($urandom),
           1'($urandom),
           seq++,
           16'($urandom),
           $urandom_range(
               1, 5000)
           ));
    end
    send(single(OpEnd));
  endtask

  task automatic finish_test(int extra_aborts = 0);
    bit [31:0] data;
    int guard = 0;
    wait_stream();
    while ((model.draws.size() > 0 || ctrl.phase != PHASE_IDLE || !dut.seq_idle) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    repeat (50) @(posedge clk);
    poll_log = 0;
    drain_log();
    if (model.draws.size() != 0)
      fail($sformatf("%0d draw headers never arrived", model.draws.size()));
    if (model.errors.size() != 0)
      fail($sformatf("%0d command errors never logged", model.errors.size()));
    if (model.epochs.size() != 0) fail($sformatf("%0d passes never started", model.epochs.size()));
    reg_check(RegLastEpoch, 32'(model.last_epoch));
    reg_read(RegStatus, data);
    if (!data[0] || data[4]) fail($sformatf("not idle at the end, status %h", data));
    if (abort_rises != model.unit_aborts + extra_aborts) begin
      fail($sformatf("%0d aborts, expected %0d", abort_rises, model.unit_aborts + extra_aborts));
    end
    $display(
        "%s: %0d draws, %0d discarded, %0d pass ends, %0d passes rendered, %0d command errors, %0d aborts, cycle %0d",
        test_name, draws_seen, discards_seen, pass_ends_seen, passes_done, command_errors_seen,
        abort_rises, cycle);
  endtask

  // tests
  `include "tb_cfe_tests.svh"

  initial begin
    events = '0;
    mem_stats = '0;
    err_valid = '0;
    err = '0;
    model = new(Targets);
    if (!$value$plusargs("test=%s", test_name)) test_name = "cfe_basic";
    if (!$value$plusargs("name=%s", pass_name)) pass_name = test_name;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    reg_write(RegPoolChunks, 32'd16);
    pool_chunks_expected = 16;
    reg_write(RegIrqEnable, 32'h1);
    if (!(test_name inside {"cfe_random", "cfe_errors"})) unbuilt_percent = 0;
    case (test_name)
      "cfe_basic": test_basic();
      "cfe_errors": test_errors();
      "cfe_random": test_random();
      "cfe_slots": test_slots();
      "cfe_sources": test_sources();
      "cfe_counters": test_counters();
      "cfe_epoch": test_epoch();
      "cfe_reset": test_reset();
      "cfe_abort_idle": test_abort_idle();
      "cfe_stretch": test_stretch();
      "cfe_partial": test_partial();
      "cfe_partial_abort": test_partial_abort();
      "cfe_partial_epoch": test_partial_epoch();
      "cfe_log_repeat": test_log_repeat();
      "cfe_stray": test_stray();
      "cfe_overlap": test_overlap();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (failures == 0) $display("PASS %s", pass_name);
    else $display("FAIL %s with %0d failures", pass_name, failures);
    $finish;
  end

endmodule
