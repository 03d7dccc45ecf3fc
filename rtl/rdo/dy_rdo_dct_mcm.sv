// =============================================================================
// dy_rdo_dct_mcm.sv : shift-and-add products of one sample
// =============================================================================

module dy_rdo_dct_mcm #(
    parameter  int unsigned                  InWidth  = 16,
    parameter  int unsigned                  Count    = 1,
    parameter  logic        [Count-1:0][6:0] Consts   = '0,
    localparam int unsigned                  OutWidth = InWidth + 7
) (
    input logic clk_i,

    input  logic signed [InWidth-1:0]               x_i,
    output logic        [  Count-1:0][OutWidth-1:0] product_o
);

  localparam int unsigned SumWidth = InWidth + 9;
  localparam int unsigned MaxDigits = 4;
  localparam int unsigned MaxSpan = 7;

  // ===========================================================================
  // Canonical signed digits
  // ===========================================================================

  // Each constant is an odd fundamental times a power of two, and equal
  // fundamentals are built once
  function automatic int trailing_zeros(input int value);
    int count;
    count = 0;
    while (value != 0 && value % 2 == 0) begin
      value = value / 2;
      count++;
    end
    return count;
  endfunction

  function automatic int first_use(input int index);
    int first;
    first = index;
    for (int other = index - 1; other >= 0; other--) begin
      if ((int'(Consts[other]) >> trailing_zeros(
              int'(Consts[other])
          )) == (int'(Consts[index]) >> trailing_zeros(
              int'(Consts[index])
          ))) begin
        first = other;
      end
    end
    return first;
  endfunction

  function automatic int digit_count(input int value);
    int count;
    count = 0;
    while (value != 0) begin
      if (value % 2 != 0) begin
        value = value - (2 - (value % 4));
        count++;
      end
      value = value / 2;
    end
    return count;
  endfunction

  // Position of nonzero digit number index, counted from the least significant
  function automatic int digit_position(input int value, input int index);
    int count;
    int position;
    int result;
    count    = 0;
    position = 0;
    result   = 0;
    while (value != 0) begin
      if (value % 2 != 0) begin
        if (count == index) begin
          result = position;
        end
        value = value - (2 - (value % 4));
        count++;
      end
      value = value / 2;
      position++;
    end
    return result;
  endfunction

  function automatic bit digit_negative(input int value, input int index);
    int count;
    bit result;
    count  = 0;
    result = 1'b0;
    while (value != 0) begin
      if (value % 2 != 0) begin
        if (count == index) begin
          result = (value % 4) == 3;
        end
        value = value - (2 - (value % 4));
        count++;
      end
      value = value / 2;
    end
    return result;
  endfunction

  // The top two digits of a fundamental form its lead pair and the lower one
  // or two its tail. A pair is a basic term (2**span +/- 1) * x, shifted.
  function automatic bit lead_uses(input int value, input int span, input bit negative);
    int odd;
    int top;
    int next;
    bit uses;
    odd  = value >> trailing_zeros(value);
    uses = 1'b0;
    if (digit_count(odd) >= 2) begin
      top  = digit_position(odd, digit_count(odd) - 1);
      next = digit_position(odd, digit_count(odd) - 2);
      uses = top - next == span && digit_negative(odd, digit_count(odd) - 2) == negative;
    end
    return uses;
  endfunction

  function automatic bit tail_uses(input int value, input int span, input bit negative);
    int odd;
    bit differ;
    bit uses;
    odd  = value >> trailing_zeros(value);
    uses = 1'b0;
    if (digit_count(odd) == 4) begin
      differ = digit_negative(odd, 1) != digit_negative(odd, 0);
      uses   = digit_position(odd, 1) - digit_position(odd, 0) == span && differ == negative;
    end
    return uses;
  endfunction

  function automatic bit basic_needed(input int span, input bit negative);
    int value;
    bit used;
    bit needed;
    needed = 1'b0;
    for (int index = 0; index < Count; index++) begin
      value  = int'(Consts[index]);
      used   = lead_uses(value, span, negative) || tail_uses(value, span, negative);
      needed = needed || (value != 0 && used);
    end
    return needed;
  endfunction

  // ===========================================================================
  // Basic terms, shared by every fundamental
  // ===========================================================================

  logic signed [InWidth-1:0] sample_q;
  logic signed [SumWidth-1:0] basic[MaxSpan+1][2];

  always_ff @(posedge clk_i) begin
    sample_q <= x_i;
  end

  for (genvar span = 0; span <= MaxSpan; span++) begin : gen_span
    for (genvar negative = 0; negative < 2; negative++) begin : gen_sign
      localparam int unsigned Width = InWidth + span + 1;

      if (span > 0 && basic_needed(span, negative[0])) begin : gen_basic
        logic signed [Width-1:0] basic_q;
        logic signed [Width-1:0] sample;

        assign sample = Width'(x_i);

        always_ff @(posedge clk_i) begin
          if (negative != 0) begin
            basic_q <= (sample <<< span) - sample;
          end else begin
            basic_q <= (sample <<< span) + sample;
          end
        end

        assign basic[span][negative] = SumWidth'(basic_q);
      end else begin : gen_none
        assign basic[span][negative] = '0;
      end
    end
  end

  // ===========================================================================
  // Fundamentals
  // ===========================================================================

  logic signed [OutWidth-1:0] fundamental[Count];

  for (genvar index = 0; index < Count; index++) begin : gen_const
    localparam int Value = int'(Consts[index]);
    localparam int Shift = trailing_zeros(Value);
    localparam int Fundamental = Value >> Shift;
    localparam int First = first_use(index);
    localparam int Digits = digit_count(Fundamental);

    if (Value == 0) begin : gen_zero
      assign fundamental[index] = '0;
      assign product_o[index]   = '0;

    end else if (First != index) begin : gen_shared
      assign fundamental[index] = '0;
      assign product_o[index]   = fundamental[First] <<< Shift;

    end else begin : gen_build
      localparam int TopPos = digit_position(Fundamental, Digits - 1);
      localparam int NextPos = (Digits >= 2) ? digit_position(Fundamental, Digits - 2) : 0;
      localparam bit NextNeg = (Digits >= 2) ? digit_negative(Fundamental, Digits - 2) : 1'b0;
      localparam int LowTopPos = (Digits >= 3) ? digit_position(Fundamental, Digits - 3) : 0;
      localparam bit LowTopNeg = (Digits >= 3) ? digit_negative(Fundamental, Digits - 3) : 1'b0;
      localparam int LowPos = (Digits == 4) ? digit_position(Fundamental, 0) : 0;
      localparam bit LowNeg = (Digits == 4) ? digit_negative(Fundamental, 0) : 1'b0;

      logic signed [SumWidth-1:0] lead;
      logic signed [SumWidth-1:0] tail;
      logic signed [OutWidth-1:0] fundamental_q;

      if (Digits == 1) begin : gen_one
        assign lead = SumWidth'(sample_q);
      end else begin : gen_lead
        assign lead = basic[TopPos-NextPos][NextNeg] <<< NextPos;
      end

      if (Digits == 4) begin : gen_pair
        assign tail = basic[LowTopPos-LowPos][LowTopNeg!=LowNeg] <<< LowPos;
      end else begin : gen_single
        assign tail = SumWidth'(sample_q) <<< LowTopPos;
      end

      always_ff @(posedge clk_i) begin
        if (Digits <= 2) begin
          fundamental_q <= OutWidth'(lead);
        end else if (LowTopNeg) begin
          fundamental_q <= OutWidth'(lead - tail);
        end else begin
          fundamental_q <= OutWidth'(lead + tail);
        end
      end

      assign fundamental[index] = fundamental_q;
      assign product_o[index]   = fundamental[index] <<< Shift;

      if (Digits > MaxDigits || TopPos > MaxSpan) begin : gen_range
        $error("dy_rdo_dct_mcm: constant %0d is outside 1..127", Value);
      end
    end
  end

endmodule
