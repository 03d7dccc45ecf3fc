// =============================================================================
// dy_nbr_cand.sv : candidate offers of one PU size, duplicates marked
// =============================================================================

module dy_nbr_cand
  import dy_pkg::*;
#(
    localparam int unsigned NumOffers = 18
) (
    input  dy_mode_t        [          2:0] mpm_i,
    input  dy_prune_modes_t                 prune_i,
    output dy_mode_t        [NumOffers-1:0] offer_o,
    output logic            [NumOffers-1:0] fresh_o
);

  // ===========================================================================
  // Offers
  // ===========================================================================

  // verilog_format: off
  localparam dy_mode_t    ModeNone  = '1;
  localparam dy_mode_t    ModeFirst = 6'd2;
  localparam dy_mode_t    ModeLast  = 6'd34;
  localparam dy_mode_t    ModeDiag  = 6'd18;
  // verilog_format: on

  dy_mode_t [NumOffers-1:0] offer;
  logic     [NumOffers-1:0] fresh;
  dy_mode_t [          1:0] pruned;
  dy_mode_t [          1:0] pruned_wide;
  logic     [          2:0] angular;
  dy_mode_t [          2:0] below;
  dy_mode_t [          2:0] above;

  function automatic dy_mode_t mode_below(dy_mode_t mode);
    mode_below = (mode == ModeFirst) ? ModeLast : mode - 6'd1;
  endfunction

  function automatic dy_mode_t mode_above(dy_mode_t mode);
    mode_above = (mode == ModeLast) ? ModeFirst : mode + 6'd1;
  endfunction

  // An absent offer carries ModeNone, which no other offer can match
  for (genvar p = 0; p < 2; p++) begin : g_pruned
    assign pruned[p] = prune_i.valid[p] ? prune_i.mode[p] : ModeNone;
    assign pruned_wide[p] = (prune_i.valid[p] && (prune_i.mode[p] == ModeFirst))
                          ? ModeLast : ModeNone;
  end

  assign angular[0] = prune_i.valid[0] && (prune_i.mode[0] >= ModeFirst);
  assign angular[1] = prune_i.valid[1] && (prune_i.mode[1] >= ModeFirst);
  assign angular[2] = mpm_i[0] >= ModeFirst;

  for (genvar a = 0; a < 3; a++) begin : g_adjacent
    dy_mode_t base;

    assign base     = (a < 2) ? prune_i.mode[a] : mpm_i[0];
    assign below[a] = angular[a] ? mode_below(base) : ModeNone;
    assign above[a] = angular[a] ? mode_above(base) : ModeNone;
  end

  // Offer order after planar and DC, index 0 first
  assign offer = {
    ModeLast,
    ModeFirst,
    ModeDiag,
    ModeHor,
    ModeVer,
    above[2],
    below[2],
    above[1],
    below[1],
    above[0],
    below[0],
    mpm_i[2],
    mpm_i[1],
    mpm_i[0],
    pruned_wide[1],
    pruned[1],
    pruned_wide[0],
    pruned[0]
  };

  // ===========================================================================
  // Duplicates
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < NumOffers; i++) begin
      fresh[i] = (offer[i] != ModeNone) && (offer[i] != ModePlanar) && (offer[i] != ModeDc);
      for (int j = 0; j < i; j++) begin
        if (offer[j] == offer[i]) begin
          fresh[i] = 1'b0;
        end
      end
    end
  end

  assign offer_o = offer;
  assign fresh_o = fresh;

endmodule
