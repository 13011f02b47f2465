module fsn_qord_reorder
  import fsn_pkg::*;
  import fsn_qord_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type return_t = logic,
    parameter type context_t = logic,
    parameter type payload_t = logic,
    parameter type issue_t = logic,
    parameter int unsigned LANE = 0,
    localparam int unsigned LaneTags = CFG.tags / CFG.lanes,
    localparam int unsigned LocalWidth = $clog2(LaneTags),
    localparam int unsigned TileW = $clog2(CFG.tile_size),
    localparam int unsigned PosWidth = 2 * (TileW - 1) - $clog2(CFG.lanes)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic live_i,

    // tag table
    input tag_state_e [LaneTags-1:0] state_i,
    input logic [LaneTags-1:0][TAG_GEN_W-1:0] gen_i,
    input logic [LaneTags-1:0] late_i,
    input logic [LaneTags-1:0] buffer_i,
    input logic [LaneTags-1:0][PosWidth-1:0] pos_i,
    input logic [LaneTags-1:0] ready_i,
    output logic select_o,
    output logic [LocalWidth-1:0] select_tag_o,
    output logic ret_accept_o,
    output logic [LocalWidth-1:0] ret_tag_o,

    // context of a quad at dispatch
    input logic ctx_valid_i,
    input logic [LocalWidth-1:0] ctx_tag_i,
    input context_t ctx_i,

    input logic ret_valid_i,
    input return_t ret_i,
    output logic ret_ready_o,
    output logic err_valid_o,
    output fsn_err_t err_o,
    input logic err_ready_i,

    // oldest returned quads, in selection order
    output logic   issue_valid_o,
    output issue_t issue_o,
    input  logic   issue_ready_i,
    output logic   read_valid_o
);

  localparam int unsigned TAG_IDX_W = $clog2(CFG.tags);
  localparam int unsigned BankBits = $clog2(CFG.lanes);
  localparam int unsigned ReadDepth = 3;
  localparam int unsigned ErrDepth = 2;

  typedef logic [LocalWidth-1:0] local_t;

  local_t ret_local;
  logic ret_lane_ok;
  fsn_err_code_e ret_code;
  logic ret_fire;
  logic ret_accept;
  logic ret_err_ready;
  payload_t ret_payload;
  logic select_ok;
  logic [LaneTags-1:0] select_gnt;
  logic select_fire;
  local_t select_tag;
  logic read_valid_q;
  local_t read_tag_q;
  logic read_in_ready;
  logic [$clog2(ReadDepth+1)-1:0] read_count;
  issue_t issue_in;
  context_t read_ctx;
  payload_t read_payload;

  fsn_ram_1r1w #(
      .WIDTH($bits(context_t)),
      .DEPTH(LaneTags)
  ) u_context (
      .clk_i,
      .rst_ni,
      .we_i(ctx_valid_i),
      .waddr_i(ctx_tag_i),
      .wdata_i(ctx_i),
      .wmask_i(1'b1),
      .re_i(select_fire),
      .raddr_i(select_tag),
      .rdata_o(read_ctx)
  );

  // returns: lane, state, generation, then the reorder storage
  if (BankBits == 0) begin : g_ret_one
    assign ret_local   = ret_i.tag.idx;
    assign ret_lane_ok = 1'b1;
  end else begin : g_ret_banks
    assign ret_local   = ret_i.tag.idx[TAG_IDX_W-1:BankBits];
    assign ret_lane_ok = (ret_i.tag.idx[BankBits-1:0] == BankBits'(LANE));
  end

  always_comb begin
    if (!ret_lane_ok) begin
      ret_code = ERR_TAG_LANE;
    end else if (state_i[ret_local] == TAG_FREE) begin
      ret_code = ERR_TAG_UNKNOWN;
    end else if (gen_i[ret_local] != ret_i.tag.gen) begin
      ret_code = ERR_TAG_GENERATION;
    end else if (state_i[ret_local] == TAG_ALLOC) begin
      ret_code = ERR_TAG_UNKNOWN;
    end else if (state_i[ret_local] != TAG_WAIT) begin
      ret_code = ERR_TAG_DUPLICATE;
    end else begin
      ret_code = ERR_NONE;
    end
  end

  assign ret_ready_o = live_i && ret_err_ready;
  assign ret_fire = ret_valid_i && ret_ready_o;
  assign ret_accept = ret_fire && (ret_code == ERR_NONE);
  assign ret_accept_o = ret_accept;
  assign ret_tag_o = ret_local;
  assign ret_payload = '{
          color: ret_i.color,
          keep: ret_i.keep,
          depth: ret_i.depth,
          depth_valid: ret_i.depth_valid
      };

  fsn_fifo #(
      .data_t(fsn_err_t),
      .DEPTH (ErrDepth)
  ) u_ret_err (
      .clk_i,
      .rst_ni,
      .in_valid_i(ret_fire && (ret_code != ERR_NONE)),
      .in_ready_o(ret_err_ready),
      .in_data_i('{code: ret_code, abort: 1'b0, info: ADDR_W'({8'(LANE), ret_i.tag})}),
      .out_valid_o(err_valid_o),
      .out_ready_i(err_ready_i),
      .out_data_o(err_o),
      .count_o(),
      .full_o(),
      .empty_o()
  );

  fsn_ram_1r1w #(
      .WIDTH($bits(payload_t)),
      .DEPTH(LaneTags)
  ) u_reorder (
      .clk_i,
      .rst_ni,
      .we_i(ret_accept),
      .waddr_i(ret_local),
      .wdata_i(ret_payload),
      .wmask_i(1'b1),
      .re_i(select_fire),
      .raddr_i(select_tag),
      .rdata_o(read_payload)
  );

  // retirement: the oldest quad of a position once it has returned
  assign select_ok = !abort_i && ((32'(read_count) + 32'(read_valid_q)) < ReadDepth);

  fsn_rr_arb #(
      .N(LaneTags)
  ) u_select (
      .clk_i,
      .rst_ni,
      .req_i  (ready_i),
      .ready_i(select_ok),
      .hold_i (1'b0),
      .gnt_o  (select_gnt)
  );

  // the grant is one-hot, so its index is an OR of the granted positions
  always_comb begin
    select_tag = '0;
    for (int i = 0; i < LaneTags; i++) begin
      select_tag |= select_gnt[i] ? local_t'(i) : '0;
    end
  end

  assign select_fire = select_ok && (ready_i != '0);
  assign select_o = select_fire;
  assign select_tag_o = select_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= select_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_fire) begin
      read_tag_q <= select_tag;
    end
  end

  assign read_valid_o = read_valid_q;
  assign issue_in = '{
          tag: read_tag_q,
          late: late_i[read_tag_q],
          buffer: buffer_i[read_tag_q],
          pos: pos_i[read_tag_q],
          ctx: read_ctx,
          payload: read_payload
      };

  fsn_fifo #(
      .data_t(issue_t),
      .DEPTH (ReadDepth)
  ) u_read (
      .clk_i,
      .rst_ni,
      .in_valid_i(read_valid_q),
      .in_ready_o(read_in_ready),
      .in_data_i(issue_in),
      .out_valid_o(issue_valid_o),
      .out_ready_i(issue_ready_i),
      .out_data_o(issue_o),
      .count_o(read_count),
      .full_o(),
      .empty_o()
  );

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_q |-> read_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(select_gnt));

endmodule
