// =============================================================================
// dy_tb_job.svh : job descriptor, weights, thresholds and lambda table
// =============================================================================

class dy_tb_job;

  // ===========================================================================
  // Descriptor
  // ===========================================================================

  rand bit [AddrWidth-1:0] luma_base;
  rand bit [AddrWidth-1:0] cb_base;
  rand bit [AddrWidth-1:0] cr_base;
  rand bit [AddrWidth-1:0] qpmap_base;
  rand bit [StrideWidth-1:0] luma_stride;
  rand bit [StrideWidth-1:0] chroma_stride;
  rand int pic_qp;
  rand bit [TagWidth-1:0] job_tag;
  rand bit [11:0] stride_pad;

  int unsigned width;
  int unsigned height;
  int unsigned tile_cols;
  int unsigned bit_depth;
  int unsigned sample_bytes;
  bit qpmap_en;
  bit cross_4k;  // place row segments across 4 KB pages

  // One signed byte per CTU, picture raster order
  byte qpmap[];

  dy_weights_t weights;
  dy_thresh_set_t thresh;
  dy_lambda_entry_t lambda[NumQpEntries];

  // Alignment and the address space are applied in post_randomize, because
  // the solver fails at random on wide address constraints
  constraint c_pad {stride_pad < 12'd2048;}

  constraint c_qp {pic_qp inside {[22 : 37]};}

  function new(int unsigned width, int unsigned height, int unsigned tile_cols,
               int unsigned bit_depth);
    this.width        = width;
    this.height       = height;
    this.tile_cols    = tile_cols;
    this.bit_depth    = bit_depth;
    this.sample_bytes = bit_depth > 8 ? 2 : 1;
    set_default_weights();
    set_lambda_table();
    thresh = '0;
  endfunction

  // ===========================================================================
  // Derived geometry
  // ===========================================================================

  function int unsigned ctu_cols();
    return (width + CtuSize - 1) / CtuSize;
  endfunction

  function int unsigned ctu_rows();
    return (height + CtuSize - 1) / CtuSize;
  endfunction

  function int unsigned col_bound(int unsigned i);
    return (i * ctu_cols()) / tile_cols;
  endfunction

  function int unsigned tile_of_col(int unsigned ctu_x);
    for (int unsigned t = 0; t < tile_cols; t++) begin
      if (ctu_x < col_bound(t + 1)) return t;
    end
    return tile_cols - 1;
  endfunction

  function int unsigned luma_row_bytes();
    return width * sample_bytes;
  endfunction

  function int unsigned chroma_row_bytes();
    return width / 2 * sample_bytes;
  endfunction

  // ===========================================================================
  // Placement after randomization
  // ===========================================================================

  // Strides and bases are fixed up here rather than in constraints, because
  // the solver is slow on products of random variables.
  function void post_randomize();
    bit [AddrWidth-1:0] span;
    luma_base &= 40'h7F_FFFF_FFF0;
    cb_base &= 40'h7F_FFFF_FFF0;
    cr_base &= 40'h7F_FFFF_FFF0;
    qpmap_base &= 40'h7F_FFFF_FFF0;
    stride_pad &= 12'hFF0;
    if (stride_pad[10]) stride_pad = '0;
    luma_stride   = StrideWidth'(round16(luma_row_bytes()) + stride_pad);
    chroma_stride = StrideWidth'(round16(chroma_row_bytes()) + stride_pad / 2 / 16 * 16);
    if (cross_4k) begin
      // Rows start 16 bytes before a page and strides are odd multiples of
      // 16, so segments land across pages at many offsets
      luma_stride   = StrideWidth'(round16(luma_row_bytes()) + 16 * 33);
      chroma_stride = StrideWidth'(round16(chroma_row_bytes()) + 16 * 17);
      luma_base     = {luma_base[AddrWidth-1:12], 12'hFF0};
      cb_base       = {cb_base[AddrWidth-1:12], 12'hFE0};
      cr_base       = {cr_base[AddrWidth-1:12], 12'hF90};
      qpmap_base    = {qpmap_base[AddrWidth-1:12], 12'hFF0};
    end

    // Keep the planes apart
    span       = AddrWidth'(luma_stride) * height + 4096;
    cb_base    = luma_base + span + (cb_base & 40'hFFF0);
    span       = AddrWidth'(chroma_stride) * height / 2 + 4096;
    cr_base    = cb_base + span + (cr_base & 40'hFFF0);
    qpmap_base = cr_base + span + (qpmap_base & 40'hFFF0);
    if (cross_4k) begin
      cb_base    = {cb_base[AddrWidth-1:12], 12'hFE0};
      cr_base    = {cr_base[AddrWidth-1:12], 12'hF90};
      qpmap_base = {qpmap_base[AddrWidth-1:12], 12'hFF0};
    end
  endfunction

  static function int unsigned round16(int unsigned value);
    return (value + 15) / 16 * 16;
  endfunction

  // ===========================================================================
  // Delta-QP map
  // ===========================================================================

  // kind: off, random, alternate (+4 and 0 at every CTU), extremes, sweep
  // (CTU QP one above the last, from one below the variant's minimum)
  function void make_qpmap(string kind);
    int n;
    int qp_min;
    n        = ctu_cols() * ctu_rows();
    qp_min   = -6 * (int'(bit_depth) - 8);
    qpmap_en = kind != "off";
    qpmap    = new[n];
    foreach (qpmap[i]) begin
      case (kind)
        "random":    qpmap[i] = byte'($urandom_range(12) - 6);
        "alternate": qpmap[i] = (i % 2) ? 8'sd4 : 8'sd0;
        "extremes":  qpmap[i] = (i % 3 == 0) ? -8'sd128 : (i % 3 == 1) ? 8'sd127 : 8'sd0;
        "sweep":     qpmap[i] = byte'(qp_min - 1 + i - pic_qp);
        default:     qpmap[i] = 0;
      endcase
    end
  endfunction

  // ===========================================================================
  // Rate weights and lambda table
  // ===========================================================================

  function void set_default_weights();
    weights.zero         = 12'd16;
    weights.nonzero      = 12'd40;
    weights.last         = 12'd16;
    weights.mag1         = 12'd16;
    weights.mag2         = 12'd40;
    weights.mag3         = 12'd80;
    weights.mag4         = 12'd200;
    weights.mpm0         = 12'd16;
    weights.mpm12        = 12'd40;
    weights.rem          = 12'd88;
    weights.split        = 12'd16;
    weights.part         = 12'd24;
    weights.chroma_dm    = 12'd8;
    weights.chroma_other = 12'd40;
  endfunction

  // Scale every weight by 50 % to 150 %
  function void jitter_weights();
    dy_weight_t list[14];
    list = '{
        weights.zero,
        weights.nonzero,
        weights.last,
        weights.mag1,
        weights.mag2,
        weights.mag3,
        weights.mag4,
        weights.mpm0,
        weights.mpm12,
        weights.rem,
        weights.split,
        weights.part,
        weights.chroma_dm,
        weights.chroma_other
    };
    foreach (list[i]) list[i] = dy_weight_t'(list[i] * $urandom_range(150, 50) / 100);
    {weights.zero, weights.nonzero, weights.last, weights.mag1, weights.mag2,
     weights.mag3, weights.mag4, weights.mpm0, weights.mpm12, weights.rem,
     weights.split, weights.part, weights.chroma_dm, weights.chroma_other} =
        {
      list[0],
      list[1],
      list[2],
      list[3],
      list[4],
      list[5],
      list[6],
      list[7],
      list[8],
      list[9],
      list[10],
      list[11],
      list[12],
      list[13]
    };
  endfunction

  // lambda = 0.57 * 2^((QP - 12) / 3), scaled by 4^(BitDepth - 8) for the
  // SSE range, and lambda_SATD = sqrt(lambda)
  function void set_lambda_table();
    real value;
    for (int qp = 0; qp < NumQpEntries; qp++) begin
      value                  = 0.57 * (2.0 ** ((qp - 12) / 3.0)) * (4.0 ** (bit_depth - 8));
      lambda[qp].lambda      = dy_lambda_t'(longint'(value * 256.0));
      lambda[qp].lambda_satd = dy_lambda_satd_t'(longint'($sqrt(value) * 256.0));
    end
  endfunction

  // ===========================================================================
  // Report
  // ===========================================================================

  function string describe();
    return $sformatf(
        {
          "%0dx%0d BitDepth %0d tiles %0d QP %0d tag %0d map %0d ",
          "TH %0d/%0d/%0d luma %h/%0d chroma %h,%h/%0d qpmap %h"
        },
        width,
        height,
        bit_depth,
        tile_cols,
        pic_qp,
        job_tag,
        qpmap_en,
        thresh.th32,
        thresh.th16,
        thresh.th8,
        luma_base,
        luma_stride,
        cb_base,
        cr_base,
        chroma_stride,
        qpmap_base
    );
  endfunction

endclass
