// =============================================================================
// dy_qt_link.sv : tile channels shared by luma chain and chroma
// =============================================================================

module dy_qt_link
  import dy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Opens
    input  logic         chain_open_valid_i,
    output logic         chain_open_ready_o,
    input  dy_nbr_open_t chain_open_i,
    output logic         chain_open_done_o,
    input  logic         chroma_open_valid_i,
    output logic         chroma_open_ready_o,
    input  dy_nbr_open_t chroma_open_i,
    output logic         chroma_open_done_o,
    output logic         open_valid_o,
    input  logic         open_ready_i,
    output dy_nbr_open_t open_o,
    input  logic         open_done_i,

    // Commits, edges come from the held set named by the owner
    input  logic                            chain_commit_valid_i,
    output logic                            chain_commit_ready_o,
    input  dy_nbr_commit_t                  chain_commit_i,
    input  logic           [           4:0] chain_edge_set_i,
    input  logic                            chroma_commit_valid_i,
    output logic                            chroma_commit_ready_o,
    input  dy_nbr_commit_t                  chroma_commit_i,
    input  logic           [           4:0] chroma_edge_set_i,
    output logic           [           4:0] edge_set_o,
    input  dy_sample_t     [RegionSize-1:0] edge_bottom_i,
    input  dy_sample_t     [RegionSize-1:0] edge_right_i,
    output logic                            commit_valid_o,
    input  logic                            commit_ready_i,
    output dy_nbr_commit_t                  commit_o,

    // RDO requests per lane, smaller blocks first and chroma last
    input  logic        [NumLevels-1:0] luma_rdo_valid_i,
    output logic        [NumLevels-1:0] luma_rdo_ready_o,
    input  dy_rdo_req_t [NumLevels-1:0] luma_rdo_i,
    input  logic                        chroma_rdo_valid_i,
    output logic                        chroma_rdo_ready_o,
    input  dy_rdo_req_t                 chroma_rdo_i,
    output logic        [ RdoLanes-1:0] rdo_req_valid_o,
    input  logic        [ RdoLanes-1:0] rdo_req_ready_i,
    output dy_rdo_req_t [ RdoLanes-1:0] rdo_req_o
);

  // ===========================================================================
  // Opens, one outstanding per tile
  // ===========================================================================

  logic open_busy_q;
  logic open_owner_q;
  logic open_hold_q;
  logic open_hold_chroma_q;
  logic open_chroma;

  // A waiting open keeps its owner until it is accepted
  assign open_chroma = open_hold_q ? open_hold_chroma_q : !chain_open_valid_i;
  assign open_valid_o = !open_busy_q && (open_chroma ? chroma_open_valid_i : chain_open_valid_i);
  assign open_o = open_chroma ? chroma_open_i : chain_open_i;
  assign chain_open_ready_o = open_ready_i && !open_busy_q && !open_chroma;
  assign chroma_open_ready_o = open_ready_i && !open_busy_q && open_chroma;
  assign chain_open_done_o = open_done_i && !open_owner_q;
  assign chroma_open_done_o = open_done_i && open_owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_busy_q        <= 1'b0;
      open_owner_q       <= 1'b0;
      open_hold_q        <= 1'b0;
      open_hold_chroma_q <= 1'b0;
    end else begin
      open_hold_q        <= open_valid_o && !open_ready_i;
      open_hold_chroma_q <= open_chroma;
      if (open_valid_o && open_ready_i) begin
        open_busy_q  <= 1'b1;
        open_owner_q <= open_chroma;
      end else if (open_done_i) begin
        open_busy_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Commits
  // ===========================================================================

  // A commit is taken into a register in the cycle after its owner offers it
  // and goes out from there, because its edges come through the held-set
  // select of the store, which is too slow for the port. The owner still
  // sees the port's own handshake, so it moves on only once the neighbor
  // manager has the commit.
  logic           commit_chroma;
  logic           commit_full_q;
  logic           commit_owner_q;
  dy_nbr_commit_t commit_q;

  assign commit_chroma         = !chain_commit_valid_i;
  assign edge_set_o            = commit_chroma ? chroma_edge_set_i : chain_edge_set_i;
  assign commit_valid_o        = commit_full_q;
  assign commit_o              = commit_q;
  assign chain_commit_ready_o  = commit_full_q && !commit_owner_q && commit_ready_i;
  assign chroma_commit_ready_o = commit_full_q && commit_owner_q && commit_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_full_q  <= 1'b0;
      commit_owner_q <= 1'b0;
    end else if (!commit_full_q) begin
      commit_full_q  <= chain_commit_valid_i || chroma_commit_valid_i;
      commit_owner_q <= commit_chroma;
    end else if (commit_ready_i) begin
      commit_full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!commit_full_q) begin
      commit_q        <= commit_chroma ? chroma_commit_i : chain_commit_i;
      commit_q.bottom <= edge_bottom_i;
      commit_q.right  <= edge_right_i;
    end
  end

  // ===========================================================================
  // RDO requests, one channel per lane
  // ===========================================================================

  // Each lane has its own channel, so a request that waits for a full lane
  // never holds back the other lane. Luma levels 0 and 1 and chroma 4x4 go to
  // the small lane, the rest to the large lane.
  logic                            chroma_large;
  logic        [RdoLanes-1:0][2:0] src_valid;
  dy_rdo_req_t [RdoLanes-1:0][2:0] src_req;
  logic        [RdoLanes-1:0][1:0] rdo_sel;
  logic        [RdoLanes-1:0][1:0] rdo_sel_q;
  logic        [RdoLanes-1:0]      rdo_hold_q;

  assign chroma_large = (chroma_rdo_i.level != Level4);

  always_comb begin
    for (int lane = 0; lane < RdoLanes; lane++) begin
      src_valid[lane][0] = luma_rdo_valid_i[2*lane];
      src_valid[lane][1] = luma_rdo_valid_i[2*lane+1];
      src_valid[lane][2] = chroma_rdo_valid_i && (chroma_large == (lane == RdoLaneLarge));
      src_req[lane][0]   = luma_rdo_i[2*lane];
      src_req[lane][1]   = luma_rdo_i[2*lane+1];
      src_req[lane][2]   = chroma_rdo_i;
      rdo_sel[lane]      = 2'd2;
      for (int k = 1; k >= 0; k--) begin
        if (src_valid[lane][k]) begin
          rdo_sel[lane] = 2'(k);
        end
      end
      if (rdo_hold_q[lane]) begin
        rdo_sel[lane] = rdo_sel_q[lane];
      end
      rdo_req_valid_o[lane] = src_valid[lane][rdo_sel[lane]];
      rdo_req_o[lane]       = src_req[lane][rdo_sel[lane]];
    end
  end

  always_comb begin
    luma_rdo_ready_o   = '0;
    chroma_rdo_ready_o = 1'b0;
    for (int lane = 0; lane < RdoLanes; lane++) begin
      if (rdo_sel[lane] == 2'd2) begin
        if (chroma_large == (lane == RdoLaneLarge)) begin
          chroma_rdo_ready_o = rdo_req_ready_i[lane];
        end
      end else begin
        luma_rdo_ready_o[2*lane+int'(rdo_sel[lane][0])] = rdo_req_ready_i[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdo_hold_q <= '0;
      rdo_sel_q  <= '0;
    end else begin
      rdo_hold_q <= rdo_req_valid_o & ~rdo_req_ready_i;
      rdo_sel_q  <= rdo_sel;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_open_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_valid_o && !open_ready_i |=> open_valid_o && $stable(
      open_o
  ));

  a_commit_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_valid_o && !commit_ready_i |=> commit_valid_o && $stable(
      commit_o
  ));

  for (genvar lane = 0; lane < RdoLanes; lane++) begin : g_lane_check
    a_rdo_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdo_req_valid_o[lane] && !rdo_req_ready_i[lane] |=> rdo_req_valid_o[lane] && $stable(
        rdo_req_o[lane]
    ));
  end

  a_commit_owner_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_full_q |-> (commit_owner_q ? chroma_commit_valid_i : chain_commit_valid_i));

  a_open_done_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_done_i |-> open_busy_q);
`endif

endmodule
