// a pass that was sent is open on the command port and has passed its surface check
task automatic wait_pass_open();
  while (!dut.in_pass || dut.check_busy) @(posedge clk);
endtask

// registers and two ordinary passes
task automatic test_basic();
  bit [31:0] data;
  pass_desc_t desc;

  reg_check(RegId, 32'h4653_4E01);
  reg_check(RegBuild, {16'(CFG.tags), 8'(CFG.tile_size), 4'(CFG.render_targets), 4'(CFG.lanes)});
  reg_check(RegControl, 32'h1);
  reg_check(RegAgeLimit, 32'd1024);
  reg_check(RegLastEpoch, 32'd0);
  reg_check(RegStatus, 32'h1, 32'h7F);
  reg_check(RegTrp, 32'd15000);
  reg_check(RegTrp + 12'h4, 32'd15000);
  reg_check(RegTrp + 12'h8, 32'd5000);
  reg_check(RegTrp + 12'hC, 32'd5000);
  reg_check(RegDramWidth, 32'd2);
  reg_check(RegLogHead, 32'h0001_0000);

  // access errors
  reg_read(12'h0F0, data, 1);
  reg_read(12'hFFC, data, 1);
  reg_write(12'h0F0, 32'h1, 1);
  reg_write(RegId, 32'h0, 1);
  reg_write(RegStatus, 32'h0, 1);
  reg_write(RegLastEpoch, 32'h5, 1);
  reg_write(RegEventBase + 12'h8, 32'h5, 1);
  reg_write(RegReadBytesLo, 32'h5, 1);
  reg_write(RegLogInfoHi, 32'h5, 1);
  reg_check(RegLastEpoch, 32'd0);

  // pool and strobes
  reg_write(RegPoolBaseLo, 32'h1234_5678);
  reg_write(RegPoolBaseHi, 32'h0000_01AB);
  reg_check(RegPoolBaseLo, 32'h1234_5000);
  reg_check(RegPoolBaseHi, 32'h0000_00AB);
  pool_base_expected = 40'hAB_1234_5000;
  model.pool_base = 40'hAB_1234_5000;
  reg_write(RegAgeLimit, 32'h0000_ABCD, 0, 4'h1);
  reg_check(RegAgeLimit, 32'h0000_04CD);
  reg_write(RegAgeLimit, 32'd600);
  reg_write(RegPoolChunks, 32'd3);
  pool_chunks_expected = 3;
  model.pool_chunks = 3;

  // a pass with every state packet
  desc = random_pass(Targets);
  send(begin_packet(desc));
  send(viewport_packet(10, 20, 1920, 1080, 32'h0000_0000, 32'h3F80_0000));
  send(scissor_packet(1, 5, 6, 700, 800));
  send(single(OpRaster, 4'b1110));
  send(single(OpDepth, 7'b1110111));
  send(stencil_packet(
       1,
       face_word(
           3'd3, 3'd1, 3'd2, 3'd7, 8'h55, 8'hF0, 8'h0F
       ),
       face_word(
           3'd6, 3'd5, 3'd4, 3'd3, 8'hAA, 8'h0F, 8'hF0)
       ));
  for (int t = 0; t < Targets; t++) begin
    send(blend_packet(t, blend_word(1, 5'(t), 5'(t), 4'd6, 4'd7, 4'd1, 4'd0, 4'(t + 3))));
  end
  send(constant_packet({32'h3F80_0000, 32'h3F00_0000, 32'h0000_0000, 32'hBF80_0000}));
  send(single(OpDither, 1));
  send(draw_packet(2'd0, 0, 0, 0, seq++, 16'd100, 32'd3));
  send(draw_packet(2'd1, 1, 0, 0, seq++, 16'd101, 32'd30));
  send(draw_packet(2'd2, 0, 1, 0, seq++, 16'd102, 32'd31));
  send(draw_packet(2'd2, 0, 1, 1, seq++, 16'd103, 32'd32));
  send(single(OpDepth, 7'b0000001));
  send(draw_packet(2'd0, 0, 1, 1, seq++, 16'd104, 32'd6));
  send(single(OpEnd));
  wait_stream();
  repeat (20) @(posedge clk);
  reg_read(RegStatus, data);
  send(random_state_packet(Targets));
  send_pass(6);
  send_pass(0);
  finish_test();
endtask

// each malformed kind, each followed by a valid pass
task automatic test_errors();
  packet_t p;
  pass_desc_t desc;

  // the interrupt of the first error
  poll_log = 0;
  if (irq) fail("irq before any error");
  send(single(OpEnd));
  wait_stream();
  repeat (5) @(posedge clk);
  if (!irq) fail("no irq after an error");
  drain_log();
  reg_write(RegIrqStatus, 32'h1);
  repeat (3) @(posedge clk);
  if (irq) fail("irq after its status was cleared");
  reg_check(RegIrqStatus, 32'h0);
  poll_log = 1;

  // unknown opcodes
  send(begin_packet(random_pass(Targets)));
  p = single(8'h00);
  send(p);
  send(single(OpEnd));
  send_pass(2);
  send(begin_packet(random_pass(Targets)));
  p = single(8'h33);
  p.push_back(word(64'h1234, 1));
  p[0].last = 0;
  send(p);
  send(single(OpEnd));
  send_pass(2);

  // length field, early last, missing last
  send(begin_packet(random_pass(Targets)));
  p = draw_packet(0, 0, 0, 0, seq++, 16'd7, 32'd3);
  p[0].data[15:8] = 8'd4;
  send(p);
  send(single(OpEnd));
  send_pass(2);
  send(begin_packet(random_pass(Targets)));
  p = viewport_packet(1, 2, 3, 4, 32'h0, 32'h3F80_0000);
  void'(p.pop_back());
  p[1].last = 1;
  send(p);
  send(single(OpEnd));
  send_pass(2);
  send(begin_packet(random_pass(Targets)));
  p = draw_packet(0, 0, 0, 0, seq++, 16'd8, 32'd3);
  p[1].last = 0;
  p.push_back(word(64'hDEAD_BEEF, 1));
  send(p);
  send(single(OpEnd));
  send_pass(2);

  // a draw whose last is lost swallows the end packet, and the next begin ends the pass
  send(begin_packet(random_pass(Targets)));
  send(draw_packet(0, 0, 0, 0, seq++, 16'd9, 32'd3));
  p = draw_packet(0, 0, 0, 0, seq++, 16'd10, 32'd3);
  p[1].last = 0;
  p.push_back(word(header(OpEnd), 1));
  send(p);
  send_pass(2);

  // the length of the last packet before the end packet
  send(begin_packet(random_pass(Targets)));
  p = draw_packet(0, 0, 0, 0, seq++, 16'd11, 32'd3);
  p[0].data[15:8] = 8'd4;
  p[1].last = 0;
  p.push_back(word(64'h0, 0));
  p.push_back(word(64'h0, 1));
  send(p);
  send(single(OpEnd));
  send_pass(2);

  // reserved bits in every kind of packet
  begin
    byte unsigned ops[11] = '{
        OpBegin,
        OpEnd,
        OpViewport,
        OpScissor,
        OpRaster,
        OpDepth,
        OpStencil,
        OpBlendTarget,
        OpBlendConstant,
        OpDither,
        OpDraw
    };
    foreach (ops[k]) begin
      int index;
      bit [63:0] mask;
      case (ops[k])
        OpBegin: p = begin_packet(random_pass(Targets));
        OpEnd: p = single(OpEnd);
        OpDraw: p = draw_packet(0, 0, 0, 0, seq++, 16'd12, 32'd3);
        OpRaster: p = single(OpRaster);
        OpDepth: p = single(OpDepth);
        OpDither: p = single(OpDither);
        default: begin
          do p = random_state_packet(Targets); while (p[0].data[7:0] != ops[k]);
        end
      endcase
      do begin
        index = $urandom_range(0, p.size() - 1);
        mask  = reserved_bits(ops[k], index);
      end while (mask == 0);
      do p[index].data[$urandom_range(0, 63)] = 1'b1; while ((p[index].data & mask) == 0);
      if (ops[k] != OpBegin) send(begin_packet(random_pass(Targets)));
      send(p);
      if (ops[k] != OpEnd) send(single(OpEnd));
      send_pass(1);
    end
  end

  // field ranges
  for (int c = 0; c < 27; c++) begin
    desc = random_pass(Targets);
    desc.enable[0] = 1'b1;
    case (c)
      0: desc.width = 0;
      1: desc.width = 8193;
      2: desc.height = 14'h3FFF;
      3: begin
        desc.depth_format = 0;
        desc.depth_clear  = 32'h0100_0000;
      end
      4: begin
        desc.depth_format = 1;
        desc.depth_clear  = 32'h3F80_0001;
      end
      5: begin
        desc.depth_format = 1;
        desc.depth_clear  = 32'h8000_0000;
      end
      6: desc.base[0][2] = 1'b1;
      7: desc.pitch[0] = 20'(desc.pitch[0] + 8);
      8:
      desc.pitch[0] = 20
          '((int'(desc.width) << (bytes_log2(desc.format[0]) + (desc.per_sample[0] ? 2 : 0))) - 16);
      9: begin
        desc.format[0] = 2'd3;
        desc.load[0]   = 0;
        desc.pitch[0]  = 20'h8_0000;
        desc.clear[0]  = 64'h7C00_0000_0000_0000;
      end
      10: desc.enable = 0;
      11: desc.header_base[3] = 1'b1;
      12: desc.signature[0][0] = 1'b1;
      13: desc.spill[0][1] = 1'b1;
      14: desc.depth_spill[3] = 1'b1;
      default: ;
    endcase
    if (c == 10) desc.enable = 0;
    send(begin_packet(desc));
    if (c >= 15) begin
      case (c)
        15: send(viewport_packet(8192, 0, 10, 10, 0, 0));
        16: send(viewport_packet(0, 0, 0, 10, 0, 0));
        17: send(viewport_packet(0, 0, 10, 8193, 0, 0));
        18: send(viewport_packet(0, 0, 10, 10, 32'h3F80_0001, 0));
        19: send(viewport_packet(0, 0, 10, 10, 0, 32'h8000_0000));
        20: send(scissor_packet(1, 11, 0, 10, 10));
        21: send(scissor_packet(0, 0, 0, 10, 8193));
        22: send(blend_packet(0, blend_word(1, 5'd20, 5'd20, 0, 0, 0, 0, 4'hF)));
        23: send(blend_packet(0, blend_word(1, 5'd0, 5'd1, 4'd15, 0, 0, 0, 4'hF)));
        24: send(constant_packet({32'h0, 32'h7F80_0000, 32'h0, 32'h0}));
        25: send(draw_packet(2'd3, 0, 0, 0, seq++, 16'd13, 32'd3));
        default: send(draw_packet(2'd0, 0, 0, 0, seq++, 16'd14, 32'd0));
      endcase
    end
    send(single(OpEnd));
    send_pass(1);
  end
  if (Targets < 4) begin
    send(begin_packet(random_pass(Targets)));
    send(blend_packet(Targets, blend_word(0, 0, 0, 0, 0, 0, 0, 0)));
    send(single(OpEnd));
    send_pass(1);
  end

  // phases
  send(draw_packet(0, 0, 0, 0, seq++, 16'd15, 32'd3));
  send(draw_packet(0, 0, 0, 0, seq++, 16'd16, 32'd3));
  send(single(OpEnd));
  send_pass(1);
  send(single(OpEnd));
  send_pass(1);
  send(begin_packet(random_pass(Targets)));
  send(draw_packet(0, 0, 0, 0, seq++, 16'd17, 32'd3));
  send_pass(2);

  // combinations
  desc = random_pass(Targets);
  desc.enable[0] = 1'b1;
  desc.load[0] = 0;
  desc.format[0] = 2'd1;
  desc.pitch[0] = 20'h8_0000;
  desc.clear[0] = 64'h1_0000;
  send(begin_packet(desc));
  send(single(OpEnd));
  send_pass(1);
  desc.format[0] = 2'd0;
  desc.clear[0]  = 64'h1_0000_0000;
  send(begin_packet(desc));
  send(single(OpEnd));
  send_pass(1);
  send(begin_packet(random_pass(Targets)));
  send(blend_packet(0, blend_word(1, 5'd7, 5'd0, 0, 0, 0, 0, 4'hF)));
  send(single(OpEnd));
  send_pass(1);
  desc = random_pass(Targets);
  desc.enable = 4'b0011;
  send(begin_packet(desc));
  send(blend_packet(1, blend_word(1, 5'd12, 5'd12, 0, 0, 0, 0, 4'hF)));
  send(draw_packet(0, 0, 0, 0, seq++, 16'd18, 32'd3));
  send(single(OpEnd));
  send(blend_packet(1, blend_word(0, 5'd0, 5'd0, 0, 0, 0, 0, 4'hF)));
  send_pass(1);
  if (Targets < 4) begin
    desc = random_pass(Targets);
    desc.enable[Targets] = 1'b1;
    send(begin_packet(desc));
    send(single(OpEnd));
    send_pass(1);
  end

  // a pool below three chunks
  wait_stream();
  while (!dut.seq_idle) @(posedge clk);
  reg_write(RegPoolChunks, 32'd2);
  model.pool_chunks = 2;
  send(begin_packet(random_pass(Targets)));
  send(draw_packet(0, 0, 0, 0, seq++, 16'd19, 32'd3));
  send(single(OpEnd));
  wait_stream();
  reg_write(RegPoolChunks, 32'd3);
  model.pool_chunks = 3;
  pool_chunks_expected = 3;

  // a malformed end packet and a valid pass after it
  send(begin_packet(random_pass(Targets)));
  send(draw_packet(0, 0, 0, 0, seq++, 16'd20, 32'd3));
  p = single(OpEnd);
  p[0].data[40] = 1'b1;
  send(p);
  send_pass(3);
  finish_test();
endtask

// random passes, some of them corrupted
task automatic test_random();
  int passes = 120;
  void'($value$plusargs("passes=%d", passes));
  cmd_idle_percent   = $urandom_range(0, 40);
  draw_stall_percent = $urandom_range(0, 60);
  scatter_percent    = 20;
  for (int n = 0; n < passes; n++) begin
    packet_t pass_packets[$];
    int corrupt;
    pass_packets.push_back(begin_packet(random_pass(Targets)));
    for (int k = $urandom_range(0, 12); k > 0; k--) begin
      if ($urandom_range(0, 1)) pass_packets.push_back(random_state_packet(Targets));
      else begin
        pass_packets.push_back(draw_packet(
                               2'($urandom_range(
                                   0, 2
                               )),
                               1'($urandom),
                               1'($urandom),
                               1'($urandom),
                               seq++,
                               16'($urandom),
                               $urandom_range(
                                   1, 100)
                               ));
      end
    end
    if ($urandom_range(0, 9) != 0) pass_packets.push_back(single(OpEnd));
    corrupt = ($urandom_range(0, 99) < 30) ? $urandom_range(0, pass_packets.size() - 1) : -1;
    foreach (pass_packets[i]) begin
      packet_t p = pass_packets[i];
      if (i == corrupt) begin
        byte unsigned op = p[0].data[7:0];
        case ($urandom_range(
            0, 5
        ))
          0: p[0].data[7:0] = 8'($urandom_range(3, 15));
          1: p[0].data[15:8] = 8'(p[0].data[15:8] + $urandom_range(1, 3));
          2:
          if (p.size() > 1) begin
            int keep = $urandom_range(1, p.size() - 1);
            while (p.size() > keep) void'(p.pop_back());
            p[p.size()-1].last = 1;
          end
          3: begin
            p[p.size()-1].last = 0;
            for (int extra = $urandom_range(1, 3); extra > 0; extra--)
            p.push_back(word({$urandom, $urandom}));
            p[p.size()-1].last = 1;
          end
          4: begin
            int index = $urandom_range(0, p.size() - 1);
            bit [63:0] mask = reserved_bits(op, index);
            if (mask != 0) begin
              do p[index].data[$urandom_range(0, 63)] = 1'b1; while ((p[index].data & mask) == 0);
            end
          end
          default: begin
            int index = $urandom_range(0, p.size() - 1);
            p[index].data[$urandom_range(16, 63)] ^= 1'b1;
          end
        endcase
      end
      send(p);
    end
    if ($urandom_range(0, 19) == 0) send(draw_packet(0, 0, 0, 0, seq++, 16'd0, 32'd3));
    if ($urandom_range(0, 29) == 0) send(single(OpEnd));
    if ($urandom_range(0, 3) == 0) send(random_state_packet(Targets));
    while (stream.size() > 200) @(posedge clk);
  end
  send(begin_packet(random_pass(Targets)));
  send(single(OpEnd));
  finish_test();
endtask

// a full state table and a full slot count stall the port
task automatic test_slots();
  bit [31:0] data;
  hold_releases = 1;
  send(begin_packet(random_pass(Targets)));
  for (int d = 0; d < Slots + 3; d++) begin
    send(single(OpDither, d % 2));
    send(draw_packet(0, 0, 0, 0, seq++, 16'(d), 32'd3));
  end
  repeat (300) @(posedge clk);
  if (draws_seen != Slots)
    fail($sformatf("%0d draws passed a full table of %0d", draws_seen, Slots));
  reg_read(RegStatus, data);
  if (data[23:16] != 8'((1 << Slots) - 1)) fail($sformatf("slots in use %h", data[23:16]));
  if (stream.size() == 0) fail("the command port did not stall");
  hold_releases = 0;
  wait_stream();
  send(single(OpEnd));
  wait_stream();
  repeat (200) @(posedge clk);

  // the count of one slot
  hold_releases = 1;
  send(begin_packet(random_pass(Targets)));
  for (int d = 0; d < 260; d++) send(draw_packet(0, 0, 0, 0, seq++, 16'(d), 32'd3));
  repeat (1500) @(posedge clk);
  if (draws_seen != Slots + 3 + 255)
    fail($sformatf("%0d draws in one slot", draws_seen - Slots - 3));
  hold_releases = 0;
  send(single(OpEnd));
  finish_test();
endtask

// error sources other than the command stream
task automatic test_sources();
  bit [31:0] data;
  int seen[ERR_SOURCES];

  // every source in one cycle
  poll_log = 0;
  wait_stream();
  @(posedge clk);
  for (int s = 0; s < ERR_SOURCES; s++) begin
    err_valid[s] <= 1'b1;
    err[s] <= '{code: fsn_err_code_e'(8'h30 + s), abort: 1'b0, info: 40'(40'h12_0000_0000 + s)};
  end
  @(posedge clk);
  err_valid <= '0;
  repeat (20) @(posedge clk);
  drain_log();
  if (other_errors.size() != ERR_SOURCES)
    fail($sformatf("%0d of %0d errors logged", other_errors.size(), ERR_SOURCES));
  foreach (other_errors[i]) begin
    log_entry_t e = other_errors[i];
    if (e.code != 8'(8'h30 + e.source) || e.info != 40'(40'h12_0000_0000 + e.source) || e.abort) begin
      fail($sformatf("source %0d logged %h %h", e.source, e.code, e.info));
    end
    seen[e.source]++;
  end
  foreach (seen[s]) if (seen[s] != 1) fail($sformatf("source %0d logged %0d times", s, seen[s]));
  other_errors.delete();

  // three cycles in a row overfill the log, and the flag says so
  expect_log_overflow = 1;
  @(posedge clk);
  for (int s = 0; s < ERR_SOURCES; s++) begin
    err_valid[s] <= 1'b1;
    err[s] <= '{code: ERR_TAG_UNKNOWN, abort: 1'b0, info: 40'(s)};
  end
  repeat (3) @(posedge clk);
  err_valid <= '0;
  repeat (20) @(posedge clk);
  reg_read(RegLogHead, data);
  if (!data[17]) fail("no overflow after lost errors");
  reg_check(RegIrqStatus, 32'h9, 32'h9);
  drain_log();
  if (other_errors.size() != 16)
    fail($sformatf("%0d of the repeated errors logged, expected 16", other_errors.size()));
  other_errors.delete();
  reg_write(RegLogHead, 32'h0002_0000);
  reg_check(RegLogHead, 32'h0001_0000, 32'h0003_0000);

  // a full log
  for (int k = 0; k < 20; k++) begin
    @(posedge clk);
    err_valid[0] <= 1'b1;
    err[0] <= '{code: ERR_CHAIN, abort: 1'b0, info: 40'(k)};
    @(posedge clk);
    err_valid[0] <= 1'b0;
  end
  repeat (5) @(posedge clk);
  reg_check(RegLogHead, {3'd0, 5'd16, 6'd0, 1'b1, 1'b0, 16'd0}, 32'h1F03_0000);
  drain_log();
  if (other_errors.size() != 16)
    fail($sformatf("%0d entries from a full log", other_errors.size()));
  foreach (other_errors[i]) if (other_errors[i].info != 40'(i)) fail("log order");
  other_errors.delete();
  reg_write(RegLogHead, 32'h0002_0000);
  expect_log_overflow = 0;
  reg_write(RegIrqStatus, 32'hF);
  poll_log = 1;

  // an aborting error in the middle of a pass
  reg_write(RegIrqEnable, 32'h7);
  send(begin_packet(random_pass(Targets)));
  send(draw_packet(0, 0, 0, 0, seq++, 16'd1, 32'd3));
  wait_stream();
  wait_pass_open();
  repeat (5) @(posedge clk);
  abort_seen = 0;
  err_valid[5] <= 1'b1;
  err[5] <= '{code: ERR_AXI_SLVERR, abort: 1'b1, info: 40'hAB_CDEF_0123};
  model.external_abort();
  @(posedge clk);
  err_valid[5] <= 1'b0;
  repeat (3) @(posedge clk);
  if (!abort_seen) fail("no abort after an aborting error");
  send(draw_packet(0, 0, 0, 0, seq++, 16'd2, 32'd3));
  send(single(OpEnd));
  send_pass(2);
  wait_stream();
  repeat (200) @(posedge clk);
  reg_check(RegIrqStatus, 32'h6, 32'h6);

  // soft abort
  send(begin_packet(random_pass(Targets)));
  send(draw_packet(0, 0, 0, 0, seq++, 16'd3, 32'd3));
  wait_stream();
  wait_pass_open();
  repeat (5) @(posedge clk);
  reg_write(RegControl, 32'h3);
  model.external_abort();
  reg_check(RegControl, 32'h1);
  send(single(OpEnd));
  send_pass(1);

  // overflow from the parameter buffer starts a partial render, and the pass goes on
  send(begin_packet(random_pass(Targets)));
  model.last_epoch++;
  send(draw_packet(0, 0, 0, 0, seq++, 16'd4, 32'd3));
  wait_stream();
  wait_pass_open();
  repeat (5) @(posedge clk);
  status[UNIT_PBM].overflow <= 1'b1;
  while (!ctrl.flush) @(posedge clk);
  status[UNIT_PBM].overflow <= 1'b0;
  repeat (3) @(posedge clk);
  if (ctrl.phase != PHASE_BIN || !ctrl.flush) fail("the flush ended before flush_done");
  status[UNIT_PBM].flush_done <= 1'b1;
  @(posedge clk);
  status[UNIT_PBM].flush_done <= 1'b0;
  while (ctrl.phase != PHASE_BIN) @(posedge clk);
  send(single(OpEnd));
  send_pass(1);

  // a disabled port
  wait_stream();
  reg_write(RegControl, 32'h0);
  for (int k = 0; k < 4; k++) send(single(OpDither, 1));
  repeat (50) @(posedge clk);
  if (stream.size() < 2) fail("a disabled port took more than its input buffer");
  reg_check(RegStatus, 32'h0, 32'h0000_0300);
  reg_write(RegControl, 32'h1);
  finish_test(2);
  if (sequence_errors_seen != 0)
    fail($sformatf("%0d sequence errors, expected none", sequence_errors_seen));
  if (partials_done != 1) fail($sformatf("%0d partial renders, expected 1", partials_done));
  if (other_errors.size() != 1) fail($sformatf("%0d unit errors, expected 1", other_errors.size()));
  foreach (other_errors[i]) begin
    if (other_errors[i].source == 5 && (other_errors[i].info != 40'hAB_CDEF_0123 || !other_errors[i].abort)) begin
      fail("aborting error entry");
    end
  end
endtask

// counters and access time
task automatic test_counters();
  longint unsigned expected_events[17];
  longint unsigned read_bytes = 0;
  longint unsigned write_bytes = 0;
  longint unsigned access_time = 0;
  int unsigned read_bursts = 0;
  int unsigned write_bursts = 0;
  int t_rp = 12000;
  int t_rcd = 13000;
  int t_ac = 5500;
  int t_ck = 3750;
  int width_log2 = $urandom_range(1, 3);
  bit [31:0] low;
  bit [31:0] high;

  reg_write(RegTrp, 32'(t_rp));
  reg_write(RegTrp + 12'h4, 32'(t_rcd));
  reg_write(RegTrp + 12'h8, 32'(t_ac));
  reg_write(RegTrp + 12'hC, 32'(t_ck));
  reg_write(RegDramWidth, 32'(width_log2));
  repeat (5) @(posedge clk);
  for (int n = 0; n < 2000; n++) begin
    fsn_events_t e;
    fsn_mem_stats_t m;
    int unsigned fields[17];
    @(posedge clk);
    e = fsn_events_t'({$urandom, $urandom, $urandom});
    m = '0;
    m.read_bytes = 17'($urandom_range(0, 16));
    m.write_bytes = 17'($urandom_range(0, 16));
    m.read_burst = ($urandom_range(0, 7) == 0);
    m.write_burst = ($urandom_range(0, 7) == 0);
    m.read_len = 8'($urandom);
    m.write_len = 8'($urandom);
    fields = '{
        e.quads_retired,
        e.quads_dispatched,
        e.quads_early_killed,
        e.quads_rasterized,
        e.tile_skipped,
        e.tile_written,
        e.tile_rendered,
        e.bin_entry,
        e.tri_binned,
        e.tri_culled_degenerate,
        e.tri_culled_facing,
        e.tri_culled_frustum,
        e.tri_culled_nonfinite,
        e.tri_needs_clip,
        e.tri_assembled,
        e.partial_render,
        e.hiz_reject
    };
    foreach (fields[f]) expected_events[f] += fields[f];
    read_bytes += m.read_bytes;
    write_bytes += m.write_bytes;
    read_bursts += m.read_burst;
    write_bursts += m.write_burst;
    // t_burst = t_RP + t_RCD + t_AC + 2 t_CK + t_CK BL / 2, BL = 16 (len + 1) / bytes
    if (m.read_burst) begin
      access_time += t_rp + t_rcd + t_ac + 2 * t_ck + t_ck * (16 * (m.read_len + 1) / (1 << width_log2)) / 2;
    end
    if (m.write_burst) begin
      access_time += t_rp + t_rcd + t_ac + 2 * t_ck + t_ck * (16 * (m.write_len + 1) / (1 << width_log2)) / 2;
    end
    events <= e;
    mem_stats <= m;
  end
  @(posedge clk);
  events <= '0;
  mem_stats <= '0;
  repeat (10) @(posedge clk);
  for (int f = 0; f < 17; f++) reg_check(RegEventBase + 12'(4 * f), 32'(expected_events[f]));
  reg_read(RegReadBytesLo, low);
  reg_read(RegReadBytesLo + 12'h4, high);
  if ({high, low} != 64'(read_bytes))
    fail($sformatf("read bytes %0d, expected %0d", {high, low}, read_bytes));
  reg_read(RegReadBytesLo + 12'h8, low);
  reg_read(RegReadBytesLo + 12'hC, high);
  if ({high, low} != 64'(write_bytes))
    fail($sformatf("write bytes %0d, expected %0d", {high, low}, write_bytes));
  reg_read(RegTimeLo, low);
  reg_read(RegTimeLo + 12'h4, high);
  if ({high, low} != 64'(access_time))
    fail($sformatf("access time %0d ps, expected %0d", {high, low}, access_time));
  reg_check(RegReadBursts, read_bursts);
  reg_check(RegReadBursts + 12'h4, write_bursts);
  reg_write(RegControl, 32'h5);
  repeat (5) @(posedge clk);
  for (int f = 0; f < 17; f++) reg_check(RegEventBase + 12'(4 * f), 32'h0);
  reg_check(RegTimeLo, 32'h0);
  reg_check(RegReadBytesLo, 32'h0);
  counters_extreme();
  send_pass(2);
  finish_test();
endtask

// access time at the largest timing values on a one-byte bus
task automatic counters_extreme();
  longint unsigned access_time = 0;
  bit [31:0] low;
  bit [31:0] high;

  for (int r = 0; r < 4; r++) reg_write(RegTrp + 12'(4 * r), 32'hFFFF);
  reg_write(RegDramWidth, 32'h0);
  repeat (5) @(posedge clk);
  for (int n = 0; n < 400; n++) begin
    fsn_mem_stats_t m;
    @(posedge clk);
    m = '0;
    m.read_burst = ($urandom_range(0, 3) != 0);
    m.write_burst = ($urandom_range(0, 3) != 0);
    m.read_len = ($urandom_range(0, 1) == 0) ? 8'hFF : 8'($urandom);
    m.write_len = ($urandom_range(0, 1) == 0) ? 8'hFF : 8'($urandom);
    if (m.read_burst) access_time += 5 * 65535 + 65535 * 8 * (longint'(m.read_len) + 1);
    if (m.write_burst) access_time += 5 * 65535 + 65535 * 8 * (longint'(m.write_len) + 1);
    mem_stats <= m;
  end
  @(posedge clk);
  mem_stats <= '0;
  repeat (10) @(posedge clk);
  reg_read(RegTimeLo, low);
  reg_read(RegTimeLo + 12'h4, high);
  if ({high, low} != 64'(access_time))
    fail($sformatf("extreme access time %0d, expected %0d", {high, low}, access_time));
  reg_write(RegControl, 32'h5);
  repeat (5) @(posedge clk);
endtask

// epochs up to the last one, and a restart
task automatic test_epoch();
  bit [31:0] data;
  int passes = 65535;
  void'($value$plusargs("passes=%d", passes));
  watchdog = 6_000_000;
  cmd_idle_percent = 0;
  draw_stall_percent = 0;
  send_pass(2);
  send_pass(1);
  wait_stream();
  while (!dut.seq_idle) @(posedge clk);
  reg_write(RegControl, 32'h9);
  model.last_epoch = 0;
  reg_check(RegLastEpoch, 32'd0);
  poll_log = 0;
  for (int n = 0; n < passes; n++) begin
    send(begin_packet(random_pass(Targets)));
    send(single(OpEnd));
    while (stream.size() > 100) @(posedge clk);
  end
  wait_stream();
  while (!dut.seq_idle || model.draws.size() > 0) @(posedge clk);
  poll_log = 1;
  reg_check(RegLastEpoch, 32'(model.last_epoch));
  if (model.last_epoch == 65535) begin
    send(begin_packet(random_pass(Targets)));
    send(draw_packet(0, 0, 0, 0, seq++, 16'd1, 32'd3));
    send(single(OpEnd));
    wait_stream();
    repeat (20) @(posedge clk);
    reg_write(RegControl, 32'h9);
    model.last_epoch = 0;
  end
  send_pass(1);
  finish_test();
endtask

// reset in the middle of traffic, and accesses right after it
task automatic test_reset();
  bit [31:0] data;
  int unsigned start;
  for (int round = 0; round < 4; round++) begin
    send_pass(8);
    send_pass(8);
    repeat ($urandom_range(20, 400)) @(posedge clk);
    poll_log = 0;
    apb_lock.get(1);
    rst_n <= 1'b0;
    @(posedge clk);
    stream.delete();
    model = new(Targets);
    releases.delete();
    foreach (slot_count[s]) slot_count[s] = 0;
    last_slot = -1;
    end_handed = 0;
    binning_busy = 0;
    rendering = 0;
    abort_rises = 0;
    for (int k = 0; k < 4; k++) begin
      @(posedge clk);
      if (cmd_ready || apb_rsp.pready) fail("a port is ready in reset");
    end
    apb_lock.put(1);
    rst_n <= 1'b1;

    // setup phase in the first cycle after reset
    fork
      begin
        @(posedge clk);
        if (cmd_ready) fail("command port ready in the first cycle after reset");
      end
      begin
        start = cycle;
        reg_read(RegId, data);
        if (data != 32'h4653_4E01) fail($sformatf("ID %h right after reset", data));
      end
    join
    reg_check(RegLastEpoch, 32'd0);
    reg_check(RegIrqStatus, 32'd0);
    if (irq) fail("interrupt raised by a reset");
    reg_check(RegPoolChunks, 32'd0);
    reg_check(RegLogHead, 32'h0001_0000);
    reg_write(RegPoolChunks, 32'd16);
    pool_chunks_expected = 16;
    reg_write(RegIrqEnable, 32'h1);
    poll_log = 1;
  end
  send_pass(3);
  send_pass(2);
  finish_test();
endtask

// an abort whose pass the command processor stops sending: idle without the rest
task automatic test_abort_idle();
  bit [31:0] data;
  int unsigned start;
  for (int round = 0; round < 3; round++) begin
    send(begin_packet(random_pass(Targets)));
    send(draw_packet(0, 0, 0, 0, seq++, 16'd1, 32'd3));
    send(draw_packet(0, 0, 0, 0, seq++, 16'd2, 32'd6));
    wait_stream();
    wait_pass_open();
    repeat ($urandom_range(5, 60)) @(posedge clk);
    abort_seen = 0;
    err_valid[round] <= 1'b1;
    err[round] <= '{code: ERR_AXI_DECERR, abort: 1'b1, info: 40'h12_3400};
    model.external_abort();
    @(posedge clk);
    err_valid[round] <= 1'b0;
    start = cycle;
    do reg_read(RegStatus, data); while (!data[0] && cycle - start < 10_000);
    if (!data[0]) fail("not idle within 10,000 cycles while the rest of the pass is unsent");
    if (!abort_seen) fail("no abort_o after an aborting error");

    // the rest of the pass, sent late, is dropped and the next pass runs
    if (round != 0) send(draw_packet(0, 0, 0, 0, seq++, 16'd3, 32'd3));
    if (round == 2) send(single(OpEnd));
    send_pass(2);
  end
  finish_test(3);
endtask

// a PASS_END without last swallows the next begin packet, whose draw is then a stray
task automatic test_stretch();
  packet_t swallowed;
  packet_t inner;
  int rises_before;
  for (int round = 0; round < 4; round++) begin
    cmd_idle_percent   = (round < 2) ? 0 : 20;
    draw_stall_percent = (round < 2) ? 0 : 30;
    send(begin_packet(random_pass(Targets)));
    send(draw_packet(0, 0, 0, 0, seq++, 16'd5, 32'd3));
    wait_stream();
    rises_before = abort_out_rises;
    swallowed.delete();
    swallowed.push_back(word(header(OpEnd)));
    inner = begin_packet(random_pass(Targets));
    foreach (inner[i]) swallowed.push_back(inner[i]);
    finish(swallowed);
    // the stray draw comes while the abort drains in even rounds and after it in odd ones
    if (round % 2 == 0) status[UNIT_RAST].idle <= 1'b0;
    send(swallowed);
    if (round % 2 == 1) begin
      wait_stream();
      while (ctrl.abort || !dut.seq_idle) @(posedge clk);
      repeat (10) @(posedge clk);
    end
    send(draw_packet(0, 0, 0, 0, seq++, 16'd7, 32'd3));
    send(single(OpEnd));
    if (round % 2 == 0) begin
      wait_stream();
      repeat (10) @(posedge clk);
      if (!ctrl.abort) fail("the abort drained while a unit was held busy");
      status[UNIT_RAST].idle <= 1'b1;
    end
    send_pass(2, 0);
    wait_stream();
    while (!dut.seq_idle || model.draws.size() > 0) @(posedge clk);
    repeat (20) @(posedge clk);
    if (abort_out_rises - rises_before != 1) begin
      fail($sformatf(
           "round %0d: abort_o rose %0d times, expected once for the aborted pass",
           round,
           abort_out_rises - rises_before
           ));
    end
  end
  finish_test();
endtask

// binning, partial renders and the final render, with passes queued behind them
task automatic test_partial();
  int expected_partials = 0;
  int rounds = 12;
  for (int round = 0; round < rounds; round++) begin
    int overflows = $urandom_range(0, 3);
    pass_overflows.push_back(overflows);
    if (round % 4 == 3) begin
      // an overflow in mid-pass, before the end is handed over
      send(begin_packet(random_pass(Targets)));
      model.last_epoch += overflows + 1;
      send(draw_packet(0, 0, 0, 0, seq++, 16'd1, 32'd3));
      wait_stream();
      while (ctrl.phase != PHASE_BIN) @(posedge clk);
      overflow_now = 1;
      while (ctrl.phase != PHASE_PARTIAL) @(posedge clk);
      while (ctrl.phase != PHASE_BIN) @(posedge clk);
      send(draw_packet(1, 0, 0, 0, seq++, 16'd2, 32'd4));
      send(single(OpEnd));
      expected_partials += overflows + 1;
    end else begin
      send_pass($urandom_range(1, 4));
      model.last_epoch += overflows;
      expected_partials += overflows;
    end
    // the next pass is queued right behind, or sent after this one ends
    if (round % 2 == 1) begin
      wait_stream();
      while (ctrl.phase != PHASE_IDLE) @(posedge clk);
    end
  end
  finish_test();
  if (partials_done != expected_partials) begin
    fail($sformatf("%0d partial renders, expected %0d", partials_done, expected_partials));
  end
  reg_check(RegEventBase + 12'h3C, 32'(expected_partials));
  if (sequence_errors_seen != 0) fail("the sequencer logged an error");
  $display("%s: %0d partial renders", test_name, partials_done);
endtask

// an abort in binning, in the flush, in a partial render, after a resume and in the final render
task automatic test_partial_abort();
  bit [31:0] data;
  for (int round = 0; round < 5; round++) begin
    send(begin_packet(random_pass(Targets)));
    send(draw_packet(0, 0, 0, 0, seq++, 16'd1, 32'd3));
    wait_stream();
    while (ctrl.phase != PHASE_BIN) @(posedge clk);
    if (round >= 1) overflow_now = 1;
    if (round == 1) begin
      while (!ctrl.flush) @(posedge clk);
    end
    if (round >= 2) begin
      while (ctrl.phase != PHASE_PARTIAL) @(posedge clk);
    end
    if (round >= 3) begin
      while (ctrl.phase != PHASE_BIN) @(posedge clk);
      model.last_epoch++;
    end
    if (round == 4) begin
      send(single(OpEnd));
      while (ctrl.phase != PHASE_FINAL) @(posedge clk);
    end
    err_valid[2] <= 1'b1;
    err[2] <= '{code: ERR_AXI_DECERR, abort: 1'b1, info: 40'(round)};
    model.external_abort();
    @(posedge clk);
    err_valid[2] <= 1'b0;
    do reg_read(RegStatus, data); while (!data[0]);
    if (ctrl.flush || ctrl.phase != PHASE_IDLE)
      fail($sformatf("round %0d: not back to idle", round));
    if (round != 4) send(single(OpEnd));
    send_pass(1);
  end
  finish_test(5);
endtask

// a pass that would need epoch 65536 for a partial render is aborted
task automatic test_partial_epoch();
  bit found = 0;
  int passes_before;
  watchdog = 6_000_000;
  cmd_idle_percent = 0;
  draw_stall_percent = 0;
  poll_log = 0;
  while (model.last_epoch < 65533) begin
    send(begin_packet(random_pass(Targets)));
    send(single(OpEnd));
    while (stream.size() > 100) @(posedge clk);
  end
  wait_stream();
  while (!dut.seq_idle || model.draws.size() > 0) @(posedge clk);
  poll_log = 1;

  // epoch 65534 bins, renders in part and resumes in 65535, whose overflow cannot go on
  passes_before = passes_done;
  pass_overflows.push_back(2);
  send_pass(1);
  model.last_epoch++;
  wait_stream();
  while (!dut.seq_idle || model.draws.size() > 0) @(posedge clk);
  repeat (20) @(posedge clk);
  reg_check(RegLastEpoch, 32'd65535);
  drain_log();
  foreach (other_errors[i]) begin
    if (other_errors[i].source == SourceSequence && other_errors[i].code == ERR_RANGE &&
        other_errors[i].abort && other_errors[i].info == 40'd65535)
      found = 1;
  end
  if (!found) fail("no ERR_RANGE from the sequencer for the partial render past epoch 65535");
  if (partials_done != 1) fail($sformatf("%0d partial renders, expected 1", partials_done));
  if (passes_done != passes_before) fail("the aborted pass rendered its final render");

  // the next pass is refused until the epoch restarts
  send_pass(1);
  wait_stream();
  repeat (50) @(posedge clk);
  reg_write(RegControl, 32'h9);
  model.last_epoch = 0;
  send_pass(1);
  finish_test(1);
endtask

// one source reporting on two cycles in a row while the others report too
task automatic test_log_repeat();
  poll_log = 0;
  wait_stream();
  for (int repeated = 0; repeated < ERR_SOURCES; repeated++) begin
    int first = -1;
    int second = -1;
    @(posedge clk);
    for (int s = 0; s < ERR_SOURCES; s++) begin
      err_valid[s] <= (s != repeated);
      err[s] <= '{
          code: fsn_err_code_e'(8'h30 + s),
          abort: 1'b0,
          info: 40'(40'h10_0000_0000 + s)
      };
    end
    @(posedge clk);
    err_valid <= '0;
    err_valid[repeated] <= 1'b1;
    @(posedge clk);
    err[repeated] <= '{code: ERR_CHAIN, abort: 1'b0, info: 40'(40'h20_0000_0000 + repeated)};
    @(posedge clk);
    err_valid <= '0;
    repeat (20) @(posedge clk);
    drain_log();
    if (other_errors.size() != ERR_SOURCES + 1) begin
      fail($sformatf(
           "source %0d reported twice: %0d of %0d errors logged",
           repeated,
           other_errors.size(),
           ERR_SOURCES + 1
           ));
    end
    foreach (other_errors[i]) begin
      if (other_errors[i].source != repeated) continue;
      if (other_errors[i].info == 40'(40'h10_0000_0000 + repeated)) first = i;
      if (other_errors[i].info == 40'(40'h20_0000_0000 + repeated) && other_errors[i].code == ERR_CHAIN)
        second = i;
    end
    if (first < 0 || second < 0 || second < first) begin
      fail($sformatf("source %0d reported twice: entries at %0d and %0d", repeated, first, second));
    end
    other_errors.delete();
  end
  poll_log = 1;
  finish_test();
endtask

// errors between passes: a stray draw, a draw with a bad length, a bad state packet and a
// rejected begin packet, each right after a pass's end or once it has rendered
task automatic test_stray();
  packet_t packet;
  pass_desc_t desc;
  int passes_sent = 0;
  int rises_before = abort_out_rises;
  for (int round = 0; round < 16; round++) begin
    cmd_idle_percent   = (round < 8) ? 0 : 20;
    draw_stall_percent = (round < 8) ? 0 : 30;
    send_pass(3, 20);
    passes_sent++;
    if (round % 8 >= 4) begin
      wait_stream();
      while (model.draws.size() > 0 || ctrl.phase != PHASE_IDLE || !dut.seq_idle) @(posedge clk);
    end

    case (round % 4)
      0: send(draw_packet(0, 0, 0, 0, seq++, 16'd9, 32'd3));
      1: begin
        packet = draw_packet(1, 0, 0, 0, seq++, 16'd10, 32'd4);
        packet[0].data[15:8] = 8'd3;
        send(packet);
      end
      2: send(viewport_packet(0, 0, 0, 16, 32'h0000_0000, 32'h3F80_0000));
      default: begin
        desc = random_pass(Targets);
        packet = begin_packet(desc);
        packet[1].data[13:0] = '0;
        send(packet);
      end
    endcase
    // the rest of the stretch, which the next begin packet or an end packet closes
    send(draw_packet(0, 0, 0, 0, seq++, 16'd11, 32'd3));
    if (round % 4 == 3) send(single(OpEnd));
  end
  send_pass(2, 0);
  passes_sent++;
  finish_test();
  if (passes_done != passes_sent) begin
    fail($sformatf("%0d passes rendered, expected %0d", passes_done, passes_sent));
  end
  if (abort_out_rises != rises_before) begin
    fail($sformatf(
         "abort_o rose %0d times for errors between passes", abort_out_rises - rises_before));
  end
endtask

// surface check of PASS_BEGIN
localparam longint unsigned SlotBytes = 64'd1 << 36;

task automatic set_pool(longint unsigned base, int chunks);
  reg_write(RegPoolBaseLo, 32'(base));
  reg_write(RegPoolBaseHi, 32'(base >> 32));
  reg_write(RegPoolChunks, 32'(chunks));
  model.pool_base = base;
  model.pool_chunks = chunks;
  pool_base_expected = addr_t'(base);
  pool_chunks_expected = chunks;
endtask

// every enabled target, each surface in a 64 GB slot of its own, the pool in the last slot
function automatic pass_desc_t spread_pass();
  pass_desc_t p = random_pass(Targets);
  p.enable = 4'((1 << Targets) - 1);
  p.width  = 14'($urandom_range(1, 2048));
  p.height = 14'($urandom_range(1, 2048));
  for (int t = 0; t < 4; t++) begin
    int minimum;
    p.format[t] = 2'($urandom);
    minimum = int'(p.width) << (bytes_log2(p.format[t]) + (p.per_sample[t] ? 2 : 0));
    p.pitch[t] = 20'(((minimum + 15) / 16 + $urandom_range(0, 4)) * 16);
    p.clear[t] = '0;
  end
  for (int k = 0; k < 3 * Targets + 2; k++) begin
    p = with_start(p, k, longint'(k + 1) * SlotBytes + {$urandom_range(0, 65535), 4'h0});
  end
  return p;
endfunction

// surface k in the order of the check: target, signature array and colour spill of each
// target, then depth spill, header array and pool
function automatic pass_desc_t with_start(pass_desc_t p, int k, longint unsigned start);
  int t = k / 3;
  if (k == 3 * Targets) p.depth_spill = 40'(start);
  else if (k == 3 * Targets + 1) p.header_base = 40'(start);
  else if (k % 3 == 0) p.base[t] = 40'(start);
  else if (k % 3 == 1) p.signature[t] = 40'(start);
  else p.spill[t] = 40'(start);
  return p;
endfunction

function automatic longint unsigned round16(longint unsigned bytes);
  return (bytes + 15) / 16 * 16;
endfunction

task automatic surfaces_of(pass_desc_t p, longint unsigned pool_base, int chunks,
                           ref surface_t list[$]);
  pass_surfaces(begin_packet(p), Targets, pool_base, longint'(chunks), list);
endtask

int overlap_passes = 0;
int overlap_rejects = 0;

// one pass with one draw, checked against the intended outcome before it is sent
task automatic overlap_pass(pass_desc_t p, bit reject, string what);
  surface_t list[$];
  surfaces_of(p, model.pool_base, model.pool_chunks, list);
  if (surfaces_fail(list) != reject) begin
    fail($sformatf("%s: the model gives %0b, the case was built for %0b", what, !reject, reject));
  end
  send(begin_packet(p));
  send(draw_packet(2'd0, 0, 0, 0, seq++, 16'(overlap_passes), 32'd3));
  send(single(OpEnd));
  overlap_passes++;
  if (reject) overlap_rejects++;
endtask

// cycles from the final word of each PASS_BEGIN on the port to the end of its check
int hold_longest = 0;
int hold_words_most = 0;
int holds_seen = 0;

task automatic watch_port_hold();
  int index = 0;
  bit [7:0] opcode = '0;
  bit measuring = 0;
  bit busy_seen = 0;
  int words = 0;
  int unsigned start = 0;
  forever begin
    @(posedge clk);
    // the parser may take the final word from the input buffer a cycle or two after the port
    if (measuring) begin
      if (dut.check_busy) begin
        busy_seen = 1;
      end else if (busy_seen || cycle > start + 3) begin
        measuring = 0;
        holds_seen++;
        if (!busy_seen) fail("no surface check after a PASS_BEGIN");
        if (cycle - start > 32) begin
          fail($sformatf("surface check ended %0d cycles after the final word", cycle - start));
        end
        if (words > 2) fail($sformatf("%0d words taken during the surface check", words));
        if (int'(cycle - start) > hold_longest) hold_longest = cycle - start;
        if (words > hold_words_most) hold_words_most = words;
      end
    end
    if (rst_n && cmd_valid && cmd_ready) begin
      if (measuring) words++;
      if (index == 0) opcode = cmd.data[7:0];
      if (opcode == OpBegin && index == 19 && cmd.last) begin
        measuring = 1;
        busy_seen = 0;
        words = 0;
        start = cycle;
      end
      index = cmd.last ? 0 : index + 1;
    end
  end
endtask

task automatic test_overlap();
  pass_desc_t p;
  surface_t list[$];
  int ranges = 3 * Targets + 3;
  int pool = ranges - 1;
  longint unsigned pool_base = longint'(ranges) * SlotBytes;
  bit [31:0] data;

  fork
    watch_port_hold();
  join_none
  set_pool(pool_base, 16);

  // surfaces apart, then packed end to end in check order after the pool
  p = spread_pass();
  overlap_pass(p, 0, "surfaces apart");
  surfaces_of(p, model.pool_base, model.pool_chunks, list);
  begin
    longint unsigned next = pool_base + 4096 * 16;
    for (int k = 0; k < pool; k++) begin
      p = with_start(p, k, next);
      next += round16(list[k].size);
    end
  end
  overlap_pass(p, 0, "surfaces packed end to end");

  // every pair, one 16-byte word into each other and touching, from either side
  for (int i = 0; i < ranges; i++) begin
    for (int j = i + 1; j < ranges; j++) begin
      for (int side = 0; side < 2; side++) begin
        for (int reject = 0; reject < 2; reject++) begin
          int mover = (j == pool) ? i : j;
          int anchor = (j == pool) ? j : i;
          longint unsigned start;
          p = spread_pass();
          surfaces_of(p, model.pool_base, model.pool_chunks, list);
          if (side == 0) begin
            start = list[anchor].start + round16(list[anchor].size) - (reject ? 16 : 0);
          end else begin
            start = list[anchor].start - round16(list[mover].size) + (reject ? 16 : 0);
          end
          p = with_start(p, mover, start);
          overlap_pass(p, reject, $sformatf(
                       "%s %s %s", list[mover].name, side ? "below" : "above", list[anchor].name));
        end
      end
    end
  end

  // a surface that ends at the top of the address space, and one a word past it
  for (int k = 0; k < pool; k++) begin
    for (int reject = 0; reject < 2; reject++) begin
      p = spread_pass();
      surfaces_of(p, model.pool_base, model.pool_chunks, list);
      p = with_start(p, k, AddressTop - round16(list[k].size) + (reject ? 16 : 0));
      overlap_pass(p, reject, $sformatf("%s at the top, wrapping %0b", list[k].name, reject));
    end
  end
  wait_stream();
  while (!dut.seq_idle || dut.check_busy) @(posedge clk);
  set_pool(AddressTop - 4096 * 16, 16);
  overlap_pass(spread_pass(), 0, "pool at the top");
  wait_stream();
  while (!dut.seq_idle || dut.check_busy) @(posedge clk);
  set_pool(AddressTop - 4096 * 15, 16);
  overlap_pass(spread_pass(), 1, "pool wrapping");
  wait_stream();
  while (!dut.seq_idle || dut.check_busy) @(posedge clk);
  set_pool(4096, 28'hFFF_FFFF);
  overlap_pass(spread_pass(), 1, "largest pool, over every surface");
  wait_stream();
  while (!dut.seq_idle || dut.check_busy) @(posedge clk);
  set_pool(pool_base, 16);

  // a disabled target takes no part, whatever its surfaces hold
  if (Targets > 1) begin
    p = spread_pass();
    p.enable[Targets-1] = 1'b0;
    p.base[Targets-1] = p.header_base;
    p.signature[Targets-1] = p.header_base;
    p.spill[Targets-1] = AddressTop - 16;
    overlap_pass(p, 0, "disabled target on the header array");
  end

  // a surface in the padding of the last row, and in that of the row before
  p = spread_pass();
  p.height = 14'($urandom_range(2, 2048));
  surfaces_of(p, model.pool_base, model.pool_chunks, list);
  p = with_start(p, 1, list[0].start + list[0].size);
  overlap_pass(p, 0, "signature array after the last row");
  p.pitch[0] = p.pitch[0] + 20'd32;
  surfaces_of(p, model.pool_base, model.pool_chunks, list);
  p = with_start(p, 1, list[0].start + (longint'(p.height) - 1) * p.pitch[0] - 16);
  overlap_pass(p, 1, "signature array in the padding of the row before the last");

  // the pool is sampled once, with the final word, whatever is written during the check
  wait_stream();
  while (!dut.seq_idle || dut.check_busy) @(posedge clk);
  p = spread_pass();
  overlap_pass(p, 0, "pool rewritten onto the header array during the check");
  while (!dut.check_busy) @(posedge clk);
  reg_write(RegPoolBaseLo, 32'(p.header_base) & 32'hFFFF_F000);
  reg_write(RegPoolBaseHi, 32'(p.header_base >> 32));
  wait_stream();
  while (!dut.seq_idle || dut.check_busy) @(posedge clk);
  if (ctrl.pool_base != addr_t'(pool_base)) fail("the pass took a pool written during its check");
  set_pool(pool_base, 16);
  p = spread_pass();
  p.header_base = 40'(pool_base + 4096 * 8);
  overlap_pass(p, 1, "header array in the pool, pool moved away during the check");
  while (!dut.check_busy) @(posedge clk);
  reg_write(RegPoolBaseLo, 32'(pool_base) + 32'h1000_0000);
  wait_stream();
  while (!dut.seq_idle || dut.check_busy) @(posedge clk);
  set_pool(pool_base, 16);

  // a PASS_BEGIN inside an open pass logs ERR_PHASE against it and is then checked itself
  p = spread_pass();
  send(begin_packet(p));
  send(draw_packet(2'd0, 0, 0, 0, seq++, 16'd500, 32'd3));
  p = spread_pass();
  p.header_base = p.depth_spill;
  send(begin_packet(p));
  send(draw_packet(2'd0, 0, 0, 0, seq++, 16'd501, 32'd3));
  send(single(OpEnd));
  overlap_pass(spread_pass(), 0, "pass after the rejected one");

  // STATUS during a check
  wait_stream();
  while (!dut.seq_idle || dut.check_busy) @(posedge clk);
  cmd_idle_percent = 0;
  send(begin_packet(spread_pass()));
  while (!dut.check_busy) @(posedge clk);
  reg_read(RegStatus, data);
  if (!data[4] || data[0]) fail($sformatf("status %h during the surface check", data));
  send(single(OpEnd));
  for (int k = 0; k < 6; k++) send(single(OpRaster, k));
  overlap_pass(spread_pass(), 0, "pass offered without gaps");
  for (int k = 0; k < 6; k++) send(single(OpRaster, k));

  finish_test();
  if (model.overlaps != overlap_rejects + 1 || holds_seen < overlap_passes)
    fail($sformatf(
         "%0d rejected passes and %0d checks seen, of %0d passes and %0d built to fail",
         model.overlaps,
         holds_seen,
         overlap_passes,
         overlap_rejects + 1
         ));
  $display(
      "%s: %0d passes, %0d rejected, longest check %0d cycles after the final word, at most %0d words taken",
      test_name, overlap_passes, model.overlaps, hold_longest, hold_words_most);
endtask
