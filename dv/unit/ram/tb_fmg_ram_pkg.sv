// Macro tile shapes and the tile census of the RAM wrapper test
package tb_fmg_ram_pkg;

  // Kind codes. Single-port kinds use the wrapper's own order, the
  // register-file kinds start at 10, and KIND_NONE expects no tiles.
  localparam int unsigned KIND_NONE = 99;

  typedef struct packed {
    int unsigned width;
    int unsigned depth;
    int unsigned kind;
  } shape_t;

  function automatic int unsigned tile_width(int unsigned kind);
    case (kind)
      0, 5: return 256;
      1: return 39;
      2: return 32;
      3: return 34;
      4, 10, 11: return 64;
      6: return 21;
      7: return 25;
      8: return 28;
      12: return 46;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned tile_depth(int unsigned kind);
    case (kind)
      0, 2, 3: return 256;
      1: return 2048;
      4, 10: return 128;
      5, 6, 7, 8, 11: return 64;
      12: return 32;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned expected_tiles(int unsigned kind, int unsigned width,
                                                 int unsigned depth);
    if (kind == KIND_NONE) return 0;
    return ((width + tile_width(
        kind
    ) - 1) / tile_width(
        kind
    )) * ((depth + tile_depth(
        kind
    ) - 1) / tile_depth(
        kind
    ));
  endfunction

  // Tiles seen under each wrapper instance, by kind and in all
  int tiles_of_kind[string];
  int tiles_in_all[string];

  function automatic void add_tile(string path, int unsigned kind);
    string wrapper = path;
    for (int i = 1; i + 8 <= path.len(); i++) begin
      if (path.substr(i, i + 7) == ".g_macro") begin
        wrapper = path.substr(0, i - 1);
        break;
      end
    end
    tiles_of_kind[$sformatf("%s %0d", wrapper, kind)]++;
    tiles_in_all[wrapper]++;
  endfunction

  function automatic int count_of_kind(string wrapper, int unsigned kind);
    string key = $sformatf("%s %0d", wrapper, kind);
    return tiles_of_kind.exists(key) ? tiles_of_kind[key] : 0;
  endfunction

  function automatic int count_in_all(string wrapper);
    return tiles_in_all.exists(wrapper) ? tiles_in_all[wrapper] : 0;
  endfunction

endpackage
