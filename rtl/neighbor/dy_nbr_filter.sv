// =============================================================================
// dy_nbr_filter.sv : luma reference smoothing, [1 2 1] and strong
// =============================================================================

module dy_nbr_filter
  import dy_pkg::*;
#(
    parameter dy_cfg_t     Cfg    = DyCfg10bit,
    parameter int unsigned Span   = 16,          // 2N
    parameter bit          Strong = 1'b0         // bilinear option of 32x32
) (
    input dy_sample_t [Span-1:0] left_i,
    input dy_sample_t            corner_i,
    input dy_sample_t [Span-1:0] top_i,

    output dy_sample_t [Span-1:0] left_o,
    output dy_sample_t            corner_o,
    output dy_sample_t [Span-1:0] top_o
);

  // verilog_format: off
  localparam int unsigned SumWidth  = SampleWidth + 2;
  localparam int unsigned Half      = Span / 2;
  localparam int unsigned LerpWidth = SampleWidth + 7;
  localparam int signed   FlatLimit = 1 << (Cfg.BitDepth - 5);
  // verilog_format: on

  dy_sample_t [Span-1:0] left_smooth;
  dy_sample_t            corner_smooth;
  dy_sample_t [Span-1:0] top_smooth;

  // ===========================================================================
  // Three-tap filter
  // ===========================================================================

  function automatic dy_sample_t tap3(dy_sample_t a, dy_sample_t b, dy_sample_t c);
    logic [SumWidth-1:0] sum;
    sum  = SumWidth'(a) + (SumWidth'(b) << 1) + SumWidth'(c) + SumWidth'(2);
    tap3 = dy_sample_t'(sum >> 2);
  endfunction

  always_comb begin
    corner_smooth = tap3(left_i[0], corner_i, top_i[0]);
    for (int i = 0; i < Span; i++) begin
      if (i == Span - 1) begin
        left_smooth[i] = left_i[i];
        top_smooth[i]  = top_i[i];
      end else if (i == 0) begin
        left_smooth[i] = tap3(corner_i, left_i[0], left_i[1]);
        top_smooth[i]  = tap3(corner_i, top_i[0], top_i[1]);
      end else begin
        left_smooth[i] = tap3(left_i[i-1], left_i[i], left_i[i+1]);
        top_smooth[i]  = tap3(top_i[i-1], top_i[i], top_i[i+1]);
      end
    end
  end

  // ===========================================================================
  // Strong intra smoothing
  // ===========================================================================

  if (Strong) begin : g_strong
    logic signed [SumWidth:0] left_curve;
    logic signed [SumWidth:0] top_curve;
    logic        [SumWidth:0] left_flat;
    logic        [SumWidth:0] top_flat;
    logic                     use_strong;
    dy_sample_t  [  Span-1:0] left_lerp;
    dy_sample_t  [  Span-1:0] top_lerp;

    // Second difference across each side
    assign left_curve = $signed(
        {2'b00, corner_i}
    ) + $signed(
        {2'b00, left_i[Span-1]}
    ) - $signed(
        {1'b0, left_i[Half-1], 1'b0}
    );
    assign top_curve = $signed(
        {2'b00, corner_i}
    ) + $signed(
        {2'b00, top_i[Span-1]}
    ) - $signed(
        {1'b0, top_i[Half-1], 1'b0}
    );
    assign left_flat = left_curve[SumWidth] ? $unsigned(-left_curve) : $unsigned(left_curve);
    assign top_flat = top_curve[SumWidth] ? $unsigned(-top_curve) : $unsigned(top_curve);
    assign use_strong = (left_flat < (SumWidth + 1)'(FlatLimit))
                     && (top_flat < (SumWidth + 1)'(FlatLimit));

    // Bilinear lines between the corner and the far ends
    always_comb begin
      for (int i = 0; i < Span; i++) begin
        logic [LerpWidth-1:0] left_sum;
        logic [LerpWidth-1:0] top_sum;
        left_sum = LerpWidth'(Span - 1 - i) * LerpWidth'(corner_i)
                 + LerpWidth'(i + 1) * LerpWidth'(left_i[Span-1]) + LerpWidth'(Span / 2);
        top_sum  = LerpWidth'(Span - 1 - i) * LerpWidth'(corner_i)
                 + LerpWidth'(i + 1) * LerpWidth'(top_i[Span-1]) + LerpWidth'(Span / 2);
        left_lerp[i] = (i == Span - 1) ? left_i[i] : dy_sample_t'(left_sum >> $clog2(Span));
        top_lerp[i] = (i == Span - 1) ? top_i[i] : dy_sample_t'(top_sum >> $clog2(Span));
      end
    end

    assign left_o   = use_strong ? left_lerp : left_smooth;
    assign top_o    = use_strong ? top_lerp : top_smooth;
    assign corner_o = use_strong ? corner_i : corner_smooth;
  end else begin : g_plain
    assign left_o   = left_smooth;
    assign top_o    = top_smooth;
    assign corner_o = corner_smooth;
  end

endmodule
