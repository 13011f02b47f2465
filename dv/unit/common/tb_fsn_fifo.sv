module tb_fsn_fifo;

  localparam int unsigned Items = 6000;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned Instances = 11;
  // depth 0 stands for the skid buffer, and the last four sit at and above the flop limit
  localparam int Depths[Instances] = '{1, 2, 3, 4, 5, 8, 0, 33, 34, 100, 2};
  localparam int Widths[Instances] = '{16, 16, 16, 16, 16, 16, 16, 128, 128, 64, 4104};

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
    localparam int unsigned Width = Widths[v];
    localparam bit RamRing = Width * (Depth - 1) > fsn_ram_pkg::FLOP_LIMIT;

    typedef logic [Width-1:0] item_t;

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
    int unsigned empty_pushes;
    int unsigned single_pairs;
    int unsigned double_pairs;
    int unsigned full_pops;
    int unsigned bypass_cycles;

    function automatic item_t random_item();
      item_t item;
      item = '0;
      for (int unsigned i = 0; i < Width; i += 32) begin
        item = (item << 32) | item_t'($urandom);
      end
      return item;
    endfunction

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

      // the RAM ring is taken exactly above the flop limit
      if (RamRing) begin : g_ram_probe
        always @(posedge clk) begin
          if (rst_n && u_dut.g_ram_ring.bypass_valid_q) begin
            bypass_cycles++;
          end
        end
      end else if (Depth > 1) begin : g_flop_probe
        initial begin
          if ($bits(u_dut.g_ring.ring_q) != Width * (Depth - 1)) begin
            fail($sformatf(
                 "fifo %0d x %0d: flop ring of %0d bits", Depth, Width, $bits(u_dut.g_ring.ring_q)
                 ));
          end
        end
      end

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
        if (model_count == 0 && in_valid && out_ready) begin
          empty_pushes++;
        end
        if (model_count == 1 && in_valid && in_ready && out_valid && out_ready) begin
          single_pairs++;
        end
        if (model_count == 2 && in_valid && in_ready && out_valid && out_ready) begin
          double_pairs++;
        end
        if (model_count == Depth && in_valid && out_valid && out_ready) begin
          full_pops++;
        end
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
            in_data  <= random_item();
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
      if (Depths[v] != 0) begin
        if (empty_pushes == 0 || full_pops == 0) begin
          fail($sformatf(
               "fifo %0d x %0d: %0d pushes when empty, %0d pops when full",
               Depth,
               Width,
               empty_pushes,
               full_pops
               ));
        end
        if (Depth > 1 && single_pairs == 0) begin
          fail($sformatf("fifo %0d x %0d: no push and pop at one entry", Depth, Width));
        end
        if (Depth > 2 && double_pairs == 0) begin
          fail($sformatf("fifo %0d x %0d: no push and pop at two entries", Depth, Width));
        end
        if (RamRing && bypass_cycles == 0) begin
          fail($sformatf("fifo %0d x %0d: bypass never used", Depth, Width));
        end
        $display(
            "fifo %0d x %0d%s: %0d pushes when empty, %0d and %0d push-pop pairs at one and two entries, %0d pops when full",
            Depth, Width, RamRing ? " on RAM" : "", empty_pushes, single_pairs, double_pairs,
            full_pops);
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
    repeat (150) @(negedge clk);
    ready_percent = 100;
    valid_percent = 0;
    repeat (150) @(negedge clk);

    // full under backpressure
    valid_percent = 100;
    ready_percent = 50;
    repeat (400) @(negedge clk);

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
    repeat (150) @(negedge clk);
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
