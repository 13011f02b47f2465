module fsn_pa_delay #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 1
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  data_t data_i,
    output logic  valid_o,
    output data_t data_o
);

  localparam int unsigned Width = $bits(data_t);

  logic [DEPTH-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= valid_i;
      for (int i = 1; i < DEPTH; i++) begin
        valid_q[i] <= valid_q[i-1];
      end
    end
  end

  assign valid_o = valid_q[DEPTH-1];

  if (Width * DEPTH <= fsn_ram_pkg::FLOP_LIMIT) begin : g_flops

    data_t data_q[DEPTH];

    always_ff @(posedge clk_i) begin
      data_q[0] <= data_i;
      for (int i = 1; i < DEPTH; i++) begin
        data_q[i] <= data_q[i-1];
      end
    end

    assign data_o = data_q[DEPTH-1];

  end else begin : g_ring

    // Every cycle writes one entry and reads the one written DEPTH - 1 cycles before, whose
    // data leaves through the read register of the RAM one cycle later.
    localparam int unsigned PointerWidth = $clog2(DEPTH);
    localparam int unsigned RingDepth = 2 ** PointerWidth;

    logic [PointerWidth-1:0] write_q;
    logic [Width-1:0] read_data;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q <= '0;
      end else begin
        write_q <= write_q + 1'b1;
      end
    end

    fsn_ram_1r1w #(
        .WIDTH(Width),
        .DEPTH(RingDepth)
    ) u_ring (
        .clk_i,
        .rst_ni,
        .we_i   (1'b1),
        .waddr_i(write_q),
        .wdata_i(data_i),
        .wmask_i(1'b1),
        .re_i   (1'b1),
        .raddr_i(write_q - PointerWidth'(DEPTH - 1)),
        .rdata_o(read_data)
    );

    assign data_o = data_t'(read_data);

  end

endmodule
