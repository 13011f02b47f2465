module tb_cbe_advanced;

  import fsn_pkg::*;
  import fsn_tb_cfg_pkg::*;
  import fsn_ref_fp_pkg::*;
  import fsn_ref_pkg::*;

  typedef logic [3:0][31:0] color_t;

  localparam logic [31:0] Zero = 32'h0000_0000;
  localparam logic [31:0] One = 32'h3f80_0000;
  localparam logic [31:0] Half = 32'h3f00_0000;
  localparam logic [31:0] Quarter = 32'h3e80_0000;
  localparam int unsigned RandomPerEquation = 1000;
  localparam int unsigned RateSamples = 24;
  localparam longint unsigned WatchdogCycles = 20_000_000;

  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  bit backpressure = 1'b0;
  bit gaps = 1'b0;
  string name;

  logic req_valid;
  logic req_ready;
  fsn_blend_eq_e req_equation;
  color_t req_source;
  color_t req_destination;
  logic rsp_valid;
  logic rsp_ready;
  color_t rsp_color;

  color_t expected_queue[$];
  fsn_blend_eq_e equation_queue[$];
  color_t source_queue[$];
  color_t destination_queue[$];
  longint unsigned accept_cycles[$];
  longint unsigned response_cycles[$];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  fsn_cbe_advanced #(
      .CFG(TB_CFG)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .req_valid_i      (req_valid),
      .req_ready_o      (req_ready),
      .req_equation_i   (req_equation),
      .req_source_i     (req_source),
      .req_destination_i(req_destination),
      .rsp_valid_o      (rsp_valid),
      .rsp_ready_i      (rsp_ready),
      .rsp_color_o      (rsp_color)
  );

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("%s", what);
    end
  endfunction

  function automatic color_t reference(fsn_blend_eq_e equation, color_t source,
                                       color_t destination);
    logic [31:0] src[4];
    logic [31:0] dst[4];
    for (int c = 0; c < 4; c++) begin
      src[c] = source[c];
      dst[c] = destination[c];
    end
    return fsn_ref_blend::advanced_f32(equation, src, dst);
  endfunction

  // branch coverage
  // The branches taken are worked out from the operands with the model's
  // helpers, and every branch must be reached at least once.
  typedef enum int {
    BRANCH_OVERLAY_LOW,
    BRANCH_OVERLAY_HIGH,
    BRANCH_HARDLIGHT_LOW,
    BRANCH_HARDLIGHT_HIGH,
    BRANCH_DODGE_ZERO,
    BRANCH_DODGE_ONE,
    BRANCH_DODGE_DIVIDE,
    BRANCH_BURN_ONE,
    BRANCH_BURN_ZERO,
    BRANCH_BURN_DIVIDE,
    BRANCH_SOFT_LOW,
    BRANCH_SOFT_CUBIC,
    BRANCH_SOFT_ROOT,
    BRANCH_HSL_GRAY,
    BRANCH_HSL_BELOW_ZERO,
    BRANCH_HSL_ABOVE_ONE,
    BRANCH_COUNT
  } branch_e;

  int unsigned branch_hits[BRANCH_COUNT];

  function automatic void hit(branch_e branch);
    branch_hits[branch]++;
  endfunction

  function automatic void cover_sample(fsn_blend_eq_e equation, color_t source,
                                       color_t destination);
    logic [31:0] src[4];
    logic [31:0] dst[4];
    logic [31:0] cs[3];
    logic [31:0] cd[3];
    logic [31:0] c[3];
    logic [31:0] cl[3];
    logic [31:0] delta;
    for (int i = 0; i < 4; i++) begin
      src[i] = fsn_ref_blend::clamp01(source[i]);
      dst[i] = fsn_ref_blend::clamp01(destination[i]);
    end
    for (int i = 0; i < 3; i++) begin
      cs[i] = f32_lt(Zero, src[3]) ? f32_mul(src[i], f32_recip(src[3])) : Zero;
      cd[i] = f32_lt(Zero, dst[3]) ? f32_mul(dst[i], f32_recip(dst[3])) : Zero;
    end
    for (int i = 0; i < 3; i++) begin
      case (equation)
        BLEND_OVERLAY:
        hit(fsn_ref_blend::le(cd[i], Half) ? BRANCH_OVERLAY_LOW : BRANCH_OVERLAY_HIGH);
        BLEND_HARDLIGHT:
        hit(fsn_ref_blend::le(cs[i], Half) ? BRANCH_HARDLIGHT_LOW : BRANCH_HARDLIGHT_HIGH);
        BLEND_COLORDODGE:
        hit(fsn_ref_blend::le(cd[i], Zero) ? BRANCH_DODGE_ZERO : !f32_lt(cs[i], One
            ) ? BRANCH_DODGE_ONE : BRANCH_DODGE_DIVIDE);
        BLEND_COLORBURN:
        hit(!f32_lt(cd[i], One) ? BRANCH_BURN_ONE : fsn_ref_blend::le(cs[i], Zero
            ) ? BRANCH_BURN_ZERO : BRANCH_BURN_DIVIDE);
        BLEND_SOFTLIGHT:
        hit(fsn_ref_blend::le(cs[i], Half) ? BRANCH_SOFT_LOW : fsn_ref_blend::le(cd[i], Quarter
            ) ? BRANCH_SOFT_CUBIC : BRANCH_SOFT_ROOT);
        default: ;
      endcase
    end
    if (equation < BLEND_HSL_HUE) begin
      return;
    end

    // the color that clipcolor gets
    c  = (equation inside {BLEND_HSL_HUE, BLEND_HSL_COLOR}) ? cs : cd;
    cl = (equation == BLEND_HSL_LUMINOSITY) ? cs : cd;
    if (equation inside {BLEND_HSL_HUE, BLEND_HSL_SATURATION}) begin
      logic [31:0] low;
      logic [31:0] saturation;
      logic [31:0] target;
      low = fsn_ref_blend::lowest(c);
      saturation = f32_sub(fsn_ref_blend::highest(c), low);
      target = (equation == BLEND_HSL_HUE) ?
          f32_sub(fsn_ref_blend::highest(cd), fsn_ref_blend::lowest(cd)) :
          f32_sub(fsn_ref_blend::highest(cs), fsn_ref_blend::lowest(cs));
      if (!f32_lt(Zero, saturation)) begin
        hit(BRANCH_HSL_GRAY);
      end
      for (int i = 0; i < 3; i++) begin
        c[i] = f32_lt(Zero, saturation) ?
            f32_mul(f32_mul(f32_sub(c[i], low), target), f32_recip(saturation)) : Zero;
      end
    end
    delta = f32_sub(fsn_ref_blend::lum(cl), fsn_ref_blend::lum(c));
    for (int i = 0; i < 3; i++) begin
      c[i] = f32_add(c[i], delta);
    end
    if (f32_lt(fsn_ref_blend::lowest(c), Zero)) begin
      hit(BRANCH_HSL_BELOW_ZERO);
    end
    if (f32_lt(One, fsn_ref_blend::highest(c))) begin
      hit(BRANCH_HSL_ABOVE_ONE);
    end
  endfunction

  // scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      expected_queue.delete();
      equation_queue.delete();
      source_queue.delete();
      destination_queue.delete();
    end else begin
      if (req_valid && req_ready) begin
        expected_queue.push_back(reference(req_equation, req_source, req_destination));
        cover_sample(req_equation, req_source, req_destination);
        equation_queue.push_back(req_equation);
        source_queue.push_back(req_source);
        destination_queue.push_back(req_destination);
        accept_cycles.push_back(cycle);
      end
      if (rsp_valid && rsp_ready) begin
        response_cycles.push_back(cycle);
        checked++;
        if (expected_queue.size() == 0) begin
          fail("response without request");
        end else begin
          color_t expected;
          fsn_blend_eq_e equation;
          color_t source;
          color_t destination;
          expected = expected_queue.pop_front();
          equation = equation_queue.pop_front();
          source = source_queue.pop_front();
          destination = destination_queue.pop_front();
          if (rsp_color !== expected) begin
            fail($sformatf(
                 "%s src %h dst %h: got %h expected %h",
                 equation.name(),
                 source,
                 destination,
                 rsp_color,
                 expected
                 ));
          end
        end
      end
    end
  end

  // response backpressure
  always @(negedge clk) begin
    rsp_ready <= backpressure ? ($urandom_range(2) != 0) : 1'b1;
  end

  task automatic send(fsn_blend_eq_e equation, color_t source, color_t destination);
    @(negedge clk);
    while (gaps && $urandom_range(
        3
    ) == 0) begin
      req_valid = 1'b0;
      req_equation = fsn_blend_eq_e'($urandom_range(31));
      req_source = {$urandom(), $urandom(), $urandom(), $urandom()};
      @(negedge clk);
    end
    req_valid = 1'b1;
    req_equation = equation;
    req_source = source;
    req_destination = destination;
    @(posedge clk);
    while (!req_ready) begin
      @(posedge clk);
    end
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  task automatic drain();
    int unsigned waited = 0;
    while (expected_queue.size() != 0 && waited < 10_000) begin
      @(negedge clk);
      waited++;
    end
    if (expected_queue.size() != 0) begin
      fail($sformatf("%0d responses missing", expected_queue.size()));
    end
  endtask

  // operand values
  function automatic logic [31:0] unorm(int unsigned bits);
    int unsigned maximum = (1 << bits) - 1;
    return fsn_ref_blend::unorm_to_f32($urandom_range(maximum), maximum);
  endfunction

  function automatic logic [31:0] random_float();
    return {$urandom_range(1), 8'($urandom_range(100, 128)), 23'($urandom())};
  endfunction

  function automatic logic [31:0] edge_value(int unsigned kind);
    case (kind)
      0: return Zero;
      1: return One;
      2: return Half;
      3: return Quarter;
      4: return 32'h7fc0_0000;
      5: return 32'hff80_0001;
      6: return 32'hbf80_0000;
      7: return 32'h8000_0000;
      8: return 32'h4000_0000;
      9: return 32'h7f80_0000;
      10: return 32'h0000_0001;
      11: return 32'h3e99_999a;
      12: return 32'h3f7f_ffff;
      13: return 32'h3f00_0001;
      14: return 32'h3e7f_ffff;
      default: return 32'h3e80_0001;
    endcase
  endfunction

  localparam int unsigned EdgeKinds = 16;

  function automatic logic [31:0] channel();
    case ($urandom_range(
        9
    ))
      0: return edge_value($urandom_range(EdgeKinds - 1));
      1: return random_float();
      2: return unorm(5);
      3: return unorm(10);
      4: return {1'b0, 8'($urandom_range(0, 126)), 23'($urandom())};
      default: return unorm(8);
    endcase
  endfunction

  function automatic logic [31:0] alpha();
    case ($urandom_range(
        7
    ))
      0: return Zero;
      1: return One;
      2: return edge_value($urandom_range(EdgeKinds - 1));
      3: return unorm(2);
      default: return unorm(8);
    endcase
  endfunction

  function automatic color_t random_color();
    color_t color;
    for (int c = 0; c < 3; c++) begin
      color[c] = channel();
    end
    color[3] = alpha();
    // equal channels reach the zero-saturation and flat-luminosity paths of HSL
    if ($urandom_range(7) == 0) begin
      color[1] = color[0];
      color[2] = color[0];
    end else if ($urandom_range(7) == 0) begin
      color[2] = color[$urandom_range(1)];
    end
    return color;
  endfunction

  // every pair of edge values as source and destination channel, at alpha 1
  task automatic edge_pairs(fsn_blend_eq_e equation);
    for (int s = 0; s < EdgeKinds; s++) begin
      for (int d = 0; d < EdgeKinds; d++) begin
        color_t source;
        color_t destination;
        source = {One, edge_value(s), edge_value(d), edge_value(s)};
        destination = {One, edge_value((d + 3) % EdgeKinds), edge_value(s), edge_value(d)};
        send(equation, source, destination);
      end
    end
  endtask

  task automatic alpha_cases(fsn_blend_eq_e equation);
    logic [31:0] alphas[5] = '{Zero, One, Half, 32'h3c80_8081, 32'h0000_0001};
    foreach (alphas[s]) begin
      foreach (alphas[d]) begin
        send(equation, {alphas[s], channel(), channel(), channel()}, {
             alphas[d], channel(), channel(), channel()});
      end
    end
  endtask

  task automatic random_cases(fsn_blend_eq_e equation, int unsigned count);
    repeat (count) begin
      send(equation, random_color(), random_color());
    end
  endtask

  // clocks per sample once the pipeline is full, on back-to-back requests
  task automatic measure_rate(fsn_blend_eq_e equation);
    longint unsigned first;
    longint unsigned latency;
    real interval;
    backpressure = 1'b0;
    gaps = 1'b0;
    drain();
    accept_cycles.delete();
    response_cycles.delete();
    repeat (RateSamples) begin
      send(equation, random_color(), random_color());
    end
    drain();
    first = accept_cycles[0];
    latency = response_cycles[0] - first;
    interval = real'(accept_cycles[RateSamples-1] - accept_cycles[1]) / real'(RateSamples - 2);
    $display("rate %s %0.1f clocks per sample, latency %0d", equation.name(), interval, latency);
  endtask

  // a reset in mid-traffic drops the work in flight, and a request held from
  // the first cycle after it is taken no earlier than the second
  task automatic reset_under_traffic();
    backpressure = 1'b1;
    gaps = 1'b0;
    fork
      begin
        repeat (6) begin
          send(BLEND_SOFTLIGHT, random_color(), random_color());
        end
      end
      begin
        repeat (40) @(negedge clk);
      end
    join_any
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    req_valid = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (req_ready) begin
      fail("request taken in the first cycle after reset");
    end
    if (rsp_valid) begin
      fail("response after reset");
    end
    while (!req_ready) begin
      @(posedge clk);
    end
    @(negedge clk);
    req_valid = 1'b0;
    repeat (200) begin
      @(negedge clk);
      if (rsp_valid && expected_queue.size() == 0) begin
        fail("stale response after reset");
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("name=%s", name)) begin
      $fatal(1, "no +name=");
    end
    rst_n = 1'b0;
    req_valid = 1'b0;
    req_equation = BLEND_MULTIPLY;
    req_source = '0;
    req_destination = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int e = int'(BLEND_MULTIPLY); e <= int'(BLEND_HSL_LUMINOSITY); e++) begin
      fsn_blend_eq_e equation;
      equation = fsn_blend_eq_e'(e);
      measure_rate(equation);
      backpressure = 1'b1;
      gaps = 1'b1;
      edge_pairs(equation);
      alpha_cases(equation);
      random_cases(equation, RandomPerEquation);
    end

    // equations mixed from one sample to the next
    repeat (500) begin
      send(fsn_blend_eq_e'($urandom_range(int'(BLEND_MULTIPLY), int'(BLEND_HSL_LUMINOSITY))),
           random_color(), random_color());
    end
    drain();

    reset_under_traffic();
    random_cases(BLEND_HSL_HUE, 20);
    random_cases(BLEND_COLORBURN, 20);
    drain();

    for (int b = 0; b < BRANCH_COUNT; b++) begin
      branch_e branch;
      branch = branch_e'(b);
      $display("branch %s: %0d", branch.name(), branch_hits[b]);
      if (branch_hits[b] == 0) begin
        fail($sformatf("branch %s never reached", branch.name()));
      end
    end
    if (checked < 1000) begin
      fail($sformatf("only %0d responses checked", checked));
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors in %0d responses", errors, checked);
    end
    $display("%0d responses checked", checked);
    $display("PASS %s", name);
    $finish;
  end

endmodule
