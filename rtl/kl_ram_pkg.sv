// Macro shapes used by the RAM wrappers in the ASAP7 macro build
package kl_ram_pkg;

  // Arrays at or under this size stay in flops
  localparam int unsigned RAM_FLOP_MAX_BITS = 4096;

  // Single-port shapes (fakeram7_*)
  localparam int unsigned SP_SHAPES = 6;
  localparam int unsigned SP_256X256 = 0;
  localparam int unsigned SP_64X256 = 1;
  localparam int unsigned SP_128X64 = 2;
  localparam int unsigned SP_256X32 = 3;
  localparam int unsigned SP_2048X39 = 4;
  localparam int unsigned SP_64X28 = 5;

  // One read, one write port shapes (fakeregfile_*)
  localparam int unsigned RF_SHAPES = 3;
  localparam int unsigned RF_128X64 = 0;
  localparam int unsigned RF_64X64 = 1;
  localparam int unsigned RF_32X46 = 2;

  function automatic int unsigned kl_sp_words(int unsigned shape);
    case (shape)
      SP_256X256: return 256;
      SP_64X256:  return 64;
      SP_128X64:  return 128;
      SP_256X32:  return 256;
      SP_2048X39: return 2048;
      default:    return 64;
    endcase
  endfunction

  function automatic int unsigned kl_sp_width(int unsigned shape);
    case (shape)
      SP_256X256: return 256;
      SP_64X256:  return 256;
      SP_128X64:  return 64;
      SP_256X32:  return 32;
      SP_2048X39: return 39;
      default:    return 28;
    endcase
  endfunction

  // Macro area from the LEF outline, in units of 0.01 um2
  function automatic int unsigned kl_sp_area(int unsigned shape);
    case (shape)
      SP_256X256: return 279300;
      SP_64X256:  return 155610;
      SP_128X64:  return 36115;
      SP_256X32:  return 35112;
      SP_2048X39: return 338698;
      default:    return 8778;
    endcase
  endfunction

  function automatic int unsigned kl_rf_words(int unsigned shape);
    case (shape)
      RF_128X64: return 128;
      RF_64X64:  return 64;
      default:   return 32;
    endcase
  endfunction

  function automatic int unsigned kl_rf_width(int unsigned shape);
    case (shape)
      RF_128X64: return 64;
      RF_64X64:  return 64;
      default:   return 46;
    endcase
  endfunction

  function automatic int unsigned kl_rf_area(int unsigned shape);
    case (shape)
      RF_128X64: return 28090;
      RF_64X64:  return 23408;
      default:   return 10214;
    endcase
  endfunction

  function automatic int unsigned kl_tiles(int unsigned words, int unsigned width,
                                           int unsigned tile_words, int unsigned tile_width);
    return ((words + tile_words - 1) / tile_words) * ((width + tile_width - 1) / tile_width);
  endfunction

  // Pick the shape whose tiling has the least macro area, fewer macros on a tie
  function automatic int unsigned kl_sp_shape(int unsigned words, int unsigned width);
    int unsigned best;
    longint unsigned best_area;
    int unsigned best_tiles;
    best = 0;
    best_area = '1;
    best_tiles = '1;
    for (int unsigned shape = 0; shape < SP_SHAPES; shape++) begin
      int unsigned tiles;
      longint unsigned area;
      tiles = kl_tiles(words, width, kl_sp_words(shape), kl_sp_width(shape));
      area  = longint'(tiles) * longint'(kl_sp_area(shape));
      if (area < best_area || (area == best_area && tiles < best_tiles)) begin
        best = shape;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  function automatic int unsigned kl_rf_shape(int unsigned words, int unsigned width);
    int unsigned best;
    longint unsigned best_area;
    int unsigned best_tiles;
    best = 0;
    best_area = '1;
    best_tiles = '1;
    for (int unsigned shape = 0; shape < RF_SHAPES; shape++) begin
      int unsigned tiles;
      longint unsigned area;
      tiles = kl_tiles(words, width, kl_rf_words(shape), kl_rf_width(shape));
      area  = longint'(tiles) * longint'(kl_rf_area(shape));
      if (area < best_area || (area == best_area && tiles < best_tiles)) begin
        best = shape;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

endpackage
