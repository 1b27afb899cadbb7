// Macro catalogue of the RAM wrappers, the choice of macro for an array, and
// the SECDED code of the words
package rhm_ram_pkg;

  // Error injection into the next word written. Under parity either kind
  // stores a bad parity bit.
  typedef struct packed {
    logic       multi;    // bits bit_pos and bit_pos+1
    logic       single;   // bit bit_pos
    logic [7:0] bit_pos;  // data bits, then check bits, modulo the stored width
  } ram_err_inject_t;

  // Hsiao code: a check bit has a column of weight one, a data bit a distinct
  // column of odd weight three or more. A single error leaves the syndrome of
  // its column, and a double error an even, nonzero syndrome.
  function automatic int unsigned secded_check_w(input int unsigned width);
    int unsigned check_w = 3;
    while ((1 << (check_w - 1)) - check_w < width) begin
      check_w++;
    end
    return check_w;
  endfunction

  // Columns by weight, then by value
  function automatic int unsigned secded_column(input int unsigned check_w,
                                                input int unsigned index);
    int unsigned found = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if ($countones(value) == weight) begin
          if (found == index) begin
            return value;
          end
          found++;
        end
      end
    end
    return 0;
  endfunction

  // Two-port register files with a bit mask, and single-port RAMs without one
  typedef enum logic {
    MACRO_REGFILE,
    MACRO_RAM
  } macro_family_e;

  // The layout size leaves out the 128 x 64 register file, because the router
  // cannot reach its pins between the macro's M4 rails
  function automatic int unsigned macro_kinds(input macro_family_e family);
`ifdef RHM_CFG_LAYOUT
    return (family == MACRO_REGFILE) ? 2 : 9;
`else
    return (family == MACRO_REGFILE) ? 3 : 9;
`endif
  endfunction

  // Register files: 0 is 32 x 46, 1 is 64 x 64, 2 is 128 x 64. RAMs: in the
  // order of the wrapper's cases.
  function automatic int unsigned macro_depth(input macro_family_e family, input int unsigned kind);
    if (family == MACRO_REGFILE) begin
      case (kind)
        0: return 32;
        1: return 64;
        default: return 128;
      endcase
    end
    case (kind)
      0, 1, 2, 3: return 64;
      4: return 128;
      5, 6, 7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned macro_width(input macro_family_e family, input int unsigned kind);
    if (family == MACRO_REGFILE) begin
      return (kind == 0) ? 46 : 64;
    end
    case (kind)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  // Area in thousandths of a square micron, from the macros' Liberty
  function automatic int unsigned macro_area(input macro_family_e family, input int unsigned kind);
    if (family == MACRO_REGFILE) begin
      case (kind)
        0: return 82413;
        1: return 229324;
        default: return 275188;
      endcase
    end
    case (kind)
      0: return 56435;
      1: return 67185;
      2: return 75247;
      3: return 1517411;
      4: return 343985;
      5: return 343985;
      6: return 365484;
      7: return 2751883;
      default: return 3353857;
    endcase
  endfunction

  // Words per macro row, a power of two so that lanes are address bits. The
  // RAMs have no write mask, so they hold one word a row.
  function automatic int unsigned macro_lanes(input macro_family_e family, input int unsigned kind,
                                              input int unsigned word_w);
    int unsigned width = macro_width(family, kind);
    int unsigned lanes = 1;
    if (family == MACRO_REGFILE) begin
      while (2 * lanes * word_w <= width) begin
        lanes = 2 * lanes;
      end
    end
    return lanes;
  endfunction

  function automatic int unsigned macro_cols(input macro_family_e family, input int unsigned kind,
                                             input int unsigned word_w);
    int unsigned width = macro_width(family, kind);
    return (word_w + width - 1) / width;
  endfunction

  function automatic int unsigned macro_banks(input macro_family_e family, input int unsigned kind,
                                              input int unsigned word_w, input int unsigned depth);
    int unsigned lanes = macro_lanes(family, kind, word_w);
    int unsigned rows = (depth + lanes - 1) / lanes;
    int unsigned macro_rows = macro_depth(family, kind);
    return (rows + macro_rows - 1) / macro_rows;
  endfunction

  function automatic int unsigned macro_count(input macro_family_e family, input int unsigned kind,
                                              input int unsigned word_w, input int unsigned depth);
    return macro_banks(family, kind, word_w, depth) * macro_cols(family, kind, word_w);
  endfunction

  function automatic int unsigned macro_cost(input macro_family_e family, input int unsigned kind,
                                             input int unsigned word_w, input int unsigned depth);
    return macro_count(family, kind, word_w, depth) * macro_area(family, kind);
  endfunction

  // Least area, and of equal areas the fewest macros
  function automatic int unsigned best_macro(input macro_family_e family, input int unsigned word_w,
                                             input int unsigned depth);
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < macro_kinds(family); kind++) begin
      int unsigned cost = macro_cost(family, kind, word_w, depth);
      int unsigned best_cost = macro_cost(family, best, word_w, depth);
      int unsigned count = macro_count(family, kind, word_w, depth);
      int unsigned best_count = macro_count(family, best, word_w, depth);
      if (cost < best_cost || (cost == best_cost && count < best_count)) begin
        best = kind;
      end
    end
    return best;
  endfunction

endpackage
