// Macro choice for the RAM wrappers

package lc_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned RamFlopMaxBits = 4096;

  localparam int unsigned RamSinglePortMacros = 13;
  localparam int unsigned RamTwoPortMacros = 3;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned footprint;
  } lc_ram_macro_t;

  // Macro selection runs at elaboration only, so its lines never count as run
  // verilator coverage_off

  // Candidate macros, footprint in 0.01 um2 with a 2 um halo on every side.
  // The one-port list is the fakeram set and the two-port list the
  // fakeregfile set, in the order the wrappers number their branches.
  function automatic lc_ram_macro_t ram_macro_shape(bit two_port, int unsigned index);
    if (two_port) begin
      case (index)
        0: return '{depth: 32, width: 46, footprint: 20966};
        1: return '{depth: 64, width: 64, footprint: 39552};
        default: return '{depth: 128, width: 64, footprint: 46474};
      endcase
    end
    case (index)
      0: return '{depth: 64, width: 21, footprint: 14455};
      1: return '{depth: 64, width: 25, footprint: 17110};
      2: return '{depth: 64, width: 28, footprint: 18630};
      3: return '{depth: 64, width: 256, footprint: 189230};
      4: return '{depth: 128, width: 64, footprint: 53043};
      5: return '{depth: 256, width: 32, footprint: 56856};
      6: return '{depth: 256, width: 34, footprint: 59478};
      7: return '{depth: 256, width: 64, footprint: 95312};
      8: return '{depth: 256, width: 128, footprint: 182336};
      9: return '{depth: 256, width: 256, footprint: 327800};
      10: return '{depth: 512, width: 8, footprint: 37628};
      11: return '{depth: 2048, width: 39, footprint: 415070};
      default: return '{depth: 32, width: 46, footprint: 15322};
    endcase
  endfunction

  function automatic int unsigned ram_ceil_div(int unsigned numerator, int unsigned denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  // Smallest total footprint wins, ties go to the fewer tiles
  function automatic int unsigned ram_pick_macro(bit two_port, int unsigned depth,
                                                 int unsigned width);
    longint unsigned best_cost = 0;
    longint unsigned best_tiles = 0;
    int unsigned best = 0;
    int unsigned count;
    count = two_port ? RamTwoPortMacros : RamSinglePortMacros;
    for (int unsigned m = 0; m < count; m++) begin
      lc_ram_macro_t   shape;
      longint unsigned tiles;
      longint unsigned cost;
      shape = ram_macro_shape(two_port, m);
      tiles = longint'(ram_ceil_div(depth, shape.depth)) * ram_ceil_div(width, shape.width);
      cost  = tiles * shape.footprint;
      if (m == 0 || cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
        best_cost  = cost;
        best_tiles = tiles;
        best       = m;
      end
    end
    return best;
  endfunction

  // verilator coverage_on

endpackage
