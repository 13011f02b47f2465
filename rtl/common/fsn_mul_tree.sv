module fsn_mul_tree #(
    parameter int unsigned AW = 24,
    parameter int unsigned BW = 24,
    parameter int unsigned PW = 48,
    parameter bit Signed = 1'b1,
    localparam int unsigned MW = AW + 1,
    localparam int unsigned Digits = BW / 2 + 1,
    localparam int unsigned Rows = Digits + 2
) (
    input  logic [AW-1:0] a_i,
    input  logic [BW-1:0] b_i,
    output logic [PW-1:0] sum_o,
    output logic [PW-1:0] carry_o
);

  // rows left after a number of 3:2 levels
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned count;
    count = Rows;
    for (int unsigned level = 0; level < levels; level++) begin
      count = count / 3 * 2 + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels;
    levels = 0;
    while (rows_after(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  // The top bit of every digit row has negative weight. It is kept inverted, and
  // -2^p for each such bit is summed here into one constant row.
  function automatic logic [PW-1:0] sign_offset();
    logic [PW-1:0] total;
    total = '0;
    for (int unsigned digit = 0; digit < Digits; digit++) begin
      if (2 * digit + MW < PW) begin
        total = total - (PW'(1) << (2 * digit + MW));
      end
    end
    return total;
  endfunction

  localparam int unsigned Levels = level_count();

  // radix-4 digit rows
  logic [MW-1:0] multiplicand;
  logic [MW:0] single;
  logic [MW:0] double;
  logic [2*Digits:0] multiplier;
  logic [Rows-1:0][PW-1:0] product_rows;

  assign multiplicand = Signed ? MW'($signed(a_i)) : MW'(a_i);
  assign single = {multiplicand[MW-1], multiplicand};
  assign double = {multiplicand, 1'b0};
  assign multiplier = Signed ? {(2 * Digits)'($signed(b_i)), 1'b0} : {(2 * Digits)'(b_i), 1'b0};

  always_comb begin
    product_rows = '0;
    for (int unsigned k = 0; k < Digits; k++) begin
      logic [2:0] window;
      logic one;
      logic two;
      logic negate;
      logic [MW:0] digit_row;
      window = multiplier[2*k+:3];
      one = window[1] ^ window[0];
      two = (window == 3'b100) || (window == 3'b011);
      negate = window[2];
      digit_row = ((one ? single : '0) | (two ? double : '0)) ^ {(MW + 1) {negate}};
      digit_row[MW] = !digit_row[MW];
      for (int unsigned i = 0; i <= MW; i++) begin
        if (2 * k + i < PW) begin
          product_rows[k][2*k+i] = digit_row[i];
        end
      end
      if (2 * k < PW) begin
        product_rows[Digits][2*k] = negate;
      end
    end
    product_rows[Digits+1] = sign_offset();
  end

  // carry-save reduction
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = rows_after(level);

    logic [Count-1:0][PW-1:0] rows;

    if (level == 0) begin : g_first
      assign rows = product_rows;
    end else begin : g_next
      localparam int unsigned Before = rows_after(level - 1);
      localparam int unsigned BeforeGroups = Before / 3;

      for (genvar g = 0; g < BeforeGroups; g++) begin : g_group
        logic [PW-1:0] x;
        logic [PW-1:0] y;
        logic [PW-1:0] z;

        assign x = g_level[level-1].rows[3*g];
        assign y = g_level[level-1].rows[3*g+1];
        assign z = g_level[level-1].rows[3*g+2];
        assign rows[2*g] = x ^ y ^ z;
        assign rows[2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end

      for (genvar r = 0; r < Before % 3; r++) begin : g_pass
        assign rows[2*BeforeGroups+r] = g_level[level-1].rows[3*BeforeGroups+r];
      end
    end
  end

  if (rows_after(Levels) == 2) begin : g_two
    assign sum_o   = g_level[Levels].rows[0];
    assign carry_o = g_level[Levels].rows[1];
  end else begin : g_one
    assign sum_o   = g_level[Levels].rows[0];
    assign carry_o = '0;
  end

endmodule
