// =============================================================================
// dy_nbr_pick.sv : six-entry candidate list from marked offers
// =============================================================================

module dy_nbr_pick
  import dy_pkg::*;
#(
    localparam int unsigned NumOffers = 18
) (
    input  dy_mode_t      [NumOffers-1:0] offer_i,
    input  logic          [NumOffers-1:0] fresh_i,
    input  dy_mode_t      [          2:0] mpm_i,
    output dy_cand_list_t                 cand_o
);

  localparam int unsigned NumFree = MaxCand - 2;
  localparam int unsigned NumSteps = $clog2(NumOffers);

  // ===========================================================================
  // Fresh offers ahead of each offer
  // ===========================================================================

  // The counts saturate at four and are summed as a parallel prefix of five
  // levels, because a running count over 18 offers would be too deep.
  logic [   NumSteps:0][NumOffers-1:0][2:0] partial;
  logic [NumOffers-1:0][          2:0]      ahead;

  function automatic logic [2:0] add_saturated(logic [2:0] a, logic [2:0] b);
    logic [3:0] sum;
    sum           = 4'(a) + 4'(b);
    add_saturated = (sum > 4'(NumFree)) ? 3'(NumFree) : sum[2:0];
  endfunction

  for (genvar i = 0; i < NumOffers; i++) begin : g_prefix
    if (i == 0) begin : g_first
      assign partial[0][i] = '0;
    end else begin : g_rest
      assign partial[0][i] = 3'(fresh_i[i-1]);
    end

    for (genvar step = 1; step <= NumSteps; step++) begin : g_step
      localparam int unsigned Distance = 1 << (step - 1);

      if (i >= Distance) begin : g_add
        assign partial[step][i] = add_saturated(partial[step-1][i], partial[step-1][i-Distance]);
      end else begin : g_keep
        assign partial[step][i] = partial[step-1][i];
      end
    end
  end

  assign ahead = partial[NumSteps];

  // ===========================================================================
  // Entries
  // ===========================================================================

  // Planar and DC lead, and each fresh offer goes to the entry given by the
  // count ahead of it, so the select is one level of AND-OR per entry.
  always_comb begin
    cand_o         = '0;
    cand_o.num     = 3'(MaxCand);
    cand_o.mpm     = mpm_i;
    cand_o.list[0] = ModePlanar;
    cand_o.list[1] = ModeDc;
    for (int k = 0; k < NumFree; k++) begin
      for (int i = 0; i < NumOffers; i++) begin
        if (fresh_i[i] && (ahead[i] == 3'(k))) begin
          cand_o.list[k+2] = cand_o.list[k+2] | offer_i[i];
        end
      end
    end
  end

endmodule
