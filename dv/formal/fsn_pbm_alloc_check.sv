module fsn_pbm_alloc_check
  import fsn_pkg::*;
#(
    parameter int unsigned CHUNKS = 8,
    localparam int unsigned IndexWidth = $clog2(CHUNKS)
) (
    input logic clk_i,
    input logic rst_ni,
    input fsn_phase_e phase_i,
    input logic release_i,
    input logic abort_i,
    input logic idle_i,
    input logic [CHUNK_W-1:0] pool_chunks_i,
    input logic req_valid_i,
    input fsn_pbm_op_e req_kind_i,
    input addr_t pool_base_i,
    input logic rsp_valid_i,
    input fsn_pbm_rsp_t rsp_i,
    input logic wr_fire_i,
    input fsn_mem_req_t wr_req_i,
    input logic wr_rsp_valid_i,
    input logic decide_fail_i,
    input logic decide_first_i,
    input logic [4:0] pushes_i,
    input logic [255:0] alloc_state_i
);

  localparam logic [1:0] OwnerNone = 2'd0;
  localparam logic [1:0] OwnerBlock = 2'd1;
  localparam logic [1:0] OwnerSegment = 2'd2;
  localparam int unsigned ChunkSegments = CHUNK_BYTES / 64;
  localparam int unsigned MinBlockUnits = 13;

  // pool restart, seen from the control inputs alone
  // binning that resumes after a partial render keeps the pool of the release
  fsn_phase_e phase_q;
  logic start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PHASE_IDLE;
    end else begin
      phase_q <= phase_i;
    end
  end
  assign start = release_i ||
      ((phase_i == PHASE_BIN) && (phase_q != PHASE_BIN) && (phase_q != PHASE_PARTIAL));

  // response decode
  logic is_triangle;
  logic is_segment;
  logic grant;
  logic refused;
  logic [23:0] chunk;
  logic [IndexWidth-1:0] slot;
  logic chunk_in_model;
  logic [5:0] segment_index;

  assign is_triangle = rsp_valid_i && (rsp_i.kind == PBM_TRIANGLE);
  assign is_segment = rsp_valid_i && (rsp_i.kind == PBM_SEGMENT);
  assign grant = (is_triangle || is_segment) && !rsp_i.fail;
  assign chunk = rsp_i.pointer[31:8];
  assign slot = IndexWidth'(chunk);
  assign chunk_in_model = (chunk < 24'(CHUNKS));
  assign segment_index = rsp_i.pointer[7:2];

  // ownership model
  logic [5:0] writes_owed_q;
  logic [CHUNKS-1:0][1:0] owner_q;
  logic [IndexWidth:0] handed_q;
  logic block_has_q;
  logic [IndexWidth-1:0] block_chunk_q;
  logic [31:0] block_pointer_q;
  logic [4:0] block_index_q;
  logic segment_has_q;
  logic [IndexWidth-1:0] segment_chunk_q;
  logic [6:0] segment_next_q;
  logic failed_q;
  logic abort_q;
  logic admitted_q;
  logic [1:0] stream;
  logic fresh;
  logic [IndexWidth:0] handed_after;
  logic segment_room;

  assign stream = is_triangle ? OwnerBlock : OwnerSegment;
  assign fresh = chunk_in_model && (owner_q[slot] == OwnerNone);
  assign handed_after = handed_q + (IndexWidth + 1)'(grant && fresh);
  assign segment_room = segment_has_q && (segment_next_q != 7'(ChunkSegments));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
      handed_q <= '0;
      block_has_q <= 1'b0;
      block_chunk_q <= '0;
      block_pointer_q <= '0;
      block_index_q <= '0;
      segment_has_q <= 1'b0;
      segment_chunk_q <= '0;
      segment_next_q <= '0;
      failed_q <= 1'b0;
      abort_q <= 1'b0;
      admitted_q <= 1'b0;
    end else begin
      abort_q <= abort_i;
      if (start) begin
        owner_q <= '0;
        handed_q <= '0;
        block_has_q <= 1'b0;
        segment_has_q <= 1'b0;
        failed_q <= 1'b0;
        admitted_q <= 1'b0;
      end else if (grant && chunk_in_model) begin
        admitted_q <= admitted_q || is_triangle;
        owner_q[slot] <= stream;
        handed_q <= handed_after;
        if (is_triangle) begin
          block_has_q <= 1'b1;
          block_chunk_q <= slot;
          block_pointer_q <= rsp_i.pointer;
          block_index_q <= rsp_i.index;
        end else begin
          segment_has_q   <= 1'b1;
          segment_chunk_q <= slot;
          segment_next_q  <= 7'(segment_index) + 7'd1;
        end
      end else if ((is_triangle || is_segment) && rsp_i.fail && !abort_q) begin
        failed_q <= 1'b1;
      end
    end
  end

  // failing decision, for the state comparison one clock later
  logic decide_fail_q;
  logic [255:0] alloc_state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_fail_q <= 1'b0;
    end else begin
      decide_fail_q <= decide_fail_i && !abort_i && !start;
    end
  end

  always_ff @(posedge clk_i) begin
    alloc_state_q <= alloc_state_i;
  end

  // write range
  addr_t write_offset;
  logic [27:0] write_chunk;
  logic [IndexWidth-1:0] write_slot;
  logic [12:0] write_end;

  assign write_offset = wr_req_i.addr - pool_base_i;
  assign write_chunk = write_offset[39:12];
  assign write_slot = IndexWidth'(write_chunk);
  assign write_end = {1'b0, write_offset[11:0]} + 13'({wr_req_i.len, 4'd0}) + 13'd16;

  // properties
  logic inside_ok;
  logic exclusive_ok;
  logic order_ok;
  logic once_ok;
  logic segment_order_ok;
  logic block_order_ok;
  logic sticky_ok;
  logic segment_exact_ok;
  logic spare_ok;
  logic triangle_ok;
  logic abort_ok;
  logic unchanged_ok;
  logic quiet_ok;
  logic write_ok;
  logic first_ok;
  logic restart_ok;
  logic record_ok;
  logic flush_ok;

  assign inside_ok = !grant || (chunk_in_model && (28'(chunk) < pool_chunks_i));
  assign exclusive_ok = !grant || !chunk_in_model ||
      (owner_q[slot] == OwnerNone) || (owner_q[slot] == stream);
  assign order_ok = !grant || !fresh || ((IndexWidth + 1)'(slot) == handed_q);
  assign once_ok = !grant || fresh || !chunk_in_model ||
      ((owner_q[slot] == stream) &&
       (is_triangle ? (block_has_q && block_chunk_q == slot) :
                      (segment_has_q && segment_chunk_q == slot)));
  assign segment_order_ok = !(grant && is_segment) || ((rsp_i.pointer[1:0] == 2'd0) &&
      (fresh ? (segment_index == '0) : (7'(segment_index) == segment_next_q)));
  assign block_order_ok = !(grant && is_triangle) || fresh || !block_has_q ||
      ((rsp_i.pointer == block_pointer_q) && (rsp_i.index == block_index_q + 5'd1)) ||
      ((rsp_i.pointer >= block_pointer_q + MinBlockUnits) && (rsp_i.index == '0));
  assign sticky_ok = !((is_triangle || is_segment) && failed_q) || rsp_i.fail;
  assign segment_exact_ok = !is_segment || abort_q ||
      (rsp_i.fail == (failed_q || !(segment_room || (28'(handed_q) < pool_chunks_i))));
  assign spare_ok = !(grant && is_triangle) || segment_room || (28'(handed_after) < pool_chunks_i);
  assign triangle_ok = !is_triangle || abort_q || failed_q || !rsp_i.fail ||
      !((28'(handed_q) + 28'd2 <= pool_chunks_i) ||
        (segment_room && (28'(handed_q) + 28'd1 <= pool_chunks_i)));
  assign abort_ok = !((is_triangle || is_segment) && abort_q) || rsp_i.fail;
  assign unchanged_ok = !decide_fail_q || (alloc_state_i == alloc_state_q);
  assign quiet_ok = !(decide_fail_i && !abort_i) || (pushes_i == '0);
  assign write_ok = !wr_fire_i || ((write_chunk < pool_chunks_i) &&
      (write_chunk < 28'(CHUNKS)) && (owner_q[write_slot] == OwnerBlock) &&
      (write_end <= 13'(CHUNK_BYTES)));

  assign first_ok = !is_triangle || abort_q || (rsp_i.first == !admitted_q);
  assign restart_ok = !(grant && is_triangle && !admitted_q) || (fresh && (rsp_i.index == '0));
  assign record_ok = !(decide_first_i && !abort_i) || pushes_i[1];
  assign flush_ok = !(rsp_valid_i && (rsp_i.kind == PBM_FLUSH) && !abort_i) ||
      (writes_owed_q == '0);

  // proof form
  assert property (@(posedge clk_i) disable iff (!rst_ni) inside_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) exclusive_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) once_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) segment_order_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_order_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) sticky_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) segment_exact_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) triangle_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) unchanged_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_ok);
`ifndef FSN_PBM_NO_WRITE_CHECK
  // the allocator task cuts the write path, so writes are checked only in the write task
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_ok);
`endif

  // legal environment
  addr_t pool_base_q;
  logic [CHUNK_W-1:0] pool_chunks_q;
  logic start_ok;
  logic abort_held;
  logic pool_held;
  logic response_owed;
  logic pool_small;
  logic kind_known;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_owed_q <= '0;
    end else begin
      writes_owed_q <= writes_owed_q + 6'(wr_fire_i) - 6'(wr_rsp_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    pool_base_q   <= pool_base_i;
    pool_chunks_q <= pool_chunks_i;
  end

  assign start_ok = !start || idle_i;
  assign kind_known = !req_valid_i || (req_kind_i inside {PBM_TRIANGLE, PBM_SEGMENT, PBM_FLUSH});
  assign abort_held = !(abort_q && !idle_i) || abort_i;
  assign pool_held = start || ((pool_base_i == pool_base_q) && (pool_chunks_i == pool_chunks_q));
  assign response_owed = !wr_rsp_valid_i || (writes_owed_q != '0);
  assign pool_small = (pool_chunks_i <= CHUNK_W'(CHUNKS)) && (pool_base_i[11:0] == '0) &&
      (pool_base_i <= addr_t'(40'hff_ffff_0000));

  assume property (@(posedge clk_i) disable iff (!rst_ni) start_ok);
  assume property (@(posedge clk_i) disable iff (!rst_ni) kind_known);
  assume property (@(posedge clk_i) disable iff (!rst_ni) abort_held);
  assume property (@(posedge clk_i) disable iff (!rst_ni) pool_held);
  assume property (@(posedge clk_i) disable iff (!rst_ni) response_owed);
  assume property (@(posedge clk_i) pool_small);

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
  property p_grant_inside;
    @(posedge clk_i) disable iff (!rst_ni) grant |-> chunk_in_model && 28'(chunk) < pool_chunks_i;
  endproperty
  property p_grant_owner;
    @(posedge clk_i) disable iff (!rst_ni)
    grant && chunk_in_model |-> owner_q[slot] == OwnerNone || owner_q[slot] == stream;
  endproperty
  property p_fresh_in_order;
    @(posedge clk_i) disable iff (!rst_ni) grant && fresh |-> (IndexWidth + 1)'(slot) == handed_q;
  endproperty
  property p_owned_is_current;
    @(posedge clk_i) disable iff (!rst_ni)
    grant && chunk_in_model && !fresh |->
        owner_q[slot] == stream && (is_triangle ? block_has_q && block_chunk_q == slot :
                                                  segment_has_q && segment_chunk_q == slot);
  endproperty
  property p_segment_sequence;
    @(posedge clk_i) disable iff (!rst_ni)
    grant && is_segment |->
        rsp_i.pointer[1:0] == 2'd0 && 7'(segment_index) == (fresh ? 7'd0 : segment_next_q);
  endproperty
  property p_block_sequence;
    @(posedge clk_i) disable iff (!rst_ni)
    grant && is_triangle && !fresh && block_has_q |->
        (rsp_i.pointer == block_pointer_q && rsp_i.index == block_index_q + 5'd1) ||
        (rsp_i.pointer >= block_pointer_q + MinBlockUnits && rsp_i.index == '0);
  endproperty
  property p_fail_sticky;
    @(posedge clk_i) disable iff (!rst_ni) (is_triangle || is_segment) && failed_q |-> rsp_i.fail;
  endproperty
  property p_segment_exact;
    @(posedge clk_i) disable iff (!rst_ni) is_segment && !$past(
        abort_i
    ) |-> rsp_i.fail == (failed_q || !(segment_room || 28'(handed_q) < pool_chunks_i));
  endproperty
  property p_triangle_spare;
    @(posedge clk_i) disable iff (!rst_ni)
    grant && is_triangle |-> segment_room || 28'(handed_after) < pool_chunks_i;
  endproperty
  property p_triangle_room;
    @(posedge clk_i) disable iff (!rst_ni) is_triangle && !$past(
        abort_i
    ) && !failed_q && (28'(handed_q) + 28'd2 <= pool_chunks_i ||
                       segment_room && 28'(handed_q) + 28'd1 <= pool_chunks_i) |-> !rsp_i.fail;
  endproperty
  property p_abort_refuses;
    @(posedge clk_i) disable iff (!rst_ni) (is_triangle || is_segment) && $past(
        abort_i
    ) |-> rsp_i.fail;
  endproperty
  property p_fail_keeps_state;
    @(posedge clk_i) disable iff (!rst_ni) decide_fail_i && !abort_i && !start |=> $stable(
        alloc_state_i
    );
  endproperty
  property p_fail_writes_nothing;
    @(posedge clk_i) disable iff (!rst_ni) decide_fail_i && !abort_i |-> pushes_i == '0;
  endproperty
  property p_first_flag;
    @(posedge clk_i) disable iff (!rst_ni) is_triangle && !$past(
        abort_i
    ) |-> rsp_i.first == !admitted_q;
  endproperty
  property p_restart_new_block;
    @(posedge clk_i) disable iff (!rst_ni)
    grant && is_triangle && !admitted_q |-> fresh && rsp_i.index == '0;
  endproperty
  property p_restart_record;
    @(posedge clk_i) disable iff (!rst_ni) decide_first_i && !abort_i |-> pushes_i[1];
  endproperty
  property p_flush_drained;
    @(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_i && rsp_i.kind == PBM_FLUSH && !abort_i |-> writes_owed_q == '0;
  endproperty
  property p_write_owned;
    @(posedge clk_i) disable iff (!rst_ni)
    wr_fire_i |-> write_chunk < pool_chunks_i && write_chunk < 28'(CHUNKS) &&
        owner_q[write_slot] == OwnerBlock && write_end <= 13'(CHUNK_BYTES);
  endproperty

  a_grant_inside :
  assert property (p_grant_inside);
  a_grant_owner :
  assert property (p_grant_owner);
  a_fresh_in_order :
  assert property (p_fresh_in_order);
  a_owned_is_current :
  assert property (p_owned_is_current);
  a_segment_sequence :
  assert property (p_segment_sequence);
  a_block_sequence :
  assert property (p_block_sequence);
  a_fail_sticky :
  assert property (p_fail_sticky);
  a_segment_exact :
  assert property (p_segment_exact);
  a_triangle_spare :
  assert property (p_triangle_spare);
  a_triangle_room :
  assert property (p_triangle_room);
  a_abort_refuses :
  assert property (p_abort_refuses);
  a_fail_keeps_state :
  assert property (p_fail_keeps_state);
  a_fail_writes_nothing :
  assert property (p_fail_writes_nothing);
  a_write_owned :
  assert property (p_write_owned);
  a_first_flag :
  assert property (p_first_flag);
  a_restart_new_block :
  assert property (p_restart_new_block);
  a_restart_record :
  assert property (p_restart_record);
  a_flush_drained :
  assert property (p_flush_drained);
`endif

endmodule
