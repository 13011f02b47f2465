module fsn_setup_mul #(
    parameter int unsigned AW = 25,
    parameter int unsigned BW = 25,
    parameter int unsigned PW = 50,
    localparam int unsigned Chunk = 10,
    localparam int unsigned Chunks = (BW + Chunk - 1) / Chunk,
    localparam int unsigned PartW = AW + Chunk + 1
) (
    input  logic          clk_i,
    input  logic          en_i,
    input  logic [AW-1:0] a_i,
    input  logic [BW-1:0] b_i,
    output logic [PW-1:0] p_o
);

  // signed a times signed b in 10-bit slices of b, so that each stage holds one narrow multiply
  logic [Chunks-1:0][PartW-1:0] part_q;
  logic [Chunks-1:0][PartW-1:0] part;
  logic [PW-1:0] sum;
  logic [PW-1:0] p_q;

  for (genvar k = 0; k < Chunks; k++) begin : g_part
    logic signed [Chunk:0] slice;
    if (k == Chunks - 1) begin : g_top
      assign slice = (Chunk + 1)'($signed(b_i[BW-1:k*Chunk]));
    end else begin : g_low
      assign slice = {1'b0, b_i[k*Chunk+:Chunk]};
    end
    assign part[k] = PartW'($signed(a_i) * slice);
  end

  always_comb begin
    sum = '0;
    for (int k = 0; k < Chunks; k++) begin
      sum = sum + (PW'($signed(part_q[k])) << (k * Chunk));
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      part_q <= part;
      p_q <= sum;
    end
  end

  assign p_o = p_q;

endmodule
