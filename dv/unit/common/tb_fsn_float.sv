module tb_fsn_float;

  localparam int unsigned RecipLatency = 16;
  localparam int unsigned AddLatency = 6;
  localparam int unsigned MulLatency = 5;
  localparam int unsigned I2fLatency = 5;
  localparam int unsigned FixedLatency = 4;
  localparam int unsigned F16ToF32Latency = 1;
  localparam int unsigned F32ToF16Latency = 2;
  localparam int unsigned MinVectors = 100;
  localparam int unsigned WatchdogCycles = 40_000_000;

  localparam int unsigned I2fCount = 5;
  localparam int I2fWidth[I2fCount] = '{32, 64, 24, 64, 16};
  localparam int I2fScale[I2fCount] = '{0, 0, -8, -180, 120};
  localparam int unsigned FixedCount = 3;
  localparam int FixedInt[FixedCount] = '{16, 8, 48};
  localparam int FixedFrac[FixedCount] = '{8, 4, 16};

  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;
  string unit;
  string name;
  int unsigned errors;
  int unsigned checked;
  int unsigned finished;
  bit burst = 1'b0;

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

  // a random gap before some inputs
  task automatic next_slot(ref logic valid);
    @(negedge clk);
    while ($urandom_range(
        3
    ) == 0) begin
      valid = 1'b0;
      @(negedge clk);
    end
  endtask

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("%s", what);
    end
  endfunction

  // reciprocal
  logic recip_valid_in;
  logic [31:0] recip_x;
  logic recip_valid_out;
  logic [31:0] recip_result;
  logic [31:0] recip_expected[$];
  longint unsigned recip_sent[$];

  fsn_f32_recip u_recip (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(recip_valid_in),
      .x_i(recip_x),
      .valid_o(recip_valid_out),
      .result_o(recip_result)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      recip_expected.delete();
      recip_sent.delete();
    end
    if (rst_n && recip_valid_out) begin
      checked++;
      if (recip_expected.size() == 0) begin
        fail("recip: output without input");
      end else begin
        logic [31:0] expected;
        longint unsigned sent;
        expected = recip_expected.pop_front();
        sent = recip_sent.pop_front();
        if (recip_result !== expected) begin
          fail($sformatf("recip: got %08h expected %08h", recip_result, expected));
        end
        if (cycle - sent != RecipLatency) begin
          fail($sformatf("recip: latency %0d", cycle - sent));
        end
      end
    end
  end

  // integer division gives the reference for whole exponents, and exponent 0 covers every
  // subnormal input
  function automatic logic [31:0] recip_reference(logic [7:0] exponent, logic [22:0] fraction);
    longint unsigned divisor;
    longint unsigned quotient;
    longint unsigned remainder;
    divisor = {40'd1, fraction};
    if (exponent == 8'd0) begin
      int msb;
      int unsigned field;
      if (fraction == '0) begin
        return 32'h7f80_0000;
      end
      msb = 22;
      while (!fraction[msb]) begin
        msb--;
      end
      divisor = 64'(fraction) << (23 - msb);
      field   = 275 - msb;
      if (divisor == (64'd1 << 23)) begin
        field++;
      end
      if (field >= 255) begin
        return 32'h7f80_0000;
      end
      if (divisor == (64'd1 << 23)) begin
        return {1'b0, 8'(field), 23'd0};
      end
      quotient  = (64'd1 << 47) / divisor;
      remainder = (64'd1 << 47) % divisor;
      return {1'b0, 8'(field), quotient[22:0]} + 32'(2 * remainder > divisor);
    end
    if (exponent == 8'd127) begin
      if (fraction == '0) begin
        return 32'h3f80_0000;
      end
      quotient  = (64'd1 << 47) / divisor;
      remainder = (64'd1 << 47) % divisor;
      return {1'b0, 8'd126, quotient[22:0]} + 32'(2 * remainder > divisor);
    end
    // exponents 253 and 254 give results in units of the smallest subnormal
    quotient  = (64'd1 << (299 - int'(exponent))) / divisor;
    remainder = (64'd1 << (299 - int'(exponent))) % divisor;
    return 32'(quotient) + 32'(2 * remainder > divisor);
  endfunction

  task automatic run_recip(string file);
    int fd;
    logic [31:0] x;
    logic [31:0] result;
    int unsigned count;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", file);
    end
    count = 0;
    while ($fscanf(
        fd, "%h %h\n", x, result
    ) == 2) begin
      next_slot(recip_valid_in);
      recip_valid_in = 1'b1;
      recip_x = x;
      recip_expected.push_back(result);
      recip_sent.push_back(cycle);
      count++;
    end
    $fclose(fd);
    @(negedge clk);
    recip_valid_in = 1'b0;
    if (count < MinVectors) begin
      fail($sformatf("%s: only %0d vectors", file, count));
    end
  endtask

  task automatic run_recip_full(logic [7:0] exponent);
    for (int unsigned fraction = 0; fraction < (1 << 23); fraction++) begin
      @(negedge clk);
      recip_valid_in = 1'b1;
      recip_x = {1'b0, exponent, 23'(fraction)};
      recip_expected.push_back(recip_reference(exponent, 23'(fraction)));
      recip_sent.push_back(cycle);
    end
    @(negedge clk);
    recip_valid_in = 1'b0;
  endtask

  // add and multiply
  logic add_valid_in;
  logic [31:0] add_a;
  logic [31:0] add_b;
  logic add_sub;
  logic add_valid_out;
  logic [31:0] add_result;
  logic [31:0] add_expected[$];
  longint unsigned add_sent[$];
  logic mul_valid_in;
  logic [31:0] mul_a;
  logic [31:0] mul_b;
  logic mul_valid_out;
  logic [31:0] mul_result;
  logic [31:0] mul_expected[$];
  longint unsigned mul_sent[$];

  fsn_f32_add u_add (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(add_valid_in),
      .a_i(add_a),
      .b_i(add_b),
      .sub_i(add_sub),
      .valid_o(add_valid_out),
      .result_o(add_result)
  );

  fsn_f32_mul u_mul (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(mul_valid_in),
      .a_i(mul_a),
      .b_i(mul_b),
      .valid_o(mul_valid_out),
      .result_o(mul_result)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      add_expected.delete();
      add_sent.delete();
    end
    if (rst_n && add_valid_out) begin
      checked++;
      if (add_expected.size() == 0) begin
        fail("add: output without input");
      end else begin
        logic [31:0] expected;
        longint unsigned sent;
        expected = add_expected.pop_front();
        sent = add_sent.pop_front();
        if (add_result !== expected) begin
          fail($sformatf("add: got %08h expected %08h", add_result, expected));
        end
        if (cycle - sent != AddLatency) begin
          fail($sformatf("add: latency %0d", cycle - sent));
        end
      end
    end
    if (!rst_n) begin
      mul_expected.delete();
      mul_sent.delete();
    end
    if (rst_n && mul_valid_out) begin
      checked++;
      if (mul_expected.size() == 0) begin
        fail("mul: output without input");
      end else begin
        logic [31:0] expected;
        longint unsigned sent;
        expected = mul_expected.pop_front();
        sent = mul_sent.pop_front();
        if (mul_result !== expected) begin
          fail($sformatf("mul: got %08h expected %08h", mul_result, expected));
        end
        if (cycle - sent != MulLatency) begin
          fail($sformatf("mul: latency %0d", cycle - sent));
        end
      end
    end
  end

  task automatic run_binary(string file, bit is_add);
    int fd;
    logic [31:0] a;
    logic [31:0] b;
    logic [3:0] sub;
    logic [31:0] result;
    int unsigned count;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", file);
    end
    count = 0;
    while ($fscanf(
        fd, "%h %h %h %h\n", a, b, sub, result
    ) == 4) begin
      if (is_add) begin
        next_slot(add_valid_in);
        add_valid_in = 1'b1;
        add_a = a;
        add_b = b;
        add_sub = sub[0];
        add_expected.push_back(result);
        add_sent.push_back(cycle);
      end else begin
        next_slot(mul_valid_in);
        mul_valid_in = 1'b1;
        mul_a = a;
        mul_b = b;
        mul_expected.push_back(result);
        mul_sent.push_back(cycle);
      end
      count++;
    end
    $fclose(fd);
    @(negedge clk);
    add_valid_in = 1'b0;
    mul_valid_in = 1'b0;
    if (count < MinVectors) begin
      fail($sformatf("%s: only %0d vectors", file, count));
    end
  endtask

  // integer to float variants
  for (genvar v = 0; v < I2fCount; v++) begin : g_i2f
    logic valid_in;
    logic [I2fWidth[v]-1:0] value;
    logic valid_out;
    logic [31:0] result;
    logic [31:0] expected_queue[$];
    longint unsigned sent_queue[$];

    fsn_i2f #(
        .WIDTH(I2fWidth[v]),
        .SCALE(I2fScale[v])
    ) u_dut (
        .clk_i(clk),
        .rst_ni(rst_n),
        .valid_i(valid_in),
        .value_i(value),
        .valid_o(valid_out),
        .result_o(result)
    );

    always @(posedge clk) begin
      if (!rst_n) begin
        expected_queue.delete();
        sent_queue.delete();
      end
      if (rst_n && valid_out) begin
        checked++;
        if (expected_queue.size() == 0) begin
          fail("i2f: output without input");
        end else begin
          logic [31:0] expected;
          longint unsigned sent;
          expected = expected_queue.pop_front();
          sent = sent_queue.pop_front();
          if (result !== expected) begin
            fail($sformatf(
                 "i2f %0d %0d: got %08h expected %08h", I2fWidth[v], I2fScale[v], result, expected
                 ));
          end
          if (cycle - sent != I2fLatency) begin
            fail($sformatf("i2f: latency %0d", cycle - sent));
          end
        end
      end
    end

    // zero inputs for the reset under traffic
    always @(negedge clk) begin
      if (burst) begin
        valid_in = 1'b1;
        value = '0;
        expected_queue.push_back('0);
        sent_queue.push_back(cycle);
      end else if (!rst_n) begin
        valid_in = 1'b0;
      end
    end

    initial begin
      valid_in = 1'b0;
      wait (rst_n);
      if (unit == "i2f") begin
        int fd;
        logic [63:0] in;
        logic [31:0] out;
        int unsigned count;
        string file;
        if (I2fScale[v] < 0) begin
          file = $sformatf("i2f_%0d_m%0d.hex", I2fWidth[v], -I2fScale[v]);
        end else begin
          file = $sformatf("i2f_%0d_%0d.hex", I2fWidth[v], I2fScale[v]);
        end
        fd = $fopen(file, "r");
        if (fd == 0) begin
          $fatal(1, "cannot open %s", file);
        end
        count = 0;
        while ($fscanf(
            fd, "%h %h\n", in, out
        ) == 2) begin
          next_slot(valid_in);
          valid_in = 1'b1;
          value = in[I2fWidth[v]-1:0];
          expected_queue.push_back(out);
          sent_queue.push_back(cycle);
          count++;
        end
        $fclose(fd);
        @(negedge clk);
        valid_in = 1'b0;
        if (count < MinVectors) begin
          fail($sformatf("%s: only %0d vectors", file, count));
        end
        wait (expected_queue.size() == 0);
        finished++;
      end
    end
  end

  // float to fixed variants
  for (genvar v = 0; v < FixedCount; v++) begin : g_fixed
    localparam int Width = FixedInt[v] + FixedFrac[v];
    typedef struct packed {
      logic [Width-1:0] fixed;
      logic range;
      logic nan;
    } out_t;

    logic valid_in;
    logic [31:0] value;
    logic valid_out;
    out_t result;
    out_t expected_queue[$];
    longint unsigned sent_queue[$];

    fsn_f32_to_fixed #(
        .INT_BITS (FixedInt[v]),
        .FRAC_BITS(FixedFrac[v])
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .valid_i(valid_in),
        .value_i(value),
        .valid_o(valid_out),
        .fixed_o(result.fixed),
        .range_o(result.range),
        .nan_o  (result.nan)
    );

    always @(posedge clk) begin
      if (!rst_n) begin
        expected_queue.delete();
        sent_queue.delete();
      end
      if (rst_n && valid_out) begin
        checked++;
        if (expected_queue.size() == 0) begin
          fail("fixed: output without input");
        end else begin
          out_t expected;
          longint unsigned sent;
          expected = expected_queue.pop_front();
          sent = sent_queue.pop_front();
          if (result !== expected) begin
            fail($sformatf(
                 "fixed %0d.%0d: got %h %b %b expected %h %b %b",
                 FixedInt[v],
                 FixedFrac[v],
                 result.fixed,
                 result.range,
                 result.nan,
                 expected.fixed,
                 expected.range,
                 expected.nan
                 ));
          end
          if (cycle - sent != FixedLatency) begin
            fail($sformatf("fixed: latency %0d", cycle - sent));
          end
        end
      end
    end

    // zero inputs for the reset under traffic
    always @(negedge clk) begin
      if (burst) begin
        valid_in = 1'b1;
        value = '0;
        expected_queue.push_back('0);
        sent_queue.push_back(cycle);
      end else if (!rst_n) begin
        valid_in = 1'b0;
      end
    end

    initial begin
      valid_in = 1'b0;
      wait (rst_n);
      if (unit == "fixed") begin
        int fd;
        logic [31:0] in;
        logic [63:0] out;
        logic [3:0] range;
        logic [3:0] nan;
        int unsigned count;
        string file;
        file = $sformatf("fixed_%0d_%0d.hex", FixedInt[v], FixedFrac[v]);
        fd   = $fopen(file, "r");
        if (fd == 0) begin
          $fatal(1, "cannot open %s", file);
        end
        count = 0;
        while ($fscanf(
            fd, "%h %h %h %h\n", in, out, range, nan
        ) == 4) begin
          next_slot(valid_in);
          valid_in = 1'b1;
          value = in;
          expected_queue.push_back({out[Width-1:0], range[0], nan[0]});
          sent_queue.push_back(cycle);
          count++;
        end
        $fclose(fd);
        @(negedge clk);
        valid_in = 1'b0;
        if (count < MinVectors) begin
          fail($sformatf("%s: only %0d vectors", file, count));
        end
        wait (expected_queue.size() == 0);
        finished++;
      end
    end
  end

  // half precision
  logic widen_valid_in;
  logic [15:0] widen_value;
  logic widen_valid_out;
  logic [31:0] widen_result;
  logic [31:0] widen_expected[$];
  longint unsigned widen_sent[$];
  logic narrow_valid_in;
  logic [31:0] narrow_value;
  logic narrow_valid_out;
  logic [15:0] narrow_result;
  logic [15:0] narrow_expected[$];
  longint unsigned narrow_sent[$];

  fsn_f16_to_f32 u_widen (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(widen_valid_in),
      .value_i(widen_value),
      .valid_o(widen_valid_out),
      .result_o(widen_result)
  );

  fsn_f32_to_f16 u_narrow (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(narrow_valid_in),
      .value_i(narrow_value),
      .valid_o(narrow_valid_out),
      .result_o(narrow_result)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      widen_expected.delete();
      widen_sent.delete();
    end
    if (rst_n && widen_valid_out) begin
      checked++;
      if (widen_expected.size() == 0) begin
        fail("f16_to_f32: output without input");
      end else begin
        logic [31:0] expected;
        longint unsigned sent;
        expected = widen_expected.pop_front();
        sent = widen_sent.pop_front();
        if (widen_result !== expected) begin
          fail($sformatf("f16_to_f32: got %08h expected %08h", widen_result, expected));
        end
        if (cycle - sent != F16ToF32Latency) begin
          fail($sformatf("f16_to_f32: latency %0d", cycle - sent));
        end
      end
    end
    if (!rst_n) begin
      narrow_expected.delete();
      narrow_sent.delete();
    end
    if (rst_n && narrow_valid_out) begin
      checked++;
      if (narrow_expected.size() == 0) begin
        fail("f32_to_f16: output without input");
      end else begin
        logic [15:0] expected;
        longint unsigned sent;
        expected = narrow_expected.pop_front();
        sent = narrow_sent.pop_front();
        if (narrow_result !== expected) begin
          fail($sformatf("f32_to_f16: got %04h expected %04h", narrow_result, expected));
        end
        if (cycle - sent != F32ToF16Latency) begin
          fail($sformatf("f32_to_f16: latency %0d", cycle - sent));
        end
      end
    end
  end

  task automatic run_widen(string file);
    int fd;
    logic [15:0] in;
    logic [31:0] out;
    int unsigned count;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", file);
    end
    count = 0;
    while ($fscanf(
        fd, "%h %h\n", in, out
    ) == 2) begin
      next_slot(widen_valid_in);
      widen_valid_in = 1'b1;
      widen_value = in;
      widen_expected.push_back(out);
      widen_sent.push_back(cycle);
      count++;
    end
    $fclose(fd);
    @(negedge clk);
    widen_valid_in = 1'b0;
    if (count < MinVectors) begin
      fail($sformatf("%s: only %0d vectors", file, count));
    end
  endtask

  task automatic run_narrow(string file);
    int fd;
    logic [31:0] in;
    logic [15:0] out;
    int unsigned count;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", file);
    end
    count = 0;
    while ($fscanf(
        fd, "%h %h\n", in, out
    ) == 2) begin
      next_slot(narrow_valid_in);
      narrow_valid_in = 1'b1;
      narrow_value = in;
      narrow_expected.push_back(out);
      narrow_sent.push_back(cycle);
      count++;
    end
    $fclose(fd);
    @(negedge clk);
    narrow_valid_in = 1'b0;
    if (count < MinVectors) begin
      fail($sformatf("%s: only %0d vectors", file, count));
    end
  endtask

  // zero inputs for the reset under traffic, whose results are known
  always @(negedge clk) begin
    if (burst) begin
      recip_valid_in = 1'b1;
      recip_x = '0;
      recip_expected.push_back(32'h7f80_0000);
      recip_sent.push_back(cycle);
      add_valid_in = 1'b1;
      add_a = '0;
      add_b = '0;
      add_sub = 1'b0;
      add_expected.push_back('0);
      add_sent.push_back(cycle);
      mul_valid_in = 1'b1;
      mul_a = '0;
      mul_b = '0;
      mul_expected.push_back('0);
      mul_sent.push_back(cycle);
      widen_valid_in = 1'b1;
      widen_value = '0;
      widen_expected.push_back('0);
      widen_sent.push_back(cycle);
      narrow_valid_in = 1'b1;
      narrow_value = '0;
      narrow_expected.push_back('0);
      narrow_sent.push_back(cycle);
    end else if (!rst_n) begin
      recip_valid_in = 1'b0;
      add_valid_in = 1'b0;
      mul_valid_in = 1'b0;
      widen_valid_in = 1'b0;
      narrow_valid_in = 1'b0;
    end
  end

  // results still in flight at the reset must never appear
  task automatic reset_under_traffic();
    @(posedge clk);
    burst = 1'b1;
    repeat (6) @(posedge clk);
    burst = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (RecipLatency + 4) @(negedge clk);
  endtask

  // sequence
  initial begin
    if (!$value$plusargs("unit=%s", unit)) begin
      $fatal(1, "no +unit=");
    end
    if (!$value$plusargs("name=%s", name)) begin
      name = {"common_", unit};
    end
    errors = 0;
    checked = 0;
    finished = 0;
    rst_n = 1'b0;
    recip_valid_in = 1'b0;
    add_valid_in = 1'b0;
    mul_valid_in = 1'b0;
    widen_valid_in = 1'b0;
    narrow_valid_in = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (unit)
      "recip": run_recip("recip.hex");
      "recip_full": begin
        run_recip_full(8'd0);
        run_recip_full(8'd127);
        run_recip_full(8'd253);
        run_recip_full(8'd254);
      end
      "add":   run_binary("add.hex", 1'b1);
      "mul":   run_binary("mul.hex", 1'b0);
      "f16": begin
        fork
          run_widen("f16_to_f32.hex");
          run_narrow("f32_to_f16.hex");
        join
      end
      "i2f":   wait (finished == I2fCount);
      "fixed": wait (finished == FixedCount);
      default: $fatal(1, "unknown unit %s", unit);
    endcase

    repeat (RecipLatency + 4) @(negedge clk);
    reset_under_traffic();
    if (recip_expected.size() + add_expected.size() + mul_expected.size() + widen_expected.size()
        + narrow_expected.size() != 0) begin
      fail("results missing at the end");
    end
    if (checked < MinVectors) begin
      fail($sformatf("only %0d results checked", checked));
    end
    if (errors != 0) begin
      $fatal(1, "FAIL %s: %0d errors in %0d results", name, errors, checked);
    end
    $display("%0d results checked", checked);
    $display("PASS %s", name);
    $finish;
  end

endmodule
