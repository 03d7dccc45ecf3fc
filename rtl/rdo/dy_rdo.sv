// =============================================================================
// dy_rdo.sv : RDO datapath with small-TU and large-TU lanes
// =============================================================================

module dy_rdo
  import dy_pkg::*;
  import dy_rdo_pkg::*;
#(
    parameter dy_cfg_t Cfg = DyCfg10bit
) (
    input logic clk_i,
    input logic rst_ni,

    input dy_weights_t weights_i,

    input logic        pred_wr_valid_i,
    input dy_pred_wr_t pred_wr_i,

    input  logic        [RdoLanes-1:0] req_valid_i,
    output logic        [RdoLanes-1:0] req_ready_o,
    input  dy_rdo_req_t [RdoLanes-1:0] req_i,

    output logic             [1:0] orig_req_valid_o,
    output dy_rdo_orig_req_t [1:0] orig_req_o,
    input  dy_rdo_orig_rsp_t [1:0] orig_rsp_i,

    output logic         [RdoLanes-1:0] data_valid_o,
    output dy_rdo_data_t [RdoLanes-1:0] data_o,

    output logic        [RdoLanes-1:0] rsp_valid_o,
    output dy_rdo_rsp_t [RdoLanes-1:0] rsp_o
);

  localparam int unsigned NumLanes = RdoLanes;
  localparam int unsigned LaneLarge = RdoLaneLarge;

  // ===========================================================================
  // Request ports
  // ===========================================================================

  // Every lane has its own port, so a request that waits for a full queue of
  // one lane never holds back the other lane.
  dy_rdo_job_t [NumLanes-1:0] req_job;
  logic        [NumLanes-1:0] lane_req_valid;
  logic        [NumLanes-1:0] lane_req_ready;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      req_job[lane]          = '0;
      req_job[lane].req      = req_i[lane];
      req_job[lane].log2n    = dy_log2n_t'(req_i[lane].level) + 4'd2;
      req_job[lane].dst      = (req_i[lane].plane == PlaneY) && (req_i[lane].level == Level4);
      req_job[lane].scan_idx = scan_idx_of(req_i[lane].plane, req_i[lane].level, req_i[lane].mode);
    end
  end

  // Requests are refused while in reset and in the cycle it ends
  logic accept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= 1'b1;
    end
  end

  assign lane_req_valid = req_valid_i & {NumLanes{accept_q}};
  assign req_ready_o    = lane_req_ready & {NumLanes{accept_q}};

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic         [NumLanes-1:0] lane_data_valid;
  dy_rdo_data_t [NumLanes-1:0] lane_data;
  logic         [NumLanes-1:0] lane_rsp_valid;
  dy_rdo_rsp_t  [NumLanes-1:0] lane_rsp;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    dy_rdo_lane #(
        .Cfg      (Cfg),
        .LargeLane(lane == LaneLarge)
    ) u_lane (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .weights_i       (weights_i),
        .pred_wr_valid_i (pred_wr_valid_i),
        .pred_wr_i       (pred_wr_i),
        .req_valid_i     (lane_req_valid[lane]),
        .req_ready_o     (lane_req_ready[lane]),
        .req_i           (req_job[lane]),
        .orig_req_valid_o(orig_req_valid_o[lane]),
        .orig_req_o      (orig_req_o[lane]),
        .orig_rsp_i      (orig_rsp_i[lane]),
        .data_valid_o    (lane_data_valid[lane]),
        .data_o          (lane_data[lane]),
        .rsp_valid_o     (lane_rsp_valid[lane]),
        .rsp_o           (lane_rsp[lane])
    );
  end

  // ===========================================================================
  // Result ports
  // ===========================================================================

  // Each lane owns its data and response port, so neither waits on the
  // other. The registers only cut the wires to the quadtree.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_o <= '0;
      rsp_valid_o  <= '0;
    end else begin
      data_valid_o <= lane_data_valid;
      rsp_valid_o  <= lane_rsp_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    data_o <= lane_data;
    rsp_o  <= lane_rsp;
  end

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_port_check
    a_req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i[lane] && !req_ready_o[lane] |=> req_valid_i[lane] && $stable(
        req_i[lane]
    ));

    a_req_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i[lane] |-> ((req_i[lane].plane == PlaneY) ? (req_i[lane].level >= Level16) :
                                                             (req_i[lane].level >= Level8))
                            == (lane == LaneLarge));
  end

  localparam int unsigned NumRdoCand = Cfg.NumRdoCand;
  localparam int unsigned NumChromaCand = 2;

  // The prediction buffers hold NumRdoCand RDO slots and two chroma
  // candidates per tile, so a larger index lands in another entry's words.
  a_pred_wr_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       pred_wr_valid_i && pred_wr_i.kind == PassRdo |->
                                       int'(pred_wr_i.cand) < NumRdoCand);
  a_pred_wr_chroma_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       pred_wr_valid_i && pred_wr_i.kind == PassChroma |->
                                       int'(pred_wr_i.cand) < NumChromaCand);
  a_req_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       req_valid_i[LaneLarge] && req_i[LaneLarge].plane == PlaneY
                                       |-> int'(req_i[LaneLarge].pred_slot) < NumRdoCand);
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_chroma_slot_check
    a_req_chroma_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         req_valid_i[lane] && req_i[lane].plane != PlaneY |->
                                         int'(req_i[lane].pred_slot) < NumChromaCand);
  end
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane_check
    a_lane_plane :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         data_valid_o[lane] |->
                                         (data_o[lane].plane == PlaneY ?
                                          data_o[lane].level >= Level16 :
                                          data_o[lane].level >= Level8) == (lane == LaneLarge));
  end
`endif

endmodule
