module fsn_rast
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic setup_valid_i,
    input fsn_setup_t setup_i,
    output logic setup_ready_o,
    input fsn_render_state_t [CFG.state_sets-1:0] rstate_i,
    input fsn_pass_t pass_i,
    input fsn_ctrl_t ctrl_i,
    output logic beat_valid_o,
    output fsn_raster_beat_t beat_o,
    input logic beat_ready_i,
    output fsn_events_t events_o,
    output fsn_status_t status_o
);

  assign setup_ready_o = '0;
  assign beat_valid_o = '0;
  assign beat_o = '0;
  assign events_o = '0;
  assign status_o = '{idle: 1'b1, default: '0};

endmodule
