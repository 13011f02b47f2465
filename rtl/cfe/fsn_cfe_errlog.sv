module fsn_cfe_errlog
  import fsn_pkg::*;
#(
    parameter int unsigned SOURCES = ERR_SOURCES + 2,
    parameter int unsigned DEPTH = 16,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SOURCES-1:0] err_valid_i,
    input fsn_err_t [SOURCES-1:0] err_i,
    input logic pop_i,
    input logic overflow_clear_i,
    output logic empty_o,
    output logic overflow_o,
    output logic [CountWidth-1:0] count_o,
    output fsn_err_code_e head_code_o,
    output logic [3:0] head_source_o,
    output logic head_abort_o,
    output logic [ADDR_W-1:0] head_info_o,
    output logic error_event_o,
    output logic overflow_event_o
);

  typedef struct packed {
    fsn_err_code_e code;
    logic [3:0] source;
    logic abort;
    logic [ADDR_W-1:0] info;
  } entry_t;

  logic [SOURCES-1:0] pending_q;
  fsn_err_t [SOURCES-1:0] capture_q;
  logic [SOURCES-1:0] grant;
  logic [SOURCES-1:0] lost;
  logic overflow_q;

  logic push;
  logic push_ready;
  entry_t push_entry;
  logic out_valid;
  entry_t head;
  logic full;

  fsn_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i  (pending_q),
      .ready_i(1'b1),
      .hold_i (1'b0),
      .gnt_o  (grant)
  );

  // capture, one entry per source
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      capture_q <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (err_valid_i[s] && (!pending_q[s] || grant[s])) begin
          pending_q[s] <= 1'b1;
          capture_q[s] <= err_i[s];
        end else if (grant[s]) begin
          pending_q[s] <= 1'b0;
        end
      end
    end
  end

  assign lost = err_valid_i & pending_q & ~grant;

  // drain into the log
  always_comb begin
    push_entry = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) begin
        push_entry.code   = capture_q[s].code;
        push_entry.source = 4'(s);
        push_entry.abort  = capture_q[s].abort;
        push_entry.info   = capture_q[s].info;
      end
    end
  end

  assign push = |grant && !full;

  fsn_fifo #(
      .data_t(entry_t),
      .DEPTH (DEPTH)
  ) u_log (
      .clk_i,
      .rst_ni,
      .in_valid_i(push),
      .in_ready_o(push_ready),
      .in_data_i(push_entry),
      .out_valid_o(out_valid),
      .out_ready_i(pop_i),
      .out_data_o(head),
      .count_o(count_o),
      .full_o(full),
      .empty_o(empty_o)
  );

  // a full log or a busy capture register drops the entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else if (overflow_event_o) begin
      overflow_q <= 1'b1;
    end else if (overflow_clear_i) begin
      overflow_q <= 1'b0;
    end
  end

  assign overflow_event_o = (|grant && full) || (lost != '0);
  assign overflow_o = overflow_q;
  assign error_event_o = |err_valid_i;
  assign head_code_o = out_valid ? head.code : ERR_NONE;
  assign head_source_o = out_valid ? head.source : '0;
  assign head_abort_o = out_valid && head.abort;
  assign head_info_o = out_valid ? head.info : '0;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & ~pending_q) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> push_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> out_valid);

endmodule
