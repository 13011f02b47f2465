module fsn_cfe_check
  import fsn_pkg::*;
  import fsn_cfe_pkg::*;
#(
    parameter fsn_cfg_t CFG = FSN_CFG_LARGE
) (
    input logic [7:0] opcode_i,
    input logic [7:0] index_i,
    input logic [63:0] data_i,
    input logic last_i,
    input logic in_pass_i,
    input fsn_pass_t pass_i,
    input logic advanced_conflict_i,
    input logic [CHUNK_W-1:0] pool_chunks_i,
    input logic epoch_exhausted_i,
    output logic final_word_o,
    output logic error_o,
    output fsn_err_code_e code_o
);

  localparam logic [13:0] MaxExtent = 14'd8192;
  localparam logic [31:0] FloatOne = 32'h3F80_0000;
  localparam logic [CHUNK_W-1:0] MinPoolChunks = CHUNK_W'(3);
  localparam logic [MAX_RTS-1:0] BuildTargets = MAX_RTS'((1 << CFG.render_targets) - 1);

  // reserved bits of each word
  function automatic logic [63:0] reserved_mask(logic [7:0] op, logic [7:0] index);
    logic [63:0] plain;
    logic [63:0] rect;
    logic [63:0] face;
    plain = (index == 8'd0) ? 64'hFFFF_FFFF_FFFF_0000 : 64'h0;
    rect  = 64'hC000_C000_C000_C000;
    face  = 64'hFFFF_FF00_0000_8888;
    case (op)
      OP_PASS_BEGIN: begin
        if (index == 8'd0) return 64'hFFFF_FFFF_FFC0_0000;
        if (index == 8'd1) return 64'h0000_0000_C000_C000;
        if (index == 8'd2) return 64'hFFFF_0000_0000_0000;
        if (index == 8'd3) return 64'hFFFF_FF00_0000_0000;
        if (index[1:0] == 2'd2 || index[1:0] == 2'd3) return 64'hFFFF_FF00_0000_0000;
        return 64'h0;
      end
      OP_VIEWPORT: return (index == 8'd1) ? rect : plain;
      OP_SCISSOR: return (index == 8'd1) ? rect : 64'hFFFF_FFFF_FFFE_0000;
      OP_RASTER: return 64'hFFFF_FFFF_FFF0_0000;
      OP_DEPTH: return 64'hFFFF_FFFF_FF80_0000;
      OP_STENCIL: return (index == 8'd0) ? 64'hFFFF_FFFF_FFFE_0000 : face;
      OP_BLEND_TARGET: return (index == 8'd0) ? 64'hFFFF_FFFF_FFFC_0000 : 64'hFFFF_F000_00E0_E0FE;
      OP_DITHER: return 64'hFFFF_FFFF_FFFE_0000;
      OP_DRAW: return (index == 8'd0) ? 64'h0000_0000_FFE0_0000 : 64'hFFFF_FFFF_0000_0000;
      default: return plain;
    endcase
  endfunction

  function automatic logic float_nonfinite(logic [7:0] exponent);
    return exponent == 8'hFF;
  endfunction

  function automatic logic half_nonfinite(logic [4:0] exponent);
    return exponent == 5'h1F;
  endfunction

  function automatic logic extent_bad(logic [13:0] value);
    return (value == '0) || (value > MaxExtent);
  endfunction

  function automatic logic [1:0] pixel_bytes_log2(fsn_color_format_e format);
    case (format)
      FMT_RGB565: return 2'd1;
      FMT_RGBA16F: return 2'd3;
      default: return 2'd2;
    endcase
  endfunction

  logic is_header;
  logic [7:0] length;
  logic known;
  logic in_packet;
  logic final_word;
  logic [1:0] target;
  logic [1:0] target_word;
  logic target_enabled;
  fsn_color_format_e target_format;
  logic [19:0] row_bytes;

  logic error_opcode;
  logic error_length;
  logic error_phase;
  logic error_reserved;
  logic error_range;
  logic error_combination;
  logic error_pool;
  logic error_epoch;

  assign is_header = (index_i == 8'd0);
  assign length = packet_length(opcode_i);
  assign known = (length != 8'd0);
  assign in_packet = (index_i < length);
  assign final_word = (index_i == length - 8'd1);

  assign target = 2'((index_i - 8'd4) >> 2);
  assign target_word = 2'(index_i - 8'd4);
  assign target_enabled = pass_i.target_enable[target];
  assign target_format = fsn_color_format_e'(data_i[61:60]);
  assign row_bytes = 20'(pass_i.width) << (pixel_bytes_log2(
      target_format
  ) + (data_i[62] ? 3'd2 : 3'd0));

  // field checks
  always_comb begin
    error_opcode = is_header && !known;
    error_length = known && ((is_header && data_i[15:8] != length) ||
        (last_i && index_i < length - 8'd1) || (!last_i && final_word));
    error_phase = is_header && (opcode_i == OP_DRAW || opcode_i == OP_PASS_END) && !in_pass_i;
    error_reserved = known && in_packet && ((data_i & reserved_mask(opcode_i, index_i)) != '0);
    error_range = 1'b0;
    error_combination = 1'b0;
    error_pool = 1'b0;
    error_epoch = 1'b0;

    if (known && in_packet) begin
      case (opcode_i)
        OP_PASS_BEGIN: begin
          case (index_i)
            8'd0: begin
              error_range = (data_i[19:16] == '0);
              error_combination = (data_i[19:16] & ~BuildTargets) != '0;
            end
            8'd1: begin
              error_range = extent_bad(data_i[13:0]) || extent_bad(data_i[29:16]) ||
                  ((pass_i.depth_format == DEPTH_D24S8) ?
                   (data_i[63:56] != '0) : (data_i[63:32] > FloatOne));
            end
            8'd2, 8'd3: error_range = (data_i[3:0] != '0);
            default: begin
              if (target_enabled) begin
                case (target_word)
                  2'd0: begin
                    error_range = (data_i[3:0] != '0) || (data_i[43:40] != '0) || (data_i[59:40] < row_bytes);
                  end
                  2'd1: begin
                    if (!pass_i.target[target].load) begin
                      case (pass_i.target[target].format)
                        FMT_RGB565: error_combination = (data_i[63:16] != '0);
                        FMT_RGBA16F: begin
                          error_range = half_nonfinite(data_i[14:10]) ||
                              half_nonfinite(data_i[30:26]) || half_nonfinite(data_i[46:42]) ||
                              half_nonfinite(data_i[62:58]);
                        end
                        default: error_combination = (data_i[63:32] != '0);
                      endcase
                    end
                  end
                  default: error_range = (data_i[3:0] != '0);
                endcase
              end
            end
          endcase
          if (final_word) begin
            error_epoch = epoch_exhausted_i;
            error_pool  = (pool_chunks_i < MinPoolChunks);
          end
        end
        OP_VIEWPORT: begin
          if (index_i == 8'd1) begin
            error_range = (data_i[13:0] >= MaxExtent) || (data_i[29:16] >= MaxExtent) ||
                extent_bad(data_i[45:32]) || extent_bad(data_i[61:48]);
          end else if (index_i == 8'd2) begin
            error_range = (data_i[31:0] > FloatOne) || (data_i[63:32] > FloatOne);
          end
        end
        OP_SCISSOR: begin
          if (index_i == 8'd1) begin
            error_range = (data_i[13:0] > data_i[45:32]) || (data_i[29:16] > data_i[61:48]) ||
                (data_i[45:32] > MaxExtent) || (data_i[61:48] > MaxExtent);
          end
        end
        OP_BLEND_TARGET: begin
          if (index_i == 8'd0) begin
            error_range = (32'(data_i[17:16]) >= CFG.render_targets);
          end else begin
            error_range = (data_i[12:8] > 5'(BLEND_HSL_LUMINOSITY)) || (data_i[20:16] > 5'(BLEND_HSL_LUMINOSITY)) ||
                (data_i[27:24] == 4'hF) || (data_i[31:28] == 4'hF) || (data_i[35:32] == 4'hF) ||
                (data_i[39:36] == 4'hF);
            error_combination = (advanced(data_i[12:8]) || advanced(data_i[20:16])) &&
                (data_i[12:8] != data_i[20:16]);
          end
        end
        OP_BLEND_CONSTANT: begin
          if (index_i != 8'd0) begin
            error_range = float_nonfinite(data_i[30:23]) || float_nonfinite(data_i[62:55]);
          end
        end
        OP_DRAW: begin
          if (index_i == 8'd0) begin
            error_range = (data_i[17:16] == 2'd3);
            error_combination = advanced_conflict_i;
          end else begin
            error_range = (data_i[31:0] == '0);
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    error_o = 1'b1;
    if (error_opcode) code_o = ERR_OPCODE;
    else if (error_length) code_o = ERR_LENGTH;
    else if (error_phase) code_o = ERR_PHASE;
    else if (error_reserved) code_o = ERR_RESERVED;
    else if (error_range) code_o = ERR_RANGE;
    else if (error_combination) code_o = ERR_COMBINATION;
    else if (error_epoch) code_o = ERR_RANGE;
    else if (error_pool) code_o = ERR_POOL_TOO_SMALL;
    else begin
      code_o  = ERR_NONE;
      error_o = 1'b0;
    end
  end

  assign final_word_o = final_word;

endmodule
