module fsn_ram_1rw
  import fsn_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned LANES = 1,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic [    LANES-1:0] wmask_i,
    output logic [    WIDTH-1:0] rdata_o
);

  localparam int unsigned LaneWidth = WIDTH / LANES;

  if (LANES * LaneWidth != WIDTH) begin : g_lane_check
    $error("fsn_ram_1rw: WIDTH must be a multiple of LANES");
  end

  if (WIDTH * DEPTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (wmask_i[lane]) begin
            mem_q[addr_i][lane*LaneWidth+:LaneWidth] <= wdata_i[lane*LaneWidth+:LaneWidth];
          end
        end
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    localparam int unsigned Macro = best_macro(RAM_1RW, DEPTH, LANES, LaneWidth);
    localparam int unsigned MacroDepth = macro_depth(RAM_1RW, Macro);
    localparam int unsigned MacroWidth = macro_width(RAM_1RW, Macro);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Banks = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned Slices = (LaneWidth + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadWidth = Slices * MacroWidth;
    localparam int unsigned WideWidth = (AddrWidth > MacroAddrWidth) ? AddrWidth : MacroAddrWidth;

    logic [WideWidth-1:0] addr_wide;
    logic [MacroAddrWidth-1:0] word;
    logic [BankWidth-1:0] bank;
    logic [BankWidth-1:0] read_bank_q;
    logic [LANES-1:0][PadWidth-1:0] write_pad;
    logic [Banks-1:0][LANES-1:0][PadWidth-1:0] read_pad;

    assign addr_wide = WideWidth'(addr_i);
    assign word = addr_wide[MacroAddrWidth-1:0];
    if (Banks > 1) begin : g_bank
      assign bank = BankWidth'(addr_wide >> MacroAddrWidth);
    end else begin : g_one_bank
      assign bank = '0;
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_bank_q <= bank;
      end
    end

    // decoded bank select keeps the index inside the banks, and padding bits of the last
    // slice are read and dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LANES-1:0][PadWidth-1:0] read_row;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      read_row = read_pad[0];
      for (int unsigned b = 1; b < Banks; b++) begin
        if (read_bank_q == BankWidth'(b)) begin
          read_row = read_pad[b];
        end
      end
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign write_pad[lane] = PadWidth'(wdata_i[lane*LaneWidth+:LaneWidth]);
      assign rdata_o[lane*LaneWidth+:LaneWidth] = read_row[lane][LaneWidth-1:0];
    end

    // every write lane has macros of its own, written only when its mask bit is set, because
    // the one-port macros have no write mask
    for (genvar b = 0; b < Banks; b++) begin : g_bank_row
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_column
        logic enable;
        logic write;
        assign enable = req_i && (bank == BankWidth'(b)) && (!we_i || wmask_i[lane]);
        assign write  = we_i;
        for (genvar s = 0; s < Slices; s++) begin : g_slice
          logic [MacroWidth-1:0] wd;
          logic [MacroWidth-1:0] rd;
          assign wd = write_pad[lane][s*MacroWidth+:MacroWidth];
          assign read_pad[b][lane][s*MacroWidth+:MacroWidth] = rd;
          case (Macro)
            0: begin : g_m
              fakeram7_64x21 u_macro (
                  .clk(clk_i),
                  .ce_in(enable),
                  .we_in(write),
                  .addr_in(word),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            1: begin : g_m
              fakeram7_64x25 u_macro (
                  .clk(clk_i),
                  .ce_in(enable),
                  .we_in(write),
                  .addr_in(word),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            2: begin : g_m
              fakeram7_64x28 u_macro (
                  .clk(clk_i),
                  .ce_in(enable),
                  .we_in(write),
                  .addr_in(word),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            3: begin : g_m
              fakeram7_64x256 u_macro (
                  .clk(clk_i),
                  .ce_in(enable),
                  .we_in(write),
                  .addr_in(word),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            4: begin : g_m
              fakeram7_128x64 u_macro (
                  .clk(clk_i),
                  .ce_in(enable),
                  .we_in(write),
                  .addr_in(word),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            5: begin : g_m
              fakeram7_256x32 u_macro (
                  .clk(clk_i),
                  .ce_in(enable),
                  .we_in(write),
                  .addr_in(word),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            6: begin : g_m
              fakeram7_256x34 u_macro (
                  .clk(clk_i),
                  .ce_in(enable),
                  .we_in(write),
                  .addr_in(word),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            7: begin : g_m
              fakeram7_256x256 u_macro (
                  .clk(clk_i),
                  .ce_in(enable),
                  .we_in(write),
                  .addr_in(word),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            8: begin : g_m
              fakeram7_2048x39 u_macro (
                  .clk(clk_i),
                  .ce_in(enable),
                  .we_in(write),
                  .addr_in(word),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            9: begin : g_m
              fakeram_256x64 u_macro (
                  .clk(clk_i),
                  .ce_in(enable),
                  .we_in(write),
                  .addr_in(word),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            10: begin : g_m
              fakeram_256x128 u_macro (
                  .clk(clk_i),
                  .ce_in(enable),
                  .we_in(write),
                  .addr_in(word),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            11: begin : g_m
              fakeram_512x8 u_macro (
                  .clk(clk_i),
                  .ce_in(enable),
                  .we_in(write),
                  .addr_in(word),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            12: begin : g_m
              fakeram_32x46 u_macro (
                  .clk(clk_i),
                  .ce_in(enable),
                  .we_in(write),
                  .addr_in(word),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            13: begin : g_m
              fakeram_64x20 u_macro (
                  .clk(clk_i),
                  .ce_in(enable),
                  .we_in(write),
                  .addr_in(word),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            default:
            begin : g_m
              fakeram_64x22 u_macro (
                  .clk(clk_i),
                  .ce_in(enable),
                  .we_in(write),
                  .addr_in(word),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
          endcase
        end
      end
    end

  end

  // assertions
  localparam logic [AddrWidth:0] AddressLimit = (AddrWidth + 1)'(DEPTH);

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> {1'b0, addr_i} < AddressLimit);
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown({we_i, addr_i}));

endmodule
