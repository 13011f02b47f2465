module fsn_cbe_serial
  import fsn_pkg::*;
#(
    localparam int unsigned WordWidth = 512
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input fsn_color_format_e format_i,
    input fsn_blend_eq_e equation_i,
    input logic [3:0] write_mask_i,
    input logic dither_i,
    input logic [1:0] phase_i,
    input f16_t [3:0][3:0] color_i,
    input coverage_t mask_i,
    input logic cleared_i,
    input logic [63:0] clear_value_i,
    output logic finish_o,

    output logic ram_read_o,
    output logic ram_write_o,
    output logic ram_upper_o,
    output logic [WordWidth-1:0] ram_wdata_o,
    input logic [WordWidth-1:0] ram_rdata_i,

    output logic adv_busy_o,
    input logic adv_grant_i,
    output logic adv_req_valid_o,
    input logic adv_req_ready_i,
    output fsn_blend_eq_e adv_req_equation_o,
    output logic [3:0][31:0] adv_req_source_o,
    output logic [3:0][31:0] adv_req_destination_o,
    input logic adv_rsp_valid_i,
    input logic [3:0][31:0] adv_rsp_color_i
);

  localparam int unsigned IndexWidth = $clog2(QUAD_SAMPLES);

  typedef enum logic [2:0] {
    SERIAL_IDLE,
    SERIAL_READ_LOW,
    SERIAL_READ_HIGH,
    SERIAL_WAIT,
    SERIAL_SAMPLES,
    SERIAL_WRITE_LOW,
    SERIAL_WRITE_HIGH
  } serial_state_e;

  serial_state_e state_q;
  logic float_q;
  logic [1:0][WordWidth-1:0] dest_q;
  logic [1:0][WordWidth-1:0] result_q;
  coverage_t requested_q;
  coverage_t received_q;
  coverage_t answered_q;
  logic [IndexWidth-1:0] request_index;
  logic [IndexWidth-1:0] answer_index;
  logic request_left;

  // store conversion, two clocks behind a response
  logic [1:0] convert_valid_q;
  logic [1:0][IndexWidth-1:0] convert_index_q;
  logic [31:0] convert_fixed_q;
  logic [3:0][15:0] convert_half;
  logic [31:0] converted_fixed_q;

  logic [63:0] stored;
  logic [31:0] keep;

  // next covered sample to send and to receive
  always_comb begin
    request_index = '0;
    answer_index  = '0;
    request_left  = 1'b0;
    for (int k = QUAD_SAMPLES - 1; k >= 0; k--) begin
      if (mask_i[k] && !requested_q[k]) begin
        request_index = IndexWidth'(k);
        request_left  = 1'b1;
      end
      if (mask_i[k] && !received_q[k]) answer_index = IndexWidth'(k);
    end
  end

  assign stored = {dest_q[1][32*request_index+:32], dest_q[0][32*request_index+:32]};

  assign adv_busy_o = (state_q == SERIAL_SAMPLES);
  assign adv_req_valid_o = (state_q == SERIAL_SAMPLES) && adv_grant_i && request_left;
  assign adv_req_equation_o = equation_i;

  for (genvar c = 0; c < 4; c++) begin : g_operand
    assign adv_req_source_o[c] = widen16(color_i[request_index/4][c]);
    assign adv_req_destination_o[c] = destination(stored, format_i, c);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SERIAL_IDLE;
      float_q <= 1'b0;
      requested_q <= '0;
      received_q <= '0;
      answered_q <= '0;
    end else begin
      unique case (state_q)
        SERIAL_IDLE: begin
          if (start_i) begin
            float_q <= (format_i == FMT_RGBA16F);
            requested_q <= '0;
            received_q <= '0;
            answered_q <= '0;
            state_q <= SERIAL_READ_LOW;
          end
        end
        SERIAL_READ_LOW: state_q <= SERIAL_READ_HIGH;
        SERIAL_READ_HIGH: state_q <= SERIAL_WAIT;
        SERIAL_WAIT: state_q <= SERIAL_SAMPLES;
        SERIAL_SAMPLES: begin
          if (adv_req_valid_o && adv_req_ready_i) requested_q[request_index] <= 1'b1;
          if (adv_rsp_valid_i) received_q[answer_index] <= 1'b1;
          if (convert_valid_q[1]) answered_q[convert_index_q[1]] <= 1'b1;
          if ((answered_q | ~mask_i) == '1 && convert_valid_q == '0) state_q <= SERIAL_WRITE_LOW;
        end
        SERIAL_WRITE_LOW: state_q <= float_q ? SERIAL_WRITE_HIGH : SERIAL_IDLE;
        SERIAL_WRITE_HIGH: state_q <= SERIAL_IDLE;
        default: state_q <= SERIAL_IDLE;
      endcase
    end
  end

  // destination words, or the clear value of a cleared quad
  logic capture_low;
  logic capture_high;
  logic [1:0] capture_q;

  assign ram_read_o = !cleared_i && ((state_q == SERIAL_READ_LOW) || (state_q == SERIAL_READ_HIGH && float_q));
  assign capture_low = (state_q == SERIAL_READ_LOW);
  assign capture_high = (state_q == SERIAL_READ_HIGH) && float_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '0;
    end else begin
      capture_q <= {capture_high, capture_low};
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == SERIAL_IDLE) begin
      dest_q[0] <= {QUAD_SAMPLES{clear_value_i[31:0]}};
      dest_q[1] <= {QUAD_SAMPLES{clear_value_i[63:32]}};
    end
    for (int w = 0; w < 2; w++) begin
      if (capture_q[w] && !cleared_i) dest_q[w] <= ram_rdata_i;
    end
  end

  // responses to the stored format
  for (genvar c = 0; c < 4; c++) begin : g_half
    fsn_f32_to_f16 u_half (
        .clk_i,
        .rst_ni,
        .valid_i (adv_rsp_valid_i),
        .value_i (adv_rsp_color_i[c]),
        .valid_o (),
        .result_o(convert_half[c])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      convert_valid_q <= '0;
    end else begin
      convert_valid_q <= {convert_valid_q[0], adv_rsp_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    convert_index_q[0] <= answer_index;
    convert_index_q[1] <= convert_index_q[0];
    convert_fixed_q <= store_fixed(
        adv_rsp_color_i[0], format_i, 0, threshold(answer_index[3:2])
    ) | store_fixed(
        adv_rsp_color_i[1], format_i, 1, threshold(answer_index[3:2])
    ) | store_fixed(
        adv_rsp_color_i[2], format_i, 2, threshold(answer_index[3:2])
    ) | store_fixed(
        adv_rsp_color_i[3], format_i, 3, threshold(answer_index[3:2])
    );
    converted_fixed_q <= convert_fixed_q;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == SERIAL_IDLE) result_q <= '0;
    if (convert_valid_q[1]) begin
      if (float_q) begin
        result_q[0][32*convert_index_q[1]+:32] <= {convert_half[1], convert_half[0]};
        result_q[1][32*convert_index_q[1]+:32] <= {convert_half[3], convert_half[2]};
      end else begin
        result_q[0][32*convert_index_q[1]+:32] <= converted_fixed_q;
      end
    end
  end

  // merge under coverage and write mask
  assign ram_write_o = (state_q == SERIAL_WRITE_LOW) || (state_q == SERIAL_WRITE_HIGH);
  assign ram_upper_o = (state_q == SERIAL_WRITE_HIGH) || (state_q == SERIAL_READ_HIGH);
  assign keep = float_q ? (ram_upper_o ? {{16{write_mask_i[3]}}, {16{write_mask_i[2]}}}
                                       : {{16{write_mask_i[1]}}, {16{write_mask_i[0]}}})
                        : fsn_write_bits(
      format_i, write_mask_i
  );

  for (genvar s = 0; s < QUAD_SAMPLES; s++) begin : g_merge
    logic [31:0] keep_sample;
    assign keep_sample = mask_i[s] ? keep : '0;
    assign ram_wdata_o[32*s+:32] = (result_q[ram_upper_o][32*s+:32] & keep_sample)
        | (dest_q[ram_upper_o][32*s+:32] & ~keep_sample);
  end

  assign finish_o = (state_q == SERIAL_WRITE_LOW && !float_q) || (state_q == SERIAL_WRITE_HIGH);

  function automatic logic [4:0] threshold(logic [1:0] pixel);
    if (!(dither_i && format_i == FMT_RGB565)) return 5'd16;
    return fsn_dither_threshold({phase_i[0], pixel[0]}, {phase_i[1], pixel[1]});
  endfunction

  // exact binary16 to binary32
  function automatic logic [31:0] widen16(f16_t value);
    logic [9:0] fraction;
    logic [7:0] exponent;
    fraction = value[9:0];
    if (value[14:10] == 5'h1f) return (fraction != '0) ? 32'h7fc0_0000 : {value[15], 31'h7f80_0000};
    if (value[14:10] != '0) return {value[15], 8'(value[14:10]) + 8'd112, fraction, 13'd0};
    if (fraction == '0) return {value[15], 31'd0};
    exponent = 8'd113;
    for (int i = 0; i < 10; i++) begin
      if (fraction[9] == 1'b0) begin
        fraction = fraction << 1;
        exponent = exponent - 1'b1;
      end
    end
    return {value[15], exponent - 8'd1, fraction[8:0], 14'd0};
  endfunction

  // A stored n-bit channel u is u / (2^n - 1) rounded once. That fraction is u repeated
  // forever in n-bit groups, so it never ties and rounds up exactly when its guard bit is set.
  function automatic logic [31:0] destination(logic [63:0] sample, fsn_color_format_e format,
                                              int unsigned c);
    int unsigned bits;
    logic [9:0] value;
    logic [39:0] pattern;
    logic [39:0] normal;
    logic [7:0] exponent;
    logic [22:0] rounded;
    if (format == FMT_RGBA16F) return widen16(sample[16*c+:16]);
    bits = fsn_channel_bits(format, c);
    if (bits == 0) return 32'h3f80_0000;
    value = 10'((sample[31:0] >> fsn_channel_lsb(format, c)) & ((32'd1 << bits) - 1));
    if (value == '0) return '0;
    if (value == 10'((1 << bits) - 1)) return 32'h3f80_0000;
    pattern = 40'(value) << (40 - bits);
    for (int k = 0; k < 5; k++) pattern = pattern | (pattern >> (bits << k));
    normal   = pattern;
    exponent = 8'd126;
    for (int k = 0; k < 10; k++) begin
      if (normal[39] == 1'b0) begin
        normal   = normal << 1;
        exponent = exponent - 1'b1;
      end
    end
    rounded = normal[38:16] + 23'(normal[15]);
    return {1'b0, exponent, rounded};
  endfunction

  // round(clamp(x, 0, 1) * M) with the threshold in place of the half
  function automatic logic [31:0] store_fixed(logic [31:0] value, fsn_color_format_e format,
                                              int unsigned c, logic [4:0] level);
    int unsigned bits = fsn_channel_bits(format, c);
    if (bits == 0 || format == FMT_RGBA16F) return '0;
    return 32'(fsn_unorm_f32(value, bits, level)) << fsn_channel_lsb(format, c);
  endfunction

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adv_req_valid_o && !adv_req_ready_i |=> adv_req_valid_o && $stable(
      request_index
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adv_rsp_valid_i |-> (state_q == SERIAL_SAMPLES) && mask_i[answer_index]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (state_q == SERIAL_IDLE));

endmodule
