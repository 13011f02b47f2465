module tb_bary;
  import fsn_pkg::*;

`ifdef TB_SMALL
  localparam fsn_cfg_t CFG = FSN_CFG_SMALL;
`else
  localparam fsn_cfg_t CFG = FSN_CFG_LARGE;
`endif
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned TAG_IDX_W = $clog2(CFG.tags);
  typedef fsn_types#(CFG)::tag_t fsn_tag_t;
  typedef fsn_types#(CFG)::dispatch_t fsn_dispatch_t;
  typedef fsn_types#(CFG)::early_quad_t fsn_early_quad_t;

  localparam int unsigned Vectors = 4000;
  localparam int unsigned AfterAbort = 200;
  // a full lane holds 32 quads, and the last of them leaves the arithmetic 21 cycles after it
  localparam int unsigned DrainBound = 32 + 21 + 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  fsn_ctrl_t ctrl = '0;

  logic [LANES-1:0] early_valid;
  fsn_early_quad_t [LANES-1:0] early;
  logic [LANES-1:0] early_ready;
  logic [LANES-1:0] disp_valid;
  fsn_dispatch_t [LANES-1:0] disp;
  logic [LANES-1:0] disp_ready;
  logic [LANES-1:0] dispatched_valid;
  fsn_tag_t [LANES-1:0] dispatched_tag;
  fsn_events_t events;
  fsn_status_t status;

  fsn_bary #(
      .CFG(CFG),
      .dispatch_t(fsn_dispatch_t),
      .early_quad_t(fsn_early_quad_t),
      .tag_t(fsn_tag_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .ctrl_i(ctrl),
      .early_valid_i(early_valid),
      .early_i(early),
      .early_ready_o(early_ready),
      .disp_valid_o(disp_valid),
      .disp_o(disp),
      .disp_ready_i(disp_ready),
      .dispatched_valid_o(dispatched_valid),
      .dispatched_tag_o(dispatched_tag),
      .events_o(events),
      .status_o(status)
  );

  logic [31:0] in_words[Vectors][12];
  logic [31:0] out_words[Vectors][8];
  int unsigned sent[LANES];
  int unsigned received[LANES];
  int unsigned checked;
  int unsigned stall_percent;
  int unsigned busy_cycles;
  int unsigned done_cycles;
  int unsigned report_errors;
  int unsigned abort_errors;
  longint counted;
  int unsigned limit = Vectors;
  bit feed = 1'b1;
  bit hold_port = 1'b0;

  // each handshake is reported and counted in the next cycle, with its tag
  logic [LANES-1:0] handshake_q;
  fsn_tag_t [LANES-1:0] handshake_tag_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      handshake_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (dispatched_valid[l] !== handshake_q[l] ||
            (handshake_q[l] && dispatched_tag[l] !== handshake_tag_q[l])) begin
          $error("lane %0d: dispatch report %b %h, handshake %b %h", l, dispatched_valid[l],
                 dispatched_tag[l], handshake_q[l], handshake_tag_q[l]);
          report_errors++;
        end
      end
      if (int'(events.quads_dispatched) != $countones(handshake_q)) begin
        $error("quads_dispatched %0d, handshakes %0d", events.quads_dispatched, $countones(
                                                                                    handshake_q));
        report_errors++;
      end
      counted += events.quads_dispatched;
      if (ctrl.abort && disp_valid != '0) begin
        $error("quad offered during the abort: disp_valid %b", disp_valid);
        abort_errors++;
      end
      handshake_q <= disp_valid & disp_ready;
      for (int l = 0; l < LANES; l++) handshake_tag_q[l] <= disp[l].tag;
    end
  end

  function automatic bit to_send(int unsigned l);
    return feed && sent[l] * LANES + l < limit;
  endfunction

  // vector v goes to lane v % LANES, so each lane checks its own order, and the arithmetic
  // vectors repeat after Vectors quads
  function automatic fsn_early_quad_t make_quad(int unsigned v);
    fsn_early_quad_t q;
    int unsigned k = v % Vectors;
    q = '0;
    q.tag.idx = TAG_IDX_W'(v);
    q.quad_x = QUAD_POS_W'(v * 7);
    q.quad_y = QUAD_POS_W'(v * 3);
    q.coverage = coverage_t'(v * 40503);
    q.handle = {32'(v), 32'(~v), 32'(v * 5)};
    q.front_facing = v[0];
    q.draw_id = draw_id_t'(v);
    for (int p = 0; p < 4; p++) begin
      q.interp[p].inv_w = in_words[k][3*p];
      q.interp[p].bary_w[0] = in_words[k][3*p+1];
      q.interp[p].bary_w[1] = in_words[k][3*p+2];
    end
    return q;
  endfunction

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        early_valid[l] <= 1'b0;
        early[l] <= '0;
        disp_ready[l] <= 1'b0;
      end else begin
        if (early_valid[l] && early_ready[l]) sent[l]++;
        if (!early_valid[l] || early_ready[l]) begin
          if (to_send(l) && $urandom_range(0, 99) >= stall_percent / 2) begin
            early_valid[l] <= 1'b1;
            early[l] <= make_quad(sent[l] * LANES + l);
          end else begin
            early_valid[l] <= 1'b0;
          end
        end
        disp_ready[l] <= !hold_port && $urandom_range(0, 99) >= stall_percent;
      end
    end

    always @(posedge clk) begin
      if (rst_n && disp_valid[l] && disp_ready[l]) begin
        automatic int unsigned v = received[l] * LANES + l;
        automatic fsn_early_quad_t q = make_quad(v);
        automatic int unsigned k = v % Vectors;
        if (disp[l].tag != q.tag || disp[l].quad_x != q.quad_x || disp[l].quad_y != q.quad_y
            || disp[l].coverage != q.coverage || disp[l].handle != q.handle
            || disp[l].front_facing != q.front_facing || disp[l].draw_id != q.draw_id)
          $error("lane %0d vector %0d: quad fields out of order or changed", l, v);
        for (int p = 0; p < 4; p++) begin
          for (int b = 0; b < 2; b++) begin
            if (disp[l].bary[p][b] !== out_words[k][2*p+b])
              $error(
                  "lane %0d vector %0d pixel %0d bary %0d: %h, expected %h (inv_w %h, bary_w %h)",
                  l,
                  v,
                  p,
                  b,
                  disp[l].bary[p][b],
                  out_words[k][2*p+b],
                  in_words[k][3*p],
                  in_words[k][3*p+1+b]
              );
          end
        end
        received[l]++;
        checked++;
      end
    end
  end

  // The feeder stops at the abort as quad ordering does, once its offered quad is taken. Every
  // quad taken before the lanes are idle is dropped, so each lane then expects its next one.
  task automatic abort_lanes(string name);
    int unsigned cycles = 0;
    feed = 1'b0;
    ctrl.abort <= 1'b1;
    @(posedge clk);
    while (!(status.idle && early_valid == '0) && cycles < DrainBound) begin
      @(posedge clk);
      cycles++;
    end
    if (!(status.idle && early_valid == '0))
      $fatal(1, "%s: lanes not idle %0d cycles into the abort", name, cycles);
    repeat (2) @(posedge clk);
    if (!status.idle) $fatal(1, "%s: idle fell during the abort", name);
    for (int l = 0; l < LANES; l++) received[l] = sent[l];
    $display("%s: idle %0d cycles into the abort", name, cycles);
    ctrl.abort <= 1'b0;
    @(posedge clk);
    feed = 1'b1;
  endtask

  function automatic int unsigned most_sent();
    int unsigned most = 0;
    for (int l = 0; l < LANES; l++) if (sent[l] > most) most = sent[l];
    return most;
  endfunction

  initial begin
    int fd;
    int unsigned cycles;
    bit fed;
    fd = $fopen("bary_in.hex", "r");
    if (fd == 0) $fatal(1, "bary_in.hex is missing");
    for (int v = 0; v < Vectors; v++)
    for (int k = 0; k < 12; k++)
    if ($fscanf(fd, "%h", in_words[v][k]) != 1) $fatal(1, "bary_in.hex is short");
    $fclose(fd);
    fd = $fopen("bary_out.hex", "r");
    if (fd == 0) $fatal(1, "bary_out.hex is missing");
    for (int v = 0; v < Vectors; v++)
    for (int k = 0; k < 8; k++)
    if ($fscanf(fd, "%h", out_words[v][k]) != 1) $fatal(1, "bary_out.hex is short");
    $fclose(fd);

    // first half at full rate, second half with backpressure
    stall_percent = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    while (checked < Vectors / 2) begin
      @(posedge clk);
      busy_cycles++;
    end
    if (busy_cycles > Vectors / 2 / LANES + 100)
      $error("full-rate half took %0d cycles for %0d quads", busy_cycles, Vectors / 2);
    stall_percent = 40;
    while (checked < Vectors && done_cycles < 200000) begin
      @(posedge clk);
      done_cycles++;
    end
    repeat (5) @(posedge clk);
    if (checked != Vectors) $fatal(1, "%0d of %0d quads came out", checked, Vectors);
    if (!status.idle) $fatal(1, "not idle at the end");
    if (counted != Vectors) $fatal(1, "%0d dispatches counted of %0d", counted, Vectors);

    // abort with the port stuck and every lane full
    hold_port = 1'b1;
    stall_percent = 0;
    limit = Vectors + 64 * LANES;
    repeat (200) @(posedge clk);
    if (disp_valid != '1 || early_ready != '0)
      $fatal(
          1,
          "lanes not full before the abort: disp_valid %b early_ready %b",
          disp_valid,
          early_ready
      );
    abort_lanes("stuck port");
    hold_port = 1'b0;

    // abort in running traffic, then quads after it
    stall_percent = 40;
    limit = (most_sent() + AfterAbort) * LANES;
    repeat (60) @(posedge clk);
    abort_lanes("running port");
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      fed = 1'b1;
      for (int l = 0; l < LANES; l++) if (sent[l] * LANES + l < limit) fed = 1'b0;
    end while (!(fed && status.idle && early_valid == '0) && cycles < 200000);
    repeat (5) @(posedge clk);
    for (int l = 0; l < LANES; l++)
    if (received[l] != sent[l] || sent[l] * LANES + l < limit)
      $fatal(
          1,
          "lane %0d: %0d quads out of %0d sent after the abort, limit %0d",
          l,
          received[l],
          sent[l],
          limit
      );
    if (counted != checked) $fatal(1, "%0d dispatches counted of %0d", counted, checked);
    if (abort_errors != 0) $fatal(1, "%0d quads offered during aborts", abort_errors);
    if (report_errors != 0) $fatal(1, "%0d dispatch reports or counts wrong", report_errors);
    $display("%0d quads, %0d cycles for the first %0d at %0d lanes", checked, busy_cycles,
             Vectors / 2, LANES);
    $display("PASS %s", LANES == 1 ? "bary_small" : "bary_large");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
