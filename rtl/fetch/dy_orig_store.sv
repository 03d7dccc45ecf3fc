// =============================================================================
// dy_orig_store.sv : MD and RDO original-pixel stores with region copy
// =============================================================================

module dy_orig_store
  import dy_pkg::*;
#(
    parameter dy_cfg_t Cfg = DyCfg10bit,
    localparam int unsigned WordWidth = MdWordSamples * Cfg.BitDepth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,

    // Word write from the read data path
    input logic                     wr_valid_i,
    input dy_tile_t                 wr_tile_i,
    input logic                     wr_half_i,
    input logic     [          7:0] wr_addr_i,
    input logic     [WordWidth-1:0] wr_data_i,

    // In-picture extent of each half, 8-sample luma units
    input logic [NumTiles-1:0][1:0][3:0] width8_i,
    input logic [NumTiles-1:0][1:0][3:0] height8_i,

    // Current half of each tile and the RDO slot read by each lane
    input logic [NumTiles-1:0] md_half_i,
    input logic [         1:0] rdo_slot_i,

    // MD store read
    input  logic       md_req_valid_i,
    output logic       md_req_ready_o,
    input  dy_md_req_t md_req_i,
    output logic       md_rsp_valid_o,
    output dy_md_rsp_t md_rsp_o,

    // Region copy into the RDO store
    input  logic           copy_start_i,
    input  dy_tile_t       copy_tile_i,
    input  logic           copy_half_i,
    input  logic     [1:0] copy_region_i,
    input  logic           copy_slot_i,
    output logic           copy_idle_o,
    output logic           copy_done_o,
    output dy_tile_t       copy_done_tile_o,
    output logic           copy_done_slot_o,

    // RDO store read, one port per lane
    input  logic             [1:0] rdo_req_valid_i,
    input  dy_rdo_orig_req_t [1:0] rdo_req_i,
    output dy_rdo_orig_rsp_t [1:0] rdo_rsp_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned NumHalves = 2;
  localparam int unsigned NumMdRams = NumTiles * NumHalves;
  localparam int unsigned MdRamIdxWidth = $clog2(NumMdRams);
  localparam int unsigned HalfWords = 192;
  localparam int unsigned BlockWidth = LaneSamples * Cfg.BitDepth;
  localparam int unsigned RegionBlocks = 96;
  localparam int unsigned SlotsPerTile = 2;
  localparam int unsigned RdoDepth = NumTiles * SlotsPerTile * RegionBlocks;
  localparam int unsigned RdoAddrWidth = $clog2(RdoDepth);
  localparam int unsigned RegionWords = 48;
  localparam int unsigned CopyIdxWidth = $clog2(RegionWords);
  localparam int unsigned UrgentWait = 3;
  localparam int unsigned NumLanes = 2;

  typedef logic [MdRamIdxWidth-1:0] md_ram_idx_t;
  typedef logic [RdoAddrWidth-1:0] rdo_addr_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [BlockWidth-1:0] block_t;

  // ===========================================================================
  // Addressing and masking
  // ===========================================================================

  function automatic logic [7:0] md_word_addr(dy_plane_e plane, logic [2:0] blk_x,
                                              logic [3:0] blk_y);
    case (plane)
      PlaneY:  md_word_addr = {1'b0, blk_y, blk_x};
      PlaneCb: md_word_addr = 8'd128 + {3'b000, blk_y[2:0], blk_x[1:0]};
      default: md_word_addr = 8'd160 + {3'b000, blk_y[2:0], blk_x[1:0]};
    endcase
  endfunction

  // Zero every sample of the word that lies outside the picture
  function automatic word_t md_mask(word_t word, dy_plane_e plane, logic [2:0] blk_x,
                                    logic [3:0] blk_y, logic [3:0] width8, logic [3:0] height8);
    logic row_in;
    logic left_in;
    logic right_in;
    if (plane == PlaneY) begin
      row_in   = ({1'b0, blk_y} < {height8, 1'b0});
      left_in  = ({1'b0, blk_x} < width8);
      right_in = left_in;
    end else begin
      row_in   = (blk_y < height8);
      left_in  = ({blk_x, 1'b0} < width8);
      right_in = ({blk_x, 1'b1} < width8);
    end
    md_mask = word;
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 8; c++) begin
        if (!row_in || ((c < 4) ? !left_in : !right_in)) begin
          md_mask[(r*8+c)*Cfg.BitDepth+:Cfg.BitDepth] = '0;
        end
      end
    end
  endfunction

  // Block inside the region, with x4 and y4 taken modulo the region size
  function automatic logic [6:0] rdo_block(dy_plane_e plane, logic [2:0] x4, logic [2:0] y4);
    case (plane)
      PlaneY:  rdo_block = {1'b0, y4, x4};
      PlaneCb: rdo_block = 7'd64 + {3'b000, y4[1:0], x4[1:0]};
      default: rdo_block = 7'd80 + {3'b000, y4[1:0], x4[1:0]};
    endcase
  endfunction

  function automatic rdo_addr_t rdo_slot_base(dy_tile_t tile, logic slot);
    rdo_slot_base = rdo_addr_t'(tile) * rdo_addr_t'(SlotsPerTile * RegionBlocks)
                  + (slot ? rdo_addr_t'(RegionBlocks) : rdo_addr_t'(0));
  endfunction

  // ===========================================================================
  // Copy sequencer
  // ===========================================================================

  logic                           copy_active_q;
  dy_tile_t                       copy_tile_q;
  logic                           copy_half_q;
  logic        [             1:0] copy_region_q;
  logic                           copy_slot_q;
  logic        [CopyIdxWidth-1:0] copy_idx_q;
  logic                           copy_gap_q;
  logic        [             1:0] copy_wait_q;
  logic                           copy_urgent_q;
  logic                           md_open_q;
  logic                           copy_want;
  logic                           copy_issue;
  dy_plane_e                      copy_plane;
  logic        [             2:0] copy_blk_x;
  logic        [             3:0] copy_blk_y;
  md_ram_idx_t                    copy_ram;
  logic                           md_take;
  md_ram_idx_t                    md_ram;

  // Word n of the region: luma 0..31, Cb 32..39, Cr 40..47
  always_comb begin
    logic [2:0] chroma_idx;
    chroma_idx = copy_idx_q[2:0];
    if (copy_idx_q < CopyIdxWidth'(32)) begin
      copy_plane = PlaneY;
      copy_blk_x = {copy_region_q[0], copy_idx_q[1:0]};
      copy_blk_y = {copy_region_q[1], copy_idx_q[4:2]};
    end else begin
      copy_plane = (copy_idx_q < CopyIdxWidth'(40)) ? PlaneCb : PlaneCr;
      copy_blk_x = {1'b0, copy_region_q[0], chroma_idx[0]};
      copy_blk_y = {1'b0, copy_region_q[1], chroma_idx[2:1]};
    end
  end

  assign copy_ram       = {copy_tile_q, copy_half_q};
  assign md_ram         = {md_req_i.tile, md_half_i[md_req_i.tile]};
  assign md_req_ready_o = md_open_q && !copy_urgent_q;
  assign md_take        = md_req_valid_i && md_req_ready_o;
  assign copy_want      = copy_active_q && !copy_gap_q;
  assign copy_issue     = copy_want && !(md_take && (md_ram == copy_ram));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_active_q <= 1'b0;
      copy_tile_q   <= '0;
      copy_half_q   <= 1'b0;
      copy_region_q <= '0;
      copy_slot_q   <= 1'b0;
      copy_idx_q    <= '0;
      copy_gap_q    <= 1'b0;
      copy_wait_q   <= '0;
      copy_urgent_q <= 1'b0;
    end else if (start_i) begin
      copy_active_q <= 1'b0;
      copy_gap_q    <= 1'b0;
      copy_wait_q   <= '0;
      copy_urgent_q <= 1'b0;
    end else begin
      if (copy_start_i) begin
        copy_active_q <= 1'b1;
        copy_tile_q   <= copy_tile_i;
        copy_half_q   <= copy_half_i;
        copy_region_q <= copy_region_i;
        copy_slot_q   <= copy_slot_i;
        copy_idx_q    <= '0;
      end else if (copy_issue) begin
        copy_idx_q <= copy_idx_q + 1'b1;
        if (copy_idx_q == CopyIdxWidth'(RegionWords - 1)) begin
          copy_active_q <= 1'b0;
        end
      end
      copy_gap_q <= copy_issue;

      // A copy blocked by the MD port takes one cycle of it after a few tries
      if (copy_issue || !copy_want) begin
        copy_wait_q   <= '0;
        copy_urgent_q <= 1'b0;
      end else if (copy_wait_q == 2'(UrgentWait)) begin
        copy_urgent_q <= 1'b1;
      end else begin
        copy_wait_q <= copy_wait_q + 1'b1;
      end
    end
  end

  // The MD port stays closed while the store is in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_open_q <= 1'b0;
    end else begin
      md_open_q <= 1'b1;
    end
  end

  // ===========================================================================
  // MD store RAMs, one per tile and half
  // ===========================================================================

  word_t [NumMdRams-1:0] md_rdata;
  logic  [          7:0] md_addr;
  logic  [          7:0] copy_addr;

  assign md_addr   = md_word_addr(md_req_i.plane, md_req_i.blk_x, md_req_i.blk_y);
  assign copy_addr = md_word_addr(copy_plane, copy_blk_x, copy_blk_y);

  for (genvar i = 0; i < NumMdRams; i++) begin : g_md_ram
    logic       wr_hit;
    logic       md_hit;
    logic       copy_hit;
    logic [7:0] addr;

    assign wr_hit   = wr_valid_i && ({wr_tile_i, wr_half_i} == md_ram_idx_t'(i));
    assign md_hit   = md_take && (md_ram == md_ram_idx_t'(i));
    assign copy_hit = copy_issue && (copy_ram == md_ram_idx_t'(i));
    assign addr     = wr_hit ? wr_addr_i : (md_hit ? md_addr : copy_addr);

    dy_ram_sp #(
        .Depth(HalfWords),
        .Width(WordWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (wr_hit || md_hit || copy_hit),
        .we_i   (wr_hit),
        .addr_i (addr),
        .wdata_i(wr_data_i),
        .rdata_o(md_rdata[i])
    );

`ifndef SYNTHESIS
    a_write_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_hit |-> !md_hit && !copy_hit);
`endif
  end

  // ===========================================================================
  // MD read response
  // ===========================================================================

  logic              md_stage_q;
  md_ram_idx_t       md_stage_ram_q;
  dy_plane_e         md_stage_plane_q;
  logic        [2:0] md_stage_blk_x_q;
  logic        [3:0] md_stage_blk_y_q;
  logic        [3:0] md_stage_width8_q;
  logic        [3:0] md_stage_height8_q;
  word_t             md_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_stage_q         <= 1'b0;
      md_stage_ram_q     <= '0;
      md_stage_plane_q   <= PlaneY;
      md_stage_blk_x_q   <= '0;
      md_stage_blk_y_q   <= '0;
      md_stage_width8_q  <= '0;
      md_stage_height8_q <= '0;
      md_rsp_valid_o     <= 1'b0;
    end else begin
      md_stage_q         <= md_take;
      md_stage_ram_q     <= md_ram;
      md_stage_plane_q   <= md_req_i.plane;
      md_stage_blk_x_q   <= md_req_i.blk_x;
      md_stage_blk_y_q   <= md_req_i.blk_y;
      md_stage_width8_q  <= width8_i[md_req_i.tile][md_half_i[md_req_i.tile]];
      md_stage_height8_q <= height8_i[md_req_i.tile][md_half_i[md_req_i.tile]];
      md_rsp_valid_o     <= md_stage_q;
    end
  end

  assign md_word = md_mask(
      md_rdata[md_stage_ram_q],
      md_stage_plane_q,
      md_stage_blk_x_q,
      md_stage_blk_y_q,
      md_stage_width8_q,
      md_stage_height8_q
  );

  always_ff @(posedge clk_i) begin
    if (md_stage_q) begin
      for (int s = 0; s < MdWordSamples; s++) begin
        md_rsp_o.samples[s] <= dy_sample_t'(md_word[s*Cfg.BitDepth+:Cfg.BitDepth]);
      end
    end
  end

  // ===========================================================================
  // Copy write into the RDO store
  // ===========================================================================

  // Each MD word holds two 4x4 blocks. The left one is written when the word
  // returns and the right one in the next cycle, so reads issue every second
  // cycle at most.
  logic              copy_stage_q;
  md_ram_idx_t       copy_stage_ram_q;
  dy_plane_e         copy_stage_plane_q;
  logic        [2:0] copy_stage_blk_x_q;
  logic        [3:0] copy_stage_blk_y_q;
  logic              copy_stage_last_q;
  logic              right_valid_q;
  rdo_addr_t         right_addr_q;
  block_t            right_data_q;
  logic              right_last_q;
  dy_tile_t          right_tile_q;
  logic              right_slot_q;
  word_t             copy_word;
  block_t            left_block;
  block_t            right_block;
  rdo_addr_t         left_addr;
  rdo_addr_t         right_addr;
  logic              rdo_we;
  rdo_addr_t         rdo_waddr;
  block_t            rdo_wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_stage_q       <= 1'b0;
      copy_stage_ram_q   <= '0;
      copy_stage_plane_q <= PlaneY;
      copy_stage_blk_x_q <= '0;
      copy_stage_blk_y_q <= '0;
      copy_stage_last_q  <= 1'b0;
    end else begin
      copy_stage_q       <= copy_issue && !start_i;
      copy_stage_ram_q   <= copy_ram;
      copy_stage_plane_q <= copy_plane;
      copy_stage_blk_x_q <= copy_blk_x;
      copy_stage_blk_y_q <= copy_blk_y;
      copy_stage_last_q  <= (copy_idx_q == CopyIdxWidth'(RegionWords - 1));
    end
  end

  assign copy_word = md_mask(
      md_rdata[copy_stage_ram_q],
      copy_stage_plane_q,
      copy_stage_blk_x_q,
      copy_stage_blk_y_q,
      width8_i[copy_stage_ram_q[MdRamIdxWidth-1:1]][copy_stage_ram_q[0]],
      height8_i[copy_stage_ram_q[MdRamIdxWidth-1:1]][copy_stage_ram_q[0]]
  );

  always_comb begin
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 4; c++) begin
        left_block[(r*4+c)*Cfg.BitDepth+:Cfg.BitDepth]  = copy_word[(r*8+c)*Cfg.BitDepth+:Cfg.BitDepth];
        right_block[(r*4+c)*Cfg.BitDepth+:Cfg.BitDepth] = copy_word[(r*8+c+4)*Cfg.BitDepth+:Cfg.BitDepth];
      end
    end
    left_addr = rdo_slot_base(copy_tile_q, copy_slot_q) + rdo_addr_t
        '(rdo_block(copy_stage_plane_q, {copy_stage_blk_x_q[1:0], 1'b0}, copy_stage_blk_y_q[2:0]));
    right_addr = rdo_slot_base(copy_tile_q, copy_slot_q) + rdo_addr_t
        '(rdo_block(copy_stage_plane_q, {copy_stage_blk_x_q[1:0], 1'b1}, copy_stage_blk_y_q[2:0]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      right_valid_q <= 1'b0;
      right_addr_q  <= '0;
      right_last_q  <= 1'b0;
      right_tile_q  <= '0;
      right_slot_q  <= 1'b0;
    end else begin
      right_valid_q <= copy_stage_q && !start_i;
      right_addr_q  <= right_addr;
      right_last_q  <= copy_stage_last_q;
      right_tile_q  <= copy_tile_q;
      right_slot_q  <= copy_slot_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_stage_q) begin
      right_data_q <= right_block;
    end
  end

  assign rdo_we           = copy_stage_q || right_valid_q;
  assign rdo_waddr        = copy_stage_q ? left_addr : right_addr_q;
  assign rdo_wdata        = copy_stage_q ? left_block : right_data_q;

  assign copy_idle_o      = !copy_active_q && !copy_stage_q && !right_valid_q;
  assign copy_done_o      = right_valid_q && right_last_q;
  assign copy_done_tile_o = right_tile_q;
  assign copy_done_slot_o = right_slot_q;

  // ===========================================================================
  // RDO store, one copy per lane
  // ===========================================================================

  for (genvar p = 0; p < NumLanes; p++) begin : g_rdo_lane
    rdo_addr_t raddr;
    block_t    rdata;
    logic      stage_q;

    assign raddr = rdo_slot_base(
        rdo_req_i[p].tile, rdo_slot_i[p]
    ) + rdo_addr_t'(rdo_block(
        rdo_req_i[p].plane, rdo_req_i[p].x4[2:0], rdo_req_i[p].y4[2:0]
    ));

    dy_ram_1r1w #(
        .Depth(RdoDepth),
        .Width(BlockWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (rdo_we),
        .waddr_i(rdo_waddr),
        .wdata_i(rdo_wdata),
        .re_i   (rdo_req_valid_i[p]),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q <= 1'b0;
      end else begin
        stage_q <= rdo_req_valid_i[p];
      end
    end

    always_ff @(posedge clk_i) begin
      if (stage_q) begin
        for (int s = 0; s < LaneSamples; s++) begin
          rdo_rsp_o[p].samples[s] <= dy_sample_t'(rdata[s*Cfg.BitDepth+:Cfg.BitDepth]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_copy_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_start_i |-> copy_idle_o);

  a_copy_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(copy_stage_q && right_valid_q));

  a_copy_urgent_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_urgent_q && copy_want |-> copy_issue);

  a_md_ready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !md_req_ready_o |=> md_req_ready_o);

  a_write_tile_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i |-> (32'(wr_addr_i) < HalfWords));
`endif

endmodule
