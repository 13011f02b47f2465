module tb_fsn_ram;

  localparam int unsigned Instances = 13;
  // one-port when OnePort is set, else one read and one write port
  // the last instance is one word deeper than a 64x256 macro, so it must not fit in one
  localparam bit OnePort[Instances] = '{1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0, 1, 1};
  localparam int Width[Instances] = '{32, 8, 64, 100, 512, 39, 16, 640, 50, 64, 64, 256, 256};
  localparam int Depth[Instances] = '{64, 100, 640, 300, 64, 3000, 32, 64, 200, 300, 128, 512, 65};
  localparam int Lanes[Instances] = '{4, 1, 8, 1, 1, 1, 2, 4, 5, 64, 2, 1, 1};
  localparam int unsigned Operations = 4000;
  localparam int unsigned WatchdogCycles = 100_000;

  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks_done = 0;
  int unsigned reads_checked = 0;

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
    localparam int unsigned W = Width[v];
    localparam int unsigned D = Depth[v];
    localparam int unsigned L = Lanes[v];
    localparam int unsigned LaneWidth = W / L;
    localparam int unsigned A = (D > 1) ? $clog2(D) : 1;

    logic [W-1:0] model[D];
    logic write;
    logic read;
    logic [A-1:0] write_addr;
    logic [A-1:0] read_addr;
    logic [W-1:0] write_data;
    logic [L-1:0] mask;
    logic [W-1:0] read_data;
    logic [W-1:0] bit_mask;
    logic [W-1:0] expected;
    bit pending;
    bit filling;
    int unsigned fill_addr;
    int unsigned operations;

    for (genvar lane = 0; lane < L; lane++) begin : g_mask
      assign bit_mask[lane*LaneWidth+:LaneWidth] = {LaneWidth{mask[lane]}};
    end

    if (OnePort[v]) begin : g_1rw
      logic [A-1:0] addr;
      assign addr = write ? write_addr : read_addr;

      fsn_ram_1rw #(
          .WIDTH(W),
          .DEPTH(D),
          .LANES(L)
      ) u_dut (
          .clk_i(clk),
          .rst_ni(rst_n),
          .req_i(write || read),
          .we_i(write),
          .addr_i(addr),
          .wdata_i(write_data),
          .wmask_i(mask),
          .rdata_o(read_data)
      );
    end else begin : g_1r1w
      fsn_ram_1r1w #(
          .WIDTH(W),
          .DEPTH(D),
          .LANES(L)
      ) u_dut (
          .clk_i(clk),
          .rst_ni(rst_n),
          .we_i(write),
          .waddr_i(write_addr),
          .wdata_i(write_data),
          .wmask_i(mask),
          .re_i(read),
          .raddr_i(read_addr),
          .rdata_o(read_data)
      );
    end

    function automatic logic [W-1:0] random_word();
      logic [W-1:0] word;
      for (int i = 0; i < W; i += 32) begin
        word = (word << 32) | W'($urandom);
      end
      return word;
    endfunction

    // model, checker and stimulus
    always @(posedge clk) begin
      if (!rst_n) begin
        write <= 1'b0;
        read  <= 1'b0;
        pending = 1'b0;
        filling = 1'b1;
        fill_addr = 0;
        operations = 0;
      end else begin
        if (pending) begin
          reads_checked++;
          if (read_data !== expected) begin
            fail($sformatf("ram %0d (%0dx%0d): read %h expected %h", v, D, W, read_data, expected));
          end
        end
        pending = read;
        if (read) begin
          expected = model[read_addr];
        end
        if (write) begin
          model[write_addr] = (model[write_addr] & ~bit_mask) | (write_data & bit_mask);
        end

        if (filling) begin
          write <= 1'b1;
          read <= 1'b0;
          write_addr <= A'(fill_addr);
          write_data <= random_word();
          mask <= '1;
          fill_addr++;
          filling = (fill_addr < D);
        end else if (operations < Operations) begin
          logic do_write;
          logic do_read;
          logic [A-1:0] next_write_addr;
          do_write = $urandom_range(99) < 50;
          do_read  = $urandom_range(99) < 60;
          if (OnePort[v] && do_write) begin
            do_read = 1'b0;
          end
          next_write_addr = A'($urandom_range(D - 1));
          write <= do_write;
          read <= do_read;
          write_addr <= next_write_addr;
          // a read of the word being written is expected to return the old word
          read_addr <= ($urandom_range(4) == 0) ? next_write_addr : A'($urandom_range(D - 1));
          write_data <= random_word();
          mask <= L'(random_word());
          operations++;
        end else begin
          write <= 1'b0;
          read  <= 1'b0;
        end
      end
    end

    initial begin
      wait (rst_n && !filling && operations == Operations);
      repeat (3) @(posedge clk);
      checks_done++;
    end
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (checks_done == Instances);
    // these names exist only where an instance is tiled onto macros
    $display("macro index %0d, %0d, %0d, %0d, %0d, %0d, %0d", g_dut[2].g_1rw.u_dut.g_macros.Macro,
             g_dut[3].g_1rw.u_dut.g_macros.Macro, g_dut[4].g_1rw.u_dut.g_macros.Macro,
             g_dut[5].g_1rw.u_dut.g_macros.Macro, g_dut[7].g_1r1w.u_dut.g_macros.Macro,
             g_dut[8].g_1r1w.u_dut.g_macros.Macro, g_dut[9].g_1r1w.u_dut.g_macros.Macro);

    // a 1R1W memory of 128 words takes two banks of fakeregfile_64x64
    if (g_dut[10].g_1r1w.u_dut.g_macros.Macro != 1 || g_dut[10].g_1r1w.u_dut.g_macros.Banks != 2)
    begin
      fail($sformatf(
           "128x64 1R1W on macro %0d in %0d banks",
           g_dut[10].g_1r1w.u_dut.g_macros.Macro,
           g_dut[10].g_1r1w.u_dut.g_macros.Banks
           ));
    end

    if (reads_checked < Instances * Operations / 3) begin
      fail($sformatf("only %0d reads checked", reads_checked));
    end
    if (errors != 0) begin
      $fatal(1, "FAIL common_ram: %0d errors", errors);
    end
    $display("%0d reads checked", reads_checked);
    $display("PASS common_ram");
    $finish;
  end

endmodule
