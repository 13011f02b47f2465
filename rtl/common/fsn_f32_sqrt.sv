module fsn_f32_sqrt (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [31:0] x_i,
    output logic        valid_o,
    output logic [31:0] result_o
);

  import fsn_fp_pkg::*;

  localparam logic [31:0] CanonicalNan = 32'h7fc0_0000;

  // restoring recurrence, one root bit per stage: 24 significand bits and a round bit
  localparam int unsigned Digits = 25;
  localparam int unsigned Latency = Digits + 2;
  localparam int unsigned RadicandWidth = 26;
  localparam int unsigned RootWidth = Digits;
  localparam int unsigned RemWidth = RootWidth + 1;
  localparam int unsigned ShiftedWidth = RemWidth + 2;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic zero;
    logic sign;
  } class_t;

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];

  // unpack and normalize
  logic [6:0] x_lz;
  logic x_subnormal;
  logic [23:0] x_sig;
  exp_t x_exp;
  logic x_odd;

  assign x_subnormal = (x_i[30:23] == '0);
  assign x_lz = lzc64({x_i[22:0], {41{1'b1}}});
  assign x_sig = x_subnormal ? {x_i[22:0], 1'b0} << x_lz : {1'b1, x_i[22:0]};
  assign x_exp = x_subnormal ? -exp_t'(x_lz) : exp_t'(x_i[30:23]);

  // an even biased exponent is an odd true exponent, whose radicand is doubled
  assign x_odd = !x_exp[0];

  class_t s1_class;
  exp_t s1_exp;
  logic [RadicandWidth-1:0] s1_radicand;

  always_ff @(posedge clk_i) begin
    s1_class.nan <= (x_i[30:23] == 8'hff) && (x_i[22:0] != '0);
    s1_class.infinite <= (x_i[30:0] == 31'h7f80_0000);
    s1_class.zero <= (x_i[30:0] == '0);
    s1_class.sign <= x_i[31];
    s1_exp <= (x_exp + exp_t'(127) - exp_t'(x_odd)) >>> 1;
    s1_radicand <= x_odd ? {x_sig, 2'b00} : {1'b0, x_sig, 1'b0};
  end

  // root digits
  class_t stage_class[Digits];
  exp_t stage_exp[Digits];
  logic [RadicandWidth-1:0] stage_radicand[Digits];
  logic [RemWidth-1:0] stage_rem[Digits];
  logic [RootWidth-1:0] stage_root[Digits];

  for (genvar d = 0; d < Digits; d++) begin : g_digit
    class_t previous_class;
    exp_t previous_exp;
    logic [RadicandWidth-1:0] previous_radicand;
    logic [RemWidth-1:0] previous_rem;
    logic [RootWidth-1:0] previous_root;
    logic [ShiftedWidth-1:0] shifted;
    logic [ShiftedWidth:0] trial;
    logic [ShiftedWidth-1:0] next_rem;

    if (d == 0) begin : g_first
      assign previous_class = s1_class;
      assign previous_exp = s1_exp;
      assign previous_radicand = s1_radicand;
      assign previous_rem = '0;
      assign previous_root = '0;
    end else begin : g_next
      assign previous_class = stage_class[d-1];
      assign previous_exp = stage_exp[d-1];
      assign previous_radicand = stage_radicand[d-1];
      assign previous_rem = stage_rem[d-1];
      assign previous_root = stage_root[d-1];
    end

    assign shifted = {previous_rem, previous_radicand[RadicandWidth-1-:2]};
    assign trial = {1'b0, shifted} - (ShiftedWidth + 1)'({previous_root, 2'b01});
    assign next_rem = trial[ShiftedWidth] ? shifted : trial[ShiftedWidth-1:0];

    always_ff @(posedge clk_i) begin
      stage_class[d] <= previous_class;
      stage_exp[d] <= previous_exp;
      stage_radicand[d] <= previous_radicand << 2;
      stage_rem[d] <= next_rem[RemWidth-1:0];
      stage_root[d] <= {previous_root[RootWidth-2:0], !trial[ShiftedWidth]};
    end

    // the remainder stays at most twice the root, so its top bits are never lost
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_q[d] |-> next_rem[ShiftedWidth-1:RemWidth] == '0);
  end

  // round and pack, the remainder gives the exact sticky bit
  class_t last_class;
  exp_t last_exp;
  logic [RootWidth-1:0] last_root;
  logic rem_nonzero;

  assign last_class = stage_class[Digits-1];
  assign last_exp = stage_exp[Digits-1];
  assign last_root = stage_root[Digits-1];
  assign rem_nonzero = (stage_rem[Digits-1] != '0);

  always_ff @(posedge clk_i) begin
    if (last_class.nan || (last_class.sign && !last_class.zero)) begin
      result_o <= CanonicalNan;
    end else if (last_class.zero || last_class.infinite) begin
      result_o <= {last_class.sign, last_class.infinite ? 8'hff : 8'h00, 23'd0};
    end else begin
      result_o <= round_pack(1'b0, last_exp, {last_root[RootWidth-2:0], rem_nonzero});
    end
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(x_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(result_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_q[Latency-2] && last_class == '0 |-> last_root[RootWidth-1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_q[Latency-2] && last_class == '0
                   |-> stage_rem[Digits-1] <= RemWidth'({last_root, 1'b0}));

endmodule
