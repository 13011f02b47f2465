module fsn_cfe_seq
  import fsn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input addr_t pool_base_i,
    input logic [CHUNK_W-1:0] pool_chunks_i,
    input logic [15:0] age_limit_i,
    input logic epoch_restart_i,
    input logic command_abort_i,
    input logic unit_abort_i,
    input logic draws_quiet_i,
    input logic soft_abort_i,
    input logic end_handed_i,
    input fsn_status_t [UNITS-1:0] status_i,
    output fsn_ctrl_t ctrl_o,
    output fsn_phase_e phase_o,
    output logic draining_o,
    output logic idle_o,
    output logic [EPOCH_W-1:0] last_epoch_o,
    output logic epoch_exhausted_o,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output logic pass_done_o,
    output logic abort_done_o,
    output logic partial_o,
    output logic clear_o
);

  fsn_phase_e phase_q;
  fsn_phase_e phase_d;
  fsn_phase_e phase_out_q;
  logic abort_out_q;
  logic partial_out_q;
  logic end_handed_q;
  logic [EPOCH_W-1:0] last_epoch_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic [EPOCH_W-1:0] first_epoch_q;
  logic flushing_q;
  addr_t pool_base_q;
  logic [CHUNK_W-1:0] pool_chunks_q;
  logic [15:0] age_limit_q;
  logic render_start_q;
  logic pool_release_q;

  logic units_idle;
  logic binning_done;
  logic render_done;
  logic overflow;
  logic flush_done;
  logic abort_request;
  logic resume;
  logic leave;

  always_comb begin
    units_idle = 1'b1;
    binning_done = 1'b0;
    render_done = 1'b0;
    overflow = 1'b0;
    flush_done = 1'b0;
    for (int u = 0; u < UNITS; u++) begin
      units_idle &= status_i[u].idle;
      binning_done |= status_i[u].binning_done;
      render_done |= status_i[u].render_done;
      overflow |= status_i[u].overflow;
      flush_done |= status_i[u].flush_done;
    end
  end

  // an abort only concerns a running pass
  assign abort_request = command_abort_i || unit_abort_i || soft_abort_i;
  assign leave = (phase_q == PHASE_FINAL && render_done && !abort_request) ||
      (phase_q == PHASE_DRAIN && units_idle && draws_quiet_i);
  assign resume = (phase_q == PHASE_PARTIAL) && render_done && !abort_request;

  // next phase
  always_comb begin
    phase_d = phase_q;
    case (phase_q)
      PHASE_IDLE: begin
        if (start_i) phase_d = PHASE_BIN;
      end
      PHASE_BIN: begin
        if (abort_request) begin
          phase_d = PHASE_DRAIN;
        end else if (flushing_q) begin
          if (flush_done) phase_d = PHASE_PARTIAL;
        end else if (overflow && epoch_q == '1) begin
          phase_d = PHASE_DRAIN;
        end else if (!overflow && end_handed_q && binning_done) begin
          phase_d = PHASE_FINAL;
        end
      end
      PHASE_PARTIAL, PHASE_FINAL: begin
        if (abort_request) begin
          phase_d = PHASE_DRAIN;
        end else if (render_done) begin
          phase_d = (phase_q == PHASE_PARTIAL) ? PHASE_BIN : PHASE_IDLE;
        end
      end
      PHASE_DRAIN: begin
        if (leave) phase_d = PHASE_IDLE;
      end
      default: phase_d = PHASE_IDLE;
    endcase
  end

  // The phase, the abort and render_partial go out from registers of their own, because
  // phase_q fans out across the front end.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PHASE_IDLE;
      phase_out_q <= PHASE_IDLE;
      abort_out_q <= 1'b0;
      partial_out_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
      phase_out_q <= phase_d;
      abort_out_q <= (phase_d == PHASE_DRAIN);
      partial_out_q <= (phase_d == PHASE_PARTIAL);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_handed_q <= 1'b0;
      last_epoch_q <= '0;
      epoch_q <= '0;
      first_epoch_q <= '0;
      flushing_q <= 1'b0;
      pool_base_q <= '0;
      pool_chunks_q <= '0;
      age_limit_q <= '0;
      render_start_q <= 1'b0;
      pool_release_q <= 1'b0;
      err_valid_o <= 1'b0;
      err_o <= '0;
      pass_done_o <= 1'b0;
      abort_done_o <= 1'b0;
      partial_o <= 1'b0;
    end else begin
      render_start_q <= 1'b0;
      pool_release_q <= leave || resume;
      partial_o <= 1'b0;
      err_valid_o <= 1'b0;
      pass_done_o <= (phase_q == PHASE_FINAL) && leave;
      abort_done_o <= (phase_q == PHASE_DRAIN) && leave;

      if ((phase_q == PHASE_BIN || phase_q == PHASE_PARTIAL) && end_handed_i) begin
        end_handed_q <= 1'b1;
      end

      case (phase_q)
        PHASE_IDLE: begin
          if (start_i) begin
            end_handed_q <= 1'b0;
            flushing_q <= 1'b0;
            epoch_q <= last_epoch_q + 1'b1;
            first_epoch_q <= last_epoch_q + 1'b1;
            last_epoch_q <= last_epoch_q + 1'b1;
            pool_base_q <= pool_base_i;
            pool_chunks_q <= pool_chunks_i;
            age_limit_q <= age_limit_i;
          end else if (epoch_restart_i) begin
            last_epoch_q <= '0;
          end
        end

        // overflow, flush, then a partial render in the same epoch
        PHASE_BIN: begin
          if (abort_request) begin
            flushing_q <= 1'b0;
          end else if (flushing_q) begin
            if (flush_done) begin
              flushing_q <= 1'b0;
              render_start_q <= 1'b1;
              partial_o <= 1'b1;
            end
          end else if (overflow && epoch_q == '1) begin
            err_valid_o <= 1'b1;
            err_o.code  <= ERR_RANGE;
            err_o.abort <= 1'b1;
            err_o.info  <= ADDR_W'(epoch_q);
          end else if (overflow) begin
            flushing_q <= 1'b1;
          end else if (end_handed_q && binning_done) begin
            render_start_q <= 1'b1;
          end
        end

        PHASE_PARTIAL: begin
          if (!abort_request && render_done) begin
            epoch_q <= epoch_q + 1'b1;
            last_epoch_q <= epoch_q + 1'b1;
          end
        end

        default: ;
      endcase
    end
  end

  always_comb begin
    ctrl_o = '0;
    ctrl_o.phase = phase_out_q;
    ctrl_o.abort = abort_out_q;
    ctrl_o.epoch = epoch_q;
    ctrl_o.first_epoch = first_epoch_q;
    ctrl_o.pool_base = pool_base_q;
    ctrl_o.pool_chunks = pool_chunks_q;
    ctrl_o.flush = flushing_q;
    ctrl_o.pool_release = pool_release_q;
    ctrl_o.render_start = render_start_q;
    ctrl_o.render_partial = partial_out_q;
    ctrl_o.age_limit = age_limit_q;
  end

  assign phase_o = phase_q;
  assign draining_o = (phase_q == PHASE_DRAIN);
  assign idle_o = (phase_q == PHASE_IDLE);
  assign last_epoch_o = last_epoch_q;
  assign epoch_exhausted_o = (last_epoch_q == '1);
  assign clear_o = leave;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   phase_q inside {PHASE_IDLE, PHASE_BIN, PHASE_PARTIAL, PHASE_FINAL, PHASE_DRAIN});
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> phase_q == PHASE_IDLE);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   render_start_q |-> phase_q inside {PHASE_PARTIAL, PHASE_FINAL});
  assert property (@(posedge clk_i) disable iff (!rst_ni) flushing_q |-> phase_q == PHASE_BIN);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   phase_q != PHASE_IDLE |-> epoch_q >= first_epoch_q && first_epoch_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !epoch_exhausted_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   phase_out_q == phase_q && abort_out_q == (phase_q == PHASE_DRAIN) &&
                   partial_out_q == (phase_q == PHASE_PARTIAL));

endmodule
