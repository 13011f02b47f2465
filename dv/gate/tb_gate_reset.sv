module tb_gate_reset;

  import fsn_pkg::*;

  localparam fsn_cfg_t CFG = FSN_CFG_SMALL;
  localparam int ResetCycles = 1;
  localparam int IdleCycles = 300;
  localparam logic [APB_ADDR_W-1:0] RegId = '0;
  localparam logic [APB_DATA_W-1:0] IdValue = 32'h4653_4E01;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // control inputs
  logic rst_n;
  logic cmd_valid;
  logic vertex_valid;
  logic [CFG.lanes-1:0] disp_ready;
  logic [CFG.lanes-1:0] ret_valid;
  fsn_apb_req_t apb_req;
  fsn_axi_rsp_t axi_rsp;

  // data inputs, left unknown throughout
  fsn_cmd_t cmd = 'x;
  fsn_vertex_t vertex = 'x;
  fsn_types #(CFG)::return_t [CFG.lanes-1:0] ret = 'x;

  logic cmd_ready;
  logic vertex_ready;
  logic [CFG.lanes-1:0] disp_valid;
  fsn_types #(CFG)::dispatch_t [CFG.lanes-1:0] disp;
  logic [CFG.lanes-1:0] ret_ready;
  fsn_apb_rsp_t apb_rsp;
  fsn_axi_req_t axi_req;
  logic irq;
  logic abort;

  fsn_top_small dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cmd_valid_i   (cmd_valid),
      .cmd_i         (cmd),
      .cmd_ready_o   (cmd_ready),
      .vertex_valid_i(vertex_valid),
      .vertex_i      (vertex),
      .vertex_ready_o(vertex_ready),
      .disp_valid_o  (disp_valid),
      .disp_o        (disp),
      .disp_ready_i  (disp_ready),
      .ret_valid_i   (ret_valid),
      .ret_i         (ret),
      .ret_ready_o   (ret_ready),
      .apb_req_i     (apb_req),
      .apb_rsp_o     (apb_rsp),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp),
      .irq_o         (irq),
      .abort_o       (abort)
  );

  // control outputs, in the order they are printed
  localparam int ControlBits = 11 + 2 * CFG.lanes;
  wire [ControlBits-1:0] control = {
    cmd_ready,
    vertex_ready,
    disp_valid,
    ret_ready,
    apb_rsp.pready,
    apb_rsp.pslverr,
    axi_req.aw_valid,
    axi_req.w_valid,
    axi_req.b_ready,
    axi_req.ar_valid,
    axi_req.r_ready,
    irq,
    abort
  };
  // the outputs that must be low in reset and in the cycle after it
  wire [ControlBits-1:0] low_in_reset = {
    cmd_ready,
    vertex_ready,
    disp_valid,
    ret_ready,
    apb_rsp.pready,
    1'b0,
    axi_req.aw_valid,
    axi_req.w_valid,
    1'b0,
    axi_req.ar_valid,
    1'b0,
    irq,
    abort
  };

  int failures = 0;
  int cycle = 0;
  bit quiet = 1'b1;

  task automatic fail(string what);
    failures++;
    if (failures <= 10)
      $display(
          "cycle %0d: %s: cmd_ready %b vertex_ready %b disp_valid %b ret_ready %b pready %b pslverr %b aw_valid %b w_valid %b b_ready %b ar_valid %b r_ready %b irq %b abort %b",
          cycle,
          what,
          cmd_ready,
          vertex_ready,
          disp_valid,
          ret_ready,
          apb_rsp.pready,
          apb_rsp.pslverr,
          axi_req.aw_valid,
          axi_req.w_valid,
          axi_req.b_ready,
          axi_req.ar_valid,
          axi_req.r_ready,
          irq,
          abort
      );
  endtask

  // checks between edges, once the outputs have settled
  always @(negedge clk) begin
    if (rst_n === 1'b0 || rst_n === 1'b1) begin
      if ($isunknown(control)) fail("unknown control output");
      if (quiet && low_in_reset !== '0) fail("control output high in reset");
    end
  end

  task automatic apb_read(logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data);
    int waits = 0;
    apb_req <= '{psel: 1'b1, penable: 1'b0, pwrite: 1'b0, paddr: address, default: '0};
    @(posedge clk);
    apb_req.penable <= 1'b1;
    do begin
      @(posedge clk);
      waits++;
    end while (apb_rsp.pready !== 1'b1 && waits < 100);
    data = apb_rsp.prdata;
    if (apb_rsp.pready !== 1'b1) fail("APB read got no pready");
    apb_req <= '0;
  endtask

  initial begin
    logic [APB_DATA_W-1:0] id;
    rst_n = 1'bx;
    cmd_valid = 1'bx;
    vertex_valid = 1'bx;
    disp_ready = 'x;
    ret_valid = 'x;
    apb_req = 'x;
    axi_rsp = 'x;

    // Registered outputs must start unknown, or the run would not show that
    // the reset alone makes them known.
    #0.25;
    if (!$isunknown(control)) fail("control outputs known before the reset");

    // reset from an unknown state, with every valid and ready of the inputs low
    #0.25;
    cmd_valid = 1'b0;
    vertex_valid = 1'b0;
    disp_ready = '0;
    ret_valid = '0;
    apb_req = '0;
    apb_req.paddr = 'x;
    apb_req.pwdata = 'x;
    axi_rsp = 'x;
    axi_rsp.aw_ready = 1'b0;
    axi_rsp.w_ready = 1'b0;
    axi_rsp.b_valid = 1'b0;
    axi_rsp.ar_ready = 1'b0;
    axi_rsp.r_valid = 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;

    // The release passes two synchronizer stages, and the cycle after it must
    // still be quiet.
    repeat (3) @(posedge clk);
    quiet = 1'b0;
    repeat (IdleCycles) @(posedge clk);

    apb_read(RegId, id);
    if (id !== IdValue) fail($sformatf("ID read %h, expected %h", id, IdValue));
    repeat (4) @(posedge clk);

    $display("%0d cycles", cycle);
    if (failures > 0) $error("gate_reset_small failed: %0d checks", failures);
    else $display("PASS gate_reset_small");
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

endmodule
