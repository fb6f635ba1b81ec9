// Regression sums of one gate and the results of mode 1

  // integer square root, floor
  function automatic wide_t isqrt_wide(wide_t value);
    wide_t root;
    wide_t trial;
    int top;
    root = '0;
    if (value == 0) return '0;
    top = msb(value) / 2 + 1;
    for (int i = top; i >= 0; i--) begin
      trial = root | (wide_t'(1) << i);
      if (trial * trial <= value) root = trial;
    end
    return root;
  endfunction

  // correctly rounded binary64 of sqrt(num / den), nearest with ties to even
  function automatic bit [63:0] sqrt_rational_to_binary64(wide_t num, wide_t den);
    int k;
    int drop;
    int exponent;
    wide_t scaled;
    wide_t remainder;
    wide_t root;
    wide_t low;
    wide_t half;
    wide_t mantissa;
    bit sticky;

    if (den == 0) begin
      $error("kt_ref_lsq: square root of a rational with zero denominator");
      return BINARY64_NAN;
    end
    if (num == 0) return '0;

    // Scale by an even power of two so that the integer root has 55 or 56
    // bits: two beyond the mantissa, and a sticky bit from both remainders.
    k = (110 - (msb(num) - msb(den)) + 1) / 2;
    if (k >= 0) begin
      scaled = (num << (2 * k)) / den;
      remainder = (num << (2 * k)) % den;
    end else begin
      scaled = num / (den << (-2 * k));
      remainder = num % (den << (-2 * k));
    end
    root = isqrt_wide(scaled);
    sticky = remainder != 0 || root * root != scaled;

    drop = msb(root) + 1 - 53;
    low = root & ((wide_t'(1) << drop) - 1);
    half = wide_t'(1) << (drop - 1);
    mantissa = root >> drop;
    if (low > half || (low == half && (sticky || mantissa[0]))) mantissa += 1;
    exponent = 52 + drop - k;
    if (mantissa == (wide_t'(1) << 53)) begin
      mantissa >>= 1;
      exponent++;
    end
    if (exponent > BINARY64_BIAS || exponent < 1 - BINARY64_BIAS) begin
      $error("kt_ref_lsq: square root outside the normal binary64 range");
      return BINARY64_NAN;
    end
    return {1'b0, 11'(exponent + BINARY64_BIAS), mantissa[51:0]};
  endfunction

  // n / d as binary64, +0.0 for n = 0 and +Inf for n > 0 and d = 0
  function automatic bit [63:0] quotient_binary64(wide_t num, wide_t den);
    if (num == 0) return '0;
    if (den == 0) return BINARY64_INF;
    return rational_to_binary64(num, den);
  endfunction

  // mode 1 fields of a result, computed from the exact sums
  typedef struct {
    bit [63:0] value0;
    bit [63:0] value1;
    bit [63:0] deviation;
    bit [63:0] residual;
    bit saturated;
    bit degenerate;
  } lsq_result_t;

  class kt_ref_lsq;
    bit [47:0] count0;
    bit [63:0] ts0;
    wide_t n;
    wide_t sx;
    wide_t st;
    wide_t sxx;
    wide_t sxt;
    wide_t stt;
    int unsigned wide_samples;

    // The sums widths hold for x below 2^39 and t below 2^53.
    localparam int X_W = 39;
    localparam int T_W = 53;

    function void open(bit [47:0] count, bit [63:0] ts);
      count0 = count;
      ts0 = ts;
      n = '0;
      sx = '0;
      st = '0;
      sxx = '0;
      sxt = '0;
      stt = '0;
      wide_samples = 0;
      add(count, ts);
    endfunction

    // x and t relative to the gate's first stamp, modulo 2^39 and 2^53
    function void add(bit [47:0] count, bit [63:0] ts);
      bit [47:0] x;
      bit [63:0] t;
      x = count - count0;
      t = ts - ts0;
      if (x >= (48'd1 << X_W) || t >= (64'd1 << T_W)) wide_samples++;
      x &= (48'd1 << X_W) - 1;
      t &= (64'd1 << T_W) - 1;
      n += 1;
      sx += wide_t'(x);
      st += wide_t'(t);
      sxx += wide_t'(x) * wide_t'(x);
      sxt += wide_t'(x) * wide_t'(t);
      stt += wide_t'(t) * wide_t'(t);
    endfunction

    // Dxx, Dxt and Dtt with their signs; Dxx and Dtt are never negative
    function void moments(output wide_t dxx, output bit dxt_negative, output wide_t dxt, output wide_t dtt);
      dxx = n * sxx - sx * sx;
      signed_difference(n * sxt, sx * st, dxt_negative, dxt);
      dtt = n * stt - st * st;
    endfunction

    function lsq_result_t result(bit [31:0] ftb, bit [63:0] nominal);
      lsq_result_t out;
      wide_t dxx;
      wide_t dxt;
      wide_t dtt;
      wide_t scale;
      wide_t nominal_dxt;
      wide_t magnitude;
      wide_t spread;
      bit dxt_negative;
      bit negative;

      out = '{default: '0};
      moments(dxx, dxt_negative, dxt, dtt);

      // Stamps rise and counts never fall, so Dxt cannot be negative. The
      // model reports it instead of guessing a result.
      if (dxt_negative) begin
        out.degenerate = 1'b1;
        return out;
      end

      // f = X / Y with X = F 2^16 Dxx and Y = Dxt; a zero operand gives +0.0
      // or +Inf, and the deviation -2^48 or the high saturation
      scale = wide_t'(ftb) << 16;
      out.value0 = quotient_binary64(scale * dxx, dxt);
      out.value1 = quotient_binary64(dxt, scale * dxx);
      nominal_dxt = wide_t'(nominal) * dxt;
      if (dxx == 0) begin
        out.deviation = 64'hFFFF_0000_0000_0000;
      end else if (dxt == 0) begin
        out.deviation = 64'h7FFF_FFFF_FFFF_FFFF;
        out.saturated = 1'b1;
      end else begin
        signed_difference((scale << 16) * dxx, nominal_dxt, negative, magnitude);
        out.deviation = fixed_round_saturate(negative, magnitude << 48, nominal_dxt, out.saturated);
      end

      spread = dtt * dxx - dxt * dxt;
      if (spread == 0) out.residual = '0;
      else if (dxx == 0) out.residual = BINARY64_INF;
      else out.residual = sqrt_rational_to_binary64(spread, n * n * dxx);
      return out;
    endfunction
  endclass
