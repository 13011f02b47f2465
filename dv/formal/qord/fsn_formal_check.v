module fsn_formal_check (
    input wire clk_i,
    input wire rst_ni,
    input wire assume_i,
        input wire [3:0] assert_i,
    input wire cover_i
);

`ifdef FORMAL
  // one cycle of reset, then none
  reg started = 1'b0;

  always @(posedge clk_i) begin
    started <= 1'b1;
        assume (rst_ni == started);
    if (rst_ni) begin
      cover (cover_i);
    end
  end
`endif

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (assume_i);
      assert (&assert_i);
    end
  end

endmodule
