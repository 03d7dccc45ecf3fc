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

    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  dy_rdo_req_t req_i,

    output logic             [1:0] orig_req_valid_o,
    output dy_rdo_orig_req_t [1:0] orig_req_o,
    input  dy_rdo_orig_rsp_t [1:0] orig_rsp_i,

    output logic         data_valid_o,
    output dy_rdo_data_t data_o,

    output logic        rsp_valid_o,
    output dy_rdo_rsp_t rsp_o
);

  localparam int unsigned NumLanes = 2;
  localparam int unsigned LaneSmall = 0;
  localparam int unsigned LaneLarge = 1;
  localparam int unsigned EndWidth = 4;

  // ===========================================================================
  // Lane select
  // ===========================================================================

  logic                       req_large;
  dy_rdo_job_t                req_job;
  logic        [NumLanes-1:0] lane_req_valid;
  logic        [NumLanes-1:0] lane_req_ready;

  assign req_large = (req_i.plane == PlaneY) ? (req_i.level >= Level16) : (req_i.level >= Level8);

  always_comb begin
    req_job          = '0;
    req_job.req      = req_i;
    req_job.log2n    = dy_log2n_t'(req_i.level) + 4'd2;
    req_job.dst      = (req_i.plane == PlaneY) && (req_i.level == Level4);
    req_job.scan_idx = scan_idx_of(req_i.plane, req_i.level, req_i.mode);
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

  assign lane_req_valid[LaneSmall] = req_valid_i && accept_q && !req_large;
  assign lane_req_valid[LaneLarge] = req_valid_i && accept_q && req_large;
  assign req_ready_o               = accept_q && (req_large ? lane_req_ready[LaneLarge] :
                                                              lane_req_ready[LaneSmall]);

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic         [NumLanes-1:0] lane_data_valid;
  logic         [NumLanes-1:0] lane_data_ready;
  dy_rdo_data_t [NumLanes-1:0] lane_data;
  logic         [NumLanes-1:0] lane_tu_end;
  logic         [NumLanes-1:0] lane_rsp_valid;
  logic         [NumLanes-1:0] lane_rsp_ready;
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
        .req_i           (req_job),
        .orig_req_valid_o(orig_req_valid_o[lane]),
        .orig_req_o      (orig_req_o[lane]),
        .orig_rsp_i      (orig_rsp_i[lane]),
        .data_valid_o    (lane_data_valid[lane]),
        .data_ready_i    (lane_data_ready[lane]),
        .data_o          (lane_data[lane]),
        .data_tu_end_o   (lane_tu_end[lane]),
        .rsp_valid_o     (lane_rsp_valid[lane]),
        .rsp_ready_i     (lane_rsp_ready[lane]),
        .rsp_o           (lane_rsp[lane])
    );
  end

  // ===========================================================================
  // Merge by tag
  // ===========================================================================

  // A lane's response waits until its last data beat has left, because the
  // two lanes share one data port and finish out of order.
  logic [NumLanes-1:0][EndWidth-1:0] ends_ahead_q;
  logic [NumLanes-1:0]               rsp_eligible;
  logic                              data_turn_q;
  logic                              rsp_turn_q;
  logic                              data_pick;
  logic                              rsp_pick;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_eligible
    assign rsp_eligible[lane] = lane_rsp_valid[lane] && (ends_ahead_q[lane] != '0);
  end

  always_comb begin
    data_pick = (lane_data_valid == 2'b11) ? data_turn_q : lane_data_valid[LaneLarge];
    rsp_pick = (rsp_eligible == 2'b11) ? rsp_turn_q : rsp_eligible[LaneLarge];
    lane_data_ready = '0;
    lane_rsp_ready = '0;
    lane_data_ready[data_pick] = lane_data_valid[data_pick];
    lane_rsp_ready[rsp_pick] = rsp_eligible[rsp_pick];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ends_ahead_q <= '0;
      data_turn_q  <= 1'b0;
      rsp_turn_q   <= 1'b0;
      data_valid_o <= 1'b0;
      rsp_valid_o  <= 1'b0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        ends_ahead_q[lane] <= ends_ahead_q[lane] +
                              EndWidth'(lane_data_ready[lane] && lane_tu_end[lane]) -
                              EndWidth'(lane_rsp_ready[lane]);
      end
      if (lane_data_valid == 2'b11) begin
        data_turn_q <= !data_pick;
      end
      if (rsp_eligible == 2'b11) begin
        rsp_turn_q <= !rsp_pick;
      end
      data_valid_o <= |lane_data_valid;
      rsp_valid_o  <= |rsp_eligible;
    end
  end

  always_ff @(posedge clk_i) begin
    data_o <= lane_data[data_pick];
    rsp_o  <= lane_rsp[rsp_pick];
  end

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       req_valid_i && !req_ready_o |=> req_valid_i &&
                                       $stable(
      req_i
  ));
  a_ends_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       ends_ahead_q[LaneSmall] != '1 &&
                                       ends_ahead_q[LaneLarge] != '1);
  a_one_data_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_data_ready));
  a_one_rsp_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_rsp_ready));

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
                                       req_valid_i && req_i.plane == PlaneY && req_large |->
                                       int'(req_i.pred_slot) < NumRdoCand);
  a_req_chroma_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       req_valid_i && req_i.plane != PlaneY |->
                                       int'(req_i.pred_slot) < NumChromaCand);
  a_rsp_after_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       lane_rsp_ready[LaneSmall] |->
                                       ends_ahead_q[LaneSmall] != '0);
`endif

endmodule
