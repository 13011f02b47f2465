module fsn_qord_lane
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type return_t = logic,
    parameter type quad_t = logic,
    parameter type raster_beat_t = logic,
    parameter type early_quad_t = logic,
    parameter type retire_t = logic,
    parameter type zs_req_t = logic,
    parameter type zs_rsp_t = logic,
    parameter int unsigned LANE = 0,
    localparam int unsigned RTS = CFG.render_targets,
    localparam int unsigned TILE_W = $clog2(CFG.tile_size),
    localparam int unsigned TAG_IDX_W = $clog2(CFG.tags),
    localparam int unsigned BankBits = $clog2(CFG.lanes),
    localparam int unsigned PosWidth = 2 * (TILE_W - 1) - BankBits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic tick_i,

    // early stage
    input logic alloc_valid_i,
    input quad_t alloc_quad_i,
    input raster_beat_t alloc_beat_i,
    input logic alloc_early_ok_i,
    input fsn_draw_flags_t alloc_flags_i,
    output logic alloc_ready_o,
    input logic clear_valid_i,
    output logic clear_ready_o,

    // depth unit
    output logic zs_req_valid_o,
    output zs_req_t zs_req_o,
    input logic zs_req_ready_i,
    input logic zs_rsp_valid_i,
    input zs_rsp_t zs_rsp_i,
    output logic zs_rsp_ready_o,

    // dispatch, return, retirement
    output logic early_valid_o,
    output early_quad_t early_o,
    input logic early_ready_i,
    input logic ret_valid_i,
    input return_t ret_i,
    output logic ret_ready_o,
    output logic retire_valid_o,
    output retire_t retire_o,
    input logic retire_ready_i,

    // bookkeeping
    output logic [1:0][1:0] done_o,
    output logic lost_o,
    output logic [1:0] err_valid_o,
    output fsn_err_t [1:0] err_o,
    input logic [1:0] err_ready_i,
    output logic dispatched_o,
    output logic killed_o,
    output logic retired_o,
    output logic idle_o
);

  localparam int unsigned LaneTags = CFG.tags / CFG.lanes;
  localparam int unsigned LocalWidth = $clog2(LaneTags);
  localparam int unsigned Positions = 2 ** PosWidth;
  localparam int unsigned AgeLost = 5;
  localparam int unsigned ReadDepth = 3;
  localparam int unsigned PendDepth = 6;
  localparam int unsigned RetireDepth = 4;
  localparam int unsigned ErrDepth = 2;
  localparam int unsigned OutstandingWidth = 4;

  typedef logic [LocalWidth-1:0] local_t;
  typedef logic [PosWidth-1:0] pos_t;

  typedef enum logic [2:0] {
    TAG_FREE   = 3'd0,
    TAG_ALLOC  = 3'd1,
    TAG_WAIT   = 3'd2,
    TAG_BACK   = 3'd3,
    TAG_ISSUED = 3'd4
  } tag_state_e;

  typedef struct packed {
    logic   valid;
    local_t tag;
  } tail_t;

  typedef logic [LocalWidth:0] count_t;

  // waits for the depth unit's early answer
  typedef struct packed {
    local_t tag;
    logic late;
    logic buffer;
    logic [TILE_W-2:0] quad_x;
    logic [TILE_W-2:0] quad_y;
    logic [QUAD_POS_W-1:0] abs_x;
    logic [QUAD_POS_W-1:0] abs_y;
    coverage_t coverage;
    fsn_pixel_interp_t [3:0] interp;
    logic [2:0][31:0] handle;
    logic front_facing;
    draw_id_t draw_id;
    slot_t slot;
    fsn_draw_flags_t flags;
    logic loosen;
  } pending_t;

  typedef struct packed {
    coverage_t coverage;
    slot_t slot;
    logic front_facing;
    fsn_draw_flags_t flags;
    logic [TILE_W-2:0] quad_x;
    logic [TILE_W-2:0] quad_y;
    logic loosen;
  } context_t;

  typedef struct packed {
    f16_t [RTS-1:0][3:0][3:0] color;
    coverage_t keep;
    f32_t [3:0] depth;
    logic depth_valid;
  } payload_t;

  typedef struct packed {
    local_t tag;
    logic late;
    logic buffer;
    pos_t pos;
    context_t ctx;
    payload_t payload;
  } issue_t;

  typedef struct packed {
    logic late;
    retire_t quad;
  } retiring_t;

  function automatic logic [TAG_IDX_W-1:0] tag_index(local_t index);
    return TAG_IDX_W'((32'(index) << BankBits) | LANE);
  endfunction

  // tag table
  tag_state_e [LaneTags-1:0] state_q;
  logic [LaneTags-1:0][TAG_GEN_W-1:0] gen_q;
  logic [LaneTags-1:0] head_q;
  logic [LaneTags-1:0] late_q;

  logic [LaneTags-1:0] buffer_q;
  pos_t [LaneTags-1:0] pos_q;
  local_t [LaneTags-1:0] succ_q;
  logic [LaneTags-1:0][2:0] age_q;
  tail_t [1:0][Positions-1:0] tail_q;
  count_t [1:0][Positions-1:0] pending_q;

  logic [LaneTags-1:0] free_vec;
  logic [LaneTags-1:0] ready_vec;
  logic [LaneTags-1:0] lost_vec;
  local_t free_tag;
  local_t high_tag;
  logic free_two;
  logic late_tag_ok;
  logic early_tag;
  local_t disp_tag;
  logic free_any;

  // early stage
  pos_t alloc_pos;
  logic [TILE_POS_W+TILE_W-2:0] abs_x;
  logic [TILE_POS_W+TILE_W-2:0] abs_y;
  pos_t link_pos;
  tail_t link_tail;
  logic link_fire;
  logic alloc_late;
  logic alloc_fire;
  logic clear_fire;
  logic pend_in_ready;
  logic pend_valid;
  pending_t pend_in;
  pending_t pend;
  logic pend_pop;

  // op register towards the depth unit
  logic op_load;
  logic op_free;
  zs_req_t op_next;
  logic op_valid_q;
  zs_req_t op_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic zs_rsp_fire;

  // early answer and dispatch
  logic early_rsp;
  logic answer_valid;
  zs_rsp_t answer;
  logic answer_in_ready;
  logic early_take;
  logic early_kill;
  logic early_free;
  logic early_valid_q;
  early_quad_t early_q;
  context_t ctx_in;

  // return
  logic [LocalWidth-1:0] ret_local;
  logic ret_lane_ok;
  fsn_err_code_e ret_code;
  logic ret_fire;
  logic ret_accept;
  logic ret_err_ready;
  payload_t ret_payload;

  // retirement
  logic select_ok;
  logic [LaneTags-1:0] select_gnt;
  logic select_fire;
  local_t select_tag;
  logic read_valid_q;
  local_t read_tag_q;
  logic read_in_ready;
  logic [$clog2(ReadDepth+1)-1:0] read_count;
  logic issue_valid;
  issue_t issue;
  issue_t issue_in;
  context_t read_ctx;
  payload_t read_payload;
  logic issue_fire;
  logic issue_needs_op;
  logic issue_undeclared;
  logic issue_err_ready;
  logic chain_step;
  logic chain_last;
  coverage_t issue_keep;
  logic retiring_in_ready;
  logic retiring_push;
  retiring_t retiring_in;
  logic retiring_valid;
  retiring_t retiring;
  logic retiring_pop;
  logic retire_rsp;
  logic retire_load;
  logic retire_valid_q;
  retire_t retire_q;
  logic reclaim;
  logic pending_inc;
  logic pending_dec;
  logic live_q;
  logic unused_inputs;
  logic pipe_empty;

  assign unused_inputs = ^{alloc_beat_i, pend, abs_x, abs_y, answer.retire};

  // free tags, the lowest for a late quad at the early stage and the highest for an early
  // quad at dispatch, so a culled early quad never holds a tag
  always_comb begin
    free_any = 1'b0;
    free_tag = '0;
    for (int i = LaneTags - 1; i >= 0; i--) begin
      if (state_q[i] == TAG_FREE) begin
        free_any = 1'b1;
        free_tag = local_t'(i);
      end
    end
    high_tag = '0;
    for (int i = 0; i < LaneTags; i++) begin
      if (state_q[i] == TAG_FREE) begin
        high_tag = local_t'(i);
      end
    end
  end

  assign free_two = free_any && (high_tag != free_tag);

  for (genvar t = 0; t < LaneTags; t++) begin : g_vec
    assign free_vec[t]  = (state_q[t] == TAG_FREE);
    assign ready_vec[t] = (state_q[t] == TAG_BACK) && head_q[t];
    assign lost_vec[t]  = (state_q[t] == TAG_WAIT) && (age_q[t] >= 3'(AgeLost));
  end

  assign lost_o = |lost_vec;

  // early stage: depth mode, tag and chain
  if (BankBits == 0) begin : g_one_bank
    assign alloc_pos = {alloc_quad_i.quad_y, alloc_quad_i.quad_x};
  end else begin : g_banks
    assign alloc_pos = {
      alloc_quad_i.quad_y[TILE_W-2:BankBits/2], alloc_quad_i.quad_x[TILE_W-2:BankBits/2]
    };
  end

  assign abs_x = {alloc_beat_i.tile.tile_x, alloc_quad_i.quad_x};
  assign abs_y = {alloc_beat_i.tile.tile_y, alloc_quad_i.quad_y};

  // late for shader depth or discard, or while a late quad is pending here
  assign alloc_late = !alloc_early_ok_i || (pending_q[alloc_beat_i.tile.buffer][alloc_pos] != '0);

  assign op_free = !op_valid_q || zs_req_ready_i;
  assign late_tag_ok = early_tag ? free_two : free_any;
  assign alloc_ready_o = (!alloc_late || late_tag_ok) && pend_in_ready && op_free &&
      !issue_needs_op && !abort_i && (outstanding_q != '1);
  assign clear_ready_o = op_free && !issue_needs_op && !abort_i && (outstanding_q != '1);
  assign alloc_fire = alloc_valid_i && alloc_ready_o;
  assign clear_fire = clear_valid_i && clear_ready_o;

  always_comb begin
    pend_in = '0;
    pend_in.tag = free_tag;
    pend_in.late = alloc_late;
    pend_in.buffer = alloc_beat_i.tile.buffer;
    pend_in.quad_x = alloc_quad_i.quad_x;
    pend_in.quad_y = alloc_quad_i.quad_y;
    pend_in.abs_x = abs_x[QUAD_POS_W-1:0];
    pend_in.abs_y = abs_y[QUAD_POS_W-1:0];
    pend_in.coverage = alloc_quad_i.coverage;
    pend_in.interp = alloc_quad_i.interp;
    pend_in.handle = alloc_beat_i.handle;
    pend_in.front_facing = alloc_beat_i.front_facing;
    pend_in.draw_id = alloc_beat_i.draw_id;
    pend_in.slot = alloc_beat_i.slot;
    pend_in.flags = alloc_flags_i;
    pend_in.loosen = alloc_beat_i.hiz_loosen;
  end

  // deep enough for the round trip through the depth unit at one quad per cycle
  fsn_fifo #(
      .data_t(pending_t),
      .DEPTH (PendDepth)
  ) u_pending (
      .clk_i,
      .rst_ni,
      .in_valid_i(alloc_fire),
      .in_ready_o(pend_in_ready),
      .in_data_i(pend_in),
      .out_valid_o(pend_valid),
      .out_ready_i(pend_pop),
      .out_data_o(pend),
      .count_o(),
      .full_o(),
      .empty_o()
  );

  // op register, retirement first so a position's late update precedes its next early test
  always_comb begin
    op_next = '0;
    op_load = 1'b0;
    if (issue_fire && issue_needs_op) begin
      op_load = 1'b1;
      op_next.op = ZS_RETIRE;
      op_next.tag = {gen_q[issue.tag], tag_index(issue.tag)};
      op_next.buffer = issue.buffer;
      op_next.quad_x = issue.ctx.quad_x;
      op_next.quad_y = issue.ctx.quad_y;
      op_next.coverage = issue.ctx.coverage & issue_keep;
      op_next.shader_depth = issue.payload.depth;
      op_next.shader_depth_valid = issue.ctx.flags.shader_depth && issue.payload.depth_valid;
      op_next.front_facing = issue.ctx.front_facing;
      op_next.slot = issue.ctx.slot;
      op_next.hiz_loosen = issue.ctx.loosen;
    end else if (clear_fire) begin
      op_load = 1'b1;
      op_next.op = ZS_CLEAR;
      op_next.buffer = alloc_beat_i.tile.buffer;
      op_next.reload = alloc_beat_i.tile.reload;
    end else if (alloc_fire) begin
      op_load = 1'b1;
      op_next.op = alloc_late ? ZS_STORE : ZS_EARLY;
      op_next.tag = alloc_late ? {gen_q[free_tag], tag_index(free_tag)} : '0;
      op_next.buffer = alloc_beat_i.tile.buffer;
      op_next.quad_x = alloc_quad_i.quad_x;
      op_next.quad_y = alloc_quad_i.quad_y;
      op_next.coverage = alloc_quad_i.coverage;
      op_next.depth = alloc_quad_i.depth;
      op_next.front_facing = alloc_beat_i.front_facing;
      op_next.slot = alloc_beat_i.slot;
      op_next.hiz_loosen = !alloc_late && alloc_beat_i.hiz_loosen;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      if (op_free) begin
        op_valid_q <= op_load;
      end
      outstanding_q <= outstanding_q +
          OutstandingWidth'(op_valid_q && zs_req_ready_i && (op_q.op != ZS_CLEAR)) -
          OutstandingWidth'(zs_rsp_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_free && op_load) begin
      op_q <= op_next;
    end
  end

  assign zs_req_valid_o = op_valid_q;
  assign zs_req_o = op_q;

  // early answers are always taken, so retirement answers never wait behind a quad that
  // waits for a tag
  assign early_rsp = zs_rsp_valid_i && live_q && !zs_rsp_i.retire;

  fsn_fifo #(
      .data_t(zs_rsp_t),
      .DEPTH (PendDepth)
  ) u_answer (
      .clk_i,
      .rst_ni,
      .in_valid_i(early_rsp),
      .in_ready_o(answer_in_ready),
      .in_data_i(zs_rsp_i),
      .out_valid_o(answer_valid),
      .out_ready_i(early_take),
      .out_data_o(answer),
      .count_o(),
      .full_o(),
      .empty_o()
  );

  // dispatch, or kill when no sample passed
  assign early_free = !early_valid_q || early_ready_i;
  assign early_kill = !pend.late && (answer.pass == '0);
  assign early_take = answer_valid && (abort_i || early_kill || (early_free && (pend.late || free_any)));
  assign early_tag = early_take && !abort_i && !early_kill && !pend.late;
  assign disp_tag = pend.late ? pend.tag : high_tag;
  assign pend_pop = early_take;

  assign ctx_in = '{
          coverage: answer.pass,
          slot: pend.slot,
          front_facing: pend.front_facing,
          flags: pend.flags,
          quad_x: pend.quad_x,
          quad_y: pend.quad_y,
          loosen: pend.loosen
      };

  // quads join their position's chain at dispatch, in rasterization order
  if (BankBits == 0) begin : g_link_one
    assign link_pos = {pend.quad_y, pend.quad_x};
  end else begin : g_link_banks
    assign link_pos = {pend.quad_y[TILE_W-2:BankBits/2], pend.quad_x[TILE_W-2:BankBits/2]};
  end

  assign link_fire = early_take && !abort_i && !early_kill;

  // a retirement that empties the position in this cycle hands it over at once
  always_comb begin
    link_tail = tail_q[pend.buffer][link_pos];
    if (chain_step && chain_last && (issue.buffer == pend.buffer) && (issue.pos == link_pos)) begin
      link_tail.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_valid_q <= 1'b0;
    end else if (early_free) begin
      early_valid_q <= early_take && !abort_i && !early_kill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (early_free && early_take) begin
      early_q.tag <= {gen_q[disp_tag], tag_index(disp_tag)};
      early_q.quad_x <= pend.abs_x;
      early_q.quad_y <= pend.abs_y;
      early_q.coverage <= answer.pass;
      early_q.interp <= pend.interp;
      early_q.handle <= pend.handle;
      early_q.front_facing <= pend.front_facing;
      early_q.draw_id <= pend.draw_id;
    end
  end

  assign early_valid_o = early_valid_q;
  assign early_o = early_q;

  fsn_ram_1r1w #(
      .WIDTH($bits(context_t)),
      .DEPTH(LaneTags)
  ) u_context (
      .clk_i,
      .rst_ni,
      .we_i(link_fire),
      .waddr_i(disp_tag),
      .wdata_i(ctx_in),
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
    end else if (state_q[ret_local] == TAG_FREE) begin
      ret_code = ERR_TAG_UNKNOWN;
    end else if (gen_q[ret_local] != ret_i.tag.gen) begin
      ret_code = ERR_TAG_GENERATION;
    end else if (state_q[ret_local] == TAG_ALLOC) begin
      ret_code = ERR_TAG_UNKNOWN;
    end else if (state_q[ret_local] != TAG_WAIT) begin
      ret_code = ERR_TAG_DUPLICATE;
    end else begin
      ret_code = ERR_NONE;
    end
  end

  assign ret_ready_o = live_q && ret_err_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end
  assign ret_fire = ret_valid_i && ret_ready_o;
  assign ret_accept = ret_fire && (ret_code == ERR_NONE);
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
      .out_valid_o(err_valid_o[0]),
      .out_ready_i(err_ready_i[0]),
      .out_data_o(err_o[0]),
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
      .req_i  (ready_vec),
      .ready_i(select_ok),
      .hold_i (1'b0),
      .gnt_o  (select_gnt)
  );

  always_comb begin
    select_tag = '0;
    for (int i = 0; i < LaneTags; i++) begin
      if (select_gnt[i]) begin
        select_tag = local_t'(i);
      end
    end
  end

  assign select_fire = select_ok && (ready_vec != '0);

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

  assign issue_in = '{
          tag: read_tag_q,
          late: late_q[read_tag_q],

          buffer: buffer_q[read_tag_q],
          pos: pos_q[read_tag_q],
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
      .out_valid_o(issue_valid),
      .out_ready_i(issue_fire || (issue_valid && abort_i)),
      .out_data_o(issue),
      .count_o(read_count),
      .full_o(),
      .empty_o()
  );

  // the keep mask and depth count only where the draw declared them
  assign issue_keep = issue.ctx.flags.may_discard ? issue.payload.keep : '1;
  assign issue_undeclared =
      ((!issue.ctx.flags.may_discard && ((~issue.payload.keep & issue.ctx.coverage) != '0)) ||
       (!issue.ctx.flags.shader_depth && issue.payload.depth_valid));
  assign issue_needs_op = issue_valid && !abort_i && issue.late &&
      retiring_in_ready && issue_err_ready && op_free;

  always_comb begin
    issue_fire = 1'b0;
    if (issue_valid && !abort_i) begin
      if (issue.late) begin
        issue_fire = retiring_in_ready && issue_err_ready && op_free;
      end else begin
        issue_fire = retiring_in_ready && issue_err_ready;
      end
    end
  end

  assign chain_step = issue_fire;
  assign chain_last = tail_q[issue.buffer][issue.pos].valid &&
      (tail_q[issue.buffer][issue.pos].tag == issue.tag);

  fsn_fifo #(
      .data_t(fsn_err_t),
      .DEPTH (ErrDepth)
  ) u_issue_err (
      .clk_i,
      .rst_ni,
      .in_valid_i(issue_fire && issue_undeclared),
      .in_ready_o(issue_err_ready),
      .in_data_i(
      '{
          code: ERR_UNDECLARED,
          abort: 1'b0,
          info: ADDR_W'({8'(LANE), gen_q[issue.tag], tag_index(issue.tag)})
      }
      ),
      .out_valid_o(err_valid_o[1]),
      .out_ready_i(err_ready_i[1]),
      .out_data_o(err_o[1]),
      .count_o(),
      .full_o(),
      .empty_o()
  );

  // retirements leave in issue order, late ones with the depth unit's pass mask
  assign retiring_push = issue_fire;
  assign retiring_in = '{
          late: issue.late,
          quad: '{
              buffer: issue.buffer,
              quad_x: issue.ctx.quad_x,
              quad_y: issue.ctx.quad_y,
              mask: issue.ctx.coverage & issue_keep,
              slot: issue.ctx.slot,
              color: issue.payload.color
          }
      };

  fsn_fifo #(
      .data_t(retiring_t),
      .DEPTH (RetireDepth)
  ) u_retiring (
      .clk_i,
      .rst_ni,
      .in_valid_i(retiring_push),
      .in_ready_o(retiring_in_ready),
      .in_data_i(retiring_in),
      .out_valid_o(retiring_valid),
      .out_ready_i(retiring_pop),
      .out_data_o(retiring),
      .count_o(),
      .full_o(),
      .empty_o()
  );

  assign retire_rsp = zs_rsp_valid_i && live_q && zs_rsp_i.retire;
  assign retire_load = !retire_valid_q || retire_ready_i;
  assign retiring_pop = retiring_valid && (!retiring.late || retire_rsp) &&
      (retire_load || abort_i);
  assign zs_rsp_ready_o = live_q && (zs_rsp_i.retire ? (retiring_pop && retiring.late) : 1'b1);
  assign zs_rsp_fire = zs_rsp_valid_i && zs_rsp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
    end else if (retire_load) begin
      retire_valid_q <= retiring_pop && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_load && retiring_pop) begin
      retire_q <= retiring.quad;
      if (retiring.late) begin
        retire_q.mask <= zs_rsp_i.pass;
      end
    end
  end

  assign retire_valid_o = retire_valid_q;
  assign retire_o = retire_q;

  // tag table updates
  // a quad already offered to dispatch keeps its tag until it is taken, so the
  // reclaim waits for it rather than withdraw the offer
  assign pipe_empty = !op_valid_q && (outstanding_q == '0) && !pend_valid && !read_valid_q &&
      !issue_valid && !retiring_valid && !early_valid_q;
  assign reclaim = abort_i && pipe_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: TAG_FREE};
      gen_q <= '0;
      head_q <= '0;
      late_q <= '0;

      age_q <= '0;
      tail_q <= '0;
      pending_q <= '0;
    end else if (reclaim) begin
      // every live tag moves to a new generation, so its late return reads as unknown
      for (int t = 0; t < LaneTags; t++) begin
        if (state_q[t] != TAG_FREE) begin
          state_q[t] <= TAG_FREE;
          gen_q[t]   <= gen_q[t] + 1'b1;
        end
      end
      head_q <= '0;
      tail_q <= '0;
      pending_q <= '0;
    end else begin
      for (int t = 0; t < LaneTags; t++) begin
        if (tick_i && (state_q[t] == TAG_WAIT) && (age_q[t] != '1)) begin
          age_q[t] <= age_q[t] + 1'b1;
        end
      end

      if (select_fire) begin
        state_q[select_tag] <= TAG_ISSUED;
      end

      if (ret_accept) begin
        state_q[ret_local] <= TAG_BACK;
      end

      // a culled quad was never seen by the shader, so it leaves with its generation
      if (link_fire) begin
        state_q[disp_tag] <= TAG_WAIT;
        late_q[disp_tag]  <= pend.late;
        age_q[disp_tag]   <= '0;
      end

      if (pending_dec) begin
        pending_q[issue.buffer][issue.pos] <= pending_q[issue.buffer][issue.pos] - 1'b1;
      end
      if (pending_inc) begin
        pending_q[alloc_beat_i.tile.buffer][alloc_pos] <= pending_q[alloc_beat_i.tile.buffer][alloc_pos] + 1'b1;
      end
      if (pending_inc && pending_dec && (alloc_beat_i.tile.buffer == issue.buffer) &&
          (alloc_pos == issue.pos)) begin
        pending_q[issue.buffer][issue.pos] <= pending_q[issue.buffer][issue.pos];
      end

      if (chain_step) begin
        state_q[issue.tag] <= TAG_FREE;
        gen_q[issue.tag]   <= gen_q[issue.tag] + 1'b1;
        head_q[issue.tag]  <= 1'b0;
        if (chain_last) begin
          tail_q[issue.buffer][issue.pos].valid <= 1'b0;
        end else begin
          head_q[succ_q[issue.tag]] <= 1'b1;
        end
      end

      if (alloc_fire && alloc_late) begin
        state_q[free_tag] <= TAG_ALLOC;
      end

      if (link_fire) begin
        head_q[disp_tag] <= !link_tail.valid;
        tail_q[pend.buffer][link_pos] <= '{valid: 1'b1, tag: disp_tag};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_fire) begin
      buffer_q[disp_tag] <= pend.buffer;
      pos_q[disp_tag] <= link_pos;
      if (link_tail.valid) begin
        succ_q[link_tail.tag] <= disp_tag;
      end
    end
  end

  assign pending_inc = alloc_fire && alloc_late;
  assign pending_dec = chain_step && issue.late;

  // bookkeeping
  always_comb begin
    done_o = '0;
    if (early_take && !abort_i && early_kill) begin
      done_o[pend.buffer] = 2'd1;
    end
    if (retire_valid_q && retire_ready_i) begin
      done_o[retire_q.buffer] = done_o[retire_q.buffer] + 2'd1;
    end
  end

  assign dispatched_o = early_valid_q && early_ready_i;
  assign killed_o = early_take && !abort_i && early_kill;
  assign retired_o = retire_valid_q && retire_ready_i;
  assign idle_o = pipe_empty && (free_vec == '1) && !early_valid_q && !retire_valid_q &&
      !err_valid_o[0] && !err_valid_o[1];

  // at most one oldest quad per position, and a free tag sits in no chain
  function automatic logic heads_unique();
    for (int a = 0; a < LaneTags; a++) begin
      for (int b = a + 1; b < LaneTags; b++) begin
        if ((state_q[a] != TAG_FREE) && (state_q[b] != TAG_FREE) && head_q[a] && head_q[b] &&
            (buffer_q[a] == buffer_q[b]) && (pos_q[a] == pos_q[b])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) heads_unique());
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_vec & head_q) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_q |-> read_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   link_fire |-> state_q[disp_tag] == (pend.late ? TAG_ALLOC : TAG_FREE));
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_rsp |-> answer_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_valid |-> pend_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   answer_valid && pend.late |-> answer.tag == {gen_q[pend.tag], tag_index(
      pend.tag
  )});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   zs_rsp_valid_i && zs_rsp_i.retire |-> retiring_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid && !abort_i |-> state_q[issue.tag] == TAG_ISSUED);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   select_fire |-> state_q[select_tag] == TAG_BACK && head_q[select_tag]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_fire |-> alloc_quad_i.coverage != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q != '1);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   zs_req_valid_o && (zs_req_o.op inside {ZS_STORE, ZS_CLEAR}) |->
                   !zs_req_o.hiz_loosen);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   early_valid_o && !early_ready_i |=> early_valid_o && $stable(
      early_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retire_valid_o && !retire_ready_i |=> retire_valid_o && $stable(
      retire_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   zs_req_valid_o && !zs_req_ready_i |=> zs_req_valid_o && $stable(
      zs_req_o
  ));

endmodule
