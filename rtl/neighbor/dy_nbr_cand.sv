// =============================================================================
// dy_nbr_cand.sv : candidate list of one PU size
// =============================================================================

module dy_nbr_cand
  import dy_pkg::*;
(
    input  dy_mode_t        [2:0] mpm_i,
    input  dy_prune_modes_t       prune_i,
    output dy_cand_list_t         cand_o
);

  // ===========================================================================
  // Planar, DC, pruner modes, MPMs, duplicates dropped, six at most
  // ===========================================================================

  localparam int unsigned NumOffered = 7;

  dy_mode_t [NumOffered-1:0] offered;
  logic     [NumOffered-1:0] offered_valid;
  logic     [NumOffered-1:0] fresh;

  assign offered = {
    mpm_i[2], mpm_i[1], mpm_i[0], prune_i.mode[1], prune_i.mode[0], ModeDc, ModePlanar
  };
  assign offered_valid = {3'b111, prune_i.valid[1], prune_i.valid[0], 2'b11};

  // An entry equal to any earlier offered entry is a duplicate
  always_comb begin
    for (int i = 0; i < NumOffered; i++) begin
      fresh[i] = offered_valid[i];
      for (int j = 0; j < i; j++) begin
        if (offered_valid[j] && (offered[j] == offered[i])) begin
          fresh[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    cand_o     = '0;
    cand_o.mpm = mpm_i;
    for (int i = 0; i < NumOffered; i++) begin
      if (fresh[i] && (cand_o.num < 3'(MaxCand))) begin
        cand_o.list[cand_o.num] = offered[i];
        cand_o.num              = cand_o.num + 3'd1;
      end
    end
  end

endmodule
