module tb_fsn_fifo;

  localparam int unsigned Items = 4000;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned Instances = 7;
  // depth 0 stands for the skid buffer
  localparam int Depths[Instances] = '{1, 2, 3, 4, 5, 8, 0};

  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] payload;
  } item_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;
  int unsigned valid_percent;
  int unsigned ready_percent;
  int unsigned errors;
  int unsigned done;
  bit measure;
  bit finishing = 1'b0;
  int unsigned checks_done = 0;
  int unsigned total = 0;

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

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("%s", what);
    end
  endfunction

  for (genvar v = 0; v < Instances; v++) begin : g_dut
    localparam int unsigned Depth = (Depths[v] == 0) ? 2 : Depths[v];

    logic in_valid;
    logic in_ready;
    item_t in_data;
    logic out_valid;
    logic out_ready;
    item_t out_data;
    item_t sent[$];
    int unsigned received;
    int unsigned issued;
    int unsigned transfers;
    int unsigned model_count;

    if (Depths[v] == 0) begin : g_skid
      fsn_skid #(
          .data_t(item_t)
      ) u_dut (
          .clk_i(clk),
          .rst_ni(rst_n),
          .in_valid_i(in_valid),
          .in_ready_o(in_ready),
          .in_data_i(in_data),
          .out_valid_o(out_valid),
          .out_ready_i(out_ready),
          .out_data_o(out_data)
      );
    end else begin : g_fifo
      logic [$clog2(Depth+1)-1:0] count;
      logic full;
      logic empty;

      fsn_fifo #(
          .data_t(item_t),
          .DEPTH (Depth)
      ) u_dut (
          .clk_i(clk),
          .rst_ni(rst_n),
          .in_valid_i(in_valid),
          .in_ready_o(in_ready),
          .in_data_i(in_data),
          .out_valid_o(out_valid),
          .out_ready_i(out_ready),
          .out_data_o(out_data),
          .count_o(count),
          .full_o(full),
          .empty_o(empty)
      );

      always @(posedge clk) begin
        if (rst_n) begin
          if (count != model_count) begin
            fail($sformatf("fifo %0d: count %0d expected %0d", Depth, count, model_count));
          end
          if (full != (model_count == Depth) || empty != (model_count == 0)) begin
            fail($sformatf(
                 "fifo %0d: full %b empty %b at count %0d", Depth, full, empty, model_count));
          end
          if (in_ready != (model_count != Depth)) begin
            fail($sformatf("fifo %0d: ready %b at count %0d", Depth, in_ready, model_count));
          end
        end
      end
    end

    // scoreboard
    always @(posedge clk) begin
      if (!rst_n) begin
        sent.delete();
        model_count <= 0;
      end else begin
        // the count model changes with the registers so that every check sees the old value
        model_count <= model_count + int'(in_valid && in_ready) - int'(out_valid && out_ready);
        if (in_valid && in_ready) begin
          sent.push_back(in_data);
        end
        if (out_valid && out_ready) begin
          received++;
          if (measure) begin
            transfers++;
          end
          if (sent.size() == 0) begin
            fail($sformatf("dut %0d: output without input", v));
          end else begin
            item_t expected;
            expected = sent.pop_front();
            if (out_data !== expected) begin
              fail($sformatf("dut %0d: got %h expected %h", v, out_data, expected));
            end
          end
        end
      end
    end

    // source keeps valid and data until accepted
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_valid  <= 1'b0;
        out_ready <= 1'b0;
      end else begin
        if (!in_valid || in_ready) begin
          if (issued < Items && $urandom_range(99) < valid_percent) begin
            in_valid <= 1'b1;
            in_data  <= item_t'($urandom);
            issued++;
          end else begin
            in_valid <= 1'b0;
          end
        end
        out_ready <= $urandom_range(99) < ready_percent;
      end
    end

    // end of test
    initial begin
      wait (finishing);
      if (sent.size() != 0) begin
        fail($sformatf("dut %0d: %0d items left", v, sent.size()));
      end
      if (issued != Items) begin
        fail($sformatf("dut %0d: only %0d items issued", v, issued));
      end
      if (transfers != ((Depths[v] == 1) ? 100 : 200)) begin
        fail($sformatf("dut %0d: %0d transfers in 200 cycles at full rate", v, transfers));
      end
      total += received;
      checks_done++;
    end
  end

  initial begin
    errors = 0;
    measure = 1'b0;
    rst_n = 1'b0;
    valid_percent = 0;
    ready_percent = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // random traffic
    valid_percent = 60;
    ready_percent = 50;
    repeat (3000) @(negedge clk);

    // fill and drain
    valid_percent = 100;
    ready_percent = 0;
    repeat (50) @(negedge clk);
    ready_percent = 100;
    valid_percent = 0;
    repeat (50) @(negedge clk);

    // full rate
    valid_percent = 100;
    ready_percent = 100;
    repeat (20) @(negedge clk);
    measure = 1'b1;
    repeat (200) @(negedge clk);
    measure = 1'b0;

    // reset under traffic
    valid_percent = 70;
    ready_percent = 30;
    repeat (500) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // random to the end
    valid_percent = 50;
    ready_percent = 60;
    repeat (20000) @(negedge clk);
    valid_percent = 0;
    ready_percent = 100;
    repeat (50) @(negedge clk);
    finishing = 1'b1;
    wait (checks_done == Instances);
    if (total < Instances * Items * 9 / 10) begin
      fail($sformatf("only %0d items received", total));
    end
    if (errors != 0) begin
      $fatal(1, "FAIL common_fifo: %0d errors", errors);
    end
    $display("%0d items checked", total);
    $display("PASS common_fifo");
    $finish;
  end

endmodule
