module fsn_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 2,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  data_t                  in_data_i,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output data_t                  out_data_o,
    output logic  [CountWidth-1:0] count_o,
    output logic                   full_o,
    output logic                   empty_o
);

  // the head entry sits in its own register and the rest in a ring behind it
  localparam int unsigned RingDepth = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam int unsigned PtrWidth = (RingDepth > 1) ? $clog2(RingDepth) : 1;

  logic push;
  logic pop;
  logic head_valid_q;
  data_t head_q;
  logic [CountWidth-1:0] count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  assign in_ready_o = (count_q != CountWidth'(DEPTH));
  assign out_valid_o = head_valid_q;
  assign out_data_o = head_q;
  assign count_o = count_q;
  assign full_o = (count_q == CountWidth'(DEPTH));
  assign empty_o = (count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push && !pop) begin
      count_q <= count_q + 1'b1;
    end else if (pop && !push) begin
      count_q <= count_q - 1'b1;
    end
  end

  if (DEPTH == 1) begin : g_single

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
      end else if (push) begin
        head_valid_q <= 1'b1;
      end else if (pop) begin
        head_valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        head_q <= in_data_i;
      end
    end

  end else begin : g_ring

    data_t ring_q[RingDepth];
    logic [PtrWidth-1:0] write_ptr_q;
    logic [PtrWidth-1:0] read_ptr_q;
    logic ring_empty;
    logic ring_push;
    logic ring_pop;
    logic head_load;

    // ring holds everything but the head
    assign ring_empty = (count_q <= CountWidth'(1));
    assign head_load  = push && (!head_valid_q || (pop && ring_empty));
    assign ring_push  = push && !head_load;
    assign ring_pop   = pop && !ring_empty;

    function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
      return (ptr == PtrWidth'(RingDepth - 1)) ? '0 : ptr + 1'b1;
    endfunction

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
        write_ptr_q  <= '0;
        read_ptr_q   <= '0;
      end else begin
        if (head_load || ring_pop) begin
          head_valid_q <= 1'b1;
        end else if (pop) begin
          head_valid_q <= 1'b0;
        end
        if (ring_push) begin
          write_ptr_q <= next_ptr(write_ptr_q);
        end
        if (ring_pop) begin
          read_ptr_q <= next_ptr(read_ptr_q);
        end
      end
    end

    // decoded access keeps every index inside the ring at any depth
    data_t ring_head;

    always_comb begin
      ring_head = ring_q[0];
      for (int unsigned i = 1; i < RingDepth; i++) begin
        if (read_ptr_q == PtrWidth'(i)) begin
          ring_head = ring_q[i];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < RingDepth; i++) begin
        if (ring_push && write_ptr_q == PtrWidth'(i)) begin
          ring_q[i] <= in_data_i;
        end
      end
      if (head_load) begin
        head_q <= in_data_i;
      end else if (ring_pop) begin
        head_q <= ring_head;
      end
    end

  end

  // assertions
  logic out_stalled;
  logic in_stalled;

  assign out_stalled = out_valid_o && !out_ready_i;
  assign in_stalled  = in_valid_i && !in_ready_o;

  if ((2 ** CountWidth) - 1 > DEPTH) begin : g_count_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(DEPTH));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_q == (count_q != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o |-> !in_ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stalled |=> out_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stalled |=> $stable(out_data_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_stalled |=> in_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_stalled |=> $stable(in_data_i));

endmodule
