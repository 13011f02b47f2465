module tb_fsn_setup_sum;

  localparam int unsigned Instances = 5;
  localparam int unsigned Widths[Instances] = '{100, 76, 118, 75, 20};
  localparam int unsigned PartCounts[Instances] = '{4, 4, 4, 4, 1};
  localparam longint unsigned HalfPeriod = 5;
  localparam int unsigned RandomWords = 3000;
  localparam int unsigned WatchdogCycles = 100_000;

  typedef enum int unsigned {
    KindRandom,
    KindRuns,
    KindChain,
    KindPartCarry,
    KindWholePart,
    KindWrap,
    KindNegative,
    KindZero,
    KindAlternating,
    Kinds
  } kind_e;

  logic clk;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned instances_done = 0;

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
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

  for (genvar v = 0; v < Instances; v++) begin : g_width
    localparam int unsigned W = Widths[v];
    localparam int unsigned Parts = PartCounts[v];

    typedef logic [W-1:0] word_t;

    logic en = 1'b0;
    word_t sum;
    word_t carry;
    word_t total;
    kind_e kind;

    word_t sums[$];
    word_t carries[$];
    kind_e kinds[$];

    word_t expected;
    kind_e expected_kind;
    bit expected_valid = 1'b0;
    int unsigned loads = 0;
    int unsigned loads_checked = 0;
    int unsigned checks = 0;
    int unsigned held = 0;
    int unsigned failures = 0;
    int unsigned hits[Kinds] = '{default: 0};

    fsn_setup_sum #(
        .W(W),
        .Parts(Parts)
    ) u_dut (
        .clk_i(clk),
        .en_i(en),
        .sum_i(sum),
        .carry_i(carry),
        .total_o(total)
    );

    function automatic word_t random_word();
      word_t word = '0;
      for (int unsigned i = 0; i < W; i += 32) begin
        word = (word << 32) | word_t'($urandom);
      end
      return word;
    endfunction

    // carry across a part edge, or through a whole part
    function automatic bit part_carry(int unsigned start, int unsigned high, bit whole);
      int unsigned size = (W + Parts - 1) / Parts;
      int unsigned stop = start + size < W ? start + size : W;
      return Parts > 1 && start % size == 0 && start != 0 && start < W && (!whole || high >= stop);
    endfunction

    function automatic void add_case(word_t sum_word, word_t carry_word, kind_e case_kind);
      sums.push_back(sum_word);
      carries.push_back(carry_word);
      kinds.push_back(case_kind);
    endfunction

    // directed cases
    function automatic void add_directed();
      word_t alternate = '0;
      for (int unsigned i = 0; i < W; i += 2) begin
        alternate[i] = 1'b1;
      end

      add_case('0, '0, KindZero);
      add_case('1, word_t'(1), KindWrap);
      add_case(word_t'(1), '1, KindWrap);
      add_case('1, '1, KindWrap);
      for (int unsigned n = 1; n <= 8; n++) begin
        for (int unsigned m = 0; m <= 8; m++) begin
          add_case(-word_t'(n), word_t'(m), KindNegative);
          add_case(word_t'(m), -word_t'(n), KindNegative);
        end
      end
      add_case(alternate, alternate, KindAlternating);
      add_case(~alternate, ~alternate, KindAlternating);
      add_case(alternate, ~alternate, KindAlternating);
      add_case(alternate, ~alternate + 1'b1, KindAlternating);

      // Every carry chain is run: made at bit low, carried through every bit below high and
      // stopped at high, or carried out of the word when high is W.
      for (int unsigned low = 0; low < W; low++) begin
        for (int unsigned high = low + 1; high <= W; high++) begin
          word_t sum_word = random_word();
          word_t carry_word = random_word();
          word_t pick = random_word();
          kind_e chain_kind = KindChain;
          for (int unsigned i = low; i <= high && i < W; i++) begin
            if (i == low) begin
              {sum_word[i], carry_word[i]} = 2'b11;
            end else if (i == high) begin
              {sum_word[i], carry_word[i]} = 2'b00;
            end else begin
              {sum_word[i], carry_word[i]} = {pick[i], ~pick[i]};
            end
          end
          if (part_carry(low + 1, high, 1'b1)) begin
            chain_kind = KindWholePart;
          end else if (part_carry(low + 1, high, 1'b0)) begin
            chain_kind = KindPartCarry;
          end
          add_case(sum_word, carry_word, chain_kind);
        end
      end
    endfunction

    // random words, and words with long runs of propagating bits
    function automatic void add_random();
      for (int unsigned n = 0; n < RandomWords; n++) begin
        word_t sum_word = random_word();
        if (n % 2 == 0) begin
          add_case(sum_word, random_word(), KindRandom);
        end else begin
          add_case(sum_word, ~sum_word ^ (random_word() & random_word() & random_word()), KindRuns);
        end
      end
    endfunction

    // reference register
    always @(posedge clk) begin
      if (en) begin
        loads <= loads + 1;
        expected <= sum + carry;
        expected_kind <= kind;
        expected_valid <= 1'b1;
      end
    end

    // The output may move only in the time step of an enabled rising edge. This is checked on
    // every change, because the sampled check below sees one point of each cycle.
    always @(total) begin
      if (expected_valid && !(en && $time % (2 * HalfPeriod) == HalfPeriod)) begin
        failures++;
        fail($sformatf(
             "W %0d Parts %0d: total changed to %h at %0t, away from an enabled edge",
             W,
             Parts,
             total,
             $time
             ));
      end
    end

    // sampled just after the falling edge, clear of the rising one
    task automatic check();
      #1;
      if (!expected_valid) begin
        return;
      end
      if (total !== expected) begin
        failures++;
        fail($sformatf(
             "W %0d Parts %0d: total %h, expected %h (%s, %s)",
             W,
             Parts,
             total,
             expected,
             expected_kind.name(),
             loads != loads_checked ? "new" : "held"
             ));
      end
      checks++;
      if (loads != loads_checked) begin
        hits[expected_kind]++;
        loads_checked = loads;
      end else begin
        held++;
      end
    endtask

    // Inputs change while en is low too, so that a register that loads without the enable is
    // seen.
    initial begin
      int unsigned idle;
      int unsigned roll;
      idle = 0;
      add_directed();
      add_random();

      while (sums.size() != 0) begin
        @(negedge clk);
        if (idle != 0) begin
          idle--;
          en = 1'b0;
          sum = random_word();
          carry = random_word();
          kind = KindRandom;
        end else begin
          en = 1'b1;
          sum = sums.pop_front();
          carry = carries.pop_front();
          kind = kinds.pop_front();
          roll = $urandom_range(99);
          case (roll) inside
            [0 : 54]:  idle = 0;
            [55 : 84]: idle = 1;
            [85 : 94]: idle = $urandom_range(4, 2);
            default:   idle = $urandom_range(24, 5);
          endcase
        end
        check();
      end
      for (int unsigned tail = 0; tail < 7; tail++) begin
        @(negedge clk);
        en = 1'b0;
        sum = random_word();
        carry = random_word();
        kind = KindRandom;
        check();
      end

      $display(
          "W %0d Parts %0d: %0d checks, %0d of them held; chains %0d, part carries %0d, whole parts %0d, wraps %0d, negatives %0d, zeros %0d, alternating %0d, random %0d, runs %0d; %0d failures",
          W, Parts, checks, held, hits[KindChain], hits[KindPartCarry], hits[KindWholePart],
          hits[KindWrap], hits[KindNegative], hits[KindZero], hits[KindAlternating],
          hits[KindRandom], hits[KindRuns], failures);
      if (checks == 0 || held == 0) begin
        fail($sformatf("W %0d Parts %0d: %0d checks, %0d held", W, Parts, checks, held));
      end
      for (kind_e k = KindRandom; k < Kinds; k = kind_e'(k + 1)) begin
        if (hits[k] == 0 && (Parts > 1 || !(k inside {KindPartCarry, KindWholePart}))) begin
          fail($sformatf("W %0d Parts %0d: no %s case checked", W, Parts, k.name()));
        end
      end
      instances_done++;
    end
  end

  initial begin
    wait (instances_done == Instances);
    if (errors != 0) begin
      $fatal(1, "FAIL setup_sum: %0d errors", errors);
    end
    $display("PASS setup_sum");
    $finish;
  end

endmodule
