// Number formats and arithmetic helpers of the condition-number estimator.
package hx_cond_pkg;

  // FORMATS
  localparam int unsigned MantWidth = 18;  // signed mantissas and R0 entries, Q1.16
  localparam int unsigned ExpWidth = 10;  // signed exponents
  localparam int unsigned AccWidth = 48;  // solve accumulators, 24 fraction bits
  localparam int unsigned AccFrac = 24;
  localparam int unsigned PowWidth = 40;  // power method row sums
  localparam int unsigned SquareWidth = 36;  // squared magnitude of a mantissa
  localparam int unsigned SeedWidth = 18;  // reciprocal square root, U1.17
  localparam int unsigned Iterations = 10;
  localparam int unsigned PivotMin = 2;  // pivots at or below are singular
  localparam int unsigned WideWidth = 64;

  typedef logic signed [MantWidth-1:0] mant_t;
  typedef logic signed [ExpWidth-1:0] exp_t;
  typedef logic [SeedWidth-1:0] seed_t;
  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic [SquareWidth-1:0] square_t;
  typedef logic signed [WideWidth-1:0] wide_t;
  typedef logic signed [2*WideWidth-1:0] dwide_t;

  typedef struct packed {
    mant_t im;
    mant_t re;
  } cmant_t;

  typedef struct packed {
    acc_t im;
    acc_t re;
  } cacc_t;

  // LEADING ONE
  function automatic logic [6:0] lead(input logic [WideWidth-1:0] value);
    logic [6:0] position;
    position = '0;
    for (int unsigned b = 0; b < WideWidth; b++) begin
      if (value[b]) begin
        position = 7'(b);
      end
    end
    return position;
  endfunction

  // magnitude for normalisation, the complement of a negative value
  function automatic logic [WideWidth-1:0] mag(input wide_t value);
    return value[WideWidth-1] ? ~value : value;
  endfunction

  // SHIFT AND SATURATE
  // Left shifts past 64 places are held at 64, which saturates any nonzero value.
  function automatic dwide_t shift(input wide_t value, input exp_t amount);
    dwide_t wide;
    wide = {{WideWidth{value[WideWidth-1]}}, value};
    if (amount >= 0) begin
      return wide <<< ((amount > 64) ? 64 : int'(amount));
    end
    return wide >>> ((amount < -127) ? 127 : -int'(amount));
  endfunction

  // Exact while the shifted value fits 64 bits, which the exponent ranges of the solves ensure.
  function automatic wide_t shift_word(input wide_t value, input exp_t amount);
    return (amount >= 0) ? value <<< amount : value >>> -int'(amount);
  endfunction

  function automatic mant_t sat_mant(input dwide_t value);
    if (value > 128'sd131071) begin
      return 18'sd131071;
    end
    if (value < -128'sd131072) begin
      return -18'sd131072;
    end
    return mant_t'(value);
  endfunction

  function automatic acc_t sat_acc(input dwide_t value);
    localparam dwide_t Max = (128'sd1 <<< (AccWidth - 1)) - 1;
    localparam dwide_t Min = -(128'sd1 <<< (AccWidth - 1));
    if (value > Max) begin
      return acc_t'(Max);
    end
    if (value < Min) begin
      return acc_t'(Min);
    end
    return acc_t'(value);
  endfunction

  function automatic mant_t sat_mant_word(input wide_t value);
    return sat_mant(dwide_t'(value));
  endfunction

  function automatic acc_t sat_acc_word(input wide_t value);
    return sat_acc(dwide_t'(value));
  endfunction

  // NORMALISATION
  // Exponent of norm() for the OR of the magnitudes of every part.
  function automatic exp_t norm_exp(input logic [WideWidth-1:0] magnitudes);
    return $signed({3'b000, lead(magnitudes)}) - 10'sd16;
  endfunction

  // The exponent of norm() is never below -16, so a fixed left shift and one right shift cover
  // every case exactly for the values normalised here, which are at most 48 bits wide.
  function automatic mant_t norm_mant(input wide_t value, input exp_t exponent);
    return mant_t'((value <<< 16) >>> (int'(exponent) + 16));
  endfunction

endpackage
