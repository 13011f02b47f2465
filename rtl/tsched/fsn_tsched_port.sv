module fsn_tsched_port
  import fsn_pkg::*;
#(
    parameter int unsigned READS = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  state_req_valid_i,
    input  addr_t state_req_addr_i,
    output logic  state_req_accept_o,

    input  logic         walk_req_valid_i,
    input  fsn_mem_req_t walk_req_i,
    output logic         walk_req_ready_o,

    input  logic               fetch_req_valid_i,
    input  fsn_mem_req_t       fetch_req_i,
    input  logic         [1:0] fetch_req_kind_i,
    output logic               fetch_req_ready_o,

    output logic         rd_req_valid_o,
    output fsn_mem_req_t rd_req_o,
    input  logic         rd_req_ready_i,
    input  logic         rd_data_valid_i,
    input  logic         rd_data_last_i,

    output logic rsp_header_o,
    output logic rsp_segment_o,
    output logic rsp_block_o,
    output logic rsp_vertex_o,
    output logic rsp_state_o,
    output logic busy_o
);

  typedef enum logic [2:0] {
    TAG_HEADER,
    TAG_SEGMENT,
    TAG_BLOCK,
    TAG_VERTEX,
    TAG_STATE
  } tag_e;

  typedef enum logic [1:0] {
    OWNER_STATE,
    OWNER_WALK,
    OWNER_FETCH
  } owner_e;

  owner_e owner;
  owner_e owner_q;
  logic owner_lock_q;
  logic tags_free;
  tag_e request_tag;
  logic tag_valid;
  tag_e tag_kind;
  logic [$clog2(READS+1)-1:0] tag_count;

  // state reads first, then header reads, then the fetch, and an offer is kept
  assign tags_free = tag_count < ($bits(tag_count))'(READS);

  always_comb begin
    if (owner_lock_q) owner = owner_q;
    else if (state_req_valid_i) owner = OWNER_STATE;
    else if (walk_req_valid_i) owner = OWNER_WALK;
    else owner = OWNER_FETCH;
    unique case (owner)
      OWNER_STATE: begin
        rd_req_valid_o = state_req_valid_i && tags_free;
        rd_req_o = '{addr: state_req_addr_i, len: 8'd3};
        request_tag = TAG_STATE;
      end
      OWNER_WALK: begin
        rd_req_valid_o = walk_req_valid_i && tags_free;
        rd_req_o = walk_req_i;
        request_tag = TAG_HEADER;
      end
      default: begin
        rd_req_valid_o = fetch_req_valid_i && tags_free;
        rd_req_o = fetch_req_i;
        request_tag = (fetch_req_kind_i == 2'd2) ? TAG_VERTEX :
            (fetch_req_kind_i == 2'd1) ? TAG_BLOCK : TAG_SEGMENT;
      end
    endcase
  end

  assign state_req_accept_o = (owner == OWNER_STATE) && rd_req_valid_o && rd_req_ready_i;
  assign walk_req_ready_o   = (owner == OWNER_WALK) && rd_req_ready_i && tags_free;
  assign fetch_req_ready_o  = (owner == OWNER_FETCH) && rd_req_ready_i && tags_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_lock_q <= 1'b0;
      owner_q <= OWNER_STATE;
    end else begin
      owner_lock_q <= rd_req_valid_o && !rd_req_ready_i;
      owner_q <= owner;
    end
  end

  // responses come back in request order
  fsn_fifo #(
      .data_t(tag_e),
      .DEPTH (READS)
  ) u_tag_fifo (
      .clk_i,
      .rst_ni,
      .in_valid_i (rd_req_valid_o && rd_req_ready_i),
      .in_ready_o (),
      .in_data_i  (request_tag),
      .out_valid_o(tag_valid),
      .out_ready_i(rd_data_valid_i && rd_data_last_i),
      .out_data_o (tag_kind),
      .count_o    (tag_count),
      .full_o     (),
      .empty_o    ()
  );

  assign rsp_header_o = rd_data_valid_i && tag_valid && tag_kind == TAG_HEADER;
  assign rsp_segment_o = rd_data_valid_i && tag_valid && tag_kind == TAG_SEGMENT;
  assign rsp_block_o = rd_data_valid_i && tag_valid && tag_kind == TAG_BLOCK;
  assign rsp_vertex_o = rd_data_valid_i && tag_valid && tag_kind == TAG_VERTEX;
  assign rsp_state_o = rd_data_valid_i && tag_valid && tag_kind == TAG_STATE;
  assign busy_o = tag_valid;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_data_valid_i |-> tag_valid);

endmodule
