module fsn_clip_pick #(
    parameter type element_t = logic [31:0],
    parameter int unsigned COUNT = 9,
    parameter int unsigned INDEX_W = 4
) (
    input  element_t [  COUNT-1:0] list_i,
    input  logic     [INDEX_W-1:0] index_i,
    output element_t               element_o
);

  // an index past the last element gives zero
  always_comb begin
    element_o = '0;
    for (int i = 0; i < COUNT; i++) begin
      if (index_i == INDEX_W'(i)) begin
        element_o = list_i[i];
      end
    end
  end

endmodule
