module fsn_axi_wr
  import fsn_pkg::*;
#(
    parameter int unsigned CLIENTS = WR_CLIENTS,
    parameter int unsigned OUTSTANDING = 32,
    parameter int unsigned BUDGET[CLIENTS] = '{8, 16, 16},
    parameter int unsigned READS = RD_CLIENTS + 33,
    parameter int unsigned SAME_UNIT_READ[CLIENTS] = '{0, RD_CLIENTS, 2},
    localparam int unsigned SlotWidth = $clog2(OUTSTANDING),
    localparam int unsigned CountWidth = $clog2(OUTSTANDING + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic           [CLIENTS-1:0] req_valid_i,
    input  fsn_mem_req_t   [CLIENTS-1:0] req_i,
    output logic           [CLIENTS-1:0] req_ready_o,
    input  logic           [CLIENTS-1:0] data_valid_i,
    input  fsn_mem_wdata_t [CLIENTS-1:0] data_i,
    output logic           [CLIENTS-1:0] data_ready_o,
    output logic           [CLIENTS-1:0] rsp_valid_o,
    output fsn_mem_wrsp_t  [CLIENTS-1:0] rsp_o,
    input  logic           [CLIENTS-1:0] rsp_ready_i,

    output fsn_axi_ax_t aw_o,
    output logic        aw_valid_o,
    input  logic        aw_ready_i,
    output fsn_axi_w_t  w_o,
    output logic        w_valid_o,
    input  logic        w_ready_i,
    input  fsn_axi_b_t  b_i,
    input  logic        b_valid_i,
    output logic        b_ready_o,

    output logic [OUTSTANDING-1:0] pending_valid_o,
    output logic [OUTSTANDING-1:0][ADDR_W-13:0] pending_page_o,
    output logic [OUTSTANDING-1:0][7:0] pending_first_o,
    output logic [OUTSTANDING-1:0][8:0] pending_end_o,
    input logic [READS-1:0] read_valid_i,
    input logic [READS-1:0][ADDR_W-13:0] read_page_i,
    input logic [READS-1:0][7:0] read_first_i,
    input logic [READS-1:0][8:0] read_end_i,
    input logic [READS-1:0][$clog2(RD_CLIENTS)-1:0] read_client_i,
    input logic [READS-1:0] read_issued_i,
    input logic [RD_CLIENTS-1:0] read_taken_i,
    output logic [RD_CLIENTS-1:0] read_blocked_o,

    output logic error_valid_o,
    output fsn_err_t error_o,
    output logic idle_o
);

  typedef logic [$clog2(CLIENTS)-1:0] client_t;
  typedef logic [SlotWidth-1:0] slot_t;

  typedef struct packed {
    client_t client;
    addr_t addr;
    logic [BURST_LEN_W-1:0] len;
  } aw_entry_t;

  typedef struct packed {
    fsn_mem_req_t req;
    logic [8:0] beat_end;
    logic [RD_CLIENTS-1:0] older;
  } write_entry_t;

  logic [CLIENTS-1:0][1:0] queue_valid_q;
  write_entry_t [CLIENTS-1:0][1:0] queue_q;
  write_entry_t [CLIENTS-1:0] incoming;
  logic [CLIENTS-1:0] queue_head;
  logic [CLIENTS-1:0] queue_push;
  logic [CLIENTS-1:0] queue_pop;
  logic [RD_CLIENTS-1:0] read_kept;

  logic [CLIENTS-1:0] grant;
  logic accept;
  client_t accept_client;
  fsn_mem_req_t accept_req;
  logic [8:0] accept_end;
  logic [CLIENTS-1:0][CountWidth-1:0] client_count_q;
  logic [CLIENTS-1:0] under_budget;
  logic [CLIENTS-1:0] read_clash;
  logic [CountWidth-1:0] total_count_q;
  logic table_free;
  slot_t free_slot;

  logic aw_fifo_ready;
  logic aw_fifo_valid;
  aw_entry_t aw_fifo_data;
  logic order_fifo_ready;
  logic order_fifo_valid;
  client_t order_client;
  logic [CLIENTS-1:0] order_select;

  logic [OUTSTANDING-1:0] entry_valid_q;
  addr_t [OUTSTANDING-1:0] entry_addr_q;
  logic [OUTSTANDING-1:0][8:0] entry_end_q;

  logic [CLIENTS-1:0] slot_push;
  logic [CLIENTS-1:0] slot_pop;
  logic [CLIENTS-1:0] slot_fifo_ready;
  logic [CLIENTS-1:0] slot_fifo_valid;
  slot_t [CLIENTS-1:0] slot_head;

  logic b_skid_valid;
  logic b_skid_ready;
  fsn_axi_b_t b_skid;
  logic [CLIENTS-1:0] b_select;
  logic b_known;
  logic b_done;
  slot_t b_slot;

  logic w_skid_in_valid;
  logic w_skid_in_ready;
  fsn_axi_w_t w_skid_in;

  // acceptance, one burst a cycle
  for (genvar c = 0; c < CLIENTS; c++) begin : g_budget
    assign under_budget[c] = client_count_q[c] < CountWidth'(BUDGET[c]);
  end

  // Write requests are queued two deep so that the ready is a flop and the compare starts from
  // registers. A write is ordered at its handshake here. Each entry notes which read holds were
  // already full then, as only those reads are older than it, and a younger read waits for the
  // queued write as for an accepted one.
  assign read_kept = read_valid_i[RD_CLIENTS-1:0] & ~read_taken_i;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_queue
    assign req_ready_o[c] = !queue_valid_q[c][1];
    assign queue_head[c] = queue_valid_q[c][0];
    assign queue_push[c] = req_valid_i[c] && req_ready_o[c];
    assign queue_pop[c] = accept && grant[c];
    assign incoming[c] = '{
            req: req_i[c],
            beat_end: 9'(req_i[c].addr[11:4]) + 9'(req_i[c].len) + 9'd1,
            older: read_kept
        };

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        queue_valid_q[c] <= '0;
        queue_q[c] <= '0;
      end else begin
        queue_q[c][0].older <= queue_q[c][0].older & ~read_taken_i;
        queue_q[c][1].older <= queue_q[c][1].older & ~read_taken_i;
        if (queue_pop[c]) begin
          queue_valid_q[c] <= {1'b0, queue_valid_q[c][1] || queue_push[c]};
          if (queue_valid_q[c][1]) begin
            queue_q[c][0] <= queue_q[c][1];
            queue_q[c][0].older <= queue_q[c][1].older & ~read_taken_i;
          end else begin
            queue_q[c][0] <= incoming[c];
          end
        end else if (queue_push[c] && queue_valid_q[c][0]) begin
          queue_valid_q[c][1] <= 1'b1;
          queue_q[c][1] <= incoming[c];
        end else if (queue_push[c]) begin
          queue_valid_q[c][0] <= 1'b1;
          queue_q[c][0] <= incoming[c];
        end
      end
    end
  end

  // A write waits while an overlapping read accepted before it is waiting, or has beats to come.
  // The slave may complete a read and a write in either order, so a write issued before the read's
  // last beat could change the data that the read returns. The binner and write-out order their
  // own reads and writes past AR, and the binner holds back read data while its write waits, so
  // their writes wait for their own reads only until AR.
  for (genvar c = 0; c < CLIENTS; c++) begin : g_read_clash
    logic [READS-1:0] clash;

    for (genvar r = 0; r < READS; r++) begin : g_read
      logic own;
      logic older;

      assign own = read_issued_i[r] && (32'(read_client_i[r]) == SAME_UNIT_READ[c]);
      if (r < RD_CLIENTS) begin : g_hold
        assign older = queue_q[c][0].older[r];
      end else begin : g_issued
        assign older = 1'b1;
      end
      assign clash[r] = read_valid_i[r] && older && !own && fsn_beats_overlap(
          read_page_i[r],
          read_first_i[r],
          read_end_i[r],
          queue_q[c][0].req.addr[ADDR_W-1:12],
          queue_q[c][0].req.addr[11:4],
          queue_q[c][0].beat_end
      );
    end

    assign read_clash[c] = |clash;
  end

  // younger reads in the read holds wait for the queued writes
  for (genvar h = 0; h < RD_CLIENTS; h++) begin : g_read_blocked
    logic [CLIENTS-1:0][1:0] overlap;

    for (genvar c = 0; c < CLIENTS; c++) begin : g_client
      for (genvar e = 0; e < 2; e++) begin : g_entry
        assign overlap[c][e] = queue_valid_q[c][e] && !queue_q[c][e].older[h] && fsn_beats_overlap(
            read_page_i[h],
            read_first_i[h],
            read_end_i[h],
            queue_q[c][e].req.addr[ADDR_W-1:12],
            queue_q[c][e].req.addr[11:4],
            queue_q[c][e].beat_end
        );
      end
    end

    assign read_blocked_o[h] = |overlap;
  end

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

  fsn_rr_arb #(
      .N(CLIENTS)
  ) u_accept_arb (
      .clk_i,
      .rst_ni,
      .req_i  (queue_head & under_budget & slot_fifo_ready & ~read_clash),
      .ready_i(table_free && aw_fifo_ready && order_fifo_ready),
      .hold_i (1'b0),
      .gnt_o  (grant)
  );

  assign accept = (grant != '0) && table_free && aw_fifo_ready && order_fifo_ready;

  always_comb begin
    accept_client = '0;
    accept_req = '0;
    accept_end = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (grant[c]) begin
        accept_client = client_t'(c);
        accept_req = queue_q[c][0].req;
        accept_end = queue_q[c][0].beat_end;
      end
    end
  end

  // pending writes seen by the read hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_addr_q  <= '0;
      entry_end_q   <= '0;
    end else begin
      if (b_done) begin
        entry_valid_q[b_slot] <= 1'b0;
      end
      if (accept) begin
        entry_valid_q[free_slot] <= 1'b1;
        entry_addr_q[free_slot]  <= accept_req.addr;
        entry_end_q[free_slot]   <= accept_end;
      end
    end
  end

  for (genvar s = 0; s < OUTSTANDING; s++) begin : g_pending
    assign pending_valid_o[s] = entry_valid_q[s];
    assign pending_page_o[s]  = entry_addr_q[s][ADDR_W-1:12];
    assign pending_first_o[s] = entry_addr_q[s][11:4];
    assign pending_end_o[s]   = entry_end_q[s];
  end

  // outstanding counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      client_count_q <= '0;
      total_count_q  <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        client_count_q[c] <= client_count_q[c] + CountWidth'(slot_push[c]) - CountWidth'(slot_pop[c]);
      end
      total_count_q <= total_count_q + CountWidth'(accept) - CountWidth'(b_done);
    end
  end

  // slots in response order, per client
  for (genvar c = 0; c < CLIENTS; c++) begin : g_slot_fifo
    assign slot_push[c] = accept && grant[c];
    assign slot_pop[c]  = b_done && b_select[c];

    fsn_fifo #(
        .data_t(slot_t),
        .DEPTH (BUDGET[c])
    ) u_slot_fifo (
        .clk_i,
        .rst_ni,
        .in_valid_i (slot_push[c]),
        .in_ready_o (slot_fifo_ready[c]),
        .in_data_i  (free_slot),
        .out_valid_o(slot_fifo_valid[c]),
        .out_ready_i(slot_pop[c]),
        .out_data_o (slot_head[c]),
        .count_o    (),
        .full_o     (),
        .empty_o    ()
    );
  end

  // address channel
  fsn_fifo #(
      .data_t(aw_entry_t),
      .DEPTH (2)
  ) u_aw_fifo (
      .clk_i,
      .rst_ni,
      .in_valid_i(accept),
      .in_ready_o(aw_fifo_ready),
      .in_data_i('{client: accept_client, addr: accept_req.addr, len: accept_req.len}),
      .out_valid_o(aw_fifo_valid),
      .out_ready_i(aw_ready_i),
      .out_data_o(aw_fifo_data),
      .count_o(),
      .full_o(),
      .empty_o()
  );

  assign aw_valid_o = aw_fifo_valid;
  assign aw_o = '{
          id: AXI_ID_W'(aw_fifo_data.client),
          addr: aw_fifo_data.addr,
          len: aw_fifo_data.len,
          size: 3'd4,
          burst: 2'b01,
          cache: 4'b0011,
          prot: 3'b000
      };

  // write data follows acceptance order
  fsn_fifo #(
      .data_t(client_t),
      .DEPTH (OUTSTANDING)
  ) u_order_fifo (
      .clk_i,
      .rst_ni,
      .in_valid_i (accept),
      .in_ready_o (order_fifo_ready),
      .in_data_i  (accept_client),
      .out_valid_o(order_fifo_valid),
      .out_ready_i(w_skid_in_valid && w_skid_in_ready && w_skid_in.last),
      .out_data_o (order_client),
      .count_o    (),
      .full_o     (),
      .empty_o    ()
  );

  always_comb begin
    w_skid_in_valid = 1'b0;
    w_skid_in = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      order_select[c] = (order_client == client_t'(c));
      if (order_select[c]) begin
        w_skid_in_valid = order_fifo_valid && data_valid_i[c];
        w_skid_in = '{data: data_i[c].data, strb: data_i[c].strb, last: data_i[c].last};
      end
    end
    data_ready_o = order_fifo_valid ? (order_select & {CLIENTS{w_skid_in_ready}}) : '0;
  end

  fsn_skid #(
      .data_t(fsn_axi_w_t)
  ) u_w_skid (
      .clk_i,
      .rst_ni,
      .in_valid_i (w_skid_in_valid),
      .in_ready_o (w_skid_in_ready),
      .in_data_i  (w_skid_in),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .out_data_o (w_o)
  );

  // responses
  fsn_skid #(
      .data_t(fsn_axi_b_t)
  ) u_b_skid (
      .clk_i,
      .rst_ni,
      .in_valid_i (b_valid_i),
      .in_ready_o (b_ready_o),
      .in_data_i  (b_i),
      .out_valid_o(b_skid_valid),
      .out_ready_i(b_skid_ready),
      .out_data_o (b_skid)
  );

  // a response with an ID that was never issued is taken and dropped, as on the read side
  always_comb begin
    b_slot = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      b_select[c] = (b_skid.id == AXI_ID_W'(c));
      if (b_select[c]) b_slot = slot_head[c];
    end
  end

  assign b_known = (b_select != '0);
  assign b_skid_ready = b_known ? ((rsp_ready_i & b_select) != '0) : 1'b1;
  assign b_done = b_skid_valid && b_skid_ready && b_known;

  always_comb begin
    rsp_o = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      rsp_o[c].error = b_skid.resp[1];
    end
    rsp_valid_o = b_skid_valid ? b_select : '0;
  end

  // error capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_o <= 1'b0;
      error_o <= '0;
    end else begin
      error_valid_o <= b_done && b_skid.resp[1];
      error_o <= '{
          code: (b_skid.resp == AXI_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR,
          abort: 1'b1,
          info: entry_addr_q[b_slot]
      };
    end
  end

  assign idle_o = (queue_valid_q == '0) && (total_count_q == '0) && !aw_fifo_valid
      && !order_fifo_valid && !w_valid_o && !b_skid_valid;

  // assertions
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[c] |-> (req_i[c].addr[3:0] == '0)
        && ({1'b0, req_i[c].addr[11:4]} + 9'(req_i[c].len) < 9'd256));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[c] && !req_ready_o[c] |=> req_valid_i[c] && $stable(
        req_i[c]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni) queue_pop[c] |-> !read_clash[c]);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) b_skid_valid |-> b_known);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_skid_valid |-> (slot_fifo_valid & b_select) != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_done |-> entry_valid_q[b_slot]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) total_count_q <= CountWidth'(OUTSTANDING));
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));

endmodule
