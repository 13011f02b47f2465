module fsn_setup_mul #(
    parameter int unsigned AW = 25,
    parameter int unsigned BW = 25,
    parameter int unsigned PW = 50
) (
    input  logic          clk_i,
    input  logic          en_i,
    input  logic [AW-1:0] a_i,
    input  logic [BW-1:0] b_i,
    output logic [PW-1:0] p_o
);

  // Signed a times signed b. The partial products are reduced to carry-save form in the
  // first stage and added in the second, so that both stages hold about half the delay.
  logic [PW-1:0] sum;
  logic [PW-1:0] carry;
  logic [PW-1:0] sum_q;
  logic [PW-1:0] carry_q;
  logic [PW-1:0] p_q;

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
      sum_q <= sum;
      carry_q <= carry;
      p_q <= sum_q + carry_q;
    end
  end

  assign p_o = p_q;

endmodule
