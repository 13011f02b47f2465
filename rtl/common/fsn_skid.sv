module fsn_skid #(
    parameter type data_t = logic [7:0]
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o
);

  logic  main_valid_q;
  logic  skid_valid_q;
  data_t main_q;
  data_t skid_q;
  logic  push;
  logic  pop;

  assign push = in_valid_i && in_ready_o;
  assign pop = main_valid_q && out_ready_i;

  // ready comes straight from a flop, so it breaks the ready path
  assign in_ready_o = !skid_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o = main_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (skid_valid_q) begin
        if (pop) begin
          main_valid_q <= 1'b1;
          skid_valid_q <= 1'b0;
        end
      end else if (push && main_valid_q && !pop) begin
        skid_valid_q <= 1'b1;
      end else if (push) begin
        main_valid_q <= 1'b1;
      end else if (pop) begin
        main_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_valid_q) begin
      if (pop) begin
        main_q <= skid_q;
      end
    end else if (push && main_valid_q && !pop) begin
      skid_q <= in_data_i;
    end else if (push) begin
      main_q <= in_data_i;
    end
  end

  // assertions
  logic out_stalled;
  logic in_stalled;

  assign out_stalled = out_valid_o && !out_ready_i;
  assign in_stalled  = in_valid_i && !in_ready_o;

  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> main_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stalled |=> out_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stalled |=> $stable(out_data_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_stalled |=> in_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_stalled |=> $stable(in_data_i));

endmodule
