// Results of the paired and counting modes, exact from the gate's integers

  // One result's fields. value1_known and deviation_known mark the fields that
  // the specification fixes exactly for the mode.
  typedef struct {
    bit [63:0] value0;
    bit [63:0] value1;
    bit [63:0] deviation;
    bit [47:0] delta_count;
    bit [63:0] delta_time;
    bit [63:0] open_ts;
    bit [31:0] samples;
    bit saturated;
    bit value1_known;
    bit deviation_known;
  } mode_values_t;

  class kt_ref_modes;

    // deviation of num / den from nom / 2^16, in units of 2^-48
    static function bit [63:0] deviation_of(wide_t num, wide_t den, bit [63:0] nom, output bit saturated);
      wide_t magnitude;
      bit negative;
      wide_t nominal_den = wide_t'(nom) * den;
      signed_difference(num << 16, nominal_den, negative, magnitude);
      return fixed_round_saturate(negative, magnitude << 48, nominal_den, saturated);
    endfunction

    // ratio A/B over one gate of each channel
    static function mode_values_t ratio_values(bit [47:0] dn_a, bit [63:0] dt_a, bit [47:0] dn_b,
                                                  bit [63:0] dt_b, bit [63:0] nom);
      mode_values_t values = '{default: '0};
      wide_t num = wide_t'(dn_a) * wide_t'(dt_b);
      wide_t den = wide_t'(dn_b) * wide_t'(dt_a);
      values.delta_count = dn_a;
      values.delta_time = dt_a;
      if (den == 0) begin
        values.value0 = num == 0 ? BINARY64_NAN : BINARY64_INF;
        return values;
      end
      values.value0 = rational_to_binary64(num, den);
      values.deviation = deviation_of(num, den, nom, values.saturated);
      values.deviation_known = 1'b1;
      return values;
    endfunction

    // gated totalize
    static function mode_values_t total_values(bit [47:0] dn, bit [63:0] dt, bit [31:0] ftb);
      mode_values_t values = '{default: '0};
      values.delta_count = dn;
      values.delta_time = dt;
      values.value0 = rational_to_binary64(wide_t'(dn), wide_t'(1));
      values.value1 = rational_to_binary64(wide_t'(dt), wide_t'(ftb) << 16);
      values.value1_known = 1'b1;
      return values;
    endfunction

    // Time interval A to B. Intervals are in T/65536 and never negative, since a
    // B stamp pairs only at or after ts_A + holdoff. The standard deviation's
    // divisor is not fixed by the specification, so value1 is not exact here.
    static function mode_values_t interval_values(bit [63:0] intervals[$], int unsigned ambiguous,
                                                     bit [31:0] ftb);
      mode_values_t values = '{default: '0};
      wide_t sum = 0;
      bit [63:0] low = '1;
      bit [63:0] high = '0;
      foreach (intervals[i]) begin
        sum += wide_t'(intervals[i]);
        if (intervals[i] < low) low = intervals[i];
        if (intervals[i] > high) high = intervals[i];
      end
      values.delta_count = 48'(intervals.size());
      values.samples = ambiguous;
      if (intervals.size() == 0) return values;
      values.value0 = rational_to_binary64(sum, wide_t'(intervals.size()) * (wide_t'(ftb) << 16));
      values.delta_time = low;
      values.open_ts = high;
      return values;
    endfunction

    // sample standard deviation of the intervals in seconds, for a tolerance check
    static function real interval_spread(bit [63:0] intervals[$], bit [31:0] ftb);
      real mean = 0.0;
      real acc = 0.0;
      real unit = 1.0 / (real'(ftb) * 65536.0);
      if (intervals.size() < 2) return 0.0;
      foreach (intervals[i]) mean += real'(intervals[i]);
      mean /= real'(intervals.size());
      foreach (intervals[i]) acc += (real'(intervals[i]) - mean) ** 2;
      return $sqrt(acc / real'(intervals.size() - 1)) * unit;
    endfunction

    // Pulse width and duty. Each width and period has had its whole input
    // periods removed already; sums are in T/65536.
    static function mode_values_t pulse_values(wide_t sum_width, wide_t sum_period, int unsigned n,
                                                  bit [31:0] ftb);
      mode_values_t values = '{default: '0};
      if (n == 0 || sum_period == 0) return values;
      values.value0 = rational_to_binary64(sum_width, wide_t'(n) * (wide_t'(ftb) << 16));
      values.value1 = rational_to_binary64(sum_width, sum_period);
      values.value1_known = 1'b1;
      return values;
    endfunction

    // Whole periods between a rising capture and the falling capture after it,
    // from the event counts (rising edges). The counter counts the rising edge
    // of the capture too, so m edges passed after it means m whole periods.
    static function bit [63:0] pulse_width_of(bit [63:0] ts_rise, bit [47:0] n_rise, bit [63:0] ts_fall,
                                                 bit [47:0] n_fall, bit [63:0] period);
      bit [47:0] whole = n_fall - n_rise;
      return ts_fall - ts_rise - 64'(whole) * period;
    endfunction
  endclass
