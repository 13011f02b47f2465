module fsn_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned Lag = STAGES - 1;

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // assertions
  if (STAGES < 2) begin : g_stages_check
    $error("fsn_rst_sync needs at least two stages");
  end

  assert property (@(posedge clk_i) !rst_ni |-> !rst_no);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(rst_no) |-> $past(sync_q[0], Lag));

endmodule
