module fsn_setup_div #(
    parameter int unsigned DW = 47,
    parameter int unsigned DIGITS = 21
) (
    input  logic                clk_i,
    input  logic                en_i,
    input  logic [      DW-1:0] divisor_i,
    output logic [2*DIGITS-1:0] quotient_o
);

  // floor(2^(DW-1+2*(DIGITS-1)) / divisor) for a divisor with its top bit set,
  // radix 4, one digit per stage against one, two and three times the divisor
  localparam int unsigned RemW = DW + 2;
  localparam int unsigned QuotW = 2 * DIGITS;

  logic [DIGITS-1:0][DW-1:0] divisor_q;
  logic [DIGITS-1:0][RemW-1:0] triple_q;
  logic [DIGITS-1:0][DW-1:0] rem_q;
  logic [DIGITS-1:0][QuotW-1:0] quot_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int k = 0; k < DIGITS; k++) begin
        logic [   DW-1:0] divisor;
        logic [ RemW-1:0] triple;
        logic [ RemW-1:0] partial;
        logic [ RemW-1:0] twice;
        logic [      1:0] digit;
        logic [QuotW-1:0] quot;

        if (k == 0) begin
          divisor = divisor_i;
          triple = RemW'(divisor_i) + (RemW'(divisor_i) << 1);
          partial = RemW'(1) << (DW - 1);
          quot = '0;
        end else begin
          divisor = divisor_q[k-1];
          triple = triple_q[k-1];
          partial = RemW'(rem_q[k-1]) << 2;
          quot = quot_q[k-1];
        end
        twice = RemW'(divisor) << 1;

        if (partial >= triple) begin
          digit = 2'd3;
        end else if (partial >= twice) begin
          digit = 2'd2;
        end else if (partial >= RemW'(divisor)) begin
          digit = 2'd1;
        end else begin
          digit = 2'd0;
        end

        case (digit)
          2'd3: rem_q[k] <= DW'(partial - triple);
          2'd2: rem_q[k] <= DW'(partial - twice);
          2'd1: rem_q[k] <= DW'(partial - RemW'(divisor));
          default: rem_q[k] <= DW'(partial);
        endcase
        divisor_q[k] <= divisor;
        triple_q[k]  <= triple;
        quot[2*(DIGITS-1-k)+:2] = digit;
        quot_q[k] <= quot;
      end
    end
  end

  assign quotient_o = quot_q[DIGITS-1];

endmodule
