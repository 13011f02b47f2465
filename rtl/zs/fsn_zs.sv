module fsn_zs
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type zs_req_t = logic,
    parameter type zs_rsp_t = logic,
    parameter type tag_t = logic,
    parameter type hiz_tighten_t = logic,
    localparam int unsigned TILE_W = $clog2(CFG.tile_size)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CFG.lanes-1:0] zs_req_valid_i,
    input zs_req_t [CFG.lanes-1:0] zs_req_i,
    output logic [CFG.lanes-1:0] zs_req_ready_o,
    output logic [CFG.lanes-1:0] zs_rsp_valid_o,
    output zs_rsp_t [CFG.lanes-1:0] zs_rsp_o,
    input logic [CFG.lanes-1:0] zs_rsp_ready_i,
    input fsn_render_state_t [STATE_SETS-1:0] rstate_i,
    input fsn_pass_t pass_i,
    input fsn_ctrl_t ctrl_i,
    input logic zbuf_req_valid_i,
    input fsn_zbuf_req_t zbuf_req_i,
    output logic zbuf_req_ready_o,
    output logic zbuf_rsp_valid_o,
    output fsn_zbuf_rsp_t zbuf_rsp_o,
    output logic [CFG.lanes-1:0] tighten_valid_o,
    output hiz_tighten_t [CFG.lanes-1:0] tighten_o,
    output fsn_status_t status_o
);

  localparam int unsigned BankBits = $clog2(CFG.lanes);
  localparam int unsigned PosWidth = 2 * (TILE_W - 1) - BankBits;
  localparam int unsigned WordAddrWidth = PosWidth + 1;
  localparam int unsigned WordWidth = 640;
  localparam int unsigned BankWidth = (BankBits > 0) ? BankBits : 1;

  logic unused_ctrl;
  logic live_q;
  logic slot_valid_q;
  fsn_zbuf_req_t slot_q;
  logic [BankWidth-1:0] slot_bank;
  logic [WordAddrWidth-1:0] slot_addr;
  logic slot_go;
  logic [CFG.lanes-1:0] write_free;
  logic [CFG.lanes-1:0] lane_idle;
  logic [CFG.lanes-1:0][WordWidth-1:0] port_rdata;
  logic [1:0] read_valid_q;
  logic [1:0][BankWidth-1:0] read_bank_q;
  logic slot_write_free;
  logic [WordWidth-1:0] read_data;

  assign unused_ctrl = ^{ctrl_i.phase, ctrl_i.epoch, ctrl_i.first_epoch, ctrl_i.pool_base,
                        ctrl_i.pool_chunks, ctrl_i.flush, ctrl_i.pool_release, ctrl_i.render_start,
                        ctrl_i.render_partial, ctrl_i.age_limit};

  // write-out port, word = {quad_y, quad_x} of the tile
  logic [TILE_W-2:0] slot_x;
  logic [TILE_W-2:0] slot_y;
  assign slot_x = slot_q.word[TILE_W-2:0];
  assign slot_y = slot_q.word[2*(TILE_W-1)-1:TILE_W-1];

  // the single bank is selected without an index, which could pass the end of its arrays
  if (BankBits == 0) begin : g_one_bank
    assign slot_bank = '0;
    assign slot_addr = {slot_q.buffer, slot_y, slot_x};
    logic unused_read_bank;
    assign unused_read_bank = ^read_bank_q[1];
    assign slot_write_free = write_free[0];
    assign read_data = port_rdata[0];
  end else begin : g_banks
    assign slot_bank = {slot_y[0], slot_x[0]};
    assign slot_addr = {slot_q.buffer, slot_y[TILE_W-2:1], slot_x[TILE_W-2:1]};
    assign slot_write_free = write_free[slot_bank];
    assign read_data = port_rdata[read_bank_q[1]];
  end

  // a read takes the bank's read port at once, a write waits for the bank's pipeline to drain
  assign slot_go = slot_valid_q && (!slot_q.write || slot_write_free);
  assign zbuf_req_ready_o = live_q && (!slot_valid_q || slot_go);

  // no transfer is taken in reset or in the first cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
    end else if (zbuf_req_ready_o) begin
      slot_valid_q <= zbuf_req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (zbuf_req_ready_o && zbuf_req_valid_i) begin
      slot_q <= zbuf_req_i;
    end
  end

  // banks
  for (genvar lane = 0; lane < CFG.lanes; lane++) begin : g_lane
    logic hold;
    assign hold = slot_valid_q && (slot_bank == BankWidth'(lane));

    fsn_zs_lane #(
        .CFG(CFG),
        .zs_req_t(zs_req_t),
        .zs_rsp_t(zs_rsp_t),
        .tag_t(tag_t),
        .hiz_tighten_t(hiz_tighten_t)
    ) u_lane (
        .clk_i,
        .rst_ni,
        .req_valid_i(zs_req_valid_i[lane]),
        .req_i(zs_req_i[lane]),
        .req_ready_o(zs_req_ready_o[lane]),
        .rsp_valid_o(zs_rsp_valid_o[lane]),
        .rsp_o(zs_rsp_o[lane]),
        .rsp_ready_i(zs_rsp_ready_i[lane]),
        .rstate_i,
        .pass_i,
        .abort_i(ctrl_i.abort),
        .hold_i(hold),
        .port_read_i(hold && slot_go && !slot_q.write),
        .port_write_i(hold && slot_go && slot_q.write),
        .port_addr_i(slot_addr),
        .port_wdata_i(slot_q.data),
        .port_rdata_o(port_rdata[lane]),
        .port_write_free_o(write_free[lane]),
        .tighten_valid_o(tighten_valid_o[lane]),
        .tighten_o(tighten_o[lane]),
        .idle_o(lane_idle[lane])
    );
  end

  // read data two cycles after the slot goes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[0], slot_go && !slot_q.write};
    end
  end

  always_ff @(posedge clk_i) begin
    read_bank_q <= {read_bank_q[0], slot_bank};
  end

  assign zbuf_rsp_valid_o = read_valid_q[1];
  assign zbuf_rsp_o.data = read_data;

  assign status_o = '{idle: (&lane_idle) && !slot_valid_q && (read_valid_q == '0), default: '0};

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   zbuf_req_valid_i && !zbuf_req_ready_o |=> zbuf_req_valid_i && $stable(
      zbuf_req_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(zs_req_valid_i));

endmodule
