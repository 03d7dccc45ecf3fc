// =============================================================================
// dy_rdo_fast_xform.sv : one 4-point pass over a whole 4x4 block
// =============================================================================

module dy_rdo_fast_xform
  import dy_pkg::*;
  import dy_rdo_pkg::*;
#(
    parameter bit          Inverse  = 1'b0,
    parameter bit          Vertical = 1'b0,
    parameter bit          Negate   = 1'b0,
    parameter int unsigned InWidth  = 16,
    parameter int unsigned AddWidth = 1,
    parameter int unsigned OutWidth = 16,
    parameter int unsigned Shift    = 1,
    parameter int unsigned Round    = 0,
    parameter bit          Clip     = 1'b0
) (
    input logic clk_i,

    input logic                             dst_i,
    input logic [BlkSize-1:0][ InWidth-1:0] x_i,
    input logic [BlkSize-1:0][AddWidth-1:0] add_i,

    output logic [BlkSize-1:0][OutWidth-1:0] y_o
);

  localparam int unsigned AccWidth = ((InWidth + 9 > AddWidth + 1) ? InWidth + 9 : AddWidth + 1) + 1;
  localparam int unsigned Digits = 8;

  // ===========================================================================
  // Matrix entries as signed digits
  // ===========================================================================

  // Entry of the DCT (kind 0) or DST (kind 1) that input in gives output out
  function automatic int weight(input int kind, input int out, input int in);
    int freq;
    int sample;
    freq   = Inverse ? in : out;
    sample = Inverse ? out : in;
    return (kind == 1) ? int'(DstMatrix[freq][sample]) : int'(DctMatrix[8*freq][sample]);
  endfunction

  // Positions of the +1 (negative = 0) or -1 digits of the canonical form
  function automatic logic [Digits-1:0] digit_mask(input int value, input bit negative);
    logic [Digits-1:0] mask;
    int                magnitude;
    int                digit;
    bit                flip;
    mask      = '0;
    flip      = (value < 0) ^ Negate;
    magnitude = (value < 0) ? -value : value;
    for (int pos = 0; pos < Digits; pos++) begin
      digit = 0;
      if (magnitude % 2 != 0) begin
        digit     = 2 - (magnitude % 4);
        magnitude = magnitude - digit;
      end
      magnitude = magnitude / 2;
      if (digit != 0 && ((digit < 0) != flip) == negative) begin
        mask[pos] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Raster index of input in for the output line of out
  function automatic int input_index(input int out, input int in);
    return Vertical ? in * 4 + out % 4 : (out / 4) * 4 + in;
  endfunction

  // Terms of one output, in input order. A term is coded as
  // in * 32 + position * 2 + negative, and -1 past the end of the list.
  function automatic int term_code(input int kind, input int point, input int term);
    logic [Digits-1:0] mask;
    int                index;
    int                code;
    index = 0;
    code  = -1;
    for (int in = 0; in < 4; in++) begin
      for (int negative = 0; negative < 2; negative++) begin
        mask = digit_mask(weight(kind, point, in), negative[0]);
        for (int pos = 0; pos < Digits; pos++) begin
          if (mask[pos] && index == term) begin
            code = in * 32 + pos * 2 + negative;
          end
          index += int'(mask[pos]);
        end
      end
    end
    return code;
  endfunction

  function automatic int term_count(input int kind, input int point, input bit negative_only);
    int count;
    int code;
    count = 0;
    for (int term = 0; term < 4 * Digits; term++) begin
      code = term_code(kind, point, term);
      if (code >= 0 && (!negative_only || code % 2 == 1)) begin
        count++;
      end
    end
    return count;
  endfunction

  // ===========================================================================
  // Shift-and-add sums
  // ===========================================================================

  // Every output is one adder tree of shifted inputs, so the stage holds a
  // single carry-propagate adder. A butterfly would put a second one ahead.
  // Term k of the DCT and term k of the DST share one tree input, selected
  // by dst_i. A negative term enters inverted, and the ones that complete
  // the negations join the rounding constant.
  for (genvar out = 0; out < BlkSize; out++) begin : gen_out
    localparam int unsigned Point = Vertical ? out / 4 : out % 4;
    localparam int DctTerms = term_count(0, Point, 1'b0);
    localparam int DstTerms = term_count(1, Point, 1'b0);
    localparam int Slots = (DctTerms > DstTerms) ? DctTerms : DstTerms;
    localparam int DctNegative = term_count(0, Point, 1'b1);
    localparam int DstNegative = term_count(1, Point, 1'b1);

    logic        [   Slots-1:0][AccWidth-1:0] term;
    logic signed [AccWidth-1:0]               sum;
    // An unclipped pass keeps only the low bits of its shifted sum
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [AccWidth-1:0]               shifted;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
      localparam int DctCode = term_code(0, Point, slot);
      localparam int DstCode = term_code(1, Point, slot);

      logic [AccWidth-1:0] dct_term;
      logic [AccWidth-1:0] dst_term;

      if (DctCode >= 0) begin : gen_dct
        assign dct_term = (AccWidth'($signed(
            x_i[input_index(out, DctCode/32)]
        )) << ((DctCode % 32) / 2)) ^ {AccWidth{DctCode % 2 == 1}};
      end else begin : gen_dct_none
        assign dct_term = '0;
      end

      if (DstCode >= 0) begin : gen_dst
        assign dst_term = (AccWidth'($signed(
            x_i[input_index(out, DstCode/32)]
        )) << ((DstCode % 32) / 2)) ^ {AccWidth{DstCode % 2 == 1}};
      end else begin : gen_dst_none
        assign dst_term = '0;
      end

      assign term[slot] = dst_i ? dst_term : dct_term;
    end

    always_comb begin
      sum = AccWidth'($signed(add_i[out])) + AccWidth'(Round) +
          (dst_i ? AccWidth'(DstNegative) : AccWidth'(DctNegative));
      for (int slot = 0; slot < Slots; slot++) begin
        sum = sum + $signed(term[slot]);
      end
    end

    assign shifted = sum >>> Shift;

    // Clip by the bits above bit 15, so that no comparator follows the sum
    if (Clip) begin : gen_clip
      logic above;
      logic below;

      assign above = !shifted[AccWidth-1] && (|shifted[AccWidth-2:15]);
      assign below = shifted[AccWidth-1] && !(&shifted[AccWidth-2:15]);

      always_ff @(posedge clk_i) begin
        if (above) begin
          y_o[out] <= OutWidth'(32767);
        end else if (below) begin
          y_o[out] <= OutWidth'(-32768);
        end else begin
          y_o[out] <= shifted[OutWidth-1:0];
        end
      end
    end else begin : gen_plain
      always_ff @(posedge clk_i) begin
        y_o[out] <= shifted[OutWidth-1:0];
      end
    end
  end

  if (Clip && OutWidth < 16) begin : gen_clip_check
    $error("dy_rdo_fast_xform: a clipped pass needs 16 output bits");
  end
  if (OutWidth > AccWidth) begin : gen_width_check
    $error("dy_rdo_fast_xform: output wider than the sum");
  end

endmodule
