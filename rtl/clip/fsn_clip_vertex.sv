module fsn_clip_vertex
  import fsn_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          valid_i,
    input  fsn_clip_pos_t pos_i,
    input  f32_t          scale_x_i,
    input  f32_t          scale_y_i,
    input  f32_t          scale_z_i,
    input  f32_t          offset_x_i,
    input  f32_t          offset_y_i,
    input  f32_t          offset_z_i,
    output logic          valid_o,
    output fix_t          x_o,
    output fix_t          y_o,
    output f32_t          z_o,
    output f32_t          inv_w_o
);

  localparam int unsigned RecipLatency = 16;
  localparam int unsigned MulLatency = 5;
  localparam int unsigned AddLatency = 6;
  localparam int unsigned SnapLatency = 4;
  localparam int unsigned TailLatency = 2 * MulLatency + AddLatency + SnapLatency;

  typedef struct packed {
    f32_t x;
    f32_t y;
    f32_t z;
  } xyz_t;

  // reciprocal
  logic recip_valid;
  f32_t inv_w;
  xyz_t xyz;

  fsn_f32_recip u_recip (
      .clk_i,
      .rst_ni,
      .valid_i (valid_i),
      .x_i     (pos_i.w),
      .valid_o (recip_valid),
      .result_o(inv_w)
  );

  fsn_pa_delay #(
      .data_t(xyz_t),
      .DEPTH (RecipLatency)
  ) u_xyz (
      .clk_i,
      .rst_ni,
      .valid_i(1'b0),
      .data_i ('{x: pos_i.x, y: pos_i.y, z: pos_i.z}),
      .valid_o(),
      .data_o (xyz)
  );

  fsn_pa_delay #(
      .data_t(f32_t),
      .DEPTH (TailLatency)
  ) u_inv_w (
      .clk_i,
      .rst_ni,
      .valid_i(1'b0),
      .data_i (inv_w),
      .valid_o(),
      .data_o (inv_w_o)
  );

  // normalized device coordinates
  logic ndc_valid;
  f32_t [2:0] ndc;

  fsn_f32_mul u_ndc_x (
      .clk_i,
      .rst_ni,
      .valid_i (recip_valid),
      .a_i     (xyz.x),
      .b_i     (inv_w),
      .valid_o (ndc_valid),
      .result_o(ndc[0])
  );

  fsn_f32_mul u_ndc_y (
      .clk_i,
      .rst_ni,
      .valid_i (recip_valid),
      .a_i     (xyz.y),
      .b_i     (inv_w),
      .valid_o (),
      .result_o(ndc[1])
  );

  fsn_f32_mul u_ndc_z (
      .clk_i,
      .rst_ni,
      .valid_i (recip_valid),
      .a_i     (xyz.z),
      .b_i     (inv_w),
      .valid_o (),
      .result_o(ndc[2])
  );

  // viewport scale
  logic scaled_valid;
  f32_t [2:0] scaled;

  fsn_f32_mul u_scale_x (
      .clk_i,
      .rst_ni,
      .valid_i (ndc_valid),
      .a_i     (ndc[0]),
      .b_i     (scale_x_i),
      .valid_o (scaled_valid),
      .result_o(scaled[0])
  );

  fsn_f32_mul u_scale_y (
      .clk_i,
      .rst_ni,
      .valid_i (ndc_valid),
      .a_i     (ndc[1]),
      .b_i     (scale_y_i),
      .valid_o (),
      .result_o(scaled[1])
  );

  fsn_f32_mul u_scale_z (
      .clk_i,
      .rst_ni,
      .valid_i (ndc_valid),
      .a_i     (ndc[2]),
      .b_i     (scale_z_i),
      .valid_o (),
      .result_o(scaled[2])
  );

  // viewport offset
  logic window_valid;
  f32_t [2:0] window;

  fsn_f32_add u_offset_x (
      .clk_i,
      .rst_ni,
      .valid_i (scaled_valid),
      .a_i     (scaled[0]),
      .b_i     (offset_x_i),
      .sub_i   (1'b0),
      .valid_o (window_valid),
      .result_o(window[0])
  );

  fsn_f32_add u_offset_y (
      .clk_i,
      .rst_ni,
      .valid_i (scaled_valid),
      .a_i     (scaled[1]),
      .b_i     (offset_y_i),
      .sub_i   (1'b0),
      .valid_o (),
      .result_o(window[1])
  );

  fsn_f32_add u_offset_z (
      .clk_i,
      .rst_ni,
      .valid_i (scaled_valid),
      .a_i     (scaled[2]),
      .b_i     (offset_z_i),
      .sub_i   (1'b0),
      .valid_o (),
      .result_o(window[2])
  );

  // snap
  fsn_f32_to_fixed #(
      .INT_BITS (FIX_W - SUBPIXEL_BITS),
      .FRAC_BITS(SUBPIXEL_BITS)
  ) u_snap_x (
      .clk_i,
      .rst_ni,
      .valid_i(window_valid),
      .value_i(window[0]),
      .valid_o(valid_o),
      .fixed_o(x_o),
      .range_o(),
      .nan_o  ()
  );

  fsn_f32_to_fixed #(
      .INT_BITS (FIX_W - SUBPIXEL_BITS),
      .FRAC_BITS(SUBPIXEL_BITS)
  ) u_snap_y (
      .clk_i,
      .rst_ni,
      .valid_i(window_valid),
      .value_i(window[1]),
      .valid_o(),
      .fixed_o(y_o),
      .range_o(),
      .nan_o  ()
  );

  fsn_pa_delay #(
      .data_t(f32_t),
      .DEPTH (SnapLatency)
  ) u_z (
      .clk_i,
      .rst_ni,
      .valid_i(1'b0),
      .data_i (window[2]),
      .valid_o(),
      .data_o (z_o)
  );

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      valid_i
  ) |-> ##(RecipLatency) recip_valid);

endmodule
