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

  // kind: flat, noise, blocks (flat and noisy 8x8 blocks), ramp, saturated,
  // patches, sparse, fine, diagonal, chroma, angles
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
            "patches":   value = patch_sample(p, x, y, seed);
            "sparse":    value = sparse_sample(p, x, y, seed);
            "fine":      value = fine_sample(p, x, y, seed);
            "diagonal":  value = diagonal_sample(p, x, y, seed);
            "chroma":    value = chroma_sample(p, x, y);
            "angles":    value = angle_sample(p, x, y, seed);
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

  // 8-bit level at the picture's bit depth
  function int unsigned scale(int value);
    if (value < 0) value = 0;
    if (value > 255) value = 255;
    return (int'(value) << (bit_depth - 8)) | (int'(value) >> (16 - bit_depth));
  endfunction

  function int unsigned cell_hash(int unsigned x, int unsigned y, int unsigned seed);
    int unsigned h;
    h = (x * 32'h9E37_79B1) ^ (y * 32'h85EB_CA77) ^ (seed * 32'hC2B2_AE3D);
    h ^= h >> 15;
    h *= 32'h2C1B_3C6D;
    h ^= h >> 13;
    return h;
  endfunction

  // One kind per 16x16 luma block (8x8 in chroma): flat, ramp, weak or
  // strong noise
  function int unsigned patch_sample(int p, int unsigned x, int unsigned y, int unsigned seed);
    int unsigned shift;
    int unsigned pick;
    shift = p == 0 ? 4 : 3;
    pick  = cell_hash(x >> shift, y >> shift, seed) % 20;
    if (pick < 9) return scale(90 + 30 * p + 4 * int'((x >> shift) % 3));
    if (pick < 14) return scale(40 + int'(x % 64) + int'(y % 64) + 20 * p);
    if (pick < 17) return scale(120 + $urandom_range(12) - 6);
    return scale(128 + $urandom_range(160) - 80);
  endfunction

  // Flat picture with about one 8x8 luma block in 24 of noise
  function int unsigned sparse_sample(int p, int unsigned x, int unsigned y, int unsigned seed);
    int unsigned shift;
    shift = p == 0 ? 3 : 2;
    if (cell_hash(x >> shift, y >> shift, seed) % 24 == 0) return scale($urandom_range(255));
    return scale(100 + 25 * p + int'((x >> 5) % 2) * 3);
  endfunction

  // A level and a ramp across or down each 4x4 luma cell, so 4x4 PUs win
  function int unsigned fine_sample(int p, int unsigned x, int unsigned y, int unsigned seed);
    int unsigned shift;
    int unsigned hash;
    shift = p == 0 ? 2 : 1;
    hash  = cell_hash(x >> shift, y >> shift, seed + p);
    return scale(40 + int'(hash % 120) + 24 * int'((hash >> 8) % 2 ? x % 4 : y % 4));
  endfunction

  // Straight edges, one direction per 64x32 luma strip: 45 degrees in
  // either sense or a steeper negative angle, so that every direction meets
  // tile and picture edges somewhere
  function int unsigned diagonal_sample(int p, int unsigned x, int unsigned y, int unsigned seed);
    int unsigned sx;
    int unsigned sy;
    int unsigned slope;
    int position;
    sx = p == 0 ? x : 2 * x;
    sy = p == 0 ? y : 2 * y;
    case (cell_hash(
        sx >> 6, sy >> 5, seed
    ) % 3)
      0: position = int'(sx + sy);
      1: position = int'(sx) - int'(sy) + 4096;
      default: begin
        slope = 1 + cell_hash(sx >> 5, sy >> 5, seed) % 3;
        position = int'(sx) - int'(slope * sy) + 4096 * 4;
      end
    endcase
    return scale(((position / 3) % 2) ? 200 - 30 * p : 50 + 30 * p);
  endfunction

  // Stripes along the prediction direction of one angular mode per 32x32
  // luma region, modes 2 to 34 in turn, 2 to 8 samples wide
  function int unsigned angle_sample(int p, int unsigned x, int unsigned y, int unsigned seed);
    int angle[33] = '{
        32, 26, 21, 17, 13, 9, 5, 2, 0, -2, -5, -9, -13, -17, -21, -26, -32,
        -26, -21, -17, -13, -9, -5, -2, 0, 2, 5, 9, 13, 17, 21, 26, 32
    };
    int unsigned sx;
    int unsigned sy;
    int unsigned mode;
    int unsigned width;
    int position;
    sx    = p == 0 ? x : 2 * x;
    sy    = p == 0 ? y : 2 * y;
    mode  = 2 + ((sx >> 5) + 7 * (sy >> 5) + seed) % 33;
    width = 2 + cell_hash(sx >> 5, sy >> 5, seed) % 7;

    // Modes 18 and up predict from the row above, lower modes from the left
    if (mode >= 18) position = 32 * int'(sx) - angle[mode-2] * int'(sy);
    else position = 32 * int'(sy) - angle[mode-2] * int'(sx);
    position += 32 * 4096 * 8;
    return scale(((position / (32 * int'(width))) % 2) ? 190 - 40 * p : 60 + 40 * p);
  endfunction

  // Smooth luma under dense chroma texture
  function int unsigned chroma_sample(int p, int unsigned x, int unsigned y);
    if (p == 0) return scale(80 + int'((x + y) % 128) / 2);
    return scale(128 + ((x / 2 + y / 3 + p) % 2 ? 60 : -60) + $urandom_range(40) - 20);
  endfunction

endclass
