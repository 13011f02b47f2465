module fsn_wout_crc (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         start_i,
    input  logic         valid_i,
    input  logic [127:0] data_i,
    input  logic [  4:0] bytes_i,
    input  logic         last_i,
    output logic         done_o,
    output logic [ 31:0] crc_o
);

  localparam logic [31:0] Polynomial = 32'hedb8_8320;
  localparam int unsigned Counts = 8;
  localparam int unsigned Parts = 4;

  // The register is linear, so a beat of n bytes is the state advanced over n
  // zero bytes plus the beat's own contribution from a zero state. That
  // contribution is the same for the n bytes moved to the top of the beat,
  // because leading zero bytes leave a zero state unchanged.
  function automatic logic [31:0] advance(logic [31:0] state, logic [127:0] data,
                                          int unsigned bytes);
    for (int b = 0; b < bytes; b++) begin
      state ^= 32'(data[8*b+:8]);
      for (int k = 0; k < 8; k++) state = (state >> 1) ^ (Polynomial & {32{state[0]}});
    end
    return state;
  endfunction

  // Each bit of a term or of an advanced state is the parity of a fixed set of input bits. The
  // sets are worked out here, so that synthesis builds one balanced xor tree for each bit, where
  // the bytewise loop left chains of some 40 gates.
  typedef logic [31:0][31:0] masks_t;

  function automatic masks_t transpose(masks_t columns);
    masks_t rows;
    for (int k = 0; k < 32; k++) begin
      for (int j = 0; j < 32; j++) rows[k][j] = columns[j][k];
    end
    return rows;
  endfunction

  function automatic logic [Parts-1:0][31:0][31:0] term_masks();
    logic [Parts-1:0][31:0][31:0] masks;
    masks_t columns;
    for (int p = 0; p < Parts; p++) begin
      for (int j = 0; j < 32; j++) columns[j] = advance('0, 128'(1) << (32 * p + j), 16);
      masks[p] = transpose(columns);
    end
    return masks;
  endfunction

  function automatic masks_t shift_masks(int unsigned bytes);
    masks_t columns;
    for (int j = 0; j < 32; j++) columns[j] = advance(32'(1) << j, '0, bytes);
    return transpose(columns);
  endfunction

  // align
  logic align_valid_q;
  logic align_last_q;
  logic [2:0] align_count_q;
  logic [127:0] align_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_valid_q <= 1'b0;
      align_last_q  <= 1'b0;
    end else begin
      align_valid_q <= valid_i && !start_i;
      align_last_q  <= valid_i && last_i && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      align_count_q <= 3'((bytes_i >> 1) - 5'd1);
      align_data_q  <= data_i << (8 * (16 - int'(bytes_i)));
    end
  end

  // data term
  // Each word of the beat is advanced alone and the four are summed a cycle later, because
  // the xor tree of a whole beat does not fit one cycle.
  logic term_valid_q;
  logic term_last_q;
  logic [2:0] term_count_q;
  logic [Parts-1:0][31:0] term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
      term_last_q  <= 1'b0;
    end else begin
      term_valid_q <= align_valid_q && !start_i;
      term_last_q  <= align_last_q && !start_i;
    end
  end

  localparam logic [Parts-1:0][31:0][31:0] TermMasks = term_masks();

  always_ff @(posedge clk_i) begin
    if (align_valid_q) begin
      term_count_q <= align_count_q;
      for (int p = 0; p < Parts; p++) begin
        for (int k = 0; k < 32; k++) term_q[p][k] <= ^(align_data_q[32*p+:32] & TermMasks[p][k]);
      end
    end
  end

  // sum of the words
  logic sum_valid_q;
  logic sum_last_q;
  logic [2:0] sum_count_q;
  logic [31:0] sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_last_q  <= 1'b0;
    end else begin
      sum_valid_q <= term_valid_q && !start_i;
      sum_last_q  <= term_last_q && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (term_valid_q) begin
      sum_count_q <= term_count_q;
      sum_q <= (term_q[0] ^ term_q[1]) ^ (term_q[2] ^ term_q[3]);
    end
  end

  // state, one beat a clock
  logic [31:0] state_q;
  logic [Counts-1:0][31:0] shifted;

  for (genvar c = 0; c < Counts; c++) begin : g_count
    localparam masks_t Masks = shift_masks(2 * (c + 1));

    for (genvar k = 0; k < 32; k++) begin : g_bit
      assign shifted[c][k] = ^(state_q & Masks[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '1;
      done_o  <= 1'b0;
    end else begin
      done_o <= sum_valid_q && sum_last_q && !start_i;
      if (start_i) state_q <= '1;
      else if (sum_valid_q) state_q <= shifted[sum_count_q] ^ sum_q;
    end
  end

  assign crc_o = ~state_q;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> (bytes_i != '0) && (bytes_i <= 5'd16) && !bytes_i[0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(data_i));

endmodule
