module fsn_cbe_bank
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    localparam int unsigned RTS = CFG.render_targets,
    localparam int unsigned TILE_QUADS = CFG.tile_size * CFG.tile_size / 4,
    localparam int unsigned BankQuads = TILE_QUADS / CFG.lanes,
    localparam int unsigned BankAddrWidth = $clog2(RTS * BankQuads),
    localparam int unsigned WordWidth = 512
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                             in_valid_i,
    input  logic                                             in_buffer_i,
    input  logic      [$clog2(BankQuads)-1:0]                in_quad_i,
    input  coverage_t                                        in_mask_i,
    input  logic      [              RTS-1:0]                in_targets_i,
    input  logic      [              RTS-1:0][         31:0] in_write_bits_i,
    input  logic      [              RTS-1:0][WordWidth-1:0] in_color_i,
    input  logic      [              RTS-1:0]                in_cleared_i,
    input  logic      [              RTS-1:0][         31:0] in_clear_value_i,
    output logic                                             in_ready_o,
    output logic                                             done_o,
    output logic                                             done_buffer_o,

    input  logic                     read_valid_i,
    input  logic                     read_write_i,
    input  logic                     read_buffer_i,
    input  logic [BankAddrWidth-1:0] read_addr_i,
    input  logic [    WordWidth-1:0] read_wdata_i,
    output logic                     read_ready_o,
    output logic [    WordWidth-1:0] read_data_o,

    output logic idle_o
);

  typedef enum logic [1:0] {
    BANK_IDLE,
    BANK_READ,
    BANK_MERGE
  } bank_state_e;

  bank_state_e state_q;
  logic buffer_q;
  logic [$clog2(BankQuads)-1:0] quad_q;
  coverage_t mask_q;
  logic [RTS-1:0] pending_q;
  logic [RTS-1:0][31:0] write_bits_q;
  logic [RTS-1:0][WordWidth-1:0] color_q;
  logic [RTS-1:0] cleared_q;
  logic [RTS-1:0][31:0] clear_value_q;

  logic [$clog2(RTS > 1 ? RTS : 2)-1:0] target;
  logic target_found;
  logic full_write;
  logic [WordWidth-1:0] old_word;
  logic [WordWidth-1:0] merged;
  logic [WordWidth-1:0] keep_bits;

  logic [1:0] ram_req;
  logic ram_we;
  logic [BankAddrWidth-1:0] ram_addr;
  logic [WordWidth-1:0] ram_wdata;
  logic [1:0][WordWidth-1:0] ram_rdata;
  logic engine_req;
  logic engine_we;
  logic read_sel_q;

  // lowest pending target first
  always_comb begin
    target = '0;
    target_found = 1'b0;
    for (int t = RTS - 1; t >= 0; t--) begin
      if (pending_q[t]) begin
        target = ($bits(target))'(t);
        target_found = 1'b1;
      end
    end
  end

  // a full opaque update skips the read
  assign full_write = (mask_q == '1) && (write_bits_q[target] == '1);

  for (genvar s = 0; s < QUAD_SAMPLES; s++) begin : g_sample
    assign keep_bits[32*s+:32] = {32{mask_q[s]}} & write_bits_q[target];
  end

  assign old_word = cleared_q[target] ? {QUAD_SAMPLES{clear_value_q[target]}} : ram_rdata[buffer_q];
  assign merged = (color_q[target] & keep_bits) | (old_word & ~keep_bits);

  // engine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BANK_IDLE;
      buffer_q <= 1'b0;
      quad_q <= '0;
      mask_q <= '0;
      pending_q <= '0;
      write_bits_q <= '0;
      color_q <= '0;
      cleared_q <= '0;
      clear_value_q <= '0;
    end else begin
      unique case (state_q)
        BANK_IDLE: begin
          if (in_valid_i) begin
            buffer_q <= in_buffer_i;
            quad_q <= in_quad_i;
            mask_q <= in_mask_i;
            pending_q <= in_targets_i;
            write_bits_q <= in_write_bits_i;
            color_q <= in_color_i;
            cleared_q <= in_cleared_i;
            clear_value_q <= in_clear_value_i;
            state_q <= (in_targets_i != '0) ? BANK_READ : BANK_IDLE;
          end
        end
        BANK_READ: begin
          if (full_write || cleared_q[target]) begin
            pending_q[target] <= 1'b0;
            if (pending_q == (RTS'(1) << target)) state_q <= BANK_IDLE;
          end else begin
            state_q <= BANK_MERGE;
          end
        end
        BANK_MERGE: begin
          pending_q[target] <= 1'b0;
          state_q <= (pending_q == (RTS'(1) << target)) ? BANK_IDLE : BANK_READ;
        end
        default: state_q <= BANK_IDLE;
      endcase
    end
  end

  assign in_ready_o = (state_q == BANK_IDLE);
  assign done_o = ((state_q == BANK_READ) && (full_write || cleared_q[target])
                   && (pending_q == (RTS'(1) << target)))
      || ((state_q == BANK_MERGE) && (pending_q == (RTS'(1) << target)))
      || ((state_q == BANK_IDLE) && in_valid_i && (in_targets_i == '0));
  assign done_buffer_o = (state_q == BANK_IDLE) ? in_buffer_i : buffer_q;

  // ram port, shared with the write-out reads and reload writes of the other buffer
  assign engine_req = (state_q == BANK_READ) || (state_q == BANK_MERGE);
  assign engine_we = (state_q == BANK_MERGE) || ((state_q == BANK_READ) && (full_write || cleared_q[target]));
  assign read_ready_o = !(engine_req && (read_buffer_i == buffer_q));

  always_comb begin
    ram_req = '0;
    if (engine_req) ram_req[buffer_q] = 1'b1;
    if (read_valid_i && read_ready_o) ram_req[read_buffer_i] = 1'b1;
  end

  assign ram_we = engine_we;
  assign ram_addr = {target, quad_q};
  assign ram_wdata = merged;

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    logic engine_owns;
    assign engine_owns = engine_req && (buffer_q == 1'(b));

    fsn_ram_1rw #(
        .WIDTH(WordWidth),
        .DEPTH(RTS * BankQuads)
    ) u_ram (
        .clk_i,
        .rst_ni,
        .req_i  (ram_req[b]),
        .we_i   (engine_owns ? ram_we : read_write_i),
        .addr_i (engine_owns ? ram_addr : read_addr_i),
        .wdata_i(engine_owns ? ram_wdata : read_wdata_i),
        .wmask_i(1'b1),
        .rdata_o(ram_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_sel_q <= 1'b0;
    end else if (read_valid_i && read_ready_o && !read_write_i) begin
      read_sel_q <= read_buffer_i;
    end
  end

  assign read_data_o = ram_rdata[read_sel_q];
  assign idle_o = (state_q == BANK_IDLE);

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q != BANK_IDLE) |-> target_found);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_i && engine_req |-> (read_buffer_i != buffer_q));

endmodule
