// =============================================================================
// dy_ram_pkg.sv : ASAP7 macro shapes and RAM tiling
// =============================================================================

package dy_ram_pkg;

  // Only the mapped wrappers of a synthesis build read the package, so a
  // simulation or lint build leaves all of it unused
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */

  // ===========================================================================
  // Macro shapes
  // ===========================================================================

  // Footprints from the LEF in units of 0.01 um2. The fakeram macros are
  // single port and the fakeregfile macros have one read and one write port.
  // verilog_format: off
  localparam int unsigned NumShapes      = 10;
  localparam int unsigned Shape256x256   = 0;
  localparam int unsigned Shape64x256    = 1;
  localparam int unsigned Shape256x128   = 2;
  localparam int unsigned Shape256x64    = 3;
  localparam int unsigned Shape128x64    = 4;
  localparam int unsigned Shape256x32    = 5;
  localparam int unsigned Shape2048x39   = 6;
  localparam int unsigned ShapeRf128x64  = 7;
  localparam int unsigned ShapeRf64x64   = 8;
  localparam int unsigned ShapeRf32x46   = 9;

  localparam int unsigned ShapeDepth[NumShapes] = '{256, 64, 256, 256, 128, 256, 2048, 128, 64, 32};
  localparam int unsigned ShapeWidth[NumShapes] = '{256, 256, 128, 64, 64, 32, 39, 64, 64, 46};
  localparam int unsigned ShapeArea[NumShapes]  = '{
      279300, 155610, 140448, 70224, 36115, 35112, 338698, 28090, 23408, 10214
  };
  localparam bit          ShapeTwoPort[NumShapes] = '{0, 0, 0, 0, 0, 0, 0, 1, 1, 1};
  // verilog_format: on

  // Arrays up to this size are left to flops
  localparam int unsigned FlopBits = 4096;

  // ===========================================================================
  // Tiling
  // ===========================================================================

  typedef struct packed {
    int unsigned shape;
    int unsigned macro_width;
    int unsigned macro_addr_width;
    int unsigned rows;
    int unsigned cols;
    int unsigned row_width;
    int unsigned pad_width;
  } dy_ram_tiling_t;

  function automatic int unsigned ram_macro_count(int unsigned depth, int unsigned width,
                                                  int unsigned shape);
    ram_macro_count = ((depth + ShapeDepth[shape] - 1) / ShapeDepth[shape])
                    * ((width + ShapeWidth[shape] - 1) / ShapeWidth[shape]);
  endfunction

  // Smallest footprint among the shapes of the port kind, ties to the shape
  // with fewer macros
  function automatic dy_ram_tiling_t ram_tiling(int unsigned depth, int unsigned width,
                                                bit two_port);
    int unsigned best;
    int unsigned best_count;
    int unsigned best_area;
    int unsigned count;
    int unsigned area;
    best       = NumShapes;
    best_count = 0;
    best_area  = 0;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      count = ram_macro_count(depth, width, shape);
      area  = count * ShapeArea[shape];
      if ((ShapeTwoPort[shape] == two_port) && ((best == NumShapes) || (area < best_area)
          || ((area == best_area) && (count < best_count)))) begin
        best       = shape;
        best_count = count;
        best_area  = area;
      end
    end
    ram_tiling.shape            = best;
    ram_tiling.macro_width      = ShapeWidth[best];
    ram_tiling.macro_addr_width = $clog2(ShapeDepth[best]);
    ram_tiling.rows             = (depth + ShapeDepth[best] - 1) / ShapeDepth[best];
    ram_tiling.cols             = (width + ShapeWidth[best] - 1) / ShapeWidth[best];
    ram_tiling.row_width        = (ram_tiling.rows > 1) ? $clog2(ram_tiling.rows) : 1;
    ram_tiling.pad_width        = ram_tiling.cols * ShapeWidth[best] - width;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage
