// Sizes of the ASAP7 fakeram macros and the choice of tile for a RAM wrapper.
package amp_ram_pkg;

  localparam int unsigned FlopBitsMax = 4096;  // larger arrays go to macros
  localparam int unsigned RegfileTilesMax = 16;  // larger 1R1W arrays use two single-port copies
  // The layout keeps 10 um halos round the macros, but a margin that wide here would tile the
  // order record of the layout build in 256x256 macros, with 525 pins on one edge each, in place
  // of six 2048x39 tiles.
  localparam int unsigned HaloNm = 2000;  // margin round each tile when shapes are compared

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x_nm;
    int unsigned size_y_nm;
  } ram_shape_t;

  localparam int unsigned SinglePortShapes = 9;
  // The 128x64 register file is left out. Its M4 supply rails start 24 nm from its pin column,
  // so the router can reach most of its pins only with a spacing fault.
  localparam int unsigned RegfileShapes = 2;

  // MACRO SHAPES
  function automatic ram_shape_t single_port_shape(int unsigned index);
    case (index)
      0: return '{depth: 64, width: 21, size_x_nm: 5510, size_y_nm: 11200};
      1: return '{depth: 64, width: 25, size_x_nm: 13110, size_y_nm: 6000};
      2: return '{depth: 64, width: 28, size_x_nm: 14630, size_y_nm: 6000};
      3: return '{depth: 64, width: 256, size_x_nm: 33250, size_y_nm: 46800};
      4: return '{depth: 128, width: 64, size_x_nm: 16720, size_y_nm: 21600};
      5: return '{depth: 256, width: 32, size_x_nm: 8360, size_y_nm: 42000};
      6: return '{depth: 256, width: 34, size_x_nm: 8930, size_y_nm: 42000};
      7: return '{depth: 256, width: 256, size_x_nm: 33250, size_y_nm: 84000};
      default: return '{depth: 2048, width: 39, size_x_nm: 20330, size_y_nm: 166600};
    endcase
  endfunction

  function automatic ram_shape_t regfile_shape(int unsigned index);
    case (index)
      0: return '{depth: 32, width: 46, size_x_nm: 6080, size_y_nm: 16800};
      default: return '{depth: 64, width: 64, size_x_nm: 8360, size_y_nm: 28000};
    endcase
  endfunction

  function automatic ram_shape_t shape(bit regfile, int unsigned index);
    return regfile ? regfile_shape(index) : single_port_shape(index);
  endfunction

  // TILE CHOICE
  function automatic int unsigned tile_count(int unsigned tile_depth, int unsigned tile_width,
                                             int unsigned depth, int unsigned width);
    return ((depth + tile_depth - 1) / tile_depth) * ((width + tile_width - 1) / tile_width);
  endfunction

  // The shape whose tiles, halo included, cover the array in the least area.
  function automatic ram_shape_t best_shape(bit regfile, int unsigned depth, int unsigned width);
    ram_shape_t best;
    longint unsigned best_area;
    int unsigned shapes;
    best = shape(regfile, 0);
    best_area = '1;
    shapes = regfile ? RegfileShapes : SinglePortShapes;
    for (int unsigned index = 0; index < shapes; index++) begin
      ram_shape_t candidate;
      longint unsigned area;
      candidate = shape(regfile, index);
      area = longint'(tile_count(candidate.depth, candidate.width, depth, width)) *
          (longint'(candidate.size_x_nm) + longint'(2 * HaloNm)) *
          (longint'(candidate.size_y_nm) + longint'(2 * HaloNm));
      if (area < best_area) begin
        best = candidate;
        best_area = area;
      end
    end
    return best;
  endfunction

`ifndef SYNTHESIS
  // Seed for the random start contents of one RAM model, from +seed and the instance path.
  function automatic int unsigned fill_seed(string path);
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    for (int index = 0; index < path.len(); index++) begin
      seed = (seed ^ {24'd0, path.getc(index)}) * 32'h0100_0193;
    end
    return seed;
  endfunction
`endif

endpackage
