module fsn_wout_resolve
  import fsn_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  logic [3:0][SAMPLES-1:0][31:0] word_i,
    output logic                          valid_o,
    output logic [3:0][       31:0]       pixels_o
);

  localparam int unsigned Channels = 8;

  logic [Channels-1:0] sum_valid;
  logic [Channels-1:0] mean_valid;
  logic [Channels-1:0] half_valid;

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    localparam int unsigned Pixel = c / 2;
    localparam int unsigned Half = c % 2;

    logic [SAMPLES-1:0] wide_valid;
    logic [SAMPLES-1:0][31:0] wide;
    logic [1:0] pair_valid;
    logic [1:0][31:0] pair;
    logic [31:0] sum;
    logic [31:0] quarter;

    // samples to binary32, exact
    for (genvar s = 0; s < SAMPLES; s++) begin : g_sample
      fsn_f16_to_f32 u_widen (
          .clk_i,
          .rst_ni,
          .valid_i (valid_i),
          .value_i (word_i[Pixel][s][16*Half+:16]),
          .valid_o (wide_valid[s]),
          .result_o(wide[s])
      );
    end

    // (s0 + s1) + (s2 + s3)
    for (genvar k = 0; k < 2; k++) begin : g_pair
      fsn_f32_add u_pair (
          .clk_i,
          .rst_ni,
          .valid_i (wide_valid[2*k]),
          .a_i     (wide[2*k]),
          .b_i     (wide[2*k+1]),
          .sub_i   (1'b0),
          .valid_o (pair_valid[k]),
          .result_o(pair[k])
      );
    end

    fsn_f32_add u_sum (
        .clk_i,
        .rst_ni,
        .valid_i (pair_valid[0]),
        .a_i     (pair[0]),
        .b_i     (pair[1]),
        .sub_i   (1'b0),
        .valid_o (sum_valid[c]),
        .result_o(sum)
    );

    // The scale by 0.25 is exact. A nonzero sum of binary16 values is at least
    // 2^-24, far above the binary32 subnormals, so it is an exponent step.
    assign quarter = ((sum[30:23] == 8'h00) || (sum[30:23] == 8'hff)) ? sum
        : {sum[31], sum[30:23] - 8'd2, sum[22:0]};

    fsn_f32_to_f16 u_narrow (
        .clk_i,
        .rst_ni,
        .valid_i (sum_valid[c]),
        .value_i (quarter),
        .valid_o (half_valid[c]),
        .result_o(pixels_o[Pixel][16*Half+:16])
    );

    assign mean_valid[c] = half_valid[c];

    // the samples of a channel move together
    logic unused_valid;
    assign unused_valid = ^{wide_valid[SAMPLES-1:1], pair_valid[1]};
  end

  assign valid_o = mean_valid[0];


  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) (mean_valid == '0) || (mean_valid == '1));
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_valid[0] |-> (sum_valid == '1));

endmodule
