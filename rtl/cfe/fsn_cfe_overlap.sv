module fsn_cfe_overlap
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    localparam int unsigned WordWidth = ADDR_W - 4,
    localparam int unsigned EndWidth = WordWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input fsn_pass_t pass_i,
    input addr_t pool_base_i,
    input logic [CHUNK_W-1:0] pool_chunks_i,
    output logic busy_o,
    output logic done_o,
    output logic overlap_o,
    output addr_t pool_base_o,
    output logic [CHUNK_W-1:0] pool_chunks_o
);

  // a target, its signature array and its colour spill surface, then depth spill, headers, pool
  localparam int unsigned Targets = CFG.render_targets;
  localparam int unsigned Ranges = 3 * Targets + 3;
  localparam int unsigned DepthRange = 3 * Targets;
  localparam int unsigned HeaderRange = 3 * Targets + 1;
  localparam int unsigned PoolRange = 3 * Targets + 2;

  // pitch times the rows above the last, two bits of the row count a step
  localparam int unsigned PitchWidth = 16;
  localparam int unsigned CountWidth = PIXEL_W + 1;
  localparam int unsigned DigitSteps = CountWidth / 2;
  localparam int unsigned ProductWidth = PitchWidth + CountWidth;
  localparam int unsigned RowWidth = PIXEL_W + 2;

  // ends are added in two halves
  localparam int unsigned LowWidth = WordWidth / 2;
  localparam int unsigned HighWidth = EndWidth - LowWidth;

  // distances 1 to Ranges / 2 between the ranges of a pair cover every pair
  localparam int unsigned Rotations = Ranges / 2;
  localparam int unsigned StepWidth = $clog2(Rotations + DigitSteps + 8);
  localparam logic [StepWidth-1:0] StepSetup = StepWidth'(1);
  localparam logic [StepWidth-1:0] StepDigits = StepWidth'(2);
  localparam logic [StepWidth-1:0] StepEndLow = StepWidth'(DigitSteps + 2);
  localparam logic [StepWidth-1:0] StepEndHigh = StepWidth'(DigitSteps + 3);
  localparam logic [StepWidth-1:0] StepRotate = StepWidth'(DigitSteps + 4);
  localparam logic [StepWidth-1:0] StepCompare = StepWidth'(DigitSteps + 5);
  localparam logic [StepWidth-1:0] StepLast = StepWidth'(DigitSteps + Rotations + 6);
  localparam logic [EndWidth-1:0] AddressTop = EndWidth'(1) << WordWidth;

  logic [StepWidth-1:0] step_q;
  logic busy_q;
  addr_t pool_base_q;
  logic [CHUNK_W-1:0] pool_chunks_q;

  logic [PIXEL_W:0] width_q;
  logic [PIXEL_W:0] height_q;
  logic [Targets-1:0][PitchWidth-1:0] pitch_words_q;
  logic [Targets-1:0][2:0] sample_bytes_log2_q;
  logic [Targets-1:0] per_sample_q;

  logic [9:0] columns16_q;
  logic [9:0] rows16_q;
  logic [8:0] columns32_q;
  logic [8:0] rows32_q;
  logic [Targets-1:0][PitchWidth+1:0] pitch_triple_q;
  logic [Targets-1:0][ProductWidth-1:0] product_q;

  logic [19:0] tiles16_q;
  logic [17:0] tiles32_q;
  logic [Targets-1:0][EndWidth-1:0] spill_words_q;
  logic [17:0] tiles32;

  logic [Ranges-1:0] used;
  logic [Ranges-1:0][WordWidth-1:0] first;
  logic [Ranges-1:0][EndWidth-1:0] size;
  logic [Ranges-1:0] used_q;
  logic [Ranges-1:0][WordWidth-1:0] first_q;
  logic [Ranges-1:0][EndWidth-1:0] end_q;
  logic [Ranges-1:0] end_carry_q;
  logic [Ranges-1:0] other_used_q;
  logic [Ranges-1:0][WordWidth-1:0] other_first_q;
  logic [Ranges-1:0][EndWidth-1:0] other_end_q;

  logic [Ranges-1:0] pair_hit;
  logic [Ranges-1:0] pair_q;
  logic [Ranges-1:0] wraps;
  logic hit_q;
  logic wrap_q;

  function automatic logic [1:0] pixel_bytes_log2(fsn_color_format_e format);
    case (format)
      FMT_RGB565: return 2'd1;
      FMT_RGBA16F: return 2'd3;
      default: return 2'd2;
    endcase
  endfunction

  // 16-byte words of one row, rounded up
  function automatic logic [RowWidth-1:0] row_words(logic [PIXEL_W:0] width, logic [2:0] bytes_log2,
                                                    logic per_sample);
    logic [RowWidth+3:0] row_bytes;
    row_bytes = (RowWidth + 4)'(width) << (bytes_log2 + (per_sample ? 3'd2 : 3'd0));
    return RowWidth'((row_bytes + (RowWidth + 4)'(15)) >> 4);
  endfunction

  // steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
      pool_base_q <= '0;
      pool_chunks_q <= '0;
    end else begin
      if (start_i) begin
        busy_q <= 1'b1;
        step_q <= '0;
        pool_base_q <= pool_base_i;
        pool_chunks_q <= pool_chunks_i;
      end else if (busy_q && step_q == StepLast) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        step_q <= step_q + StepWidth'(1);
      end
    end
  end

  // The fields are copied first, so that the pass registers, which reach every unit, drive
  // nothing else here.
  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == '0) begin
      used_q   <= used;
      first_q  <= first;
      width_q  <= pass_i.width;
      height_q <= pass_i.height;
      for (int t = 0; t < Targets; t++) begin
        pitch_words_q[t] <= pass_i.target[t].pitch[19:4];
        sample_bytes_log2_q[t] <= 3'(pixel_bytes_log2(pass_i.target[t].format));
        per_sample_q[t] <= pass_i.target[t].per_sample;
      end
    end
  end

  // tile counts, and pitch times the rows above the last plus the last row
  // The product starts as the row words above the count of rows above the last, and each
  // step adds the pitch times the two low bits of the count and shifts them out, so that
  // the adder stays as narrow as the pitch.
  assign tiles32 = 18'(columns32_q) * 18'(rows32_q);

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == StepSetup) begin
      columns16_q <= 10'((15'(width_q) + 15'd15) >> 4);
      rows16_q <= 10'((15'(height_q) + 15'd15) >> 4);
      columns32_q <= 9'((15'(width_q) + 15'd31) >> 5);
      rows32_q <= 9'((15'(height_q) + 15'd31) >> 5);
      for (int t = 0; t < Targets; t++) begin
        pitch_triple_q[t] <= (PitchWidth + 2)'(pitch_words_q[t]) +
            ((PitchWidth + 2)'(pitch_words_q[t]) << 1);
        product_q[t] <= {
          PitchWidth'(row_words(width_q, sample_bytes_log2_q[t], per_sample_q[t])),
          CountWidth'(height_q - 1'b1)
        };
      end
    end else if (busy_q && step_q >= StepDigits && step_q < StepEndLow) begin
      for (int t = 0; t < Targets; t++) begin
        logic [PitchWidth+1:0] addend;
        logic [PitchWidth+1:0] sum;
        case (product_q[t][1:0])
          2'd0: addend = '0;
          2'd1: addend = (PitchWidth + 2)'(pitch_words_q[t]);
          2'd2: addend = (PitchWidth + 2)'(pitch_words_q[t]) << 1;
          default: addend = pitch_triple_q[t];
        endcase
        sum = (PitchWidth + 2)'(product_q[t][ProductWidth-1:CountWidth]) + addend;
        product_q[t] <= {sum, product_q[t][CountWidth-1:2]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == StepDigits) begin
      tiles16_q <= 20'(columns16_q) * 20'(rows16_q);
      tiles32_q <= tiles32;
      for (int t = 0; t < Targets; t++) begin
        spill_words_q[t] <= EndWidth'(tiles32) << (4'd8 + 4'(sample_bytes_log2_q[t]));
      end
    end
  end

  // ranges in 16-byte words
  always_comb begin
    for (int t = 0; t < Targets; t++) begin
      used[3*t] = pass_i.target_enable[t];
      used[3*t+1] = pass_i.target_enable[t];
      used[3*t+2] = pass_i.target_enable[t];
      first[3*t] = pass_i.target[t].base[ADDR_W-1:4];
      first[3*t+1] = pass_i.target[t].signature_base[ADDR_W-1:4];
      first[3*t+2] = pass_i.target[t].spill_base[ADDR_W-1:4];
    end
    used[DepthRange] = 1'b1;
    used[HeaderRange] = 1'b1;
    used[PoolRange] = 1'b1;
    first[DepthRange] = pass_i.depth_spill_base[ADDR_W-1:4];
    first[HeaderRange] = pass_i.header_base[ADDR_W-1:4];
    first[PoolRange] = pool_base_q[ADDR_W-1:4];
  end

  always_comb begin
    for (int t = 0; t < Targets; t++) begin
      size[3*t]   = EndWidth'(product_q[t]);
      size[3*t+1] = EndWidth'(tiles16_q[19:2]) + EndWidth'(tiles16_q[1:0] != '0);
      size[3*t+2] = spill_words_q[t];
    end
    size[DepthRange]  = EndWidth'(tiles32_q) << 10;
    size[HeaderRange] = EndWidth'(tiles16_q);
    size[PoolRange]   = EndWidth'(pool_chunks_q) << 8;
  end

  // ends, low half then high half
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < Ranges; r++) begin
      if (busy_q && step_q == StepEndLow) begin
        {end_carry_q[r], end_q[r][LowWidth-1:0]} <= (LowWidth + 1)'(first_q[r][LowWidth-1:0]) +
            (LowWidth + 1)'(size[r][LowWidth-1:0]);
      end
      if (busy_q && step_q == StepEndHigh) begin
        end_q[r][EndWidth-1:LowWidth] <= HighWidth'(first_q[r][WordWidth-1:LowWidth]) +
            size[r][EndWidth-1:LowWidth] + HighWidth'(end_carry_q[r]);
      end
    end
  end

  // The second copy starts one place round and turns by one place a step, so that step k
  // compares every range with the one k places after it.
  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == StepRotate) begin
      for (int r = 0; r < Ranges; r++) begin
        other_used_q[r]  <= used_q[(r+1)%Ranges];
        other_first_q[r] <= first_q[(r+1)%Ranges];
        other_end_q[r]   <= end_q[(r+1)%Ranges];
      end
    end else if (busy_q && step_q >= StepCompare) begin
      for (int r = 0; r < Ranges; r++) begin
        other_used_q[r]  <= other_used_q[(r+1)%Ranges];
        other_first_q[r] <= other_first_q[(r+1)%Ranges];
        other_end_q[r]   <= other_end_q[(r+1)%Ranges];
      end
    end
  end

  // compares
  always_comb begin
    for (int r = 0; r < Ranges; r++) begin
      pair_hit[r] = used_q[r] && other_used_q[r] && (EndWidth'(first_q[r]) < other_end_q[r]) &&
          (EndWidth'(other_first_q[r]) < end_q[r]);
      wraps[r] = used_q[r] && (end_q[r] > AddressTop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
      hit_q  <= 1'b0;
      wrap_q <= 1'b0;
    end else if (start_i) begin
      pair_q <= '0;
      hit_q  <= 1'b0;
      wrap_q <= 1'b0;
    end else if (busy_q) begin
      pair_q <= (step_q >= StepCompare && step_q < StepCompare + StepWidth'(Rotations)) ?
          pair_hit : '0;
      hit_q <= hit_q || (pair_q != '0);
      if (step_q == StepRotate) begin
        wrap_q <= wraps != '0;
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = busy_q && (step_q == StepLast);
  assign overlap_o = hit_q || wrap_q;
  assign pool_base_o = pool_base_q;
  assign pool_chunks_o = pool_chunks_q;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> step_q <= StepLast);
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |=> busy_q && step_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q && $past(
      busy_q
  ) |-> $stable(
      pass_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !busy_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   busy_q && step_q == StepEndLow |->
                   product_q[0] == ProductWidth'(height_q - 1'b1) * pitch_words_q[0] +
                   ProductWidth'(row_words(
      width_q, sample_bytes_log2_q[0], per_sample_q[0]
  )));

endmodule
