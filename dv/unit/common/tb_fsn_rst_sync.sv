module tb_fsn_rst_sync;

  localparam int unsigned Instances = 3;
  localparam int Stages[Instances] = '{2, 3, 5};

  logic clk;
  logic rst_n;
  logic [Instances-1:0] rst_out;
  int unsigned errors = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar v = 0; v < Instances; v++) begin : g_dut
    fsn_rst_sync #(
        .STAGES(Stages[v])
    ) u_dut (
        .clk_i (clk),
        .rst_ni(rst_n),
        .rst_no(rst_out[v])
    );
  end

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // reset falls after time 0, so that its edge clears a random start state
  initial begin
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    #1;
    check(rst_out == '0, "outputs not asserted at reset");

    for (int round = 0; round < 4; round++) begin
      repeat (3) @(posedge clk);

      // release between edges, count edges until each output releases
      #(2 + round);
      rst_n = 1'b1;
      for (int edge_count = 1; edge_count <= 6; edge_count++) begin
        @(posedge clk);
        #1;
        for (int v = 0; v < Instances; v++) begin
          check(rst_out[v] == (edge_count >= Stages[v]), $sformatf(
                "stages %0d: output %b after %0d edges", Stages[v], rst_out[v], edge_count));
        end
      end

      // assertion is immediate, with no clock edge
      #(1 + round);
      rst_n = 1'b0;
      #1;
      check(rst_out == '0, "outputs not asserted at once");
    end

    if (errors != 0) begin
      $fatal(1, "FAIL common_rst_sync: %0d errors", errors);
    end
    $display("PASS common_rst_sync");
    $finish;
  end

endmodule
