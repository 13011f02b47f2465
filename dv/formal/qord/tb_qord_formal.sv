module tb_qord_formal;
  import fsn_pkg::*;
  import fsn_formal_pkg::*;

  localparam int Cycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic abort;
  logic tick;
  logic alloc_valid;
  logic alloc_place;
  logic alloc_buffer;
  logic alloc_partial;
  logic alloc_early_ok;
  fsn_draw_flags_t alloc_flags;
  logic clear_valid;
  logic early_ready;
  logic dispatched_valid;
  fsn_tag_t dispatched_tag;
  logic ret_valid;
  fsn_return_t ret;
  logic retire_ready;
  logic [1:0] err_ready;
  logic pass;
  int steps = 0;
  int retirements = 0;

  fsn_qord_formal dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .abort_i(abort),
      .tick_i(tick),
      .alloc_valid_i(alloc_valid),
      .alloc_place_i(alloc_place),
      .alloc_buffer_i(alloc_buffer),
      .alloc_partial_i(alloc_partial),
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
      .pass_i(pass)
  );

  // free inputs, kept inside the harness assumptions
  always @(negedge clk) begin
    abort <= 1'b0;
    tick <= ($urandom_range(9) == 0);
    alloc_valid <= ($urandom_range(1) == 0);
    clear_valid <= 1'b0;
    alloc_place <= 1'($urandom_range(1));
    alloc_buffer <= 1'($urandom_range(1));
    alloc_partial <= 1'($urandom_range(1));
    alloc_early_ok <= ($urandom_range(2) != 0);
    alloc_flags <= fsn_draw_flags_t'($urandom_range(3));
    early_ready <= ($urandom_range(3) != 0);
    ret_valid <= ($urandom_range(2) == 0);
    ret <= '0;
    ret.tag.idx <= TAG_IDX_W'($urandom_range(3));
    ret.tag.gen <= 2'($urandom_range(3));
    ret.keep <= coverage_t'($urandom);
    ret.depth_valid <= 1'($urandom_range(1));
    retire_ready <= ($urandom_range(3) != 0);
    err_ready <= 2'($urandom_range(3));
    pass <= 1'($urandom_range(1));
    dispatched_valid <= ($urandom_range(1) == 0);
    dispatched_tag.idx <= TAG_IDX_W'($urandom_range(3));
    dispatched_tag.gen <= 2'($urandom_range(3));
  end

  always @(posedge clk) begin
    if (rst_n) steps++;
    if (rst_n && dut.dut.issue_fire) retirements++;
  end

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles) @(posedge clk);
    $display("%0d cycles, %0d retirements", steps, retirements);
    if (retirements < 1000) $error("too few retirements");
    else $display("PASS qord_interlock_sim");
    $finish;
  end

endmodule
