module tb_qord_order;
  import fsn_pkg::*;
  import fsn_formal_pkg::*;

  localparam int Cycles = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic abort = 1'b0;
  logic tick;
  logic alloc_valid;
  logic alloc_place;
  logic alloc_buffer;
  coverage_t alloc_coverage;
  logic alloc_early_ok;
  fsn_draw_flags_t alloc_flags;
  logic clear_valid;
  logic early_ready;
  logic dispatched_valid = 1'b0;
  fsn_tag_t dispatched_tag;
  logic ret_valid = 1'b0;
  fsn_return_t ret = '0;
  logic retire_ready;
  logic [1:0] err_ready;
  logic zs_stall;
  coverage_t pass;

  fsn_qord_order_formal dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .abort_i(abort),
      .tick_i(tick),
      .alloc_valid_i(alloc_valid),
      .alloc_place_i(alloc_place),
      .alloc_buffer_i(alloc_buffer),
      .alloc_coverage_i(alloc_coverage),
      .alloc_early_ok_i(alloc_early_ok),
      .alloc_flags_i(alloc_flags),
      .clear_valid_i(clear_valid),
      .early_ready_i(early_ready),
      .dispatched_valid_i(dispatched_valid),
      .dispatched_tag_i(dispatched_tag),
      .ret_valid_i(ret_valid),
      .ret_i(ret),
      .retire_ready_i(retire_ready),
      .err_ready_i(err_ready),
      .zs_stall_i(zs_stall),
      .pass_i(pass)
  );

  // every dispatch is reported in the next cycle
  always @(posedge clk) begin
    dispatched_valid <= rst_n && dut.early_valid && early_ready;
    dispatched_tag   <= dut.early.tag;
  end

  // the shader holds every quad it was sent with a live tag and returns it once, in any order
  fsn_tag_t held[$];
  int sends = 0;
  int retirements = 0;
  int aborts = 0;
  int steps = 0;
  int longest_wait = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      steps++;
      if (steps > 4 * Cycles) $fatal(1, "watchdog: %0d cycles", steps);
      if (dut.dut.issue_fire) retirements++;
      foreach (dut.u_check.wait_q[t]) begin
        if (int'(dut.u_check.wait_q[t]) > longest_wait) longest_wait = int'(dut.u_check.wait_q[t]);
      end
      if (dut.dut.reclaim) held.delete();
      else begin
        if (ret_valid && dut.ret_ready) begin
          foreach (held[k])
          if (held[k] == ret.tag) begin
            held.delete(k);
            break;
          end
        end
        if (dut.early_valid && early_ready && dut.u_check.live_q[dut.early.tag.idx[1:0]]) begin
          held.push_back(dut.early.tag);
          sends++;
        end
      end
    end
  end

  function automatic bit is_held(fsn_tag_t tag);
    foreach (held[k]) if (held[k] == tag) return 1'b1;
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    tick <= ($urandom_range(7) == 0);
    alloc_valid <= ($urandom_range(1) == 0);
    clear_valid <= ($urandom_range(30) == 0);
    alloc_place <= 1'($urandom_range(1));
    alloc_buffer <= 1'($urandom_range(1));
    alloc_coverage <= coverage_t'($urandom_range(16'hffff, 1));
    alloc_early_ok <= ($urandom_range(2) != 0);
    alloc_flags <= fsn_draw_flags_t'($urandom_range(3));
    early_ready <= ($urandom_range(3) != 0);
    retire_ready <= ($urandom_range(3) != 0);
    err_ready <= 2'($urandom_range(3));
    zs_stall <= ($urandom_range(4) == 0);
    pass <= coverage_t'($urandom);

    // a return stays up until taken, unless an abort reclaimed its tag
    if (ret_valid && !is_held(ret.tag)) ret_valid <= 1'b0;
    if ((!ret_valid || !is_held(ret.tag)) && held.size() != 0 && $urandom_range(2) == 0) begin
      ret_valid <= 1'b1;
      ret.tag <= held[$urandom_range(held.size()-1)];
      ret.keep <= coverage_t'($urandom);
      ret.depth_valid <= 1'($urandom_range(1));
    end
  end

  // aborts held until the lane is idle
  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (steps < Cycles) begin
      repeat ($urandom_range(6000, 500)) @(negedge clk);
      abort = 1'b1;
      aborts++;
      do @(negedge clk); while (!dut.idle);
      abort = 1'b0;
    end
    $display(
        "%0d cycles, %0d sends, %0d retirements, %0d aborts, longest wait of an oldest quad %0d",
        steps, sends, retirements, aborts, longest_wait);
    if (retirements < 5000 || aborts < 5) $error("stimulus too thin to exercise the order checks");
    else $display("PASS qord_order_sim");
    $finish;
  end

endmodule
