module fsn_tsched_span #(
    parameter int unsigned COUNT = 12,
    parameter int unsigned WIDTH = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [COUNT-1:0][WIDTH-1:0] value_i,
    input logic [COUNT-1:0]            valid_i,
    input logic [WIDTH-1:0]            low_i,
    input logic [WIDTH-1:0]            high_i,

    output logic [WIDTH-1:0] low_o,
    output logic [WIDTH-1:0] high_o
);

  // Every pair is compared at once and the extreme is picked one-hot, because a
  // chain or a tree of compare and select stages misses the clock. Ties go to
  // the lower index for the low end and to the higher index for the high end,
  // so at most one value is picked. Both ends read the same compare of a pair.
  logic [COUNT-1:0] low_pick;
  logic [COUNT-1:0] high_pick;

  always_comb begin
    for (int a = 0; a < COUNT; a++) begin
      low_pick[a]  = valid_i[a] && value_i[a] < low_i;
      high_pick[a] = valid_i[a] && value_i[a] > high_i;
      for (int b = 0; b < COUNT; b++) begin
        if (b > a) begin
          low_pick[a] &= !valid_i[b] || (value_i[a] <= value_i[b]);
          high_pick[a] &= !valid_i[b] || !(value_i[a] <= value_i[b]);
        end else if (b < a) begin
          low_pick[a] &= !valid_i[b] || !(value_i[b] <= value_i[a]);
          high_pick[a] &= !valid_i[b] || (value_i[b] <= value_i[a]);
        end
      end
    end
  end

  always_comb begin
    low_o  = (low_pick == '0) ? low_i : '0;
    high_o = (high_pick == '0) ? high_i : '0;
    for (int a = 0; a < COUNT; a++) begin
      low_o |= low_pick[a] ? value_i[a] : '0;
      high_o |= high_pick[a] ? value_i[a] : '0;
    end
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      low_pick
  ) && $onehot0(
      high_pick
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) low_o <= low_i && high_o >= high_i);

endmodule
