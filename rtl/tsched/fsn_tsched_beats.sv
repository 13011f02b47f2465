module fsn_tsched_beats
  import fsn_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned DATA_WIDTH = AXI_DATA_W,
    parameter bit FLAGS = 1'b1,
    localparam int unsigned AddrWidth = $clog2(DEPTH),
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                            in_valid_i,
    // a buffer narrower than a beat, or without flags, leaves those bits of it unread
    // verilator lint_off UNUSEDSIGNAL
    input  fsn_mem_rdata_t                  in_data_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                            out_valid_o,
    output fsn_mem_rdata_t                  out_data_o,
    input  logic                            out_ready_i,
    output logic           [CountWidth-1:0] count_o
);

  localparam int unsigned Width = FLAGS ? DATA_WIDTH + 2 : DATA_WIDTH;

  logic [AddrWidth-1:0] write_q;
  logic [AddrWidth-1:0] read_q;
  logic [CountWidth-1:0] stored_q;
  logic [CountWidth-1:0] count_q;
  logic reading_q;
  logic [1:0] held_q;
  logic [1:0][Width-1:0] hold_q;
  logic [Width-1:0] write_data;
  logic [Width-1:0] read_data;
  logic read;
  logic pop;

  // the ram gives data a cycle after the read, so two output registers keep a beat a cycle
  assign pop  = out_valid_o && out_ready_i;
  assign read = (stored_q != '0) && (2'(held_q) + 2'(reading_q) - 2'(pop) < 2'd2);

  fsn_ram_1r1w #(
      .WIDTH(Width),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i,
      .rst_ni,
      .we_i(in_valid_i),
      .waddr_i(write_q),
      .wdata_i(write_data),
      .wmask_i(1'b1),
      .re_i(read),
      .raddr_i(read_q),
      .rdata_o(read_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q <= '0;
      stored_q <= '0;
      count_q <= '0;
      reading_q <= 1'b0;
      held_q <= '0;
      hold_q <= '0;
    end else begin
      // pointers wrap at DEPTH, which need not be a power of two
      if (in_valid_i) write_q <= (write_q == AddrWidth'(DEPTH - 1)) ? '0 : write_q + 1'b1;
      if (read) read_q <= (read_q == AddrWidth'(DEPTH - 1)) ? '0 : read_q + 1'b1;
      stored_q  <= stored_q + CountWidth'(in_valid_i) - CountWidth'(read);
      count_q   <= count_q + CountWidth'(in_valid_i) - CountWidth'(pop);
      reading_q <= read;

      // output registers, oldest in slot 0
      if (pop) begin
        hold_q[0] <= hold_q[1];
      end
      if (reading_q) begin
        if (held_q == 2'd0 || (held_q == 2'd1 && pop)) hold_q[0] <= read_data;
        else if (held_q == 2'd1 || (held_q == 2'd2 && pop)) hold_q[1] <= read_data;
      end
      held_q <= held_q + 2'(reading_q) - 2'(pop);
    end
  end

  // beats with or without their last and error flags
  if (FLAGS) begin : g_flags
    assign write_data = {in_data_i.data[DATA_WIDTH-1:0], in_data_i.last, in_data_i.error};
    assign out_data_o = '{
            data: AXI_DATA_W'(hold_q[0][Width-1:2]),
            last: hold_q[0][1],
            error: hold_q[0][0]
        };
  end else begin : g_data
    assign write_data = in_data_i.data[DATA_WIDTH-1:0];
    assign out_data_o = '{data: AXI_DATA_W'(hold_q[0]), last: 1'b0, error: 1'b0};
  end

  assign out_valid_o = (held_q != '0);
  assign count_o = count_q;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> count_q < CountWidth'(DEPTH));
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= 2'd2);

endmodule
