module fsn_rast_hiz
  import fsn_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE,
    parameter type hiz_tighten_t = logic,
    localparam int unsigned BlockIdxW = 2 * ($clog2(CFG.tile_size) - 3)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic started_i,

    // quad at the rasterizer output, and the one that follows it
    input logic [BlockIdxW:0] index_i,
    input logic advance_i,
    input logic [BlockIdxW:0] next_index_i,
    input zfix_t depth_low_i,
    input zfix_t depth_high_i,
    input zfix_t write_low_i,
    input zfix_t write_high_i,
    input fsn_cmp_e func_i,
    input logic test_i,
    input logic may_lower_i,
    input logic may_raise_i,
    input logic loosen_i,
    output logic keep_o,

    // tile start
    input logic start_i,
    input logic start_buffer_i,
    input logic start_reload_i,
    input zfix_t clear_low_i,
    input zfix_t clear_high_i,
    input logic [1:0] parity_i,

    input logic tighten_valid_i,
    input hiz_tighten_t tighten_i
);

  localparam int unsigned Entries = 2 << BlockIdxW;
  localparam zfix_t DepthTop = zfix_t'(1) << 48;

  typedef struct packed {
    zfix_t low;
    zfix_t high;
    logic [HIZ_COUNT_W-1:0] count;
  } bound_t;

  localparam bound_t Unbounded = '{low: '0, high: DepthTop, count: '0};

  bound_t [Entries-1:0] bound_q;
  logic over;
  logic under;
  logic fails;
  logic tight_valid_q;
  hiz_tighten_t tight_q;
  logic [BlockIdxW:0] tight_index;
  logic tight_ok;
  bound_t tight_entry;
  bound_t loose_entry;

  // The bound of the output quad is read a cycle ahead, with that cycle's updates, so that the
  // test starts from a register rather than from a read of the whole table.
  bound_t [Entries-1:0] bound_next;
  bound_t entry_q;
  logic [BlockIdxW:0] entry_index;

  assign entry_index = advance_i ? next_index_i : index_i;

  always_ff @(posedge clk_i) begin
    entry_q <= bound_next[entry_index];
  end

  // test against the bound as it is when the beat is first offered
  assign over  = depth_low_i > entry_q.high;
  assign under = depth_high_i < entry_q.low;

  always_comb begin
    unique case (func_i)
      CMP_NEVER: fails = 1'b1;
      CMP_LESS, CMP_LEQUAL: fails = over;
      CMP_GREATER, CMP_GEQUAL: fails = under;
      CMP_EQUAL: fails = over || under;
      default: fails = 1'b0;
    endcase
  end

  assign keep_o = !(test_i && fails);

  // Tightenings are registered on entry and apply only when the depth unit had seen
  // every loosening quad of the block. One that meets a loosening of the same bound is
  // dropped, which keeps the two updates apart at no risk.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tight_valid_q <= 1'b0;
    end else begin
      tight_valid_q <= tighten_valid_i && !abort_i && started_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tighten_valid_i) begin
      tight_q <= tighten_i;
    end
  end

  assign tight_index = {tight_q.buffer, tight_q.block};
  assign tight_ok = tight_valid_q && !abort_i && (tight_q.parity == parity_i[tight_q.buffer]) &&
      (tight_q.count == bound_q[tight_index].count) && !(loosen_i && (tight_index == index_i));

  always_comb begin
    tight_entry = bound_q[tight_index];
    if (tight_q.low > tight_entry.low) tight_entry.low = tight_q.low;
    if (tight_q.high < tight_entry.high) tight_entry.high = tight_q.high;

    loose_entry = entry_q;
    if (may_lower_i && (write_low_i < loose_entry.low)) loose_entry.low = write_low_i;
    if (may_raise_i && (write_high_i > loose_entry.high)) loose_entry.high = write_high_i;
    loose_entry.count = loose_entry.count + 1'b1;
  end

  always_comb begin
    bound_next = bound_q;
    if (abort_i) begin
      for (int e = 0; e < Entries; e++) begin
        bound_next[e] = Unbounded;
      end
    end else if (start_i) begin
      for (int e = 0; e < Entries / 2; e++) begin
        bound_next[{
          start_buffer_i, BlockIdxW'(e)
        }] = start_reload_i ? Unbounded :
        '{low: clear_low_i, high: clear_high_i, count: '0};
      end
    end else begin
      if (tight_ok) begin
        bound_next[tight_index] = tight_entry;
      end
      if (loosen_i) begin
        bound_next[index_i] = loose_entry;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < Entries; e++) begin
        bound_q[e] <= Unbounded;
      end
    end else begin
      bound_q <= bound_next;
    end
  end

  // the entry read ahead is the bound of the output quad, once that quad is known
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_i && !$isunknown(
      index_i
  ) |-> entry_q == bound_q[index_i]);

  // A conservative bound holds every stored value, so low can pass high by one step at most.
  for (genvar e = 0; e < Entries; e++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     bound_q[e].low <= bound_q[e].high + 1'b1);
  end

endmodule
