module fsn_setup_mul #(
    parameter int unsigned AW = 25,
    parameter int unsigned BW = 25,
    parameter int unsigned PW = 50
) (
    input  logic          clk_i,
    input  logic          en_i,
    input  logic [AW-1:0] a_i,
    input  logic [BW-1:0] b_i,
    output logic [PW-1:0] sum_o,
    output logic [PW-1:0] carry_o
);

  // Signed a times signed b, left in carry-save form. The user adds the two rows,
  // together with any other rows of the same sum, a stage later.
  logic [PW-1:0] sum;
  logic [PW-1:0] carry;
  logic [PW-1:0] sum_q;
  logic [PW-1:0] carry_q;

  fsn_mul_tree #(
      .AW(AW),
      .BW(BW),
      .PW(PW),
      .Signed(1'b1)
  ) u_tree (
      .a_i(a_i),
      .b_i(b_i),
      .sum_o(sum),
      .carry_o(carry)
  );

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      sum_q   <= sum;
      carry_q <= carry;
    end
  end

  assign sum_o   = sum_q;
  assign carry_o = carry_q;

endmodule
