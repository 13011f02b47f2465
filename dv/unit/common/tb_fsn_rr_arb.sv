module tb_fsn_rr_arb;

  localparam int unsigned Instances = 3;
  localparam int Requesters[Instances] = '{5, 4, 1};
  localparam int unsigned Cycles = 30_000;
  localparam int unsigned MaxBeats = 4;

  logic clk;
  logic rst_n;
  int unsigned request_percent;
  int unsigned ready_percent;
  int unsigned errors = 0;
  int unsigned checks_done = 0;
  bit finishing = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("%s", what);
    end
  endfunction

  for (genvar v = 0; v < Instances; v++) begin : g_dut
    localparam int unsigned N = Requesters[v];

    logic [N-1:0] req;
    logic [N-1:0] gnt;
    logic ready;
    logic hold;
    int unsigned beats[N];
    int unsigned length[N];
    int unsigned packets[N];
    int unsigned wait_cycles[N];
    int unsigned worst_wait;
    int unsigned pointer;
    bit locked;
    int unsigned owner;

    fsn_rr_arb #(
        .N(N)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .req_i  (req),
        .ready_i(ready),
        .hold_i (hold),
        .gnt_o  (gnt)
    );

    always_comb begin
      hold = 1'b0;
      for (int r = 0; r < N; r++) begin
        if (gnt[r] && beats[r] + 1 < length[r]) begin
          hold = 1'b1;
        end
      end
    end

    // reference order and requesters
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req   <= '0;
        ready <= 1'b0;
        pointer = 0;
        locked  = 1'b0;
        owner   = 0;
        for (int r = 0; r < N; r++) begin
          beats[r]  <= 0;
          length[r] <= 0;
          wait_cycles[r] = 0;
        end
      end else begin
        logic [N-1:0] expected;
        int winner;
        bit start;
        expected = '0;
        winner   = -1;
        if (locked) begin
          winner = owner;
        end else begin
          for (int step = 0; step < N; step++) begin
            if (winner < 0 && req[(pointer+step)%N]) begin
              winner = (pointer + step) % N;
            end
          end
        end
        if (winner >= 0) begin
          expected[winner] = 1'b1;
        end
        if (gnt !== expected) begin
          fail($sformatf("arb %0d: grant %b expected %b for requests %b", N, gnt, expected, req));
        end

        for (int r = 0; r < N; r++) begin
          if (req[r] && !gnt[r]) begin
            wait_cycles[r]++;
          end
        end

        // what the arbiter sees through req and hold changes only with the registers
        if (winner >= 0 && ready) begin
          wait_cycles[winner] = 0;
          if (beats[winner] + 1 == length[winner]) begin
            packets[winner]++;
            beats[winner] <= 0;
            locked  = 1'b0;
            pointer = (winner + 1) % N;
            req[winner] <= 1'b0;
          end else begin
            beats[winner] <= beats[winner] + 1;
            locked = 1'b1;
            owner  = winner;
          end
        end

        for (int r = 0; r < N; r++) begin
          if (wait_cycles[r] > worst_wait) begin
            worst_wait = wait_cycles[r];
          end
          start = !req[r] || (winner == r && ready && beats[r] + 1 == length[r]);
          if (start && $urandom_range(99) < request_percent) begin
            length[r] <= $urandom_range(MaxBeats, 1);
            req[r] <= 1'b1;
          end
        end
        ready <= $urandom_range(99) < ready_percent;
      end
    end

    initial begin
      worst_wait = 0;
      for (int r = 0; r < N; r++) begin
        packets[r] = 0;
      end
      wait (finishing);
      for (int r = 0; r < N; r++) begin
        if (packets[r] < 200) begin
          fail($sformatf("arb %0d: requester %0d finished only %0d packets", N, r, packets[r]));
        end
      end
      $display("arb %0d: longest wait %0d cycles", N, worst_wait);
      checks_done++;
    end
  end

  initial begin
    rst_n = 1'b0;
    request_percent = 0;
    ready_percent = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // heavy load with stalls
    request_percent = 80;
    ready_percent = 70;
    repeat (Cycles / 3) @(negedge clk);

    // reset under traffic
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;

    // light load, then full rate
    request_percent = 10;
    ready_percent = 90;
    repeat (Cycles / 3) @(negedge clk);
    request_percent = 100;
    ready_percent   = 100;
    repeat (Cycles / 3) @(negedge clk);

    finishing = 1'b1;
    wait (checks_done == Instances);
    if (errors != 0) begin
      $fatal(1, "FAIL common_arb: %0d errors", errors);
    end
    $display("PASS common_arb");
    $finish;
  end

endmodule
