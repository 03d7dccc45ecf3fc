// =============================================================================
// dy_model_data.svh : picture, job, decision and beat classes
// =============================================================================

// =============================================================================
// Picture
// =============================================================================

class dy_model_picture;

  int width;
  int height;
  int bit_depth;
  int plane_width[3];
  int plane_height[3];
  int luma[];
  int cb[];
  int cr[];

  function new(int picture_width, int picture_height, int sample_depth);
    width        = picture_width;
    height       = picture_height;
    bit_depth    = sample_depth;
    plane_width  = '{width, width / 2, width / 2};
    plane_height = '{height, height / 2, height / 2};
    luma         = new[width * height];
    cb           = new[width * height / 4];
    cr           = new[width * height / 4];
    foreach (luma[i]) luma[i] = 0;
    foreach (cb[i]) cb[i] = 0;
    foreach (cr[i]) cr[i] = 0;
  endfunction

  function int get(int plane, int x, int y);
    case (plane)
      0:       return luma[y*plane_width[0]+x];
      1:       return cb[y*plane_width[1]+x];
      default: return cr[y*plane_width[2]+x];
    endcase
  endfunction

  function void set(int plane, int x, int y, int value);
    case (plane)
      0:       luma[y*plane_width[0]+x] = value;
      1:       cb[y*plane_width[1]+x] = value;
      default: cr[y*plane_width[2]+x] = value;
    endcase
  endfunction

  function dy_model_picture copy();
    dy_model_picture twin = new(width, height, bit_depth);
    twin.luma = luma;
    twin.cb   = cb;
    twin.cr   = cr;
    return twin;
  endfunction

  // Number of differing samples. The first few are printed.
  function int compare(dy_model_picture other, int max_print = 8);
    int errors = 0;
    int a;
    int b;

    if (other.width != width || other.height != height) begin
      $display("picture size %0dx%0d differs from %0dx%0d", other.width, other.height, width,
               height);
      return width * height;
    end
    for (int plane = 0; plane < 3; plane++) begin
      for (int y = 0; y < plane_height[plane]; y++) begin
        for (int x = 0; x < plane_width[plane]; x++) begin
          a = get(plane, x, y);
          b = other.get(plane, x, y);
          if (a == b) continue;
          if (errors < max_print) begin
            $display("plane %0d sample (%0d,%0d): %0d, expected %0d", plane, x, y, b, a);
          end
          errors++;
        end
      end
    end
    return errors;
  endfunction

  // ===========================================================================
  // Synthetic content
  // ===========================================================================

  function void fill_flat(int luma_value, int chroma_value);
    foreach (luma[i]) luma[i] = luma_value;
    foreach (cb[i]) cb[i] = chroma_value;
    foreach (cr[i]) cr[i] = chroma_value;
  endfunction

  // Diagonal ramps with a period of 256 samples, scaled to the bit depth
  function void fill_ramp();
    int scale = 1 << (bit_depth - 8);
    for (int plane = 0; plane < 3; plane++) begin
      for (int y = 0; y < plane_height[plane]; y++) begin
        for (int x = 0; x < plane_width[plane]; x++) begin
          set(plane, x, y, ((x * (plane + 1) + 2 * y) % 256) * scale);
        end
      end
    end
  endfunction

  // Uniform noise from a 32-bit xorshift, so every simulator sees the same picture
  function void fill_noise(int unsigned seed, int amplitude);
    int unsigned state = (seed == 0) ? 32'h1234_5678 : seed;
    int mid = 1 << (bit_depth - 1);
    int max_value = (1 << bit_depth) - 1;
    for (int plane = 0; plane < 3; plane++) begin
      for (int y = 0; y < plane_height[plane]; y++) begin
        for (int x = 0; x < plane_width[plane]; x++) begin
          state ^= state << 13;
          state ^= state >> 17;
          state ^= state << 5;
          set(plane, x, y, dy_model_lib::clip3(
              0, max_value, mid + int'(state % (2 * amplitude + 1)) - amplitude));
        end
      end
    end
  endfunction

  // Raw 4:2:0 frame, planar, one byte per sample at 8 bits and 16-bit
  // little-endian words above. Returns 0 when the file is short or missing.
  function bit load_yuv(string file_name, int frame = 0);
    int fd;
    int bytes_per_sample = (bit_depth > 8) ? 2 : 1;
    longint frame_bytes = longint'(width) * height * 3 / 2 * bytes_per_sample;
    int low;
    int high;
    int mask = (1 << bit_depth) - 1;

    fd = $fopen(file_name, "rb");
    if (fd == 0) return 0;
    if (frame != 0 && $fseek(fd, int'(frame_bytes * frame), 0) != 0) begin
      $fclose(fd);
      return 0;
    end
    for (int plane = 0; plane < 3; plane++) begin
      for (int y = 0; y < plane_height[plane]; y++) begin
        for (int x = 0; x < plane_width[plane]; x++) begin
          low  = $fgetc(fd);
          high = (bytes_per_sample == 2) ? $fgetc(fd) : 0;
          if (low < 0 || high < 0) begin
            $fclose(fd);
            return 0;
          end
          set(plane, x, y, (low | (high << 8)) & mask);
        end
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  // Same layout as load_yuv
  function bit save_yuv(string file_name);
    int fd;
    fd = $fopen(file_name, "wb");
    if (fd == 0) return 0;
    for (int plane = 0; plane < 3; plane++) begin
      for (int y = 0; y < plane_height[plane]; y++) begin
        for (int x = 0; x < plane_width[plane]; x++) begin
          $fwrite(fd, "%c", get(plane, x, y) & 8'hff);
          if (bit_depth > 8) $fwrite(fd, "%c", get(plane, x, y) >> 8);
        end
      end
    end
    $fclose(fd);
    return 1;
  endfunction

endclass

// =============================================================================
// Job
// =============================================================================

class dy_model_job;

  // Narrowest tile column when there are two or more
  localparam int MinTileCtus = 4;

  dy_job_t        desc;
  dy_weights_t    weights;
  dy_thresh_set_t thresh;
  int unsigned    lambda     [NumQpEntries];
  int unsigned    lambda_satd[NumQpEntries];
  byte            qp_map     [          ];

  function new();
    desc    = '0;
    weights = '0;
    thresh  = '0;
    foreach (lambda[i]) begin
      lambda[i]      = 0;
      lambda_satd[i] = 0;
    end
  endfunction

  // Descriptor of a packed picture at the given bases, defaults elsewhere
  function void set_picture(int width, int height, int bit_depth, int tile_cols, int pic_qp,
                            logic [AddrWidth-1:0] luma_base = 40'h00_1000_0000,
                            logic [AddrWidth-1:0] cb_base = 40'h00_2000_0000,
                            logic [AddrWidth-1:0] cr_base = 40'h00_3000_0000);
    int bytes_per_sample = (bit_depth > 8) ? 2 : 1;
    desc.width         = PicDimWidth'(width);
    desc.height        = PicDimWidth'(height);
    desc.tile_cols     = 3'(tile_cols);
    desc.pic_qp        = QpWidth'(pic_qp);
    desc.luma_base     = luma_base;
    desc.cb_base       = cb_base;
    desc.cr_base       = cr_base;
    desc.luma_stride   = StrideWidth'(((width * bytes_per_sample + 15) / 16) * 16);
    desc.chroma_stride = StrideWidth'(((width / 2 * bytes_per_sample + 15) / 16) * 16);
  endfunction

  // The tests' own choice of lambda table, not part of the specification:
  // lambda = 0.57 * 2^((QP - 12) / 3) * 4^(BitDepth - 8) in UQ20.8 and
  // lambda_SATD = sqrt(lambda) in UQ12.8, both rounded from real values.
  function void set_default_lambda(int bit_depth);
    real value;
    for (int qp = 0; qp < NumQpEntries; qp++) begin
      value           = 0.57 * (2.0 ** ((qp - 12) / 3.0)) * (4.0 ** (bit_depth - 8));
      lambda[qp]      = int'($floor(value * 256.0 + 0.5));
      lambda_satd[qp] = int'($floor($sqrt(value) * 256.0 + 0.5));
    end
  endfunction

  // The tests' own default weights, in UQ8.4 bits
  function void set_default_weights();
    weights.zero         = 12'd16;
    weights.nonzero      = 12'd16;
    weights.last         = 12'd16;
    weights.mag1         = 12'd16;
    weights.mag2         = 12'd32;
    weights.mag3         = 12'd64;
    weights.mag4         = 12'd128;
    weights.mpm0         = 12'd32;
    weights.mpm12        = 12'd48;
    weights.rem          = 12'd96;
    weights.split        = 12'd16;
    weights.part         = 12'd16;
    weights.chroma_dm    = 12'd16;
    weights.chroma_other = 12'd48;
  endfunction

  function int pic_ctu_cols();
    return (int'(desc.width) + CtuSize - 1) / CtuSize;
  endfunction

  function int pic_ctu_rows();
    return (int'(desc.height) + CtuSize - 1) / CtuSize;
  endfunction

  // First CTU column of tile t, H.265 uniform spacing
  function int col_bound(int tile);
    return (tile * pic_ctu_cols()) / int'(desc.tile_cols);
  endfunction

  function int delta_qp(int ctu_x, int ctu_y);
    int index = ctu_y * pic_ctu_cols() + ctu_x;
    if (!desc.qpmap_en || index >= qp_map.size()) return 0;
    return int'(qp_map[index]);
  endfunction

  // Empty when the descriptor can be started, else the first reason it cannot.
  // The QP map base must be aligned even while the map is disabled.
  function string check(int bit_depth);
    int width = int'(desc.width);
    int height = int'(desc.height);
    int tiles = int'(desc.tile_cols);
    int qp = int'(desc.pic_qp);
    int bytes_per_sample = (bit_depth > 8) ? 2 : 1;

    if (width == 0 || width > 4096 || width % 8 != 0) return "width";
    if (height == 0 || height > 4096 || height % 8 != 0) return "height";
    if (tiles < 1 || tiles > NumTiles) return "tile columns";
    if (qp > 51 || qp < -6 * (bit_depth - 8)) return "picture QP";
    if (desc.luma_base[3:0] != 0 || desc.cb_base[3:0] != 0 || desc.cr_base[3:0] != 0 ||
        desc.qpmap_base[3:0] != 0)
      return "base alignment";
    if (desc.luma_stride[3:0] != 0 || desc.chroma_stride[3:0] != 0) return "stride alignment";
    if (int'(desc.luma_stride) < width * bytes_per_sample) return "luma stride";
    if (int'(desc.chroma_stride) < width / 2 * bytes_per_sample) return "chroma stride";

    // Whole CTUs per column, and no minimum with one column
    if (tiles > 1) begin
      for (int t = 0; t < tiles; t++) begin
        if (col_bound(t + 1) - col_bound(t) < MinTileCtus) return "tile column width";
      end
    end
    return "";
  endfunction

endclass

// =============================================================================
// Decisions
// =============================================================================

// One luma PU or chroma block of a final CU
class dy_model_block;

  int     size;
  int     mode;
  longint cost;
  longint sse;
  int     bits;
  int     nonzero;
  int     mpm      [ 3];
  bit     mpm_flag;
  int     mpm_idx;
  int     rem;
  int     scan;
  // Levels in scan order, dropped once packed
  int     scanned  [];

  static function dy_model_block of_result(dy_model_result_t result);
    dy_model_block block = new;
    block.size     = result.size;
    block.mode     = result.mode;
    block.cost     = result.cost;
    block.sse      = result.sse;
    block.bits     = result.bits;
    block.nonzero  = result.nonzero;
    block.mpm      = result.mpm;
    block.mpm_flag = result.mpm_flag;
    block.mpm_idx  = result.mpm_idx;
    block.rem      = result.rem;
    block.scan     = result.scan;
    block.scanned  = new[result.size * result.size];
    foreach (block.scanned[i]) block.scanned[i] = result.scanned[i];
    return block;
  endfunction

endclass

// One final CU, luma PUs in z-order
class dy_model_cu;

  // Luma position in the picture
  int            x;
  int            y;
  int            size;
  bit            nxn;
  dy_model_block pu          [4];
  dy_model_block chroma      [2];
  int            chroma_ipm;
  int            chroma_mode;
  longint        luma_cost;
  longint        chroma_cost;
  int            qp_y;

  function int num_pu();
    return nxn ? 4 : 1;
  endfunction

  function bit cbf_luma(int k);
    return k < num_pu() && pu[k].nonzero != 0;
  endfunction

  function bit coded();
    for (int k = 0; k < num_pu(); k++) if (cbf_luma(k)) return 1;
    return chroma[0].nonzero != 0 || chroma[1].nonzero != 0;
  endfunction

  function string sprint();
    string text;
    text = $sformatf("cu (%0d,%0d) %0dx%0d%s modes", x, y, size, size, nxn ? " NxN" : "");
    for (int k = 0; k < num_pu(); k++) begin
      text = {text, $sformatf(" %0d%s", pu[k].mode, pu[k].nonzero != 0 ? "*" : "")};
    end
    text = {
      text,
      $sformatf(
          " chroma %0d (ipm %0d)%s%s qpy %0d J %0d+%0d",
          chroma_mode,
          chroma_ipm,
          chroma[0].nonzero != 0 ? " cb*" : "",
          chroma[1].nonzero != 0 ? " cr*" : "",
          qp_y,
          luma_cost,
          chroma_cost
      )
    };
    return text;
  endfunction

endclass

// Decision summary of one CTU
class dy_model_ctu;

  int         tile;
  int         ctu_x;
  int         ctu_y;
  int         qp;
  // QpY before the first coded TU
  int         qp_pred;
  bit         region_present[ 4];
  bit         split32       [ 4];
  // 4 * region + node
  bit         split16       [16];
  longint     luma_cost;
  longint     chroma_cost;
  // Decoding order
  dy_model_cu cus           [ $];

  function string sprint();
    string text;
    text = $sformatf(
        "ctu (%0d,%0d) tile %0d qp %0d pred %0d split32 %b%b%b%b split16 ",
        ctu_x,
        ctu_y,
        tile,
        qp,
        qp_pred,
        split32[0],
        split32[1],
        split32[2],
        split32[3]
    );
    for (int i = 0; i < 16; i++) text = {text, split16[i] ? "1" : "0"};
    foreach (cus[i]) text = {text, "\n  ", cus[i].sprint()};
    return text;
  endfunction

endclass
