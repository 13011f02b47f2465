module fsn_bary_lane
  import fsn_pkg::*;
#(
    parameter type dispatch_t = logic,
    parameter type early_quad_t = logic,
    parameter type tag_t = logic,
    parameter int unsigned DEPTH = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input  logic        early_valid_i,
    input  early_quad_t early_i,
    output logic        early_ready_o,

    output logic      disp_valid_o,
    output dispatch_t disp_o,
    input  logic      disp_ready_i,

    output logic idle_o
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam int unsigned RecipLatency = 16;
  localparam int unsigned MulLatency = 5;
  localparam int unsigned RingDepth = 32;
  localparam int unsigned RingWidth = $clog2(RingDepth);

  typedef struct packed {
    tag_t tag;
    logic [QUAD_POS_W-1:0] quad_x;
    logic [QUAD_POS_W-1:0] quad_y;
    coverage_t coverage;
    logic [2:0][31:0] handle;
    logic front_facing;
    draw_id_t draw_id;
  } payload_t;

  typedef f32_t [3:0][1:0] bary_t;

  logic accept;
  logic [CountWidth-1:0] in_flight_q;
  logic [CountWidth-1:0] result_count;
  logic payload_valid;
  payload_t payload_head;
  logic result_valid;
  bary_t result_head;
  logic leave;

  f32_t [3:0] w;
  logic [3:0] w_valid;
  f32_t [3:0][1:0] bary_w_delayed;
  bary_t bary;
  logic [3:0][1:0] bary_valid;

  logic live_q;

  // credits cover the arithmetic latency, so a stalled port never drops a result
  assign early_ready_o = live_q && ((in_flight_q + result_count) < CountWidth'(DEPTH));
  assign accept = early_valid_i && early_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      in_flight_q <= '0;
    end else begin
      live_q <= 1'b1;
      in_flight_q <= in_flight_q + CountWidth'(accept) - CountWidth'(bary_valid[0][0]);
    end
  end

  // The numerators wait beside the reciprocal in a ring that is written at every accept and
  // read RecipLatency - 1 entries behind its write pointer, which moves every cycle. The
  // read data of the RAM is then the numerator of the reciprocal that leaves in that cycle.
  logic [RingWidth-1:0] ring_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_ptr_q <= '0;
    end else begin
      ring_ptr_q <= ring_ptr_q + 1'b1;
    end
  end

  fsn_ram_1r1w #(
      .WIDTH($bits(bary_t)),
      .DEPTH(RingDepth)
  ) u_numerator_ring (
      .clk_i,
      .rst_ni,
      .we_i(accept),
      .waddr_i(ring_ptr_q),
      .wdata_i({
        early_i.interp[3].bary_w,
        early_i.interp[2].bary_w,
        early_i.interp[1].bary_w,
        early_i.interp[0].bary_w
      }),
      .wmask_i(1'b1),
      .re_i(1'b1),
      .raddr_i(ring_ptr_q - RingWidth'(RecipLatency - 1)),
      .rdata_o(bary_w_delayed)
  );

  // perspective divide per pixel
  for (genvar p = 0; p < 4; p++) begin : g_pixel
    fsn_f32_recip u_recip (
        .clk_i,
        .rst_ni,
        .valid_i (accept),
        .x_i     (early_i.interp[p].inv_w),
        .valid_o (w_valid[p]),
        .result_o(w[p])
    );

    for (genvar b = 0; b < 2; b++) begin : g_bary
      fsn_f32_mul u_mul (
          .clk_i,
          .rst_ni,
          .valid_i (w_valid[p]),
          .a_i     (bary_w_delayed[p][b]),
          .b_i     (w[p]),
          .valid_o (bary_valid[p][b]),
          .result_o(bary[p][b])
      );
    end
  end

  // quad fields wait beside the arithmetic
  fsn_fifo #(
      .data_t(payload_t),
      .DEPTH (DEPTH)
  ) u_payload_fifo (
      .clk_i,
      .rst_ni,
      .in_valid_i(accept),
      .in_ready_o(),
      .in_data_i(
      '{
          tag: early_i.tag,
          quad_x: early_i.quad_x,
          quad_y: early_i.quad_y,
          coverage: early_i.coverage,
          handle: early_i.handle,
          front_facing: early_i.front_facing,
          draw_id: early_i.draw_id
      }
      ),
      .out_valid_o(payload_valid),
      .out_ready_i(leave),
      .out_data_o(payload_head),
      .count_o(),
      .full_o(),
      .empty_o()
  );

  fsn_fifo #(
      .data_t(bary_t),
      .DEPTH (DEPTH)
  ) u_result_fifo (
      .clk_i,
      .rst_ni,
      .in_valid_i(bary_valid[0][0]),
      .in_ready_o(),
      .in_data_i(bary),
      .out_valid_o(result_valid),
      .out_ready_i(leave),
      .out_data_o(result_head),
      .count_o(result_count),
      .full_o(),
      .empty_o()
  );

  // During an abort the offered quad is withdrawn and every result is popped as it arrives,
  // so the drain never waits for the shader. Quad ordering reclaims the tags of these quads.
  assign disp_valid_o = result_valid && !abort_i;
  assign leave = result_valid && (disp_ready_i || abort_i);
  assign disp_o = '{
          tag: payload_head.tag,
          quad_x: payload_head.quad_x,
          quad_y: payload_head.quad_y,
          coverage: payload_head.coverage,
          handle: payload_head.handle,
          front_facing: payload_head.front_facing,
          draw_id: payload_head.draw_id,
          bary: result_head
      };

  assign idle_o = (in_flight_q == '0) && !payload_valid;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid |-> payload_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) bary_valid[0][0] |-> (in_flight_q != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bary_valid == '0) || (bary_valid == '1));
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> ##RecipLatency w_valid[0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> ##(RecipLatency + MulLatency) bary_valid[0][0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      disp_valid_o && !disp_ready_i |=> abort_i || (disp_valid_o && $stable(
      disp_o
  )));

endmodule
