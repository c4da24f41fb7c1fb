// Macro table and tiling choice for the RAM wrappers.
package ak_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int FlopMaxBits = 4096;

  // MACRO TABLE
  // Single-port macros come first, then the one-read one-write register files.
  // The platform's 128x64 register file is left out. Its M4 supply straps end
  // 24 nm from its M4 pins, so the router cannot reach those pins without
  // spacing violations.
  typedef enum int {
    MacroRam32x46,
    MacroRam64x256,
    MacroRam128x64,
    MacroRam256x64,
    MacroRam256x128,
    MacroRam256x256,
    MacroRam2048x39,
    MacroRegfile32x46,
    MacroRegfile64x64
  } macro_e;

  localparam int FirstSinglePort = MacroRam32x46;
  localparam int LastSinglePort = MacroRam2048x39;
  localparam int FirstRegfile = MacroRegfile32x46;
  localparam int LastRegfile = MacroRegfile64x64;

  function automatic int macro_depth(macro_e macro);
    case (macro)
      MacroRam32x46: return 32;
      MacroRam64x256: return 64;
      MacroRam128x64: return 128;
      MacroRam256x64: return 256;
      MacroRam256x128: return 256;
      MacroRam256x256: return 256;
      MacroRam2048x39: return 2048;
      MacroRegfile32x46: return 32;
      MacroRegfile64x64: return 64;
      default: return 0;
    endcase
  endfunction

  function automatic int macro_width(macro_e macro);
    case (macro)
      MacroRam32x46: return 46;
      MacroRam64x256: return 256;
      MacroRam128x64: return 64;
      MacroRam256x64: return 64;
      MacroRam256x128: return 128;
      MacroRam256x256: return 256;
      MacroRam2048x39: return 39;
      MacroRegfile32x46: return 46;
      MacroRegfile64x64: return 64;
      default: return 0;
    endcase
  endfunction

  // Footprint from the LEF, in nm
  function automatic longint macro_size_x(macro_e macro);
    case (macro)
      MacroRam32x46: return 6080;
      MacroRam64x256: return 33250;
      MacroRam128x64: return 16720;
      MacroRam256x64: return 16720;
      MacroRam256x128: return 16720;
      MacroRam256x256: return 33250;
      MacroRam2048x39: return 20330;
      MacroRegfile32x46: return 6080;
      MacroRegfile64x64: return 8360;
      default: return 0;
    endcase
  endfunction

  function automatic longint macro_size_y(macro_e macro);
    case (macro)
      MacroRam32x46: return 11200;
      MacroRam64x256: return 46800;
      MacroRam128x64: return 21600;
      MacroRam256x64: return 42000;
      MacroRam256x128: return 84000;
      MacroRam256x256: return 84000;
      MacroRam2048x39: return 166600;
      MacroRegfile32x46: return 16800;
      MacroRegfile64x64: return 28000;
      default: return 0;
    endcase
  endfunction

  // TILING COST
  // A tile costs its footprint with the placement halo on every side, plus a
  // fixed allowance per macro. The allowance steers the choice towards a few
  // wide macros rather than dozens of narrow ones, which placement and power
  // strapping handle badly.
  localparam longint HaloNm = 2000;
  localparam longint MacroAllowanceNm2 = 400_000_000;

  function automatic int ceil_ratio(int numerator, int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  function automatic longint tiling_cost(macro_e macro, int depth, int width);
    longint tiles;
    longint footprint;
    tiles = longint'(ceil_ratio(depth, macro_depth(macro))) *
        longint'(ceil_ratio(width, macro_width(macro)));
    footprint = (macro_size_x(macro) + 2 * HaloNm) * (macro_size_y(macro) + 2 * HaloNm);
    return tiles * (footprint + MacroAllowanceNm2);
  endfunction

  function automatic macro_e pick_macro(int first, int last, int depth, int width);
    macro_e best;
    longint best_cost;
    best = macro_e'(first);
    best_cost = tiling_cost(best, depth, width);
    for (int kind = first + 1; kind <= last; kind++) begin
      if (tiling_cost(macro_e'(kind), depth, width) < best_cost) begin
        best = macro_e'(kind);
        best_cost = tiling_cost(best, depth, width);
      end
    end
    return best;
  endfunction

  function automatic macro_e pick_single_port(int depth, int width);
    return pick_macro(FirstSinglePort, LastSinglePort, depth, width);
  endfunction

  function automatic macro_e pick_regfile(int depth, int width);
    return pick_macro(FirstRegfile, LastRegfile, depth, width);
  endfunction

endpackage
