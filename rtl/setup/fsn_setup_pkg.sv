package fsn_setup_pkg;
  import fsn_pkg::*;

  localparam int unsigned CoordW = FIX_W + 1;
  localparam int unsigned OffsetW = FIX_W + 2;
  localparam int unsigned ProductW = CoordW + OffsetW;
  localparam int unsigned CenterW = EDGE_W + 1;
  localparam int unsigned ValueW = Z_W + 1;
  localparam int unsigned GradW = 75;
  localparam int unsigned AreaW = 48;
  localparam int unsigned NormW = 47;
  localparam int unsigned Digits = 21;
  localparam int unsigned RecipW = 2 * Digits;

  typedef logic signed [CoordW-1:0] coord_t;
  typedef logic signed [OffsetW-1:0] offset_t;
  typedef logic [Z_W-1:0] value_t;

  // rows of a carry-save sum, wide enough for every product of setup
  localparam int unsigned RowW = 128;

  typedef logic [RowW-1:0] row_t;
  typedef struct packed {
    row_t sum;
    row_t carry;
  } rows_t;

  function automatic rows_t add3(input row_t x, input row_t y, input row_t z);
    return '{sum: x ^ y ^ z, carry: ((x & y) | (x & z) | (y & z)) << 1};
  endfunction

  function automatic rows_t add4(input row_t w, input row_t x, input row_t y, input row_t z);
    rows_t first;
    first = add3(w, x, y);
    return add3(first.sum, first.carry, z);
  endfunction

  // float inputs to 1.48 fixed point
  function automatic value_t round_shift(input logic [Z_W-1:0] value, input logic [8:0] shift);
    logic [Z_W:0] sum;
    if (shift == 0) return value;
    if (shift > 9'(Z_W)) return '0;
    sum = {1'b0, value} + ((Z_W + 1)'(1) << (shift - 1));
    return value_t'(sum >> shift);
  endfunction

  function automatic value_t depth_fix(input f32_t z);
    logic [ 7:0] exponent;
    logic [ 7:0] scale;
    logic [23:0] mantissa;
    exponent = z[30:23];
    if (z[31] || (exponent == 8'hff && z[22:0] != '0)) return '0;
    if (exponent >= 8'd127) return value_t'(1) << 48;
    mantissa = {exponent != 0, z[22:0]};
    scale = (exponent == 0) ? 8'd1 : exponent;
    return round_shift({mantissa, 25'd0}, {1'b0, 8'd127 - scale});
  endfunction

  function automatic f32_t limit_inv_w(input f32_t q);
    if (q[31] || q[30:23] == 8'h00 || (q[30:23] == 8'hff && q[22:0] != '0)) return 32'h0080_0000;
    if (q[30:23] == 8'hff) return 32'h7f7f_ffff;
    return q;
  endfunction

endpackage
