module fsn_wout_read
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    localparam int unsigned Targets = CFG.render_targets,
    localparam int unsigned TargetWidth = (Targets > 1) ? $clog2(Targets) : 1,
    localparam int unsigned IndexWidth = 2 * TILE_POS_W
) (
    input logic clk_i,
    input logic rst_ni,
    input fsn_pass_t pass_i,
    input logic fetch_start_i,
    input logic fetch_wait_i,
    input logic [IndexWidth-1:0] tile_index_i,
    input logic clear_i,
    input logic [TargetWidth-1:0] target_i,
    input logic [31:0] crc_i,
    output logic stored_o,
    output logic match_o,
    output logic fetch_idle_o,
    input logic reload_valid_i,
    input fsn_tile_t reload_i,
    output logic reload_ready_o,
    output logic reload_done_o,
    output logic rd_req_valid_o,
    output fsn_mem_req_t rd_req_o,
    input logic rd_req_ready_i,
    input logic rd_data_valid_i,
    input fsn_mem_rdata_t rd_data_i,
    output logic rd_data_ready_o,
    input logic fill_cbuf_valid_i,
    input fsn_cbuf_req_t fill_cbuf_i,
    output logic fill_cbuf_ready_o,
    input logic fill_zbuf_valid_i,
    input fsn_zbuf_req_t fill_zbuf_i,
    output logic fill_zbuf_ready_o,
    output logic cbuf_req_valid_o,
    output fsn_cbuf_req_t cbuf_req_o,
    input logic cbuf_req_ready_i,
    output logic zbuf_req_valid_o,
    output fsn_zbuf_req_t zbuf_req_o,
    input logic zbuf_req_ready_i,
    output logic idle_o
);

  localparam int unsigned OwnerDepth = 16;

  logic [Targets-1:0] targets;
  logic [Targets-1:0] stored_valid_q;
  logic [Targets-1:0][31:0] stored_q;

  assign targets = pass_i.target_enable[Targets-1:0];

  // stored signatures, one read a target at the start of a tile that compares
  logic [Targets-1:0] fetch_q;
  logic [TargetWidth-1:0] fetch_target;
  logic fetch_valid_q;
  logic [TargetWidth-1:0] fetch_target_q;
  addr_t fetch_addr_q;
  logic fetch_ready;

  always_comb begin
    fetch_target = '0;
    for (int t = Targets - 1; t >= 0; t--) begin
      if (fetch_q[t]) fetch_target = TargetWidth'(t);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q <= '0;
      fetch_valid_q <= 1'b0;
      fetch_target_q <= '0;
      fetch_addr_q <= '0;
    end else begin
      if (fetch_start_i) begin
        fetch_q <= targets;
      end else if (!fetch_valid_q || fetch_ready) begin
        fetch_valid_q <= (fetch_q != '0) && !fetch_wait_i;
        if ((fetch_q != '0) && !fetch_wait_i) begin
          fetch_q[fetch_target] <= 1'b0;
          fetch_target_q <= fetch_target;
          fetch_addr_q <= pass_i.target[fetch_target].signature_base + (addr_t'(tile_index_i) << 2);
        end
      end
    end
  end

  // the load engine and the signature reads share the read client, and data returns in order
  typedef struct packed {
    logic signature;
    logic [TargetWidth-1:0] target;
    logic [1:0] lane;
  } owner_t;

  logic load_rd_valid;
  fsn_mem_req_t load_rd;
  logic load_rd_ready;
  logic load_data_ready;
  logic owner_ready;
  logic owner_valid;
  owner_t owner;
  owner_t owner_in;
  logic rd_hold_q;
  logic rd_hold_fetch_q;
  logic pick_fetch;

  assign pick_fetch = rd_hold_q ? rd_hold_fetch_q : fetch_valid_q;
  assign rd_req_valid_o = owner_ready && (pick_fetch ? fetch_valid_q : load_rd_valid);
  assign rd_req_o = pick_fetch ? '{addr: {fetch_addr_q[ADDR_W-1:4], 4'h0}, len: '0} : load_rd;
  assign fetch_ready = pick_fetch && owner_ready && rd_req_ready_i;
  assign load_rd_ready = !pick_fetch && owner_ready && rd_req_ready_i;
  assign owner_in = '{signature: pick_fetch, target: fetch_target_q, lane: fetch_addr_q[3:2]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_hold_q <= 1'b0;
      rd_hold_fetch_q <= 1'b0;
    end else begin
      rd_hold_q <= rd_req_valid_o && !rd_req_ready_i;
      rd_hold_fetch_q <= pick_fetch;
    end
  end

  // read data
  // The read data enters a skid register, so that its ready follows that register and not the
  // state of the load.
  logic data_valid;
  fsn_mem_rdata_t data;
  logic data_ready;

  fsn_skid #(
      .data_t(fsn_mem_rdata_t)
  ) u_data_skid (
      .clk_i,
      .rst_ni,
      .in_valid_i (rd_data_valid_i),
      .in_ready_o (rd_data_ready_o),
      .in_data_i  (rd_data_i),
      .out_valid_o(data_valid),
      .out_ready_i(data_ready),
      .out_data_o (data)
  );

  fsn_fifo #(
      .data_t(owner_t),
      .DEPTH (OwnerDepth)
  ) u_owner (
      .clk_i,
      .rst_ni,
      .in_valid_i (rd_req_valid_o && rd_req_ready_i),
      .in_ready_o (owner_ready),
      .in_data_i  (owner_in),
      .out_valid_o(owner_valid),
      .out_ready_i(data_valid && data_ready && data.last),
      .out_data_o (owner),
      .count_o    (),
      .full_o     (),
      .empty_o    ()
  );

  assign data_ready = owner_valid && (owner.signature || load_data_ready);

  // signature reads not yet answered
  logic [TargetWidth:0] fetch_out_q;
  logic fetch_return;

  assign fetch_return = data_valid && data_ready && owner.signature;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_out_q <= '0;
    end else begin
      fetch_out_q <= fetch_out_q + (TargetWidth + 1)'(fetch_valid_q && fetch_ready) - (TargetWidth + 1)'(fetch_return);
    end
  end

  assign fetch_idle_o = (fetch_q == '0) && !fetch_valid_q && (fetch_out_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_valid_q <= '0;
      stored_q <= '0;
    end else begin
      if (clear_i) stored_valid_q <= '0;
      if (data_valid && owner_valid && owner.signature) begin
        stored_valid_q[owner.target] <= 1'b1;
        stored_q[owner.target] <= data.data[32*owner.lane+:32];
      end
    end
  end

  // reload and load
  logic load_cbuf_valid;
  fsn_cbuf_req_t load_cbuf;
  logic load_cbuf_ready;
  logic load_zbuf_valid;
  fsn_zbuf_req_t load_zbuf;
  logic load_zbuf_ready;
  logic load_idle;

  fsn_wout_load #(
      .CFG(CFG)
  ) u_load (
      .clk_i,
      .rst_ni,
      .reload_valid_i,
      .reload_i,
      .reload_ready_o,
      .reload_done_o,
      .pass_i,
      .rd_req_valid_o(load_rd_valid),
      .rd_req_o(load_rd),
      .rd_req_ready_i(load_rd_ready),
      .rd_data_valid_i(data_valid && owner_valid && !owner.signature),
      .rd_data_i(data),
      .rd_data_ready_o(load_data_ready),
      .cbuf_valid_o(load_cbuf_valid),
      .cbuf_o(load_cbuf),
      .cbuf_ready_i(load_cbuf_ready),
      .zbuf_valid_o(load_zbuf_valid),
      .zbuf_o(load_zbuf),
      .zbuf_ready_i(load_zbuf_ready),
      .idle_o(load_idle)
  );

  // The write-out reads and the reload writes take turns on each buffer port.
  // An offer that waits keeps the port, so the request stays stable.
  logic cbuf_hold_q;
  logic cbuf_hold_load_q;
  logic cbuf_last_load_q;
  logic cbuf_pick_load;
  logic zbuf_hold_q;
  logic zbuf_hold_load_q;
  logic zbuf_last_load_q;
  logic zbuf_pick_load;

  assign cbuf_pick_load = cbuf_hold_q ? cbuf_hold_load_q
      : (load_cbuf_valid && (!fill_cbuf_valid_i || !cbuf_last_load_q));
  assign cbuf_req_valid_o = cbuf_pick_load ? load_cbuf_valid : fill_cbuf_valid_i;
  assign cbuf_req_o = cbuf_pick_load ? load_cbuf : fill_cbuf_i;
  assign load_cbuf_ready = cbuf_pick_load && cbuf_req_ready_i;
  assign fill_cbuf_ready_o = !cbuf_pick_load && cbuf_req_ready_i;

  assign zbuf_pick_load = zbuf_hold_q ? zbuf_hold_load_q
      : (load_zbuf_valid && (!fill_zbuf_valid_i || !zbuf_last_load_q));
  assign zbuf_req_valid_o = zbuf_pick_load ? load_zbuf_valid : fill_zbuf_valid_i;
  assign zbuf_req_o = zbuf_pick_load ? load_zbuf : fill_zbuf_i;
  assign load_zbuf_ready = zbuf_pick_load && zbuf_req_ready_i;
  assign fill_zbuf_ready_o = !zbuf_pick_load && zbuf_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbuf_hold_q <= 1'b0;
      cbuf_hold_load_q <= 1'b0;
      cbuf_last_load_q <= 1'b0;
      zbuf_hold_q <= 1'b0;
      zbuf_hold_load_q <= 1'b0;
      zbuf_last_load_q <= 1'b0;
    end else begin
      cbuf_hold_q <= cbuf_req_valid_o && !cbuf_req_ready_i;
      cbuf_hold_load_q <= cbuf_pick_load;
      if (cbuf_req_valid_o && cbuf_req_ready_i) cbuf_last_load_q <= cbuf_pick_load;
      zbuf_hold_q <= zbuf_req_valid_o && !zbuf_req_ready_i;
      zbuf_hold_load_q <= zbuf_pick_load;
      if (zbuf_req_valid_o && zbuf_req_ready_i) zbuf_last_load_q <= zbuf_pick_load;
    end
  end

  assign stored_o = stored_valid_q[target_i];
  assign match_o  = stored_valid_q[target_i] && (stored_q[target_i] == crc_i);
  assign idle_o   = load_idle && !owner_valid;

  // entries are word aligned
  logic unused_fetch_addr;
  assign unused_fetch_addr = ^fetch_addr_q[1:0];

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid |-> owner_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_return |-> (fetch_out_q != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid && owner.signature |-> data.last);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cbuf_req_valid_o && !cbuf_req_ready_i |=> cbuf_req_valid_o && $stable(
      cbuf_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      zbuf_req_valid_o && !zbuf_req_ready_i |=> zbuf_req_valid_o && $stable(
      zbuf_req_o
  ));

endmodule
