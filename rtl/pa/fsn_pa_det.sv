module fsn_pa_det
  import fsn_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       valid_i,
    input  f32_t [2:0] x_i,
    input  f32_t [2:0] y_i,
    input  f32_t [2:0] w_i,
    input  logic       usable_i,
    output logic       valid_o,
    output logic       decisive_o,
    output logic       positive_o
);

  localparam int unsigned MulLatency = 5;
  localparam int unsigned AddLatency = 6;

  localparam logic [7:0] MinExponent = 8'd27;
  localparam logic [8:0] MarginExponent = 9'd19;

  typedef struct packed {
    f32_t [2:0] x;
    logic usable;
  } carry_t;

  // minor products
  logic [2:0] minor_valid;
  f32_t [2:0] m;
  f32_t [2:0] n;

  for (genvar i = 0; i < 3; i++) begin : g_minor
    localparam int unsigned J = (i + 1) % 3;
    localparam int unsigned K = (i + 2) % 3;

    fsn_f32_mul u_m (
        .clk_i,
        .rst_ni,
        .valid_i (valid_i),
        .a_i     (y_i[J]),
        .b_i     (w_i[K]),
        .valid_o (minor_valid[i]),
        .result_o(m[i])
    );

    fsn_f32_mul u_n (
        .clk_i,
        .rst_ni,
        .valid_i (valid_i),
        .a_i     (y_i[K]),
        .b_i     (w_i[J]),
        .valid_o (),
        .result_o(n[i])
    );
  end

  carry_t carry_minor;
  logic   carry_minor_valid;

  fsn_pa_delay #(
      .data_t(carry_t),
      .DEPTH (MulLatency)
  ) u_carry_minor (
      .clk_i,
      .rst_ni,
      .valid_i(valid_i),
      .data_i ('{x: x_i, usable: usable_i}),
      .valid_o(carry_minor_valid),
      .data_o (carry_minor)
  );

  // cofactors and their magnitude bounds
  logic [2:0] cofactor_valid;
  f32_t [2:0] a;
  f32_t [2:0] s;

  for (genvar i = 0; i < 3; i++) begin : g_cofactor
    fsn_f32_add u_a (
        .clk_i,
        .rst_ni,
        .valid_i (minor_valid[i]),
        .a_i     (m[i]),
        .b_i     (n[i]),
        .sub_i   (1'b1),
        .valid_o (cofactor_valid[i]),
        .result_o(a[i])
    );

    fsn_f32_add u_s (
        .clk_i,
        .rst_ni,
        .valid_i (minor_valid[i]),
        .a_i     ({1'b0, m[i][30:0]}),
        .b_i     ({1'b0, n[i][30:0]}),
        .sub_i   (1'b0),
        .valid_o (),
        .result_o(s[i])
    );
  end

  carry_t carry_cofactor;

  fsn_pa_delay #(
      .data_t(carry_t),
      .DEPTH (AddLatency)
  ) u_carry_cofactor (
      .clk_i,
      .rst_ni,
      .valid_i(carry_minor_valid),
      .data_i (carry_minor),
      .valid_o(),
      .data_o (carry_cofactor)
  );

  // terms, timed by the first lane
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] term_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  f32_t [2:0] p;
  f32_t [2:0] q;

  for (genvar i = 0; i < 3; i++) begin : g_term
    fsn_f32_mul u_p (
        .clk_i,
        .rst_ni,
        .valid_i (cofactor_valid[i]),
        .a_i     (carry_cofactor.x[i]),
        .b_i     (a[i]),
        .valid_o (term_valid[i]),
        .result_o(p[i])
    );

    fsn_f32_mul u_q (
        .clk_i,
        .rst_ni,
        .valid_i (cofactor_valid[i]),
        .a_i     ({1'b0, carry_cofactor.x[i][30:0]}),
        .b_i     (s[i]),
        .valid_o (),
        .result_o(q[i])
    );
  end

  logic usable_term;

  fsn_pa_delay #(
      .data_t(logic),
      .DEPTH (MulLatency)
  ) u_carry_term (
      .clk_i,
      .rst_ni,
      .valid_i(1'b0),
      .data_i (carry_cofactor.usable),
      .valid_o(),
      .data_o (usable_term)
  );

  // first sums
  logic sum_valid;
  f32_t p01;
  f32_t q01;

  fsn_f32_add u_p01 (
      .clk_i,
      .rst_ni,
      .valid_i (term_valid[0]),
      .a_i     (p[0]),
      .b_i     (p[1]),
      .sub_i   (1'b0),
      .valid_o (sum_valid),
      .result_o(p01)
  );

  fsn_f32_add u_q01 (
      .clk_i,
      .rst_ni,
      .valid_i (term_valid[0]),
      .a_i     (q[0]),
      .b_i     (q[1]),
      .sub_i   (1'b0),
      .valid_o (),
      .result_o(q01)
  );

  typedef struct packed {
    f32_t p2;
    f32_t q2;
    logic usable;
  } last_t;

  last_t carry_sum;

  fsn_pa_delay #(
      .data_t(last_t),
      .DEPTH (AddLatency)
  ) u_carry_sum (
      .clk_i,
      .rst_ni,
      .valid_i(1'b0),
      .data_i ('{p2: p[2], q2: q[2], usable: usable_term}),
      .valid_o(),
      .data_o (carry_sum)
  );

  // determinant and bound, of which the decision reads signs and exponents
  logic total_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  f32_t det;
  f32_t bound;
  /* verilator lint_on UNUSEDSIGNAL */

  fsn_f32_add u_det (
      .clk_i,
      .rst_ni,
      .valid_i (sum_valid),
      .a_i     (p01),
      .b_i     (carry_sum.p2),
      .sub_i   (1'b0),
      .valid_o (total_valid),
      .result_o(det)
  );

  fsn_f32_add u_bound (
      .clk_i,
      .rst_ni,
      .valid_i (sum_valid),
      .a_i     (q01),
      .b_i     (carry_sum.q2),
      .sub_i   (1'b0),
      .valid_o (),
      .result_o(bound)
  );

  logic usable_total;

  fsn_pa_delay #(
      .data_t(logic),
      .DEPTH (AddLatency)
  ) u_carry_total (
      .clk_i,
      .rst_ni,
      .valid_i(1'b0),
      .data_i (carry_sum.usable),
      .valid_o(),
      .data_o (usable_total)
  );

  // decision
  logic finite;
  logic decisive;

  assign finite = (det[30:23] != 8'hff) && (bound[30:23] != 8'hff);
  assign decisive = usable_total && finite && (det[30:23] >= MinExponent)
                    && ({1'b0, det[30:23]} + MarginExponent >= {1'b0, bound[30:23]});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= total_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    decisive_o <= decisive;
    positive_o <= !det[31];
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) minor_valid[0] == carry_minor_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) term_valid[0] |-> term_valid[2]);

endmodule
