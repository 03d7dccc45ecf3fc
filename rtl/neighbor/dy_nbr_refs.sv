// =============================================================================
// dy_nbr_refs.sv : reference capture, substitution, filters and slots
// =============================================================================

module dy_nbr_refs
  import dy_pkg::*;
#(
    parameter  dy_cfg_t     Cfg        = DyCfg10bit,
    localparam int unsigned LumaSpan   = CtuSize,
    localparam int unsigned LumaGroups = CtuSize / 4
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
    output logic          prune_valid_o,
    output dy_prune_rd_t  prune_rd_o,
    input  dy_prune_rsp_t prune_rsp_i,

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
  logic                                              capture_valid_q;
  dy_tile_t                                          capture_tile_q;
  dy_level_t                                         capture_level_q;
  logic                                              capture_chroma_q;
  dy_sample_t    [    LumaSpan-1:0]                  capture_left_q;
  dy_sample_t    [    LumaSpan-1:0]                  capture_top_q;
  dy_sample_t    [             1:0]                  capture_corner_q;
  logic          [  LumaGroups-1:0]                  capture_avail_left_q;
  logic          [  LumaGroups-1:0]                  capture_avail_top_q;
  logic                                              capture_avail_corner_q;
  dy_mode_t                                          capture_mode_a_q;
  dy_mode_t                                          capture_mode_b_q;

  // Substitution stage
  dy_sample_t    [   NumLevels-1:0][   LumaSpan-1:0] substituted_left;
  dy_sample_t    [   NumLevels-1:0][   LumaSpan-1:0] substituted_top;
  dy_sample_t    [   NumLevels-1:0]                  substituted_corner;
  dy_sample_t    [             1:0][ ChromaSpan-1:0] chroma_substituted_left;
  dy_sample_t    [             1:0][ ChromaSpan-1:0] chroma_substituted_top;
  dy_sample_t    [             1:0]                  chroma_substituted_corner;
  logic          [ChromaGroups-1:0]                  chroma_span;
  dy_mode_t      [             2:0]                  mpm;
  dy_cand_list_t [   NumLevels-1:0]                  level_cand;

  logic                                              reference_valid_q;
  dy_tile_t                                          reference_tile_q;
  dy_level_t                                         reference_level_q;
  logic                                              reference_chroma_q;
  dy_sample_t    [   NumLevels-1:0][   LumaSpan-1:0] reference_left_q;
  dy_sample_t    [   NumLevels-1:0][   LumaSpan-1:0] reference_top_q;
  dy_sample_t    [   NumLevels-1:0]                  reference_corner_q;
  dy_mode_t      [             2:0]                  reference_mpm_q;

  // Filter stage
  dy_sample_t    [   NumLevels-1:1][   LumaSpan-1:0] smoothed_left;
  dy_sample_t    [   NumLevels-1:1][   LumaSpan-1:0] smoothed_top;
  dy_sample_t    [   NumLevels-1:1]                  smoothed_corner;
  logic          [    NumTiles-1:0][NumRefSlots-1:0] slot_we;
  dy_cand_list_t [    NumTiles-1:0][  NumLevels-1:0] slot_cand_q;
  dy_ref_set_t   [    NumTiles-1:0][NumRefSlots-1:0] slot_set;
  dy_ref_set_t   [ NumRefSlots-1:0]                  fresh_set;
  dy_ref_set_t                                       ref_q;

  // ===========================================================================
  // Most probable modes
  // ===========================================================================

  function automatic logic [2:0][5:0] make_mpm(dy_mode_t mode_a, dy_mode_t mode_b);
    dy_mode_t [2:0] most_probable;
    if (mode_a == mode_b) begin
      if (mode_a < 2) begin
        most_probable = {ModeVer, ModeDc, ModePlanar};
      end else begin
        most_probable[0] = mode_a;
        most_probable[1] = 6'd2 + {1'b0, 5'(mode_a + 6'd29)};
        most_probable[2] = 6'd2 + {1'b0, 5'(mode_a - 6'd1)};
      end
    end else begin
      most_probable[0] = mode_a;
      most_probable[1] = mode_b;
      if (mode_a != ModePlanar && mode_b != ModePlanar) begin
        most_probable[2] = ModePlanar;
      end else if (mode_a != ModeDc && mode_b != ModeDc) begin
        most_probable[2] = ModeDc;
      end else begin
        most_probable[2] = ModeVer;
      end
    end
    return most_probable;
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

  // The pruner answers in the reference stage. A 4x4 PU takes the modes of
  // its 8x8 block.
  assign prune_valid_o   = open_fire_i && !open_i.chroma;
  assign prune_rd_o.tile = open_i.tile;
  assign prune_rd_o.x4   = open_i.x4;
  assign prune_rd_o.y4   = open_i.y4;

  for (genvar l = 0; l < NumLevels; l++) begin : g_cand
    dy_nbr_cand u_cand (
        .mpm_i  (reference_mpm_q),
        .prune_i(prune_rsp_i.blk[(l==0)?0 : l-1]),
        .cand_o (level_cand[l])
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

      dy_ref_line_t raw;
      dy_ref_line_t filtered;

      dy_nbr_slot #(
          .Span(Span)
      ) u_raw (
          .clk_i   (clk_i),
          .we_i    (slot_we[t][l]),
          .left_i  (reference_left_q[l][Span-1:0]),
          .corner_i(reference_corner_q[l]),
          .top_i   (reference_top_q[l][Span-1:0]),
          .line_o  (raw)
      );

      if (l == 0) begin : g_unfiltered
        assign filtered = raw;
      end else begin : g_filtered
        dy_nbr_slot #(
            .Span(Span)
        ) u_filtered (
            .clk_i   (clk_i),
            .we_i    (slot_we[t][l]),
            .left_i  (smoothed_left[l][Span-1:0]),
            .corner_i(smoothed_corner[l]),
            .top_i   (smoothed_top[l][Span-1:0]),
            .line_o  (filtered)
        );
      end

      always_ff @(posedge clk_i) begin
        if (slot_we[t][l]) begin
          slot_cand_q[t][l] <= level_cand[l];
        end
      end

      assign slot_set[t][l].raw      = raw;
      assign slot_set[t][l].filtered = filtered;
      assign slot_set[t][l].cand     = slot_cand_q[t][l];
      assign cand_num_o[t][l]        = slot_we[t][l] ? level_cand[l].num : slot_cand_q[t][l].num;
    end

    for (genvar p = 0; p < 2; p++) begin : g_chroma
      dy_ref_line_t raw;

      dy_nbr_slot #(
          .Span(ChromaSpan)
      ) u_raw (
          .clk_i   (clk_i),
          .we_i    (slot_we[t][SlotCb+p]),
          .left_i  (reference_left_q[Level16+p][ChromaSpan-1:0]),
          .corner_i(reference_corner_q[Level16+p]),
          .top_i   (reference_top_q[Level16+p][ChromaSpan-1:0]),
          .line_o  (raw)
      );

      assign slot_set[t][SlotCb+p].raw      = raw;
      assign slot_set[t][SlotCb+p].filtered = raw;
      assign slot_set[t][SlotCb+p].cand     = '0;
    end
  end

  // Done leaves one cycle ahead of the slot write. A pass started on it
  // reads its slot in the write cycle at the earliest, which the read port
  // forwards.
  for (genvar t = 0; t < NumTiles; t++) begin : g_done
    assign open_done_o[t] = capture_valid_q && (capture_tile_q == dy_tile_t'(t));
  end

  // ===========================================================================
  // Reference read port
  // ===========================================================================

  // Sets as they are written, entries past 2N zero as in the slots
  function automatic dy_ref_line_t line_of(dy_sample_t [LumaSpan-1:0] left, dy_sample_t corner,
                                           dy_sample_t [LumaSpan-1:0] top, int unsigned span);
    dy_ref_line_t line;
    line        = '0;
    line.corner = corner;
    for (int i = 0; i < LumaSpan; i++) begin
      if (i < span) begin
        line.left[i] = left[i];
        line.top[i]  = top[i];
      end
    end
    return line;
  endfunction

  for (genvar l = 0; l < NumLevels; l++) begin : g_fresh
    localparam int unsigned Span = 8 << l;

    assign fresh_set[l].raw = line_of(
        reference_left_q[l], reference_corner_q[l], reference_top_q[l], Span
    );
    assign fresh_set[l].cand = level_cand[l];
    if (l == 0) begin : g_unfiltered
      assign fresh_set[l].filtered = fresh_set[l].raw;
    end else begin : g_filtered
      assign fresh_set[l].filtered = line_of(
          smoothed_left[l], smoothed_corner[l], smoothed_top[l], Span
      );
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_fresh_c
    assign fresh_set[SlotCb+p].raw = line_of(
        reference_left_q[Level16+p], reference_corner_q[Level16+p], reference_top_q[Level16+p],
        ChromaSpan
    );
    assign fresh_set[SlotCb+p].filtered = fresh_set[SlotCb+p].raw;
    assign fresh_set[SlotCb+p].cand = '0;
  end

  // A read of a slot in its write cycle takes the new set
  always_ff @(posedge clk_i) begin
    if (ref_req_valid_i) begin
      if (slot_we[ref_req_i.tile][ref_req_i.slot]) begin
        ref_q <= fresh_set[ref_req_i.slot];
      end else begin
        ref_q <= slot_set[ref_req_i.tile][ref_req_i.slot];
      end
    end
  end

  assign ref_rsp_o = ref_q;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_ref_slot : assert property (ref_req_valid_i |-> ref_req_i.slot < 3'(NumRefSlots));

  // No slot is read in its open_done cycle, one cycle before it is written
  logic read_early;

  assign read_early = ref_req_valid_i && capture_valid_q && (ref_req_i.tile == capture_tile_q)
                   && (capture_chroma_q ? (ref_req_i.slot >= 3'(SlotCb))
                                        : (ref_req_i.slot <= 3'(capture_level_q)));

  a_ref_after_done : assert property (!read_early);

  // The substitution relies on availability being a prefix on each side
  a_left_prefix : assert property (capture_valid_q
                                   |-> (capture_avail_left_q
                                        & (capture_avail_left_q + 1'b1)) == '0);
  a_top_prefix  : assert property (capture_valid_q
                                   |-> (capture_avail_top_q
                                        & (capture_avail_top_q + 1'b1)) == '0);
  // verilog_format: on
`endif

endmodule
