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

  localparam int unsigned SumWidth = InWidth + 8;
  localparam int unsigned MaxDigits = 4;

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
    for (int other = 0; other < index; other++) begin
      if ((int'(Consts[other]) >> trailing_zeros(
              int'(Consts[other])
          )) == (int'(Consts[index]) >> trailing_zeros(
              int'(Consts[index])
          ))) begin
        return other;
      end
    end
    return index;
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
    count    = 0;
    position = 0;
    while (value != 0) begin
      if (value % 2 != 0) begin
        if (count == index) begin
          return position;
        end
        value = value - (2 - (value % 4));
        count++;
      end
      value = value / 2;
      position++;
    end
    return 0;
  endfunction

  function automatic bit digit_negative(input int value, input int index);
    int count;
    count = 0;
    while (value != 0) begin
      if (value % 2 != 0) begin
        if (count == index) begin
          return (value % 4) == 3;
        end
        value = value - (2 - (value % 4));
        count++;
      end
      value = value / 2;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Fundamentals in two adder levels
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
      // The top two digits form the leading pair. The lower one or two digits
      // form a second term, kept as a magnitude and subtracted when negative.
      localparam int TopPos = digit_position(Fundamental, Digits - 1);
      localparam int NextPos = (Digits >= 2) ? digit_position(Fundamental, Digits - 2) : 0;
      localparam bit NextNeg = (Digits >= 2) ? digit_negative(Fundamental, Digits - 2) : 1'b0;
      localparam int LowTopPos = (Digits >= 3) ? digit_position(Fundamental, Digits - 3) : 0;
      localparam bit LowTopNeg = (Digits >= 3) ? digit_negative(Fundamental, Digits - 3) : 1'b0;
      localparam int LowPos = (Digits == 4) ? digit_position(Fundamental, 0) : 0;
      localparam bit LowNeg = (Digits == 4) ? digit_negative(Fundamental, 0) : 1'b0;

      logic signed [SumWidth-1:0] lead_q;
      logic signed [OutWidth-1:0] fundamental_q;
      logic signed [SumWidth-1:0] tail_q;
      logic signed [SumWidth-1:0] sample;

      assign sample = SumWidth'(x_i);

      always_ff @(posedge clk_i) begin
        if (Digits == 1) begin
          lead_q <= sample <<< TopPos;
        end else if (NextNeg) begin
          lead_q <= (sample <<< TopPos) - (sample <<< NextPos);
        end else begin
          lead_q <= (sample <<< TopPos) + (sample <<< NextPos);
        end

        if (Digits == 4 && LowTopNeg != LowNeg) begin
          tail_q <= (sample <<< LowTopPos) - (sample <<< LowPos);
        end else if (Digits == 4) begin
          tail_q <= (sample <<< LowTopPos) + (sample <<< LowPos);
        end else begin
          tail_q <= sample <<< LowTopPos;
        end
      end

      always_ff @(posedge clk_i) begin
        if (Digits <= 2) begin
          fundamental_q <= OutWidth'(lead_q);
        end else if (LowTopNeg) begin
          fundamental_q <= OutWidth'(lead_q - tail_q);
        end else begin
          fundamental_q <= OutWidth'(lead_q + tail_q);
        end
      end

      assign fundamental[index] = fundamental_q;
      assign product_o[index]   = fundamental[index] <<< Shift;

      if (Digits > MaxDigits || TopPos > 7) begin : gen_range
        $error("dy_rdo_dct_mcm: constant %0d is outside 1..127", Value);
      end
    end
  end

endmodule
