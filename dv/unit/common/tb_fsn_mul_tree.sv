module tb_fsn_mul_tree;

  localparam int unsigned Cases = 9;
  localparam int unsigned WidthA[Cases] = '{50, 50, 25, 75, 66, 50, 24, 25, 3};
  localparam int unsigned WidthB[Cases] = '{50, 25, 26, 43, 26, 26, 24, 25, 2};
  localparam int unsigned WidthP[Cases] = '{100, 76, 51, 118, 68, 76, 48, 50, 5};
  localparam bit IsSigned[Cases] = '{1, 1, 1, 1, 1, 1, 0, 1, 1};
  localparam int unsigned Vectors = 20_000;

  int unsigned errors = 0;
  int unsigned cases_done = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("%s", what);
    end
  endfunction

  for (genvar v = 0; v < Cases; v++) begin : g_case
    localparam int unsigned AW = WidthA[v];
    localparam int unsigned BW = WidthB[v];
    localparam int unsigned PW = WidthP[v];
    localparam bit Signed = IsSigned[v];

    logic [AW-1:0] a;
    logic [BW-1:0] b;
    logic [PW-1:0] sum;
    logic [PW-1:0] carry;

    fsn_mul_tree #(
        .AW(AW),
        .BW(BW),
        .PW(PW),
        .Signed(Signed)
    ) u_dut (
        .a_i(a),
        .b_i(b),
        .sum_o(sum),
        .carry_o(carry)
    );

    // random words with the extremes mixed in
    function automatic logic [AW-1:0] pick_a(int unsigned n);
      logic [AW-1:0] value;
      case (n % 8)
        0: value = '0;
        1: value = '1;
        2: value = {1'b1, {(AW - 1) {1'b0}}};
        3: value = {1'b0, {(AW - 1) {1'b1}}};
        default: for (int i = 0; i < AW; i++) value[i] = 1'($urandom);
      endcase
      return value;
    endfunction

    function automatic logic [BW-1:0] pick_b(int unsigned n);
      logic [BW-1:0] value;
      case (n % 7)
        0: value = '0;
        1: value = '1;
        2: value = {1'b1, {(BW - 1) {1'b0}}};
        3: value = {1'b0, {(BW - 1) {1'b1}}};
        default: for (int i = 0; i < BW; i++) value[i] = 1'($urandom);
      endcase
      return value;
    endfunction

    initial begin
      logic [PW-1:0] expected;
      logic [PW-1:0] seen;
      logic [PW+AW-1:0] a_wide;
      logic [PW+BW-1:0] b_wide;
      for (int unsigned n = 0; n < Vectors; n++) begin
        a = pick_a(n / 7);
        b = pick_b(n);
        #1;
        a_wide = {{PW{Signed && a[AW-1]}}, a};
        b_wide = {{PW{Signed && b[BW-1]}}, b};
        expected = PW'(a_wide * b_wide);
        seen = sum + carry;
        if (seen !== expected) begin
          fail($sformatf(
               "%0dx%0d to %0d bits: %h times %h gave %h, expected %h",
               AW,
               BW,
               PW,
               a,
               b,
               seen,
               expected
               ));
        end
      end
      cases_done++;
    end
  end

  initial begin
    wait (cases_done == Cases);
    if (errors != 0) begin
      $fatal(1, "FAIL common_mul_tree: %0d errors", errors);
    end
    $display("PASS common_mul_tree");
    $finish;
  end

endmodule
