module fsn_axi
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type axi_req_t = fsn_axi_req_t,
    parameter type axi_rsp_t = fsn_axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [RD_CLIENTS-1:0] rd_req_valid_i,
    input fsn_mem_req_t [RD_CLIENTS-1:0] rd_req_i,
    output logic [RD_CLIENTS-1:0] rd_req_ready_o,
    output logic [RD_CLIENTS-1:0] rd_data_valid_o,
    output fsn_mem_rdata_t [RD_CLIENTS-1:0] rd_data_o,
    input logic [RD_CLIENTS-1:0] rd_data_ready_i,
    input logic [WR_CLIENTS-1:0] wr_req_valid_i,
    input fsn_mem_req_t [WR_CLIENTS-1:0] wr_req_i,
    output logic [WR_CLIENTS-1:0] wr_req_ready_o,
    input logic [WR_CLIENTS-1:0] wr_data_valid_i,
    input fsn_mem_wdata_t [WR_CLIENTS-1:0] wr_data_i,
    output logic [WR_CLIENTS-1:0] wr_data_ready_o,
    output logic [WR_CLIENTS-1:0] wr_rsp_valid_o,
    output fsn_mem_wrsp_t [WR_CLIENTS-1:0] wr_rsp_o,
    input logic [WR_CLIENTS-1:0] wr_rsp_ready_i,
    output axi_req_t axi_req_o,
    input axi_rsp_t axi_rsp_i,
    output fsn_mem_stats_t mem_stats_o,
    output logic err_valid_o,
    output fsn_err_t err_o,
    output fsn_status_t status_o
);

  // transaction budgets per client: bin, scheduler, write-out and bin, manager, write-out
  localparam int unsigned ReadBudget[RD_CLIENTS] = '{8, 16, 16};
  localparam int unsigned WriteBudget[WR_CLIENTS] = '{32, 32, 32};

  // read client of the same unit as each write client, RD_CLIENTS for none
  localparam int unsigned SameUnitRead[WR_CLIENTS] = '{0, RD_CLIENTS, 2};

  logic [CFG.axi_writes-1:0] pending_valid;
  logic [CFG.axi_writes-1:0][ADDR_W-13:0] pending_page;
  logic [CFG.axi_writes-1:0][7:0] pending_first;
  logic [CFG.axi_writes-1:0][8:0] pending_end;
  logic [RD_CLIENTS+CFG.axi_reads:0] read_valid;
  logic [RD_CLIENTS+CFG.axi_reads:0][ADDR_W-13:0] read_page;
  logic [RD_CLIENTS+CFG.axi_reads:0][7:0] read_first;
  logic [RD_CLIENTS+CFG.axi_reads:0][8:0] read_end;
  logic [RD_CLIENTS+CFG.axi_reads:0][$clog2(RD_CLIENTS)-1:0] read_client;
  logic [RD_CLIENTS+CFG.axi_reads:0] read_issued;
  logic [RD_CLIENTS-1:0] read_taken;
  logic [RD_CLIENTS-1:0] read_blocked;

  logic read_error_valid;
  fsn_err_t read_error;
  logic write_error_valid;
  fsn_err_t write_error;
  logic read_idle;
  logic write_idle;
  logic write_error_held_q;
  fsn_err_t write_error_q;

  // writes
  fsn_axi_wr #(
      .CLIENTS(WR_CLIENTS),
      .OUTSTANDING(CFG.axi_writes),
      .BUDGET(WriteBudget),
      .READS(RD_CLIENTS + CFG.axi_reads + 1),
      .SAME_UNIT_READ(SameUnitRead)
  ) u_wr (
      .clk_i,
      .rst_ni,
      .req_valid_i(wr_req_valid_i),
      .req_i(wr_req_i),
      .req_ready_o(wr_req_ready_o),
      .data_valid_i(wr_data_valid_i),
      .data_i(wr_data_i),
      .data_ready_o(wr_data_ready_o),
      .rsp_valid_o(wr_rsp_valid_o),
      .rsp_o(wr_rsp_o),
      .rsp_ready_i(wr_rsp_ready_i),
      .aw_o(axi_req_o.aw),
      .aw_valid_o(axi_req_o.aw_valid),
      .aw_ready_i(axi_rsp_i.aw_ready),
      .w_o(axi_req_o.w),
      .w_valid_o(axi_req_o.w_valid),
      .w_ready_i(axi_rsp_i.w_ready),
      .b_i(axi_rsp_i.b),
      .b_valid_i(axi_rsp_i.b_valid),
      .b_ready_o(axi_req_o.b_ready),
      .pending_valid_o(pending_valid),
      .pending_page_o(pending_page),
      .pending_first_o(pending_first),
      .pending_end_o(pending_end),
      .read_valid_i(read_valid),
      .read_page_i(read_page),
      .read_first_i(read_first),
      .read_end_i(read_end),
      .read_client_i(read_client),
      .read_issued_i(read_issued),
      .read_taken_i(read_taken),
      .read_blocked_o(read_blocked),
      .error_valid_o(write_error_valid),
      .error_o(write_error),
      .idle_o(write_idle)
  );

  // reads
  fsn_axi_rd #(
      .CLIENTS(RD_CLIENTS),
      .OUTSTANDING(CFG.axi_reads),
      .WRITE_SLOTS(CFG.axi_writes),
      .BUDGET(ReadBudget)
  ) u_rd (
      .clk_i,
      .rst_ni,
      .req_valid_i(rd_req_valid_i),
      .req_i(rd_req_i),
      .req_ready_o(rd_req_ready_o),
      .data_valid_o(rd_data_valid_o),
      .data_o(rd_data_o),
      .data_ready_i(rd_data_ready_i),
      .ar_o(axi_req_o.ar),
      .ar_valid_o(axi_req_o.ar_valid),
      .ar_ready_i(axi_rsp_i.ar_ready),
      .r_i(axi_rsp_i.r),
      .r_valid_i(axi_rsp_i.r_valid),
      .r_ready_o(axi_req_o.r_ready),
      .pending_valid_i(pending_valid),
      .pending_page_i(pending_page),
      .pending_first_i(pending_first),
      .pending_end_i(pending_end),
      .read_valid_o(read_valid),
      .read_page_o(read_page),
      .read_first_o(read_first),
      .read_end_o(read_end),
      .read_client_o(read_client),
      .read_issued_o(read_issued),
      .read_taken_o(read_taken),
      .read_blocked_i(read_blocked),
      .error_valid_o(read_error_valid),
      .error_o(read_error),
      .idle_o(read_idle)
  );

  // error merge, a write error that meets a read error goes out later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_error_held_q <= 1'b0;
      write_error_q <= '0;
    end else if (write_error_valid && (read_error_valid || write_error_held_q)) begin
      write_error_held_q <= 1'b1;
      write_error_q <= write_error;
    end else if (!read_error_valid) begin
      write_error_held_q <= 1'b0;
    end
  end

  always_comb begin
    err_valid_o = read_error_valid || write_error_valid || write_error_held_q;
    if (read_error_valid) err_o = read_error;
    else if (write_error_held_q) err_o = write_error_q;
    else err_o = write_error;
  end

  // traffic for the access-time report
  always_comb begin
    mem_stats_o = '0;
    if (axi_rsp_i.r_valid && axi_req_o.r_ready)
      mem_stats_o.read_bytes = (AXI_STRB_W + 1)'(AXI_STRB_W);
    if (axi_req_o.w_valid && axi_rsp_i.w_ready)
      mem_stats_o.write_bytes = (AXI_STRB_W + 1)'($countones(axi_req_o.w.strb));
    if (axi_req_o.ar_valid && axi_rsp_i.ar_ready) begin
      mem_stats_o.read_burst = 1'b1;
      mem_stats_o.read_len   = axi_req_o.ar.len;
    end
    if (axi_req_o.aw_valid && axi_rsp_i.aw_ready) begin
      mem_stats_o.write_burst = 1'b1;
      mem_stats_o.write_len   = axi_req_o.aw.len;
    end
  end

  assign status_o = '{idle: read_idle && write_idle, default: '0};

endmodule
