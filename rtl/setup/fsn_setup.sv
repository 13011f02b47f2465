module fsn_setup
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type setup_t = logic,
    localparam int unsigned TILE_W = $clog2(CFG.tile_size)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic item_valid_i,
    input fsn_render_item_t item_i,
    output logic item_ready_o,
    input fsn_render_state_t [STATE_SETS-1:0] rstate_i,
    input fsn_ctrl_t ctrl_i,
    output logic setup_valid_o,
    output setup_t setup_o,
    input logic setup_ready_i,
    output fsn_status_t status_o
);

  import fsn_setup_pkg::*;

  // triangle context held beside the reciprocal
  typedef struct packed {
    fsn_ritem_e kind;
    fsn_tile_t tile;
    logic empty;
    logic [2:0][CoordW-1:0] edge_a;
    logic [2:0][CoordW-1:0] edge_b;
    logic [2:0][EDGE_W-1:0] edge_c;
    logic [2:0][CenterW-1:0] center;
    logic [TILE_W-1:0] box_x0;
    logic [TILE_W-1:0] box_y0;
    logic [TILE_W-1:0] box_x1;
    logic [TILE_W-1:0] box_y1;
    logic [OffsetW-1:0] corner_dx;
    logic [OffsetW-1:0] corner_dy;
    value_t depth0;
    logic [GradW-1:0] depth_nx;
    logic [GradW-1:0] depth_ny;
    logic flat;
    logic [5:0] area_bits;
    f32_t [2:0] inv_w;
    f32_t [2:0][1:0] bary;
    logic [2:0][31:0] handle;
    logic front_facing;
    slot_t slot;
    draw_id_t draw_id;
  } context_t;

  localparam int unsigned FrontStages = 7;
  localparam int unsigned BackStages = 7;
  localparam int unsigned RingDepth = 32;
  localparam int unsigned RingW = $clog2(RingDepth);

  // reset release
  logic started_q;
  logic abort;
  logic adv;

  assign abort = ctrl_i.abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // valid chain, every stage moves on adv
  logic [FrontStages-1:0] front_valid_q;
  logic [Digits-1:0] div_valid_q;
  logic [BackStages-1:0] back_valid_q;

  // input skid
  // Ready comes from a register, so that the rasterizer's ready does not pass through the
  // enable of every pipeline register on its way to the tile scheduler. An item that arrives
  // while the pipeline stalls waits in the skid register.
  logic skid_valid_q;
  fsn_render_item_t skid_item_q;
  fsn_render_item_t item;
  logic arrive;
  logic take;

  assign adv = !back_valid_q[BackStages-1] || setup_ready_i;
  assign item_ready_o = started_q && (!skid_valid_q || abort);
  assign arrive = item_valid_i && item_ready_o && !abort;
  assign take = adv && (skid_valid_q || arrive) && !abort;
  assign item = skid_valid_q ? skid_item_q : item_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else if (abort || adv) begin
      skid_valid_q <= 1'b0;
    end else if (arrive) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!skid_valid_q && item_valid_i) begin
      skid_item_q <= item_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_valid_q <= '0;
      div_valid_q   <= '0;
      back_valid_q  <= '0;
    end else if (abort) begin
      front_valid_q <= '0;
      div_valid_q <= '0;
      back_valid_q[BackStages-2:0] <= '0;
      if (adv) begin
        back_valid_q[BackStages-1] <= 1'b0;
      end
    end else if (adv) begin
      front_valid_q <= {front_valid_q[FrontStages-2:0], take};
      div_valid_q   <= {div_valid_q[Digits-2:0], front_valid_q[FrontStages-1]};
      back_valid_q  <= {back_valid_q[BackStages-2:0], div_valid_q[Digits-1]};
    end
  end

  // edges, area and depth gradient
  context_t front4_ctx;
  logic [NormW-1:0] area_norm;

  fsn_setup_edge #(
      .CFG(CFG),
      .context_t(context_t)
  ) u_edge (
      .clk_i    (clk_i),
      .en_i     (adv),
      .item_i   (item),
      .context_o(front4_ctx),
      .area_o   (area_norm)
  );

  // one reciprocal of the area per triangle
  logic [RecipW-1:0] recip;

  fsn_setup_div #(
      .DW(NormW),
      .DIGITS(Digits)
  ) u_div (
      .clk_i     (clk_i),
      .en_i      (adv),
      .divisor_i (area_norm),
      .quotient_o(recip)
  );

  // context ring, read one cycle ahead of the divider output
  logic [RingW-1:0] ring_wptr_q;
  logic [RingW-1:0] ring_raddr;
  context_t ring_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_wptr_q <= '0;
    end else if (adv) begin
      ring_wptr_q <= ring_wptr_q + 1'b1;
    end
  end

  // The context is written a stage ahead of the area's entry into the divider, so it is
  // read one entry further back.
  assign ring_raddr = ring_wptr_q + RingW'(adv) - RingW'(Digits + 1);

  fsn_ram_1r1w #(
      .WIDTH($bits(context_t)),
      .DEPTH(RingDepth),
      .LANES(1)
  ) u_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (adv),
      .waddr_i(ring_wptr_q),
      .wdata_i(front4_ctx),
      .wmask_i(1'b1),
      .re_i   (1'b1),
      .raddr_i(ring_raddr),
      .rdata_o(ring_rdata)
  );

  // reciprocal-based depth and perspective planes
  setup_t back5_out;

  fsn_setup_plane #(
      .context_t(context_t),
      .setup_t  (setup_t)
  ) u_plane (
      .clk_i    (clk_i),
      .en_i     (adv),
      .context_i(ring_rdata),
      .recip_i  (recip),
      .setup_o  (back5_out)
  );

  assign setup_valid_o = back_valid_q[BackStages-1];
  assign setup_o = back5_out;
  assign status_o = '{
          idle: !skid_valid_q && !(|front_valid_q) && !(|div_valid_q) && !(|back_valid_q),
          default: '0
      };

  logic unused_inputs;
  assign unused_inputs = ^{rstate_i, ctrl_i};

  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_valid_o && !setup_ready_i && !ctrl_i.abort
                   |=> setup_valid_o && $stable(
      setup_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !started_q |-> !item_ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive && !adv |=> skid_valid_q && skid_item_q == $past(
      item_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q && !adv && !abort |=> skid_valid_q &&
                   $stable(
      skid_item_q
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_valid_o && setup_o.kind == RITEM_TRIANGLE &&
                   !setup_o.empty |-> setup_o.box_x0 <= setup_o.box_x1 && setup_o.box_y0 <= setup_o.box_y1);

endmodule
