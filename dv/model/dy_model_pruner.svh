// =============================================================================
// dy_model_pruner.svh : gradient-histogram mode pruner
// =============================================================================

class dy_model_pruner;

  localparam int NumBins = 35;
  localparam int NumSteps = 8;
  localparam int NumPrunerLevels = 3;

  // ===========================================================================
  // Pruner modes of the last picture, per level and block in picture raster
  // ===========================================================================

  int width;
  int height;
  int block_cols[NumPrunerLevels];
  int mode0     [NumPrunerLevels] [];
  int mode1     [NumPrunerLevels] [];
  bit valid0    [NumPrunerLevels] [];
  bit valid1    [NumPrunerLevels] [];

  // ===========================================================================
  // Block functions
  // ===========================================================================

  static function int angle_step(int k);
    case (k)
      0:       return 2;
      1:       return 5;
      2:       return 9;
      3:       return 13;
      4:       return 17;
      5:       return 21;
      6:       return 26;
      default: return 32;
    endcase
  endfunction

  // Sobel gradients of sample (x, y) of a region part of w x h samples,
  // held at index y * 32 + x
  static function void gradient(int region[1024], int w, int h, int x, int y, output int gx,
                                output int gy);
    int xc = dy_model_lib::clip3(1, w - 2, x);
    int yc = dy_model_lib::clip3(1, h - 2, y);
    int up = (yc - 1) * 32;
    int mid = yc * 32;
    int down = (yc + 1) * 32;

    gx = (region[up+xc+1] + 2 * region[mid+xc+1] + region[down+xc+1])
       - (region[up+xc-1] + 2 * region[mid+xc-1] + region[down+xc-1]);
    gy = (region[down+xc-1] + 2 * region[down+xc] + region[down+xc+1])
       - (region[up+xc-1] + 2 * region[up+xc] + region[up+xc+1]);
  endfunction

  // Weight and direction bin of one gradient. The bin is 0 when the weight is.
  static function void bin_of(int gx, int gy, output int bin, output int weight);
    int ax = (gx < 0) ? -gx : gx;
    int ay = (gy < 0) ? -gy : gy;
    bit same_sign = (gx >= 0 && gy >= 0) || (gx <= 0 && gy <= 0);
    int k = 0;

    weight = ax + ay;
    bin    = 0;
    if (weight == 0) return;
    if (ax <= ay) begin
      for (int i = 0; i < NumSteps; i++) if (32 * ax >= angle_step(i) * ay) k++;
      bin = same_sign ? 10 - k : 10 + k;
    end else begin
      for (int i = 0; i < NumSteps; i++) if (32 * ay >= angle_step(i) * ax) k++;
      bin = same_sign ? 26 + k : 26 - k;
    end
  endfunction

  // Largest and second largest bin, equal weights to the lower mode
  static function void top_two(int hist[NumBins], output int mode[2], output bit valid[2]);
    mode  = '{0, 0};
    valid = '{0, 0};
    for (int b = 0; b < NumBins; b++) begin
      if (hist[b] == 0) continue;
      if (!valid[0] || hist[b] > hist[mode[0]]) begin
        mode[1]  = mode[0];
        valid[1] = valid[0];
        mode[0]  = b;
        valid[0] = 1;
      end else if (!valid[1] || hist[b] > hist[mode[1]]) begin
        mode[1]  = b;
        valid[1] = 1;
      end
    end
  endfunction

  // Histograms of one region part: hist8 of the 8x8 blocks in raster order
  // of the region (4 per row), hist16 of the 16x16 blocks likewise (2 per
  // row) and hist32. Blocks outside the part stay empty.
  static function void region_histograms(int region[1024], int w, int h,
                                         output int hist8[16][NumBins],
                                         output int hist16[4][NumBins], output int hist32[NumBins]);
    int gx;
    int gy;
    int bin;
    int weight;

    foreach (hist8[i, b]) hist8[i][b] = 0;
    foreach (hist16[i, b]) hist16[i][b] = 0;
    foreach (hist32[b]) hist32[b] = 0;
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        gradient(region, w, h, x, y, gx, gy);
        bin_of(gx, gy, bin, weight);
        if (weight != 0) hist8[(y/8)*4+x/8][bin] += weight;
      end
    end
    for (int i = 0; i < 16; i++) begin
      for (int b = 0; b < NumBins; b++) begin
        hist16[((i/4)/2)*2+(i%4)/2][b] += hist8[i][b];
        hist32[b] += hist8[i][b];
      end
    end
  endfunction

  // ===========================================================================
  // Picture
  // ===========================================================================

  function void run(dy_model_picture pic);
    int region[1024];
    int hist8[16][NumBins];
    int hist16[4][NumBins];
    int hist32[NumBins];
    int w;
    int h;

    width  = pic.width;
    height = pic.height;
    for (int level = 0; level < NumPrunerLevels; level++) begin
      int size = 8 << level;
      int rows = (height + size - 1) / size;
      block_cols[level] = (width + size - 1) / size;
      mode0[level]      = new[block_cols[level] * rows];
      mode1[level]      = new[block_cols[level] * rows];
      valid0[level]     = new[block_cols[level] * rows];
      valid1[level]     = new[block_cols[level] * rows];
    end

    for (int region_y = 0; region_y < height; region_y += 32) begin
      for (int region_x = 0; region_x < width; region_x += 32) begin
        w = (width - region_x < 32) ? width - region_x : 32;
        h = (height - region_y < 32) ? height - region_y : 32;
        foreach (region[i]) region[i] = 0;
        for (int y = 0; y < h; y++) begin
          for (int x = 0; x < w; x++) region[y*32+x] = pic.get(0, region_x + x, region_y + y);
        end
        region_histograms(region, w, h, hist8, hist16, hist32);
        for (int i = 0; i < 16; i++) begin
          if (8 * (i % 4) < w && 8 * (i / 4) < h)
            store(0, region_x + 8 * (i % 4), region_y + 8 * (i / 4), hist8[i]);
        end
        for (int i = 0; i < 4; i++) begin
          if (16 * (i % 2) < w && 16 * (i / 2) < h)
            store(1, region_x + 16 * (i % 2), region_y + 16 * (i / 2), hist16[i]);
        end
        store(2, region_x, region_y, hist32);
      end
    end
  endfunction

  protected function int index_of(int level, int x, int y);
    return (y >> (3 + level)) * block_cols[level] + (x >> (3 + level));
  endfunction

  protected function void store(int level, int x, int y, int hist[NumBins]);
    int mode[2];
    bit valid[2];
    int index = index_of(level, x, y);
    top_two(hist, mode, valid);
    mode0[level][index]  = mode[0];
    mode1[level][index]  = mode[1];
    valid0[level][index] = valid[0];
    valid1[level][index] = valid[1];
  endfunction

  // Pruner modes of the n x n block (8, 16 or 32) holding luma sample (x, y)
  function void modes(int x, int y, int n, output int mode[2], output bit valid[2]);
    int level = dy_model_lib::log2_size(n) - 3;
    int index = index_of(level, x, y);
    mode  = '{mode0[level][index], mode1[level][index]};
    valid = '{valid0[level][index], valid1[level][index]};
  endfunction

endclass
