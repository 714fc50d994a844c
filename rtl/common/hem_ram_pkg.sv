// Macro table and tile choice shared by the RAM wrappers.
package hem_ram_pkg;

  // MACRO TABLE
  // Kinds 1 to 5 are the single-port fakeram tiles and 6 to 8 the 1R1W
  // fakeregfile tiles. Areas are in 0.001 um^2, from the platform's Liberty files.
  localparam int unsigned RAM_FLOP_BITS = 4096;

  localparam int unsigned RAM_KIND_FLOPS = 0;
  localparam int unsigned RAM_KIND_SP_256X256 = 1;
  localparam int unsigned RAM_KIND_SP_64X256 = 2;
  localparam int unsigned RAM_KIND_SP_2048X39 = 3;
  localparam int unsigned RAM_KIND_SP_256X34 = 4;
  localparam int unsigned RAM_KIND_SP_128X64 = 5;
  localparam int unsigned RAM_KIND_RF_128X64 = 6;
  localparam int unsigned RAM_KIND_RF_64X64 = 7;
  localparam int unsigned RAM_KIND_RF_32X46 = 8;

  localparam int unsigned RAM_FIRST_SP = RAM_KIND_SP_256X256;
  localparam int unsigned RAM_LAST_SP = RAM_KIND_SP_128X64;
  localparam int unsigned RAM_FIRST_RF = RAM_KIND_RF_128X64;
  localparam int unsigned RAM_LAST_RF = RAM_KIND_RF_32X46;

  function automatic int unsigned ram_macro_depth(int unsigned kind);
    case (kind)
      RAM_KIND_SP_256X256: return 256;
      RAM_KIND_SP_64X256:  return 64;
      RAM_KIND_SP_2048X39: return 2048;
      RAM_KIND_SP_256X34:  return 256;
      RAM_KIND_SP_128X64:  return 128;
      RAM_KIND_RF_128X64:  return 128;
      RAM_KIND_RF_64X64:   return 64;
      RAM_KIND_RF_32X46:   return 32;
      default:             return 1;
    endcase
  endfunction

  function automatic int unsigned ram_macro_width(int unsigned kind);
    case (kind)
      RAM_KIND_SP_256X256: return 256;
      RAM_KIND_SP_64X256:  return 256;
      RAM_KIND_SP_2048X39: return 39;
      RAM_KIND_SP_256X34:  return 34;
      RAM_KIND_SP_128X64:  return 64;
      RAM_KIND_RF_128X64:  return 64;
      RAM_KIND_RF_64X64:   return 64;
      RAM_KIND_RF_32X46:   return 46;
      default:             return 1;
    endcase
  endfunction

  function automatic longint unsigned ram_macro_area(int unsigned kind);
    case (kind)
      RAM_KIND_SP_256X256: return 64'd2751883;
      RAM_KIND_SP_64X256:  return 64'd1517411;
      RAM_KIND_SP_2048X39: return 64'd3353857;
      RAM_KIND_SP_256X34:  return 64'd365484;
      RAM_KIND_SP_128X64:  return 64'd343985;
      RAM_KIND_RF_128X64:  return 64'd275188;
      RAM_KIND_RF_64X64:   return 64'd229324;
      RAM_KIND_RF_32X46:   return 64'd82413;
      default:             return 64'd0;
    endcase
  endfunction

  function automatic int unsigned ram_ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // TILE CHOICE
  // Each macro is charged 200 um^2 on top of its area for halo, routing and
  // the read mux, so a few large tiles win over many small ones.
  function automatic int unsigned ram_pick_kind(int unsigned first, int unsigned last,
                                                int unsigned width, int unsigned depth);
    longint unsigned best_cost;
    longint unsigned cost;
    int unsigned     best;
    if (width * depth <= RAM_FLOP_BITS) return RAM_KIND_FLOPS;
    best = first;
    best_cost = '1;
    for (int unsigned kind = first; kind <= last; kind++) begin
      cost = longint'(ram_ceil_div(depth, ram_macro_depth(kind)) * ram_ceil_div(
                      width, ram_macro_width(kind))) * (ram_macro_area(kind) + 64'd200000);
      if (cost < best_cost) begin
        best_cost = cost;
        best = kind;
      end
    end
    return best;
  endfunction

  // ROW SELECT COPIES
  // A memory of this many macros or more spans much of its die, so its row
  // select is registered once per macro column, beside the column's read mux.
  localparam int unsigned RAM_COPY_MACROS = 192;

  function automatic int unsigned ram_select_copies(int unsigned rows, int unsigned cols);
    return (rows > 1 && rows * cols >= RAM_COPY_MACROS) ? cols : 1;
  endfunction

endpackage
