// ============================================================================
// dpf_ram_pkg.sv : RAM macro choice and tile geometry
// ============================================================================

package dpf_ram_pkg;

  // Arrays up to this size stay flops in every build
  localparam int unsigned FlopMaxBits = 4096;

  localparam int unsigned MaxMacros = 16;

  // Flop, write mux and read mux share of one stored bit, in the macro area
  // unit below, used to weigh a column remainder kept in flops
  localparam int unsigned FlopBitArea = 550;

  // Depth, width and area in thousandths of a square micron, depth 0 unused
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } ram_macro_t;

  typedef ram_macro_t [MaxMacros-1:0] ram_macros_t;

  // One array as rows by columns of one macro
  typedef struct packed {
    int unsigned macro;
    int unsigned depth;
    int unsigned width;
    int unsigned addr_width;
    int unsigned rows;
    int unsigned cols;
    int unsigned row_width;
    int unsigned wide_width;
    int unsigned rest_width;
  } ram_tiles_t;

  // Fewest rows first, because every extra row adds a read mux, then least
  // area. With allow_rest, the top bits that fill only part of a last column
  // may stay in flops instead, when that is smaller than the column.
  function automatic ram_tiles_t ram_tiles(int unsigned depth, int unsigned width,
                                           ram_macros_t macros, bit allow_rest);
    ram_tiles_t      tiles;
    longint unsigned best_cost;
    int unsigned     best;
    int unsigned     best_rest;
    best_cost = '1;
    best      = 0;
    best_rest = 0;
    for (int unsigned i = 0; i < MaxMacros; i++) begin
      if (macros[i].depth != 0) begin
        int unsigned     rows;
        int unsigned     cols;
        int unsigned     rest;
        longint unsigned cost;
        rows = (depth + macros[i].depth - 1) / macros[i].depth;
        cols = (width + macros[i].width - 1) / macros[i].width;
        cost = (64'(rows) << 40) + 64'(rows) * 64'(cols) * 64'(macros[i].area);
        if (cost < best_cost) begin
          best_cost = cost;
          best      = i;
          best_rest = 0;
        end

        // Whole columns only, remainder in flops
        cols = width / macros[i].width;
        rest = width - cols * macros[i].width;
        if (allow_rest && (cols > 0) && (rest > 0) && (rest * depth <= FlopMaxBits)) begin
          cost = (64'(rows) << 40) + 64'(rows) * 64'(cols) * 64'(macros[i].area) +
                 64'(rest) * 64'(depth) * 64'(FlopBitArea);
          if (cost < best_cost) begin
            best_cost = cost;
            best      = i;
            best_rest = rest;
          end
        end
      end
    end

    tiles.macro      = best;
    tiles.depth      = macros[best].depth;
    tiles.width      = macros[best].width;
    tiles.addr_width = $clog2(tiles.depth);
    tiles.rows       = (depth + tiles.depth - 1) / tiles.depth;
    tiles.rest_width = best_rest;
    tiles.cols       = (width - best_rest + tiles.width - 1) / tiles.width;
    tiles.row_width  = (tiles.rows > 1) ? $clog2(tiles.rows) : 1;
    tiles.wide_width = tiles.cols * tiles.width;
    return tiles;
  endfunction

endpackage
