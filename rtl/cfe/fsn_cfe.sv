module fsn_cfe
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type cmd_t = fsn_cmd_t,
    parameter type apb_req_t = fsn_apb_req_t,
    parameter type apb_rsp_t = fsn_apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_valid_i,
    input cmd_t cmd_i,
    output logic cmd_ready_o,
    input apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic irq_o,
    output logic abort_o,
    output logic draw_valid_o,
    output fsn_draw_t draw_o,
    input logic draw_ready_i,
    output fsn_state_t [STATE_SETS-1:0] state_o,
    input logic slot_release_valid_i,
    input slot_t slot_release_i,
    output logic slot_fill_valid_o,
    output slot_t slot_fill_o,
    output fsn_ctrl_t ctrl_o,
    output fsn_pass_t pass_o,
    output logic [15:0] vertex_limit_o,
    input fsn_status_t [UNITS-1:0] status_i,
    input logic [ERR_SOURCES-1:0] err_valid_i,
    input fsn_err_t [ERR_SOURCES-1:0] err_i,
    input fsn_events_t events_i,
    input fsn_mem_stats_t mem_stats_i
);

  localparam int unsigned Slots = STATE_SETS;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned LogSources = ERR_SOURCES + 2;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned LogCountWidth = $clog2(LogDepth + 1);
  localparam int unsigned Events = 17;
  localparam int unsigned WideWidth = 48;

  logic active_q;
  logic skid_ready;
  logic word_valid;
  cmd_t word;
  logic word_ready;

  logic enable;
  logic soft_abort;
  logic counter_clear;
  logic epoch_restart;
  addr_t pool_base;
  logic [CHUNK_W-1:0] pool_chunks;
  logic [15:0] age_limit;
  logic [15:0] t_rp;
  logic [15:0] t_rcd;
  logic [15:0] t_ac;
  logic [15:0] t_ck;
  logic [1:0] width_log2;

  logic check_start;
  logic check_busy;
  logic check_done;
  logic check_overlap;
  addr_t pass_pool_base;
  logic [CHUNK_W-1:0] pass_pool_chunks;

  logic start;
  logic in_pass;
  logic discard;
  logic at_end;
  logic parse_err_valid;
  fsn_err_t parse_err;
  logic parse_err_pass;
  logic slot_need;
  logic slot_issue;
  fsn_state_t slot_state;
  logic slot_ok;
  logic [SlotWidth-1:0] slot_fill;
  logic [SlotWidth-1:0] slot;
  logic [Slots-1:0] slots_used;

  logic seq_idle;
  fsn_phase_e phase;
  logic draining;
  logic [EPOCH_W-1:0] last_epoch;
  logic epoch_exhausted;
  logic seq_err_valid;
  fsn_err_t seq_err;
  logic pass_done;
  logic abort_done;
  logic partial;
  fsn_events_t events;
  logic clear;
  logic unit_abort;
  logic end_handed;
  logic units_idle;

  logic [LogSources-1:0] log_valid;
  fsn_err_t [LogSources-1:0] log_err;
  logic log_pop;
  logic log_overflow_clear;
  logic log_empty;
  logic log_overflow;
  logic [LogCountWidth-1:0] log_count;
  fsn_err_code_e log_code;
  logic [3:0] log_source;
  logic log_abort;
  logic [ADDR_W-1:0] log_info;
  logic error_event;
  logic overflow_event;

  logic [Events-1:0][31:0] event_count;
  logic [WideWidth-1:0] read_bytes;
  logic [WideWidth-1:0] write_bytes;
  logic [WideWidth-1:0] access_time;
  logic [31:0] read_bursts;
  logic [31:0] write_bursts;

  // no port takes a transfer in reset or in the first cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign cmd_ready_o = skid_ready && active_q;

  // command input
  fsn_skid #(
      .data_t(cmd_t)
  ) u_skid (
      .clk_i,
      .rst_ni,
      .in_valid_i (cmd_valid_i && active_q),
      .in_ready_o (skid_ready),
      .in_data_i  (cmd_i),
      .out_valid_o(word_valid),
      .out_ready_i(word_ready),
      .out_data_o (word)
  );

  // packets and current state
  fsn_cfe_parse #(
      .CFG  (CFG),
      .cmd_t(cmd_t)
  ) u_parse (
      .clk_i,
      .rst_ni,
      .cmd_valid_i(word_valid),
      .cmd_i(word),
      .cmd_ready_o(word_ready),
      .enable_i(enable),
      .seq_idle_i(seq_idle),
      .abort_i(draining),
      .pool_chunks_i(pool_chunks),
      .epoch_exhausted_i(epoch_exhausted),
      .pass_o,
      .check_start_o(check_start),
      .check_busy_i(check_busy),
      .check_done_i(check_done),
      .check_overlap_i(check_overlap),
      .start_o(start),
      .in_pass_o(in_pass),
      .discard_o(discard),
      .at_end_o(at_end),
      .err_valid_o(parse_err_valid),
      .err_o(parse_err),
      .err_pass_o(parse_err_pass),
      .draw_valid_o,
      .draw_o,
      .draw_ready_i,
      .slot_need_o(slot_need),
      .slot_issue_o(slot_issue),
      .slot_state_o(slot_state),
      .slot_ok_i(slot_ok),
      .slot_i(slot)
  );

  // surface check of a pass
  fsn_cfe_overlap #(
      .CFG(CFG)
  ) u_overlap (
      .clk_i,
      .rst_ni,
      .start_i(check_start),
      .pass_i(pass_o),
      .pool_base_i(pool_base),
      .pool_chunks_i(pool_chunks),
      .busy_o(check_busy),
      .done_o(check_done),
      .overlap_o(check_overlap),
      .pool_base_o(pass_pool_base),
      .pool_chunks_o(pass_pool_chunks)
  );

  // state table
  fsn_cfe_slots #(
      .CFG(CFG)
  ) u_slots (
      .clk_i,
      .rst_ni,
      .need_new_i(slot_need),
      .issue_i(slot_issue),
      .state_i(slot_state),
      .release_valid_i(slot_release_valid_i),
      .release_i(SlotWidth'(slot_release_i)),
      .clear_i(clear),
      .ok_o(slot_ok),
      .slot_o(slot),
      .used_o(slots_used),
      .fill_valid_o(slot_fill_valid_o),
      .fill_o(slot_fill),
      .state_o
  );
  assign slot_fill_o = slot_t'(slot_fill);

  // pass sequence
  always_comb begin
    unit_abort = 1'b0;
    units_idle = 1'b1;
    for (int s = 0; s < ERR_SOURCES; s++) begin
      unit_abort |= err_valid_i[s] && err_i[s].abort;
    end
    for (int u = 0; u < UNITS; u++) begin
      units_idle &= status_i[u].idle;
    end
  end

  assign end_handed = draw_valid_o && draw_ready_i && draw_o.pass_end && !draw_o.discard;

  fsn_cfe_seq u_seq (
      .clk_i,
      .rst_ni,
      .start_i(start),
      .pool_base_i(pass_pool_base),
      .pool_chunks_i(pass_pool_chunks),
      .age_limit_i(age_limit),
      .epoch_restart_i(epoch_restart),
      .command_abort_i(parse_err_pass),
      .unit_abort_i(unit_abort),
      .draws_quiet_i(!draw_valid_o),
      .soft_abort_i(soft_abort),
      .end_handed_i(end_handed),
      .status_i,
      .ctrl_o,
      .phase_o(phase),
      .draining_o(draining),
      .idle_o(seq_idle),
      .last_epoch_o(last_epoch),
      .epoch_exhausted_o(epoch_exhausted),
      .err_valid_o(seq_err_valid),
      .err_o(seq_err),
      .pass_done_o(pass_done),
      .abort_done_o(abort_done),
      .partial_o(partial),
      .clear_o(clear)
  );

  // the sources drop the rest of an aborted pass, and an error between passes aborts none
  assign abort_o   = ctrl_o.abort;

  // error log
  assign log_valid = {seq_err_valid, parse_err_valid, err_valid_i};
  assign log_err   = {seq_err, parse_err, err_i};

  fsn_cfe_errlog #(
      .SOURCES(LogSources),
      .DEPTH  (LogDepth)
  ) u_errlog (
      .clk_i,
      .rst_ni,
      .err_valid_i(log_valid),
      .err_i(log_err),
      .pop_i(log_pop),
      .overflow_clear_i(log_overflow_clear),
      .empty_o(log_empty),
      .overflow_o(log_overflow),
      .count_o(log_count),
      .head_code_o(log_code),
      .head_source_o(log_source),
      .head_abort_o(log_abort),
      .head_info_o(log_info),
      .error_event_o(error_event),
      .overflow_event_o(overflow_event)
  );

  // counters
  always_comb begin
    events = events_i;
    events.partial_render = events_i.partial_render || partial;
  end

  fsn_cfe_counters u_counters (
      .clk_i,
      .rst_ni,
      .clear_i(counter_clear),
      .events_i(events),
      .mem_stats_i,
      .t_rp_i(t_rp),
      .t_rcd_i(t_rcd),
      .t_ac_i(t_ac),
      .t_ck_i(t_ck),
      .width_log2_i(width_log2),
      .event_count_o(event_count),
      .read_bytes_o(read_bytes),
      .write_bytes_o(write_bytes),
      .access_time_o(access_time),
      .read_bursts_o(read_bursts),
      .write_bursts_o(write_bursts)
  );

  // registers
  fsn_cfe_regs #(
      .CFG(CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i,
      .rst_ni,
      .active_i(active_q),
      .apb_req_i,
      .apb_rsp_o,
      .irq_o,
      .enable_o(enable),
      .soft_abort_o(soft_abort),
      .counter_clear_o(counter_clear),
      .epoch_restart_o(epoch_restart),
      .pool_base_o(pool_base),
      .pool_chunks_o(pool_chunks),
      .age_limit_o(age_limit),
      .vertex_limit_o,
      .t_rp_o(t_rp),
      .t_rcd_o(t_rcd),
      .t_ac_o(t_ac),
      .t_ck_o(t_ck),
      .width_log2_o(width_log2),
      .idle_i(seq_idle && units_idle && (discard || (at_end && !word_valid))),
      .phase_i(phase),
      .busy_i(!seq_idle || in_pass || discard || check_busy),
      .abort_i(draining),
      .in_pass_i(in_pass),
      .discard_i(discard),
      .slots_used_i(slots_used),
      .last_epoch_i(last_epoch),
      .log_empty_i(log_empty),
      .log_overflow_i(log_overflow),
      .log_count_i(log_count),
      .log_code_i(log_code),
      .log_source_i(log_source),
      .log_abort_i(log_abort),
      .log_info_i(log_info),
      .log_pop_o(log_pop),
      .log_overflow_clear_o(log_overflow_clear),
      .error_event_i(error_event),
      .overflow_event_i(overflow_event),
      .pass_done_i(pass_done),
      .abort_done_i(abort_done),
      .event_count_i(event_count),
      .read_bytes_i(read_bytes),
      .write_bytes_i(write_bytes),
      .access_time_i(access_time),
      .read_bursts_i(read_bursts),
      .write_bursts_i(write_bursts)
  );

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   draw_valid_o && !draw_ready_i |=> draw_valid_o && $stable(
      draw_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_release_valid_i |-> slots_used[slot_release_i]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ));

endmodule
