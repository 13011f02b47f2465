module fsn_axi_rd
  import fsn_pkg::*;
#(
    parameter int unsigned CLIENTS = RD_CLIENTS,
    parameter int unsigned OUTSTANDING = 32,
    parameter int unsigned WRITE_SLOTS = 32,
    parameter int unsigned BUDGET[CLIENTS] = '{8, 16, 16},
    localparam int unsigned SlotWidth = $clog2(OUTSTANDING),
    localparam int unsigned CountWidth = $clog2(OUTSTANDING + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic           [CLIENTS-1:0] req_valid_i,
    input  fsn_mem_req_t   [CLIENTS-1:0] req_i,
    output logic           [CLIENTS-1:0] req_ready_o,
    output logic           [CLIENTS-1:0] data_valid_o,
    output fsn_mem_rdata_t [CLIENTS-1:0] data_o,
    input  logic           [CLIENTS-1:0] data_ready_i,

    output fsn_axi_ax_t ar_o,
    output logic        ar_valid_o,
    input  logic        ar_ready_i,
    input  fsn_axi_r_t  r_i,
    input  logic        r_valid_i,
    output logic        r_ready_o,

    input logic [WRITE_SLOTS-1:0] pending_valid_i,
    input logic [WRITE_SLOTS-1:0][ADDR_W-13:0] pending_page_i,
    input logic [WRITE_SLOTS-1:0][7:0] pending_first_i,
    input logic [WRITE_SLOTS-1:0][8:0] pending_end_i,
    output logic [CLIENTS+OUTSTANDING:0] read_valid_o,
    output logic [CLIENTS+OUTSTANDING:0][ADDR_W-13:0] read_page_o,
    output logic [CLIENTS+OUTSTANDING:0][7:0] read_first_o,
    output logic [CLIENTS+OUTSTANDING:0][8:0] read_end_o,
    output logic [CLIENTS+OUTSTANDING:0][$clog2(CLIENTS)-1:0] read_client_o,
    output logic [CLIENTS+OUTSTANDING:0] read_issued_o,
    output logic [CLIENTS-1:0] read_taken_o,
    input logic [CLIENTS-1:0] read_blocked_i,

    output logic error_valid_o,
    output fsn_err_t error_o,
    output logic idle_o
);

  typedef logic [$clog2(CLIENTS)-1:0] client_t;
  typedef logic [SlotWidth-1:0] slot_t;

  logic [CLIENTS-1:0] hold_valid_q;
  fsn_mem_req_t [CLIENTS-1:0] hold_q;
  logic [CLIENTS-1:0][8:0] hold_end_q;
  logic [CLIENTS-1:0] blocked;
  logic [CLIENTS-1:0] under_budget;
  logic [CLIENTS-1:0][CountWidth-1:0] client_count_q;
  logic [CountWidth-1:0] total_count_q;
  logic [CLIENTS-1:0] grant;
  logic issue;
  client_t issue_client;
  fsn_mem_req_t issue_req;
  logic [8:0] issue_end;
  logic ar_free;

  logic table_free;
  slot_t free_slot;
  logic [OUTSTANDING-1:0] entry_valid_q;
  addr_t [OUTSTANDING-1:0] entry_addr_q;
  client_t [OUTSTANDING-1:0] entry_client_q;
  logic [OUTSTANDING-1:0][8:0] entry_end_q;
  logic [CLIENTS-1:0] slot_fifo_ready;
  logic [CLIENTS-1:0] slot_fifo_valid;
  slot_t [CLIENTS-1:0] slot_head;
  logic [CLIENTS-1:0] burst_done;
  slot_t done_slot;

  logic r_skid_valid;
  logic r_skid_ready;
  fsn_axi_r_t r_skid;
  logic [CLIENTS-1:0] r_select;
  logic r_known;
  addr_t r_addr;
  logic r_error_seen;
  logic r_done;
  logic [CLIENTS-1:0] error_seen_q;

  // requests wait here until no pending write overlaps them
  for (genvar c = 0; c < CLIENTS; c++) begin : g_hold
    logic [WRITE_SLOTS-1:0] overlap;

    for (genvar s = 0; s < WRITE_SLOTS; s++) begin : g_slot
      assign overlap[s] = pending_valid_i[s] && fsn_beats_overlap(
          pending_page_i[s],
          pending_first_i[s],
          pending_end_i[s],
          hold_q[c].addr[ADDR_W-1:12],
          hold_q[c].addr[11:4],
          hold_end_q[c]
      );
    end

    assign blocked[c] = (|overlap) || read_blocked_i[c];
    assign under_budget[c] = client_count_q[c] < CountWidth'(BUDGET[c]);
    // The ready follows the hold register alone, because the clash compares with every pending
    // write are too long to also reach the client in the cycle of the issue. A client can then
    // hand over one read every two cycles.
    assign req_ready_o[c] = !hold_valid_q[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_valid_q[c] <= 1'b0;
        hold_q[c] <= '0;
        hold_end_q[c] <= '0;
      end else if (req_valid_i[c] && req_ready_o[c]) begin
        hold_valid_q[c] <= 1'b1;
        hold_q[c] <= req_i[c];
        hold_end_q[c] <= 9'(req_i[c].addr[11:4]) + 9'(req_i[c].len) + 9'd1;
      end else if (issue && grant[c]) begin
        hold_valid_q[c] <= 1'b0;
      end
    end
  end

  // address channel
  assign ar_free = !ar_valid_o || ar_ready_i;

  fsn_rr_arb #(
      .N(CLIENTS)
  ) u_issue_arb (
      .clk_i,
      .rst_ni,
      .req_i  (hold_valid_q & ~blocked & under_budget & slot_fifo_ready),
      .ready_i(ar_free && table_free),
      .hold_i (1'b0),
      .gnt_o  (grant)
  );

  assign issue = (grant != '0) && ar_free && table_free;

  always_comb begin
    issue_client = '0;
    issue_req = '0;
    issue_end = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (grant[c]) begin
        issue_client = client_t'(c);
        issue_req = hold_q[c];
        issue_end = hold_end_q[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_o <= 1'b0;
      ar_o <= '0;
    end else if (ar_free) begin
      ar_valid_o <= issue;
      if (issue) begin
        ar_o <= '{
            id: AXI_ID_W'(issue_client),
            addr: issue_req.addr,
            len: issue_req.len,
            size: 3'd4,
            burst: 2'b01,
            cache: 4'b0011,
            prot: 3'b000
        };
      end
    end
  end

  // Issued reads stay in this table until their last beat is in, and writes are checked against
  // it. AXI does not order a read and a write, so a write issued while an overlapping read is
  // still outstanding can land before the read's data is taken.
  always_comb begin
    table_free = 1'b0;
    free_slot  = '0;
    for (int s = OUTSTANDING - 1; s >= 0; s--) begin
      if (!entry_valid_q[s]) begin
        table_free = 1'b1;
        free_slot  = slot_t'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_addr_q <= '0;
      entry_end_q <= '0;
      entry_client_q <= '0;
    end else begin
      if (burst_done != '0) begin
        entry_valid_q[done_slot] <= 1'b0;
      end
      if (issue) begin
        entry_valid_q[free_slot] <= 1'b1;
        entry_addr_q[free_slot] <= issue_req.addr;
        entry_client_q[free_slot] <= issue_client;
        entry_end_q[free_slot] <= issue_end;
      end
    end
  end

  // slots in response order, per client
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    assign burst_done[c] = r_done && r_skid.last && r_select[c];

    fsn_fifo #(
        .data_t(slot_t),
        .DEPTH (BUDGET[c])
    ) u_slot_fifo (
        .clk_i,
        .rst_ni,
        .in_valid_i (issue && grant[c]),
        .in_ready_o (slot_fifo_ready[c]),
        .in_data_i  (free_slot),
        .out_valid_o(slot_fifo_valid[c]),
        .out_ready_i(burst_done[c]),
        .out_data_o (slot_head[c]),
        .count_o    (),
        .full_o     (),
        .empty_o    ()
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        client_count_q[c] <= '0;
      end else begin
        client_count_q[c] <= client_count_q[c] + CountWidth'(issue && grant[c])
            - CountWidth'(burst_done[c]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_count_q <= '0;
    end else begin
      total_count_q <= total_count_q + CountWidth'(issue) - CountWidth'(|burst_done);
    end
  end

  // reads that overlapping writes must not pass: waiting, on AR, or issued with beats to come
  for (genvar c = 0; c < CLIENTS; c++) begin : g_waiting
    assign read_valid_o[c]  = hold_valid_q[c];
    assign read_page_o[c]   = hold_q[c].addr[ADDR_W-1:12];
    assign read_first_o[c]  = hold_q[c].addr[11:4];
    assign read_end_o[c]    = hold_end_q[c];
    assign read_client_o[c] = client_t'(c);
    assign read_issued_o[c] = 1'b0;
    assign read_taken_o[c]  = issue && grant[c];
  end

  assign read_valid_o[CLIENTS]  = ar_valid_o;
  assign read_page_o[CLIENTS]   = ar_o.addr[ADDR_W-1:12];
  assign read_first_o[CLIENTS]  = ar_o.addr[11:4];
  assign read_end_o[CLIENTS]    = 9'(ar_o.addr[11:4]) + 9'(ar_o.len) + 9'd1;
  assign read_client_o[CLIENTS] = client_t'(ar_o.id);
  assign read_issued_o[CLIENTS] = 1'b0;

  for (genvar s = 0; s < OUTSTANDING; s++) begin : g_outstanding
    assign read_valid_o[CLIENTS+1+s]  = entry_valid_q[s];
    assign read_page_o[CLIENTS+1+s]   = entry_addr_q[s][ADDR_W-1:12];
    assign read_first_o[CLIENTS+1+s]  = entry_addr_q[s][11:4];
    assign read_end_o[CLIENTS+1+s]    = entry_end_q[s];
    assign read_client_o[CLIENTS+1+s] = entry_client_q[s];
    assign read_issued_o[CLIENTS+1+s] = 1'b1;
  end

  // read data
  fsn_skid #(
      .data_t(fsn_axi_r_t)
  ) u_r_skid (
      .clk_i,
      .rst_ni,
      .in_valid_i (r_valid_i),
      .in_ready_o (r_ready_o),
      .in_data_i  (r_i),
      .out_valid_o(r_skid_valid),
      .out_ready_i(r_skid_ready),
      .out_data_o (r_skid)
  );

  // A beat with an ID that was never issued is taken and dropped, so that it cannot stall the
  // channel or reach a client past the end of the client arrays.
  always_comb begin
    done_slot = '0;
    r_error_seen = 1'b0;
    for (int c = 0; c < CLIENTS; c++) begin
      r_select[c] = (r_skid.id == AXI_ID_W'(c));
      if (r_select[c]) begin
        done_slot = slot_head[c];
        r_error_seen = error_seen_q[c];
      end
    end
  end

  assign r_addr = entry_addr_q[done_slot];

  assign r_known = (r_select != '0);
  assign r_skid_ready = r_known ? ((data_ready_i & r_select) != '0) : 1'b1;
  assign r_done = r_skid_valid && r_skid_ready && r_known;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      data_o[c] = '{data: r_skid.data, last: r_skid.last, error: r_skid.resp[1]};
    end
    data_valid_o = r_skid_valid ? r_select : '0;
  end

  // error capture, once a burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_seen_q <= '0;
      error_valid_o <= 1'b0;
      error_o <= '0;
    end else begin
      error_valid_o <= r_done && r_skid.resp[1] && !r_error_seen;
      error_o <= '{
          code: (r_skid.resp == AXI_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR,
          abort: 1'b1,
          info: r_addr
      };
      for (int c = 0; c < CLIENTS; c++) begin
        if (r_done && r_select[c]) begin
          error_seen_q[c] <= r_skid.resp[1] && !r_skid.last;
        end
      end
    end
  end

  assign idle_o = (hold_valid_q == '0) && (total_count_q == '0) && !ar_valid_o && !r_skid_valid;

  // assertions
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[c] |-> (req_i[c].addr[3:0] == '0)
        && ({1'b0, req_i[c].addr[11:4]} + 9'(req_i[c].len) < 9'd256));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[c] && !req_ready_o[c] |=> req_valid_i[c] && $stable(
        req_i[c]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue && grant[c] |-> !blocked[c]);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) r_skid_valid |-> r_known);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_skid_valid |-> (slot_fifo_valid & r_select) != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_done != '0 |-> entry_valid_q[done_slot]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) total_count_q <= CountWidth'(OUTSTANDING));
  assert property (@(posedge clk_i) disable iff (!rst_ni) total_count_q == CountWidth'($countones(
      entry_valid_q
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

endmodule
