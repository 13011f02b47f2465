module fsn_qord_order_check #(
    parameter int unsigned TAGS = 4,
    parameter int unsigned PLACE_W = 8,
    parameter int unsigned PROGRESS_BOUND = 4,
    parameter int unsigned RET_IDX_W = $clog2(TAGS),
    parameter bit HONEST_SHADER = 1'b1,
    parameter bit PROGRESS = 1'b0,
    localparam int unsigned TagWidth = $clog2(TAGS),
    localparam int unsigned WaitWidth = $clog2(PROGRESS_BOUND + 2) + 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic idle_i,
    input logic take_i,
    input logic [TagWidth-1:0] take_tag_i,
    input logic link_i,
    input logic link_late_i,
    input logic [TagWidth-1:0] link_tag_i,
    input logic [PLACE_W-1:0] link_place_i,
    input logic [1:0] link_gen_i,
    input logic send_i,
    input logic [TagWidth-1:0] send_tag_i,
    input logic [1:0] send_gen_i,
    input logic ret_valid_i,
    input logic [RET_IDX_W-1:0] ret_idx_i,
    input logic [1:0] ret_gen_i,
    input logic back_i,
    input logic [TagWidth-1:0] back_tag_i,
    input logic step_i,
    input logic [TagWidth-1:0] step_tag_i,
    input logic reclaim_i,
    input logic flow_i,

    // tag model, for the invariants of the induction proof
    output logic [TAGS-1:0] taken_o,
    output logic [TAGS-1:0] live_o,
    output logic [TAGS-1:0] sent_o,
    output logic [TAGS-1:0] back_o,
    output logic [TAGS-1:0][1:0] gen_o,
    output logic [TAGS-1:0][PLACE_W-1:0] place_o,
    output logic [TAGS-1:0][TAGS-1:0] older_o
);

  // tag model
  logic [TAGS-1:0] taken_q;
  logic [TAGS-1:0] live_q;
  logic [TAGS-1:0] sent_q;
  logic [TAGS-1:0] back_q;
  logic [TAGS-1:0][1:0] gen_q;
  logic [TAGS-1:0][PLACE_W-1:0] place_q;
  logic [TAGS-1:0][TAGS-1:0] older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      live_q  <= '0;
      sent_q  <= '0;
      back_q  <= '0;
      gen_q   <= '0;
      place_q <= '0;
      older_q <= '0;
    end else if (reclaim_i) begin
      for (int t = 0; t < TAGS; t++) begin
        if (taken_q[t] || live_q[t]) begin
          gen_q[t] <= gen_q[t] + 2'd1;
        end
      end
      taken_q <= '0;
      live_q  <= '0;
      sent_q  <= '0;
      back_q  <= '0;
    end else begin
      if (take_i) begin
        taken_q[take_tag_i] <= 1'b1;
      end
      if (send_i) begin
        sent_q[send_tag_i] <= 1'b1;
      end
      if (back_i) begin
        back_q[back_tag_i] <= 1'b1;
      end
      if (step_i) begin
        live_q[step_tag_i] <= 1'b0;
        sent_q[step_tag_i] <= 1'b0;
        back_q[step_tag_i] <= 1'b0;
        gen_q[step_tag_i]  <= gen_q[step_tag_i] + 2'd1;
      end
      if (link_i) begin
        taken_q[link_tag_i] <= 1'b0;
        live_q[link_tag_i]  <= 1'b1;
        place_q[link_tag_i] <= link_place_i;
        for (int u = 0; u < TAGS; u++) begin
          older_q[u][link_tag_i] <= live_q[u] && !(step_i && (step_tag_i == TagWidth'(u)));
          older_q[link_tag_i][u] <= 1'b0;
        end
      end
    end
  end

  assign taken_o = taken_q;
  assign live_o  = live_q;
  assign sent_o  = sent_q;
  assign back_o  = back_q;
  assign gen_o   = gen_q;
  assign place_o = place_q;
  assign older_o = older_q;

  // live quads older than the retiring one at its place
  logic [TAGS-1:0] elders;

  always_comb begin
    for (int u = 0; u < TAGS; u++) begin
      elders[u] = live_q[u] && (TagWidth'(u) != step_tag_i) &&
          (place_q[u] == place_q[step_tag_i]) && older_q[u][step_tag_i];
    end
  end

  // clocks that a returned quad waits while it is the oldest at its place
  // Only clocks in which no consumer holds back an output of the lane and no abort runs are
  // counted, so that a stall downstream does not count against the lane.
  logic [TAGS-1:0] due;
  logic [TAGS-1:0][WaitWidth-1:0] wait_q;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      due[t] = live_q[t] && back_q[t];
      for (int u = 0; u < TAGS; u++) begin
        if (live_q[u] && (u != t) && (place_q[u] == place_q[t]) && older_q[u][t]) begin
          due[t] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (due[t] && !reclaim_i && !(step_i && step_tag_i == TagWidth'(t))) begin
          if (flow_i && (wait_q[t] != '1)) begin
            wait_q[t] <= wait_q[t] + 1'b1;
          end
        end else begin
          wait_q[t] <= '0;
        end
      end
    end
  end

`ifdef FSN_QORD_PROGRESS
  localparam bit CheckProgress = 1'b1;
`else
  localparam bit CheckProgress = PROGRESS;
`endif

  // properties
  logic order_ok;
  logic progress_ok;
  logic take_ok;
  logic link_ok;
  logic send_ok;
  logic back_ok;
  logic step_ok;
  logic generation_ok;
  logic drained_ok;

  assign order_ok = !step_i || (elders == '0);
  assign take_ok = !take_i || !(taken_q[take_tag_i] || live_q[take_tag_i]);
  assign link_ok = !link_i || (!live_q[link_tag_i] && (taken_q[link_tag_i] == link_late_i));
  assign send_ok = !send_i || (live_q[send_tag_i] && !sent_q[send_tag_i] &&
      (send_gen_i == gen_q[send_tag_i]));
  assign back_ok = !back_i || (live_q[back_tag_i] && sent_q[back_tag_i] && !back_q[back_tag_i]);
  assign step_ok = !step_i || (live_q[step_tag_i] && back_q[step_tag_i]);
  assign generation_ok = !link_i || (link_gen_i == gen_q[link_tag_i]);
  assign drained_ok = !idle_i || ((live_q == '0) && (taken_q == '0));
  always_comb begin
    progress_ok = 1'b1;
    for (int t = 0; t < TAGS; t++) begin
      if (wait_q[t] > WaitWidth'(PROGRESS_BOUND)) progress_ok = 1'b0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) back_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) generation_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) drained_ok);
`ifdef FSN_QORD_PROGRESS
  assert property (@(posedge clk_i) disable iff (!rst_ni) progress_ok);
`endif

  // legal environment
  logic abort_q;
  logic abort_held;
  logic honest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_i;
    end
  end

  assign abort_held = !(abort_q && !idle_i) || abort_i;
  assign honest = !ret_valid_i || ((32'(ret_idx_i) < TAGS) &&
      live_q[TagWidth'(ret_idx_i)] && sent_q[TagWidth'(ret_idx_i)] &&
      !back_q[TagWidth'(ret_idx_i)] && (ret_gen_i == gen_q[TagWidth'(ret_idx_i)]));

  // A shader that spoofs tags is allowed where the lane must drop them itself, and back_ok then
  // checks that it does.
  assume property (@(posedge clk_i) disable iff (!rst_ni) abort_held);
  if (HONEST_SHADER) begin : g_honest
    assume property (@(posedge clk_i) disable iff (!rst_ni) honest);
  end

`ifdef FORMAL
  // one clock of reset, then none
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end
`else
  // the same properties as the simulator takes them
  property p_oldest_retires;
    @(posedge clk_i) disable iff (!rst_ni) step_i |-> elders == '0;
  endproperty
  property p_take_free;
    @(posedge clk_i) disable iff (!rst_ni) take_i |-> !taken_q[take_tag_i] && !live_q[take_tag_i];
  endproperty
  property p_link_owner;
    @(posedge clk_i) disable iff (!rst_ni)
    link_i |-> !live_q[link_tag_i] && taken_q[link_tag_i] == link_late_i;
  endproperty
  property p_send_once;
    @(posedge clk_i) disable iff (!rst_ni)
    send_i |-> live_q[send_tag_i] && !sent_q[send_tag_i] && send_gen_i == gen_q[send_tag_i];
  endproperty
  property p_back_once;
    @(posedge clk_i) disable iff (!rst_ni)
    back_i |-> live_q[back_tag_i] && sent_q[back_tag_i] && !back_q[back_tag_i];
  endproperty
  property p_retire_once;
    @(posedge clk_i) disable iff (!rst_ni) step_i |-> live_q[step_tag_i] && back_q[step_tag_i];
  endproperty
  property p_link_generation;
    @(posedge clk_i) disable iff (!rst_ni) link_i |-> link_gen_i == gen_q[link_tag_i];
  endproperty
  property p_idle_drained;
    @(posedge clk_i) disable iff (!rst_ni) idle_i |-> live_q == '0 && taken_q == '0;
  endproperty

  a_oldest_retires :
  assert property (p_oldest_retires);
  a_take_free :
  assert property (p_take_free);
  a_link_owner :
  assert property (p_link_owner);
  a_send_once :
  assert property (p_send_once);
  a_back_once :
  assert property (p_back_once);
  a_retire_once :
  assert property (p_retire_once);
  a_link_generation :
  assert property (p_link_generation);
  a_idle_drained :
  assert property (p_idle_drained);
  if (CheckProgress) begin : g_progress
    a_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni) due != '0 |-> progress_ok);
  end
`endif

endmodule
