// =============================================================================
// dy_pruner.sv : gradient-histogram mode pruner and candidate store
// =============================================================================

module dy_pruner
  import dy_pkg::*;
#(
    parameter  dy_cfg_t     Cfg       = DyCfg10bit,
    parameter  type         rd_req_t  = dy_prune_rd_t,
    parameter  type         rd_rsp_t  = dy_prune_rsp_t,
    localparam int unsigned WordWidth = MdWordSamples * Cfg.BitDepth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,

    // Store slot claim, one per CTU
    output logic           claim_ready_o,
    input  logic           claim_valid_i,
    input  dy_tile_t       claim_tile_i,
    input  logic     [3:0] claim_width8_i,
    input  logic     [3:0] claim_height8_i,

    // Luma word write into the oldest claimed slot
    input logic                 wr_valid_i,
    input logic [          6:0] wr_addr_i,
    input logic [WordWidth-1:0] wr_data_i,
    input logic                 filled_i,

    // Per-tile CTU hand-over
    output logic [NumTiles-1:0] ctu_ready_o,
    input  logic [NumTiles-1:0] ctu_done_i,

    // Candidate store read
    input  logic    rd_valid_i,
    input  rd_req_t rd_i,
    output rd_rsp_t rd_rsp_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned NumSlots = 2;
  localparam int unsigned SlotWords = 128;
  localparam int unsigned StoreDepth = NumSlots * SlotWords;

  // ===========================================================================
  // Store slots, claimed, filled and pruned in one order
  // ===========================================================================

  logic     [NumSlots-1:0]      slot_used_q;
  logic     [NumSlots-1:0]      slot_filled_q;
  dy_tile_t [NumSlots-1:0]      slot_tile_q;
  logic     [NumSlots-1:0][3:0] slot_width8_q;
  logic     [NumSlots-1:0][3:0] slot_height8_q;
  logic                         alloc_q;
  logic                         fill_q;
  logic                         proc_q;
  logic                         claim;
  logic                         busy_q;
  dy_tile_t                     cur_tile_q;
  logic                         cur_bank_q;
  logic                         ctu_start;
  logic                         ctu_end;

  // Candidate banks of each tile
  logic     [NumTiles-1:0]      rd_bank_q;
  logic     [NumTiles-1:0]      wr_bank_q;
  logic     [NumTiles-1:0][1:0] ready_count_q;
  logic     [NumTiles-1:0]      finish;

  assign claim_ready_o = !slot_used_q[alloc_q];
  assign claim = claim_valid_i && claim_ready_o && !start_i;
  assign ctu_start     = !busy_q && slot_used_q[proc_q] && slot_filled_q[proc_q]
                      && (ready_count_q[slot_tile_q[proc_q]] != 2'd2) && !start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_used_q    <= '0;
      slot_filled_q  <= '0;
      slot_tile_q    <= '0;
      slot_width8_q  <= '0;
      slot_height8_q <= '0;
      alloc_q        <= 1'b0;
      fill_q         <= 1'b0;
      proc_q         <= 1'b0;
      busy_q         <= 1'b0;
      cur_tile_q     <= '0;
      cur_bank_q     <= 1'b0;
    end else if (start_i) begin
      slot_used_q   <= '0;
      slot_filled_q <= '0;
      alloc_q       <= 1'b0;
      fill_q        <= 1'b0;
      proc_q        <= 1'b0;
      busy_q        <= 1'b0;
    end else begin
      if (claim) begin
        slot_used_q[alloc_q]    <= 1'b1;
        slot_filled_q[alloc_q]  <= 1'b0;
        slot_tile_q[alloc_q]    <= claim_tile_i;
        slot_width8_q[alloc_q]  <= claim_width8_i;
        slot_height8_q[alloc_q] <= claim_height8_i;
        alloc_q                 <= !alloc_q;
      end

      if (filled_i) begin
        slot_filled_q[fill_q] <= 1'b1;
        fill_q                <= !fill_q;
      end

      if (ctu_start) begin
        busy_q     <= 1'b1;
        cur_tile_q <= slot_tile_q[proc_q];
        cur_bank_q <= wr_bank_q[slot_tile_q[proc_q]];
      end

      if (ctu_end) begin
        busy_q              <= 1'b0;
        slot_used_q[proc_q] <= 1'b0;
        proc_q              <= !proc_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q     <= '0;
      wr_bank_q     <= '0;
      ready_count_q <= '0;
    end else if (start_i) begin
      rd_bank_q     <= '0;
      wr_bank_q     <= '0;
      ready_count_q <= '0;
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        if (finish[t]) begin
          wr_bank_q[t] <= !wr_bank_q[t];
        end
        if (ctu_done_i[t]) begin
          rd_bank_q[t] <= !rd_bank_q[t];
        end
        if (finish[t] && !ctu_done_i[t]) begin
          ready_count_q[t] <= ready_count_q[t] + 2'd1;
        end else if (!finish[t] && ctu_done_i[t]) begin
          ready_count_q[t] <= ready_count_q[t] - 2'd1;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumTiles; t++) begin
      finish[t]      = ctu_end && (cur_tile_q == dy_tile_t'(t));
      ctu_ready_o[t] = (ready_count_q[t] != '0);
    end
  end

  // ===========================================================================
  // Pruner store, writes first
  // ===========================================================================

  logic                 rd_req;
  logic [          7:0] rd_addr;
  logic [WordWidth-1:0] rd_data;

  dy_ram_sp #(
      .Depth(StoreDepth),
      .Width(WordWidth)
  ) u_store (
      .clk_i  (clk_i),
      .req_i  (wr_valid_i || rd_req),
      .we_i   (wr_valid_i),
      .addr_i (wr_valid_i ? {fill_q, wr_addr_i} : rd_addr),
      .wdata_i(wr_data_i),
      .rdata_o(rd_data)
  );

  // ===========================================================================
  // Gradients and histograms
  // ===========================================================================

  logic                        grad_idle;
  logic                        scan_done;
  logic                        scan_done_buf;
  logic                        smp_valid;
  dy_prune_pkg::dy_prune_smp_t smp;

  dy_prune_grad #(
      .Cfg(Cfg)
  ) u_grad (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .ctu_start_i    (ctu_start),
      .ctu_slot_i     (proc_q),
      .ctu_width8_i   (slot_width8_q[proc_q]),
      .ctu_height8_i  (slot_height8_q[proc_q]),
      .idle_o         (grad_idle),
      .rd_req_o       (rd_req),
      .rd_addr_o      (rd_addr),
      .rd_gnt_i       (!wr_valid_i),
      .rd_data_i      (rd_data),
      .scan_done_i    (scan_done),
      .scan_done_buf_i(scan_done_buf),
      .smp_valid_o    (smp_valid),
      .smp_o          (smp)
  );

  logic                  mode_wr_valid;
  dy_level_t             mode_wr_level;
  logic            [2:0] mode_wr_x;
  logic            [2:0] mode_wr_y;
  dy_prune_modes_t       mode_wr_modes;

  dy_prune_hist u_hist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .smp_valid_i    (smp_valid),
      .smp_i          (smp),
      .scan_done_o    (scan_done),
      .scan_done_buf_o(scan_done_buf),
      .ctu_done_o     (ctu_end),
      .wr_valid_o     (mode_wr_valid),
      .wr_level_o     (mode_wr_level),
      .wr_x_o         (mode_wr_x),
      .wr_y_o         (mode_wr_y),
      .wr_modes_o     (mode_wr_modes)
  );

  // ===========================================================================
  // Candidate store
  // ===========================================================================

  dy_prune_cand #(
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t)
  ) u_cand (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(mode_wr_valid),
      .wr_tile_i (cur_tile_q),
      .wr_bank_i (cur_bank_q),
      .wr_level_i(mode_wr_level),
      .wr_x_i    (mode_wr_x),
      .wr_y_i    (mode_wr_y),
      .wr_modes_i(mode_wr_modes),
      .rd_bank_i (rd_bank_q),
      .rd_valid_i(rd_valid_i),
      .rd_i      (rd_i),
      .rd_rsp_o  (rd_rsp_o)
  );

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_write_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i |-> slot_used_q[fill_q] && !slot_filled_q[fill_q]);

  a_filled_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    filled_i |-> slot_used_q[fill_q] && !slot_filled_q[fill_q]);

  a_end_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctu_end |-> busy_q);

  a_grad_idle_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctu_start |-> grad_idle);

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile_assert
    a_done_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ctu_done_i[t] |-> ctu_ready_o[t]);

    a_read_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i && (rd_i.tile == dy_tile_t'(t)) |-> ctu_ready_o[t]);
  end
`endif

endmodule
