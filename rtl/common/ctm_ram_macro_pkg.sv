// =============================================================================
// ctm_ram_macro_pkg.sv : platform RAM macros and tile choice
// =============================================================================

package ctm_ram_macro_pkg;

  // ---------------------------------------------------------------------------
  // Macro tables
  // ---------------------------------------------------------------------------
  // Areas are the platform's figures in units of 0.01 um2. The register files
  // are 1R1W and serve ctm_ram_1r1w, the RAMs are single-port and serve
  // ctm_ram_1rw. The order of each table is the kind number of its wrapper.
  typedef enum logic {
    FamilyRegfile = 1'b0,
    FamilyRam     = 1'b1
  } macro_family_e;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } macro_t;

  localparam int unsigned RegfileKinds = 3;
  localparam int unsigned RamKinds = 5;

  localparam macro_t RegfileMacros[RegfileKinds] = '{
      '{depth: 32, width: 46, area: 8241},
      '{depth: 64, width: 64, area: 22932},
      '{depth: 128, width: 64, area: 27519}
  };

  localparam macro_t RamMacros[RamKinds] = '{
      '{depth: 64, width: 28, area: 7525},
      '{depth: 256, width: 32, area: 34399},
      '{depth: 128, width: 64, area: 34399},
      '{depth: 2048, width: 39, area: 335386},
      '{depth: 256, width: 256, area: 275188}
  };

  // ---------------------------------------------------------------------------
  // Use of macros
  // ---------------------------------------------------------------------------
  localparam int unsigned MacroMinBits = 4096;

`ifdef CTM_RAM_MACROS
  localparam bit MacrosOn = 1'b1;
`else
  localparam bit MacrosOn = 1'b0;
`endif

  function automatic bit macro_use(int unsigned depth, int unsigned width);
    return MacrosOn && ((depth * width) > MacroMinBits);
  endfunction

  function automatic int unsigned macro_kinds(macro_family_e family);
    return (family == FamilyRegfile) ? RegfileKinds : RamKinds;
  endfunction

  function automatic macro_t macro_info(macro_family_e family, int unsigned kind);
    macro_t macro;
    macro = '0;
    for (int unsigned entry = 0; entry < macro_kinds(family); entry++) begin
      if (entry == kind) begin
        macro = (family == FamilyRegfile) ? RegfileMacros[entry] : RamMacros[entry];
      end
    end
    return macro;
  endfunction

  // ---------------------------------------------------------------------------
  // Tile choice, least total area
  // ---------------------------------------------------------------------------
  function automatic int unsigned tile_count(int unsigned size, int unsigned tile_size);
    return (size + tile_size - 1) / tile_size;
  endfunction

  function automatic int unsigned macro_pick(macro_family_e family, int unsigned depth,
                                             int unsigned width);
    int unsigned best = 0;
    int unsigned best_area = '1;
    for (int unsigned kind = 0; kind < macro_kinds(family); kind++) begin
      macro_t      macro;
      int unsigned area;
      macro = macro_info(family, kind);
      area  = tile_count(depth, macro.depth) * tile_count(width, macro.width) * macro.area;
      if (area < best_area) begin
        best      = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
