module fsn_zs_bound
  import fsn_pkg::*;
(
    input logic [31:0] value_i,
    input logic d32f_i,
    output zfix_t low_o,
    output zfix_t high_o
);

  localparam zfix_t Top = zfix_t'(1) << 48;
  localparam zfix_t Margin = zfix_t'(1) << 25;

  logic above;
  logic [7:0] exponent;
  logic [4:0] shift;
  zfix_t center;

  // interpolated depth that converts to the value, as a fixed-point center
  assign exponent = value_i[30:23];
  assign shift = 5'(exponent - 8'd102);

  always_comb begin
    if (!d32f_i) begin
      above  = (value_i > 32'h00ff_ffff);
      center = zfix_t'({value_i[23:0], value_i[23:0]});
    end else begin
      above = (value_i > 32'h3f80_0000);
      if (exponent < 8'd102) begin
        center = '0;
      end else begin
        center = zfix_t'({1'b1, value_i[22:0]}) << shift;
      end
    end
  end

  // A stored value above the range of a converted depth compares greater than every
  // incoming one, so both ends move to the top.
  always_comb begin
    if (above) begin
      low_o  = Top;
      high_o = Top;
    end else begin
      low_o  = (center < Margin) ? '0 : center - Margin;
      high_o = (center > Top - Margin) ? Top : center + Margin;
    end
  end

endmodule
