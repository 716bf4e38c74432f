// SRAM macro shapes and the size rule shared by the RAM wrappers.
package stn_prim_pkg;

  // Arrays up to this size stay in flops under synthesis. Lint of a build without a RAM
  // would flag it as unused.
  // verilator lint_off UNUSEDPARAM
  localparam int unsigned FLOP_RAM_MAX_BITS = 4096;
  // verilator lint_on UNUSEDPARAM

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;      // um^2, from the macro datasheet
    bit          bit_mask;  // the macro has a bit write mask
  } sram_shape_t;

  // SINGLE-PORT MACROS WITH BIT MASK
  localparam int unsigned SRAM_1P_SHAPE_COUNT = 17;
  localparam sram_shape_t SRAM_1P_SHAPES[SRAM_1P_SHAPE_COUNT] = '{
      '{depth: 64, width: 64, area: 50489, bit_mask: 1'b1},
      '{depth: 256, width: 8, area: 17547, bit_mask: 1'b1},
      '{depth: 256, width: 16, area: 28127, bit_mask: 1'b1},
      '{depth: 256, width: 32, area: 49489, bit_mask: 1'b1},
      '{depth: 256, width: 48, area: 70850, bit_mask: 1'b1},
      '{depth: 256, width: 64, area: 93181, bit_mask: 1'b1},
      '{depth: 512, width: 8, area: 26138, bit_mask: 1'b1},
      '{depth: 512, width: 16, area: 45309, bit_mask: 1'b1},
      '{depth: 512, width: 32, area: 79720, bit_mask: 1'b1},
      '{depth: 512, width: 64, area: 150102, bit_mask: 1'b1},
      '{depth: 1024, width: 8, area: 49419, bit_mask: 1'b1},
      '{depth: 1024, width: 16, area: 79674, bit_mask: 1'b1},
      '{depth: 1024, width: 32, area: 140183, bit_mask: 1'b1},
      '{depth: 1024, width: 64, area: 263946, bit_mask: 1'b1},
      '{depth: 2048, width: 64, area: 491634, bit_mask: 1'b1},
      '{depth: 4096, width: 8, area: 146413, bit_mask: 1'b1},
      '{depth: 4096, width: 16, area: 257609, bit_mask: 1'b1}
  };

  // TWO-PORT MACROS
  // The 64-word macros have no bit mask and serve whole-word writes only
  localparam int unsigned SRAM_2P_SHAPE_COUNT = 10;
  localparam sram_shape_t SRAM_2P_SHAPES[SRAM_2P_SHAPE_COUNT] = '{
      '{depth: 256, width: 8, area: 38148, bit_mask: 1'b1},
      '{depth: 256, width: 16, area: 57521, bit_mask: 1'b1},
      '{depth: 256, width: 32, area: 96267, bit_mask: 1'b1},
      '{depth: 512, width: 8, area: 57397, bit_mask: 1'b1},
      '{depth: 512, width: 16, area: 88482, bit_mask: 1'b1},
      '{depth: 512, width: 32, area: 150650, bit_mask: 1'b1},
      '{depth: 1024, width: 16, area: 155154, bit_mask: 1'b1},
      '{depth: 1024, width: 32, area: 264167, bit_mask: 1'b1},
      '{depth: 64, width: 22, area: 39384, bit_mask: 1'b0},  // area from the LEF
      '{depth: 64, width: 32, area: 52621, bit_mask: 1'b0}
  };

  // Tiles needed to cover size, rounded up
  function automatic int unsigned tile_count(int unsigned size, int unsigned tile);
    return (size + tile - 1) / tile;
  endfunction

  // The mask flag of the shape plays no part in its area
  // verilator lint_off UNUSEDSIGNAL
  function automatic longint unsigned tiled_area(sram_shape_t shape, int unsigned depth,
                                                 int unsigned width);
    return longint'(tile_count(depth, shape.depth)) * tile_count(width, shape.width) * shape.area;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Smallest total macro area wins. On a tie the earlier, smaller macro is kept because
  // it spends less energy per access.
  function automatic sram_shape_t sram_1p_shape(int unsigned depth, int unsigned width);
    sram_shape_t best = SRAM_1P_SHAPES[0];
    for (int unsigned i = 1; i < SRAM_1P_SHAPE_COUNT; i++) begin
      if (tiled_area(SRAM_1P_SHAPES[i], depth, width) < tiled_area(best, depth, width)) begin
        best = SRAM_1P_SHAPES[i];
      end
    end
    return best;
  endfunction

  // Shapes within 1% of the smallest total area count as equal
  localparam longint unsigned AREA_LIMIT_PERCENT = 101;

  // Among the shapes within that limit of the smallest total area, the one with the fewest
  // macros wins, because every macro of a row is enabled on each access. A further tie keeps
  // the earlier, smaller macro. A shape without a bit mask is a candidate only for whole-word
  // writes.
  function automatic sram_shape_t sram_2p_shape(int unsigned depth, int unsigned width,
                                                bit bit_mask);
    longint unsigned area;
    longint unsigned tiles;
    longint unsigned smallest = 0;
    longint unsigned best_tiles = 0;
    sram_shape_t best = SRAM_2P_SHAPES[0];
    for (int unsigned i = 0; i < SRAM_2P_SHAPE_COUNT; i++) begin
      area = tiled_area(SRAM_2P_SHAPES[i], depth, width);
      if ((SRAM_2P_SHAPES[i].bit_mask || !bit_mask) && (smallest == 0 || area < smallest)) begin
        smallest = area;
      end
    end
    for (int unsigned i = 0; i < SRAM_2P_SHAPE_COUNT; i++) begin
      area = tiled_area(SRAM_2P_SHAPES[i], depth, width);
      tiles = longint'(tile_count(depth, SRAM_2P_SHAPES[i].depth)) *
          tile_count(width, SRAM_2P_SHAPES[i].width);
      if ((SRAM_2P_SHAPES[i].bit_mask || !bit_mask) &&
          area * 100 <= smallest * AREA_LIMIT_PERCENT &&
          (best_tiles == 0 || tiles < best_tiles)) begin
        best = SRAM_2P_SHAPES[i];
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

endpackage
