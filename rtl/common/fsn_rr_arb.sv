module fsn_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  logic         ready_i,
    input  logic         hold_i,
    output logic [N-1:0] gnt_o
);

  logic [N-1:0] priority_q;
  logic [N-1:0] lock_gnt_q;
  logic         locked_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;
  logic [N-1:0] free_gnt;
  logic         accept;
  logic [N-1:0] above_winner;

  // priority_q is a thermometer mask of the requesters at or above the pointer
  assign masked_req = req_i & priority_q;

  always_comb begin
    masked_gnt = '0;
    plain_gnt  = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked_req[i]) begin
        masked_gnt = N'(1) << i;
      end
      if (req_i[i]) begin
        plain_gnt = N'(1) << i;
      end
    end
  end

  assign free_gnt = (masked_req != '0) ? masked_gnt : plain_gnt;
  assign above_winner = N'(({1'b0, gnt_o} << 1) - 1'b1);
  assign gnt_o = locked_q ? lock_gnt_q : free_gnt;
  assign accept = (gnt_o != '0) && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '1;
      lock_gnt_q <= '0;
      locked_q   <= 1'b0;
    end else if (accept) begin
      locked_q   <= hold_i;
      lock_gnt_q <= gnt_o;
      if (!hold_i) begin
        // next search starts one above the winner
        priority_q <= ~above_winner;
      end
    end
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i != '0 && !locked_q |-> gnt_o != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) locked_q |-> $onehot(lock_gnt_q));

endmodule
