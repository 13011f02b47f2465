module fsn_cbe_bank
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    localparam int unsigned RTS = CFG.render_targets,
    localparam int unsigned TILE_QUADS = CFG.tile_size * CFG.tile_size / 4,
    localparam int unsigned BankQuads = TILE_QUADS / CFG.lanes,
    localparam int unsigned QuadWidth = $clog2(BankQuads),
    localparam int unsigned TargetWidth = (RTS > 1) ? $clog2(RTS) : 1,
    localparam int unsigned BankAddrWidth = $clog2(RTS * BankQuads * 2),
    localparam int unsigned WordWidth = 512
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                         in_valid_i,
    input  logic                                         in_buffer_i,
    input  logic              [QuadWidth-1:0]            in_quad_i,
    input  logic              [          1:0]            in_phase_i,
    input  coverage_t                                    in_mask_i,
    input  logic              [      RTS-1:0]            in_targets_i,
    input  fsn_color_format_e [      RTS-1:0]            in_format_i,
    input  fsn_blend_target_t [      RTS-1:0]            in_blend_i,
    input  f32_t              [          3:0]            in_constant_i,
    input  logic                                         in_dither_i,
    input  f16_t              [      RTS-1:0][ 3:0][3:0] in_color_i,
    input  logic              [      RTS-1:0]            in_cleared_i,
    input  logic              [      RTS-1:0][63:0]      in_clear_value_i,
    output logic                                         in_ready_o,
    output logic                                         done_o,
    output logic                                         done_buffer_o,
    output logic              [          1:0]            write_pending_o,

    input  logic                     read_valid_i,
    input  logic                     read_write_i,
    input  logic                     read_buffer_i,
    input  logic [BankAddrWidth-1:0] read_addr_i,
    input  logic [    WordWidth-1:0] read_wdata_i,
    output logic [    WordWidth-1:0] read_data_o,

    output logic adv_busy_o,
    input logic adv_grant_i,
    output logic adv_req_valid_o,
    input logic adv_req_ready_i,
    output fsn_blend_eq_e adv_req_equation_o,
    output logic [3:0][31:0] adv_req_source_o,
    output logic [3:0][31:0] adv_req_destination_o,
    input logic adv_rsp_valid_i,
    input logic [3:0][31:0] adv_rsp_color_i,

    output logic idle_o
);

  // write offsets after issue, and the depth of the write schedule
  localparam int unsigned FixedWrite = 5;
  localparam int unsigned FloatLatency = 22;
  localparam int unsigned FloatWrite = FloatLatency + 6;
  localparam int unsigned Slots = FloatWrite + 2;
  localparam int unsigned KeyWidth = 1 + TargetWidth + QuadWidth;

  typedef logic [KeyWidth-1:0] key_t;

  typedef struct packed {
    logic valid;
    key_t key;
    logic float;
    logic upper;
    logic last;
  } slot_t;

  typedef struct packed {
    logic buffer;
    logic [QuadWidth-1:0] quad;
    logic [1:0] phase;
    coverage_t mask;
    fsn_color_format_e [RTS-1:0] format;
    fsn_blend_target_t [RTS-1:0] blend;
    f32_t [3:0] constant;
    logic dither;
    f16_t [RTS-1:0][3:0][3:0] color;
    logic [RTS-1:0] cleared;
    logic [RTS-1:0][63:0] clear_value;
  } held_t;

  typedef struct packed {
    logic buffer;
    fsn_blend_target_t blend;
    f32_t [3:0] constant;
    f16_t [3:0][3:0] color;
    coverage_t mask;
    logic forward;
    logic read;
    logic cleared;
    logic [63:0] clear_value;
  } float_op_t;

  // retirement waiting for its targets to issue
  logic held_valid_q;
  held_t held_q;
  logic [RTS-1:0] pending_q;

  logic [TargetWidth-1:0] target;
  logic last_target;
  fsn_color_format_e op_format;
  fsn_blend_target_t op_blend;
  logic float_op;
  logic float_path;
  logic upper;
  logic target_done;
  logic half_q;
  logic [31:0] op_write_bits;
  logic full_write;
  logic needs_dest;
  logic cleared;
  key_t key;
  logic [Slots-1:0] match;
  logic forward;
  logic hazard;
  logic needs_read;
  logic port_free;
  logic issue;
  logic advanced_op;
  logic schedule_empty;
  logic serial_active_q;
  logic serial_start;
  logic serial_finish;
  logic serial_read;
  logic serial_write;
  logic serial_upper;
  logic [WordWidth-1:0] serial_wdata;
  logic step_done;

  // scheduled writes, slot 0 writes in this cycle
  slot_t [Slots-1:0] slot_q;
  logic second_read_q;
  logic second_buffer_q;
  logic [BankAddrWidth-1:0] second_addr_q;

  // fixed-point operation one cycle after issue
  logic fixed_forward_q;
  logic fixed_cleared_q;
  logic fixed_buffer_q;
  logic [31:0] fixed_clear_q;
  logic [WordWidth-1:0] fixed_dest;
  logic [WordWidth-1:0] fixed_word;

  // float operation, its destination words and its groups
  float_op_t float_op_q;
  float_op_t float_feed_q;
  logic [4:0] float_stage_q;
  logic [1:0] float_gap_q;
  logic [WordWidth-1:0] dest_low_q;
  logic [WordWidth-1:0] dest_high_q;
  logic [WordWidth-1:0] dest_low;
  logic [WordWidth-1:0] dest_high;
  logic group_valid;
  logic [1:0] group;
  logic [SAMPLES-1:0][63:0] group_dest;
  logic float_valid;
  logic [SAMPLES-1:0][63:0] float_sample;
  logic [1:0] result_group_q;
  logic [3:0][SAMPLES-1:0][63:0] result_q;
  logic [1:0][WordWidth-1:0] float_word_q;

  logic [1:0] ram_req;
  logic [1:0] ram_we;
  logic [1:0][BankAddrWidth-1:0] ram_addr;
  logic [1:0][WordWidth-1:0] ram_wdata;
  logic [1:0][WordWidth-1:0] ram_rdata;
  logic [WordWidth-1:0] write_data;
  logic [BankAddrWidth-1:0] write_addr;
  logic [1:0] engine_use;
  logic read_sel_q;

  // lowest pending target first
  always_comb begin
    target = '0;
    for (int t = RTS - 1; t >= 0; t--) begin
      if (pending_q[t]) target = TargetWidth'(t);
    end
  end

  assign last_target = (pending_q & ~(RTS'(1) << target)) == '0;
  assign op_format = held_q.format[target];
  assign op_blend = held_q.blend[target];
  assign float_op = (op_format == FMT_RGBA16F);
  assign op_write_bits = float_op ? {32{&op_blend.write_mask}} : fsn_write_bits(
      op_format, op_blend.write_mask
  );
  assign full_write = (held_q.mask == '1) && (op_write_bits == '1);
  assign needs_dest = op_blend.enable || !full_write;
  assign cleared = held_q.cleared[target];
  assign key = {held_q.buffer, target, held_q.quad};

  // an RGBA16F write that needs no destination skips the float pipeline as two plain writes
  assign float_path = float_op && needs_dest;
  assign upper = float_op && !float_path && half_q;
  assign target_done = float_path || !float_op || half_q;

  // Every write still scheduled to the same quad word must land before this one reads. A
  // write one cycle ahead is taken from the write port instead, so back-to-back updates of a
  // quad need no read.
  for (genvar k = 0; k < Slots; k++) begin : g_match
    assign match[k] = slot_q[k].valid && (slot_q[k].key == key);
  end

  assign forward = float_path ? (match == Slots'(3'b110)) : (match == Slots'(2'b10));
  // An RGBA16F write without a destination skips the float pipeline, so it must also wait for
  // any earlier write to its quad that would land after its own.
  assign hazard = needs_dest ? ((match != '0) && !forward) : ((match >> FixedWrite) != '0);
  assign needs_read = needs_dest && !cleared && !forward;

  always_comb begin
    port_free = !second_read_q;
    if (needs_read) port_free = port_free && !slot_q[0].valid && !(float_path && slot_q[1].valid);
    if (float_path) begin
      port_free = port_free && !slot_q[FloatWrite].valid && !slot_q[FloatWrite+1].valid
          && (float_gap_q == '0);
    end else begin
      port_free = port_free && !slot_q[FixedWrite].valid;
    end
  end

  // The advanced equations go one sample at a time through the shared unit, so their quad waits
  // for every scheduled write of the bank to land and holds the bank until it is written.
  assign advanced_op = op_blend.enable && (op_blend.eq_rgb >= BLEND_MULTIPLY);
  assign serial_start = held_valid_q && advanced_op && schedule_empty && !serial_active_q;

  assign issue = held_valid_q && !advanced_op && !hazard && port_free;
  assign step_done = (issue && target_done) || serial_finish;
  assign in_ready_o = !held_valid_q || (step_done && last_target);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      pending_q <= '0;
      half_q <= 1'b0;
    end else begin
      if (issue) half_q <= !target_done;
      if (in_valid_i && in_ready_o) begin
        held_valid_q <= (in_targets_i != '0);
        pending_q <= in_targets_i;
      end else if (step_done) begin
        pending_q[target] <= 1'b0;
        if (last_target) held_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      held_q <= '{
          buffer: in_buffer_i,
          quad: in_quad_i,
          phase: in_phase_i,
          mask: in_mask_i,
          format: in_format_i,
          blend: in_blend_i,
          constant: in_constant_i,
          dither: in_dither_i,
          color: in_color_i,
          cleared: in_cleared_i,
          clear_value: in_clear_value_i
      };
    end
  end

  // write schedule
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      second_read_q <= 1'b0;
      second_buffer_q <= 1'b0;
      second_addr_q <= '0;
      float_gap_q <= '0;
      float_stage_q <= '0;
    end else begin
      for (int k = 0; k < Slots - 1; k++) slot_q[k] <= slot_q[k+1];
      slot_q[Slots-1] <= '0;
      second_read_q   <= issue && float_path && needs_read;
      second_buffer_q <= held_q.buffer;
      second_addr_q   <= address(target, 1'b1, held_q.quad);
      float_stage_q   <= {float_stage_q[3:0], issue && float_path};
      if (issue && float_path) float_gap_q <= 2'd3;
      else if (float_gap_q != '0) float_gap_q <= float_gap_q - 1'b1;
      if (issue) begin
        if (float_path) begin
          slot_q[FloatWrite-1] <= '{
              valid: 1'b1,
              key: key,
              float: 1'b1,
              upper: 1'b0,
              last: 1'b0
          };
          slot_q[FloatWrite] <= '{
              valid: 1'b1,
              key: key,
              float: 1'b1,
              upper: 1'b1,
              last: last_target
          };
        end else begin
          slot_q[FixedWrite-1] <= '{
              valid: 1'b1,
              key: key,
              float: 1'b0,
              upper: upper,
              last: last_target && target_done
          };
        end
      end
    end
  end

  // fixed-point blending
  always_ff @(posedge clk_i) begin
    fixed_forward_q <= forward;
    fixed_cleared_q <= !needs_read;
    fixed_buffer_q  <= held_q.buffer;
    fixed_clear_q   <= held_q.clear_value[target][31:0];
  end

  assign fixed_dest = fixed_forward_q ? write_data :
      fixed_cleared_q ? {QUAD_SAMPLES{fixed_clear_q}} : ram_rdata[fixed_buffer_q];

  fsn_cbe_fixed u_fixed (
      .clk_i,
      .rst_ni,
      .valid_i(issue && !float_path),
      .upper_i(upper),
      .format_i(op_format),
      .blend_i(op_blend),
      .constant_i(held_q.constant),
      .dither_i(held_q.dither),
      .phase_i(held_q.phase),
      .color_i(held_q.color[target]),
      .mask_i(held_q.mask),
      .dest_i(fixed_dest),
      .valid_o(),
      .word_o(fixed_word)
  );

  // RGBA16F blending, one pixel's samples per clock over four clocks
  always_ff @(posedge clk_i) begin
    if (issue && float_path) begin
      float_op_q <= '{
          buffer: held_q.buffer,
          blend: op_blend,
          constant: held_q.constant,
          color: held_q.color[target],
          mask: held_q.mask,
          forward: forward,
          read: needs_read,
          cleared: held_q.cleared[target],
          clear_value: held_q.clear_value[target]
      };
    end
    if (float_stage_q[0]) float_feed_q <= float_op_q;
    if (float_stage_q[0]) dest_low_q <= dest_low;
    if (float_stage_q[1]) dest_high_q <= dest_high;
  end

  assign dest_low = float_op_q.forward ? write_data :
      (float_op_q.cleared || !float_op_q.read) ? {QUAD_SAMPLES{float_op_q.clear_value[31:0]}} :
      ram_rdata[float_op_q.buffer];
  assign dest_high = float_feed_q.forward ? write_data :
      (float_feed_q.cleared || !float_feed_q.read) ? {QUAD_SAMPLES{float_feed_q.clear_value[63:32]}} :
      ram_rdata[float_feed_q.buffer];

  always_comb begin
    group_valid = 1'b0;
    group = '0;
    for (int g = 0; g < 4; g++) begin
      if (float_stage_q[g+1]) begin
        group_valid = 1'b1;
        group = 2'(g);
      end
    end
    for (int s = 0; s < SAMPLES; s++) begin
      group_dest[s] = {
        (group == 2'd0) ? dest_high[32*(4*group+s)+:32] : dest_high_q[32*(4*group+s)+:32],
        dest_low_q[32*(4*group+s)+:32]
      };
    end
  end

  fsn_cbe_float u_float (
      .clk_i,
      .rst_ni,
      .valid_i(group_valid),
      .blend_i(float_feed_q.blend),
      .constant_i(float_feed_q.constant),
      .source_i(float_feed_q.color[group]),
      .dest_i(group_dest),
      .mask_i(float_feed_q.mask[4*group+:4]),
      .valid_o(float_valid),
      .sample_o(float_sample)
  );

  // gather the four groups, then hand both words to the write port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_group_q <= '0;
    end else if (float_valid) begin
      result_group_q <= result_group_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (float_valid) result_q[result_group_q] <= float_sample;
    if (float_valid && result_group_q == 2'd3) begin
      for (int g = 0; g < 4; g++) begin
        for (int s = 0; s < SAMPLES; s++) begin
          automatic logic [63:0] sample = (g == 3) ? float_sample[s] : result_q[g][s];
          float_word_q[0][32*(4*g+s)+:32] <= sample[31:0];
          float_word_q[1][32*(4*g+s)+:32] <= sample[63:32];
        end
      end
    end
  end

  // advanced equations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serial_active_q <= 1'b0;
    end else if (serial_start) begin
      serial_active_q <= 1'b1;
    end else if (serial_finish) begin
      serial_active_q <= 1'b0;
    end
  end

  fsn_cbe_serial u_serial (
      .clk_i,
      .rst_ni,
      .start_i(serial_start),
      .format_i(op_format),
      .equation_i(op_blend.eq_rgb),
      .write_mask_i(op_blend.write_mask),
      .dither_i(held_q.dither),
      .phase_i(held_q.phase),
      .color_i(held_q.color[target]),
      .mask_i(held_q.mask),
      .cleared_i(cleared),
      .clear_value_i(held_q.clear_value[target]),
      .finish_o(serial_finish),
      .ram_read_o(serial_read),
      .ram_write_o(serial_write),
      .ram_upper_o(serial_upper),
      .ram_wdata_o(serial_wdata),
      .ram_rdata_i(ram_rdata[held_q.buffer]),
      .adv_busy_o,
      .adv_grant_i,
      .adv_req_valid_o,
      .adv_req_ready_i,
      .adv_req_equation_o,
      .adv_req_source_o,
      .adv_req_destination_o,
      .adv_rsp_valid_i,
      .adv_rsp_color_i
  );

  // ram port, shared with the write-out reads and reload writes
  assign write_data = slot_q[0].float ? float_word_q[slot_q[0].upper] : fixed_word;
  assign write_addr = address(
      slot_q[0].key[TargetWidth+QuadWidth-1:QuadWidth],
      slot_q[0].upper,
      slot_q[0].key[QuadWidth-1:0]
  );

  always_comb begin
    engine_use = '0;
    if (slot_q[0].valid) engine_use[slot_q[0].key[KeyWidth-1]] = 1'b1;
    if (second_read_q) engine_use[second_buffer_q] = 1'b1;
    if (issue && needs_read) engine_use[held_q.buffer] = 1'b1;
    if (serial_read || serial_write) engine_use[held_q.buffer] = 1'b1;
  end

  always_comb begin
    ram_req = engine_use;
    ram_we = '0;
    ram_addr = '0;
    ram_wdata = '0;
    if (slot_q[0].valid) begin
      ram_we[slot_q[0].key[KeyWidth-1]] = 1'b1;
      ram_addr[slot_q[0].key[KeyWidth-1]] = write_addr;
      ram_wdata[slot_q[0].key[KeyWidth-1]] = write_data;
    end
    if (second_read_q) ram_addr[second_buffer_q] = second_addr_q;
    if (issue && needs_read) ram_addr[held_q.buffer] = address(target, 1'b0, held_q.quad);
    if (serial_read || serial_write) begin
      ram_we[held_q.buffer] = serial_write;
      ram_addr[held_q.buffer] = address(target, serial_upper, held_q.quad);
      ram_wdata[held_q.buffer] = serial_wdata;
    end
    if (read_valid_i) begin
      ram_req[read_buffer_i]   = 1'b1;
      ram_we[read_buffer_i]    = read_write_i;
      ram_addr[read_buffer_i]  = read_addr_i;
      ram_wdata[read_buffer_i] = read_wdata_i;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    fsn_ram_1rw #(
        .WIDTH(WordWidth),
        .DEPTH(RTS * BankQuads * 2)
    ) u_ram (
        .clk_i,
        .rst_ni,
        .req_i  (ram_req[b]),
        .we_i   (ram_we[b]),
        .addr_i (ram_addr[b]),
        .wdata_i(ram_wdata[b]),
        .wmask_i(1'b1),
        .rdata_o(ram_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_sel_q <= 1'b0;
    end else if (read_valid_i && !read_write_i) begin
      read_sel_q <= read_buffer_i;
    end
  end

  assign read_data_o = ram_rdata[read_sel_q];

  assign done_o = (slot_q[0].valid && slot_q[0].last) || (serial_finish && last_target);
  assign done_buffer_o = serial_finish ? held_q.buffer : slot_q[0].key[KeyWidth-1];

  always_comb begin
    schedule_empty = !second_read_q && (float_stage_q == '0);
    for (int k = 0; k < Slots; k++) schedule_empty = schedule_empty && !slot_q[k].valid;
  end

  assign idle_o = !held_valid_q && schedule_empty && !serial_active_q;

  // A quad is done when the write of its last target lands, but an RGBA16F target blended
  // before it can land later, so a buffer is finished only once no write to it is scheduled.
  always_comb begin
    write_pending_o = '0;
    for (int k = 0; k < Slots; k++) begin
      if (slot_q[k].valid) write_pending_o[slot_q[k].key[KeyWidth-1]] = 1'b1;
    end
  end

  function automatic logic [BankAddrWidth-1:0] address(
      logic [TargetWidth-1:0] target_index, logic upper_word, logic [QuadWidth-1:0] quad);
    return BankAddrWidth'({target_index, upper_word, quad});
  endfunction

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_i |-> !engine_use[read_buffer_i]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue && needs_read |-> match == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (serial_read || serial_write) |-> schedule_empty && !issue);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && needs_dest && forward |=> slot_q[0].valid && slot_q[0].key == $past(
      key
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && needs_read |-> !(slot_q[0].valid && slot_q[0].key[KeyWidth-1] == held_q.buffer));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      second_read_q |-> !(slot_q[0].valid && slot_q[0].key[KeyWidth-1] == second_buffer_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      float_valid && result_group_q == 2'd3 |-> slot_q[1].valid && slot_q[1].float);

endmodule
