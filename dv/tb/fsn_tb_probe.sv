module fsn_tb_cbe_probe
  import fsn_pkg::*;
  import fsn_tb_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type retire_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CFG.lanes-1:0] retire_valid_i,
    input retire_t [CFG.lanes-1:0] retire_i,
    input logic [CFG.lanes-1:0] retire_ready_o,
    input logic tile_done_valid_i,
    input fsn_tile_done_t tile_done_i,
    input logic tile_done_ready_o
);

  longint unsigned cycle = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_ni === 1'b1) begin
      for (int lane = 0; lane < CFG.lanes; lane++) begin
        if (retire_valid_i[lane] === 1'b1 && retire_ready_o[lane] === 1'b1) begin
          tb_retire_event_t e;
          e.cycle  = cycle;
          e.lane   = lane;
          e.buffer = retire_i[lane].buffer;
          e.quad_x = retire_i[lane].quad_x;
          e.quad_y = retire_i[lane].quad_y;
          e.mask   = retire_i[lane].mask;
          for (int t = 0; t < MAX_RTS; t++)
          for (int p = 0; p < 4; p++)
          for (int c = 0; c < 4; c++)
          e.color[t][p][c] = t < CFG.render_targets ? retire_i[lane].color[t][p][c] : 16'h0;
          fsn_tb_updates::retires.push_back(e);
        end
      end
      if (tile_done_valid_i === 1'b1 && tile_done_ready_o === 1'b1) begin
        tb_tile_event_t e;
        e.cycle = cycle;
        e.tile_x = tile_done_i.tile.tile_x;
        e.tile_y = tile_done_i.tile.tile_y;
        e.buffer = tile_done_i.tile.buffer;
        e.last = tile_done_i.tile.last;
        e.partial = tile_done_i.tile.partial;
        fsn_tb_updates::tiles.push_back(e);
      end
    end
  end

endmodule

module fsn_tb_zs_probe
  import fsn_pkg::*;
  import fsn_tb_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type zs_req_t = logic,
    parameter type zs_rsp_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CFG.lanes-1:0] zs_req_valid_i,
    input zs_req_t [CFG.lanes-1:0] zs_req_i,
    input logic [CFG.lanes-1:0] zs_req_ready_o,
    input logic [CFG.lanes-1:0] zs_rsp_valid_o,
    input zs_rsp_t [CFG.lanes-1:0] zs_rsp_o,
    input logic [CFG.lanes-1:0] zs_rsp_ready_i
);

  longint unsigned cycle = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_ni === 1'b1) begin
      for (int lane = 0; lane < CFG.lanes; lane++) begin
        if (zs_req_valid_i[lane] === 1'b1 && zs_req_ready_o[lane] === 1'b1) begin
          tb_zs_event_t e;
          e.cycle = cycle;
          e.lane = lane;
          e.response = 0;
          e.op = zs_req_i[lane].op;
          e.tag_idx = zs_req_i[lane].tag.idx;
          e.tag_gen = zs_req_i[lane].tag.gen;
          e.buffer = zs_req_i[lane].buffer;
          e.quad_x = zs_req_i[lane].quad_x;
          e.quad_y = zs_req_i[lane].quad_y;
          e.mask = zs_req_i[lane].coverage;
          fsn_tb_updates::depth_events.push_back(e);
        end
        if (zs_rsp_valid_o[lane] === 1'b1 && zs_rsp_ready_i[lane] === 1'b1) begin
          tb_zs_event_t e;
          e.cycle = cycle;
          e.lane = lane;
          e.response = 1;
          e.op = zs_rsp_o[lane].retire ? ZS_RETIRE : ZS_EARLY;
          e.tag_idx = zs_rsp_o[lane].tag.idx;
          e.tag_gen = zs_rsp_o[lane].tag.gen;
          e.mask = zs_rsp_o[lane].pass;
          fsn_tb_updates::depth_events.push_back(e);
        end
      end
    end
  end

endmodule

module fsn_tb_abort_probe
  import fsn_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i
);

  longint unsigned cycle = 0;
  logic abort_q = 1'b0;

  always @(posedge clk_i) begin
    cycle   <= cycle + 1;
    abort_q <= rst_ni === 1'b1 && abort_i === 1'b1;
    if (rst_ni === 1'b1 && abort_i === 1'b1 && !abort_q) fsn_tb_updates::aborts.push_back(cycle);
  end

endmodule
