package tmc_ram_pkg;

  // Arrays up to this size stay flops. Larger ones are tiled from the PDK's
  // fakeram (one port) and fakeregfile (1R1W) macros.
  localparam int unsigned RAM_FLOP_MAX_BITS = 4096;

  typedef enum logic [2:0] {
    RAM_FLOPS,
    RAM_FAKERAM7_128X64,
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
      RAM_FAKERAM7_128X64: return 128;
      RAM_FAKEREGFILE_32X46: return 32;
      default:               return 64;
    endcase
  endfunction

  // area of one macro in 0.001 um2, from the Liberty files
  function automatic int unsigned ram_macro_area(input ram_macro_e macro);
    case (macro)
      RAM_FAKERAM7_128X64:   return 343_985;
      RAM_FAKEREGFILE_64X64: return 229_324;
      RAM_FAKEREGFILE_32X46: return 82_413;
      default:               return 0;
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

  // The 1R1W macro of least total area. fakeregfile_128x64 is left out because
  // its supply straps on metal 4 end 24 nm from its pins, and even a macro
  // laid out alone kept hundreds of router spacing faults along its pin side.
  function automatic ram_macro_e ram_1r1w_macro(input int unsigned width, input int unsigned depth);
    longint unsigned regfile_64x64_area;
    longint unsigned regfile_32x46_area;
    if (width * depth <= RAM_FLOP_MAX_BITS) begin
      return RAM_FLOPS;
    end
    regfile_64x64_area = longint'(ram_tiles(RAM_FAKEREGFILE_64X64, width, depth)) *
        ram_macro_area(RAM_FAKEREGFILE_64X64);
    regfile_32x46_area = longint'(ram_tiles(RAM_FAKEREGFILE_32X46, width, depth)) *
        ram_macro_area(RAM_FAKEREGFILE_32X46);
    return (regfile_32x46_area < regfile_64x64_area) ? RAM_FAKEREGFILE_32X46 : RAM_FAKEREGFILE_64X64;
  endfunction

endpackage
