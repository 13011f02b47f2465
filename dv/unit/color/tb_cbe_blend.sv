module tb_cbe_blend;
  import fsn_pkg::*;
  import fsn_tb_cfg_pkg::*;
  import fsn_ref_fp_pkg::*;
  import fsn_ref_pkg::*;

  typedef fsn_types#(TB_CFG)::retire_t retire_t;
  localparam int unsigned QuadSide = TILE / 2;
  localparam int unsigned Quads = QuadSide * QuadSide;
  localparam int unsigned QuadWidth = $clog2(QuadSide);
  localparam int unsigned Factors = 15;
  localparam int unsigned BasicEquations = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [LANES-1:0] retire_valid;
  retire_t [LANES-1:0] retire;
  logic [LANES-1:0] retire_ready;
  logic tile_done_valid;
  fsn_tile_done_t tile_done;
  logic tile_done_ready;
  fsn_render_state_t [STATE_SETS-1:0] rstate;
  fsn_pass_t pass;
  logic buffer_free_valid;
  logic buffer_free;
  logic cbuf_req_valid;
  fsn_cbuf_req_t cbuf_req;
  logic cbuf_req_ready;
  logic cbuf_rsp_valid;
  fsn_cbuf_rsp_t cbuf_rsp;
  logic tile_ready_valid;
  fsn_tile_done_t tile_ready;
  logic tile_ready_ready;
  fsn_events_t events;
  fsn_status_t status;

  fsn_cbe #(
      .CFG(TB_CFG),
      .retire_t(retire_t)
  ) u_cbe (
      .clk_i(clk),
      .rst_ni(rst_n),
      .retire_valid_i(retire_valid),
      .retire_i(retire),
      .retire_ready_o(retire_ready),
      .tile_done_valid_i(tile_done_valid),
      .tile_done_i(tile_done),
      .tile_done_ready_o(tile_done_ready),
      .rstate_i(rstate),
      .pass_i(pass),
      .buffer_free_valid_i(buffer_free_valid),
      .buffer_free_i(buffer_free),
      .buffer_held_valid_i(1'b0),
      .buffer_held_i(1'b0),
      .cbuf_req_valid_i(cbuf_req_valid),
      .cbuf_req_i(cbuf_req),
      .cbuf_req_ready_o(cbuf_req_ready),
      .cbuf_rsp_valid_o(cbuf_rsp_valid),
      .cbuf_rsp_o(cbuf_rsp),
      .clear_buffer_i(1'b0),
      .clear_target_i(2'd0),
      .clear_row_i('0),
      .clear_flags_o(),
      .tile_ready_valid_o(tile_ready_valid),
      .tile_ready_o(tile_ready),
      .tile_ready_ready_i(tile_ready_ready),
      .events_o(events),
      .status_o(status)
  );

  // expected samples per buffer, target, pixel of the tile and sample
  logic [63:0] model[2][RTS][TILE*TILE][SAMPLES];
  retire_t queue[LANES][$];
  int unsigned stall;
  int unsigned accepted;
  int unsigned errors;
  int unsigned forwards;
  longint unsigned cycle;
  int unsigned hits[4][BasicEquations][2][Factors];

  function automatic int unsigned pixel_index(int unsigned qx, int unsigned qy, int unsigned p);
    return (2 * qy + p / 2) * TILE + 2 * qx + p % 2;
  endfunction

  function automatic f16_t random_half();
    case ($urandom_range(
        0, 15
    ))
      0: return 16'h3c00;
      1: return 16'h0000;
      2: return 16'h8000;
      3: return 16'hbc00;
      4: return 16'h7e00;
      5: return 16'h7c00;
      6: return 16'h4200 + 16'($urandom_range(0, 255));
      7: return 16'hb400 + 16'($urandom_range(0, 1023));
      8: return 16'($urandom_range(0, 16'h03ff));
      9: return 16'h3800 + 16'($urandom_range(0, 1023));
      default: return 16'($urandom_range(16'h1000, 16'h3bff));
    endcase
  endfunction

  function automatic f32_t random_constant();
    case ($urandom_range(
        0, 7
    ))
      0: return 32'h3f80_0000;
      1: return 32'h0000_0000;
      2: return 32'hbe80_0000;
      3: return 32'h4000_0000;
      4: return 32'h3f00_0000;
      5: return 32'h0000_1234;
      default: return {9'h07e, 23'($urandom)};
    endcase
  endfunction

  // one blend state per slot; step walks every equation against every factor
  function automatic fsn_blend_target_t blend_for(int unsigned step, logic enable,
                                                  logic [3:0] write_mask);
    fsn_blend_target_t b;
    b.enable = enable;
    b.eq_rgb = fsn_blend_eq_e'((step / Factors) % BasicEquations);
    b.eq_alpha = fsn_blend_eq_e'((step / Factors + 2) % BasicEquations);
    b.src_rgb = fsn_blend_factor_e'(step % Factors);
    b.dst_rgb = fsn_blend_factor_e'((7 * step + 3) % Factors);
    b.src_alpha = fsn_blend_factor_e'((4 * step + 1) % Factors);
    b.dst_alpha = fsn_blend_factor_e'((2 * step + 5) % Factors);
    b.write_mask = write_mask;
    return b;
  endfunction

  function automatic void set_states(int unsigned step, int unsigned enable_percent,
                                     logic random_masks);
    for (int s = 0; s < STATE_SETS; s++) begin
      rstate[s] = '0;
      rstate[s].blend.dither = 1'($urandom_range(0, 1));
      for (int c = 0; c < 4; c++) rstate[s].blend.constant[c] = random_constant();
      for (int t = 0; t < MAX_RTS; t++) begin
        rstate[s].blend.target[t] = blend_for(
            step + STATE_SETS * t + s,
            $urandom_range(
                0, 99
            ) < enable_percent,
            random_masks ? 4'($urandom_range(
                0, 15)) : 4'hf
        );
      end
    end
  endfunction

  function automatic void setup_pass(fsn_color_format_e formats[RTS], logic [RTS-1:0] targets);
    pass = '0;
    pass.target_enable = MAX_RTS'(targets);
    for (int t = 0; t < RTS; t++) begin
      pass.target[t].format = formats[t];
      unique case (formats[t])
        FMT_RGB565: pass.target[t].clear_value = 64'($urandom_range(0, 16'hffff));
        FMT_RGBA16F: begin
          for (int c = 0; c < 4; c++) pass.target[t].clear_value[16*c+:16] = random_half();
          // clear values are finite
          for (int c = 0; c < 4; c++)
          if (pass.target[t].clear_value[16*c+10+:5] == 5'h1f)
            pass.target[t].clear_value[16*c+:16] = 16'h3555;
        end
        default: pass.target[t].clear_value = 64'($urandom);
      endcase
    end
    for (int b = 0; b < 2; b++) clear_model(1'(b));
  endfunction

  function automatic void clear_model(logic buffer);
    for (int t = 0; t < RTS; t++)
    for (int i = 0; i < TILE * TILE; i++)
    for (int s = 0; s < SAMPLES; s++) model[buffer][t][i][s] = pass.target[t].clear_value;
  endfunction

  // the reference model's blend and write mask, sample by sample
  function automatic void apply(retire_t r);
    fsn_blend_state_t state = rstate[r.slot].blend;
    logic [31:0] constant[4];
    for (int c = 0; c < 4; c++) constant[c] = state.constant[c];
    for (int t = 0; t < RTS; t++) begin
      if (!pass.target_enable[t]) continue;
      for (int p = 0; p < 4; p++) begin
        int unsigned index = pixel_index(r.quad_x, r.quad_y, p);
        int dither = state.dither ? fsn_ref_model::dither_value(
            2 * r.quad_x + p % 2, 2 * r.quad_y + p / 2
        ) : -1;
        logic [15:0] source[4];
        for (int c = 0; c < 4; c++) source[c] = r.color[t][p][c];
        for (int s = 0; s < SAMPLES; s++) begin
          if (!r.mask[4*p+s]) continue;
          model[r.buffer][t][index][s] = fsn_ref_model::masked_write(
              pass.target[t].format,
              state.target[t].write_mask,
              model[r.buffer][t][index][s],
              fsn_ref_blend::blend(
                  pass.target[t].format,
                  state.target[t],
                  constant,
                  source,
                  model[r.buffer][t][index][s],
                  dither)
          );
        end
      end
      if (state.target[t].enable) begin
        hits[pass.target[t].format][state.target[t].eq_rgb][0][state.target[t].src_rgb]++;
        hits[pass.target[t].format][state.target[t].eq_rgb][1][state.target[t].dst_rgb]++;
        hits[pass.target[t].format][state.target[t].eq_alpha][0][state.target[t].src_alpha]++;
        hits[pass.target[t].format][state.target[t].eq_alpha][1][state.target[t].dst_alpha]++;
      end
    end
  endfunction

  function automatic retire_t random_retire(logic buffer, int unsigned spread, logic full);
    retire_t r = '0;
    r.buffer = buffer;
    r.quad_x = (QuadWidth)'($urandom_range(0, spread - 1));
    r.quad_y = (QuadWidth)'($urandom_range(0, spread - 1));
    r.mask   = (full || $urandom_range(0, 2) == 0) ? '1 : coverage_t'($urandom);
    r.slot   = slot_t'($urandom_range(0, STATE_SETS - 1));
    for (int t = 0; t < RTS; t++)
    for (int p = 0; p < 4; p++) for (int c = 0; c < 4; c++) r.color[t][p][c] = random_half();
    return r;
  endfunction

  // a quad retires on the lane of its bank
  function automatic void push(retire_t r);
    queue[(LANES>1)?int'({r.quad_y[0], r.quad_x[0]}) : 0].push_back(r);
  endfunction

  // lanes take from their queues, and the model follows every accepted retirement
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && u_cbe.g_bank[0].u_bank.issue && u_cbe.g_bank[0].u_bank.forward
        && u_cbe.g_bank[0].u_bank.needs_dest)
      forwards++;
    for (int l = 0; l < LANES; l++) begin
      if (rst_n && retire_valid[l] && retire_ready[l]) begin
        apply(retire[l]);
        accepted++;
      end
      if (!retire_valid[l] || retire_ready[l]) begin
        if (queue[l].size() > 0 && $urandom_range(0, 99) >= stall) begin
          retire[l] <= queue[l].pop_front();
          retire_valid[l] <= 1'b1;
        end else begin
          retire_valid[l] <= 1'b0;
        end
      end
    end
  end

  task automatic drain();
    int unsigned waited = 0;
    forever begin
      automatic logic empty = 1'b1;
      for (int l = 0; l < LANES; l++) if (queue[l].size() != 0) empty = 1'b0;
      if (empty && retire_valid == '0) break;
      @(posedge clk);
      waited++;
      if (waited > 200000) $fatal(1, "retirements did not drain");
    end
  endtask

  task automatic read_word(logic buffer, int unsigned t, logic upper, int unsigned word,
                           output logic [511:0] data);
    @(posedge clk);
    cbuf_req_valid <= 1'b1;
    cbuf_req <= '{
        write: 1'b0,
        buffer: buffer,
        target: 2'(t),
        upper: upper,
        word: 8'(word),
        data: '0
    };
    do @(posedge clk); while (!cbuf_req_ready);
    cbuf_req_valid <= 1'b0;
    @(posedge clk);
    if (!cbuf_rsp_valid) $fatal(1, "no read response");
    data = cbuf_rsp.data;
  endtask

  task automatic write_word(logic buffer, int unsigned t, logic upper, int unsigned word,
                            logic [511:0] data);
    @(posedge clk);
    cbuf_req_valid <= 1'b1;
    cbuf_req <= '{
        write: 1'b1,
        buffer: buffer,
        target: 2'(t),
        upper: upper,
        word: 8'(word),
        data: data
    };
    do @(posedge clk); while (!cbuf_req_ready);
    cbuf_req_valid <= 1'b0;
  endtask

  // hand the tile to write-out, compare every word, then free the buffer
  task automatic finish_tile(logic buffer, string what);
    int unsigned earlier = errors;
    drain();
    @(posedge clk);
    tile_done_valid <= 1'b1;
    tile_done <= '{tile: '{buffer: buffer, default: '0}};
    do @(posedge clk); while (!tile_done_ready);
    tile_done_valid <= 1'b0;
    do @(posedge clk); while (!tile_ready_valid);
    for (int t = 0; t < RTS; t++) begin
      if (!pass.target_enable[t]) continue;
      for (int upper = 0; upper < ((pass.target[t].format == FMT_RGBA16F) ? 2 : 1); upper++) begin
        for (int q = 0; q < Quads; q++) begin
          logic [511:0] data;
          read_word(buffer, t, 1'(upper), q, data);
          for (int p = 0; p < 4; p++) begin
            for (int s = 0; s < SAMPLES; s++) begin
              automatic
              logic [63:0]
              expect_sample = model[buffer][t][pixel_index(
                  q%QuadSide, q/QuadSide, p
              )][s];
              automatic logic [31:0] expected = upper ? expect_sample[63:32] : expect_sample[31:0];
              if (data[32*(4*p+s)+:32] !== expected) begin
                if (errors - earlier < 6)
                  $error(
                      "%s: target %0d %s word %0d pixel %0d sample %0d is %h, expected %h",
                      what,
                      t,
                      upper ? "upper" : "lower",
                      q,
                      p,
                      s,
                      data[32*(4*p+s)+:32],
                      expected
                  );
                errors++;
              end
            end
          end
        end
      end
    end
    @(posedge clk);
    tile_ready_ready <= 1'b1;
    @(posedge clk);
    tile_ready_ready <= 1'b0;
    buffer_free_valid <= 1'b1;
    buffer_free <= buffer;
    @(posedge clk);
    buffer_free_valid <= 1'b0;
    clear_model(buffer);
    $display("%s: %0d mismatches", what, errors - earlier);
  endtask

  // random retirements over one tile per state step
  task automatic run_tiles(string what, fsn_color_format_e formats[RTS], logic [RTS-1:0] targets,
                           int unsigned tiles, int unsigned quads, int unsigned spread,
                           int unsigned enable_percent, logic random_masks);
    setup_pass(formats, targets);
    for (int i = 0; i < tiles; i++) begin
      automatic logic buffer = 1'(i % 2);
      set_states(i * STATE_SETS, enable_percent, random_masks);
      for (int n = 0; n < quads; n++) push(random_retire(buffer, spread, 1'b0));
      finish_tile(buffer, $sformatf("%s tile %0d", what, i));
    end
  endtask

  // back-to-back retirements of one quad word, which must take the previous result
  task automatic run_forwarding(fsn_color_format_e format);
    fsn_color_format_e formats[RTS];
    retire_t r;
    int unsigned earlier = forwards;
    foreach (formats[t]) formats[t] = format;
    setup_pass(formats, RTS'(1));
    set_states(0, 100, 1'b0);
    for (int s = 0; s < STATE_SETS; s++) begin
      rstate[s].blend.target[0] = '{
          enable: 1'b1,
          eq_rgb: BLEND_ADD,
          eq_alpha: BLEND_ADD,
          src_rgb: FACTOR_SRC_ALPHA,
          dst_rgb: FACTOR_ONE,
          src_alpha: FACTOR_ONE,
          dst_alpha: FACTOR_ONE_MINUS_SRC_ALPHA,
          write_mask: 4'hf
      };
    end
    stall = 0;
    r = random_retire(1'b0, 1, 1'b1);
    r.slot = slot_t'(1);
    for (int n = 0; n < 12; n++) begin
      for (int p = 0; p < 4; p++) for (int c = 0; c < 4; c++) r.color[0][p][c] = 16'h2e66;
      r.mask = (n % 3 == 2) ? coverage_t'($urandom) : '1;
      queue[0].push_back(r);
    end
    // opaque updates between blended ones take the short path, and must not pass them
    for (int n = 0; n < 12; n++) begin
      for (int p = 0; p < 4; p++) for (int c = 0; c < 4; c++) r.color[0][p][c] = random_half();
      r.mask = (n % 2 == 0) ? '1 : coverage_t'($urandom);
      r.slot = slot_t'(n % 2);
      queue[0].push_back(r);
    end
    rstate[0].blend.target[0].enable = 1'b0;
    finish_tile(1'b0, $sformatf("forwarding %s", format.name()));
    if (forwards == earlier) begin
      $error("forwarding %s: no retirement took its destination from the write port",
             format.name());
      errors++;
    end
  endtask

  // clocks for a stream of retirements on every lane, one bank per lane
  task automatic measure_rate(string what, fsn_color_format_e format, logic enable,
                              real floor_rate);
    fsn_color_format_e formats[RTS];
    int unsigned per_lane = 128;
    longint unsigned start;
    longint unsigned stop;
    real rate;
    foreach (formats[t]) formats[t] = format;
    setup_pass(formats, RTS'(1));
    set_states(0, enable ? 100 : 0, 1'b0);
    stall = 0;

    // every quad is written once first, so that the measured retirements find no cleared word
    for (int pass_number = 0; pass_number < 2; pass_number++) begin
      for (int l = 0; l < LANES; l++) begin
        for (int n = 0; n < per_lane; n++) begin
          automatic retire_t r = random_retire(1'b1, QuadSide, 1'b1);
          r.quad_x[0] = l[0];
          r.quad_y[0] = l[1];
          r.quad_x[QuadWidth-1:1] = (QuadWidth - 1)'(n);
          r.quad_y[QuadWidth-1:1] = (QuadWidth - 1)'(n / (QuadSide / 2));
          queue[l].push_back(r);
        end
      end
      if (pass_number == 0) drain();
    end
    @(posedge clk);
    start = cycle;
    drain();
    stop = cycle;
    rate = real'(per_lane * LANES) / real'(stop - start);
    $display("rate %s: %0d quads in %0d clocks, %.2f quads per clock", what, per_lane * LANES,
             stop - start, rate);
    if (rate < floor_rate) begin
      $error("rate %s below %.2f quads per clock", what, floor_rate);
      errors++;
    end
    finish_tile(1'b1, $sformatf("rate %s", what));
  endtask

  // the advanced equations through the shared unit, one target enabled
  task automatic run_advanced(fsn_color_format_e format);
    fsn_color_format_e formats[RTS];
    foreach (formats[t]) formats[t] = format;
    setup_pass(formats, RTS'(1));
    stall = 30;
    for (int i = 0; i < 2; i++) begin
      set_states(0, 100, 1'b1);
      for (int s = 0; s < STATE_SETS; s++) begin
        automatic
        fsn_blend_eq_e
        equation = fsn_blend_eq_e'(BLEND_MULTIPLY + (STATE_SETS * i + s) % 15);
        rstate[s].blend.target[0].eq_rgb   = equation;
        rstate[s].blend.target[0].eq_alpha = equation;
        if (s == 0) rstate[s].blend.target[0].enable = 1'b0;
      end
      for (int n = 0; n < 12; n++) begin
        automatic retire_t r = random_retire(1'(i), 2, 1'b0);
        r.slot = slot_t'(n % STATE_SETS);
        push(r);
      end
      finish_tile(1'(i), $sformatf("advanced %s tile %0d", format.name(), i));
    end
  endtask

  // reloaded RGBA16F quads next to quads that are still clear, then blended over
  task automatic run_reload_words();
    fsn_color_format_e formats[RTS];
    logic [511:0] data;
    foreach (formats[t]) formats[t] = FMT_RGBA16F;
    setup_pass(formats, RTS'(1));
    set_states(0, 100, 1'b0);
    for (int q = 0; q < Quads; q += 3) begin
      for (int upper = 0; upper < 2; upper++) begin
        for (int k = 0; k < 16; k++) data[32*k+:32] = {random_half(), random_half()};
        write_word(1'b0, 0, 1'(upper), q, data);
        for (int p = 0; p < 4; p++) begin
          for (int s = 0; s < SAMPLES; s++) begin
            automatic int unsigned index = pixel_index(q % QuadSide, q / QuadSide, p);
            if (upper != 0) model[0][0][index][s][63:32] = data[32*(4*p+s)+:32];
            else model[0][0][index][s][31:0] = data[32*(4*p+s)+:32];
          end
        end
      end
    end
    for (int n = 0; n < 3 * Quads; n++) push(random_retire(1'b0, QuadSide, 1'b0));
    finish_tile(1'b0, "RGBA16F reload and blend");
  endtask

  initial begin
    fsn_color_format_e formats[RTS];
    retire_valid = '0;
    retire = '0;
    tile_done_valid = 1'b0;
    tile_done = '0;
    tile_ready_ready = 1'b0;
    buffer_free_valid = 1'b0;
    buffer_free = 1'b0;
    cbuf_req_valid = 1'b0;
    cbuf_req = '0;
    rstate = '0;
    pass = '0;
    stall = 0;
    accepted = 0;
    errors = 0;
    forwards = 0;
    cycle = 0;
    hits = '{default: 0};
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // every basic equation against every factor, per format
    for (int f = 0; f < 4; f++) begin
      foreach (formats[t]) formats[t] = fsn_color_format_e'(f);
      stall = 20;
      run_tiles($sformatf("%s", formats[0].name()), formats, '1, 11 - RTS, Quads, QuadSide, 100,
                1'b0);
    end

    // mixed formats, write masks, and quads that collide often
    for (int t = 0; t < RTS; t++) formats[t] = fsn_color_format_e'(3 - t % 4);
    stall = 10;
    run_tiles("mixed with write masks", formats, '1, 4, 2 * Quads, QuadSide, 75, 1'b1);
    formats[0] = FMT_RGB565;
    stall = 0;
    run_tiles("collisions", formats, '1, 3, 2 * Quads, 2, 75, 1'b1);

    run_forwarding(FMT_RGBA8);
    run_forwarding(FMT_RGB10A2);
    run_forwarding(FMT_RGBA16F);
    run_reload_words();
    for (int f = 0; f < 4; f++) run_advanced(fsn_color_format_e'(f));

    measure_rate("opaque RGBA8", FMT_RGBA8, 1'b0, 0.9 * LANES);
    measure_rate("blended RGBA8", FMT_RGBA8, 1'b1, 0.45 * LANES);
    measure_rate("opaque RGBA16F", FMT_RGBA16F, 1'b0, 0.45 * LANES);
    measure_rate("blended RGBA16F", FMT_RGBA16F, 1'b1, 0.22 * LANES);

    // each equation met each factor on both sides, on every format
    for (int f = 0; f < 4; f++)
    for (int e = 0; e < BasicEquations; e++)
    for (int side = 0; side < 2; side++)
    for (int k = 0; k < Factors; k++)
    if (hits[f][e][side][k] == 0) begin
      $error("format %0d equation %0d never met %s factor %0d", f, e,
             side ? "destination" : "source", k);
      errors++;
    end

    repeat (10) @(posedge clk);
    if (!status.idle) $fatal(1, "not idle at the end");
    if (accepted == 0) $fatal(1, "nothing was retired");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS %s", LANES == 1 ? "color_blend_small" : "color_blend_large");
    $finish;
  end

  initial begin
    #40000000;
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
