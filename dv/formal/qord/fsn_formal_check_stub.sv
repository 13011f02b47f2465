(* blackbox *)
module fsn_formal_check (
    input logic clk_i,
    input logic rst_ni,
    input logic assume_i,
    input logic [3:0] assert_i,
    input logic cover_i
);
endmodule
