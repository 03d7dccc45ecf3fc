// =============================================================================
// dy_tb_qt_mon.sv : quadtree and scheduler latency and load monitor
// =============================================================================

module dy_tb_qt_mon
  import dy_pkg::*;
#(
    parameter int unsigned NumCand = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic job_done_i,

    // Tile chain channels
    input logic           [NumTiles-1:0] ctu_start_i,
    input logic           [NumTiles-1:0] ctu_release_i,
    input logic                          open_fire_i,
    input dy_nbr_open_t                  open_i,
    input logic           [NumTiles-1:0] open_done_i,
    input logic                          commit_fire_i,
    input dy_nbr_commit_t                commit_i,
    input logic                          pass_fire_i,
    input dy_pass_t                      pass_i,
    input logic                          rmd_valid_i,
    input dy_rmd_rsp_t                   rmd_i,
    input logic           [RdoLanes-1:0] rdo_req_fire_i,
    input dy_rdo_req_t    [RdoLanes-1:0] rdo_req_i,
    input logic           [RdoLanes-1:0] rdo_rsp_valid_i,
    input dy_rdo_rsp_t    [RdoLanes-1:0] rdo_rsp_i,
    input logic           [NumTiles-1:0] region_release_i,

    // Predictor and RDO lanes
    input logic       pred_busy_i,
    input logic       pred_issue_i,
    input logic       pred_first_i,
    input logic       pred_last_i,
    input logic [1:0] lane_read_i
);

  localparam int unsigned NumLevelsNode = NumLevels;
  localparam int unsigned NumSteps = 8;

  // ===========================================================================
  // Sample lists
  // ===========================================================================

  int unsigned loop_samples[$];
  int unsigned node_samples[NumLevelsNode][$];
  longint unsigned cycle;
  longint unsigned job_start;
  longint unsigned job_end;
  longint unsigned busy_total;
  longint unsigned lane_total[2];
  longint unsigned unsplit_total[NumLevelsNode];
  longint unsigned unsplit_late[NumLevelsNode];
  int unsigned pass_max;
  longint unsigned pass_start;
  bit in_job;

  // Shortlist to first RDO request of the 4x4 and 8x8 PU of each tile
  longint unsigned short_cycle[NumTiles][2];
  bit short_live[NumTiles][2];
  int unsigned short_wait[2][$];

  // Luma RDO of a region issued while chroma of the tile's previous region
  // still holds the RDO store
  bit chroma_live[NumTiles];
  longint unsigned luma_rdo_total;
  longint unsigned luma_rdo_overlap;

  // Steady window: every active tile past its first CTU, until a tile ends
  int unsigned ctus_started[NumTiles];
  longint unsigned release_cycle[NumTiles];
  longint unsigned release_busy[NumTiles];
  longint unsigned steady_cycle;
  longint unsigned steady_busy;
  bit steady_seen;

  // ===========================================================================
  // Per-tile chain state
  // ===========================================================================

  dy_nbr_open_t open_q[NumTiles];

  // Steps of one 4x4 loop, each timed from the step before it
  typedef enum int unsigned {
    StepCapture,
    StepFirstPass,
    StepLastPass,
    StepShortlist,
    StepRdoReq,
    StepRdoRsp,
    StepCommit,
    StepOpen
  } step_e;

  longint unsigned step_cycle[NumTiles][NumSteps];
  bit step_seen[NumTiles][NumSteps];
  int unsigned step_samples[NumSteps][$];
  longint unsigned open_fire_cycle[NumTiles];
  longint unsigned ready_cycle[NumTiles];
  bit ready_seen[NumTiles];
  longint unsigned leaf_commit_cycle[NumTiles];

  // Steps owned by the quadtree and the scheduler, summed per loop
  int unsigned share_samples[$];

  // Slowest loop and slowest node resolution, step by step
  int unsigned loop_worst;
  int unsigned loop_worst_steps[NumSteps];
  int unsigned loop_worst_tile;
  longint unsigned loop_worst_cycle;

  // Node resolution: last 4x4 commit, parent commit, open, capture done
  int unsigned node_step_samples[3][$];
  longint unsigned node_commit_cycle[NumTiles];
  bit node_commit_seen[NumTiles];
  int unsigned node_worst;
  int unsigned node_worst_steps[3];
  int unsigned node_worst_tile;
  longint unsigned node_worst_cycle;

  // Unsplit J of the open node per level, against its last child's commit
  bit node_live[NumTiles][NumLevelsNode];
  dy_pos_t node_x4[NumTiles][NumLevelsNode];
  dy_pos_t node_y4[NumTiles][NumLevelsNode];
  int unsigned node_rsp[NumTiles][NumLevelsNode];
  longint unsigned node_j_cycle[NumTiles][NumLevelsNode];
  bit node_child_seen[NumTiles][NumLevelsNode];
  longint unsigned node_child_cycle[NumTiles][NumLevelsNode];

  function automatic void close_node(int t, int l);
    if (node_live[t][l] && (node_rsp[t][l] >= NumCand) && node_child_seen[t][l]) begin
      unsplit_total[l]++;
      if (node_j_cycle[t][l] > node_child_cycle[t][l]) unsplit_late[l]++;
    end
    node_live[t][l] = 1'b0;
  endfunction

  // First occurrence of a step after the PU's references became ready
  function automatic void mark(int t, int k);
    if (!step_seen[t][k]) begin
      step_cycle[t][k] = cycle;
      step_seen[t][k]  = 1'b1;
    end
  endfunction

  function automatic bit covers(int unsigned x4, int unsigned y4, int unsigned size4,
                                int unsigned px4, int unsigned py4);
    return (px4 >= x4) && (px4 < x4 + size4) && (py4 >= y4) && (py4 < y4 + size4);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      in_job = 1'b0;
      for (int t = 0; t < NumTiles; t++) begin
        ready_seen[t] = 1'b0;
        for (int l = 0; l < NumLevelsNode; l++) node_live[t][l] = 1'b0;
        short_live[t] = '{1'b0, 1'b0};
      end
    end else begin
      cycle++;

      if (start_i) begin
        in_job = 1'b1;
        job_start = cycle;
        busy_total = 0;
        lane_total[0] = 0;
        lane_total[1] = 0;
        luma_rdo_total = 0;
        luma_rdo_overlap = 0;
        steady_seen = 1'b0;
        for (int t = 0; t < NumTiles; t++) begin
          ctus_started[t] = 0;
          release_cycle[t] = 0;
          chroma_live[t] = 1'b0;
          ready_seen[t] = 1'b0;
          short_live[t] = '{1'b0, 1'b0};
        end
      end

      if (in_job) begin
        busy_total += longint'(pred_busy_i);
        for (int p = 0; p < 2; p++) lane_total[p] += longint'(lane_read_i[p]);
      end

      if (job_done_i && in_job) begin
        in_job  = 1'b0;
        job_end = cycle;
        for (int t = 0; t < NumTiles; t++) begin
          for (int l = 1; l < NumLevelsNode; l++) close_node(t, l);
        end
        report();
      end

      // Pass length at the predictor's beat issue, stalls included
      if (pred_issue_i && pred_first_i) pass_start = cycle;
      if (pred_issue_i && pred_last_i && (int'(cycle - pass_start) + 1 > pass_max)) begin
        pass_max = int'(cycle - pass_start) + 1;
      end

      // Steady window
      for (int t = 0; t < NumTiles; t++) begin
        if (ctu_start_i[t]) ctus_started[t]++;
        if (ctu_release_i[t]) begin
          release_cycle[t] = cycle;
          release_busy[t]  = busy_total;
        end
      end
      if ((ctu_start_i != '0) && !steady_seen) begin
        bit all_past;
        all_past = 1'b1;
        for (int t = 0; t < NumTiles; t++) begin
          if (ctus_started[t] == 1) all_past = 1'b0;
        end
        if (all_past) begin
          steady_seen  = 1'b1;
          steady_cycle = cycle;
          steady_busy  = busy_total;
        end
      end

      // Opens
      if (open_fire_i) begin
        open_q[open_i.tile] = open_i;
        open_fire_cycle[open_i.tile] = cycle;
      end

      // Steps of the 4x4 PU in flight
      if (pass_fire_i && (pass_i.kind == PassRmd) && (pass_i.level == Level4)) begin
        mark(int'(pass_i.tile), StepFirstPass);
        if (pass_i.last) mark(int'(pass_i.tile), StepLastPass);
      end
      if (rmd_valid_i && (rmd_i.level == Level4)) mark(int'(rmd_i.tile), StepShortlist);
      if (rdo_req_fire_i[RdoLaneSmall] && (rdo_req_i[RdoLaneSmall].plane == PlaneY)
          && (rdo_req_i[RdoLaneSmall].level == Level4)) begin
        mark(int'(rdo_req_i[RdoLaneSmall].tile), StepRdoReq);
      end

      // Shortlist to request wait of the small lane's luma PUs
      if (rmd_valid_i && (rmd_i.level <= Level8)) begin
        short_cycle[rmd_i.tile][rmd_i.level] = cycle;
        short_live[rmd_i.tile][rmd_i.level]  = 1'b1;
      end
      if (rdo_req_fire_i[RdoLaneSmall] && (rdo_req_i[RdoLaneSmall].plane == PlaneY)) begin
        int t;
        int l;
        t = int'(rdo_req_i[RdoLaneSmall].tile);
        l = int'(rdo_req_i[RdoLaneSmall].level);
        if (short_live[t][l]) begin
          short_wait[l].push_back(int'(cycle - short_cycle[t][l]));
          short_live[t][l] = 1'b0;
        end
      end
      for (int lane = 0; lane < RdoLanes; lane++) begin
        if (rdo_rsp_valid_i[lane] && (rdo_rsp_i[lane].plane == PlaneY)
            && (rdo_rsp_i[lane].level == Level4)) begin
          step_cycle[rdo_rsp_i[lane].tile][StepRdoRsp] = cycle;
          step_seen[rdo_rsp_i[lane].tile][StepRdoRsp]  = 1'b1;
        end
      end
      if (commit_fire_i && (commit_i.plane == PlaneY) && (commit_i.level == Level4)) begin
        mark(int'(commit_i.tile), StepCommit);
      end

      for (int t = 0; t < NumTiles; t++) begin
        if (open_done_i[t] && !open_q[t].chroma) begin
          int unsigned level;
          level = int'(open_q[t].level);
          if (level == 0 && ready_seen[t]) begin
            int unsigned steps[NumSteps];
            loop_samples.push_back(int'(cycle - ready_cycle[t]));
            step_cycle[t][StepOpen] = open_fire_cycle[t];
            step_seen[t][StepOpen]  = 1'b1;
            step_seen[t][StepCapture] = 1'b1;
            if (step_seen[t].and() != 0) begin
              steps[StepCapture]   = int'(cycle - step_cycle[t][StepOpen]);
              steps[StepFirstPass] = int'(step_cycle[t][StepFirstPass] - ready_cycle[t]);
              for (int k = StepLastPass; k < NumSteps; k++) begin
                steps[k] = int'(step_cycle[t][k] - step_cycle[t][k-1]);
              end
              for (int k = 0; k < NumSteps; k++) step_samples[k].push_back(steps[k]);
              share_samples.push_back(steps[StepFirstPass] + steps[StepRdoReq]
                                      + steps[StepCommit] + steps[StepOpen]);
              if (int'(cycle - ready_cycle[t]) > loop_worst) begin
                loop_worst       = int'(cycle - ready_cycle[t]);
                loop_worst_steps = steps;
                loop_worst_tile  = t;
                loop_worst_cycle = cycle;
              end
            end
          end else if (level != 0 && level != int'(Level32) && ready_seen[t]) begin
            int unsigned steps[3];
            int unsigned total;
            total = int'(cycle - leaf_commit_cycle[t]);
            node_samples[level].push_back(total);
            if (level == 1) begin
              steps[0] = node_commit_seen[t] ? int'(node_commit_cycle[t] - leaf_commit_cycle[t]) : 0;
              steps[1] = int'(open_fire_cycle[t] - leaf_commit_cycle[t]) - steps[0];
              steps[2] = int'(cycle - open_fire_cycle[t]);
              for (int k = 0; k < 3; k++) node_step_samples[k].push_back(steps[k]);
              if (total > node_worst) begin
                node_worst       = total;
                node_worst_steps = steps;
                node_worst_tile  = t;
                node_worst_cycle = cycle;
              end
            end
          end
          ready_cycle[t] = cycle;
          ready_seen[t]  = 1'b1;
          for (int k = 0; k < NumSteps; k++) step_seen[t][k] = 1'b0;

          for (int l = 1; l < NumLevelsNode; l++) begin
            if (l <= int'(level)) begin
              close_node(t, l);
              node_live[t][l]       = 1'b1;
              node_x4[t][l]         = open_q[t].x4;
              node_y4[t][l]         = open_q[t].y4;
              node_rsp[t][l]        = 0;
              node_child_seen[t][l] = 1'b0;
            end
          end
        end
      end

      // Commits of the luma chain
      if (commit_fire_i && (commit_i.plane == PlaneY)) begin
        int t;
        t = int'(commit_i.tile);
        if (commit_i.level == Level4) begin
          leaf_commit_cycle[t] = cycle;
          node_commit_seen[t]  = 1'b0;
        end else if (!node_commit_seen[t]) begin
          node_commit_cycle[t] = cycle;
          node_commit_seen[t]  = 1'b1;
        end
        for (int l = 1; l < NumLevelsNode; l++) begin
          int unsigned size4;
          size4 = 1 << l;
          if (node_live[t][l] && (int'(commit_i.level) < l) && covers(
                  commit_i.x4,
                  commit_i.y4,
                  1 << int'(commit_i.level),
                  node_x4[t][l] + size4 - 1,
                  node_y4[t][l] + size4 - 1
              )) begin
            node_child_seen[t][l]  = 1'b1;
            node_child_cycle[t][l] = cycle;
          end
        end
      end

      // Chroma and next-region luma in flight together
      for (int lane = 0; lane < RdoLanes; lane++) begin
        if (rdo_req_fire_i[lane]) begin
          if (rdo_req_i[lane].plane != PlaneY) begin
            chroma_live[rdo_req_i[lane].tile] = 1'b1;
          end else begin
            luma_rdo_total++;
            if (chroma_live[rdo_req_i[lane].tile]) luma_rdo_overlap++;
          end
        end
      end
      for (int t = 0; t < NumTiles; t++) begin
        if (region_release_i[t]) chroma_live[t] = 1'b0;
      end

      // Unsplit J, known once every candidate has answered, on either lane
      for (int lane = 0; lane < RdoLanes; lane++) begin
        if (rdo_rsp_valid_i[lane] && (rdo_rsp_i[lane].plane == PlaneY)
            && (rdo_rsp_i[lane].level != Level4)) begin
          int t;
          int l;
          t = int'(rdo_rsp_i[lane].tile);
          l = int'(rdo_rsp_i[lane].level);
          if (node_live[t][l] && (node_x4[t][l] == rdo_rsp_i[lane].x4)
              && (node_y4[t][l] == rdo_rsp_i[lane].y4)) begin
            node_rsp[t][l]++;
            if (node_rsp[t][l] == NumCand) node_j_cycle[t][l] = cycle;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Report
  // ===========================================================================

  function automatic string spread(int unsigned samples[$]);
    int unsigned sorted[$];
    longint unsigned sum;
    if (samples.size() == 0) return "none";
    sorted = samples;
    sorted.sort();
    sum = 0;
    foreach (sorted[k]) sum += sorted[k];
    return $sformatf(
        "min %0d median %0d max %0d mean %0d.%0d over %0d",
        sorted[0],
        sorted[sorted.size()/2],
        sorted[sorted.size()-1],
        sum / sorted.size(),
        (sum * 10 / sorted.size()) % 10,
        sorted.size()
    );
  endfunction

  // Figures so far, printed at the end of every job, so a test that fails its
  // cycle target still reports them
  function automatic void report();
    longint unsigned span;
    longint unsigned steady_end;
    longint unsigned steady_end_busy;
    span = job_end - job_start;
    $display("PERF 4x4 loop cycles: %s", spread(loop_samples));
    $display("PERF 4x4 loop, references ready to first pass accepted: %s",
             spread(step_samples[StepFirstPass]));
    $display("PERF 4x4 loop, first pass to last pass accepted: %s",
             spread(step_samples[StepLastPass]));
    $display("PERF 4x4 loop, last pass to shortlist: %s", spread(step_samples[StepShortlist]));
    $display("PERF 4x4 loop, shortlist to first RDO request accepted: %s",
             spread(step_samples[StepRdoReq]));
    $display("PERF 4x4 loop, first RDO request to last response: %s",
             spread(step_samples[StepRdoRsp]));
    $display("PERF 4x4 loop, last response to commit accepted: %s",
             spread(step_samples[StepCommit]));
    $display("PERF 4x4 loop, commit to next open accepted: %s", spread(step_samples[StepOpen]));
    $display("PERF 4x4 loop, open to references ready: %s", spread(step_samples[StepCapture]));
    $display("PERF 4x4 loop, quadtree and scheduler steps (first pass, RDO request, commit, next open): %s",
             spread(share_samples));
    $display("PERF shortlist to first RDO request accepted, 4x4: %s", spread(short_wait[0]));
    $display("PERF shortlist to first RDO request accepted, 8x8: %s", spread(short_wait[1]));
    $display("PERF 4x4 loop, slowest: %0d cycles, tile %0d, cycle %0d, steps %p", loop_worst,
             loop_worst_tile, loop_worst_cycle, loop_worst_steps);
    $display("PERF node resolution cycles, next 8x8 sibling: %s", spread(node_samples[1]));
    $display("PERF node resolution cycles, next 16x16 sibling: %s", spread(node_samples[2]));
    $display("PERF node resolution, last 4x4 commit to parent commit: %s",
             spread(node_step_samples[0]));
    $display("PERF node resolution, to next open accepted: %s", spread(node_step_samples[1]));
    $display("PERF node resolution, open to references ready: %s", spread(node_step_samples[2]));
    $display("PERF node resolution, slowest: %0d cycles, tile %0d, cycle %0d, steps %p",
             node_worst, node_worst_tile, node_worst_cycle, node_worst_steps);
    $display("PERF unsplit J after the last child's commit: %0d of %0d nodes",
             unsplit_late.sum(), unsplit_total.sum());
    $display("PERF unsplit J after the last child's commit, 8x8 / 16x16 / 32x32: %0d of %0d, %0d of %0d, %0d of %0d",
             unsplit_late[1], unsplit_total[1], unsplit_late[2], unsplit_total[2],
             unsplit_late[3], unsplit_total[3]);
    $display("PERF luma RDO requests while the previous region's chroma runs: %0d of %0d",
             luma_rdo_overlap, luma_rdo_total);
    $display("PERF longest predictor pass: %0d cycles", pass_max);
    if (span != 0) begin
      $display("PERF predictor busy over the job: %0d of %0d cycles (%0d %%)", busy_total, span,
               busy_total * 100 / span);
      $display("PERF RDO small lane load: %0d of %0d cycles (%0d %%)", lane_total[0], span,
               lane_total[0] * 100 / span);
      $display("PERF RDO large lane load: %0d of %0d cycles (%0d %%)", lane_total[1], span,
               lane_total[1] * 100 / span);
    end
    steady_end = 0;
    for (int t = 0; t < NumTiles; t++) begin
      if (ctus_started[t] > 1 && (steady_end == 0 || release_cycle[t] < steady_end)) begin
        steady_end      = release_cycle[t];
        steady_end_busy = release_busy[t];
      end
    end
    if (steady_seen && steady_end > steady_cycle) begin
      $display("PERF predictor busy in steady state: %0d of %0d cycles (%0d %%)",
               steady_end_busy - steady_busy, steady_end - steady_cycle,
               (steady_end_busy - steady_busy) * 100 / (steady_end - steady_cycle));
    end else begin
      $display("PERF predictor busy in steady state: no steady window");
    end
  endfunction

endmodule
