package tvn_macro_pkg;

  // arrays up to this size stay in flops
  localparam int unsigned FlopBitsMax = 4096;

  localparam int unsigned SramKinds = 9;
  localparam int unsigned RegfileKinds = 3;

  // placement halo on every side of a macro, in nm
  localparam longint unsigned MacroHalo = 2000;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
  } macro_shape_t;

  // single-port fakeram7 macros of the PDK
  function automatic macro_shape_t sram_shape(input int unsigned kind);
    case (kind)
      0: return '{depth: 64, width: 256};
      1: return '{depth: 256, width: 256};
      2: return '{depth: 256, width: 32};
      3: return '{depth: 256, width: 34};
      4: return '{depth: 128, width: 64};
      5: return '{depth: 2048, width: 39};
      6: return '{depth: 64, width: 21};
      7: return '{depth: 64, width: 25};
      default: return '{depth: 64, width: 28};
    endcase
  endfunction

  // footprint in nm2 from the LEF size, halo included
  function automatic longint unsigned sram_footprint(input int unsigned kind);
    case (kind)
      0: return (33250 + 2 * MacroHalo) * (46800 + 2 * MacroHalo);
      1: return (33250 + 2 * MacroHalo) * (84000 + 2 * MacroHalo);
      2: return (8360 + 2 * MacroHalo) * (42000 + 2 * MacroHalo);
      3: return (8930 + 2 * MacroHalo) * (42000 + 2 * MacroHalo);
      4: return (16720 + 2 * MacroHalo) * (21600 + 2 * MacroHalo);
      5: return (20330 + 2 * MacroHalo) * (166600 + 2 * MacroHalo);
      6: return (5510 + 2 * MacroHalo) * (11200 + 2 * MacroHalo);
      7: return (13110 + 2 * MacroHalo) * (6000 + 2 * MacroHalo);
      default: return (14630 + 2 * MacroHalo) * (6000 + 2 * MacroHalo);
    endcase
  endfunction

  // one-read one-write fakeregfile macros of the PDK
  function automatic macro_shape_t regfile_shape(input int unsigned kind);
    case (kind)
      0: return '{depth: 128, width: 64};
      1: return '{depth: 64, width: 64};
      default: return '{depth: 32, width: 46};
    endcase
  endfunction

  function automatic longint unsigned regfile_footprint(input int unsigned kind);
    case (kind)
      0: return (8360 + 2 * MacroHalo) * (33600 + 2 * MacroHalo);
      1: return (8360 + 2 * MacroHalo) * (28000 + 2 * MacroHalo);
      default: return (6080 + 2 * MacroHalo) * (16800 + 2 * MacroHalo);
    endcase
  endfunction

  function automatic int unsigned tiles(input int unsigned size, input int unsigned tile_size);
    return (size + tile_size - 1) / tile_size;
  endfunction

  function automatic macro_shape_t kind_shape(input bit regfile, input int unsigned kind);
    return regfile ? regfile_shape(kind) : sram_shape(kind);
  endfunction

  function automatic longint unsigned kind_footprint(input bit regfile, input int unsigned kind);
    return regfile ? regfile_footprint(kind) : sram_footprint(kind);
  endfunction

  // A tiling within a quarter of the smallest footprint wins when it needs fewer
  // macros, because every macro adds a halo, pins and a power grid cut that the
  // footprint alone does not show. A tie in count goes to the smaller footprint.
  localparam int unsigned AreaSlackNum = 5;
  localparam int unsigned AreaSlackDen = 4;

  function automatic int unsigned best_kind(input bit regfile, input int unsigned depth,
                                            input int unsigned width);
    int unsigned kinds = regfile ? RegfileKinds : SramKinds;
    longint unsigned least_area = 0;
    int unsigned best = 0;
    longint unsigned best_area = 0;
    int unsigned best_count = 0;
    for (int unsigned kind = 0; kind < kinds; kind++) begin
      macro_shape_t shape = kind_shape(regfile, kind);
      longint unsigned area = tiles(depth, shape.depth) * tiles(width, shape.width) *
          kind_footprint(regfile, kind);
      if (kind == 0 || area < least_area) least_area = area;
    end
    for (int unsigned kind = 0; kind < kinds; kind++) begin
      macro_shape_t shape = kind_shape(regfile, kind);
      int unsigned count = tiles(depth, shape.depth) * tiles(width, shape.width);
      longint unsigned area = count * kind_footprint(regfile, kind);
      if (area * AreaSlackDen <= least_area * AreaSlackNum &&
          (best_count == 0 || count < best_count || (count == best_count && area < best_area))) begin
        best = kind;
        best_area = area;
        best_count = count;
      end
    end
    return best;
  endfunction

  function automatic int unsigned best_sram(input int unsigned depth, input int unsigned width);
    return best_kind(1'b0, depth, width);
  endfunction

  function automatic int unsigned best_regfile(input int unsigned depth, input int unsigned width);
    return best_kind(1'b1, depth, width);
  endfunction

endpackage
