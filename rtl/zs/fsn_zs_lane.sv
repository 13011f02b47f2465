module fsn_zs_lane
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type tag_t = logic,
    parameter type zs_req_t = logic,
    parameter type zs_rsp_t = logic,
    parameter type hiz_tighten_t = logic,
    localparam int unsigned TILE_W = $clog2(CFG.tile_size),
    localparam int unsigned TAG_IDX_W = $clog2(CFG.tags),
    localparam int unsigned LaneTags = CFG.tags / CFG.lanes,
    localparam int unsigned LaneTagWidth = $clog2(LaneTags),
    localparam int unsigned BankBits = $clog2(CFG.lanes),
    localparam int unsigned PosWidth = 2 * (TILE_W - 1) - BankBits,
    localparam int unsigned WordAddrWidth = PosWidth + 1,
    localparam int unsigned WordWidth = 640
) (
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid_i,
    input zs_req_t req_i,
    output logic req_ready_o,
    output logic rsp_valid_o,
    output zs_rsp_t rsp_o,
    input logic rsp_ready_i,
    input fsn_render_state_t [STATE_SETS-1:0] rstate_i,
    input fsn_pass_t pass_i,
    input logic abort_i,
    input logic hold_i,
    input logic port_read_i,
    input logic port_write_i,
    input logic [WordAddrWidth-1:0] port_addr_i,
    input logic [WordWidth-1:0] port_wdata_i,
    output logic [WordWidth-1:0] port_rdata_o,
    output logic port_write_free_o,
    output logic tighten_valid_o,
    output hiz_tighten_t tighten_o,
    output logic idle_o
);

  localparam int unsigned SampleWidth = WordWidth / QUAD_SAMPLES;
  localparam int unsigned LateWidth = 32 * QUAD_SAMPLES;
  localparam int unsigned RspDepth = 4;
  localparam int unsigned RspCountWidth = $clog2(RspDepth + 1);
  localparam int unsigned Words = 2 ** WordAddrWidth;

  typedef logic [31:0] depth_t;

  typedef struct packed {
    fsn_zs_op_e op;
    tag_t tag;
    logic [WordAddrWidth-1:0] addr;
    coverage_t coverage;
    depth_t [QUAD_SAMPLES-1:0] depth;
    logic use_shader;
    fsn_depth_state_t depth_state;
    logic stencil_enable;
    fsn_stencil_face_t face;
    logic loosen;
  } stage1_t;

  typedef struct packed {
    logic write;
    tag_t tag;
    logic retire;
    logic [WordAddrWidth-1:0] addr;
    logic [WordWidth-1:0] word;
    coverage_t pass;
    logic loosen;
  } stage2_t;

  // conversions to the buffer format, round(x) = floor(x + 1/2)
  function automatic depth_t zfix_to_depth(zfix_t z, logic float_format);
    logic [Z_W+23:0] scaled;
    logic [Z_W-2:0] normal;
    logic [7:0] exponent;
    logic up;
    int unsigned lead;
    if (!float_format) begin
      scaled = {z, 24'b0} - (Z_W + 24)'(z) + (Z_W + 24)'(48'h8000_0000_0000);
      return 32'(scaled >> 48);
    end
    if (z == '0) begin
      return '0;
    end
    lead = 0;
    for (int unsigned i = 0; i < Z_W; i++) begin
      if (z[i]) begin
        lead = i;
      end
    end
    normal = (Z_W - 1)'(z << (Z_W - 1 - lead));
    exponent = 8'(lead + 79);
    up = normal[24] && ((normal[23:0] != '0) || normal[25]);
    return {1'b0, exponent, normal[47:25]} + 32'(up);
  endfunction

  function automatic depth_t shader_to_depth(f32_t value, logic float_format);
    logic [ 7:0] exponent;
    logic [ 7:0] shift;
    logic [47:0] scaled;
    logic [23:0] rounded;
    exponent = value[30:23];
    if (value[31] || (exponent == 8'hff && value[22:0] != '0)) begin
      return '0;
    end
    if (exponent == 8'h00) begin
      return float_format ? value : '0;
    end
    if (value[30:0] >= 31'h3f80_0000) begin
      return float_format ? 32'h3f80_0000 : 32'h00ff_ffff;
    end
    if (float_format) begin
      return value;
    end
    shift = 8'd150 - exponent;
    if (shift > 8'd49) begin
      return '0;
    end
    scaled  = {1'b1, value[22:0], 24'b0} - 48'({1'b1, value[22:0]});
    rounded = 24'(({1'b0, scaled} + (49'd1 << (shift - 8'd1))) >> shift);
    return {8'h00, rounded};
  endfunction

  function automatic logic compare(fsn_cmp_e func, depth_t incoming, depth_t stored);
    case (func)
      CMP_NEVER: return 1'b0;
      CMP_LESS: return incoming < stored;
      CMP_EQUAL: return incoming == stored;
      CMP_LEQUAL: return incoming <= stored;
      CMP_GREATER: return incoming > stored;
      CMP_NOTEQUAL: return incoming != stored;
      CMP_GEQUAL: return incoming >= stored;
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic [7:0] stencil_apply(fsn_stencil_op_e op, logic [7:0] value,
                                               logic [7:0] reference);
    case (op)
      STENCIL_ZERO: return '0;
      STENCIL_REPLACE: return reference;
      STENCIL_INCR: return (value == 8'hff) ? value : value + 8'd1;
      STENCIL_DECR: return (value == 8'h00) ? value : value - 8'd1;
      STENCIL_INVERT: return ~value;
      STENCIL_INCR_WRAP: return value + 8'd1;
      STENCIL_DECR_WRAP: return value - 8'd1;
      default: return value;
    endcase
  endfunction

  logic accept;
  logic live_q;
  logic unused_state;
  logic unused_pass;
  logic d32f;
  depth_t clear_depth;
  logic tests;
  logic [WordAddrWidth-1:0] req_addr;
  fsn_render_state_t state;
  logic [1:0][Words/2-1:0] clear_q;
  logic s1_valid_q;
  stage1_t s1_q;
  logic s2_valid_q;
  stage2_t s2_q;
  logic s3_valid_q;
  logic [WordAddrWidth-1:0] s3_addr_q;
  logic [WordWidth-1:0] s3_word_q;
  logic [WordWidth-1:0] ram_rdata;
  logic [LateWidth-1:0] late_rdata;
  logic [LateWidth-1:0] late_wdata;
  logic [WordWidth-1:0] clear_word;
  logic [WordWidth-1:0] old_word;
  stage2_t s2_next;
  coverage_t sample_pass;
  depth_t [QUAD_SAMPLES-1:0] new_depth;
  logic [QUAD_SAMPLES-1:0][7:0] new_stencil;
  logic rsp_push;
  logic rsp_in_ready;
  logic [RspCountWidth-1:0] rsp_count;
  logic credit;
  logic pipe_empty;
  logic port_read_q;
  logic [WordAddrWidth-1:0] port_addr_q;

  // request decode
  if (BankBits == 0) begin : g_one_bank
    assign req_addr = {req_i.buffer, req_i.quad_y, req_i.quad_x};
  end else begin : g_banks
    assign req_addr = {
      req_i.buffer, req_i.quad_y[TILE_W-2:BankBits/2], req_i.quad_x[TILE_W-2:BankBits/2]
    };
  end

  assign state = rstate_i[req_i.slot];
  assign unused_state = ^{state.scissor, state.scissor_enable, state.viewport_rect,
                          state.depth.early_enable, state.depth.hiz_enable, state.blend, state.flags};
  assign unused_pass = ^pass_i;
  assign d32f = (pass_i.depth_format == DEPTH_D32F);
  assign clear_depth = d32f ? pass_i.depth_clear : {8'h00, pass_i.depth_clear[23:0]};
  assign pipe_empty = !s1_valid_q && !s2_valid_q && !s3_valid_q;

  // every accepted op but a clear answers, so credit covers the ops in flight
  assign credit = (32'(rsp_count) + 32'(s1_valid_q) + 32'(s2_valid_q)) < RspDepth;
  assign req_ready_o = live_q && credit && !hold_i && ((req_i.op != ZS_CLEAR) || pipe_empty);
  assign accept = req_valid_i && req_ready_o;
  assign tests = (req_i.op == ZS_EARLY) || (req_i.op == ZS_RETIRE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // late depth storage, written at the early stage and read at retirement
  for (genvar s = 0; s < QUAD_SAMPLES; s++) begin : g_late_data
    assign late_wdata[32*s+:32] = zfix_to_depth(req_i.depth[s], d32f);
  end

  fsn_ram_1r1w #(
      .WIDTH(LateWidth),
      .DEPTH(LaneTags)
  ) u_late (
      .clk_i,
      .rst_ni,
      .we_i(accept && (req_i.op == ZS_STORE)),
      .waddr_i(req_i.tag.idx[TAG_IDX_W-1-:LaneTagWidth]),
      .wdata_i(late_wdata),
      .wmask_i(1'b1),
      .re_i(accept && (req_i.op == ZS_RETIRE)),
      .raddr_i(req_i.tag.idx[TAG_IDX_W-1-:LaneTagWidth]),
      .rdata_o(late_rdata)
  );

  // tile buffer bank, both tile buffers
  fsn_ram_1r1w #(
      .WIDTH(WordWidth),
      .DEPTH(Words)
  ) u_buffer (
      .clk_i,
      .rst_ni,
      .we_i((s2_valid_q && s2_q.write) || port_write_i),
      .waddr_i(port_write_i ? port_addr_i : s2_q.addr),
      .wdata_i(port_write_i ? port_wdata_i : s2_q.word),
      .wmask_i(1'b1),
      .re_i((accept && tests) || port_read_i),
      .raddr_i(port_read_i ? port_addr_i : req_addr),
      .rdata_o(ram_rdata)
  );

  // stage 1 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept && (req_i.op != ZS_CLEAR);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_q.op <= req_i.op;
      s1_q.tag <= req_i.tag;
      s1_q.addr <= req_addr;
      s1_q.coverage <= req_i.coverage;
      s1_q.use_shader <= (req_i.op == ZS_RETIRE) && req_i.shader_depth_valid;
      s1_q.depth_state <= state.depth;
      s1_q.stencil_enable <= state.stencil.enable && !d32f;
      s1_q.face <= req_i.front_facing ? state.stencil.front : state.stencil.back;
      s1_q.loosen <= req_i.hiz_loosen && tests;
      for (int s = 0; s < QUAD_SAMPLES; s++) begin
        s1_q.depth[s] <= (req_i.op == ZS_RETIRE) ? shader_to_depth(
            req_i.shader_depth[s/SAMPLES], d32f) : zfix_to_depth(req_i.depth[s], d32f);
      end
    end
  end

  // stage 1, newest data by forwarding, then clear flag, then the bank
  for (genvar s = 0; s < QUAD_SAMPLES; s++) begin : g_clear_word
    assign clear_word[SampleWidth*s+:SampleWidth] = {
      {(SampleWidth - 40) {1'b0}}, d32f ? 8'h00 : pass_i.stencil_clear, clear_depth
    };
  end

  always_comb begin
    if (s2_valid_q && s2_q.write && (s2_q.addr == s1_q.addr)) begin
      old_word = s2_q.word;
    end else if (s3_valid_q && (s3_addr_q == s1_q.addr)) begin
      old_word = s3_word_q;
    end else if (clear_q[s1_q.addr[WordAddrWidth-1]][s1_q.addr[PosWidth-1:0]]) begin
      old_word = clear_word;
    end else begin
      old_word = ram_rdata;
    end
  end

  // per-sample tests: stencil, then depth, then both updates
  for (genvar s = 0; s < QUAD_SAMPLES; s++) begin : g_sample
    depth_t incoming;
    depth_t stored;
    logic [7:0] stencil;
    logic stencil_pass;
    logic depth_pass;
    fsn_stencil_op_e op;
    logic [7:0] updated;

    assign stored = old_word[SampleWidth*s+:32];
    assign stencil = old_word[SampleWidth*s+32+:8];
    assign incoming = (s1_q.use_shader || (s1_q.op == ZS_EARLY)) ? s1_q.depth[s] :
        late_rdata[32*s+:32];
    assign stencil_pass = !s1_q.stencil_enable || compare(
        s1_q.face.func,
        {24'h0, s1_q.face.ref_value & s1_q.face.read_mask},
        {24'h0, stencil & s1_q.face.read_mask}
    );
    assign depth_pass = !s1_q.depth_state.enable || compare(
        s1_q.depth_state.func, incoming, stored
    );
    assign op = !stencil_pass ? s1_q.face.fail_op :
        !depth_pass ? s1_q.face.depth_fail_op : s1_q.face.pass_op;
    assign updated = stencil_apply(op, stencil, s1_q.face.ref_value);

    assign sample_pass[s] = s1_q.coverage[s] && stencil_pass && depth_pass;
    assign new_depth[s] = (sample_pass[s] && s1_q.depth_state.enable && s1_q.depth_state.write) ?
        incoming : stored;
    assign new_stencil[s] = (s1_q.coverage[s] && s1_q.stencil_enable) ?
        ((updated & s1_q.face.write_mask) | (stencil & ~s1_q.face.write_mask)) : stencil;
  end

  always_comb begin
    s2_next = '0;
    s2_next.tag = s1_q.tag;
    s2_next.retire = (s1_q.op == ZS_RETIRE);
    s2_next.addr = s1_q.addr;
    s2_next.write = (s1_q.op != ZS_STORE);
    s2_next.word = old_word;
    s2_next.pass = (s1_q.op == ZS_STORE) ? s1_q.coverage : sample_pass;
    s2_next.loosen = s1_q.loosen;
    for (int s = 0; s < QUAD_SAMPLES; s++) begin
      s2_next.word[SampleWidth*s+:32]   = new_depth[s];
      s2_next.word[SampleWidth*s+32+:8] = new_stencil[s];
    end
  end

  // stage 2, write back and answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q && s2_q.write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q <= s2_next;
    end
    if (s2_valid_q) begin
      s3_addr_q <= s2_q.addr;
      s3_word_q <= s2_q.word;
    end
  end

  // clear flags per word, set by a tile clear and cleared by any write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      if (s2_valid_q && s2_q.write) begin
        clear_q[s2_q.addr[WordAddrWidth-1]][s2_q.addr[PosWidth-1:0]] <= 1'b0;
      end
      if (port_write_i) begin
        clear_q[port_addr_i[WordAddrWidth-1]][port_addr_i[PosWidth-1:0]] <= 1'b0;
      end
      if (accept && (req_i.op == ZS_CLEAR) && !req_i.reload) begin
        clear_q[req_i.buffer] <= '1;
      end
    end
  end

  // write-out port data, clear flag applied
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_read_q <= 1'b0;
    end else begin
      port_read_q <= port_read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (port_read_i) begin
      port_addr_q <= port_addr_i;
    end
    if (port_read_q) begin
      port_rdata_o <= clear_q[port_addr_q[WordAddrWidth-1]][port_addr_q[PosWidth-1:0]] ?
          clear_word : ram_rdata;
    end
  end

  // The free flag of the write-out port is registered, because it reaches that port's ready.
  logic write_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_free_q <= 1'b1;
    end else begin
      write_free_q <= !(accept && (req_i.op != ZS_CLEAR)) && !s1_valid_q;
    end
  end

  assign port_write_free_o = write_free_q;

  // answers
  assign rsp_push = s2_valid_q;

  fsn_fifo #(
      .data_t(zs_rsp_t),
      .DEPTH (RspDepth)
  ) u_rsp (
      .clk_i,
      .rst_ni,
      .in_valid_i(rsp_push),
      .in_ready_o(rsp_in_ready),
      .in_data_i('{retire: s2_q.retire, tag: s2_q.tag, pass: s2_q.pass}),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o(rsp_o),
      .count_o(rsp_count),
      .full_o(),
      .empty_o()
  );

  // hierarchical Z
  // Reload words stay out of the fold. They land before the tile start that restarts the
  // candidates, so they would complete a candidate of the previous tile under its parity.
  logic hiz_idle;

  fsn_zs_hiz #(
      .CFG(CFG),
      .hiz_tighten_t(hiz_tighten_t)
  ) u_hiz (
      .clk_i,
      .rst_ni,
      .abort_i,
      .d32f_i(d32f),
      .write_i(s2_valid_q && s2_q.write),
      .loosen_i(s2_q.loosen),
      .addr_i(s2_q.addr),
      .word_i(s2_q.word),
      .clear_i(accept && (req_i.op == ZS_CLEAR)),
      .clear_buffer_i(req_i.buffer),
      .tighten_valid_o,
      .tighten_o,
      .idle_o(hiz_idle)
  );

  assign idle_o = pipe_empty && !rsp_valid_o && !port_read_q && hiz_idle;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_push |-> rsp_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_read_i |-> !accept || !tests);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   port_write_i |-> !(s2_valid_q && s2_q.write));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   port_write_free_o == (!s1_valid_q && !s2_valid_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ));

endmodule
