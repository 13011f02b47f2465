module fsn_cfe_counters
  import fsn_pkg::*;
#(
    localparam int unsigned Events = 17,
    localparam int unsigned WideWidth = 48,
    localparam int unsigned BurstWidth = BURST_LEN_W + 1 + 16 + 3,
    localparam int unsigned FixedWidth = 16 + 3,
    localparam int unsigned TermWidth = BurstWidth + 2,
    localparam int unsigned Totals = 3,
    localparam int unsigned LimbWidth = WideWidth / 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input fsn_events_t events_i,
    input fsn_mem_stats_t mem_stats_i,
    input logic [15:0] t_rp_i,
    input logic [15:0] t_rcd_i,
    input logic [15:0] t_ac_i,
    input logic [15:0] t_ck_i,
    input logic [1:0] width_log2_i,
    output logic [Events-1:0][31:0] event_count_o,
    output logic [WideWidth-1:0] read_bytes_o,
    output logic [WideWidth-1:0] write_bytes_o,
    output logic [WideWidth-1:0] access_time_o,
    output logic [31:0] read_bursts_o,
    output logic [31:0] write_bursts_o
);

  fsn_events_t events_q;
  logic [Events-1:0][2:0] increment;
  logic [Events-1:0][31:0] count_q;

  logic [AXI_STRB_W:0] read_bytes_q;
  logic [AXI_STRB_W:0] write_bytes_q;
  logic read_burst_q;
  logic write_burst_q;
  logic [BURST_LEN_W-1:0] read_len_q;
  logic [BURST_LEN_W-1:0] write_len_q;
  logic [FixedWidth-1:0] burst_fixed_q;
  logic [BurstWidth-1:0] read_data_q;
  logic [BurstWidth-1:0] write_data_q;
  logic [1:0] bursts_q;
  logic [TermWidth-1:0] time_term_q;
  logic [Totals-1:0][TermWidth-1:0] total_increment;
  logic [Totals-1:0][LimbWidth-1:0] limb0_q;
  logic [Totals-1:0][LimbWidth-1:0] limb1_q;
  logic [Totals-1:0][LimbWidth-1:0] limb2_q;
  logic [Totals-1:0] carry0_q;
  logic [Totals-1:0] carry1_q;
  logic [Totals-1:0][TermWidth-LimbWidth-1:0] increment_high_q;
  logic [Totals-1:0][LimbWidth-1:0] limb0_late_q;
  logic [Totals-1:0][LimbWidth-1:0] limb0_later_q;
  logic [Totals-1:0][LimbWidth-1:0] limb1_late_q;
  logic [31:0] read_bursts_q;
  logic [31:0] write_bursts_q;

  logic [2:0] transfer_shift;

  // event counts in register order
  always_comb begin
    increment[0]  = events_q.quads_retired;
    increment[1]  = events_q.quads_dispatched;
    increment[2]  = events_q.quads_early_killed;
    increment[3]  = events_q.quads_rasterized;
    increment[4]  = 3'(events_q.tile_skipped);
    increment[5]  = 3'(events_q.tile_written);
    increment[6]  = 3'(events_q.tile_rendered);
    increment[7]  = 3'(events_q.bin_entry);
    increment[8]  = 3'(events_q.tri_binned);
    increment[9]  = 3'(events_q.tri_culled_degenerate);
    increment[10] = 3'(events_q.tri_culled_facing);
    increment[11] = 3'(events_q.tri_culled_frustum);
    increment[12] = 3'(events_q.tri_culled_nonfinite);
    increment[13] = 3'(events_q.tri_needs_clip);
    increment[14] = 3'(events_q.tri_assembled);
    increment[15] = 3'(events_q.partial_render);
    increment[16] = events_q.hiz_reject;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      count_q  <= '0;
    end else begin
      events_q <= events_i;
      for (int e = 0; e < Events; e++) begin
        if (clear_i) begin
          count_q[e] <= '0;
        end else begin
          count_q[e] <= count_q[e] + 32'(increment[e]);
        end
      end
    end
  end

  // access time per burst
  assign transfer_shift = 3'd3 - 3'(width_log2_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bytes_q <= '0;
      write_bytes_q <= '0;
      read_burst_q <= 1'b0;
      write_burst_q <= 1'b0;
      read_len_q <= '0;
      write_len_q <= '0;
      burst_fixed_q <= '0;
      read_data_q <= '0;
      write_data_q <= '0;
      bursts_q <= '0;
      time_term_q <= '0;
    end else begin
      read_bytes_q <= mem_stats_i.read_bytes;
      write_bytes_q <= mem_stats_i.write_bytes;
      read_burst_q <= mem_stats_i.read_burst;
      write_burst_q <= mem_stats_i.write_burst;
      read_len_q <= mem_stats_i.read_len;
      write_len_q <= mem_stats_i.write_len;
      burst_fixed_q <= FixedWidth'(t_rp_i) + FixedWidth'(t_rcd_i) + FixedWidth'(t_ac_i) +
          (FixedWidth'(t_ck_i) << 1);

      read_data_q <= read_burst_q ? ((BurstWidth'(read_len_q) + BurstWidth'(1)) * BurstWidth'(t_ck_i)) << transfer_shift : '0;
      write_data_q <= write_burst_q ? ((BurstWidth'(write_len_q) + BurstWidth'(1)) * BurstWidth'(t_ck_i)) << transfer_shift : '0;
      bursts_q <= 2'(read_burst_q) + 2'(write_burst_q);

      time_term_q <= TermWidth'(read_data_q) + TermWidth'(write_data_q) +
          TermWidth'(bursts_q) * TermWidth'(burst_fixed_q);
    end
  end

  // read bytes, write bytes and access time
  // Each 48-bit total adds in three 16-bit limbs, each a clock after the one below, so
  // that no adder is wider than a limb. The lower limbs go out late to match the top one.
  assign total_increment = {time_term_q, TermWidth'(write_bytes_q), TermWidth'(read_bytes_q)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limb0_q <= '0;
      limb1_q <= '0;
      limb2_q <= '0;
      carry0_q <= '0;
      carry1_q <= '0;
      increment_high_q <= '0;
      limb0_late_q <= '0;
      limb0_later_q <= '0;
      limb1_late_q <= '0;
      read_bursts_q <= '0;
      write_bursts_q <= '0;
    end else if (clear_i) begin
      limb0_q <= '0;
      limb1_q <= '0;
      limb2_q <= '0;
      carry0_q <= '0;
      carry1_q <= '0;
      increment_high_q <= '0;
      limb0_late_q <= '0;
      limb0_later_q <= '0;
      limb1_late_q <= '0;
      read_bursts_q <= '0;
      write_bursts_q <= '0;
    end else begin
      for (int k = 0; k < Totals; k++) begin
        {carry0_q[k], limb0_q[k]} <= (LimbWidth + 1)'(limb0_q[k]) +
            (LimbWidth + 1)'(total_increment[k][LimbWidth-1:0]);
        increment_high_q[k] <= total_increment[k][TermWidth-1:LimbWidth];
        {carry1_q[k], limb1_q[k]} <= (LimbWidth + 1)'(limb1_q[k]) +
            (LimbWidth + 1)'(increment_high_q[k]) + (LimbWidth + 1)'(carry0_q[k]);
        limb2_q[k] <= limb2_q[k] + LimbWidth'(carry1_q[k]);
        limb0_late_q[k] <= limb0_q[k];
        limb0_later_q[k] <= limb0_late_q[k];
        limb1_late_q[k] <= limb1_q[k];
      end
      read_bursts_q  <= read_bursts_q + 32'(read_burst_q);
      write_bursts_q <= write_bursts_q + 32'(write_burst_q);
    end
  end

  assign event_count_o  = count_q;
  assign read_bytes_o   = {limb2_q[0], limb1_late_q[0], limb0_later_q[0]};
  assign write_bytes_o  = {limb2_q[1], limb1_late_q[1], limb0_later_q[1]};
  assign access_time_o  = {limb2_q[2], limb1_late_q[2], limb0_later_q[2]};
  assign read_bursts_o  = read_bursts_q;
  assign write_bursts_o = write_bursts_q;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(mem_stats_i.read_bytes) <= AXI_STRB_W && 32'(mem_stats_i.write_bytes) <= AXI_STRB_W);

endmodule
