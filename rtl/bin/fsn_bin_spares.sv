module fsn_bin_spares
  import fsn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic clear_i,
    input logic refill_i,
    input logic flush_i,
    input logic consume_i,

    output logic request_valid_o,
    output logic request_select_o,
    output fsn_pbm_op_e request_kind_o,
    input logic request_ready_i,
    input logic response_valid_i,
    input fsn_pbm_op_e response_kind_i,
    input logic [31:0] response_pointer_i,
    input logic response_fail_i,

    output logic have_o,
    output logic [31:0] segment_o,
    output logic failed_o,
    output logic owed_o
);

  logic [1:0][31:0] spare_q;
  logic [1:0] spare_count_q;
  logic failed_q;
  logic owed_q;
  logic hold_q;
  fsn_pbm_op_e held_q;
  logic refill;

  // up to two spare segments are kept ahead of need, one request at a time
  assign refill = refill_i && (spare_count_q != 2'd2) && !failed_q;
  assign request_select_o = hold_q || (!owed_q && (refill || flush_i));
  assign request_valid_o = !abort_i && request_select_o;
  assign request_kind_o = hold_q ? held_q : (flush_i ? PBM_FLUSH : PBM_SEGMENT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q   <= 1'b0;
      held_q   <= PBM_SEGMENT;
      owed_q   <= 1'b0;
      failed_q <= 1'b0;
    end else begin
      hold_q <= request_valid_o && !request_ready_i;
      held_q <= request_kind_o;
      if (request_valid_o && request_ready_i) begin
        owed_q <= 1'b1;
      end
      if (response_valid_i) begin
        owed_q <= 1'b0;
        if (response_kind_i == PBM_SEGMENT) begin
          failed_q <= response_fail_i;
        end
      end
      if (clear_i) begin
        failed_q <= 1'b0;
      end
    end
  end

  // spares, used oldest first
  assign have_o = (spare_count_q != '0);
  assign segment_o = spare_q[0];
  assign failed_o = failed_q;
  assign owed_o = owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    logic [1:0] spares;
    logic [1:0][31:0] spare;
    if (!rst_ni) begin
      spare_count_q <= '0;
      spare_q <= '0;
    end else if (clear_i) begin
      spare_count_q <= '0;
    end else begin
      spares = spare_count_q;
      spare  = spare_q;
      if (consume_i) begin
        spare[0] = spare[1];
        spares   = spares - 2'd1;
      end
      if (response_valid_i && response_kind_i == PBM_SEGMENT && !response_fail_i) begin
        spare[spares[0]] = response_pointer_i;
        spares = spares + 2'd1;
      end
      spare_q <= spare;
      spare_count_q <= spares;
    end
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   request_valid_o && !request_ready_i |=> request_valid_o || abort_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) consume_i |-> have_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_count_q <= 2'd2);
  assert property (@(posedge clk_i) disable iff (!rst_ni) response_valid_i |-> owed_q);

endmodule
