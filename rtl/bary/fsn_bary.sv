module fsn_bary
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type dispatch_t = logic,
    parameter type early_quad_t = logic,
    parameter type tag_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input fsn_ctrl_t ctrl_i,
    input logic [CFG.lanes-1:0] early_valid_i,
    input early_quad_t [CFG.lanes-1:0] early_i,
    output logic [CFG.lanes-1:0] early_ready_o,
    output logic [CFG.lanes-1:0] disp_valid_o,
    output dispatch_t [CFG.lanes-1:0] disp_o,
    input logic [CFG.lanes-1:0] disp_ready_i,
    output logic [CFG.lanes-1:0] dispatched_valid_o,
    output tag_t [CFG.lanes-1:0] dispatched_tag_o,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  logic [CFG.lanes-1:0] lane_idle;

  // lanes
  for (genvar l = 0; l < CFG.lanes; l++) begin : g_lane
    fsn_bary_lane #(
        .dispatch_t(dispatch_t),
        .early_quad_t(early_quad_t),
        .tag_t(tag_t)
    ) u_lane (
        .clk_i,
        .rst_ni,
        .abort_i(ctrl_i.abort),
        .early_valid_i(early_valid_i[l]),
        .early_i(early_i[l]),
        .early_ready_o(early_ready_o[l]),
        .disp_valid_o(disp_valid_o[l]),
        .disp_o(disp_o[l]),
        .disp_ready_i(disp_ready_i[l]),
        .idle_o(lane_idle[l])
    );
  end

  // dispatch handshakes, to quad ordering and the counters
  logic [CFG.lanes-1:0] handshake;
  fsn_events_t events;

  assign handshake = disp_valid_o & disp_ready_i;

  always_comb begin
    events = '0;
    for (int l = 0; l < CFG.lanes; l++) begin
      events.quads_dispatched = events.quads_dispatched + 3'(handshake[l]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatched_valid_o <= '0;
      events_o <= '0;
    end else begin
      dispatched_valid_o <= handshake;
      events_o <= events;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < CFG.lanes; l++) begin
      if (handshake[l]) begin
        dispatched_tag_o[l] <= disp_o[l].tag;
      end
    end
  end

  assign status_o = '{idle: &lane_idle, default: '0};

endmodule
