// =============================================================================
// dy_pack_syn.sv : syntax spill buffer and syntax stream
// =============================================================================

module dy_pack_syn
  import dy_pkg::*;
#(
    parameter type         axis_req_t = dy_axis_req_t,
    parameter type         axis_rsp_t = dy_axis_rsp_t,
    parameter int unsigned SpillDepth = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    input dy_tag_t      job_tag_i,
    // Only the tile column widths and count are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input dy_pic_geom_t geom_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         start_i,

    // Region intake, for the CTU header
    input  logic                           region_fire_i,
    // The buffer and last-CTU fields serve the other paths
    /* verilator lint_off UNUSEDSIGNAL */
    input  dy_region_info_t                region_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [NumTiles-1:0] header_room_o,
    output logic            [NumTiles-1:0] end_room_o,

    // Beats from the copy engine
    input  logic                       wr_valid_i,
    input  dy_tile_t                   wr_tile_i,
    input  logic     [StreamWidth-1:0] wr_data_i,
    input  logic                       wr_end_i,
    input  logic                       wr_last_i,
    output logic     [   NumTiles-1:0] space_o,

    output axis_req_t syn_req_o,
    input  axis_rsp_t syn_rsp_i
);

  // ===========================================================================
  // Types
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned PtrWidth    = $clog2(SpillDepth);
  localparam int unsigned CountWidth  = PtrWidth + 1;
  localparam int unsigned HeaderDepth = 2;
  localparam int unsigned EndDepth    = 8;
  localparam int unsigned OutDepth    = 4;
  localparam int unsigned NumSplit16  = 16;
  localparam int unsigned Split32Pos  = 26;
  localparam int unsigned Split16Pos  = 30;
  // verilog_format: on

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [StreamWidth-1:0] beat_t;

  typedef struct packed {
    dy_ctu_coord_t         ctu_x;
    dy_ctu_coord_t         ctu_y;
    dy_qp_t                qp;
    logic [3:0]            split32;
    logic [NumSplit16-1:0] split16;
  } header_t;

  typedef struct packed {
    ptr_t addr;
    logic last;
  } end_t;

  typedef struct packed {
    beat_t    data;
    logic     last;
    dy_tile_t dest;
    logic     first;
  } out_beat_t;

  // ===========================================================================
  // CTU headers
  // ===========================================================================

  logic    [           3:0] split32_acc_q  [NumTiles];
  logic    [NumSplit16-1:0] split16_acc_q  [NumTiles];
  logic    [           3:0] split32_new;
  logic    [NumSplit16-1:0] split16_new;
  logic    [           3:0] region_split16;
  header_t                  header_in;

  logic    [  NumTiles-1:0] header_push;
  logic    [  NumTiles-1:0] header_ready;
  logic    [  NumTiles-1:0] header_valid;
  logic    [  NumTiles-1:0] header_pop;
  header_t                  header_out     [NumTiles];

  // A 16x16 node with no sample in the picture carries no flag
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      region_split16[k] = region_i.split16[k] && region_i.blk[4*k].in_pic;
    end
  end

  always_comb begin
    split32_new                       = region_i.first ? '0 : split32_acc_q[region_i.tile];
    split16_new                       = region_i.first ? '0 : split16_acc_q[region_i.tile];
    split32_new[region_i.region]      = region_i.split32;
    split16_new[4*region_i.region+:4] = region_split16;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTiles; t++) begin
        split32_acc_q[t] <= '0;
        split16_acc_q[t] <= '0;
      end
    end else if (region_fire_i) begin
      split32_acc_q[region_i.tile] <= split32_new;
      split16_acc_q[region_i.tile] <= split16_new;
    end
  end

  assign header_in.ctu_x   = region_i.ctu_x;
  assign header_in.ctu_y   = region_i.ctu_y;
  assign header_in.qp      = region_i.qp;
  assign header_in.split32 = split32_new;
  assign header_in.split16 = split16_new;

  // ===========================================================================
  // Per-tile queues
  // ===========================================================================

  logic   [             NumTiles-1:0] end_push;
  logic   [             NumTiles-1:0] end_ready;
  logic   [             NumTiles-1:0] end_valid;
  logic   [             NumTiles-1:0] end_pop;
  end_t                               end_in;
  end_t                               end_out     [NumTiles];

  // Header occupancy is not needed, ready covers it
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [$clog2(HeaderDepth+1)-1:0] header_count[NumTiles];
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [   $clog2(EndDepth+1)-1:0] end_count   [NumTiles];

  ptr_t                               wr_ptr_q    [NumTiles];
  ptr_t                               rd_ptr_q    [NumTiles];
  count_t                             count_q     [NumTiles];

  assign end_in.addr = wr_ptr_q[wr_tile_i];
  assign end_in.last = wr_last_i;

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    assign header_push[t] = region_fire_i && region_i.last && (region_i.tile == dy_tile_t'(t));
    assign end_push[t]    = wr_valid_i && wr_end_i && (wr_tile_i == dy_tile_t'(t));

    dy_fifo #(
        .data_t(header_t),
        .Depth (HeaderDepth)
    ) u_header_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (header_push[t]),
        .in_ready_o (header_ready[t]),
        .in_data_i  (header_in),
        .out_valid_o(header_valid[t]),
        .out_ready_i(header_pop[t]),
        .out_data_o (header_out[t]),
        .count_o    (header_count[t])
    );

    dy_fifo #(
        .data_t(end_t),
        .Depth (EndDepth)
    ) u_end_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (end_push[t]),
        .in_ready_o (end_ready[t]),
        .in_data_i  (end_in),
        .out_valid_o(end_valid[t]),
        .out_ready_i(end_pop[t]),
        .out_data_o (end_out[t]),
        .count_o    (end_count[t])
    );

    // A region's end entry is pushed with its last beat, one cycle after the
    // copy engine goes idle, so a push in flight counts against the room
    assign end_room_o[t] = (32'(end_count[t]) + 32'(end_push[t])) < EndDepth;

    // The copy engine has at most one beat in flight
    assign space_o[t] = (count_q[t] + count_t'(wr_valid_i && (wr_tile_i == dy_tile_t'(t)))) <
                        count_t'(SpillDepth);
  end

  assign header_room_o = header_ready;

  // ===========================================================================
  // Spill buffer
  // ===========================================================================

  logic                                     ram_re;
  logic     [$clog2(NumTiles)+PtrWidth-1:0] ram_raddr;
  beat_t                                    ram_rdata;
  dy_tile_t                                 read_tile;
  logic                                     read_fire;

  // One port is enough, because a CTU needs at most about 1,700 accesses
  // against a period of 4,600 cycles. Writes cannot wait, since their data
  // comes straight from the region store, so they win and reads use the
  // cycles between them.
  dy_ram_sp #(
      .Depth(NumTiles * SpillDepth),
      .Width(StreamWidth)
  ) u_spill (
      .clk_i  (clk_i),
      .req_i  (wr_valid_i || ram_re),
      .we_i   (wr_valid_i),
      .addr_i (wr_valid_i ? {wr_tile_i, wr_ptr_q[wr_tile_i]} : ram_raddr),
      .wdata_i(wr_data_i),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTiles; t++) begin
        wr_ptr_q[t] <= '0;
        rd_ptr_q[t] <= '0;
        count_q[t]  <= '0;
      end
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        if (wr_valid_i && (wr_tile_i == dy_tile_t'(t))) begin
          wr_ptr_q[t] <= wr_ptr_q[t] + ptr_t'(1);
        end
        if (read_fire && (read_tile == dy_tile_t'(t))) begin
          rd_ptr_q[t] <= rd_ptr_q[t] + ptr_t'(1);
        end
        count_q[t] <= count_q[t] + count_t'(wr_valid_i && (wr_tile_i == dy_tile_t'(t))) -
                      count_t'(read_fire && (read_tile == dy_tile_t'(t)));
      end
    end
  end

  // ===========================================================================
  // Output selection
  // ===========================================================================

  // Tiles switch only at region boundaries. A new CTU starts only once its
  // header is known and its first beat is in the spill buffer.
  logic                               in_region_q;
  dy_tile_t                           cur_tile_q;
  logic      [          NumTiles-1:0] in_ctu_q;
  dy_tile_t                           last_tile_q;

  logic      [          NumTiles-1:0] eligible;
  logic                               pick_valid;
  dy_tile_t                           pick_tile;
  logic                               credit;
  logic                               issue_header;
  logic                               is_end;
  logic                               is_last;

  logic                               out_push;
  logic                               out_ready;
  out_beat_t                          out_in;
  logic                               out_valid;
  out_beat_t                          out_head;
  logic      [$clog2(OutDepth+1)-1:0] out_count;

  logic                               stage_valid_q;
  logic                               stage_header_q;
  logic                               stage_last_q;
  dy_tile_t                           stage_tile_q;
  header_t                            stage_hdr_q;

  // ===========================================================================
  // Lead between tiles
  // ===========================================================================

  // A CTU of row r + 2 leaves only after every tile has sent row r. The
  // spill buffer can hold a tile's rows back behind a region release, so
  // the quadtree's own check on released regions does not cover this stream.
  logic      [       CtuCoordWidth:0] rows_sent_q    [NumTiles];
  logic      [                   6:0] cols_sent_q    [NumTiles];
  logic      [          NumTiles-1:0] lead_ok;
  logic      [          NumTiles-1:0] lead_ok_q;
  logic                               ctu_sent;

  assign ctu_sent = syn_req_o.tvalid && syn_rsp_i.tready && syn_req_o.tlast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTiles; t++) begin
        rows_sent_q[t] <= '0;
        cols_sent_q[t] <= '0;
      end
    end else if (start_i) begin
      for (int t = 0; t < NumTiles; t++) begin
        rows_sent_q[t] <= '0;
        cols_sent_q[t] <= '0;
      end
    end else if (ctu_sent) begin
      if (cols_sent_q[syn_req_o.tdest] + 7'd1 == geom_i.tile[syn_req_o.tdest].num_cols) begin
        cols_sent_q[syn_req_o.tdest] <= '0;
        rows_sent_q[syn_req_o.tdest] <= rows_sent_q[syn_req_o.tdest] + 1'b1;
      end else begin
        cols_sent_q[syn_req_o.tdest] <= cols_sent_q[syn_req_o.tdest] + 7'd1;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumTiles; t++) begin
      lead_ok[t] = 1'b1;
      for (int u = 0; u < NumTiles; u++) begin
        if ((3'(u) < geom_i.num_tiles) &&
            (rows_sent_q[u] + 1'b1 < (CtuCoordWidth + 1)'(header_out[t].ctu_y))) begin
          lead_ok[t] = 1'b0;
        end
      end
    end
  end

  // Registered to keep the row compares off the selection path. A new head
  // header waits one cycle for its own compare, and a popped header's tile
  // stays inside its CTU for longer than that.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_ok_q <= '0;
    end else begin
      lead_ok_q <= lead_ok & header_valid;
    end
  end

  always_comb begin
    for (int t = 0; t < NumTiles; t++) begin
      eligible[t] = (count_q[t] != '0) && (in_ctu_q[t] || (header_valid[t] && lead_ok_q[t]));
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick_tile  = last_tile_q;
    for (int step = NumTiles; step >= 1; step--) begin
      if (eligible[2'(last_tile_q+2'(step))]) begin
        pick_valid = 1'b1;
        pick_tile  = 2'(last_tile_q + 2'(step));
      end
    end
  end

  assign credit = (32'(out_count) + 32'(stage_valid_q)) < OutDepth;

  always_comb begin
    issue_header = 1'b0;
    read_fire    = 1'b0;
    read_tile    = cur_tile_q;
    if (credit) begin
      if (in_region_q) begin
        read_fire = (count_q[cur_tile_q] != '0) && !wr_valid_i;
      end else if (pick_valid) begin
        read_tile    = pick_tile;
        issue_header = !in_ctu_q[pick_tile];
        read_fire    = in_ctu_q[pick_tile] && !wr_valid_i;
      end
    end
  end

  assign is_end  = end_valid[read_tile] && (end_out[read_tile].addr == rd_ptr_q[read_tile]);
  assign is_last = is_end && end_out[read_tile].last;

  always_comb begin
    for (int t = 0; t < NumTiles; t++) begin
      header_pop[t] = issue_header && (read_tile == dy_tile_t'(t));
      end_pop[t]    = read_fire && is_end && (read_tile == dy_tile_t'(t));
    end
  end

  assign ram_re    = read_fire;
  assign ram_raddr = {read_tile, rd_ptr_q[read_tile]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_region_q <= 1'b0;
      cur_tile_q  <= '0;
      in_ctu_q    <= '0;
      last_tile_q <= dy_tile_t'(NumTiles - 1);
    end else begin
      if (issue_header) begin
        in_region_q         <= 1'b1;
        cur_tile_q          <= read_tile;
        last_tile_q         <= read_tile;
        in_ctu_q[read_tile] <= 1'b1;
      end else if (read_fire) begin
        in_region_q <= !is_end;
        cur_tile_q  <= read_tile;
        last_tile_q <= read_tile;
        if (is_last) begin
          in_ctu_q[read_tile] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_header_q <= 1'b0;
      stage_last_q   <= 1'b0;
      stage_tile_q   <= '0;
      stage_hdr_q    <= '0;
    end else begin
      stage_valid_q <= issue_header || read_fire;
      if (issue_header || read_fire) begin
        stage_header_q <= issue_header;
        stage_last_q   <= read_fire && is_last;
        stage_tile_q   <= read_tile;
        stage_hdr_q    <= header_out[read_tile];
      end
    end
  end

  function automatic beat_t header_beat(header_t h, dy_tag_t tag, dy_tile_t tile);
    beat_t beat;
    beat                         = '0;
    beat[3:0]                    = tag;
    beat[9:4]                    = h.ctu_x;
    beat[15:10]                  = h.ctu_y;
    beat[17:16]                  = tile;
    beat[24:18]                  = h.qp;
    beat[25]                     = 1'b1;
    beat[Split32Pos+:4]          = h.split32;
    beat[Split16Pos+:NumSplit16] = h.split16;
    return beat;
  endfunction

  assign out_push = stage_valid_q;
  assign out_in.data = stage_header_q ? header_beat(
      stage_hdr_q, job_tag_i, stage_tile_q
  ) : ram_rdata;
  assign out_in.last = stage_last_q;
  assign out_in.dest = stage_tile_q;
  assign out_in.first = stage_header_q;

  dy_fifo #(
      .data_t(out_beat_t),
      .Depth (OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(syn_rsp_i.tready),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  always_comb begin
    syn_req_o        = '0;
    syn_req_o.tdata  = out_head.data;
    syn_req_o.tlast  = out_head.last;
    syn_req_o.tdest  = out_head.dest;
    syn_req_o.tuser  = out_head.first;
    syn_req_o.tvalid = out_valid;
  end

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_ready);
  a_header_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     |header_push |-> |(header_push & header_ready));
  a_end_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |end_push |-> |(end_push & end_ready));
  a_header_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_header |-> header_valid[read_tile]);
  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_valid_i && ram_re));
  a_read_in_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_fire |-> (count_q[read_tile] != '0));
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     wr_valid_i |-> (count_q[wr_tile_i] < count_t'(SpillDepth)));
  a_tvalid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     syn_req_o.tvalid && !syn_rsp_i.tready |=>
                                     syn_req_o.tvalid && $stable(
      syn_req_o.tdata
  ) && $stable(
      syn_req_o.tlast
  ) && $stable(
      syn_req_o.tdest
  ) && $stable(
      syn_req_o.tuser
  ));
`endif

endmodule
