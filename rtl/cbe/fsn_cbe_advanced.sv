module fsn_cbe_advanced
  import fsn_pkg::*;
  import fsn_cbe_advanced_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      req_valid_i,
    output logic                      req_ready_o,
    input  fsn_blend_eq_e             req_equation_i,
    input  logic          [3:0][31:0] req_source_i,
    input  logic          [3:0][31:0] req_destination_i,
    output logic                      rsp_valid_o,
    input  logic                      rsp_ready_i,
    output logic          [3:0][31:0] rsp_color_o
);

  localparam int unsigned RegCount = 2 ** RegWidth;
  localparam int unsigned AddLatency = 6;
  localparam int unsigned MulLatency = 5;
  localparam int unsigned RecipLatency = 16;
  localparam int unsigned SqrtLatency = 27;

  // start-up
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // contexts
  // each context holds one sample. Samples are loaded into the contexts in
  // turn and leave in the same turn, and the context that is next to load
  // holds the oldest sample, so it issues first. The context select is one
  // bit wide.
  localparam int unsigned Contexts = 2;
  localparam instr_t FirstStep = fetch(SEG_PROLOGUE, '0);
  localparam int unsigned Lanes = 3;
  localparam int unsigned IndexWidth = RegWidth + 1;
  localparam int unsigned IndexCount = 2 ** IndexWidth;

  typedef logic [IndexWidth-1:0] index_t;
  typedef f32_t [Lanes-1:0] lane_f32_t;

  segment_e segment_q[Contexts];
  offset_t offset_q[Contexts];
  fsn_blend_eq_e equation_q[Contexts];
  instr_t fetched[Contexts];
  index_t dst_index[Contexts];
  lane_f32_t operand_a[Contexts];
  lane_f32_t operand_b[Contexts];
  lane_f32_t operand_c[Contexts];
  f32_t regs[IndexCount];
  logic [Contexts-1:0] at_load;
  logic [Contexts-1:0] load_blocked;
  logic [Contexts-1:0] ready;
  logic [Contexts-1:0] capture_pending_q;
  logic [IndexCount-1:0] pending_q;
  logic load_context_q;
  logic capture_context_q;
  logic chosen;
  logic issue;
  logic load;
  logic capture;
  op_e current_op;
  logic current_vector;
  index_t current_dst;

  for (genvar c = 0; c < Contexts; c++) begin : g_context
    reg_t dst_register;
    logic [RegCount-1:0] context_pending;
    logic [Lanes-1:0] operand_pending;
    logic writes_result;
    logic result_blocked;
    logic hazard;
    logic granted;
    segment_e following_segment;
    offset_t following_offset;
    instr_t following;

    assign dst_register = fetched[c].dst;
    assign dst_index[c] = {1'(c), dst_register};

    // a vector step reads and writes the same register of all three lanes at once
    // the register of each lane is worked out with the fetch and held beside the
    // step, which keeps the lane offset off the operand read and hazard paths.
    for (genvar k = 0; k < Lanes; k++) begin : g_lane
      reg_t   a_register_q;
      reg_t   b_register_q;
      reg_t   c_register_q;
      reg_t   d_register_q;
      index_t a_index;
      index_t b_index;
      index_t c_index;
      index_t d_index;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          a_register_q <= lane_register(FirstStep.a, FirstStep.vector, 2'(k));
          b_register_q <= lane_register(FirstStep.b, FirstStep.vector, 2'(k));
          c_register_q <= lane_register(FirstStep.c, FirstStep.vector, 2'(k));
          d_register_q <= lane_register(FirstStep.dst, FirstStep.vector, 2'(k));
        end else if (granted) begin
          a_register_q <= lane_register(following.a, following.vector, 2'(k));
          b_register_q <= lane_register(following.b, following.vector, 2'(k));
          c_register_q <= lane_register(following.c, following.vector, 2'(k));
          d_register_q <= lane_register(following.dst, following.vector, 2'(k));
        end
      end

      assign a_index = {1'(c), a_register_q};
      assign b_index = {1'(c), b_register_q};
      assign c_index = {1'(c), c_register_q};
      assign d_index = {1'(c), d_register_q};
      assign operand_a[c][k] = regs[a_index];
      assign operand_b[c][k] = regs[b_index];
      assign operand_c[c][k] = regs[c_index];
      assign operand_pending[k] = pending_q[a_index] || pending_q[b_index] ||
          pending_q[c_index] || pending_q[d_index];

      assert property (@(posedge clk_i) disable iff (!rst_ni) a_register_q == lane_register(
          fetched[c].a, fetched[c].vector, 2'(k)
      ));
      assert property (@(posedge clk_i) disable iff (!rst_ni) d_register_q == lane_register(
          fetched[c].dst, fetched[c].vector, 2'(k)
      ));
    end

    // scoreboard
    assign context_pending = pending_q[c*RegCount+:RegCount];
    assign at_load[c] = (segment_q[c] == SEG_PROLOGUE) && (offset_q[c] == '0);
    assign load_blocked[c] = context_pending[RegSrcAlpha] || context_pending[RegDstAlpha] ||
        (context_pending[RegSrc+:3] != '0) || (context_pending[RegDst+:3] != '0);
    assign writes_result = (dst_register >= RegRes && dst_register < RegRes + 7'd3) ||
        (dst_register == RegResAlpha);
    assign result_blocked = capture_pending_q[c] && (writes_result || fetched[c].op == OP_OUT);
    assign hazard = operand_pending != '0;
    assign ready[c] = at_load[c] ? (load_context_q == 1'(c)) && req_valid_i && req_ready_o :
        started_q && !hazard && !result_blocked;

    // sequencer
    // the fetched step is registered, and the step after it is fetched in
    // parallel with the hazard check so that the program table stays off the
    // operand read path.
    assign granted = issue && (chosen == 1'(c));
    assign following_segment = fetched[c].last ? next_segment(
        segment_q[c], equation_q[c]
    ) : segment_q[c];
    assign following_offset = fetched[c].last ? '0 : offset_q[c] + 1'b1;
    assign following = fetch(following_segment, following_offset);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        segment_q[c] <= SEG_PROLOGUE;
        offset_q[c] <= '0;
        fetched[c] <= FirstStep;
        equation_q[c] <= BLEND_MULTIPLY;
        capture_pending_q[c] <= 1'b0;
      end else begin
        if (granted && at_load[c]) begin
          equation_q[c] <= req_equation_i;
        end
        if (granted) begin
          segment_q[c] <= following_segment;
          offset_q[c]  <= following_offset;
          fetched[c]   <= following;
        end
        if (granted && fetched[c].op == OP_OUT) begin
          capture_pending_q[c] <= 1'b1;
        end else if (capture && capture_context_q == 1'(c)) begin
          capture_pending_q[c] <= 1'b0;
        end
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) at_load[c] == (fetched[c].op == OP_LOAD));
    assert property (@(posedge clk_i) disable iff (!rst_ni) fetched[c].op != OP_NONE);
  end

  // issue choice, the oldest sample first
  // the load step reads no register, so its readiness skips the program fetch
  // and the hazard check to keep req_ready_o early in the cycle.
  assign req_ready_o = started_q && at_load[load_context_q] && !load_blocked[load_context_q];

  assign chosen = ready[load_context_q] ? load_context_q : !load_context_q;
  assign issue = ready != '0;

  assign load = issue && at_load[chosen];
  assign current_op = fetched[chosen].op;
  assign current_vector = fetched[chosen].vector;
  assign current_dst = dst_index[chosen];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_context_q <= 1'b0;
      capture_context_q <= 1'b0;
    end else begin
      if (load) begin
        load_context_q <= !load_context_q;
      end
      if (capture) begin
        capture_context_q <= !capture_context_q;
      end
    end
  end

  // issue to the units
  // lane 0 takes every step and lanes 1 and 2 only the vector steps. The
  // destination pipes carry the lane 0 register, and each register compares
  // against it less its own lane.
  logic [Lanes-1:0] lane_active;
  logic [Lanes-1:0] add_valid_q;
  logic [Lanes-1:0] mul_valid_q;
  logic [Lanes-1:0] recip_valid_q;
  logic [Lanes-1:0] sqrt_valid_q;
  logic [Lanes-1:0] logic_valid_q;
  op_e op_q;
  index_t dst_q;
  lane_f32_t operand_a_q;
  lane_f32_t operand_b_q;
  lane_f32_t operand_c_q;
  logic writes_register;

  assign writes_register = !(current_op inside {OP_NONE, OP_LOAD, OP_OUT});
  assign lane_active = current_vector ? '1 : Lanes'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_valid_q   <= '0;
      mul_valid_q   <= '0;
      recip_valid_q <= '0;
      sqrt_valid_q  <= '0;
      logic_valid_q <= '0;
    end else begin
      add_valid_q <= {Lanes{issue && (current_op inside {OP_ADD, OP_SUB})}} & lane_active;
      mul_valid_q <= {Lanes{issue && (current_op == OP_MUL)}} & lane_active;
      recip_valid_q <= {Lanes{issue && (current_op == OP_RCP)}} & lane_active;
      sqrt_valid_q <= {Lanes{issue && (current_op == OP_SQRT)}} & lane_active;
      logic_valid_q <= {Lanes{issue && (current_op inside {OP_MIN, OP_MAX, OP_LT, OP_LE, OP_SEL, OP_ABS})}} &
          lane_active;
    end
  end

  always_ff @(posedge clk_i) begin
    op_q <= current_op;
    dst_q <= current_dst;
    operand_a_q <= operand_a[chosen];
    operand_b_q <= operand_b[chosen];
    operand_c_q <= operand_c[chosen];
  end

  // arithmetic lanes
  logic [Lanes-1:0] add_valid;
  logic [Lanes-1:0] mul_valid;
  logic [Lanes-1:0] recip_valid;
  logic [Lanes-1:0] sqrt_valid;
  lane_f32_t logic_result;
  lane_f32_t add_result;
  lane_f32_t mul_result;
  lane_f32_t recip_result;
  lane_f32_t sqrt_result;

  for (genvar k = 0; k < Lanes; k++) begin : g_unit
    f32_t a;
    f32_t b;
    f32_t c;

    assign a = operand_a_q[k];
    assign b = operand_b_q[k];
    assign c = operand_c_q[k];

    // compare and select, written back in the cycle after issue
    always_comb begin
      unique case (op_q)
        OP_MIN:  logic_result[k] = less(b, a) ? b : a;
        OP_MAX:  logic_result[k] = less(a, b) ? b : a;
        OP_LT:   logic_result[k] = f32_t'(less(a, b));
        OP_LE:   logic_result[k] = f32_t'(!is_nan(a[30:0]) && !is_nan(b[30:0]) && !less(b, a));
        OP_SEL:  logic_result[k] = (c != '0) ? a : b;
        default: logic_result[k] = {1'b0, a[30:0]};
      endcase
    end

    fsn_f32_add u_add (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (add_valid_q[k]),
        .a_i     (a),
        .b_i     (b),
        .sub_i   (op_q == OP_SUB),
        .valid_o (add_valid[k]),
        .result_o(add_result[k])
    );

    fsn_f32_mul u_mul (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (mul_valid_q[k]),
        .a_i     (a),
        .b_i     (b),
        .valid_o (mul_valid[k]),
        .result_o(mul_result[k])
    );

    fsn_f32_recip u_recip (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (recip_valid_q[k]),
        .x_i     (a),
        .valid_o (recip_valid[k]),
        .result_o(recip_result[k])
    );

    fsn_f32_sqrt u_sqrt (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (sqrt_valid_q[k]),
        .x_i     (a),
        .valid_o (sqrt_valid[k]),
        .result_o(sqrt_result[k])
    );
  end

  // destination pipes
  index_t add_dst  [  AddLatency];
  index_t mul_dst  [  MulLatency];
  index_t recip_dst[RecipLatency];
  index_t sqrt_dst [ SqrtLatency];

  always_ff @(posedge clk_i) begin
    add_dst[0]   <= dst_q;
    mul_dst[0]   <= dst_q;
    recip_dst[0] <= dst_q;
    sqrt_dst[0]  <= dst_q;
    for (int i = 1; i < AddLatency; i++) begin
      add_dst[i] <= add_dst[i-1];
    end
    for (int i = 1; i < MulLatency; i++) begin
      mul_dst[i] <= mul_dst[i-1];
    end
    for (int i = 1; i < RecipLatency; i++) begin
      recip_dst[i] <= recip_dst[i-1];
    end
    for (int i = 1; i < SqrtLatency; i++) begin
      sqrt_dst[i] <= sqrt_dst[i-1];
    end
  end

  // register file
  for (genvar i = 0; i < IndexCount; i++) begin : g_reg
    localparam int unsigned Context = i / RegCount;
    localparam int unsigned Register = i % RegCount;
    localparam int unsigned Lane = (Register >= int'(RegSrc) && Register < VectorEnd) ?
        (Register - int'(RegSrc)) % Lanes : 0;
    localparam index_t Base = index_t'(i - Lane);

    if (writable(Register)) begin : g_writable
      logic [5:0] write;
      f32_t load_value;
      logic pending_set;
      logic pending_clear;

      if (Register == int'(RegSrcAlpha)) begin : g_src_alpha
        assign load_value = clamp(req_source_i[3]);
      end else if (Register == int'(RegDstAlpha)) begin : g_dst_alpha
        assign load_value = clamp(req_destination_i[3]);
      end else if (Register >= int'(RegSrc) && Register < int'(RegSrc) + 3) begin : g_src
        assign load_value = clamp(req_source_i[Register-int'(RegSrc)]);
      end else if (Register >= int'(RegDst) && Register < int'(RegDst) + 3) begin : g_dst
        assign load_value = clamp(req_destination_i[Register-int'(RegDst)]);
      end else begin : g_no_load
        assign load_value = '0;
      end

      assign write[0] = load && (chosen == 1'(Context)) &&
          (Register == int'(RegSrcAlpha) || Register == int'(RegDstAlpha) ||
           (Register >= int'(RegSrc) && Register < int'(RegDst) + 3));
      assign write[1] = logic_valid_q[Lane] && (dst_q == Base);
      assign write[2] = add_valid[Lane] && (add_dst[AddLatency-1] == Base);
      assign write[3] = mul_valid[Lane] && (mul_dst[MulLatency-1] == Base);
      assign write[4] = recip_valid[Lane] && (recip_dst[RecipLatency-1] == Base);
      assign write[5] = sqrt_valid[Lane] && (sqrt_dst[SqrtLatency-1] == Base);

      always_ff @(posedge clk_i) begin
        unique case (1'b1)
          write[0]: regs[i] <= load_value;
          write[1]: regs[i] <= logic_result[Lane];
          write[2]: regs[i] <= add_result[Lane];
          write[3]: regs[i] <= mul_result[Lane];
          write[4]: regs[i] <= recip_result[Lane];
          write[5]: regs[i] <= sqrt_result[Lane];
          default:  ;
        endcase
      end

      assign pending_set   = issue && writes_register && lane_active[Lane] && (current_dst == Base);
      assign pending_clear = write[5:1] != '0;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          pending_q[i] <= 1'b0;
        end else if (pending_set) begin
          pending_q[i] <= 1'b1;
        end else if (pending_clear) begin
          pending_q[i] <= 1'b0;
        end
      end

      // one writer per register and cycle, and only to a register that waits for it
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write));
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       pending_clear |-> pending_q[i] && !pending_set);
    end else begin : g_constant
      assign regs[i] = constant_value(Register);
      assign pending_q[i] = 1'b0;
    end
  end

  // response capture once all four result registers of the context are written
  typedef logic [3:0][31:0] color_t;

  logic   fifo_ready;
  color_t capture_color;
  index_t capture_base;
  index_t capture_alpha;

  assign capture_base = {capture_context_q, RegRes};
  assign capture_alpha = {capture_context_q, RegResAlpha};
  assign capture = capture_pending_q[capture_context_q] && fifo_ready && !pending_q[capture_alpha] &&
      !pending_q[capture_base] && !pending_q[capture_base+index_t'(1)] &&
      !pending_q[capture_base+index_t'(2)];
  assign capture_color = {
    regs[capture_alpha],
    regs[capture_base+index_t'(2)],
    regs[capture_base+index_t'(1)],
    regs[capture_base]
  };

  fsn_fifo #(
      .data_t(color_t),
      .DEPTH (2)
  ) u_response (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (capture),
      .in_ready_o (fifo_ready),
      .in_data_i  (capture_color),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o (rsp_color_o),
      .count_o    (),
      .full_o     (),
      .empty_o    ()
  );

  // assertions
  logic request_waits;
  logic response_waits;

  assign request_waits  = req_valid_i && !req_ready_o;
  assign response_waits = rsp_valid_o && !rsp_ready_i;

  assert property (@(posedge clk_i) disable iff (!rst_ni) !started_q |-> !req_ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load |-> req_equation_i inside {[BLEND_MULTIPLY : BLEND_HSL_LUMINOSITY]});
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !$isunknown(
      {req_source_i, req_destination_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_waits |=> req_valid_i && $stable(
      req_equation_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_waits |=> $stable(
      {req_source_i, req_destination_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) response_waits |=> rsp_valid_o && $stable(
      rsp_color_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> req_valid_i && req_ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue && writes_register && !current_vector |->
                   !(current_dst[RegWidth-1:0] inside {[RegSrc : reg_t'(VectorEnd - 1)]}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture |-> !$isunknown(capture_color));

endmodule
