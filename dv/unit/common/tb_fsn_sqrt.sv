module tb_fsn_sqrt;

  localparam int unsigned Latency = 27;
  localparam int unsigned MinVectors = 1000;
  localparam int unsigned WatchdogCycles = 1_000_000;

  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;
  int unsigned errors;
  int unsigned checked;

  logic valid_in;
  logic [31:0] x;
  logic valid_out;
  logic [31:0] result;
  logic [31:0] expected_queue[$];
  longint unsigned sent_queue[$];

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

  fsn_f32_sqrt u_sqrt (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(valid_in),
      .x_i(x),
      .valid_o(valid_out),
      .result_o(result)
  );

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("%s", what);
    end
  endfunction

  // scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      expected_queue.delete();
      sent_queue.delete();
    end
    if (rst_n && valid_out) begin
      checked++;
      if (expected_queue.size() == 0) begin
        fail("output without input");
      end else begin
        logic [31:0] expected;
        longint unsigned sent;
        expected = expected_queue.pop_front();
        sent = sent_queue.pop_front();
        if (result !== expected) begin
          fail($sformatf("got %08h expected %08h", result, expected));
        end
        if (cycle - sent != Latency) begin
          fail($sformatf("latency %0d", cycle - sent));
        end
      end
    end
  end

  task automatic run_file(string file);
    int fd;
    logic [31:0] operand;
    logic [31:0] expected;
    int unsigned count;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", file);
    end
    count = 0;
    while ($fscanf(
        fd, "%h %h\n", operand, expected
    ) == 2) begin
      @(negedge clk);
      while ($urandom_range(
          3
      ) == 0) begin
        valid_in = 1'b0;
        x = $urandom();
        @(negedge clk);
      end
      valid_in = 1'b1;
      x = operand;
      expected_queue.push_back(expected);
      sent_queue.push_back(cycle);
      count++;
    end
    $fclose(fd);
    @(negedge clk);
    valid_in = 1'b0;
    if (count < MinVectors) begin
      fail($sformatf("%s: only %0d vectors", file, count));
    end
  endtask

  // results in flight at a reset must never appear
  task automatic reset_under_traffic();
    @(negedge clk);
    valid_in = 1'b1;
    repeat (6) begin
      x = $urandom();
      @(negedge clk);
    end
    valid_in = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (Latency + 4) @(negedge clk);
  endtask

  initial begin
    errors = 0;
    checked = 0;
    rst_n = 1'b0;
    valid_in = 1'b0;
    x = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    run_file("sqrt.hex");
    repeat (Latency + 4) @(negedge clk);
    reset_under_traffic();

    if (expected_queue.size() != 0) begin
      fail("results missing at the end");
    end
    if (checked < MinVectors) begin
      fail($sformatf("only %0d results checked", checked));
    end
    if (errors != 0) begin
      $fatal(1, "FAIL common_f32_sqrt: %0d errors in %0d results", errors, checked);
    end
    $display("%0d results checked", checked);
    $display("PASS common_f32_sqrt");
    $finish;
  end

endmodule
