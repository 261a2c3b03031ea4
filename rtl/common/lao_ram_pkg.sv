// PDK RAM macros that the RAM wrappers tile, and the choice of macro for an array shape.
package lao_ram_pkg;

  localparam int unsigned FLOP_BITS = 4096;  // arrays of this size or less stay in flops
  localparam int unsigned SP_MACROS = 9;
  localparam int unsigned RF_MACROS = 2;

  // Footprints are in units of 10 nm. Each tile is charged its outline plus the 2 um placement
  // halo on every side, because small macros lose most of their area to the halo.
  localparam longint unsigned HALO = 200;

  function automatic longint unsigned footprint(input int unsigned size_x,
                                                input int unsigned size_y);
    return (longint'(size_x) + 2 * HALO) * (longint'(size_y) + 2 * HALO);
  endfunction

  // SINGLE-PORT MACROS
  // Larger macros come first, so a tie goes to the grid with fewer tiles.
  function automatic int unsigned sp_depth(input int unsigned macro);
    case (macro)
      0: return 2048;  // fakeram7_2048x39
      1: return 256;  // fakeram7_256x256
      2: return 256;  // fakeram_256x128
      3: return 64;  // fakeram7_64x256
      4: return 256;  // fakeram_256x64
      5: return 128;  // fakeram7_128x64
      6: return 256;  // fakeram7_256x32
      7: return 512;  // fakeram_512x8
      default: return 32;  // fakeram_32x46
    endcase
  endfunction

  function automatic int unsigned sp_width(input int unsigned macro);
    case (macro)
      0: return 39;
      1: return 256;
      2: return 128;
      3: return 256;
      4: return 64;
      5: return 64;
      6: return 32;
      7: return 8;
      default: return 46;
    endcase
  endfunction

  function automatic longint unsigned sp_footprint(input int unsigned macro);
    case (macro)
      0: return footprint(2033, 16660);
      1: return footprint(3325, 8400);
      2: return footprint(1672, 8400);
      3: return footprint(3325, 4680);
      4: return footprint(1672, 4200);
      5: return footprint(1672, 2160);
      6: return footprint(836, 4200);
      7: return footprint(418, 4200);
      default: return footprint(608, 1120);
    endcase
  endfunction

  // REGISTER FILE MACROS
  // fakeregfile_128x64 is left out. Its signal pins end 24 nm from its own M4 supply rails in the
  // same rows, so every wire that reaches them breaks the M4 spacing rules in the router.
  function automatic int unsigned rf_depth(input int unsigned macro);
    case (macro)
      0: return 64;  // fakeregfile_64x64
      default: return 32;  // fakeregfile_32x46
    endcase
  endfunction

  function automatic int unsigned rf_width(input int unsigned macro);
    case (macro)
      0: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic longint unsigned rf_footprint(input int unsigned macro);
    case (macro)
      0: return footprint(836, 2800);
      default: return footprint(608, 1680);
    endcase
  endfunction

  // CHOICE
  function automatic int unsigned tiles(input int unsigned size, input int unsigned tile);
    return (size + tile - 1) / tile;
  endfunction

  function automatic int unsigned sp_choice(input int unsigned depth, input int unsigned width);
    longint unsigned best_cost = '1;
    int unsigned     best = 0;
    for (int unsigned m = 0; m < SP_MACROS; m++) begin
      longint unsigned cost;
      cost = longint'(tiles(depth, sp_depth(m)) * tiles(width, sp_width(m))) * sp_footprint(m);
      if (cost < best_cost) begin
        best_cost = cost;
        best      = m;
      end
    end
    return best;
  endfunction

  function automatic int unsigned rf_choice(input int unsigned depth, input int unsigned width);
    longint unsigned best_cost = '1;
    int unsigned     best = 0;
    for (int unsigned m = 0; m < RF_MACROS; m++) begin
      longint unsigned cost;
      cost = longint'(tiles(depth, rf_depth(m)) * tiles(width, rf_width(m))) * rf_footprint(m);
      if (cost < best_cost) begin
        best_cost = cost;
        best      = m;
      end
    end
    return best;
  endfunction

endpackage
