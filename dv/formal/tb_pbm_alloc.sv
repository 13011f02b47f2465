module tb_pbm_alloc;
  import fsn_pkg::*;

  localparam int Passes = 40;
  localparam int WatchdogCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  fsn_ctrl_t ctrl;
  logic req_valid;
  fsn_bin_req_t req;
  fsn_state_t [STATE_SETS-1:0] state;
  fsn_pass_t pass;
  logic wr_req_ready;
  logic wr_data_ready;
  logic wr_rsp_valid;
  fsn_mem_wrsp_t wr_rsp;
  logic slot_fill_valid;
  slot_t slot_fill;

  fsn_pbm_formal dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .ctrl_i(ctrl),
      .pbm_req_valid_i(req_valid),
      .pbm_req_i(req),
      .state_i(state),
      .slot_fill_valid_i(slot_fill_valid),
      .slot_fill_i(slot_fill),
      .pass_i(pass),
      .wr_req_ready_i(wr_req_ready),
      .wr_data_ready_i(wr_data_ready),
      .wr_rsp_valid_i(wr_rsp_valid),
      .wr_rsp_i(wr_rsp),
      .vertex_pick_i('0),
      .plain_pick_i(1'b0)
  );

  // counts for the closing check
  int cycles = 0;
  int grants[2];
  int refusals = 0;
  int fresh_chunks = 0;
  int writes = 0;
  int aborts = 0;
  int releases = 0;
  int first_grants = 0;
  int exhausted = 0;
  int owed[$];

  always @(posedge clk) begin
    if (rst_n) begin
      cycles++;
      if (cycles > WatchdogCycles) begin
        $fatal(1, "watchdog: %0d cycles, step %0d, pack %0b, burst %0b, owed %0d, out %0d", cycles,
               dut.dut.step_q, dut.dut.pack_busy, dut.dut.burst_busy, owed.size(),
               dut.dut.u_burst.outstanding_q);
      end
      if (dut.pbm_rsp_valid && dut.pbm_rsp.kind != PBM_FLUSH) begin
        if (dut.pbm_rsp.fail) refusals++;
        else grants[dut.pbm_rsp.kind==PBM_SEGMENT]++;
        if (!dut.pbm_rsp.fail && dut.u_check.fresh) fresh_chunks++;
        if (!dut.pbm_rsp.fail && dut.pbm_rsp.first) first_grants++;
      end
      if (dut.wr_req_valid && wr_req_ready) writes++;
    end
  end

  // memory: writes answered 1 to 8 clocks after their request
  always @(posedge clk) begin
    if (dut.wr_req_valid && wr_req_ready) owed.push_back($urandom_range(8, 1));
  end
  // slots filled again at random
  always @(negedge clk) begin
    slot_fill_valid <= ($urandom_range(63) == 0);
    slot_fill <= slot_t'($urandom_range(1));
  end

  always @(negedge clk) begin
    wr_req_ready  <= ($urandom_range(3) != 0);
    wr_data_ready <= ($urandom_range(3) != 0);
    wr_rsp_valid  <= 1'b0;
    wr_rsp        <= '0;
    foreach (owed[k]) if (owed[k] > 0) owed[k]--;
    if (owed.size() != 0 && owed[0] == 0) begin
      void'(owed.pop_front());
      wr_rsp_valid <= 1'b1;
    end
  end

  task automatic random_request();
    req = '0;
    case ($urandom_range(
        19
    ))
      0: req.kind = PBM_FLUSH;
      1, 2, 3, 4, 5, 6: req.kind = PBM_SEGMENT;
      default: req.kind = PBM_TRIANGLE;
    endcase
    req.triangle.slot = slot_t'($urandom_range(1));
    req.triangle.draw_id = draw_id_t'($urandom_range(1));
    for (int k = 0; k < 3; k++) begin
      req.triangle.vertex[k].x = $bits(req.triangle.vertex[k].x)'($urandom_range(5));
      req.triangle.vertex[k].y = $bits(req.triangle.vertex[k].y)'($urandom_range(1));
    end
    if ($urandom_range(3) == 0) begin
      req.triangle.vertex[1].bary[0] = 32'h3f80_0000;
      req.triangle.vertex[2].bary[1] = 32'h3f80_0000;
    end else begin
      req.triangle.vertex[0].bary[0] = 32'($urandom_range(2));
    end
  endtask

  task automatic send(fsn_bin_req_t item);
    req = item;
    req_valid = 1'b1;
    do @(negedge clk); while (!dut.pbm_req_ready);
    req_valid = 1'b0;
  endtask

  // vertex records wait in the packer until a flush closes the block
  task automatic flush_and_wait();
    fsn_bin_req_t item;
    item = '0;
    item.kind = PBM_FLUSH;
    send(item);
    while (!dut.status.idle) @(negedge clk);
  endtask

  // one pass: start, requests until the pool runs dry or an abort, then a pause
  task automatic run_pass(int pass_index);
    int requests;
    bit abort_now;
    ctrl.pool_chunks = CHUNK_W'($urandom_range(8));
    ctrl.pool_base = addr_t'({28'($urandom_range(15)), 12'd0});
    ctrl.phase = PHASE_BIN;
    requests = $urandom_range(900, 60);
    abort_now = ($urandom_range(4) == 0);
    for (int n = 0; n < requests; n++) begin
      random_request();
      send(req);
      if ($urandom_range(3) == 0) repeat ($urandom_range(3)) @(negedge clk);
      if (abort_now && n == requests / 2) break;
      // a partial render: flush, render, release and resume binning in the same pass
      if ($urandom_range(300) == 0 || (dut.u_check.failed_q && $urandom_range(3) == 0)) begin
        flush_and_wait();
        ctrl.phase = PHASE_PARTIAL;
        repeat ($urandom_range(3)) @(negedge clk);
        ctrl.pool_release = 1'b1;
        @(negedge clk);
        ctrl.pool_release = 1'b0;
        repeat ($urandom_range(2)) @(negedge clk);
        ctrl.phase = PHASE_BIN;
        releases++;
      end
    end
    if (abort_now) begin
      ctrl.abort = 1'b1;
      @(negedge clk);
      while (!dut.status.idle) @(negedge clk);
      ctrl.abort = 1'b0;
      aborts++;
    end else begin
      flush_and_wait();
    end
    if (dut.u_check.failed_q) exhausted++;
    ctrl.phase = PHASE_IDLE;
    repeat ($urandom_range(4, 1)) @(negedge clk);
  endtask

  initial begin
    ctrl = '0;
    req = '0;
    req_valid = 1'b0;
    pass = '0;
    foreach (state[k]) state[k] = fsn_state_t'({$urandom, $urandom, $urandom, $urandom});
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int p = 0; p < Passes; p++) begin
      run_pass(p);
      $display("pass %0d done at %0d", p, cycles);
    end
    $display("%0d cycles, %0d block and %0d segment grants, %0d refusals, %0d chunks, %0d writes",
             cycles, grants[0], grants[1], refusals, fresh_chunks, writes);
    $display("%0d passes ran dry, %0d aborts, %0d releases, %0d first triangles", exhausted,
             aborts, releases, first_grants);
    if (grants[0] < 1000 || grants[1] < 1000 || fresh_chunks < 100 || exhausted < 10 ||
        aborts < 3 || writes < 100 || releases < 20 || first_grants < 40) begin
      $error("stimulus too thin to exercise the allocator checks");
    end else begin
      $display("PASS pbm_alloc_sim");
    end
    $finish;
  end

endmodule
