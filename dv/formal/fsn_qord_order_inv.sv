module fsn_qord_order_inv #(
    parameter int unsigned TAGS = 4,
    parameter int unsigned PLACE_W = 7,
    localparam int unsigned TagWidth = $clog2(TAGS),
    localparam int unsigned Places = 2 ** PLACE_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic reclaim_i,
    input logic idle_i,

    // shadow state of the checker
    input logic [TAGS-1:0] taken_i,
    input logic [TAGS-1:0] live_i,
    input logic [TAGS-1:0] sent_i,
    input logic [TAGS-1:0] back_i,
    input logic [TAGS-1:0][1:0] shadow_gen_i,
    input logic [TAGS-1:0][7:0] shadow_place_i,
    input logic [TAGS-1:0][TAGS-1:0] older_i,

    // tag table of the lane
    input logic [TAGS-1:0][2:0] state_i,
    input logic [TAGS-1:0][1:0] gen_i,
    input logic [TAGS-1:0] head_i,
    input logic [TAGS-1:0] late_i,
    input logic [TAGS-1:0][PLACE_W-1:0] place_i,
    input logic [TAGS-1:0][TagWidth-1:0] succ_i,
    input logic [Places-1:0] tail_valid_i,
    input logic [Places-1:0][TagWidth-1:0] tail_tag_i,

    // dispatch register
    input logic early_valid_i,
    input logic [TagWidth-1:0] early_tag_i,
    input logic [1:0] early_gen_i,

    // early stage queue, head first
    input logic [2:0] pend_count_i,
    input logic [2:0] pend_read_ptr_i,
    input logic [2:0] pend_write_ptr_i,
    input logic pend_head_valid_i,
    input logic [5:0] pend_late_i,
    input logic [5:0][TagWidth-1:0] pend_tag_i,

    // early tests on their way through the depth unit, and their answers
    input logic early_op_i,
    input logic early_rsp_i,
    input logic [2:0] answer_count_i,
    input logic answer_head_valid_i,
    input logic [2:0] answer_read_ptr_i,
    input logic [2:0] answer_write_ptr_i,

    // selected quads on their way to retirement, head first
    input logic select_locked_i,
    input logic select_valid_i,
    input logic [TagWidth-1:0] select_tag_i,
    input logic [1:0] read_count_i,
    input logic read_read_ptr_i,
    input logic read_write_ptr_i,
    input logic read_head_valid_i,
    input logic [2:0][TagWidth-1:0] read_tag_i,
    input logic [2:0] read_late_i,
    input logic [2:0][PLACE_W-1:0] read_place_i
);

  localparam logic [2:0] TagFree = 3'd0;
  localparam logic [2:0] TagAlloc = 3'd1;
  localparam logic [2:0] TagWait = 3'd2;
  localparam logic [2:0] TagBack = 3'd3;
  localparam logic [2:0] TagIssued = 3'd4;

  // tag states against the shadow
  logic state_ok;
  logic gen_ok;
  logic sent_ok;
  logic early_ok;

  always_comb begin
    state_ok = 1'b1;
    gen_ok   = (gen_i == shadow_gen_i);
    sent_ok  = 1'b1;
    for (int t = 0; t < TAGS; t++) begin
      if (state_i[t] > TagIssued) state_ok = 1'b0;
      if (taken_i[t] != (state_i[t] == TagAlloc)) state_ok = 1'b0;
      if (live_i[t] != (state_i[t] inside {TagWait, TagBack, TagIssued})) state_ok = 1'b0;
      if (back_i[t] != (state_i[t] inside {TagBack, TagIssued})) state_ok = 1'b0;
      if (sent_i[t] && !live_i[t]) sent_ok = 1'b0;
      if (live_i[t] && (sent_i[t] == (early_valid_i && (early_tag_i == TagWidth'(t))))) begin
        sent_ok = 1'b0;
      end
    end
  end

  assign early_ok = !early_valid_i || ((state_i[early_tag_i] == TagWait) &&
                                       (early_gen_i == gen_i[early_tag_i]));

  // chains against the age order of the shadow
  logic chain_ok;
  logic oldest;

  always_comb begin
    chain_ok = 1'b1;
    oldest   = 1'b1;
    for (int t = 0; t < TAGS; t++) begin
      if (live_i[t]) begin
        if (shadow_place_i[t] != 8'(place_i[t])) chain_ok = 1'b0;
        if (older_i[t][t]) chain_ok = 1'b0;
        if (!tail_valid_i[place_i[t]]) chain_ok = 1'b0;
        if (state_i[t] == TagIssued && !head_i[t]) chain_ok = 1'b0;
      end
      if (!live_i[t] && head_i[t]) chain_ok = 1'b0;
      for (int u = 0; u < TAGS; u++) begin
        if (live_i[t] && live_i[u] && (u != t) && (place_i[u] == place_i[t])) begin
          // one of each pair is older, and the head is the oldest
          if (older_i[u][t] == older_i[t][u]) chain_ok = 1'b0;
          if (head_i[t] && older_i[u][t]) chain_ok = 1'b0;
          // the tail is the youngest
          if ((tail_tag_i[place_i[t]] == TagWidth'(t)) && older_i[t][u]) chain_ok = 1'b0;
          for (int w = 0; w < TAGS; w++) begin
            if (live_i[w] && (w != t) && (w != u) && (place_i[w] == place_i[t]) &&
                older_i[u][t] && older_i[t][w] && !older_i[u][w]) begin
              chain_ok = 1'b0;
            end
          end
        end
      end
      // the successor is the next younger quad at the place
      if (live_i[t] && (tail_tag_i[place_i[t]] != TagWidth'(t))) begin
        if (!live_i[succ_i[t]] || (place_i[succ_i[t]] != place_i[t]) || !older_i[t][succ_i[t]]) begin
          chain_ok = 1'b0;
        end
        for (int w = 0; w < TAGS; w++) begin
          if (live_i[w] && (place_i[w] == place_i[t]) && older_i[t][w] &&
              older_i[w][succ_i[t]]) begin
            chain_ok = 1'b0;
          end
        end
      end
      // a live quad with no older quad at its place is the head
      if (live_i[t]) begin
        oldest = 1'b1;
        for (int u = 0; u < TAGS; u++) begin
          if (live_i[u] && (u != t) && (place_i[u] == place_i[t]) && older_i[u][t]) oldest = 1'b0;
        end
        if (oldest != head_i[t]) chain_ok = 1'b0;
      end
    end
  end

  logic tail_ok;

  always_comb begin
    tail_ok = 1'b1;
    for (int p = 0; p < Places; p++) begin
      if (tail_valid_i[p] && (!live_i[tail_tag_i[p]] ||
                              (place_i[tail_tag_i[p]] != PLACE_W'(p)))) begin
        tail_ok = 1'b0;
      end
    end
  end

  // An abort drains the queues without retiring their quads, and their tags wait for the
  // reclaim, so the queues hold fewer tags than the table from the abort to the reclaim.
  logic abort_q;
  logic aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q   <= 1'b0;
      aborted_q <= 1'b0;
    end else begin
      abort_q <= abort_i;
      if (reclaim_i || (idle_i && !abort_i)) begin
        aborted_q <= 1'b0;
      end else if (abort_i) begin
        aborted_q <= 1'b1;
      end
    end
  end

  // the checker's assumption that abort is held until the lane is idle, in the same clock
  always_comb begin
    if (rst_ni) begin
      assume (!(abort_q && !idle_i) || abort_i);
    end
  end

  // queues: counts and pointers agree, and every tag in them is in the state that they imply
  logic pend_ok;
  logic read_ok;
  int unsigned pend_alloc;
  int unsigned read_issued;
  int unsigned alloc_tags;
  int unsigned issued_tags;

  always_comb begin
    pend_ok = (pend_count_i <= 3'd6) && (pend_head_valid_i == (pend_count_i != '0)) &&
        (pend_read_ptr_i < 3'd5) && (pend_write_ptr_i < 3'd5) &&
        (((pend_count_i <= 3'd1) && (pend_write_ptr_i == pend_read_ptr_i)) ||
         ((pend_count_i > 3'd1) &&
          (32'(pend_write_ptr_i) == (32'(pend_read_ptr_i) + 32'(pend_count_i) - 1) % 5)));
    pend_alloc = 0;
    for (int k = 0; k < 6; k++) begin
      if ((k < int'(pend_count_i)) && pend_late_i[k]) begin
        pend_alloc++;
        if (state_i[pend_tag_i[k]] != TagAlloc) pend_ok = 1'b0;
        for (int j = 0; j < k; j++) begin
          if (pend_late_i[j] && (pend_tag_i[j] == pend_tag_i[k])) pend_ok = 1'b0;
        end
      end
    end
    alloc_tags  = 0;
    issued_tags = 0;
    for (int t = 0; t < TAGS; t++) begin
      if (state_i[t] == TagAlloc) alloc_tags++;
      if (state_i[t] == TagIssued) issued_tags++;
    end
    if ((pend_alloc != alloc_tags) && !(abort_i || aborted_q)) pend_ok = 1'b0;
    if ((answer_count_i > 3'd6) || (answer_head_valid_i != (answer_count_i != '0)) ||
        (answer_read_ptr_i >= 3'd5) || (answer_write_ptr_i >= 3'd5) ||
        ((answer_count_i <= 3'd1) && (answer_write_ptr_i != answer_read_ptr_i)) ||
        ((answer_count_i > 3'd1) && (32'(answer_write_ptr_i) !=
                                     (32'(answer_read_ptr_i) + 32'(answer_count_i) - 1) % 5))) begin
      pend_ok = 1'b0;
    end
    if (32'(pend_count_i) != 32'(answer_count_i) + 32'(early_op_i) + 32'(early_rsp_i)) begin
      pend_ok = 1'b0;
    end
    if (pend_alloc > alloc_tags) pend_ok = 1'b0;

    read_ok = (read_count_i <= 2'd3) && (read_head_valid_i == (read_count_i != '0)) &&
        (((read_count_i <= 2'd1) && (read_write_ptr_i == read_read_ptr_i)) ||
         ((read_count_i > 2'd1) &&
          (32'(read_write_ptr_i) == (32'(read_read_ptr_i) + 32'(read_count_i) - 1) % 2)));
    read_issued = 32'(select_valid_i);
    if (select_locked_i) read_ok = 1'b0;
    if (select_valid_i && (state_i[select_tag_i] != TagIssued)) read_ok = 1'b0;
    for (int k = 0; k < 3; k++) begin
      if (k < int'(read_count_i)) begin
        read_issued++;
        if (state_i[read_tag_i[k]] != TagIssued) read_ok = 1'b0;
        if (late_i[read_tag_i[k]] != read_late_i[k]) read_ok = 1'b0;
        if (place_i[read_tag_i[k]] != read_place_i[k]) read_ok = 1'b0;
        if (select_valid_i && (select_tag_i == read_tag_i[k])) read_ok = 1'b0;
        for (int j = 0; j < k; j++) begin
          if (read_tag_i[j] == read_tag_i[k]) read_ok = 1'b0;
        end
      end
    end
    if ((read_issued != issued_tags) && !(abort_i || aborted_q)) read_ok = 1'b0;
    if (read_issued > issued_tags) read_ok = 1'b0;
  end

  // Immediate assertions hold in the clock where they are evaluated, so the induction step
  // assumes them on the state it starts from.
  always_comb begin
    if (rst_ni) begin
      assert (!aborted_q || abort_q);
      assert (state_ok);
      assert (gen_ok);
      assert (sent_ok);
      assert (early_ok);
      assert (chain_ok);
      assert (tail_ok);
      assert (pend_ok);
      assert (read_ok);
    end
  end

endmodule
