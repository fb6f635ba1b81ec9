// Exact wide-integer arithmetic and binary64 rounding for the reference model
package kt_ref_arith_pkg;

  localparam int unsigned WIDE_W = 2048;
  typedef bit [WIDE_W-1:0] wide_t;

  localparam bit [63:0] BINARY64_INF = 64'h7FF0_0000_0000_0000;
  localparam bit [63:0] BINARY64_NAN = 64'h7FF8_0000_0000_0000;
  localparam int BINARY64_MANT_W = 52;
  localparam int BINARY64_BIAS = 1023;
  localparam int BINARY64_SUBNORMAL_SHIFT = 1074;

  // highest set bit, -1 for zero
  function automatic int msb(wide_t value);
    for (int i = WIDE_W - 1; i >= 0; i--) begin
      if (value[i]) return i;
    end
    return -1;
  endfunction

  function automatic int popcount256(bit [255:0] value);
    int count = 0;
    for (int i = 0; i < 256; i++) count += int'(value[i]);
    return count;
  endfunction

  function automatic bit [31:0] gray_to_binary32(bit [31:0] gray);
    bit [31:0] binary;
    binary[31] = gray[31];
    for (int i = 30; i >= 0; i--) binary[i] = binary[i+1] ^ gray[i];
    return binary;
  endfunction

  // Every caller keeps its operands well inside WIDE_W. A shift that would
  // leave the range is raised with $error, so a too-small WIDE_W fails the
  // test instead of wrapping silently.
  function automatic bit fits(wide_t value, int shift);
    if (value == 0) return 1'b1;
    return msb(value) + shift < int'(WIDE_W) - 2;
  endfunction

  // round to nearest, ties to even, of num / den
  function automatic wide_t div_nearest_even(wide_t num, wide_t den);
    wide_t quotient;
    wide_t remainder;
    if (den == 0) begin
      $error("kt_ref_arith: division by zero");
      return '0;
    end
    if (!fits(den, 1)) begin
      $error("kt_ref_arith: divisor beyond %0d bits", WIDE_W);
      return '0;
    end
    quotient  = num / den;
    remainder = num % den;
    if ((remainder << 1) > den || ((remainder << 1) == den && quotient[0])) quotient += 1;
    return quotient;
  endfunction

  // num * 2^shift / den truncated, with its remainder; a negative shift scales den
  function automatic void scaled_divide(input wide_t num, input wide_t den, input int shift,
                                        output wide_t quotient, output wide_t remainder,
                                        output wide_t divisor);
    wide_t dividend;
    if (shift >= 0) begin
      if (!fits(num, shift)) $error("kt_ref_arith: numerator shift %0d beyond %0d bits", shift, WIDE_W);
      dividend = num << shift;
      divisor  = den;
    end else begin
      if (!fits(den, -shift)) $error("kt_ref_arith: divisor shift %0d beyond %0d bits", -shift, WIDE_W);
      dividend = num;
      divisor  = den << (-shift);
    end
    quotient  = dividend / divisor;
    remainder = dividend % divisor;
  endfunction

  // correctly rounded binary64 of the non-negative rational num / den
  function automatic bit [63:0] rational_to_binary64(wide_t num, wide_t den);
    int shift;
    int exponent;
    bit subnormal;
    wide_t quotient;
    wide_t remainder;
    wide_t divisor;
    wide_t hidden;
    wide_t limit;

    if (den == 0) begin
      $error("kt_ref_arith: binary64 of a rational with zero denominator");
      return BINARY64_NAN;
    end
    if (num == 0) return '0;

    // scale so the quotient has exactly 53 bits
    hidden = wide_t'(1) << BINARY64_MANT_W;
    limit  = hidden << 1;
    shift  = BINARY64_MANT_W - (msb(num) - msb(den));
    scaled_divide(num, den, shift, quotient, remainder, divisor);
    if (quotient < hidden) begin
      shift++;
      scaled_divide(num, den, shift, quotient, remainder, divisor);
    end

    // below the normal range the quantum stays at 2^-1074
    exponent  = BINARY64_MANT_W - shift;
    subnormal = exponent < 1 - BINARY64_BIAS;
    if (subnormal) begin
      shift = BINARY64_SUBNORMAL_SHIFT;
      scaled_divide(num, den, shift, quotient, remainder, divisor);
    end

    // round half to even
    if ((remainder << 1) > divisor || ((remainder << 1) == divisor && quotient[0])) quotient += 1;

    // A subnormal that rounds up to 2^52 encodes as the smallest normal
    // number without further work, because the fields line up.
    if (subnormal) return quotient[63:0];

    if (quotient == limit) begin
      quotient = hidden;
      exponent++;
    end
    if (exponent > BINARY64_BIAS) return BINARY64_INF;
    return {1'b0, 11'(exponent + BINARY64_BIAS), quotient[BINARY64_MANT_W-1:0]};
  endfunction

  // signed fixed point: round(num / den) to nearest even, saturated to 64 bits
  function automatic bit [63:0] fixed_round_saturate(bit negative, wide_t magnitude, wide_t den,
                                                     output bit saturated);
    wide_t rounded;
    wide_t max_positive;
    max_positive = (wide_t'(1) << 63) - 1;
    rounded = div_nearest_even(magnitude, den);
    saturated = 1'b0;
    if (!negative && rounded > max_positive) begin
      saturated = 1'b1;
      return 64'h7FFF_FFFF_FFFF_FFFF;
    end
    if (negative && rounded > max_positive + 1) begin
      saturated = 1'b1;
      return 64'h8000_0000_0000_0000;
    end
    return negative ? -rounded[63:0] : rounded[63:0];
  endfunction

  // wide signed difference a - b as sign and magnitude
  function automatic void signed_difference(input wide_t a, input wide_t b, output bit negative,
                                            output wide_t magnitude);
    negative  = b > a;
    magnitude = negative ? b - a : a - b;
  endfunction

endpackage
