// =============================================================================
// dy_nbr_refs.sv : reference capture, substitution, filters and slots
// =============================================================================

module dy_nbr_refs
  import dy_pkg::*;
#(
    parameter  dy_cfg_t     Cfg        = DyCfg10bit,
    localparam int unsigned LumaSpan   = CtuSize,
    localparam int unsigned LumaGroups = CtuSize / 4,
    localparam int unsigned NumOffers  = 18
) (
    input logic clk_i,
    input logic rst_ni,

    // Gathered neighbors of the open
    input logic                          open_fire_i,
    input dy_nbr_open_t                  open_i,
    input dy_sample_t   [  LumaSpan-1:0] left_i,
    input dy_sample_t   [  LumaSpan-1:0] top_i,
    input dy_sample_t   [           1:0] corner_i,
    input logic         [LumaGroups-1:0] avail_left_i,
    input logic         [LumaGroups-1:0] avail_top_i,
    input logic                          avail_corner_i,
    input dy_mode_t                      mode_a_i,
    input dy_mode_t                      mode_b_i,

    // Pruner modes of the blocks at a luma open, two cycles later
    input dy_prune_rsp_t prune_rsp_i,

    output logic [NumTiles-1:0] open_done_o,

    output logic [NumTiles-1:0][NumLevels-1:0][2:0] cand_num_o,

    input  logic        ref_req_valid_i,
    input  dy_ref_req_t ref_req_i,
    output dy_ref_set_t ref_rsp_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned ChromaSpan = CtuSize / 2;
  localparam int unsigned ChromaGroups = ChromaSpan / 4;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Capture stage
  logic                                                            capture_valid_q;
  dy_tile_t                                                        capture_tile_q;
  dy_level_t                                                       capture_level_q;
  logic                                                            capture_chroma_q;
  dy_sample_t   [    LumaSpan-1:0]                                 capture_left_q;
  dy_sample_t   [    LumaSpan-1:0]                                 capture_top_q;
  dy_sample_t   [             1:0]                                 capture_corner_q;
  logic         [  LumaGroups-1:0]                                 capture_avail_left_q;
  logic         [  LumaGroups-1:0]                                 capture_avail_top_q;
  logic                                                            capture_avail_corner_q;
  dy_mode_t                                                        capture_mode_a_q;
  dy_mode_t                                                        capture_mode_b_q;

  // Substitution stage
  dy_sample_t   [   NumLevels-1:0][   LumaSpan-1:0]                substituted_left;
  dy_sample_t   [   NumLevels-1:0][   LumaSpan-1:0]                substituted_top;
  dy_sample_t   [   NumLevels-1:0]                                 substituted_corner;
  dy_sample_t   [             1:0][ ChromaSpan-1:0]                chroma_substituted_left;
  dy_sample_t   [             1:0][ ChromaSpan-1:0]                chroma_substituted_top;
  dy_sample_t   [             1:0]                                 chroma_substituted_corner;
  logic         [ChromaGroups-1:0]                                 chroma_span;
  dy_mode_t     [             2:0]                                 mpm;
  dy_mode_t     [   NumLevels-1:0][  NumOffers-1:0]                level_offer;
  logic         [   NumLevels-1:0][  NumOffers-1:0]                level_fresh;

  logic                                                            reference_valid_q;
  dy_tile_t                                                        reference_tile_q;
  dy_level_t                                                       reference_level_q;
  logic                                                            reference_chroma_q;
  dy_sample_t   [   NumLevels-1:0][   LumaSpan-1:0]                reference_left_q;
  dy_sample_t   [   NumLevels-1:0][   LumaSpan-1:0]                reference_top_q;
  dy_sample_t   [   NumLevels-1:0]                                 reference_corner_q;
  dy_mode_t     [             2:0]                                 reference_mpm_q;

  // Filter stage
  dy_sample_t   [   NumLevels-1:1][   LumaSpan-1:0]                smoothed_left;
  dy_sample_t   [   NumLevels-1:1][   LumaSpan-1:0]                smoothed_top;
  dy_sample_t   [   NumLevels-1:1]                                 smoothed_corner;
  logic         [    NumTiles-1:0][NumRefSlots-1:0]                slot_we;
  dy_mode_t     [    NumTiles-1:0][  NumLevels-1:0][NumOffers-1:0] slot_offer_q;
  dy_ref_line_t [    NumTiles-1:0][NumRefSlots-1:0]                slot_raw;
  dy_ref_line_t [    NumTiles-1:0][  NumLevels-1:1]                slot_filtered;
  logic         [    NumTiles-1:0][  NumLevels-1:0][NumOffers-1:0] slot_fresh_q;
  dy_ref_set_t                                                     ref_q;

  // ===========================================================================
  // Most probable modes
  // ===========================================================================

  function automatic logic [2:0][5:0] make_mpm(dy_mode_t mode_a, dy_mode_t mode_b);
    if (mode_a == mode_b) begin
      if (mode_a < 2) begin
        make_mpm = {ModeVer, ModeDc, ModePlanar};
      end else begin
        make_mpm[0] = mode_a;
        make_mpm[1] = 6'd2 + {1'b0, 5'(mode_a + 6'd29)};
        make_mpm[2] = 6'd2 + {1'b0, 5'(mode_a - 6'd1)};
      end
    end else begin
      make_mpm[0] = mode_a;
      make_mpm[1] = mode_b;
      if (mode_a != ModePlanar && mode_b != ModePlanar) begin
        make_mpm[2] = ModePlanar;
      end else if (mode_a != ModeDc && mode_b != ModeDc) begin
        make_mpm[2] = ModeDc;
      end else begin
        make_mpm[2] = ModeVer;
      end
    end
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= open_fire_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_fire_i) begin
      capture_tile_q         <= open_i.tile;
      capture_level_q        <= open_i.level;
      capture_chroma_q       <= open_i.chroma;
      capture_left_q         <= left_i;
      capture_top_q          <= top_i;
      capture_corner_q       <= corner_i;
      capture_avail_left_q   <= avail_left_i;
      capture_avail_top_q    <= avail_top_i;
      capture_avail_corner_q <= avail_corner_i;
      capture_mode_a_q       <= mode_a_i;
      capture_mode_b_q       <= mode_b_i;
    end
  end

  // ===========================================================================
  // Substitution
  // ===========================================================================

  for (genvar l = 0; l < NumLevels; l++) begin : g_subst
    localparam int unsigned Groups = 2 << l;
    localparam int unsigned Span = 4 * Groups;

    dy_sample_t [Span-1:0] left;
    dy_sample_t [Span-1:0] top;

    dy_nbr_subst #(
        .Cfg      (Cfg),
        .MaxGroups(Groups)
    ) u_subst (
        .span_i        ('1),
        .avail_left_i  (capture_avail_left_q[Groups-1:0]),
        .avail_top_i   (capture_avail_top_q[Groups-1:0]),
        .avail_corner_i(capture_avail_corner_q),
        .left_i        (capture_left_q[Span-1:0]),
        .corner_i      (capture_corner_q[0]),
        .top_i         (capture_top_q[Span-1:0]),
        .left_o        (left),
        .corner_o      (substituted_corner[l]),
        .top_o         (top)
    );

    assign substituted_left[l] = (LumaSpan * SampleWidth)'(left);
    assign substituted_top[l]  = (LumaSpan * SampleWidth)'(top);
  end

  assign chroma_span = ChromaGroups'((1 << (2 << capture_level_q)) - 1);

  for (genvar p = 0; p < 2; p++) begin : g_subst_c
    dy_nbr_subst #(
        .Cfg      (Cfg),
        .MaxGroups(ChromaGroups)
    ) u_subst (
        .span_i        (chroma_span),
        .avail_left_i  (capture_avail_left_q[ChromaGroups-1:0]),
        .avail_top_i   (capture_avail_top_q[ChromaGroups-1:0]),
        .avail_corner_i(capture_avail_corner_q),
        .left_i        (capture_left_q[ChromaSpan*p+:ChromaSpan]),
        .corner_i      (capture_corner_q[p]),
        .top_i         (capture_top_q[ChromaSpan*p+:ChromaSpan]),
        .left_o        (chroma_substituted_left[p]),
        .corner_o      (chroma_substituted_corner[p]),
        .top_o         (chroma_substituted_top[p])
    );
  end

  assign mpm = make_mpm(capture_mode_a_q, capture_mode_b_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_valid_q <= 1'b0;
    end else begin
      reference_valid_q <= capture_valid_q;
    end
  end

  // Chroma reuses the level 2 and 3 registers for Cb and Cr
  always_ff @(posedge clk_i) begin
    if (capture_valid_q) begin
      reference_tile_q   <= capture_tile_q;
      reference_level_q  <= capture_level_q;
      reference_chroma_q <= capture_chroma_q;
      reference_mpm_q    <= mpm;
      reference_left_q   <= substituted_left;
      reference_top_q    <= substituted_top;
      reference_corner_q <= substituted_corner;
      if (capture_chroma_q) begin
        reference_left_q[Level16]   <= (LumaSpan * SampleWidth)'(chroma_substituted_left[0]);
        reference_top_q[Level16]    <= (LumaSpan * SampleWidth)'(chroma_substituted_top[0]);
        reference_corner_q[Level16] <= chroma_substituted_corner[0];
        reference_left_q[Level32]   <= (LumaSpan * SampleWidth)'(chroma_substituted_left[1]);
        reference_top_q[Level32]    <= (LumaSpan * SampleWidth)'(chroma_substituted_top[1]);
        reference_corner_q[Level32] <= chroma_substituted_corner[1];
      end
    end
  end

  // ===========================================================================
  // Filters and slot writes
  // ===========================================================================

  for (genvar l = 1; l < NumLevels; l++) begin : g_filter
    localparam int unsigned Span = 8 << l;

    dy_sample_t [Span-1:0] left;
    dy_sample_t [Span-1:0] top;

    dy_nbr_filter #(
        .Cfg   (Cfg),
        .Span  (Span),
        .Strong(l == NumLevels - 1)
    ) u_filter (
        .left_i  (reference_left_q[l][Span-1:0]),
        .corner_i(reference_corner_q[l]),
        .top_i   (reference_top_q[l][Span-1:0]),
        .left_o  (left),
        .corner_o(smoothed_corner[l]),
        .top_o   (top)
    );

    assign smoothed_left[l] = (LumaSpan * SampleWidth)'(left);
    assign smoothed_top[l]  = (LumaSpan * SampleWidth)'(top);
  end

  // ===========================================================================
  // Candidate lists
  // ===========================================================================

  dy_mode_t [NumTiles-1:0][NumLevels-1:0][2:0] slot_mpm_q;

  // The pruner answers in the reference stage. A 4x4 PU takes the modes of
  // its 8x8 block.
  // The slots keep the offers and their fresh flags, and the list is
  // compacted at the read port. Compacting before the slot write would put
  // the whole list behind the pruner answer in one cycle.
  for (genvar l = 0; l < NumLevels; l++) begin : g_cand
    dy_nbr_cand u_cand (
        .mpm_i  (reference_mpm_q),
        .prune_i(prune_rsp_i.blk[(l==0)?0 : l-1]),
        .offer_o(level_offer[l]),
        .fresh_o(level_fresh[l])
    );
  end

  always_comb begin
    slot_we = '0;
    if (reference_valid_q) begin
      for (int s = 0; s < NumLevels; s++) begin
        slot_we[reference_tile_q][s] = !reference_chroma_q && (dy_level_t'(s) <= reference_level_q);
      end
      slot_we[reference_tile_q][SlotCb] = reference_chroma_q;
      slot_we[reference_tile_q][SlotCr] = reference_chroma_q;
    end
  end

  for (genvar t = 0; t < NumTiles; t++) begin : g_slots
    for (genvar l = 0; l < NumLevels; l++) begin : g_luma
      localparam int unsigned Span = 8 << l;

      dy_nbr_slot #(
          .Span(Span)
      ) u_raw (
          .clk_i   (clk_i),
          .we_i    (slot_we[t][l]),
          .left_i  (reference_left_q[l][Span-1:0]),
          .corner_i(reference_corner_q[l]),
          .top_i   (reference_top_q[l][Span-1:0]),
          .line_o  (slot_raw[t][l])
      );

      if (l != 0) begin : g_filtered
        dy_nbr_slot #(
            .Span(Span)
        ) u_filtered (
            .clk_i   (clk_i),
            .we_i    (slot_we[t][l]),
            .left_i  (smoothed_left[l][Span-1:0]),
            .corner_i(smoothed_corner[l]),
            .top_i   (smoothed_top[l][Span-1:0]),
            .line_o  (slot_filtered[t][l])
        );
      end

      always_ff @(posedge clk_i) begin
        if (slot_we[t][l]) begin
          slot_offer_q[t][l] <= level_offer[l];
          slot_fresh_q[t][l] <= level_fresh[l];
          slot_mpm_q[t][l]   <= reference_mpm_q;
        end
      end

      assign cand_num_o[t][l] = 3'(MaxCand);
    end

    for (genvar p = 0; p < 2; p++) begin : g_chroma
      dy_nbr_slot #(
          .Span(ChromaSpan)
      ) u_raw (
          .clk_i   (clk_i),
          .we_i    (slot_we[t][SlotCb+p]),
          .left_i  (reference_left_q[Level16+p][ChromaSpan-1:0]),
          .corner_i(reference_corner_q[Level16+p]),
          .top_i   (reference_top_q[Level16+p][ChromaSpan-1:0]),
          .line_o  (slot_raw[t][SlotCb+p])
      );
    end
  end

  // Done leaves one cycle ahead of the slot write, so a pass started on it
  // must read its slot two cycles later or after, which the scheduler's
  // slot-ready and output registers give
  for (genvar t = 0; t < NumTiles; t++) begin : g_done
    assign open_done_o[t] = capture_valid_q && (capture_tile_q == dy_tile_t'(t));
  end

  // ===========================================================================
  // Reference read port
  // ===========================================================================

  // Only luma 8x8 to 32x32 keep a filtered line, the other slots return
  // their raw line in its place
  logic                          read_filtered;
  logic                          read_luma;
  dy_ref_line_t                  read_raw;
  dy_ref_line_t                  read_smooth;
  dy_mode_t      [NumOffers-1:0] read_offer;
  logic          [NumOffers-1:0] read_fresh;
  dy_mode_t      [          2:0] read_mpm;
  dy_cand_list_t                 read_cand;

  assign read_filtered = (ref_req_i.slot != '0) && (ref_req_i.slot < 3'(NumLevels));
  assign read_luma     = ref_req_i.slot < 3'(NumLevels);
  assign read_raw      = slot_raw[ref_req_i.tile][ref_req_i.slot];
  assign read_offer    = slot_offer_q[ref_req_i.tile][ref_req_i.slot[1:0]];
  assign read_fresh    = slot_fresh_q[ref_req_i.tile][ref_req_i.slot[1:0]];
  assign read_mpm      = slot_mpm_q[ref_req_i.tile][ref_req_i.slot[1:0]];

  dy_nbr_pick u_pick (
      .offer_i(read_offer),
      .fresh_i(read_fresh),
      .mpm_i  (read_mpm),
      .cand_o (read_cand)
  );

  always_comb begin
    case (ref_req_i.slot[1:0])
      2'd1:    read_smooth = slot_filtered[ref_req_i.tile][1];
      2'd2:    read_smooth = slot_filtered[ref_req_i.tile][2];
      default: read_smooth = slot_filtered[ref_req_i.tile][3];
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (ref_req_valid_i) begin
      ref_q.raw      <= read_raw;
      ref_q.filtered <= read_filtered ? read_smooth : read_raw;
      ref_q.cand     <= read_luma ? read_cand : '0;
    end
  end

  assign ref_rsp_o = ref_q;

  // The pruner read of the open leaves from the front end
  logic unused_position;
  assign unused_position = ^{open_i.x4, open_i.y4};

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_ref_slot : assert property (ref_req_valid_i |-> ref_req_i.slot < 3'(NumRefSlots));

  // No slot is read in its open_done cycle or in its write cycle
  logic read_done;
  logic read_write;

  assign read_done  = ref_req_valid_i && capture_valid_q && (ref_req_i.tile == capture_tile_q)
                   && (capture_chroma_q ? (ref_req_i.slot >= 3'(SlotCb))
                                        : (ref_req_i.slot <= 3'(capture_level_q)));
  assign read_write = ref_req_valid_i && slot_we[ref_req_i.tile][ref_req_i.slot];

  a_ref_after_done  : assert property (!read_done);
  a_ref_after_write : assert property (!read_write);

  // Slot writes come only from a capture one cycle earlier
  a_write_after_capture : assert property (reference_valid_q |-> $past(capture_valid_q));

  // The substitution relies on availability being a prefix on each side
  a_left_prefix : assert property (capture_valid_q
                                   |-> (capture_avail_left_q
                                        & (capture_avail_left_q + 1'b1)) == '0);
  a_top_prefix  : assert property (capture_valid_q
                                   |-> (capture_avail_top_q
                                        & (capture_avail_top_q + 1'b1)) == '0);

  // Every luma list read holds six distinct modes
  logic list_distinct;

  always_comb begin
    list_distinct = 1'b1;
    for (int i = 0; i < MaxCand; i++) begin
      for (int j = 0; j < i; j++) begin
        if (read_cand.list[i] == read_cand.list[j]) begin
          list_distinct = 1'b0;
        end
      end
    end
  end

  a_list_distinct : assert property (ref_req_valid_i && read_luma
                                     |-> list_distinct && (read_cand.num == 3'(MaxCand)));
  // verilog_format: on
`endif

endmodule
