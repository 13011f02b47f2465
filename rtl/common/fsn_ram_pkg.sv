package fsn_ram_pkg;

  // arrays of up to this many bits stay in flops
  localparam int unsigned FLOP_LIMIT = 4096;

  typedef enum logic {
    RAM_1RW  = 1'b0,
    RAM_1R1W = 1'b1
  } fsn_ram_kind_e;

  // macro tables, area in units of 0.01 um2 from the LEF outline grown by the 2 um placement
  // halo, in the order of the case items of the wrappers
  // fakeregfile_128x64 is left out, because its pins fail the detailed route at its own M4 straps
  function automatic int unsigned macro_count(fsn_ram_kind_e kind);
    return (kind == RAM_1RW) ? 15 : 2;
  endfunction

  function automatic int unsigned macro_depth(fsn_ram_kind_e kind, int unsigned index);
    if (kind == RAM_1R1W) begin
      return (index == 0) ? 32 : 64;
    end
    case (index)
      0: return 64;
      1: return 64;
      2: return 64;
      3: return 64;
      4: return 128;
      5: return 256;
      6: return 256;
      7: return 256;
      8: return 2048;
      9: return 256;
      10: return 256;
      11: return 512;
      12: return 32;
      13: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(fsn_ram_kind_e kind, int unsigned index);
    if (kind == RAM_1R1W) begin
      return (index == 0) ? 46 : 64;
    end
    case (index)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      8: return 39;
      9: return 64;
      10: return 128;
      11: return 8;
      12: return 46;
      13: return 20;
      default: return 22;
    endcase
  endfunction

  function automatic int unsigned macro_area(fsn_ram_kind_e kind, int unsigned index);
    if (kind == RAM_1R1W) begin
      return (index == 0) ? 20966 : 39552;
    end
    case (index)
      0: return 14455;
      1: return 17110;
      2: return 18630;
      3: return 189230;
      4: return 53043;
      5: return 56856;
      6: return 59478;
      7: return 327800;
      8: return 415070;
      9: return 95312;
      10: return 182336;
      11: return 37628;
      12: return 15322;
      13: return 14166;
      default: return 15033;
    endcase
  endfunction

  // banks of macros for the depth, each lane in columns of its own
  function automatic longint unsigned tiling_area(fsn_ram_kind_e kind, int unsigned index,
                                                  int unsigned depth, int unsigned lanes,
                                                  int unsigned lane_width);
    longint unsigned banks;
    longint unsigned columns;
    longint unsigned macro_rows;
    longint unsigned macro_bits;
    macro_rows = longint'(macro_depth(kind, index));
    macro_bits = longint'(macro_width(kind, index));
    banks = (longint'(depth) + macro_rows - 1) / macro_rows;
    columns = longint'(lanes) * ((longint'(lane_width) + macro_bits - 1) / macro_bits);
    return banks * columns * longint'(macro_area(kind, index));
  endfunction

  // the macro of least total area, the first of equal ones
  function automatic int unsigned best_macro(fsn_ram_kind_e kind, int unsigned depth,
                                             int unsigned lanes, int unsigned lane_width);
    int unsigned best;
    longint unsigned best_area;
    longint unsigned area;
    best = 0;
    best_area = tiling_area(kind, 0, depth, lanes, lane_width);
    for (int unsigned i = 1; i < macro_count(kind); i++) begin
      area = tiling_area(kind, i, depth, lanes, lane_width);
      if (area < best_area) begin
        best = i;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
