module fsn_clip_viewport
  import fsn_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  slot_t                       slot_i,
    input  fsn_state_t [STATE_SETS-1:0] state_i,
    output f32_t                        scale_x_o,
    output f32_t                        scale_y_o,
    output f32_t                        scale_z_o,
    output f32_t                        offset_x_o,
    output f32_t                        offset_y_o,
    output f32_t                        offset_z_o
);

  localparam int unsigned ScaleDelay = 21;
  localparam int unsigned OffsetDelay = 26;
  localparam int unsigned AddLatency = 6;

  // value n/2 as binary32, exact for n below 2^24
  function automatic f32_t halves(logic [16:0] n);
    logic [7:0] exponent;
    logic [22:0] fraction;
    int top;
    top = 0;
    for (int i = 0; i < 17; i++) begin
      if (n[i]) begin
        top = i;
      end
    end
    if (n == '0) begin
      return '0;
    end
    exponent = 8'(126 + top);
    fraction = 23'(40'(n) << (23 - top));
    return {1'b0, exponent, fraction};
  endfunction

  // slot of each vertex along the pipeline
  logic  dz_valid;
  slot_t slot_dz;
  slot_t slot_scale;
  slot_t slot_offset;

  fsn_pa_delay #(
      .data_t(slot_t),
      .DEPTH (ScaleDelay - AddLatency)
  ) u_slot_dz (
      .clk_i,
      .rst_ni,
      .valid_i(valid_i),
      .data_i (slot_i),
      .valid_o(dz_valid),
      .data_o (slot_dz)
  );

  fsn_pa_delay #(
      .data_t(slot_t),
      .DEPTH (AddLatency - 1)
  ) u_slot_scale (
      .clk_i,
      .rst_ni,
      .valid_i(1'b0),
      .data_i (slot_dz),
      .valid_o(),
      .data_o (slot_scale)
  );

  fsn_pa_delay #(
      .data_t(slot_t),
      .DEPTH (OffsetDelay - ScaleDelay)
  ) u_slot_offset (
      .clk_i,
      .rst_ni,
      .valid_i(1'b0),
      .data_i (slot_scale),
      .valid_o(),
      .data_o (slot_offset)
  );

  // depth range
  fsn_f32_add u_depth_range (
      .clk_i,
      .rst_ni,
      .valid_i (dz_valid),
      .a_i     (state_i[slot_dz].depth_far),
      .b_i     (state_i[slot_dz].depth_near),
      .sub_i   (1'b1),
      .valid_o (),
      .result_o(scale_z_o)
  );

  // only the viewport and depth fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  fsn_state_t scale_state;
  fsn_state_t offset_state;
  /* verilator lint_on UNUSEDSIGNAL */

  assign scale_state  = state_i[slot_scale];
  assign offset_state = state_i[slot_offset];

  // constants are registered one cycle ahead of their use
  always_ff @(posedge clk_i) begin
    scale_x_o  <= halves(17'(scale_state.viewport_width));
    scale_y_o  <= halves(17'(scale_state.viewport_height));
    offset_x_o <= halves((17'(offset_state.viewport_x) << 1) + 17'(offset_state.viewport_width));
    offset_y_o <= halves((17'(offset_state.viewport_y) << 1) + 17'(offset_state.viewport_height));
    offset_z_o <= offset_state.depth_near;
  end

endmodule
