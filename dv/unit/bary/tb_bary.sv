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

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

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
  longint counted;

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
      handshake_q <= disp_valid & disp_ready;
      for (int l = 0; l < LANES; l++) handshake_tag_q[l] <= disp[l].tag;
    end
  end

  // vector v goes to lane v % LANES, so each lane checks its own order
  function automatic fsn_early_quad_t make_quad(int unsigned v);
    fsn_early_quad_t q;
    q = '0;
    q.tag.idx = TAG_IDX_W'(v);
    q.quad_x = QUAD_POS_W'(v * 7);
    q.quad_y = QUAD_POS_W'(v * 3);
    q.coverage = coverage_t'(v * 40503);
    q.handle = {32'(v), 32'(~v), 32'(v * 5)};
    q.front_facing = v[0];
    q.draw_id = draw_id_t'(v);
    for (int p = 0; p < 4; p++) begin
      q.interp[p].inv_w = in_words[v][3*p];
      q.interp[p].bary_w[0] = in_words[v][3*p+1];
      q.interp[p].bary_w[1] = in_words[v][3*p+2];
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
          if (sent[l] * LANES + l < Vectors && $urandom_range(0, 99) >= stall_percent / 2) begin
            early_valid[l] <= 1'b1;
            early[l] <= make_quad(sent[l] * LANES + l);
          end else begin
            early_valid[l] <= 1'b0;
          end
        end
        disp_ready[l] <= $urandom_range(0, 99) >= stall_percent;
      end
    end

    always @(posedge clk) begin
      if (rst_n && disp_valid[l] && disp_ready[l]) begin
        automatic int unsigned v = received[l] * LANES + l;
        automatic fsn_early_quad_t q = make_quad(v);
        if (disp[l].tag != q.tag || disp[l].quad_x != q.quad_x || disp[l].quad_y != q.quad_y
            || disp[l].coverage != q.coverage || disp[l].handle != q.handle
            || disp[l].front_facing != q.front_facing || disp[l].draw_id != q.draw_id)
          $error("lane %0d vector %0d: quad fields out of order or changed", l, v);
        for (int p = 0; p < 4; p++) begin
          for (int b = 0; b < 2; b++) begin
            if (disp[l].bary[p][b] !== out_words[v][2*p+b])
              $error(
                  "lane %0d vector %0d pixel %0d bary %0d: %h, expected %h (inv_w %h, bary_w %h)",
                  l,
                  v,
                  p,
                  b,
                  disp[l].bary[p][b],
                  out_words[v][2*p+b],
                  in_words[v][3*p],
                  in_words[v][3*p+1+b]
              );
          end
        end
        received[l]++;
        checked++;
      end
    end
  end

  initial begin
    int fd;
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
