module fsn_ram_1r1w
  import fsn_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned LANES = 1,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic [    LANES-1:0] wmask_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    WIDTH-1:0] rdata_o
);

  localparam int unsigned LaneWidth = WIDTH / LANES;

  logic [WIDTH-1:0] bit_mask;

  if (LANES * LaneWidth != WIDTH) begin : g_lane_check
    $error("fsn_ram_1r1w: WIDTH must be a multiple of LANES");
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_mask
    assign bit_mask[lane*LaneWidth+:LaneWidth] = {LaneWidth{wmask_i[lane]}};
  end

  if (WIDTH * DEPTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= (mem_q[waddr_i] & ~bit_mask) | (wdata_i & bit_mask);
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // one column covers every lane, because these macros take a write mask
    localparam int unsigned Macro = best_macro(RAM_1R1W, DEPTH, 1, WIDTH);
    localparam int unsigned MacroDepth = macro_depth(RAM_1R1W, Macro);
    localparam int unsigned MacroWidth = macro_width(RAM_1R1W, Macro);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Banks = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned Slices = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadWidth = Slices * MacroWidth;
    localparam int unsigned WideWidth = (AddrWidth > MacroAddrWidth) ? AddrWidth : MacroAddrWidth;

    logic [WideWidth-1:0] waddr_wide;
    logic [WideWidth-1:0] raddr_wide;
    logic [MacroAddrWidth-1:0] write_word;
    logic [MacroAddrWidth-1:0] read_word;
    logic [BankWidth-1:0] write_bank;
    logic [BankWidth-1:0] read_bank;
    logic [BankWidth-1:0] read_bank_q;
    logic [PadWidth-1:0] write_pad;
    logic [PadWidth-1:0] mask_pad;
    logic [Banks-1:0][PadWidth-1:0] read_pad;

    assign waddr_wide = WideWidth'(waddr_i);
    assign raddr_wide = WideWidth'(raddr_i);
    assign write_word = waddr_wide[MacroAddrWidth-1:0];
    assign read_word  = raddr_wide[MacroAddrWidth-1:0];
    if (Banks > 1) begin : g_bank
      assign write_bank = BankWidth'(waddr_wide >> MacroAddrWidth);
      assign read_bank  = BankWidth'(raddr_wide >> MacroAddrWidth);
    end else begin : g_one_bank
      assign write_bank = '0;
      assign read_bank  = '0;
    end

    assign write_pad = PadWidth'(wdata_i);
    assign mask_pad  = PadWidth'(bit_mask);
    // decoded bank select keeps the index inside the banks, and padding bits of the last
    // slice are read and dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PadWidth-1:0] read_row;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      read_row = read_pad[0];
      for (int unsigned b = 1; b < Banks; b++) begin
        if (read_bank_q == BankWidth'(b)) begin
          read_row = read_pad[b];
        end
      end
    end

    assign rdata_o = read_row[WIDTH-1:0];

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_bank_q <= read_bank;
      end
    end

    for (genvar b = 0; b < Banks; b++) begin : g_bank_row
      logic read_enable;
      logic write_enable;
      assign read_enable  = re_i && (read_bank == BankWidth'(b));
      assign write_enable = we_i && (write_bank == BankWidth'(b));
      for (genvar s = 0; s < Slices; s++) begin : g_slice
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] wm;
        logic [MacroWidth-1:0] rd;
        assign wd = write_pad[s*MacroWidth+:MacroWidth];
        assign wm = mask_pad[s*MacroWidth+:MacroWidth];
        assign read_pad[b][s*MacroWidth+:MacroWidth] = rd;
        case (Macro)
          0: begin : g_m
            fakeregfile_32x46 u_macro (
                .rclk(clk_i),
                .wclk(clk_i),
                .ren_in(read_enable),
                .wen_in(write_enable),
                .raddr_in(read_word),
                .waddr_in(write_word),
                .wdata_in(wd),
                .wmask_in(wm),
                .rdata_out(rd)
            );
          end
          default:
          begin : g_m
            fakeregfile_64x64 u_macro (
                .rclk(clk_i),
                .wclk(clk_i),
                .ren_in(read_enable),
                .wen_in(write_enable),
                .raddr_in(read_word),
                .waddr_in(write_word),
                .wdata_in(wd),
                .wmask_in(wm),
                .rdata_out(rd)
            );
          end
        endcase
      end
    end

  end

  // assertions
  localparam logic [AddrWidth:0] AddressLimit = (AddrWidth + 1)'(DEPTH);

  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> {1'b0, waddr_i} < AddressLimit);
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> {1'b0, raddr_i} < AddressLimit);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({we_i, re_i}));

endmodule
