module fsn_qord_tags
  import fsn_pkg::*;
  import fsn_qord_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    localparam int unsigned LaneTags = CFG.tags / CFG.lanes,
    localparam int unsigned LocalWidth = $clog2(LaneTags),
    localparam int unsigned TileW = $clog2(CFG.tile_size),
    localparam int unsigned PosWidth = 2 * (TileW - 1) - $clog2(CFG.lanes)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tick_i,
    input logic reclaim_i,

    // late quad at the early stage
    input logic alloc_i,
    input logic [LocalWidth-1:0] alloc_tag_i,
    input logic alloc_buffer_i,
    input logic [PosWidth-1:0] alloc_pos_i,
    output logic alloc_pending_o,

    // quad that joins its position's chain
    input logic link_i,
    input logic [LocalWidth-1:0] link_tag_i,
    input logic link_late_i,
    input logic link_buffer_i,
    input logic [PosWidth-1:0] link_pos_i,

    // dispatch handshake reported by the barycentric unit
    input logic sent_i,
    input logic [LocalWidth-1:0] sent_tag_i,
    input logic [TAG_GEN_W-1:0] sent_gen_i,

    input logic select_i,
    input logic [LocalWidth-1:0] select_tag_i,
    input logic ret_i,
    input logic [LocalWidth-1:0] ret_tag_i,

    // retirement of the oldest quad of a position
    input logic issue_i,
    input logic [LocalWidth-1:0] issue_tag_i,
    input logic issue_late_i,
    input logic issue_buffer_i,
    input logic [PosWidth-1:0] issue_pos_i,

    output tag_state_e [LaneTags-1:0] state_o,
    output logic [LaneTags-1:0][TAG_GEN_W-1:0] gen_o,
    output logic [LaneTags-1:0] late_o,
    output logic [LaneTags-1:0] buffer_o,
    output logic [LaneTags-1:0][PosWidth-1:0] pos_o,
    output logic [LaneTags-1:0] ready_o,
    output logic lost_o
);

  localparam int unsigned Positions = 2 ** PosWidth;
  localparam int unsigned AgeLost = 5;

  typedef logic [LocalWidth-1:0] local_t;
  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [LocalWidth:0] count_t;

  typedef struct packed {
    logic   valid;
    local_t tag;
  } tail_t;

  tag_state_e [LaneTags-1:0] state_q;
  logic [LaneTags-1:0][TAG_GEN_W-1:0] gen_q;
  logic [LaneTags-1:0] head_q;
  logic [LaneTags-1:0] late_q;
  logic [LaneTags-1:0] buffer_q;
  pos_t [LaneTags-1:0] pos_q;
  local_t [LaneTags-1:0] succ_q;
  logic [LaneTags-1:0] sent_q;
  logic [LaneTags-1:0][2:0] age_q;
  tail_t [1:0][Positions-1:0] tail_q;
  count_t [1:0][Positions-1:0] pending_q;

  logic [LaneTags-1:0] free_vec;
  logic [LaneTags-1:0] lost_vec;
  logic issue_last;
  tail_t link_tail;
  logic pending_inc;
  logic pending_dec;
  logic sent_apply;

  for (genvar t = 0; t < LaneTags; t++) begin : g_vec
    assign free_vec[t] = (state_q[t] == TAG_FREE);
    assign ready_o[t]  = (state_q[t] == TAG_BACK) && head_q[t];
    assign lost_vec[t] = (state_q[t] == TAG_WAIT) && sent_q[t] && (age_q[t] >= 3'(AgeLost));
  end

  assign lost_o = |lost_vec;
  assign state_o = state_q;
  assign gen_o = gen_q;
  assign late_o = late_q;
  assign buffer_o = buffer_q;
  assign pos_o = pos_q;

  // A report names the tag with its generation, and a stale one, for a quad whose tag was freed
  // or reclaimed since, finds another generation or state and is ignored. It never changes the
  // state, so a return that overtakes it is kept.
  assign sent_apply = sent_i && (state_q[sent_tag_i] == TAG_WAIT) && !sent_q[sent_tag_i] &&
      (gen_q[sent_tag_i] == sent_gen_i);

  // late quads still pending at a position
  assign alloc_pending_o = (pending_q[alloc_buffer_i][alloc_pos_i] != '0);
  assign pending_inc = alloc_i;
  assign pending_dec = issue_i && issue_late_i;

  assign issue_last = tail_q[issue_buffer_i][issue_pos_i].valid &&
      (tail_q[issue_buffer_i][issue_pos_i].tag == issue_tag_i);

  // a retirement that empties the position in this cycle hands it over at once
  always_comb begin
    link_tail = tail_q[link_buffer_i][link_pos_i];
    if (issue_i && issue_last && (issue_buffer_i == link_buffer_i) &&
        (issue_pos_i == link_pos_i)) begin
      link_tail.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: TAG_FREE};
      gen_q <= '0;
      head_q <= '0;
      late_q <= '0;
      sent_q <= '0;
      age_q <= '0;
      tail_q <= '0;
      pending_q <= '0;
    end else if (reclaim_i) begin
      // every live tag moves to a new generation, so its late return reads as unknown
      for (int t = 0; t < LaneTags; t++) begin
        if (state_q[t] != TAG_FREE) begin
          state_q[t] <= TAG_FREE;
          gen_q[t]   <= gen_q[t] + 1'b1;
        end
      end
      head_q <= '0;
      tail_q <= '0;
      pending_q <= '0;
    end else begin
      for (int t = 0; t < LaneTags; t++) begin
        if (tick_i && (state_q[t] == TAG_WAIT) && sent_q[t] && (age_q[t] != '1)) begin
          age_q[t] <= age_q[t] + 1'b1;
        end
      end

      // the age starts at the dispatch handshake
      if (sent_apply) begin
        sent_q[sent_tag_i] <= 1'b1;
        age_q[sent_tag_i]  <= '0;
      end

      if (select_i) begin
        state_q[select_tag_i] <= TAG_ISSUED;
      end

      if (ret_i) begin
        state_q[ret_tag_i] <= TAG_BACK;
      end

      // a culled quad was never seen by the shader, so it leaves with its generation
      if (link_i) begin
        state_q[link_tag_i] <= TAG_WAIT;
        late_q[link_tag_i]  <= link_late_i;
        sent_q[link_tag_i]  <= 1'b0;
        age_q[link_tag_i]   <= '0;
      end

      if (pending_dec) begin
        pending_q[issue_buffer_i][issue_pos_i] <= pending_q[issue_buffer_i][issue_pos_i] - 1'b1;
      end
      if (pending_inc) begin
        pending_q[alloc_buffer_i][alloc_pos_i] <= pending_q[alloc_buffer_i][alloc_pos_i] + 1'b1;
      end
      if (pending_inc && pending_dec && (alloc_buffer_i == issue_buffer_i) &&
          (alloc_pos_i == issue_pos_i)) begin
        pending_q[issue_buffer_i][issue_pos_i] <= pending_q[issue_buffer_i][issue_pos_i];
      end

      if (issue_i) begin
        state_q[issue_tag_i] <= TAG_FREE;
        gen_q[issue_tag_i]   <= gen_q[issue_tag_i] + 1'b1;
        head_q[issue_tag_i]  <= 1'b0;
        if (issue_last) begin
          tail_q[issue_buffer_i][issue_pos_i].valid <= 1'b0;
        end else begin
          head_q[succ_q[issue_tag_i]] <= 1'b1;
        end
      end

      if (alloc_i) begin
        state_q[alloc_tag_i] <= TAG_ALLOC;
      end

      if (link_i) begin
        head_q[link_tag_i] <= !link_tail.valid;
        tail_q[link_buffer_i][link_pos_i] <= '{valid: 1'b1, tag: link_tag_i};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_i) begin
      buffer_q[link_tag_i] <= link_buffer_i;
      pos_q[link_tag_i] <= link_pos_i;
      if (link_tail.valid) begin
        succ_q[link_tail.tag] <= link_tag_i;
      end
    end
  end

  // at most one oldest quad per position, and a free tag sits in no chain
  function automatic logic heads_unique();
    for (int a = 0; a < LaneTags; a++) begin
      for (int b = a + 1; b < LaneTags; b++) begin
        if ((state_q[a] != TAG_FREE) && (state_q[b] != TAG_FREE) && head_q[a] && head_q[b] &&
            (buffer_q[a] == buffer_q[b]) && (pos_q[a] == pos_q[b])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) heads_unique());
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_vec & head_q) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   link_i |-> state_q[link_tag_i] == (link_late_i ? TAG_ALLOC : TAG_FREE));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(sent_apply && link_i && (sent_tag_i == link_tag_i)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   select_i |-> state_q[select_tag_i] == TAG_BACK && head_q[select_tag_i]);

endmodule
