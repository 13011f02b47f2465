module fsn_zs_hiz
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type hiz_tighten_t = logic,
    localparam int unsigned TILE_W = $clog2(CFG.tile_size),
    localparam int unsigned BankBits = $clog2(CFG.lanes),
    localparam int unsigned PosWidth = 2 * (TILE_W - 1) - BankBits,
    localparam int unsigned WordAddrWidth = PosWidth + 1,
    localparam int unsigned WordWidth = 640
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic d32f_i,
    input logic write_i,
    input logic loosen_i,
    input logic [WordAddrWidth-1:0] addr_i,
    input logic [WordWidth-1:0] word_i,
    input logic clear_i,
    input logic clear_buffer_i,
    output logic tighten_valid_o,
    output hiz_tighten_t tighten_o,
    output logic idle_o
);

  // depth range of every written word, folded per block until each quad of the block in
  // this bank has been written since the last report
  localparam int unsigned SampleWidth = WordWidth / QUAD_SAMPLES;
  localparam int unsigned LocalW = PosWidth / 2;
  localparam int unsigned BlockSideW = TILE_W - 3;
  localparam int unsigned BlockIdxW = 2 * BlockSideW;
  localparam int unsigned InW = LocalW - BlockSideW;
  localparam int unsigned BlockQuads = 4 ** InW;
  localparam int unsigned Entries = 2 << BlockIdxW;

  typedef logic [31:0] depth_t;

  typedef struct packed {
    depth_t low;
    depth_t high;
    logic [BlockQuads-1:0] seen;
    logic [HIZ_COUNT_W-1:0] count;
  } candidate_t;

  function automatic depth_t lower(depth_t a, depth_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic depth_t higher(depth_t a, depth_t b);
    return (a > b) ? a : b;
  endfunction

  logic fold_we;
  logic [WordAddrWidth-1:0] fold_addr;
  logic [WordWidth-1:0] fold_word;
  logic f1_valid_q;
  logic f1_loosen_q;
  logic [WordAddrWidth-1:0] f1_addr_q;
  depth_t [3:0] f1_low_q;
  depth_t [3:0] f1_high_q;
  logic f2_valid_q;
  logic f2_loosen_q;
  logic [WordAddrWidth-1:0] f2_addr_q;
  depth_t f2_low_q;
  depth_t f2_high_q;
  logic [BlockIdxW:0] f2_entry;
  logic [InW*2-1:0] f2_quad;
  candidate_t [Entries-1:0] cand_q;
  candidate_t folded;
  candidate_t restarted;
  logic [1:0] parity_q;
  logic hiz_clear;
  logic report;
  logic report_valid_q;
  logic report_buffer_q;
  logic report_parity_q;
  logic [BlockIdxW-1:0] report_block_q;
  logic [HIZ_COUNT_W-1:0] report_count_q;
  depth_t report_low_q;
  depth_t report_high_q;
  zfix_t tighten_low;
  zfix_t tighten_high;
  logic tighten_valid_q;
  hiz_tighten_t tighten_q;

  localparam candidate_t Empty = '{low: '1, high: '0, seen: '0, count: '0};

  assign fold_we   = write_i;
  assign fold_addr = addr_i;
  assign fold_word = word_i;
  assign hiz_clear = clear_i;

  // range of the word, two levels a stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= fold_we && !abort_i;
      f2_valid_q <= f1_valid_q && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fold_we) begin
      f1_addr_q   <= fold_addr;
      f1_loosen_q <= loosen_i;
      for (int g = 0; g < 4; g++) begin
        depth_t [3:0] value;
        for (int k = 0; k < 4; k++) begin
          value[k] = fold_word[SampleWidth*(4*g+k)+:32];
        end
        f1_low_q[g]  <= lower(lower(value[0], value[1]), lower(value[2], value[3]));
        f1_high_q[g] <= higher(higher(value[0], value[1]), higher(value[2], value[3]));
      end
    end
    if (f1_valid_q) begin
      f2_addr_q <= f1_addr_q;
      f2_loosen_q <= f1_loosen_q;
      f2_low_q <= lower(lower(f1_low_q[0], f1_low_q[1]), lower(f1_low_q[2], f1_low_q[3]));
      f2_high_q <= higher(higher(f1_high_q[0], f1_high_q[1]), higher(f1_high_q[2], f1_high_q[3]));
    end
  end

  assign f2_entry = {
    f2_addr_q[WordAddrWidth-1], f2_addr_q[PosWidth-1-:BlockSideW], f2_addr_q[LocalW-1-:BlockSideW]
  };
  assign f2_quad = {f2_addr_q[LocalW+InW-1:LocalW], f2_addr_q[InW-1:0]};

  always_comb begin
    folded = cand_q[f2_entry];
    folded.low = lower(folded.low, f2_low_q);
    folded.high = higher(folded.high, f2_high_q);
    folded.seen[f2_quad] = 1'b1;
    folded.count = folded.count + HIZ_COUNT_W'(f2_loosen_q);
  end

  assign restarted = '{low: '1, high: '0, seen: '0, count: folded.count};
  assign report = f2_valid_q && (folded.seen == '1) && !abort_i &&
      !(hiz_clear && (clear_buffer_i == f2_entry[BlockIdxW]));

  // a tile start resets the candidates and counts of its buffer, an abort those of both
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < Entries; e++) begin
        cand_q[e] <= Empty;
      end
      parity_q <= '0;
    end else if (abort_i) begin
      for (int e = 0; e < Entries; e++) begin
        cand_q[e] <= Empty;
      end
      parity_q <= '0;
    end else if (hiz_clear) begin
      for (int e = 0; e < Entries / 2; e++) begin
        cand_q[{clear_buffer_i, BlockIdxW'(e)}] <= Empty;
      end
      parity_q[clear_buffer_i] <= !parity_q[clear_buffer_i];
      if (f2_valid_q && (clear_buffer_i != f2_entry[BlockIdxW])) begin
        cand_q[f2_entry] <= report ? restarted : folded;
      end
    end else if (f2_valid_q) begin
      cand_q[f2_entry] <= report ? restarted : folded;
    end
  end

  // report, then convert to the rasterizer's fixed-point bound
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q  <= 1'b0;
      tighten_valid_q <= 1'b0;
    end else begin
      report_valid_q  <= report;
      tighten_valid_q <= report_valid_q && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report) begin
      report_buffer_q <= f2_entry[BlockIdxW];
      report_parity_q <= parity_q[f2_entry[BlockIdxW]];
      report_block_q  <= f2_entry[BlockIdxW-1:0];
      report_count_q  <= folded.count;
      report_low_q    <= folded.low;
      report_high_q   <= folded.high;
    end
    if (report_valid_q) begin
      tighten_q.buffer <= report_buffer_q;
      tighten_q.parity <= report_parity_q;
      tighten_q.block  <= report_block_q;
      tighten_q.count  <= report_count_q;
      tighten_q.low    <= tighten_low;
      tighten_q.high   <= tighten_high;
    end
  end

  fsn_zs_bound u_low (
      .value_i(report_low_q),
      .d32f_i (d32f_i),
      .low_o  (tighten_low),
      .high_o ()
  );

  fsn_zs_bound u_high (
      .value_i(report_high_q),
      .d32f_i (d32f_i),
      .low_o  (),
      .high_o (tighten_high)
  );

  assign tighten_valid_o = tighten_valid_q;
  assign tighten_o = tighten_q;
  assign idle_o = !f1_valid_q && !f2_valid_q && !report_valid_q && !tighten_valid_q;

  // assertions
  for (genvar e = 0; e < Entries; e++) begin : g_candidate
    assert property (@(posedge clk_i) disable iff (!rst_ni) cand_q[e].seen != '1);
  end

endmodule
