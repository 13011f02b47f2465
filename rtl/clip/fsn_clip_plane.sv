module fsn_clip_plane
  import fsn_pkg::*;
#(
    parameter int unsigned MUL_LATENCY = 5
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                valid_i,
    input  logic          [2:0] plane_i,
    input  fsn_clip_pos_t       vertex_i,
    input  f32_t                guard_x_i,
    input  f32_t                guard_y_i,
    output logic                valid_o,
    output f32_t                distance_o
);

  localparam f32_t One = 32'h3f80_0000;

  f32_t plane_scale;
  f32_t plane_operand;
  logic plane_subtract;
  logic scaled_valid;
  f32_t scaled;
  f32_t operand_delayed;
  logic subtract_delayed;

  always_comb begin
    plane_scale = One;
    plane_operand = vertex_i.z;
    plane_subtract = 1'b1;
    case (plane_i)
      3'd2, 3'd3: begin
        plane_scale = guard_x_i;
        plane_operand = vertex_i.x;
        plane_subtract = plane_i[0];
      end
      3'd4, 3'd5: begin
        plane_scale = guard_y_i;
        plane_operand = vertex_i.y;
        plane_subtract = plane_i[0];
      end
      default: begin
      end
    endcase
  end

  fsn_f32_mul u_scale (
      .clk_i,
      .rst_ni,
      .valid_i,
      .a_i     (vertex_i.w),
      .b_i     (plane_scale),
      .valid_o (scaled_valid),
      .result_o(scaled)
  );

  fsn_pa_delay #(
      .data_t(logic [32:0]),
      .DEPTH (MUL_LATENCY)
  ) u_operand (
      .clk_i,
      .rst_ni,
      .valid_i(1'b0),
      .data_i ({plane_subtract, plane_operand}),
      .valid_o(),
      .data_o ({subtract_delayed, operand_delayed})
  );

  fsn_f32_add u_distance (
      .clk_i,
      .rst_ni,
      .valid_i (scaled_valid),
      .a_i     (scaled),
      .b_i     (operand_delayed),
      .sub_i   (subtract_delayed),
      .valid_o,
      .result_o(distance_o)
  );

endmodule
