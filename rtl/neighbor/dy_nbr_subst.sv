// =============================================================================
// dy_nbr_subst.sv : reference sample substitution of one span
// =============================================================================

module dy_nbr_subst
  import dy_pkg::*;
#(
    parameter  dy_cfg_t     Cfg       = DyCfg10bit,
    parameter  int unsigned MaxGroups = 16,
    localparam int unsigned Span      = 4 * MaxGroups
) (
    input logic [MaxGroups-1:0] span_i,
    input logic [MaxGroups-1:0] avail_left_i,
    input logic [MaxGroups-1:0] avail_top_i,
    input logic                 avail_corner_i,

    input dy_sample_t [Span-1:0] left_i,
    input dy_sample_t            corner_i,
    input dy_sample_t [Span-1:0] top_i,

    output dy_sample_t [Span-1:0] left_o,
    output dy_sample_t            corner_o,
    output dy_sample_t [Span-1:0] top_o
);

  localparam dy_sample_t MidValue = dy_sample_t'(1 << (Cfg.BitDepth - 1));

  logic       [MaxGroups-1:0] left_ok;
  logic       [MaxGroups-1:0] top_ok;
  logic                       any_ok;
  dy_sample_t                 left_last;
  dy_sample_t                 top_last;
  dy_sample_t                 left_fill;
  dy_sample_t                 corner_fill;
  dy_sample_t                 top_fill;

  assign left_ok = avail_left_i & span_i;
  assign top_ok  = avail_top_i & span_i;
  assign any_ok  = (|left_ok) || (|top_ok) || avail_corner_i;

  // Last available sample of each side
  // Availability is a prefix of groups on both sides, so the highest
  // available group holds the sample that the H.265 scan carries onward.
  always_comb begin
    left_last = left_i[3];
    top_last  = top_i[3];
    for (int g = 0; g < MaxGroups; g++) begin
      if (left_ok[g]) begin
        left_last = left_i[4*g+3];
      end
      if (top_ok[g]) begin
        top_last = top_i[4*g+3];
      end
    end
  end

  // Fill values
  always_comb begin
    if (|left_ok) begin
      left_fill = left_last;
    end else if (avail_corner_i) begin
      left_fill = corner_i;
    end else begin
      left_fill = top_i[0];
    end

    if (avail_corner_i) begin
      corner_fill = corner_i;
    end else if (|left_ok) begin
      corner_fill = left_i[0];
    end else begin
      corner_fill = top_i[0];
    end

    if (|top_ok) begin
      top_fill = top_last;
    end else begin
      top_fill = corner_fill;
    end
  end

  // Substituted lines
  always_comb begin
    for (int i = 0; i < Span; i++) begin
      if (!span_i[i/4]) begin
        left_o[i] = '0;
        top_o[i]  = '0;
      end else if (!any_ok) begin
        left_o[i] = MidValue;
        top_o[i]  = MidValue;
      end else begin
        left_o[i] = left_ok[i/4] ? left_i[i] : left_fill;
        top_o[i]  = top_ok[i/4] ? top_i[i] : top_fill;
      end
    end
    corner_o = any_ok ? corner_fill : MidValue;
  end

endmodule
