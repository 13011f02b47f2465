module fsn_setup_sum #(
    parameter int unsigned W = 100,
    parameter int unsigned Parts = 4
) (
    input  logic         clk_i,
    input  logic         en_i,
    input  logic [W-1:0] sum_i,
    input  logic [W-1:0] carry_i,
    output logic [W-1:0] total_o
);

  // The two rows are added in parts, and the carries between the parts are resolved after the
  // register. No add on either side is wider than a part, so a slow carry network still fits
  // the clock beside the logic that follows.
  localparam int unsigned PartW = (W + Parts - 1) / Parts;

  logic [Parts*PartW-1:0] sum_wide;
  logic [Parts*PartW-1:0] carry_wide;
  logic [Parts-1:0][PartW-1:0] part_sum_q;
  logic [Parts-1:0] generate_q;
  logic [Parts-1:0] propagate_q;
  logic [Parts-1:0][PartW-1:0] total;

  assign sum_wide   = (Parts * PartW)'(sum_i);
  assign carry_wide = (Parts * PartW)'(carry_i);

  // part sums with their carries out
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int p = 0; p < Parts; p++) begin
        {generate_q[p], part_sum_q[p]} <= (PartW + 1)'(sum_wide[p*PartW+:PartW]) +
            (PartW + 1)'(carry_wide[p*PartW+:PartW]);
        propagate_q[p] <= &(sum_wide[p*PartW+:PartW] ^ carry_wide[p*PartW+:PartW]);
      end
    end
  end

  // carries between parts
  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int p = 0; p < Parts; p++) begin
      total[p] = part_sum_q[p] + PartW'(carry);
      carry = generate_q[p] | (propagate_q[p] & carry);
    end
  end

  assign total_o = W'(total);

  logic unused_total;
  assign unused_total = ^total;

endmodule
