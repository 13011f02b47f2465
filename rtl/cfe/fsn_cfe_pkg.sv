package fsn_cfe_pkg;
  import fsn_pkg::*;

  typedef enum logic [7:0] {
    OP_PASS_BEGIN     = 8'h01,
    OP_PASS_END       = 8'h02,
    OP_VIEWPORT       = 8'h10,
    OP_SCISSOR        = 8'h11,
    OP_RASTER         = 8'h12,
    OP_DEPTH          = 8'h13,
    OP_STENCIL        = 8'h14,
    OP_BLEND_TARGET   = 8'h15,
    OP_BLEND_CONSTANT = 8'h16,
    OP_DITHER         = 8'h17,
    OP_DRAW           = 8'h20
  } opcode_e;

  localparam int unsigned BeginWords = 4 + 4 * MAX_RTS;

  function automatic logic [7:0] packet_length(logic [7:0] op);
    case (op)
      OP_PASS_BEGIN: return 8'(BeginWords);
      OP_PASS_END: return 8'd1;
      OP_VIEWPORT: return 8'd3;
      OP_SCISSOR: return 8'd2;
      OP_RASTER: return 8'd1;
      OP_DEPTH: return 8'd1;
      OP_STENCIL: return 8'd3;
      OP_BLEND_TARGET: return 8'd2;
      OP_BLEND_CONSTANT: return 8'd3;
      OP_DITHER: return 8'd1;
      OP_DRAW: return 8'd2;
      default: return 8'd0;
    endcase
  endfunction

  function automatic logic advanced(logic [4:0] equation);
    return equation >= 5'(BLEND_MULTIPLY);
  endfunction

endpackage
