package tmc_ram_pkg;

  // Arrays up to this size stay flops. Larger ones are tiled from the PDK's
  // fakeram (one port) and fakeregfile (1R1W) macros.
  localparam int unsigned RAM_FLOP_MAX_BITS = 4096;

  typedef enum logic [2:0] {
    RAM_FLOPS,
    RAM_FAKERAM7_128X64,
    RAM_FAKEREGFILE_128X64,
    RAM_FAKEREGFILE_64X64,
    RAM_FAKEREGFILE_32X46
  } ram_macro_e;

  function automatic int unsigned ram_macro_width(input ram_macro_e macro);
    case (macro)
      RAM_FAKEREGFILE_32X46: return 46;
      default:               return 64;
    endcase
  endfunction

  function automatic int unsigned ram_macro_depth(input ram_macro_e macro);
    case (macro)
      RAM_FAKEREGFILE_64X64: return 64;
      RAM_FAKEREGFILE_32X46: return 32;
      default:               return 128;
    endcase
  endfunction

  // area of one macro in 0.001 um2, from the Liberty files
  function automatic int unsigned ram_macro_area(input ram_macro_e macro);
    case (macro)
      RAM_FAKERAM7_128X64:    return 343_985;
      RAM_FAKEREGFILE_128X64: return 275_188;
      RAM_FAKEREGFILE_64X64:  return 229_324;
      RAM_FAKEREGFILE_32X46:  return 82_413;
      default:                return 0;
    endcase
  endfunction

  function automatic int unsigned ram_tiles(input ram_macro_e macro, input int unsigned width,
                                            input int unsigned depth);
    int unsigned columns;
    int unsigned rows;
    columns = (width + ram_macro_width(macro) - 1) / ram_macro_width(macro);
    rows = (depth + ram_macro_depth(macro) - 1) / ram_macro_depth(macro);
    return columns * rows;
  endfunction

  function automatic ram_macro_e ram_sp_macro(input int unsigned width, input int unsigned depth);
    if (width * depth <= RAM_FLOP_MAX_BITS) begin
      return RAM_FLOPS;
    end
    return RAM_FAKERAM7_128X64;
  endfunction

  // the 1R1W macro of least total area
  function automatic ram_macro_e ram_1r1w_macro(input int unsigned width, input int unsigned depth);
    ram_macro_e best;
    longint unsigned best_area;
    longint unsigned area;
    if (width * depth <= RAM_FLOP_MAX_BITS) begin
      return RAM_FLOPS;
    end
    best = RAM_FAKEREGFILE_128X64;
    best_area = longint'(ram_tiles(best, width, depth)) * ram_macro_area(best);
    for (int index = 0; index < 2; index++) begin
      ram_macro_e candidate;
      candidate = (index == 0) ? RAM_FAKEREGFILE_64X64 : RAM_FAKEREGFILE_32X46;
      area = longint'(ram_tiles(candidate, width, depth)) * ram_macro_area(candidate);
      if (area < best_area) begin
        best = candidate;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
