// Macro shapes and the choice between flops and macros for the RAM wrappers.
package yf_ram_pkg;

  // LIMITS
  localparam int unsigned FLOP_LIMIT_BITS = 4096;  // larger arrays go to macros

  // ONE-PORT SHAPES
  // Areas are the macros' Liberty areas rounded to square microns.
  localparam int unsigned SP_SHAPES = 3;
  localparam int unsigned SP_256X32 = 0;
  localparam int unsigned SP_128X64 = 1;
  localparam int unsigned SP_2048X39 = 2;
  localparam int unsigned SP_DEPTH[SP_SHAPES] = '{256, 128, 2048};
  localparam int unsigned SP_WIDTH[SP_SHAPES] = '{32, 64, 39};
  localparam int unsigned SP_AREA[SP_SHAPES] = '{344, 344, 3354};

  // ONE-READ ONE-WRITE SHAPES
  // fakeregfile_128x64 is not used. Its abstract leaves M4 power rectangles 24 nm from its
  // signal pins outside the obstruction, and the router left violations beside every one.
  localparam int unsigned RF_SHAPES = 1;
  localparam int unsigned RF_64X64 = 0;
  localparam int unsigned RF_DEPTH[RF_SHAPES] = '{64};
  localparam int unsigned RF_WIDTH[RF_SHAPES] = '{64};
  localparam int unsigned RF_AREA[RF_SHAPES] = '{229};

  // SHAPE CHOICE
  // The smallest total macro area wins, and a tie goes to fewer macros.
  function automatic int unsigned tiles(int unsigned depth, int unsigned width,
                                        int unsigned macro_depth, int unsigned macro_width);
    return ((depth + macro_depth - 1) / macro_depth) * ((width + macro_width - 1) / macro_width);
  endfunction

  function automatic int unsigned sp_shape(int unsigned depth, int unsigned width);
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < SP_SHAPES; shape++) begin
      int unsigned count = tiles(depth, width, SP_DEPTH[shape], SP_WIDTH[shape]);
      int unsigned best_count = tiles(depth, width, SP_DEPTH[best], SP_WIDTH[best]);
      if (count * SP_AREA[shape] < best_count * SP_AREA[best] ||
          (count * SP_AREA[shape] == best_count * SP_AREA[best] && count < best_count)) begin
        best = shape;
      end
    end
    return best;
  endfunction

  function automatic int unsigned rf_shape(int unsigned depth, int unsigned width);
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < RF_SHAPES; shape++) begin
      int unsigned count = tiles(depth, width, RF_DEPTH[shape], RF_WIDTH[shape]);
      int unsigned best_count = tiles(depth, width, RF_DEPTH[best], RF_WIDTH[best]);
      if (count * RF_AREA[shape] < best_count * RF_AREA[best] ||
          (count * RF_AREA[shape] == best_count * RF_AREA[best] && count < best_count)) begin
        best = shape;
      end
    end
    return best;
  endfunction

endpackage
