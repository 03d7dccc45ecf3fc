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
    if (kind == 1) begin
      return int'(DstMatrix[freq][sample]);
    end
    return int'(DctMatrix[8*freq][sample]);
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

  // ===========================================================================
  // Shift-and-add sums, both matrices
  // ===========================================================================

  // Every output is one adder tree of shifted inputs, so the stage holds a
  // single carry-propagate adder. A butterfly would put a second one ahead.
  for (genvar out = 0; out < BlkSize; out++) begin : gen_out
    localparam int unsigned Point = Vertical ? out / 4 : out % 4;

    logic signed [AccWidth-1:0] shifted;

    for (genvar kind = 0; kind < 2; kind++) begin : gen_kind
      localparam logic [3:0][Digits-1:0] Plus = '{
          digit_mask(weight(kind, Point, 3), 1'b0),
          digit_mask(weight(kind, Point, 2), 1'b0),
          digit_mask(weight(kind, Point, 1), 1'b0),
          digit_mask(weight(kind, Point, 0), 1'b0)
      };
      localparam logic [3:0][Digits-1:0] Minus = '{
          digit_mask(weight(kind, Point, 3), 1'b1),
          digit_mask(weight(kind, Point, 2), 1'b1),
          digit_mask(weight(kind, Point, 1), 1'b1),
          digit_mask(weight(kind, Point, 0), 1'b1)
      };

      logic signed [AccWidth-1:0] sum;

      always_comb begin
        sum = AccWidth'($signed(add_i[out])) + AccWidth'(Round);
        for (int in = 0; in < 4; in++) begin
          for (int pos = 0; pos < Digits; pos++) begin
            if (Plus[in][pos]) begin
              sum = sum + (AccWidth'($signed(x_i[input_index(out, in)])) <<< pos);
            end
            if (Minus[in][pos]) begin
              sum = sum - (AccWidth'($signed(x_i[input_index(out, in)])) <<< pos);
            end
          end
        end
      end
    end

    assign shifted = (dst_i ? gen_kind[1].sum : gen_kind[0].sum) >>> Shift;

    always_ff @(posedge clk_i) begin
      if (Clip && shifted > AccWidth'(32767)) begin
        y_o[out] <= OutWidth'(32767);
      end else if (Clip && shifted < -AccWidth'(32768)) begin
        y_o[out] <= OutWidth'(-32768);
      end else begin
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
