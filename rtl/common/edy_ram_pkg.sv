// One-port SRAM macros of the PDK and how the RAM wrapper picks one
package edy_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  localparam int unsigned MACRO_CHARGE = 400;

  typedef enum int unsigned {
    MACRO_64X21,
    MACRO_64X25,
    MACRO_64X28,
    MACRO_128X64,
    MACRO_256X32,
    MACRO_256X34,
    MACRO_64X256,
    MACRO_256X256,
    MACRO_2048X39
  } macro_e;

  localparam int unsigned N_MACRO = 9;

  function automatic int unsigned macro_depth(input macro_e kind);
    case (kind)
      MACRO_64X21, MACRO_64X25, MACRO_64X28, MACRO_64X256: return 64;
      MACRO_128X64: return 128;
      MACRO_256X32, MACRO_256X34, MACRO_256X256: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned macro_width(input macro_e kind);
    case (kind)
      MACRO_64X21: return 21;
      MACRO_64X25: return 25;
      MACRO_64X28: return 28;
      MACRO_128X64: return 64;
      MACRO_256X32: return 32;
      MACRO_256X34: return 34;
      MACRO_2048X39: return 39;
      default: return 256;
    endcase
  endfunction

  // Footprint in square micrometres including the 2 um placement halo on
  // every side, from the macro LEF sizes, plus a fixed charge per macro for
  // its power ring and pin escape so that we avoid fields of tiny macros
  function automatic int unsigned macro_area(input macro_e kind);
    case (kind)
      MACRO_64X21: return 145 + MACRO_CHARGE;
      MACRO_64X25: return 171 + MACRO_CHARGE;
      MACRO_64X28: return 186 + MACRO_CHARGE;
      MACRO_128X64: return 530 + MACRO_CHARGE;
      MACRO_256X32: return 569 + MACRO_CHARGE;
      MACRO_256X34: return 595 + MACRO_CHARGE;
      MACRO_64X256: return 1892 + MACRO_CHARGE;
      MACRO_256X256: return 3278 + MACRO_CHARGE;
      default: return 4151 + MACRO_CHARGE;
    endcase
  endfunction

  function automatic int unsigned tile_count(input macro_e kind, input int unsigned width,
                                             input int unsigned depth);
    int unsigned columns;
    int unsigned rows;
    columns = (width + macro_width(kind) - 1) / macro_width(kind);
    rows = (depth + macro_depth(kind) - 1) / macro_depth(kind);
    return columns * rows;
  endfunction

  // Smallest total footprint wins, fewer macros on a tie
  function automatic macro_e macro_pick(input int unsigned width, input int unsigned depth);
    macro_e best;
    int unsigned best_area;
    int unsigned best_tiles;
    best = MACRO_64X256;
    best_area = '1;
    best_tiles = '1;
    for (int unsigned k = 0; k < N_MACRO; k++) begin
      int unsigned tiles;
      int unsigned area;
      tiles = tile_count(macro_e'(k), width, depth);
      area  = tiles * macro_area(macro_e'(k));
      if (area < best_area || (area == best_area && tiles < best_tiles)) begin
        best = macro_e'(k);
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

endpackage
