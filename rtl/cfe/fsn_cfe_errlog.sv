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

  localparam int unsigned IndexWidth = $clog2(DEPTH);
  localparam int unsigned RankWidth = $clog2(SOURCES + 1);

  logic [SOURCES-1:0] err_valid_q;
  fsn_err_t [SOURCES-1:0] err_q;
  entry_t [DEPTH-1:0] log_q;
  logic [IndexWidth-1:0] head_q;
  logic [IndexWidth-1:0] tail_q;
  logic [CountWidth-1:0] count_q;
  logic overflow_q;

  logic [CountWidth-1:0] space;
  logic [SOURCES-1:0] accept;
  logic [SOURCES-1:0][RankWidth-1:0] rank;
  logic [RankWidth-1:0] accepted;
  logic [DEPTH-1:0] write;
  entry_t [DEPTH-1:0] write_entry;
  logic out_valid;
  entry_t head;

  // Every report is registered before it enters, because the ports of the units give the
  // slot arithmetic no time in the cycle of the report.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
    end else begin
      err_valid_q <= err_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (err_valid_i[s]) begin
        err_q[s] <= err_i[s];
      end
    end
  end

  // free entries, counting the one that a read frees in the same cycle
  assign space = CountWidth'(DEPTH) - count_q + CountWidth'(pop_i);

  // errors of one cycle enter in source order, each at its rank among them
  always_comb begin
    logic [RankWidth-1:0] ahead;
    ahead = '0;
    for (int s = 0; s < SOURCES; s++) begin
      accept[s] = err_valid_q[s] && (CountWidth'(ahead) < space);
      rank[s] = ahead;
      ahead = ahead + RankWidth'(err_valid_q[s]);
    end
  end

  // At most one source matches an entry, so the entry takes the OR of the matching
  // sources rather than a priority chain over them. Only the enable waits for the space,
  // which a read of the log changes late in the cycle.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      logic [IndexWidth-1:0] offset;
      offset = IndexWidth'(e) - tail_q;
      write[e] = 1'b0;
      write_entry[e] = '0;
      for (int s = 0; s < SOURCES; s++) begin
        if (err_valid_q[s] && IndexWidth'(rank[s]) == offset) begin
          write[e] = write[e] || accept[s];
          write_entry[e] = write_entry[e] | entry_t'({err_q[s].code, 4'(s), err_q[s].abort, err_q[s].info});
        end
      end
    end
  end

  always_comb begin
    accepted = '0;
    for (int s = 0; s < SOURCES; s++) accepted = accepted + RankWidth'(accept[s]);
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (write[e]) begin
        log_q[e] <= write_entry[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + IndexWidth'(pop_i);
      tail_q  <= tail_q + IndexWidth'(accepted);
      count_q <= count_q + CountWidth'(accepted) - CountWidth'(pop_i);
    end
  end

  assign out_valid = (count_q != '0);
  assign head = log_q[head_q];
  assign empty_o = !out_valid;
  assign count_o = count_q;

  // an error that finds the log full is dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else if (overflow_event_o) begin
      overflow_q <= 1'b1;
    end else if (overflow_clear_i) begin
      overflow_q <= 1'b0;
    end
  end

  assign overflow_event_o = (err_valid_q & ~accept) != '0;
  assign overflow_o = overflow_q;
  assign error_event_o = |err_valid_q;
  assign head_code_o = out_valid ? head.code : ERR_NONE;
  assign head_source_o = out_valid ? head.source : '0;
  assign head_abort_o = out_valid && head.abort;
  assign head_info_o = out_valid ? head.info : '0;

  // a power of two lets the slot index wrap
  if ((1 << IndexWidth) != DEPTH) begin : g_depth_check
    $error("fsn_cfe_errlog: DEPTH must be a power of two");
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(DEPTH));
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_q == IndexWidth'(head_q + IndexWidth'(count_q)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> out_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) CountWidth'(accepted) <= space);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (err_valid_q & ~accept) != '0 |-> CountWidth'(accepted) == space);

endmodule
