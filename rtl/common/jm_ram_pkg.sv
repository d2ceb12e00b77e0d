// =============================================================================
// jm_ram_pkg.sv : RAM macro candidates and their selection
// =============================================================================

package jm_ram_pkg;

  // ===========================================================================
  // Candidates
  // ===========================================================================

  // Depth, width and area with the 2 um placement halo (0.01 um2)
  typedef struct packed {
    int unsigned     depth;
    int unsigned     width;
    longint unsigned area;
  } macro_t;

  typedef enum logic {
    MACRO_SRAM,
    MACRO_REGFILE
  } family_e;

  localparam int unsigned SRAM_KINDS = 6;
  localparam int unsigned REGFILE_KINDS = 3;

  localparam macro_t SRAM_MACROS[SRAM_KINDS] = '{
      '{256, 256, 327800},
      '{64, 256, 189230},
      '{256, 128, 182336},
      '{256, 64, 95312},
      '{2048, 39, 415070},
      '{512, 8, 37628}
  };

  localparam macro_t REGFILE_MACROS[REGFILE_KINDS] = '{
      '{128, 64, 46474},
      '{64, 64, 39552},
      '{32, 46, 20966}
  };

  // ===========================================================================
  // Selection
  // ===========================================================================

  function automatic macro_t macro_of(input family_e family, input int unsigned kind);
    macro_t macro;
    macro = SRAM_MACROS[0];
    for (int unsigned index = 0; index < SRAM_KINDS; index++) begin
      if (family == MACRO_SRAM && index == kind) begin
        macro = SRAM_MACROS[index];
      end
    end
    for (int unsigned index = 0; index < REGFILE_KINDS; index++) begin
      if (family == MACRO_REGFILE && index == kind) begin
        macro = REGFILE_MACROS[index];
      end
    end
    return macro;
  endfunction

  // Kind of the family that tiles depth x width in the least area
  function automatic int unsigned best_macro(input family_e family, input int unsigned depth,
                                             input int unsigned width);
    macro_t          macro;
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     kinds;
    int unsigned     rows;
    int unsigned     columns;
    int unsigned     best;
    kinds     = (family == MACRO_REGFILE) ? REGFILE_KINDS : SRAM_KINDS;
    best      = 0;
    best_area = '1;
    for (int unsigned kind = 0; kind < kinds; kind++) begin
      macro   = macro_of(family, kind);
      rows    = (depth + macro.depth - 1) / macro.depth;
      columns = (width + macro.width - 1) / macro.width;
      area    = {32'd0, rows} * {32'd0, columns} * macro.area;
      if (area < best_area) begin
        best_area = area;
        best      = kind;
      end
    end
    return best;
  endfunction

endpackage
