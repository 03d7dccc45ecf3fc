// =============================================================================
// dy_tb_picture.svh : 4:2:0 picture, loaded from a file or synthesized
// =============================================================================

class dy_tb_picture;

  int unsigned      width;
  int unsigned      height;
  int unsigned      bit_depth;
  string            name;

  // Samples in raster order, one array per plane (Y, Cb, Cr)
  shortint unsigned plane     [3][];

  function new(int unsigned width, int unsigned height, int unsigned bit_depth);
    this.width     = width;
    this.height    = height;
    this.bit_depth = bit_depth;
    for (int p = 0; p < 3; p++) plane[p] = new[plane_width(p) * plane_height(p)];
  endfunction

  function int unsigned plane_width(int p);
    return p == 0 ? width : width / 2;
  endfunction

  function int unsigned plane_height(int p);
    return p == 0 ? height : height / 2;
  endfunction

  function shortint unsigned get(int p, int unsigned x, int unsigned y);
    return plane[p][y*plane_width(p)+x];
  endfunction

  function void set(int p, int unsigned x, int unsigned y, int unsigned value);
    plane[p][y*plane_width(p)+x] = shortint'(value);
  endfunction

  // ===========================================================================
  // Raw yuv420p or yuv420p10le file
  // ===========================================================================

  function bit load(string path);
    int fd;
    int lo;
    int hi;
    int unsigned mask;
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $display("ERROR: %s", $sformatf("picture: cannot open %s", path));
      return 0;
    end
    name = path;
    mask = (1 << bit_depth) - 1;
    for (int p = 0; p < 3; p++) begin
      foreach (plane[p][i]) begin
        lo = $fgetc(fd);
        hi = 0;
        if (bit_depth > 8) hi = $fgetc(fd);
        if (lo < 0 || hi < 0) begin
          $display("ERROR: %s", $sformatf("picture: %s is shorter than %0dx%0d", path, width,
                                          height));
          $fclose(fd);
          return 0;
        end
        plane[p][i] = shortint'((hi << 8 | lo) & mask);
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  // ===========================================================================
  // Synthetic content
  // ===========================================================================

  // kind: flat, noise, blocks (flat and noisy 8x8 blocks), ramp, saturated
  function void synthesize(string kind, int unsigned seed);
    int unsigned top;
    int unsigned value;
    int unsigned noisy;
    top  = (1 << bit_depth) - 1;
    name = {"synthetic ", kind};
    void'($urandom(seed));
    for (int p = 0; p < 3; p++) begin
      for (int unsigned y = 0; y < plane_height(p); y++) begin
        for (int unsigned x = 0; x < plane_width(p); x++) begin
          case (kind)
            "flat":      value = (top + 1) / 2 - 19 + 17 * p;
            "noise":     value = $urandom_range(top);
            "ramp":      value = ((x + 2 * y) << (bit_depth - 8)) % (top + 1);
            "saturated": value = ((x / 4 + y / 4 + p) % 2) ? top : 0;
            default: begin
              noisy = ((x >> (p == 0 ? 3 : 2)) * 7 + (y >> (p == 0 ? 3 : 2)) * 3 + seed) % 5;
              value = noisy == 0 ? $urandom_range(top) : (top + 1) / 4 + 40 * p;
            end
          endcase
          set(p, x, y, value);
        end
      end
    end
  endfunction

endclass
