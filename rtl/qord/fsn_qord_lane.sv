module fsn_qord_lane
  import fsn_pkg::*;
  import fsn_qord_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type return_t = logic,
    parameter type quad_t = logic,
    parameter type raster_beat_t = logic,
    parameter type early_quad_t = logic,
    parameter type retire_t = logic,
    parameter type zs_req_t = logic,
    parameter type zs_rsp_t = logic,
    parameter type tag_t = logic,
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
    input logic dispatched_valid_i,
    input tag_t dispatched_tag_i,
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
    output logic killed_o,
    output logic retired_o,
    output logic idle_o
);

  localparam int unsigned LaneTags = CFG.tags / CFG.lanes;
  localparam int unsigned LocalWidth = $clog2(LaneTags);
  localparam int unsigned PendDepth = PEND_DEPTH;
  localparam int unsigned HoldDepth = HOLD_DEPTH;
  localparam int unsigned RetireDepth = 4;
  localparam int unsigned ErrDepth = 2;
  localparam int unsigned OutstandingWidth = 4;

  typedef logic [LocalWidth-1:0] local_t;
  typedef logic [PosWidth-1:0] pos_t;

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

  // More than one bit set, counted in bytes and then across them, so that the test is not one
  // chain through every tag. It decides whether a late quad may take a tag at the early stage.
  localparam int unsigned TagBytes = (LaneTags + 7) / 8;

  function automatic logic several(logic [LaneTags-1:0] vec);
    logic [TagBytes*8-1:0] padded;
    logic [TagBytes-1:0] any;
    logic [TagBytes-1:0] two;
    logic seen;
    logic result;
    padded = (TagBytes * 8)'(vec);
    for (int g = 0; g < TagBytes; g++) begin
      any[g] = |padded[8*g+:8];
      two[g] = 1'b0;
      seen   = 1'b0;
      for (int b = 0; b < 8; b++) begin
        two[g] |= seen && padded[8*g+b];
        seen |= padded[8*g+b];
      end
    end
    result = |two;
    seen   = 1'b0;
    for (int g = 0; g < TagBytes; g++) begin
      result |= seen && any[g];
      seen |= any[g];
    end
    return result;
  endfunction

  function automatic logic [TAG_IDX_W-1:0] tag_index(local_t index);
    return TAG_IDX_W'((32'(index) << BankBits) | LANE);
  endfunction

  // tag table
  tag_state_e [LaneTags-1:0] state;
  logic [LaneTags-1:0][TAG_GEN_W-1:0] gen;
  logic [LaneTags-1:0] late;
  logic [LaneTags-1:0] buffer;
  pos_t [LaneTags-1:0] pos;
  logic alloc_pending;

  logic [LaneTags-1:0] free_vec;
  logic [LaneTags-1:0] ready_vec;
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
  logic link_fire;
  logic alloc_late;
  logic alloc_fire;
  logic clear_fire;
  logic pend_in_ready;
  logic pend_valid;
  pending_t pend_in;
  pending_t pend;
  logic pend_pop;
  logic hold_in_ready;
  logic hold_push;
  pending_t hold_in;
  logic hold_valid;
  pending_t hold;
  logic hold_take;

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

  // return and retirement
  local_t ret_local;
  logic ret_accept;
  logic select_fire;
  local_t select_tag;
  logic read_valid;
  logic issue_valid;
  issue_t issue;
  logic issue_fire;
  logic issue_needs_op;
  logic issue_undeclared;
  logic issue_err_ready;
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
  logic retire_spare_valid_q;
  retire_t retire_spare_q;
  retire_t retire_next;
  logic retire_push;
  logic retire_fire;
  logic reclaim;
  logic live_q;
  logic unused_inputs;
  logic pipe_empty;

  assign unused_inputs = ^{alloc_beat_i, pend, hold, abs_x, abs_y, answer.retire};

  // free tags, the lowest for a late quad at the early stage and the highest for an early
  // quad at dispatch, so a culled early quad never holds a tag
  always_comb begin
    free_any = 1'b0;
    free_tag = '0;
    for (int i = LaneTags - 1; i >= 0; i--) begin
      if (state[i] == TAG_FREE) begin
        free_any = 1'b1;
        free_tag = local_t'(i);
      end
    end
    high_tag = '0;
    for (int i = 0; i < LaneTags; i++) begin
      if (state[i] == TAG_FREE) begin
        high_tag = local_t'(i);
      end
    end
  end

  assign free_two = several(free_vec);

  for (genvar t = 0; t < LaneTags; t++) begin : g_free
    assign free_vec[t] = (state[t] == TAG_FREE);
  end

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
  assign alloc_late = !alloc_early_ok_i || alloc_pending;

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
      op_next.tag = {gen[issue.tag], tag_index(issue.tag)};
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
      op_next.tag = alloc_late ? {gen[free_tag], tag_index(free_tag)} : '0;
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

  // A quad that no sample passed leaves at once. The others wait for dispatch in order in the
  // hold queue, so a quad that waits for a tag never holds up the early kills behind it.
  assign early_kill = !pend.late && (answer.pass == '0);
  assign early_take = answer_valid && (abort_i || early_kill || hold_in_ready);
  assign pend_pop   = early_take;
  assign hold_push  = early_take && !abort_i && !early_kill;

  always_comb begin
    hold_in = pend;
    hold_in.coverage = answer.pass;
  end

  fsn_fifo #(
      .data_t(pending_t),
      .DEPTH (HoldDepth)
  ) u_hold (
      .clk_i,
      .rst_ni,
      .in_valid_i(hold_push),
      .in_ready_o(hold_in_ready),
      .in_data_i(hold_in),
      .out_valid_o(hold_valid),
      .out_ready_i(hold_take),
      .out_data_o(hold),
      .count_o(),
      .full_o(),
      .empty_o()
  );

  // dispatch, an early quad takes its tag here
  assign early_free = !early_valid_q || early_ready_i;
  assign hold_take = hold_valid && (abort_i || (early_free && (hold.late || free_any)));
  assign early_tag = hold_take && !abort_i && !hold.late;
  assign disp_tag = hold.late ? hold.tag : high_tag;

  assign ctx_in = '{
          coverage: hold.coverage,
          slot: hold.slot,
          front_facing: hold.front_facing,
          flags: hold.flags,
          quad_x: hold.quad_x,
          quad_y: hold.quad_y,
          loosen: hold.loosen
      };

  // quads join their position's chain at dispatch, in rasterization order
  if (BankBits == 0) begin : g_link_one
    assign link_pos = {hold.quad_y, hold.quad_x};
  end else begin : g_link_banks
    assign link_pos = {hold.quad_y[TILE_W-2:BankBits/2], hold.quad_x[TILE_W-2:BankBits/2]};
  end

  assign link_fire = hold_take && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_valid_q <= 1'b0;
    end else if (early_free) begin
      early_valid_q <= link_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (early_free && hold_take) begin
      early_q.tag <= {gen[disp_tag], tag_index(disp_tag)};
      early_q.quad_x <= hold.abs_x;
      early_q.quad_y <= hold.abs_y;
      early_q.coverage <= hold.coverage;
      early_q.interp <= hold.interp;
      early_q.handle <= hold.handle;
      early_q.front_facing <= hold.front_facing;
      early_q.draw_id <= hold.draw_id;
    end
  end

  assign early_valid_o = early_valid_q;
  assign early_o = early_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // returns, reorder storage and selection of the oldest returned quads
  fsn_qord_reorder #(
      .CFG(CFG),
      .return_t(return_t),
      .context_t(context_t),
      .payload_t(payload_t),
      .issue_t(issue_t),
      .LANE(LANE)
  ) u_reorder (
      .clk_i,
      .rst_ni,
      .abort_i,
      .live_i(live_q),
      .state_i(state),
      .gen_i(gen),
      .late_i(late),
      .buffer_i(buffer),
      .pos_i(pos),
      .ready_i(ready_vec),
      .select_o(select_fire),
      .select_tag_o(select_tag),
      .ret_accept_o(ret_accept),
      .ret_tag_o(ret_local),
      .ctx_valid_i(link_fire),
      .ctx_tag_i(disp_tag),
      .ctx_i(ctx_in),
      .ret_valid_i,
      .ret_i,
      .ret_ready_o,
      .err_valid_o(err_valid_o[0]),
      .err_o(err_o[0]),
      .err_ready_i(err_ready_i[0]),
      .issue_valid_o(issue_valid),
      .issue_o(issue),
      .issue_ready_i(issue_fire || (issue_valid && abort_i)),
      .read_valid_o(read_valid)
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
          info: ADDR_W'({8'(LANE), gen[issue.tag], tag_index(issue.tag)})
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
  // The retire output holds two quads, so that a quad leaves the retiring queue on a register
  // alone. The ready of the colour back end would otherwise reach the depth answers of the late
  // test through this lane in the same cycle.
  assign retire_load = !retire_spare_valid_q;

  // A late quad leaves only into a free retire register, also in an abort, which keeps the
  // abort off the ready of the depth answers. The abort clears that register in its first cycle.
  assign retiring_pop = retiring_valid && (!retiring.late || retire_rsp) &&
      (retire_load || !retiring.late) &&
      (retire_load || abort_i);
  assign retire_push = retiring_pop && !abort_i;
  assign retire_fire = retire_valid_q && retire_ready_i;
  assign zs_rsp_ready_o = live_q &&
      (!zs_rsp_i.retire || (retiring_valid && retiring.late && retire_load));
  assign zs_rsp_fire = zs_rsp_valid_i && zs_rsp_ready_o;

  always_comb begin
    retire_next = retiring.quad;
    if (retiring.late) begin
      retire_next.mask = zs_rsp_i.pass;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
      retire_spare_valid_q <= 1'b0;
    end else if (abort_i) begin
      retire_spare_valid_q <= 1'b0;
      if (retire_ready_i) begin
        retire_valid_q <= 1'b0;
      end
    end else if (!retire_valid_q || retire_fire) begin
      retire_valid_q <= retire_spare_valid_q || retire_push;
      retire_spare_valid_q <= 1'b0;
    end else if (retire_push) begin
      retire_spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!retire_valid_q || retire_fire) begin
      retire_q <= retire_spare_valid_q ? retire_spare_q : retire_next;
    end else if (retire_push) begin
      retire_spare_q <= retire_next;
    end
  end

  assign retire_valid_o = retire_valid_q;
  assign retire_o = retire_q;

  // tag table
  // a quad already offered to dispatch keeps its tag until it is taken, so the
  // reclaim waits for it rather than withdraw the offer
  assign pipe_empty = !op_valid_q && (outstanding_q == '0) && !pend_valid && !hold_valid && !read_valid &&
      !issue_valid && !retiring_valid && !early_valid_q;
  assign reclaim = abort_i && pipe_empty;

  local_t dispatched_local;

  if (BankBits == 0) begin : g_sent_one
    assign dispatched_local = dispatched_tag_i.idx;
  end else begin : g_sent_banks
    assign dispatched_local = dispatched_tag_i.idx[TAG_IDX_W-1:BankBits];
  end

  fsn_qord_tags #(
      .CFG(CFG)
  ) u_tags (
      .clk_i,
      .rst_ni,
      .tick_i,
      .reclaim_i(reclaim),
      .alloc_i(alloc_fire && alloc_late),
      .alloc_tag_i(free_tag),
      .alloc_buffer_i(alloc_beat_i.tile.buffer),
      .alloc_pos_i(alloc_pos),
      .alloc_pending_o(alloc_pending),
      .link_i(link_fire),
      .link_tag_i(disp_tag),
      .link_late_i(hold.late),
      .link_buffer_i(hold.buffer),
      .link_pos_i(link_pos),
      .sent_i(dispatched_valid_i),
      .sent_tag_i(dispatched_local),
      .sent_gen_i(dispatched_tag_i.gen),
      .select_i(select_fire),
      .select_tag_i(select_tag),
      .ret_i(ret_accept),
      .ret_tag_i(ret_local),
      .issue_i(issue_fire),
      .issue_tag_i(issue.tag),
      .issue_late_i(issue.late),
      .issue_buffer_i(issue.buffer),
      .issue_pos_i(issue.pos),
      .state_o(state),
      .gen_o(gen),
      .late_o(late),
      .buffer_o(buffer),
      .pos_o(pos),
      .ready_o(ready_vec),
      .lost_o
  );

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

  assign killed_o = early_take && !abort_i && early_kill;
  assign retired_o = retire_valid_q && retire_ready_i;
  assign idle_o = pipe_empty && (free_vec == '1) && !early_valid_q && !retire_valid_q &&
      !retire_spare_valid_q &&
      !err_valid_o[0] && !err_valid_o[1];

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_rsp |-> answer_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatched_valid_i |-> tag_index(
      dispatched_local
  ) == dispatched_tag_i.idx);
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_valid |-> pend_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   answer_valid && pend.late |-> answer.tag == {gen[pend.tag], tag_index(
      pend.tag
  )});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   zs_rsp_valid_i && zs_rsp_i.retire |-> retiring_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid && !abort_i |-> state[issue.tag] == TAG_ISSUED);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_fire |-> alloc_quad_i.coverage != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q != '1);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_two == (free_any && (high_tag != free_tag)));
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
