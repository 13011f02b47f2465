module fsn_cfe_slots
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    localparam int unsigned Slots = STATE_SETS,
    localparam int unsigned SlotWidth = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic need_new_i,
    input logic issue_i,
    input fsn_state_t state_i,
    input logic release_valid_i,
    input logic [SlotWidth-1:0] release_i,
    input logic clear_i,
    output logic ok_o,
    output logic [SlotWidth-1:0] slot_o,
    output logic [Slots-1:0] used_o,
    output logic fill_valid_o,
    output logic [SlotWidth-1:0] fill_o,
    output fsn_state_t [Slots-1:0] state_o
);

  localparam int unsigned CountWidth = 8;
  localparam logic [CountWidth-1:0] CountMax = '1;

  logic [Slots-1:0][CountWidth-1:0] count_q;
  logic [SlotWidth-1:0] current_q;
  logic issued_q;
  logic [SlotWidth-1:0] issued_slot_q;
  logic current_valid_q;
  fsn_state_t [Slots-1:0] table_q;
  logic [Slots-1:0] free;
  logic [SlotWidth-1:0] free_slot;
  logic any_free;

  // free slots
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      free[s] = (count_q[s] == '0) && !(current_valid_q && current_q == SlotWidth'(s));
    end
  end

  always_comb begin
    free_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (free[s]) begin
        free_slot = SlotWidth'(s);
      end
    end
  end

  assign any_free = |free;
  assign ok_o = need_new_i ? any_free : (count_q[current_q] != CountMax);
  assign slot_o = need_new_i ? free_slot : current_q;
  assign state_o = table_q;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      used_o[s] = !free[s];
    end
  end

  // reference counts
  // A count rises in the cycle after its draw, which the parser's flow control leaves no
  // time for. The slot is the current one by then, so it is never free in between, and
  // draws are two words apart, so the next check of the count sees the rise.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      current_q <= '0;
      current_valid_q <= 1'b0;
      issued_q <= 1'b0;
      issued_slot_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
      current_valid_q <= 1'b0;
      issued_q <= 1'b0;
    end else begin
      issued_q <= issue_i && ok_o;
      issued_slot_q <= slot_o;
      for (int s = 0; s < Slots; s++) begin
        logic up;
        logic down;
        up   = issued_q && (issued_slot_q == SlotWidth'(s));
        down = release_valid_i && (release_i == SlotWidth'(s)) && (count_q[s] != '0);
        if (up && !down) begin
          count_q[s] <= count_q[s] + 1'b1;
        end else if (down && !up) begin
          count_q[s] <= count_q[s] - 1'b1;
        end
      end
      if (issue_i && ok_o) begin
        current_q <= slot_o;
        current_valid_q <= 1'b1;
      end
    end
  end

  // slot contents, and a fill reported with the table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
      fill_valid_o <= 1'b0;
      fill_o <= '0;
    end else begin
      fill_valid_o <= issue_i && ok_o && need_new_i;
      fill_o <= free_slot;
      if (issue_i && ok_o && need_new_i) begin
        table_q[free_slot] <= state_i;
      end
    end
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> ok_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) issued_q |-> !issue_i && !clear_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) issued_q |-> current_valid_q && current_q == issued_slot_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_valid_i && !clear_i |-> count_q[release_i] != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i && need_new_i |-> free[slot_o]);

endmodule
