// =============================================================================
// dy_pred_ctx.sv : reference selection and per-pass predictor context
// =============================================================================

module dy_pred_ctx
  import dy_pkg::*;
#(
    parameter int unsigned MainLow   = 32,
    parameter int unsigned MainSize  = 98,
    parameter int unsigned PairLow   = 4,
    parameter int unsigned PairSize  = 14,
    parameter int unsigned PartWidth = SampleWidth + 3
) (
    input dy_pass_kind_e kind_i,
    input dy_level_t     level_i,
    input dy_cand_idx_t  cand_i,
    input dy_mode_t      mode_i,
    input dy_ref_set_t   ref_i,
    input dy_weight_t    weight_mpm0_i,
    input dy_weight_t    weight_mpm12_i,
    input dy_weight_t    weight_rem_i,

    output dy_sample_t [MainSize-1:0]                main_o,
    output dy_sample_t [PairSize-1:0]                pair_o,
    output logic                                     rmd_o,
    output logic                                     quad_o,
    output logic                                     second_o,
    output logic                                     edge_filter_o,
    output dy_mode_t   [         1:0]                mode_o,
    output logic       [         1:0]                planar_o,
    output logic       [         1:0]                dc_o,
    output logic       [         1:0]                vertical_o,
    output logic       [         1:0][          6:0] angle_o,
    output dy_sample_t                               corner_o,
    output dy_sample_t                               top_right_o,
    output dy_sample_t                               bottom_left_o,
    output logic       [         7:0][PartWidth-1:0] dc_part_o,
    output dy_weight_t [         1:0]                bits_o
);

  typedef struct packed {
    logic              planar;
    logic              dc;
    logic              vertical;
    logic signed [6:0] angle;
  } mode_info_t;

  // ===========================================================================
  // Mode tables
  // ===========================================================================

  function automatic logic signed [6:0] intra_pred_angle(dy_mode_t mode);
    case (mode)
      6'd2, 6'd34:  intra_pred_angle = 7'sd32;
      6'd3, 6'd33:  intra_pred_angle = 7'sd26;
      6'd4, 6'd32:  intra_pred_angle = 7'sd21;
      6'd5, 6'd31:  intra_pred_angle = 7'sd17;
      6'd6, 6'd30:  intra_pred_angle = 7'sd13;
      6'd7, 6'd29:  intra_pred_angle = 7'sd9;
      6'd8, 6'd28:  intra_pred_angle = 7'sd5;
      6'd9, 6'd27:  intra_pred_angle = 7'sd2;
      6'd11, 6'd25: intra_pred_angle = -7'sd2;
      6'd12, 6'd24: intra_pred_angle = -7'sd5;
      6'd13, 6'd23: intra_pred_angle = -7'sd9;
      6'd14, 6'd22: intra_pred_angle = -7'sd13;
      6'd15, 6'd21: intra_pred_angle = -7'sd17;
      6'd16, 6'd20: intra_pred_angle = -7'sd21;
      6'd17, 6'd19: intra_pred_angle = -7'sd26;
      6'd18:        intra_pred_angle = -7'sd32;
      default:      intra_pred_angle = 7'sd0;
    endcase
  endfunction

  function automatic mode_info_t decode_mode(dy_mode_t mode);
    mode_info_t info;
    info.planar   = (mode == ModePlanar);
    info.dc       = (mode == ModeDc);
    info.vertical = (mode >= 6'd18) || (mode < 6'd2);
    info.angle    = intra_pred_angle(mode);
    return info;
  endfunction

  // Magnitudes of the negative angles and their |invAngle|
  localparam int unsigned NumNegAngles = 8;
  localparam int unsigned NegAngleMag[NumNegAngles] = '{2, 5, 9, 13, 17, 21, 26, 32};
  localparam int unsigned InvAngleMag[NumNegAngles] = '{4096, 1638, 910, 630, 482, 390, 315, 256};

  // Side position of the projected main[-k], clamped where never referenced
  function automatic int unsigned project(int unsigned k, int unsigned inv_angle);
    int unsigned position;
    position = ((k * inv_angle + 128) >> 8) - 1;
    return (position > RefSpan - 1) ? RefSpan - 1 : position;
  endfunction

  function automatic dy_sample_t [MainSize-1:0] build_main(dy_ref_line_t ref_line,
                                                           mode_info_t info);
    dy_sample_t [MainSize-1:0] main;
    dy_sample_t [ RefSpan-1:0] primary;
    dy_sample_t [ RefSpan-1:0] side;
    logic                      projected;
    primary       = info.vertical ? ref_line.top : ref_line.left;
    side          = info.vertical ? ref_line.left : ref_line.top;
    projected     = !info.planar && !info.dc && (info.angle < 0);

    main[MainLow] = ref_line.corner;
    for (int unsigned k = 1; k < MainSize - MainLow; k++) begin
      main[MainLow+k] = primary[(k>RefSpan)?RefSpan-1 : k-1];
    end

    for (int unsigned k = 1; k <= MainLow; k++) begin
      main[MainLow-k] = side[k-1];
      if (projected) begin
        for (int unsigned j = 0; j < NumNegAngles; j++) begin
          if (-int'(info.angle) == int'(NegAngleMag[j])) begin
            main[MainLow-k] = side[project(k, InvAngleMag[j])];
          end
        end
      end
    end
    return main;
  endfunction

  // intraHorVerDistThres of 8x8, 16x16 and 32x32
  function automatic logic [4:0] filter_threshold(dy_level_t level);
    case (level)
      Level8:  filter_threshold = 5'd7;
      Level16: filter_threshold = 5'd1;
      default: filter_threshold = 5'd0;
    endcase
  endfunction

  function automatic logic [4:0] min_dist_ver_hor(dy_mode_t mode);
    logic [5:0] to_ver;
    logic [5:0] to_hor;
    to_ver = (mode >= ModeVer) ? mode - ModeVer : ModeVer - mode;
    to_hor = (mode >= ModeHor) ? mode - ModeHor : ModeHor - mode;
    return 5'((to_ver < to_hor) ? to_ver : to_hor);
  endfunction

  function automatic dy_weight_t mode_bits(dy_mode_t mode, dy_mode_t [2:0] mpm, dy_weight_t mpm0,
                                           dy_weight_t mpm12, dy_weight_t rem);
    if (mode == mpm[0]) begin
      mode_bits = mpm0;
    end else if (mode == mpm[1] || mode == mpm[2]) begin
      mode_bits = mpm12;
    end else begin
      mode_bits = rem;
    end
  endfunction

  // ===========================================================================
  // Context
  // ===========================================================================

  dy_cand_list_t                cand;
  dy_ref_line_t                 line;
  mode_info_t    [         1:0] mode_info;
  logic                         luma;
  logic                         use_filtered;
  // Only main[-4..9] of the second 4x4 mode is kept
  /* verilator lint_off UNUSEDSIGNAL */
  dy_sample_t    [MainSize-1:0] pair_main;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cand = ref_i.cand;

  always_comb begin
    rmd_o     = (kind_i == PassRmd);
    luma      = (kind_i != PassChroma);
    quad_o    = rmd_o && (level_i == Level4);
    second_o  = quad_o && (cand_i + 3'd1 < cand.num);

    mode_o[0] = rmd_o ? cand.list[cand_i] : mode_i;
    mode_o[1] = second_o ? cand.list[cand_i+3'd1] : mode_o[0];
    for (int h = 0; h < 2; h++) begin
      mode_info[h]  = decode_mode(mode_o[h]);
      planar_o[h]   = mode_info[h].planar;
      dc_o[h]       = mode_info[h].dc;
      vertical_o[h] = mode_info[h].vertical;
      angle_o[h]    = mode_info[h].angle;
    end

    // Reference smoothing of clause 8.4.4.2.3, luma 8x8 to 32x32 only
    use_filtered = luma && (level_i != Level4) && (mode_o[0] != ModeDc) &&
        (min_dist_ver_hor(mode_o[0]) > filter_threshold(level_i));
    line = use_filtered ? ref_i.filtered : ref_i.raw;

    main_o = build_main(line, mode_info[0]);
    pair_main = build_main(line, mode_info[1]);
    pair_o = pair_main[MainLow-PairLow+:PairSize];

    // DC partial sums of eight samples, always over the unfiltered line
    for (int part = 0; part < 8; part++) begin
      dc_part_o[part] = '0;
      for (int k = 0; k < 8; k++) begin
        int unsigned position;
        dy_sample_t  term;
        position = 8 * (part % 4) + k;
        term     = (part < 4) ? ref_i.raw.top[position] : ref_i.raw.left[position];
        if (position >= (4 << level_i)) begin
          term = '0;
        end
        dc_part_o[part] = dc_part_o[part] + PartWidth'(term);
      end
    end

    edge_filter_o = luma && (level_i != Level32);
    corner_o      = line.corner;
    top_right_o   = line.top[4<<level_i];
    bottom_left_o = line.left[4<<level_i];

    for (int h = 0; h < 2; h++) begin
      bits_o[h] = mode_bits(mode_o[h], cand.mpm, weight_mpm0_i, weight_mpm12_i, weight_rem_i);
    end
  end

endmodule
