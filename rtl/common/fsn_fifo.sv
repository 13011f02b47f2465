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

  end else if ($bits(data_t) * RingDepth <= fsn_ram_pkg::FLOP_LIMIT) begin : g_ring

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

  end else begin : g_ram_ring

    localparam int unsigned Width = $bits(data_t);

    logic [PtrWidth-1:0] write_ptr_q;
    logic [PtrWidth-1:0] read_ptr_q;
    logic [PtrWidth-1:0] read_next_q;
    logic [PtrWidth-1:0] read_addr;
    logic ring_empty;
    logic ring_single;
    logic ring_push;
    logic ring_pop;
    logic head_load;
    logic front_written;
    logic bypass_valid_q;
    data_t bypass_q;
    logic [Width-1:0] ram_data;
    data_t ring_front;

    // ring holds everything but the head
    assign ring_empty = (count_q <= CountWidth'(1));
    assign ring_single = (count_q == CountWidth'(2));
    assign head_load = push && (!head_valid_q || (pop && ring_empty));
    assign ring_push = push && !head_load;
    assign ring_pop = pop && !ring_empty;

    function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
      return (ptr == PtrWidth'(RingDepth - 1)) ? '0 : ptr + 1'b1;
    endfunction

    // While the ring holds an entry, the RAM is read at the one that will be its front after
    // this clock, so the RAM output holds the next head. An entry written into the front
    // cannot be read back in time, so it is also caught in the bypass register.
    assign read_addr = ring_pop ? read_next_q : read_ptr_q;
    assign front_written = ring_push && (ring_empty || (ring_single && ring_pop));
    assign ring_front = bypass_valid_q ? bypass_q : data_t'(ram_data);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q   <= 1'b0;
        write_ptr_q    <= '0;
        read_ptr_q     <= '0;
        read_next_q    <= next_ptr('0);
        bypass_valid_q <= 1'b0;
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
          read_ptr_q  <= read_next_q;
          read_next_q <= next_ptr(read_next_q);
        end
        bypass_valid_q <= front_written;
      end
    end

    always_ff @(posedge clk_i) begin
      if (front_written) begin
        bypass_q <= in_data_i;
      end
      if (head_load) begin
        head_q <= in_data_i;
      end else if (ring_pop) begin
        head_q <= ring_front;
      end
    end

    fsn_ram_1r1w #(
        .WIDTH(Width),
        .DEPTH(RingDepth),
        .LANES(1)
    ) u_ring (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(ring_push),
        .waddr_i(write_ptr_q),
        .wdata_i(Width'(in_data_i)),
        .wmask_i(1'b1),
        .re_i(!ring_empty),
        .raddr_i(read_addr),
        .rdata_o(ram_data)
    );

    // ring pointers and bypass
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_next_q == next_ptr(read_ptr_q));
    assert property (@(posedge clk_i) disable iff (!rst_ni) bypass_valid_q |-> !ring_empty);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ring_empty |-> write_ptr_q == read_ptr_q);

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
