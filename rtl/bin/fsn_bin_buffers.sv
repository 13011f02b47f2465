module fsn_bin_buffers #(
    parameter int unsigned Buffers = 128,
    localparam int unsigned BufferWidth = $clog2(Buffers)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_i,
    input  logic restart_i,
    output logic init_done_o,
    input  logic clear_i,

    input logic take_i,
    output logic available_o,
    output logic [BufferWidth-1:0] next_o,

    input logic free_valid_i,
    input logic [BufferWidth-1:0] free_i
);

  logic [Buffers-1:0][BufferWidth-1:0] free_q;
  logic [BufferWidth-1:0] free_head_q;
  logic [BufferWidth:0] free_count_q;
  logic [BufferWidth:0] init_q;

  assign init_done_o = (init_q == (BufferWidth + 1)'(Buffers - 1));
  assign available_o = (free_count_q != '0);
  assign next_o = free_q[free_head_q];

  // every buffer is listed once after reset and after an abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= '0;
    end else if (init_i) begin
      init_q <= init_q + 1'b1;
    end else if (restart_i) begin
      init_q <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_head_q  <= '0;
      free_count_q <= '0;
    end else if (init_i) begin
      free_head_q  <= '0;
      free_count_q <= init_q + 1'b1;
    end else if (clear_i) begin
      free_count_q <= '0;
    end else begin
      free_head_q  <= free_head_q + BufferWidth'(take_i);
      free_count_q <= free_count_q + (BufferWidth + 1)'(free_valid_i) - (BufferWidth + 1)'(take_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_i) begin
      free_q[init_q[BufferWidth-1:0]] <= init_q[BufferWidth-1:0];
    end else if (free_valid_i) begin
      free_q[free_head_q+free_count_q[BufferWidth-1:0]] <= free_i;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count_q <= (BufferWidth + 1)'(Buffers));
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> available_o);

endmodule
