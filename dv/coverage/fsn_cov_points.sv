module fsn_cov_points
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_valid_i,
    input logic cmd_ready_o,
    input logic vertex_valid_i,
    input logic vertex_ready_o,
    input logic [CFG.lanes-1:0] disp_valid_o,
    input logic [CFG.lanes-1:0] disp_ready_i,
    input logic [CFG.lanes-1:0] ret_valid_i,
    input logic [CFG.lanes-1:0] ret_ready_o,
    input fsn_apb_req_t apb_req_i,
    input fsn_apb_rsp_t apb_rsp_o,
    input fsn_axi_req_t axi_req_o,
    input fsn_axi_rsp_t axi_rsp_i,
    input logic irq_o,
    input logic abort_o
);

  localparam int MaxOutstanding = 32;

  // transactions in flight
  int  reads_outstanding;
  int  writes_outstanding;

  wire read_issued = axi_req_o.ar_valid && axi_rsp_i.ar_ready;
  wire read_done = axi_rsp_i.r_valid && axi_req_o.r_ready && axi_rsp_i.r.last;
  wire write_issued = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  wire write_done = axi_rsp_i.b_valid && axi_req_o.b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_outstanding  <= 0;
      writes_outstanding <= 0;
    end else begin
      reads_outstanding  <= reads_outstanding + int'(read_issued) - int'(read_done);
      writes_outstanding <= writes_outstanding + int'(write_issued) - int'(write_done);
    end
  end

  // The reset is sampled at the clock here, so that a reset that falls while
  // transfers are in flight is seen with the counts of the cycle before it.
  logic rst_q;
  int   reads_before_reset;
  int   writes_before_reset;
  always_ff @(posedge clk_i) begin
    rst_q <= rst_ni;
    reads_before_reset <= reads_outstanding;
    writes_before_reset <= writes_outstanding;
  end

  // stalls on every port
  cmd_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i && !cmd_ready_o);
  vertex_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vertex_valid_i && !vertex_ready_o);
  dispatch_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(disp_valid_o & ~disp_ready_i));
  return_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(ret_valid_i & ~ret_ready_o));
  axi_read_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.ar_valid && !axi_rsp_i.ar_ready);
  axi_write_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.w_valid && !axi_rsp_i.w_ready);

  // every lane in one cycle
  dispatch_all_lanes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &(disp_valid_o & disp_ready_i));
  return_all_lanes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &(ret_valid_i & ret_ready_o));

  // outstanding limits
  axi_reads_at_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reads_outstanding == MaxOutstanding);
  axi_writes_at_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) writes_outstanding == MaxOutstanding);

  // error responses
  axi_read_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.r_valid && axi_req_o.r_ready && axi_rsp_i.r.resp == AXI_SLVERR);
  axi_read_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.r_valid && axi_req_o.r_ready && axi_rsp_i.r.resp == AXI_DECERR);
  axi_write_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.b_valid && axi_req_o.b_ready && axi_rsp_i.b.resp == AXI_SLVERR);
  axi_write_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.b_valid && axi_req_o.b_ready && axi_rsp_i.b.resp == AXI_DECERR);
  apb_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready && apb_rsp_o.pslverr);

  // interrupt and abort
  irq_raised :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(irq_o));
  abort_raised :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(abort_o));

  // resets
  reset_with_reads_in_flight :
  cover property (@(posedge clk_i) rst_q && !rst_ni && reads_before_reset > 0);
  reset_with_writes_in_flight :
  cover property (@(posedge clk_i) rst_q && !rst_ni && writes_before_reset > 0);
  apb_setup_at_reset_release :
  cover property (@(posedge clk_i) !rst_q && rst_ni && apb_req_i.psel);

endmodule

bind fsn_top fsn_cov_points #(.CFG(CFG)) cov_points (.*);
