// =============================================================================
// dy_fetch.sv : AXI4 prefetch of CTUs and QP map for four tiles
// =============================================================================

module dy_fetch
  import dy_pkg::*;
#(
    parameter  dy_cfg_t     Cfg       = DyCfg10bit,
    parameter  type         axi_req_t = dy_axi_req_t,
    parameter  type         axi_rsp_t = dy_axi_rsp_t,
    localparam int unsigned WordWidth = MdWordSamples * Cfg.BitDepth
) (
    input logic clk_i,
    input logic rst_ni,

    input dy_job_t      job_i,
    input dy_pic_geom_t geom_i,
    input logic         start_i,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // CTU at the head of each tile's ping-pong store
    output logic         [NumTiles-1:0] ctu_valid_o,
    output dy_ctu_info_t [NumTiles-1:0] ctu_info_o,
    input  logic         [NumTiles-1:0] ctu_release_i,

    // Pruner store fill and the pruner's per-tile CTU ready
    input  logic                     prune_claim_ready_i,
    output logic                     prune_claim_valid_o,
    output dy_tile_t                 prune_claim_tile_o,
    output logic     [          3:0] prune_claim_width8_o,
    output logic     [          3:0] prune_claim_height8_o,
    output logic                     prune_wr_valid_o,
    output logic     [          6:0] prune_wr_addr_o,
    output logic     [WordWidth-1:0] prune_wr_data_o,
    output logic                     prune_filled_o,
    input  logic     [ NumTiles-1:0] prune_ready_i,

    // Region sequence of the RDO store
    output logic [NumTiles-1:0] orig_region_ready_o,
    output logic [NumTiles-1:0] orig_next_ready_o,
    input  logic [NumTiles-1:0] orig_region_release_i,

    // MD store read
    input  logic       md_req_valid_i,
    output logic       md_req_ready_o,
    input  dy_md_req_t md_req_i,
    output logic       md_rsp_valid_o,
    output dy_md_rsp_t md_rsp_o,

    // RDO store read, one port per RDO lane
    input  logic             [1:0] rdo_orig_req_valid_i,
    input  dy_rdo_orig_req_t [1:0] rdo_orig_req_i,
    output dy_rdo_orig_rsp_t [1:0] rdo_orig_rsp_o,

    output logic     axi_error_o,
    output dy_addr_t axi_error_addr_o
);

  // ===========================================================================
  // Types and widths
  // ===========================================================================

  localparam int unsigned NumHalves = 2;
  localparam int unsigned NumRegions = 4;
  localparam int unsigned CountWidth = $clog2(Cfg.MaxOutstanding + 1);
  localparam int unsigned HalfExtent = 4;
  localparam int QpBdOffsetY = 6 * (int'(Cfg.BitDepth) - 8);
  localparam int QpMax = 51;

  // MD store half
  typedef enum logic [1:0] {
    HalfEmpty,
    HalfFill,
    HalfFull,
    HalfDrain
  } half_state_e;

  // RDO store region slot
  typedef enum logic [1:0] {
    SlotEmpty,
    SlotFill,
    SlotFull
  } slot_state_e;

  // ===========================================================================
  // AR side
  // ===========================================================================

  logic            [  NumTiles-1:0] room;
  logic            [  NumTiles-1:0] fill_half_q;
  logic                             claim;
  dy_tile_t                         claim_tile;
  dy_ctu_coord_t                    claim_x;
  dy_ctu_coord_t                    claim_y;
  logic                             claim_last;
  logic            [           3:0] claim_width8;
  logic            [           3:0] claim_height8;
  logic                             ar_valid;
  dy_tag_t                          ar_id;
  dy_addr_t                         ar_addr;
  logic            [           2:0] ar_len;
  logic                             burst_valid;
  dy_fetch_burst_t                  burst;
  logic                             burst_pop;
  logic            [CountWidth-1:0] outstanding;
  logic                             reads_done;
  logic                             r_ready_q;

  dy_fetch_ar #(
      .Cfg(Cfg)
  ) u_ar (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_i          (job_i),
      .geom_i         (geom_i),
      .start_i        (start_i),
      .room_i         (room),
      .fill_half_i    (fill_half_q),
      .claim_o        (claim),
      .claim_tile_o   (claim_tile),
      .claim_x_o      (claim_x),
      .claim_y_o      (claim_y),
      .claim_last_o   (claim_last),
      .claim_width8_o (claim_width8),
      .claim_height8_o(claim_height8),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (axi_rsp_i.ar_ready),
      .ar_id_o        (ar_id),
      .ar_addr_o      (ar_addr),
      .ar_len_o       (ar_len),
      .burst_valid_o  (burst_valid),
      .burst_o        (burst),
      .burst_pop_i    (burst_pop),
      .outstanding_o  (outstanding),
      .reads_done_o   (reads_done)
  );

  // RREADY rises in the first cycle after reset and stays high
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
    end
  end

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar.id    = ar_id;
    axi_req_o.ar.addr  = ar_addr;
    axi_req_o.ar.len   = 8'(ar_len);
    axi_req_o.ar.size  = 3'd4;
    axi_req_o.ar.burst = AxiBurstIncr;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = r_ready_q;
  end

  // ===========================================================================
  // R side
  // ===========================================================================

  logic                     wr_valid;
  dy_tile_t                 wr_tile;
  logic                     wr_half;
  logic     [          7:0] wr_addr;
  logic     [WordWidth-1:0] wr_data;
  logic                     qp_valid;
  dy_tile_t                 qp_tile;
  logic                     qp_half;
  dy_qp_t                   qp_value;
  logic                     filled;
  dy_tile_t                 filled_tile;
  logic                     filled_half;

  dy_fetch_r #(
      .Cfg(Cfg)
  ) u_r (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_i        (job_i),
      .start_i      (start_i),
      .r_valid_i    (axi_rsp_i.r_valid && r_ready_q),
      .r_id_i       (axi_rsp_i.r.id),
      .r_data_i     (axi_rsp_i.r.data),
      .r_resp_i     (axi_rsp_i.r.resp),
      .r_last_i     (axi_rsp_i.r.last),
      .burst_valid_i(burst_valid),
      .reads_done_i (reads_done),
      .burst_i      (burst),
      .burst_pop_o  (burst_pop),
      .wr_valid_o   (wr_valid),
      .wr_tile_o    (wr_tile),
      .wr_half_o    (wr_half),
      .wr_addr_o    (wr_addr),
      .wr_data_o    (wr_data),
      .qp_valid_o   (qp_valid),
      .qp_tile_o    (qp_tile),
      .qp_half_o    (qp_half),
      .qp_o         (qp_value),
      .filled_o     (filled),
      .filled_tile_o(filled_tile),
      .filled_half_o(filled_half),
      .error_o      (axi_error_o),
      .error_addr_o (axi_error_addr_o)
  );

  // ===========================================================================
  // MD store halves
  // ===========================================================================

  half_state_e  [NumTiles-1:0][NumHalves-1:0]      half_state_q;
  dy_ctu_info_t [NumTiles-1:0][NumHalves-1:0]      half_info_q;
  logic         [NumTiles-1:0][NumHalves-1:0][3:0] half_width8_q;
  logic         [NumTiles-1:0][NumHalves-1:0][3:0] half_height8_q;
  logic         [NumTiles-1:0][NumHalves-1:0]      copied_q;
  logic         [NumTiles-1:0]                     cur_half_q;

  logic                                            copy_start;
  dy_tile_t                                        copy_tile;
  logic                                            copy_last;
  logic                                            copy_done;
  dy_tile_t                                        copy_done_tile;
  logic                                            copy_done_slot;
  logic         [NumTiles-1:0]                     copy_last_q;
  logic         [NumTiles-1:0]                     copy_src_half_q;

  // Picture QP alone, clipped as a map entry of zero would be
  dy_qp_t                                          pic_qp_clip;

  always_comb begin
    if (job_i.pic_qp < -QpWidth'(QpBdOffsetY)) begin
      pic_qp_clip = -QpWidth'(QpBdOffsetY);
    end else if (job_i.pic_qp > QpWidth'(QpMax)) begin
      pic_qp_clip = QpWidth'(QpMax);
    end else begin
      pic_qp_clip = job_i.pic_qp;
    end
  end

  // A CTU is claimed only with a pruner store slot, and shown to the
  // quadtree only once its pruner modes are stored.
  always_comb begin
    for (int t = 0; t < NumTiles; t++) begin
      room[t]       = (half_state_q[t][fill_half_q[t]] == HalfEmpty) && prune_claim_ready_i;
      ctu_info_o[t] = half_info_q[t][cur_half_q[t]];
    end
  end

  // CTU valid is registered so that no path runs from the pruner's ready to
  // the quadtree. It drops in the cycle after a release and rises again one
  // cycle after the next CTU is full and pruned.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctu_valid_o <= '0;
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        ctu_valid_o[t] <= (half_state_q[t][cur_half_q[t]] == HalfFull) && prune_ready_i[t]
                       && !ctu_release_i[t] && !start_i;
      end
    end
  end

  // Pruner slot claim
  // The claim reaches the pruner one cycle after the MD store half is taken,
  // which keeps the pruner's ready off the path to its claim inputs. The next
  // claim waits for the whole burst sequence of this one, so the pruner has
  // taken the slot long before the fetch looks at its ready again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prune_claim_valid_o   <= 1'b0;
      prune_claim_tile_o    <= '0;
      prune_claim_width8_o  <= '0;
      prune_claim_height8_o <= '0;
    end else begin
      prune_claim_valid_o <= claim;
      if (claim) begin
        prune_claim_tile_o    <= claim_tile;
        prune_claim_width8_o  <= claim_width8;
        prune_claim_height8_o <= claim_height8;
      end
    end
  end

  // Luma words go to the pruner store as they go to the MD store
  assign prune_wr_valid_o = wr_valid && !wr_addr[7];
  assign prune_wr_addr_o  = wr_addr[6:0];
  assign prune_wr_data_o  = wr_data;
  assign prune_filled_o   = filled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_state_q   <= {(NumTiles * NumHalves) {HalfEmpty}};
      half_info_q    <= '0;
      half_width8_q  <= '0;
      half_height8_q <= '0;
      copied_q       <= '0;
      cur_half_q     <= '0;
      fill_half_q    <= '0;
    end else if (start_i) begin
      half_state_q <= {(NumTiles * NumHalves) {HalfEmpty}};
      copied_q     <= '0;
      cur_half_q   <= '0;
      fill_half_q  <= '0;
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        // Claim for prefetch
        if (claim && (claim_tile == dy_tile_t'(t))) begin
          half_state_q[t][fill_half_q[t]]      <= HalfFill;
          half_info_q[t][fill_half_q[t]].ctu_x <= claim_x;
          half_info_q[t][fill_half_q[t]].ctu_y <= claim_y;
          half_info_q[t][fill_half_q[t]].last  <= claim_last;
          half_info_q[t][fill_half_q[t]].qp    <= pic_qp_clip;
          half_width8_q[t][fill_half_q[t]]     <= claim_width8;
          half_height8_q[t][fill_half_q[t]]    <= claim_height8;
          copied_q[t][fill_half_q[t]]          <= 1'b0;
          fill_half_q[t]                       <= !fill_half_q[t];
        end

        if (qp_valid && (qp_tile == dy_tile_t'(t))) begin
          half_info_q[t][qp_half].qp <= qp_value;
        end

        if (filled && (filled_tile == dy_tile_t'(t))) begin
          half_state_q[t][filled_half] <= HalfFull;
        end

        // Release makes the next CTU current. The half is freed only after
        // its last region has been copied to the RDO store.
        if (ctu_release_i[t]) begin
          half_state_q[t][cur_half_q[t]] <= HalfDrain;
          cur_half_q[t]                  <= !cur_half_q[t];
        end

        for (int h = 0; h < NumHalves; h++) begin
          if ((half_state_q[t][h] == HalfDrain) && copied_q[t][h]) begin
            half_state_q[t][h] <= HalfEmpty;
          end
        end

        if (copy_done && (copy_done_tile == dy_tile_t'(t)) && copy_last_q[t]) begin
          copied_q[t][copy_src_half_q[t]] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Region sequence and RDO store slots
  // ===========================================================================

  slot_state_e [NumTiles-1:0][1:0] slot_state_q;
  logic        [NumTiles-1:0]      slot_fill_q;
  logic        [NumTiles-1:0]      slot_cur_q;
  logic        [NumTiles-1:0]      src_half_q;
  logic        [NumTiles-1:0][1:0] src_region_q;
  logic        [NumTiles-1:0]      copy_eligible;
  logic                            copy_idle;
  dy_tile_t                        copy_rr_q;
  logic                            copy_found;
  logic        [         1:0]      next_region;
  logic                            next_found;

  // Region r of a CTU holds a sample when its right or lower half exists
  function automatic logic region_in_pic(logic [1:0] region, logic [3:0] width8,
                                         logic [3:0] height8);
    region_in_pic = (!region[0] || (width8 > 4'(HalfExtent)))
                 && (!region[1] || (height8 > 4'(HalfExtent)));
  endfunction

  always_comb begin
    for (int t = 0; t < NumTiles; t++) begin
      copy_eligible[t] = (t < 32'(geom_i.num_tiles))
                      && ((half_state_q[t][src_half_q[t]] == HalfFull)
                       || (half_state_q[t][src_half_q[t]] == HalfDrain))
                      && !copied_q[t][src_half_q[t]]
                      && (slot_state_q[t][slot_fill_q[t]] == SlotEmpty);
      orig_region_ready_o[t] = (slot_state_q[t][slot_cur_q[t]] == SlotFull);
      orig_next_ready_o[t] = (slot_state_q[t][!slot_cur_q[t]] == SlotFull);
    end
  end

  // A lane reads the full slot holding the region of its request. The two
  // live regions of a tile always differ in their z-order index, because only
  // the picture's last CTU can hold a single region.
  function automatic logic [1:0] read_region(dy_plane_e plane, logic [1:0] x4_top,
                                             logic [1:0] y4_top);
    read_region = (plane == PlaneY) ? {y4_top[1], x4_top[1]} : {y4_top[0], x4_top[0]};
  endfunction

  logic [NumTiles-1:0][1:0][1:0] slot_region_q;
  logic [         1:0][1:0]      read_match;
  logic [         1:0]           read_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_region_q <= '0;
    end else if (copy_start) begin
      slot_region_q[copy_tile][slot_fill_q[copy_tile]] <= src_region_q[copy_tile];
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int s = 0; s < 2; s++) begin
        read_match[p][s] = (slot_state_q[rdo_orig_req_i[p].tile][s] == SlotFull)
                        && (slot_region_q[rdo_orig_req_i[p].tile][s] == read_region(
            rdo_orig_req_i[p].plane, rdo_orig_req_i[p].x4[3:2], rdo_orig_req_i[p].y4[3:2]));
      end
      read_slot[p] = read_match[p][1];
    end
  end

  always_comb begin
    copy_found = 1'b0;
    copy_tile  = copy_rr_q;
    for (int k = 1; k <= NumTiles; k++) begin
      if (!copy_found && copy_eligible[copy_rr_q+dy_tile_t'(k)]) begin
        copy_found = 1'b1;
        copy_tile  = copy_rr_q + dy_tile_t'(k);
      end
    end
  end

  assign copy_start = copy_found && copy_idle && !start_i;

  // Next in-picture region of the copied CTU, in z-order
  always_comb begin
    next_found  = 1'b0;
    next_region = '0;
    for (int r = 1; r < NumRegions; r++) begin
      if (!next_found && (2'(r) > src_region_q[copy_tile]) && region_in_pic(
              2'(r),
              half_width8_q[copy_tile][src_half_q[copy_tile]],
              half_height8_q[copy_tile][src_half_q[copy_tile]]
          )) begin
        next_found  = 1'b1;
        next_region = 2'(r);
      end
    end
    copy_last = !next_found;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q    <= {(NumTiles * 2) {SlotEmpty}};
      slot_fill_q     <= '0;
      slot_cur_q      <= '0;
      src_half_q      <= '0;
      src_region_q    <= '0;
      copy_src_half_q <= '0;
      copy_last_q     <= '0;
      copy_rr_q       <= '0;
    end else if (start_i) begin
      slot_state_q <= {(NumTiles * 2) {SlotEmpty}};
      slot_fill_q  <= '0;
      slot_cur_q   <= '0;
      src_half_q   <= '0;
      src_region_q <= '0;
      copy_last_q  <= '0;
      copy_rr_q    <= dy_tile_t'(NumTiles - 1);
    end else begin
      if (copy_start) begin
        copy_rr_q                                       <= copy_tile;
        slot_state_q[copy_tile][slot_fill_q[copy_tile]] <= SlotFill;
        slot_fill_q[copy_tile]                          <= !slot_fill_q[copy_tile];
        copy_src_half_q[copy_tile]                      <= src_half_q[copy_tile];
        copy_last_q[copy_tile]                          <= copy_last;
        if (copy_last) begin
          src_half_q[copy_tile]   <= !src_half_q[copy_tile];
          src_region_q[copy_tile] <= '0;
        end else begin
          src_region_q[copy_tile] <= next_region;
        end
      end

      if (copy_done) begin
        slot_state_q[copy_done_tile][copy_done_slot] <= SlotFull;
      end

      for (int t = 0; t < NumTiles; t++) begin
        if (orig_region_release_i[t]) begin
          slot_state_q[t][slot_cur_q[t]] <= SlotEmpty;
          slot_cur_q[t]                  <= !slot_cur_q[t];
        end
      end
    end
  end

  // ===========================================================================
  // Stores
  // ===========================================================================

  dy_orig_store #(
      .Cfg(Cfg)
  ) u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .wr_valid_i      (wr_valid),
      .wr_tile_i       (wr_tile),
      .wr_half_i       (wr_half),
      .wr_addr_i       (wr_addr),
      .wr_data_i       (wr_data),
      .width8_i        (half_width8_q),
      .height8_i       (half_height8_q),
      .md_half_i       (cur_half_q),
      .rdo_slot_i      (read_slot),
      .md_req_valid_i  (md_req_valid_i),
      .md_req_ready_o  (md_req_ready_o),
      .md_req_i        (md_req_i),
      .md_rsp_valid_o  (md_rsp_valid_o),
      .md_rsp_o        (md_rsp_o),
      .copy_start_i    (copy_start),
      .copy_tile_i     (copy_tile),
      .copy_half_i     (src_half_q[copy_tile]),
      .copy_region_i   (src_region_q[copy_tile]),
      .copy_slot_i     (slot_fill_q[copy_tile]),
      .copy_idle_o     (copy_idle),
      .copy_done_o     (copy_done),
      .copy_done_tile_o(copy_done_tile),
      .copy_done_slot_o(copy_done_slot),
      .rdo_req_valid_i (rdo_orig_req_valid_i),
      .rdo_req_i       (rdo_orig_req_i),
      .rdo_rsp_o       (rdo_orig_rsp_o)
  );

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));

  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding) <= Cfg.MaxOutstanding);

  a_idle_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (outstanding == '0));

  // Every CTU of a tile carries a claim count. The CTU shown is always the one
  // after the last released, so a released CTU is never taken again.
  logic [NumTiles-1:0][NumHalves-1:0][1:0] claim_seq_q;
  logic [NumTiles-1:0][1:0] claim_count_q;
  logic [NumTiles-1:0][1:0] release_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_seq_q     <= '0;
      claim_count_q   <= '0;
      release_count_q <= '0;
    end else if (start_i) begin
      claim_count_q   <= '0;
      release_count_q <= '0;
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        if (claim && (claim_tile == dy_tile_t'(t))) begin
          claim_seq_q[t][fill_half_q[t]] <= claim_count_q[t];
          claim_count_q[t]               <= claim_count_q[t] + 2'd1;
        end
        if (ctu_release_i[t]) begin
          release_count_q[t] <= release_count_q[t] + 2'd1;
        end
      end
    end
  end

  a_claim_with_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim |-> prune_claim_ready_i);

  // The registered claim still finds the slot free, and no claim follows it
  // before the pruner has taken it
  a_claim_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prune_claim_valid_o && !start_i |-> prune_claim_ready_i && !claim);

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile_assert
    a_shown_not_released :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctu_valid_o[t] |-> (claim_seq_q[t][cur_half_q[t]] == release_count_q[t]));

    a_release_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ctu_release_i[t] |-> ctu_valid_o[t]);

    a_region_release_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      orig_region_release_i[t] |-> orig_region_ready_o[t]);

    // A write lands only in a half reserved for it
    a_write_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid && (wr_tile == dy_tile_t'(t)) |-> (half_state_q[t][wr_half] == HalfFill));

    a_copy_slot_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_start && (copy_tile == dy_tile_t'(t)) |-> (slot_state_q[t][slot_fill_q[t]] == SlotEmpty));

    a_fill_done_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      filled && (filled_tile == dy_tile_t'(t)) |-> (half_state_q[t][filled_half] == HalfFill));
  end

  a_md_read_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    md_req_valid_i |-> ctu_valid_o[md_req_i.tile]);

  for (genvar p = 0; p < 2; p++) begin : g_lane_assert
    // A read finds its region in exactly one full slot, so no read lands in a
    // slot that is being refilled or that already holds a later region
    a_rdo_read_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rdo_orig_req_valid_i[p] |-> $onehot(
        read_match[p]
    ));
  end
`endif

endmodule
