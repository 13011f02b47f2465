package fsn_cbe_advanced_pkg;
  import fsn_pkg::*;

  localparam int unsigned RegWidth = 7;
  localparam int unsigned OffsetWidth = 6;

  typedef logic [RegWidth-1:0] reg_t;
  typedef logic [OffsetWidth-1:0] offset_t;

  localparam f32_t One = 32'h3f80_0000;

  typedef enum logic [3:0] {
    OP_NONE,
    OP_LOAD,
    OP_OUT,
    OP_ADD,
    OP_SUB,
    OP_MUL,
    OP_RCP,
    OP_SQRT,
    OP_MIN,
    OP_MAX,
    OP_LT,
    OP_LE,
    OP_SEL,
    OP_ABS
  } op_e;

  typedef enum logic [4:0] {
    SEG_PROLOGUE,
    SEG_MULTIPLY,
    SEG_SCREEN,
    SEG_OVERLAY,
    SEG_DARKEN,
    SEG_LIGHTEN,
    SEG_COLORDODGE,
    SEG_COLORBURN,
    SEG_HARDLIGHT,
    SEG_SOFTLIGHT,
    SEG_DIFFERENCE,
    SEG_EXCLUSION,
    SEG_PREP_HUE,
    SEG_PREP_SATURATION,
    SEG_PREP_COLOR,
    SEG_PREP_LUMINOSITY,
    SEG_SET_SATURATION,
    SEG_SET_LUMINOSITY,
    SEG_EPILOGUE
  } segment_e;

  // a vector instruction issues to the three color lanes at once. Its operands
  // in the vector range (16 to 63) step with the lane, and the others stay
  // fixed. A scalar instruction runs in lane 0 and never writes a vector
  // register.
  typedef struct packed {
    op_e  op;
    logic vector;
    logic last;
    reg_t dst;
    reg_t a;
    reg_t b;
    reg_t c;
  } instr_t;

  // register map
  localparam reg_t RegZero = 7'd0;
  localparam reg_t RegOne = 7'd1;
  localparam reg_t RegHalf = 7'd2;
  localparam reg_t RegQuarter = 7'd3;
  localparam reg_t RegTwo = 7'd4;
  localparam reg_t RegThree = 7'd5;
  localparam reg_t RegTwelve = 7'd6;
  localparam reg_t RegSixteen = 7'd7;
  localparam reg_t RegLumRed = 7'd8;
  localparam reg_t RegLumGreen = 7'd9;
  localparam reg_t RegLumBlue = 7'd10;

  localparam reg_t RegSrc = 7'd16;
  localparam reg_t RegDst = 7'd19;
  localparam reg_t RegCs = 7'd22;
  localparam reg_t RegCd = 7'd25;
  localparam reg_t RegF = 7'd28;
  localparam reg_t RegRes = 7'd31;
  localparam reg_t RegA = 7'd34;
  localparam reg_t RegB = 7'd37;
  localparam reg_t RegC = 7'd40;
  localparam reg_t RegD = 7'd43;
  localparam reg_t RegG = 7'd46;
  localparam reg_t RegH = 7'd49;
  localparam reg_t RegK = 7'd52;
  localparam int unsigned VectorEnd = 55;

  localparam reg_t RegSrcAlpha = 7'd64;
  localparam reg_t RegDstAlpha = 7'd65;
  localparam reg_t RegResAlpha = 7'd66;
  localparam reg_t RegP0 = 7'd67;
  localparam reg_t RegP1 = 7'd68;
  localparam reg_t RegP2 = 7'd69;
  localparam reg_t RegT0 = 7'd70;
  localparam int unsigned ScalarEnd = 86;

  function automatic f32_t constant_value(int unsigned index);
    case (index)
      1: return 32'h3f80_0000;
      2: return 32'h3f00_0000;
      3: return 32'h3e80_0000;
      4: return 32'h4000_0000;
      5: return 32'h4040_0000;
      6: return 32'h4140_0000;
      7: return 32'h4180_0000;
      8: return 32'h3e99_999a;
      9: return 32'h3f17_0a3d;
      10: return 32'h3de1_47ae;
      default: return 32'h0000_0000;
    endcase
  endfunction

  function automatic logic writable(int unsigned index);
    return (index >= int'(RegSrc) && index < VectorEnd) ||
        (index >= int'(RegSrcAlpha) && index < ScalarEnd);
  endfunction

  function automatic reg_t temp(logic [3:0] index);
    return RegT0 + reg_t'(index);
  endfunction

  // micro-program
  function automatic instr_t scalar(op_e op, reg_t dst, reg_t a, reg_t b = RegZero,
                                    reg_t c = RegZero);
    return '{op: op, vector: 1'b0, last: 1'b0, dst: dst, a: a, b: b, c: c};
  endfunction

  function automatic instr_t vector(op_e op, reg_t dst, reg_t a, reg_t b = RegZero,
                                    reg_t c = RegZero);
    return '{op: op, vector: 1'b1, last: 1'b0, dst: dst, a: a, b: b, c: c};
  endfunction

  function automatic instr_t last(instr_t instr);
    instr_t marked = instr;
    marked.last = 1'b1;
    return marked;
  endfunction

  function automatic instr_t copy(reg_t dst, reg_t a);
    return vector(OP_SEL, dst, a, RegZero, RegOne);
  endfunction

  // lum(x) into dst, through temp(0) to temp(2)
  function automatic instr_t lum(reg_t dst, reg_t x, int unsigned step);
    case (step)
      0: return scalar(OP_MUL, temp(0), RegLumRed, x);
      1: return scalar(OP_MUL, temp(1), RegLumGreen, x + 7'd1);
      2: return scalar(OP_MUL, temp(2), RegLumBlue, x + 7'd2);
      3: return scalar(OP_ADD, temp(0), temp(0), temp(1));
      default: return scalar(OP_ADD, dst, temp(0), temp(2));
    endcase
  endfunction

  // mn(x) and mx(x) into low and high
  function automatic instr_t extremes(reg_t low, reg_t high, reg_t x, int unsigned step);
    case (step)
      0: return scalar(OP_MIN, low, x, x + 7'd1);
      1: return scalar(OP_MAX, high, x, x + 7'd1);
      2: return scalar(OP_MIN, low, low, x + 7'd2);
      default: return scalar(OP_MAX, high, high, x + 7'd2);
    endcase
  endfunction

  // the load step clamps the operands on their way in
  function automatic instr_t prologue(offset_t offset);
    case (offset)
      0: return scalar(OP_LOAD, RegZero, RegZero);
      1: return scalar(OP_RCP, temp(3), RegSrcAlpha);
      2: return scalar(OP_RCP, temp(4), RegDstAlpha);
      3: return scalar(OP_SUB, temp(5), RegOne, RegDstAlpha);
      4: return scalar(OP_SUB, temp(6), RegOne, RegSrcAlpha);
      5: return scalar(OP_LT, temp(7), RegZero, RegSrcAlpha);
      6: return scalar(OP_LT, temp(8), RegZero, RegDstAlpha);
      7: return scalar(OP_MUL, RegP0, RegSrcAlpha, RegDstAlpha);
      8: return scalar(OP_MUL, RegP1, RegSrcAlpha, temp(5));
      9: return scalar(OP_MUL, RegP2, RegDstAlpha, temp(6));
      10: return vector(OP_MUL, RegCs, RegSrc, temp(3));
      11: return vector(OP_MUL, RegCd, RegDst, temp(4));
      12: return vector(OP_SEL, RegCs, RegCs, RegZero, temp(7));
      default: return last(vector(OP_SEL, RegCd, RegCd, RegZero, temp(8)));
    endcase
  endfunction

  function automatic instr_t screen(offset_t offset);
    case (offset)
      0: return vector(OP_ADD, RegA, RegCs, RegCd);
      1: return vector(OP_MUL, RegB, RegCs, RegCd);
      default: return last(vector(OP_SUB, RegF, RegA, RegB));
    endcase
  endfunction

  // overlay and hard light differ only in the operand that picks the branch
  function automatic instr_t overlay(offset_t offset, reg_t selector);
    case (offset)
      0: return vector(OP_MUL, RegA, RegTwo, RegCs);
      1: return vector(OP_SUB, RegB, RegOne, RegCs);
      2: return vector(OP_SUB, RegC, RegOne, RegCd);
      3: return vector(OP_LE, RegK, selector, RegHalf);
      4: return vector(OP_MUL, RegA, RegA, RegCd);
      5: return vector(OP_MUL, RegB, RegTwo, RegB);
      6: return vector(OP_MUL, RegB, RegB, RegC);
      7: return vector(OP_SUB, RegB, RegOne, RegB);
      default: return last(vector(OP_SEL, RegF, RegA, RegB, RegK));
    endcase
  endfunction

  function automatic instr_t color_dodge(offset_t offset);
    case (offset)
      0: return vector(OP_SUB, RegA, RegOne, RegCs);
      1: return vector(OP_LT, RegB, RegCs, RegOne);
      2: return vector(OP_LE, RegC, RegCd, RegZero);
      3: return vector(OP_RCP, RegA, RegA);
      4: return vector(OP_MUL, RegA, RegCd, RegA);
      5: return vector(OP_MIN, RegA, RegOne, RegA);
      6: return vector(OP_SEL, RegA, RegA, RegOne, RegB);
      default: return last(vector(OP_SEL, RegF, RegZero, RegA, RegC));
    endcase
  endfunction

  function automatic instr_t color_burn(offset_t offset);
    case (offset)
      0: return vector(OP_RCP, RegA, RegCs);
      1: return vector(OP_SUB, RegB, RegOne, RegCd);
      2: return vector(OP_LE, RegC, RegCs, RegZero);
      3: return vector(OP_LT, RegD, RegCd, RegOne);
      4: return vector(OP_MUL, RegA, RegB, RegA);
      5: return vector(OP_MIN, RegA, RegOne, RegA);
      6: return vector(OP_SUB, RegA, RegOne, RegA);
      7: return vector(OP_SEL, RegA, RegZero, RegA, RegC);
      default: return last(vector(OP_SEL, RegF, RegA, RegOne, RegD));
    endcase
  endfunction

  // all three branches are evaluated and the last two steps pick one
  function automatic instr_t soft_light(offset_t offset);
    case (offset)
      0: return vector(OP_SQRT, RegH, RegCd);
      1: return vector(OP_MUL, RegA, RegTwo, RegCs);
      2: return vector(OP_SUB, RegB, RegOne, RegCd);
      3: return vector(OP_MUL, RegG, RegSixteen, RegCd);
      4: return vector(OP_LE, RegK, RegCs, RegHalf);
      5: return vector(OP_SUB, RegC, RegA, RegOne);
      6: return vector(OP_SUB, RegA, RegOne, RegA);
      7: return vector(OP_SUB, RegG, RegG, RegTwelve);
      8: return vector(OP_MUL, RegA, RegA, RegCd);
      9: return vector(OP_MUL, RegD, RegC, RegCd);
      10: return vector(OP_MUL, RegG, RegG, RegCd);
      11: return vector(OP_MUL, RegA, RegA, RegB);
      12: return vector(OP_ADD, RegG, RegG, RegThree);
      13: return vector(OP_SUB, RegA, RegCd, RegA);
      14: return vector(OP_MUL, RegD, RegD, RegG);
      15: return vector(OP_ADD, RegD, RegCd, RegD);
      16: return vector(OP_SUB, RegH, RegH, RegCd);
      17: return vector(OP_MUL, RegH, RegC, RegH);
      18: return vector(OP_ADD, RegH, RegCd, RegH);
      19: return vector(OP_LE, RegB, RegCd, RegQuarter);
      20: return vector(OP_SEL, RegH, RegD, RegH, RegB);
      default: return last(vector(OP_SEL, RegF, RegA, RegH, RegK));
    endcase
  endfunction

  function automatic instr_t exclusion(offset_t offset);
    case (offset)
      0: return vector(OP_ADD, RegA, RegCs, RegCd);
      1: return vector(OP_MUL, RegB, RegTwo, RegCs);
      2: return vector(OP_MUL, RegB, RegB, RegCd);
      default: return last(vector(OP_SUB, RegF, RegA, RegB));
    endcase
  endfunction

  // the HSL equations copy the color to adjust into F, then take the target
  // saturation into temp(11) and the target luminosity into temp(12).
  function automatic instr_t prepare(offset_t offset, reg_t color, reg_t saturation,
                                     reg_t luminosity, logic with_saturation);
    if (offset == 0) begin
      return copy(RegF, color);
    end
    if (with_saturation && offset < 6) begin
      if (offset == 5) begin
        return scalar(OP_SUB, temp(11), temp(10), temp(9));
      end
      return extremes(temp(9), temp(10), saturation, int'(offset) - 1);
    end
    if (offset == (with_saturation ? 10 : 5)) begin
      return last(lum(temp(12), luminosity, 4));
    end
    return lum(temp(12), luminosity, int'(offset) - (with_saturation ? 6 : 1));
  endfunction

  function automatic instr_t set_saturation(offset_t offset);
    if (offset < 4) begin
      return extremes(temp(13), temp(14), RegF, int'(offset));
    end
    case (offset)
      4: return scalar(OP_SUB, temp(14), temp(14), temp(13));
      5: return scalar(OP_LT, temp(15), RegZero, temp(14));
      6: return scalar(OP_RCP, temp(14), temp(14));
      7: return vector(OP_SUB, RegA, RegF, temp(13));
      8: return vector(OP_MUL, RegA, RegA, temp(11));
      9: return vector(OP_MUL, RegA, RegA, temp(14));
      default: return last(vector(OP_SEL, RegF, RegA, RegZero, temp(15)));
    endcase
  endfunction

  // setlum, then clipcolor with l in temp(9), lo in temp(10) and hi in temp(11)
  function automatic instr_t set_luminosity(offset_t offset);
    if (offset < 5) begin
      return lum(temp(13), RegF, int'(offset));
    end
    if (offset >= 7 && offset < 12) begin
      return lum(temp(9), RegF, int'(offset) - 7);
    end
    if (offset >= 12 && offset < 16) begin
      return extremes(temp(10), temp(11), RegF, int'(offset) - 12);
    end
    case (offset)
      5: return scalar(OP_SUB, temp(13), temp(12), temp(13));
      6: return vector(OP_ADD, RegF, RegF, temp(13));
      16: return scalar(OP_LT, temp(14), temp(10), RegZero);
      17: return scalar(OP_LT, temp(15), RegOne, temp(11));
      18: return scalar(OP_SUB, temp(10), temp(9), temp(10));
      19: return scalar(OP_SUB, temp(11), temp(11), temp(9));
      20: return scalar(OP_SUB, temp(12), RegOne, temp(9));
      21: return scalar(OP_RCP, temp(10), temp(10));
      22: return scalar(OP_RCP, temp(11), temp(11));
      23: return vector(OP_SUB, RegA, RegF, temp(9));
      24: return vector(OP_MUL, RegA, RegA, temp(9));
      25: return vector(OP_MUL, RegA, RegA, temp(10));
      26: return vector(OP_ADD, RegA, temp(9), RegA);
      27: return vector(OP_SEL, RegF, RegA, RegF, temp(14));
      28: return vector(OP_SUB, RegB, RegF, temp(9));
      29: return vector(OP_MUL, RegB, RegB, temp(12));
      30: return vector(OP_MUL, RegB, RegB, temp(11));
      31: return vector(OP_ADD, RegB, temp(9), RegB);
      default: return last(vector(OP_SEL, RegF, RegB, RegF, temp(15)));
    endcase
  endfunction

  function automatic instr_t epilogue(offset_t offset);
    case (offset)
      0: return vector(OP_MUL, RegF, RegF, RegP0);
      1: return vector(OP_MUL, RegCs, RegCs, RegP1);
      2: return vector(OP_MUL, RegCd, RegCd, RegP2);
      3: return scalar(OP_ADD, RegP1, RegP0, RegP1);
      4: return vector(OP_ADD, RegF, RegF, RegCs);
      5: return scalar(OP_ADD, RegResAlpha, RegP1, RegP2);
      6: return vector(OP_ADD, RegRes, RegF, RegCd);
      default: return last(scalar(OP_OUT, RegZero, RegZero));
    endcase
  endfunction

  function automatic instr_t fetch(segment_e segment, offset_t offset);
    case (segment)
      SEG_PROLOGUE: return prologue(offset);
      SEG_MULTIPLY: return last(vector(OP_MUL, RegF, RegCs, RegCd));
      SEG_SCREEN: return screen(offset);
      SEG_OVERLAY: return overlay(offset, RegCd);
      SEG_DARKEN: return last(vector(OP_MIN, RegF, RegCs, RegCd));
      SEG_LIGHTEN: return last(vector(OP_MAX, RegF, RegCs, RegCd));
      SEG_COLORDODGE: return color_dodge(offset);
      SEG_COLORBURN: return color_burn(offset);
      SEG_HARDLIGHT: return overlay(offset, RegCs);
      SEG_SOFTLIGHT: return soft_light(offset);
      SEG_DIFFERENCE:
      return offset == 0 ? vector(OP_SUB, RegA, RegCd, RegCs) : last(vector(OP_ABS, RegF, RegA));
      SEG_EXCLUSION: return exclusion(offset);
      SEG_PREP_HUE: return prepare(offset, RegCs, RegCd, RegCd, 1'b1);
      SEG_PREP_SATURATION: return prepare(offset, RegCd, RegCs, RegCd, 1'b1);
      SEG_PREP_COLOR: return prepare(offset, RegCs, RegCs, RegCd, 1'b0);
      SEG_PREP_LUMINOSITY: return prepare(offset, RegCd, RegCd, RegCs, 1'b0);
      SEG_SET_SATURATION: return set_saturation(offset);
      SEG_SET_LUMINOSITY: return set_luminosity(offset);
      default: return epilogue(offset);
    endcase
  endfunction

  // codes outside the advanced range run the multiply program
  function automatic segment_e body(fsn_blend_eq_e equation);
    case (equation)
      BLEND_SCREEN: return SEG_SCREEN;
      BLEND_OVERLAY: return SEG_OVERLAY;
      BLEND_DARKEN: return SEG_DARKEN;
      BLEND_LIGHTEN: return SEG_LIGHTEN;
      BLEND_COLORDODGE: return SEG_COLORDODGE;
      BLEND_COLORBURN: return SEG_COLORBURN;
      BLEND_HARDLIGHT: return SEG_HARDLIGHT;
      BLEND_SOFTLIGHT: return SEG_SOFTLIGHT;
      BLEND_DIFFERENCE: return SEG_DIFFERENCE;
      BLEND_EXCLUSION: return SEG_EXCLUSION;
      BLEND_HSL_HUE: return SEG_PREP_HUE;
      BLEND_HSL_SATURATION: return SEG_PREP_SATURATION;
      BLEND_HSL_COLOR: return SEG_PREP_COLOR;
      BLEND_HSL_LUMINOSITY: return SEG_PREP_LUMINOSITY;
      default: return SEG_MULTIPLY;
    endcase
  endfunction

  function automatic segment_e next_segment(segment_e segment, fsn_blend_eq_e equation);
    case (segment)
      SEG_PROLOGUE: return body(equation);
      SEG_PREP_HUE, SEG_PREP_SATURATION: return SEG_SET_SATURATION;
      SEG_PREP_COLOR, SEG_PREP_LUMINOSITY, SEG_SET_SATURATION: return SEG_SET_LUMINOSITY;
      SEG_EPILOGUE: return SEG_PROLOGUE;
      default: return SEG_EPILOGUE;
    endcase
  endfunction

  function automatic reg_t lane_register(reg_t index, logic per_lane, logic [1:0] lane);
    if (per_lane && index >= RegSrc && index < reg_t'(VectorEnd)) begin
      return index + reg_t'(lane);
    end
    return index;
  endfunction

  function automatic logic is_nan(logic [30:0] magnitude);
    return (magnitude[30:23] == 8'hff) && (magnitude[22:0] != '0);
  endfunction

  // a NaN or a negative value, -0.0 included, becomes +0.0
  function automatic f32_t clamp(f32_t value);
    if (is_nan(value[30:0]) || value[31]) begin
      return '0;
    end
    return (value[30:0] > One[30:0]) ? One : value;
  endfunction

  function automatic logic less(f32_t a, f32_t b);
    if (is_nan(a[30:0]) || is_nan(b[30:0]) || (a[30:0] == '0 && b[30:0] == '0)) begin
      return 1'b0;
    end
    if (a[31] != b[31]) begin
      return a[31];
    end
    return a[31] ? (a[30:0] > b[30:0]) : (a[30:0] < b[30:0]);
  endfunction

endpackage
