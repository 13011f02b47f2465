module fsn_cbe_float
  import fsn_pkg::*;
#(
    localparam int unsigned Latency = 22
) (
    input logic clk_i,
    input logic rst_ni,

    input logic valid_i,
    input fsn_blend_target_t blend_i,
    input f32_t [3:0] constant_i,
    input f16_t [3:0] source_i,
    input logic [SAMPLES-1:0][63:0] dest_i,
    input logic [SAMPLES-1:0] mask_i,

    output logic valid_o,
    output logic [SAMPLES-1:0][63:0] sample_o
);

  localparam f32_t One = 32'h3f80_0000;
  localparam f16_t HalfNan = 16'h7e00;

  // stage numbers of the operations below
  localparam int unsigned SubtractIn = 1;
  localparam int unsigned SelectAt = 7;
  localparam int unsigned MultiplyIn = 8;
  localparam int unsigned AddIn = 13;
  localparam int unsigned ConvertIn = 19;
  localparam int unsigned MergeAt = 21;

  typedef struct packed {
    fsn_blend_target_t blend;
    f32_t [3:0] constant;
    f16_t [3:0] source;
    logic [SAMPLES-1:0][63:0] dest;
    logic [SAMPLES-1:0] mask;
  } side_t;

  logic  [Latency-1:0] valid_q;
  side_t [MergeAt-1:0] side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];

  // operands travel beside the arithmetic
  always_ff @(posedge clk_i) begin
    side_q[0] <= '{
        blend: blend_i,
        constant: constant_i,
        source: source_i,
        dest: dest_i,
        mask: mask_i
    };
    for (int k = 1; k < MergeAt; k++) side_q[k] <= side_q[k-1];
  end

  // widen to binary32
  f32_t [3:0] source_wide;
  f32_t [SAMPLES-1:0][3:0] dest_wide;
  f32_t [3:0] source_late;
  f32_t [SAMPLES-1:0][3:0] dest_late;

  for (genvar c = 0; c < 4; c++) begin : g_source
    fsn_f16_to_f32 u_source (
        .clk_i,
        .rst_ni,
        .valid_i (valid_i),
        .value_i (source_i[c]),
        .valid_o (),
        .result_o(source_wide[c])
    );

    // the delayed copy is widened again rather than carried at 32 bits
    fsn_f16_to_f32 u_source_late (
        .clk_i,
        .rst_ni,
        .valid_i (valid_q[SelectAt-2]),
        .value_i (side_q[SelectAt-2].source[c]),
        .valid_o (),
        .result_o(source_late[c])
    );

    for (genvar s = 0; s < SAMPLES; s++) begin : g_dest
      fsn_f16_to_f32 u_dest (
          .clk_i,
          .rst_ni,
          .valid_i (valid_i),
          .value_i (dest_i[s][16*c+:16]),
          .valid_o (),
          .result_o(dest_wide[s][c])
      );

      fsn_f16_to_f32 u_dest_late (
          .clk_i,
          .rst_ni,
          .valid_i (valid_q[SelectAt-2]),
          .value_i (side_q[SelectAt-2].dest[s][16*c+:16]),
          .valid_o (),
          .result_o(dest_late[s][c])
      );
    end
  end

  // one minus each operand
  f32_t [3:0] source_inverse;
  f32_t [SAMPLES-1:0][3:0] dest_inverse;
  f32_t [3:0] constant_inverse;

  for (genvar c = 0; c < 4; c++) begin : g_inverse
    fsn_f32_add u_source (
        .clk_i,
        .rst_ni,
        .valid_i (valid_q[SubtractIn-1]),
        .a_i     (One),
        .b_i     (source_wide[c]),
        .sub_i   (1'b1),
        .valid_o (),
        .result_o(source_inverse[c])
    );

    fsn_f32_add u_constant (
        .clk_i,
        .rst_ni,
        .valid_i (valid_q[SubtractIn-1]),
        .a_i     (One),
        .b_i     (side_q[SubtractIn-1].constant[c]),
        .sub_i   (1'b1),
        .valid_o (),
        .result_o(constant_inverse[c])
    );

    for (genvar s = 0; s < SAMPLES; s++) begin : g_dest
      fsn_f32_add u_dest (
          .clk_i,
          .rst_ni,
          .valid_i (valid_q[SubtractIn-1]),
          .a_i     (One),
          .b_i     (dest_wide[s][c]),
          .sub_i   (1'b1),
          .valid_o (),
          .result_o(dest_inverse[s][c])
      );
    end
  end

  // factor choice
  f32_t [SAMPLES-1:0][3:0] source_operand_q;
  f32_t [SAMPLES-1:0][3:0] source_factor_q;
  f32_t [SAMPLES-1:0][3:0] dest_operand_q;
  f32_t [SAMPLES-1:0][3:0] dest_factor_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SAMPLES; s++) begin
      for (int c = 0; c < 4; c++) begin
        automatic logic alpha = (c == 3);
        automatic f32_t [1:0] pick;
        for (int side = 0; side < 2; side++) begin
          automatic fsn_blend_factor_e kind;
          if (side == 0) begin
            kind = alpha ? side_q[SelectAt-1].blend.src_alpha : side_q[SelectAt-1].blend.src_rgb;
          end else begin
            kind = alpha ? side_q[SelectAt-1].blend.dst_alpha : side_q[SelectAt-1].blend.dst_rgb;
          end
          unique case (kind)
            FACTOR_ZERO: pick[side] = '0;
            FACTOR_ONE: pick[side] = One;
            FACTOR_SRC_COLOR: pick[side] = source_late[c];
            FACTOR_ONE_MINUS_SRC_COLOR: pick[side] = source_inverse[c];
            FACTOR_DST_COLOR: pick[side] = dest_late[s][c];
            FACTOR_ONE_MINUS_DST_COLOR: pick[side] = dest_inverse[s][c];
            FACTOR_SRC_ALPHA: pick[side] = source_late[3];
            FACTOR_ONE_MINUS_SRC_ALPHA: pick[side] = source_inverse[3];
            FACTOR_DST_ALPHA: pick[side] = dest_late[s][3];
            FACTOR_ONE_MINUS_DST_ALPHA: pick[side] = dest_inverse[s][3];
            FACTOR_CONSTANT_COLOR: pick[side] = side_q[SelectAt-1].constant[c];
            FACTOR_ONE_MINUS_CONSTANT_COLOR: pick[side] = constant_inverse[c];
            FACTOR_CONSTANT_ALPHA: pick[side] = side_q[SelectAt-1].constant[3];
            FACTOR_ONE_MINUS_CONSTANT_ALPHA: pick[side] = constant_inverse[3];
            FACTOR_SRC_ALPHA_SATURATE: begin
              pick[side] = alpha ? One : lesser32(source_late[3], dest_inverse[s][3]);
            end
            default: pick[side] = '0;
          endcase
        end
        source_operand_q[s][c] <= source_late[c];
        source_factor_q[s][c] <= pick[0];
        dest_operand_q[s][c] <= dest_late[s][c];
        dest_factor_q[s][c] <= pick[1];
      end
    end
  end

  // products, then their sum or difference
  f32_t [SAMPLES-1:0][3:0] source_product;
  f32_t [SAMPLES-1:0][3:0] dest_product;
  f32_t [SAMPLES-1:0][3:0] total;
  f16_t [SAMPLES-1:0][3:0] rounded;

  for (genvar s = 0; s < SAMPLES; s++) begin : g_sample
    for (genvar c = 0; c < 4; c++) begin : g_channel
      fsn_blend_eq_e equation;
      logic reverse;

      assign equation = (c == 3) ? side_q[AddIn-1].blend.eq_alpha : side_q[AddIn-1].blend.eq_rgb;
      assign reverse  = (equation == BLEND_REVERSE_SUBTRACT);

      fsn_f32_mul u_source (
          .clk_i,
          .rst_ni,
          .valid_i (valid_q[MultiplyIn-1]),
          .a_i     (source_operand_q[s][c]),
          .b_i     (source_factor_q[s][c]),
          .valid_o (),
          .result_o(source_product[s][c])
      );

      fsn_f32_mul u_dest (
          .clk_i,
          .rst_ni,
          .valid_i (valid_q[MultiplyIn-1]),
          .a_i     (dest_operand_q[s][c]),
          .b_i     (dest_factor_q[s][c]),
          .valid_o (),
          .result_o(dest_product[s][c])
      );

      fsn_f32_add u_total (
          .clk_i,
          .rst_ni,
          .valid_i (valid_q[AddIn-1]),
          .a_i     (reverse ? dest_product[s][c] : source_product[s][c]),
          .b_i     (reverse ? source_product[s][c] : dest_product[s][c]),
          .sub_i   (equation != BLEND_ADD),
          .valid_o (),
          .result_o(total[s][c])
      );

      fsn_f32_to_f16 u_round (
          .clk_i,
          .rst_ni,
          .valid_i (valid_q[ConvertIn-1]),
          .value_i (total[s][c]),
          .valid_o (),
          .result_o(rounded[s][c])
      );
    end
  end

  // minimum, maximum or the source itself, then the write mask
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SAMPLES; s++) begin
      for (int c = 0; c < 4; c++) begin
        automatic logic enable = side_q[MergeAt-1].blend.enable;
        automatic logic [3:0] write_mask = side_q[MergeAt-1].blend.write_mask;
        automatic fsn_blend_eq_e equation;
        automatic f16_t source = side_q[MergeAt-1].source[c];
        automatic f16_t stored = side_q[MergeAt-1].dest[s][16*c+:16];
        automatic f16_t result;
        equation = (c == 3) ? side_q[MergeAt-1].blend.eq_alpha : side_q[MergeAt-1].blend.eq_rgb;
        if (!enable) result = source;
        else if (equation == BLEND_MIN) result = pick16(source, stored, 1'b0);
        else if (equation == BLEND_MAX) result = pick16(source, stored, 1'b1);
        else result = rounded[s][c];
        sample_o[s][16*c+:16] <= (side_q[MergeAt-1].mask[s] && write_mask[c]) ? result : stored;
      end
    end
  end

  // sign and magnitude compare of two non-NaN values, -0.0 below +0.0
  function automatic logic below32(f32_t a, f32_t b);
    if (a[31] != b[31]) return a[31];
    if (a[31]) return a[30:0] > b[30:0];
    return a[30:0] < b[30:0];
  endfunction

  function automatic logic nan32(logic [30:0] magnitude);
    return (magnitude[30:23] == 8'hff) && (magnitude[22:0] != '0);
  endfunction

  function automatic f32_t lesser32(f32_t a, f32_t b);
    if (nan32(a[30:0]) || nan32(b[30:0])) return 32'h7fc0_0000;
    return below32(b, a) ? b : a;
  endfunction

  // binary16 minimum or maximum, exact since widening keeps the order
  function automatic f16_t pick16(f16_t a, f16_t b, logic maximum);
    logic a_nan;
    logic b_nan;
    logic a_below;
    a_nan = (a[14:10] == 5'h1f) && (a[9:0] != '0);
    b_nan = (b[14:10] == 5'h1f) && (b[9:0] != '0);
    if (a_nan || b_nan) return HalfNan;
    if (a[15] != b[15]) a_below = a[15];
    else if (a[15]) a_below = a[14:0] > b[14:0];
    else a_below = a[14:0] < b[14:0];
    if (a == b) return a;
    return (a_below != maximum) ? a : b;
  endfunction

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(blend_i));

endmodule
