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

  entry_t [DEPTH-1:0] log_q;
  logic [IndexWidth-1:0] head_q;
  logic [CountWidth-1:0] count_q;
  logic overflow_q;

  logic [CountWidth-1:0] space;
  logic [SOURCES-1:0] accept;
  logic [SOURCES-1:0][IndexWidth-1:0] slot;
  logic [RankWidth-1:0] accepted;
  logic out_valid;
  entry_t head;

  // free entries, counting the one that a read frees in the same cycle
  assign space = CountWidth'(DEPTH) - count_q + CountWidth'(pop_i);

  // errors of one cycle enter in source order, each at its rank among them
  always_comb begin
    logic [RankWidth-1:0] ahead;
    ahead = '0;
    for (int s = 0; s < SOURCES; s++) begin
      accept[s] = err_valid_i[s] && (CountWidth'(ahead) < space);
      slot[s] = IndexWidth'(head_q + IndexWidth'(count_q) + IndexWidth'(ahead));
      ahead = ahead + RankWidth'(err_valid_i[s]);
    end
  end

  always_comb begin
    accepted = '0;
    for (int s = 0; s < SOURCES; s++) accepted = accepted + RankWidth'(accept[s]);
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (accept[s]) begin
        log_q[slot[s]] <= '{
            code: err_i[s].code,
            source: 4'(s),
            abort: err_i[s].abort,
            info: err_i[s].info
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + IndexWidth'(pop_i);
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

  assign overflow_event_o = (err_valid_i & ~accept) != '0;
  assign overflow_o = overflow_q;
  assign error_event_o = |err_valid_i;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> out_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) CountWidth'(accepted) <= space);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (err_valid_i & ~accept) != '0 |-> CountWidth'(accepted) == space);

endmodule
