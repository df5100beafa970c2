// Memory macros of the RAM wrappers and the choice of macro shape
package tme_ram_pkg;

  typedef enum int unsigned {
    MacroRam256x256,
    MacroRam256x32,
    MacroRam256x34,
    MacroRam2048x39,
    MacroRam128x64,
    MacroRam64x256,
    MacroRam64x21,
    MacroRam64x25,
    MacroRam64x28,
    MacroRf128x64,
    MacroRf64x64,
    MacroRf32x46,
    NumMacros
  } ram_macro_e;

  typedef enum int unsigned {
    PortsOne,
    PortsReadWrite
  } ram_ports_e;

  typedef struct packed {
    ram_ports_e  ports;
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } ram_macro_t;

  // Macro table. These functions run only at elaboration, so they stay out of line coverage.
  // verilator coverage_off

  // Area with the 2 um placement halo, in units of 0.01 um2
  function automatic ram_macro_t ram_macro(ram_macro_e macro);
    case (macro)
      MacroRam256x256: return '{PortsOne, 256, 256, 327800};
      MacroRam256x32:  return '{PortsOne, 256, 32, 56856};
      MacroRam256x34:  return '{PortsOne, 256, 34, 59478};
      MacroRam2048x39: return '{PortsOne, 2048, 39, 415070};
      MacroRam128x64:  return '{PortsOne, 128, 64, 53043};
      MacroRam64x256:  return '{PortsOne, 64, 256, 189230};
      MacroRam64x21:   return '{PortsOne, 64, 21, 14455};
      MacroRam64x25:   return '{PortsOne, 64, 25, 17110};
      MacroRam64x28:   return '{PortsOne, 64, 28, 18630};
      MacroRf128x64:   return '{PortsReadWrite, 128, 64, 46474};
      MacroRf64x64:    return '{PortsReadWrite, 64, 64, 39552};
      default:         return '{PortsReadWrite, 32, 46, 20966};
    endcase
  endfunction

  function automatic int unsigned ram_tiles(ram_macro_e macro, int unsigned depth,
                                            int unsigned width);
    int unsigned macro_depth = ram_macro(macro).depth;
    int unsigned macro_width = ram_macro(macro).width;
    return ((depth + macro_depth - 1) / macro_depth) * ((width + macro_width - 1) / macro_width);
  endfunction

  // Least area, then fewest tiles, then the first in the table
  function automatic ram_macro_e ram_best_macro(ram_ports_e ports, int unsigned depth,
                                                int unsigned width);
    ram_macro_e best = NumMacros;
    longint unsigned best_area = 0;
    int unsigned best_tiles = 0;
    for (int unsigned index = 0; index < NumMacros; index++) begin
      ram_macro_e macro = ram_macro_e'(index);
      int unsigned tiles = ram_tiles(macro, depth, width);
      longint unsigned area = longint'(tiles) * ram_macro(macro).area;
      if (ram_macro(macro).ports != ports) continue;
      if (best == NumMacros || area < best_area || (area == best_area && tiles < best_tiles)) begin
        best = macro;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction
  // verilator coverage_on

endpackage
