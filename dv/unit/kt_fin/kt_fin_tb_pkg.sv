// Model, job generator and scoreboard of the kt_fin unit testbench
package kt_fin_tb_pkg;
  import kt_pkg::*;

  localparam int unsigned WIDE_W = 1024;
  typedef bit [WIDE_W-1:0] wide_t;

  localparam bit [63:0] BINARY64_INF = 64'h7FF0_0000_0000_0000;
  localparam bit [63:0] DEVIATION_OF_ZERO = 64'hFFFF_0000_0000_0000;
  localparam bit [63:0] DEVIATION_HIGH = 64'h7FFF_FFFF_FFFF_FFFF;

  typedef enum int {
    SOURCE_SEQ,
    SOURCE_LSQ,
    SOURCE_STATS
  } source_e;

  // Exact model of every result, straight from the definitions: wide integer
  // products, quotients and roots, then round to nearest even.
  class fin_model;

    static function int msb_index(wide_t value);
      for (int i = WIDE_W - 1; i >= 0; i--) begin
        if (value[i]) return i;
      end
      return -1;
    endfunction

    // binary64 of num / den
    static function bit [63:0] binary64_of(wide_t num, wide_t den);
      wide_t     scaled_num;
      wide_t     scaled_den;
      wide_t     quotient;
      wide_t     remainder;
      bit [63:0] mantissa;
      bit        round_bit;
      bit        sticky;
      int        shift;
      int        exponent;

      if (num == '0) return '0;
      if (den == '0) return BINARY64_INF;
      // quotient of num * 2^shift / den with 54 bits: 53 kept and one to round
      shift = 53 - (msb_index(num) - msb_index(den));
      for (int attempt = 0; attempt < 2; attempt++) begin
        scaled_num = num;
        scaled_den = den;
        if (shift >= 0) scaled_num = num << shift;
        else scaled_den = den << (-shift);
        quotient  = scaled_num / scaled_den;
        remainder = scaled_num % scaled_den;
        if (quotient >= (wide_t'(1) << 53)) break;
        shift++;
      end
      if (quotient < (wide_t'(1) << 53) || quotient >= (wide_t'(1) << 54)) begin
        $fatal(1, "model: quotient out of range");
      end
      mantissa  = 64'(quotient >> 1);
      round_bit = quotient[0];
      sticky    = (remainder != '0);
      if (round_bit && (sticky || mantissa[0])) mantissa++;
      if (mantissa == (64'd1 << 53)) begin
        mantissa = mantissa >> 1;
        shift--;
      end
      exponent = 53 - shift + 1023;
      if (exponent < 1 || exponent > 2046) $fatal(1, "model: exponent %0d out of range", exponent);
      return {1'b0, 11'(exponent), mantissa[51:0]};
    endfunction

    static function wide_t isqrt(wide_t value);
      wide_t root;
      wide_t trial;
      root = '0;
      for (int i = msb_index(value) / 2 + 1; i >= 0; i--) begin
        trial = root | (wide_t'(1) << i);
        if (trial * trial <= value) root = trial;
      end
      return root;
    endfunction

    // binary64 of sqrt(num / den): a root s of 54 bits at sqrt(num / den * 4^m),
    // exact exactly when s^2 * den = num * 4^m
    static function bit [63:0] root64_of(wide_t num, wide_t den);
      wide_t     scaled_num;
      wide_t     scaled_den;
      wide_t     root;
      bit [63:0] mantissa;
      bit        round_bit;
      bit        sticky;
      int        half_shift;
      int        exponent;

      if (num == '0) return '0;
      if (den == '0) return BINARY64_INF;
      half_shift = (107 - (msb_index(num) - msb_index(den))) / 2;
      for (int attempt = 0; attempt < 4; attempt++) begin
        scaled_num = num;
        scaled_den = den;
        if (half_shift >= 0) scaled_num = num << (2 * half_shift);
        else scaled_den = den << (-2 * half_shift);
        root = isqrt(scaled_num / scaled_den);
        if (root < (wide_t'(1) << 53)) half_shift++;
        else if (root >= (wide_t'(1) << 54)) half_shift--;
        else break;
      end
      if (root < (wide_t'(1) << 53) || root >= (wide_t'(1) << 54)) begin
        $fatal(1, "model: root out of range");
      end
      sticky    = (root * root * scaled_den != scaled_num);
      mantissa  = 64'(root >> 1);
      round_bit = root[0];
      if (round_bit && (sticky || mantissa[0])) mantissa++;
      if (mantissa == (64'd1 << 53)) begin
        mantissa = mantissa >> 1;
        half_shift--;
      end
      exponent = 53 - half_shift + 1023;
      if (exponent < 1 || exponent > 2046) $fatal(1, "model: exponent %0d out of range", exponent);
      return {1'b0, 11'(exponent), mantissa[51:0]};
    endfunction

    // deviation = round(x * 2^64 / (nom * y)) - 2^48, saturated
    static function void deviation_of(wide_t x, wide_t y, wide_t nom, output bit [63:0] deviation,
                                      output bit saturated);
      wide_t num;
      wide_t den;
      wide_t quotient;
      wide_t remainder;
      wide_t offset;
      saturated = 1'b0;
      if (x == '0) begin
        deviation = DEVIATION_OF_ZERO;
        return;
      end
      if (y == '0) begin
        deviation = DEVIATION_HIGH;
        saturated = 1'b1;
        return;
      end
      num       = x << 64;
      den       = nom * y;
      quotient  = num / den;
      remainder = num % den;
      if ((remainder << 1) > den || ((remainder << 1) == den && quotient[0])) quotient++;
      offset = wide_t'(1) << 48;
      if (quotient >= offset) begin
        quotient = quotient - offset;
        if (quotient >= (wide_t'(1) << 63)) begin
          saturated = 1'b1;
          deviation = DEVIATION_HIGH;
        end else begin
          deviation = 64'(quotient);
        end
      end else begin
        deviation = 64'(-(offset - quotient));
      end
    endfunction

    static function wide_t signed_wide(bit [STATS_SV_W-1:0] value);
      return wide_t'($signed(value));
    endfunction

    static function kt_result_t expect_result(kt_fin_job_t job);
      kt_result_t    result;
      kt_job_t       meta;
      kt_lsq_sums_t  sums;
      kt_ratio_ops_t ratio;
      kt_pulse_ops_t pulse;
      kt_stats_ops_t stats;
      wide_t         x;
      wide_t         y;
      wide_t         n;
      wide_t         m;
      wide_t         dxx;
      wide_t         dxt;
      wide_t         dtt;
      wide_t         magnitude;
      wide_t         k;
      bit            negative;
      bit [63:0]     deviation;
      bit            saturated;
      bit            frequency;

      meta  = job.meta;
      sums  = kt_lsq_sums_t'(job.operands[$bits(kt_lsq_sums_t)-1:0]);
      ratio = kt_ratio_ops_t'(job.operands[$bits(kt_ratio_ops_t)-1:0]);
      pulse = kt_pulse_ops_t'(job.operands[$bits(kt_pulse_ops_t)-1:0]);
      stats = kt_stats_ops_t'(job.operands[$bits(kt_stats_ops_t)-1:0]);

      result                = '0;
      result.header.kind    = RESULT_GATE;
      result.header.channel = meta.channel;
      result.header.mode    = meta.mode;
      result.header.flags   = meta.flags;
      result.epoch          = meta.epoch;
      result.gate           = meta.gate;
      result.samples        = meta.samples;
      result.delta_count    = 64'(meta.delta_count);
      result.delta_time     = meta.delta_time;
      result.open_ts        = meta.open_ts;
      // a block result copies its gate count and takes min and max from the operands, which
      // are zero for a block of fewer than two gates
      if (meta.kind == JOB_STATS) begin
        result.header.kind = RESULT_STATS;
        result.delta_count = stats.min;
        result.delta_time  = stats.max;
      end
      if (meta.kind == JOB_PASS || meta.flags.no_data) return result;

      frequency = 1'b0;
      unique case (meta.kind)
        JOB_RECIP: begin
          unique case (meta.mode)
            MODE_RATIO: begin
              frequency = 1'b1;
              x = wide_t'(meta.delta_count) * wide_t'(ratio.delta_time_b);
              y = wide_t'(ratio.delta_count_b) * wide_t'(meta.delta_time);
            end
            MODE_PULSE: begin
              negative  = pulse.sum_width[$bits(pulse.sum_width)-1];
              magnitude = wide_t'($signed(pulse.sum_width));
              if (negative) magnitude = -magnitude;
              magnitude = magnitude & ((wide_t'(1) << $bits(pulse.sum_width)) - 1);
              result.value0 = binary64_of(magnitude, (wide_t'(pulse.n) * wide_t'(meta.ftb)) << 16);
              result.value1 = binary64_of(magnitude, wide_t'(pulse.sum_period));
              if (negative && magnitude != '0) begin
                result.value0[63] = 1'b1;
                result.value1[63] = 1'b1;
              end
            end
            MODE_TOTAL: begin
              result.value0 = binary64_of(wide_t'(meta.delta_count), wide_t'(1));
              result.value1 = binary64_of(wide_t'(meta.delta_time), wide_t'(meta.ftb) << 16);
            end
            default: begin
              frequency = 1'b1;
              x = (wide_t'(meta.delta_count) * wide_t'(meta.ftb)) << 16;
              y = wide_t'(meta.delta_time);
            end
          endcase
        end
        JOB_LSQ: begin
          n   = wide_t'(sums.n);
          dtt = n * wide_t'(sums.stt) - wide_t'(sums.st) * wide_t'(sums.st);
          if (meta.mode == MODE_TI) begin
            // the gate's opening stamp is a zero sample, so M = N - 1 intervals were used
            m = n - 1;
            dtt = m * wide_t'(sums.stt) - wide_t'(sums.st) * wide_t'(sums.st);
            result.value0 = binary64_of(wide_t'(sums.st), (m * wide_t'(meta.ftb)) << 16);
            result.value1 = root64_of(dtt, (m * (m - 1) * wide_t'(meta.ftb) * wide_t'(meta.ftb))
                                      << 32);
          end else begin
            frequency = 1'b1;
            dxx = n * wide_t'(sums.sxx) - wide_t'(sums.sx) * wide_t'(sums.sx);
            dxt = n * wide_t'(sums.sxt) - wide_t'(sums.sx) * wide_t'(sums.st);
            x   = (wide_t'(meta.ftb) * dxx) << 16;
            y   = dxt;
            result.delta_time = root64_of(dtt * dxx - dxt * dxt, n * n * dxx);
          end
        end
        default: begin
          result.header.kind = RESULT_STATS;
          k                  = wide_t'(stats.k);
          negative           = stats.sv[STATS_SV_W-1];
          magnitude          = signed_wide(stats.sv);
          if (negative) magnitude = -magnitude;
          magnitude          = magnitude & ((wide_t'(1) << STATS_SV_W) - 1);
          result.value0      = binary64_of(magnitude, k);
          if (negative && magnitude != '0) result.value0[63] = 1'b1;
          result.value1      = root64_of(k * wide_t'(stats.svv) - magnitude * magnitude,
                                         k * (k - 1));
          result.deviation   = root64_of(wide_t'(stats.sdd), 2 * (k - 1));
          result.delta_count = stats.min;
          result.delta_time  = stats.max;
        end
      endcase

      if (frequency) begin
        result.value0 = binary64_of(x, y);
        result.value1 = binary64_of(y, x);
        deviation_of(x, y, wide_t'(meta.nominal), deviation, saturated);
        result.deviation = deviation;
        result.header.flags.saturated = meta.flags.saturated | saturated;
      end
      return result;
    endfunction

  endclass

  // Job generator: random jobs over the whole range and constructed corner
  // cases. It draws with $urandom, which keeps it fast in every simulator.
  class fin_job_gen;

    static function bit [63:0] random64();
      return {$urandom(), $urandom()};
    endfunction

    // a value of 1 to max_bits bits, length drawn first so that every
    // magnitude turns up
    static function bit [63:0] random_length(int max_bits, int min_bits = 1);
      int        length;
      bit [63:0] value;
      length = $urandom_range(max_bits, min_bits);
      value  = random64();
      if (length < 64) value = value & ((64'd1 << length) - 1);
      value[length-1] = 1'b1;
      return value;
    endfunction

    static function bit [63:0] random_odd(int max_bits, int min_bits = 1);
      bit [63:0] value;
      value    = random_length(max_bits, min_bits);
      value[0] = 1'b1;
      return value;
    endfunction

    static function wide_t random_wide(int bits);
      wide_t value;
      value = '0;
      for (int word = 0; word * 32 < bits; word++) value[word*32+:32] = $urandom();
      if (bits < WIDE_W) value = value & ((wide_t'(1) << bits) - 1);
      return value;
    endfunction

    function kt_job_t base_meta(kt_job_kind_e kind);
      kt_job_t job;
      job             = '0;
      job.kind        = kind;
      job.channel     = CH_W'($urandom());
      job.mode        = kt_mode_e'($urandom_range(6, 0));
      job.epoch       = $urandom();
      job.gate        = $urandom();
      job.flags       = kt_result_flags_t'(16'($urandom()));
      job.flags.no_data = 1'b0;
      job.reserved    = 1'($urandom_range(1, 0));
      job.samples     = $urandom();
      job.delta_count = COUNT_W'(random64());
      job.delta_time  = random64();
      job.open_ts     = random64();
      job.ftb         = $urandom();
      job.nominal     = random64();
      job.block       = BLOCK_W'($urandom());
      return job;
    endfunction

    function kt_fin_job_t base(kt_job_kind_e kind, kt_mode_e mode);
      kt_fin_job_t job;
      job.meta      = base_meta(kind);
      job.meta.mode = mode;
      job.operands  = '0;
      return job;
    endfunction

    // junk on an idle source, which must be ignored
    function kt_fin_job_t junk();
      kt_fin_job_t job;
      job.meta = base_meta(kt_job_kind_e'($urandom_range(3, 0)));
      job.operands = OPERAND_W'(random_wide(OPERAND_W));
      return job;
    endfunction

    // reciprocal jobs
    function kt_fin_job_t recip_random();
      kt_fin_job_t job;
      job = base(JOB_RECIP, MODE_RECIP);
      job.meta.delta_count = ($urandom_range(63, 0) == 0) ? '0 : COUNT_W'(random_length(COUNT_W));
      job.meta.delta_time  = random_length(TS_W);
      job.meta.ftb         = ($urandom_range(63, 0) == 0) ? '0 : FTB_W'(random_length(FTB_W));
      job.meta.nominal     = random_length(NOMINAL_W);
      return job;
    endfunction

    function kt_fin_job_t recip_typical();
      kt_fin_job_t     job;
      longint unsigned input_hz;
      longint unsigned gate_cycles;
      job         = base(JOB_RECIP, MODE_RECIP);
      job.meta.ftb = 32'd96_000_000 + 32'($urandom_range(2000, 0)) - 32'd1000;
      input_hz    = 64'($urandom_range(100_000_000, 1_000_000));
      gate_cycles = 64'($urandom_range(96_000_000, 960));
      job.meta.delta_count = COUNT_W'(input_hz * gate_cycles / 96_000_000 + 1);
      job.meta.delta_time  = (gate_cycles << 16) + 64'($urandom_range(65535, 0));
      job.meta.nominal     = (input_hz + 64'($urandom_range(20, 0)) - 64'd10) << 16;
      return job;
    endfunction

    // value0 halfway between two binary64 values: dn * F odd with 54 bits over a power of two
    function kt_fin_job_t tie_value0(bit round_up);
      kt_fin_job_t job;
      bit [63:0] ftb;
      bit [63:0] count;
      bit [63:0] low;
      bit [63:0] high;
      bit [63:0] factor;
      bit [127:0] product;
      job = base(JOB_RECIP, MODE_RECIP);
      do begin
        ftb   = random_odd(32, 20);
        low   = ((64'd1 << 53) + ftb - 1) / ftb;
        high  = ((64'd1 << 54) - 1) / ftb;
        count = low + random64() % (high - low + 1);
        count[0] = 1'b1;
        product = 128'(count) * 128'(ftb);
      end while (product < (128'd1 << 53) || product >= (128'd1 << 54) || product[1] != round_up);
      factor = random_odd(8);
      job.meta.delta_count = COUNT_W'(count * factor);
      job.meta.ftb         = FTB_W'(ftb);
      job.meta.delta_time  = factor << $urandom_range(55, 0);
      return job;
    endfunction

    // deviation halfway: NOM * dt = g * 2^81 and dn * F = g * odd
    function kt_fin_job_t tie_deviation(bit round_up);
      kt_fin_job_t job;
      bit [63:0] count;
      bit [63:0] ftb;
      bit [127:0] product;
      int power;
      job = base(JOB_RECIP, MODE_RECIP);
      do begin
        ftb     = random_odd(32, 1);
        count   = random_odd(COUNT_W - 2);
        product = 128'(count) * 128'(ftb);
      end while (product >= (128'd1 << 64) || product[1] != round_up);
      power = $urandom_range(62, 18);
      job.meta.delta_count = COUNT_W'(count);
      job.meta.ftb         = FTB_W'(ftb);
      job.meta.nominal     = 64'd1 << power;
      job.meta.delta_time  = 64'd1 << (81 - power);
      return job;
    endfunction

    // Operands whose deviation quotient is (2^64 + 2^49 + delta) / 2, next to the
    // saturation limit; factored offline.
    function kt_fin_job_t saturation_edge(int which);
      kt_fin_job_t job;
      int power;
      job   = base(JOB_RECIP, MODE_RECIP);
      power = $urandom_range(63, 18);
      unique case (which)
        0: begin
          job.meta.ftb = 32'd86325;
          job.meta.delta_count = 48'd213695997957289;
        end
        1: begin
          job.meta.ftb = 32'd984713;
          job.meta.delta_count = 48'd18733688926279;
        end
        2: begin
          job.meta.ftb = 32'd1154221;
          job.meta.delta_count = 48'd15982473914149;
        end
        default: begin
          job.meta.ftb = 32'd17584729;
          job.meta.delta_count = 48'd1049052676539;
        end
      endcase
      job.meta.nominal    = 64'd1 << power;
      job.meta.delta_time = 64'd1 << (81 - power);
      return job;
    endfunction

    function kt_fin_job_t pass();
      kt_fin_job_t job;
      job = base(JOB_PASS, kt_mode_e'($urandom_range(5, 0)));
      job.operands = OPERAND_W'(random_wide(OPERAND_W));
      return job;
    endfunction

    // a computed kind of kt_seq or kt_lsq flagged no-data; kt_stats sends no such job
    function kt_fin_job_t no_data(source_e source);
      kt_fin_job_t job;
      job = (source == SOURCE_LSQ) ? regression_random() : recip_random();
      job.meta.flags.no_data = 1'b1;
      return job;
    endfunction

    // ratio
    function kt_fin_job_t ratio_random();
      kt_fin_job_t   job;
      kt_ratio_ops_t ops;
      job = base(JOB_RECIP, MODE_RATIO);
      job.meta.delta_count = ($urandom_range(31, 0) == 0) ? '0 : COUNT_W'(random_length(COUNT_W));
      job.meta.delta_time  = random_length(TS_W);
      ops.delta_count_b    = ($urandom_range(31, 0) == 0) ? '0 : COUNT_W'(random_length(COUNT_W));
      ops.delta_time_b     = random_length(TS_W);
      job.meta.nominal     = random_length(NOMINAL_W);
      job.operands         = OPERAND_W'(ops);
      return job;
    endfunction

    // pulse width and duty
    function kt_fin_job_t pulse_random();
      kt_fin_job_t   job;
      kt_pulse_ops_t ops;
      localparam int COUNT_BITS = $bits(ops.n);
      localparam int SUM_BITS = $bits(ops.sum_width);
      wide_t         period;
      job = base(JOB_RECIP, MODE_PULSE);
      ops.n          = ($urandom_range(15, 0) == 0) ? '0 : COUNT_BITS'(random_length(COUNT_BITS));
      period         = random_wide($urandom_range(SUM_BITS - 2, 1));
      ops.sum_period = SUM_BITS'(period);
      ops.sum_width  = SUM_BITS'(random_wide($urandom_range(SUM_BITS - 2, 1)) % (period + 1));
      // a jittered input can give a small negative width sum
      if ($urandom_range(7, 0) == 0) ops.sum_width = SUM_BITS'(-random_wide($urandom_range(20, 1)));
      if ($urandom_range(15, 0) == 0) ops.sum_period = '0;
      job.meta.ftb   = ($urandom_range(31, 0) == 0) ? '0 : FTB_W'(random_length(FTB_W));
      job.operands   = OPERAND_W'(ops);
      return job;
    endfunction

    // gated totalize
    function kt_fin_job_t total_random();
      kt_fin_job_t job;
      job = base(JOB_RECIP, MODE_TOTAL);
      job.meta.delta_count = ($urandom_range(15, 0) == 0) ? '0 : COUNT_W'(random_length(COUNT_W));
      job.meta.delta_time  = ($urandom_range(31, 0) == 0) ? '0 : random_length(TS_W);
      job.meta.ftb         = ($urandom_range(31, 0) == 0) ? '0 : FTB_W'(random_length(FTB_W));
      return job;
    endfunction

    // Regression sums of weighted sample points (x_j, t_j), weight w_j, so that
    // gates of up to 2^30 + 1 stamps cost a few points. The first point is the
    // gate's opening stamp at (0, 0).
    static function kt_lsq_sums_t sums_of(wide_t xs[$], wide_t ts[$], wide_t weights[$]);
      wide_t n, sx, st, sxx, sxt, stt;
      kt_lsq_sums_t sums;
      n = 0; sx = 0; st = 0; sxx = 0; sxt = 0; stt = 0;
      foreach (xs[j]) begin
        n   += weights[j];
        sx  += weights[j] * xs[j];
        st  += weights[j] * ts[j];
        sxx += weights[j] * xs[j] * xs[j];
        sxt += weights[j] * xs[j] * ts[j];
        stt += weights[j] * ts[j] * ts[j];
      end
      if (n >= (wide_t'(1) << LSQ_N_W) || sx >= (wide_t'(1) << LSQ_SX_W)
          || st >= (wide_t'(1) << LSQ_ST_W) || sxx >= (wide_t'(1) << LSQ_SXX_W)
          || sxt >= (wide_t'(1) << LSQ_SXT_W) || stt >= (wide_t'(1) << LSQ_STT_W)) begin
        $fatal(1, "generator: sums beyond their widths");
      end
      sums.n   = LSQ_N_W'(n);
      sums.sx  = LSQ_SX_W'(sx);
      sums.st  = LSQ_ST_W'(st);
      sums.sxx = LSQ_SXX_W'(sxx);
      sums.sxt = LSQ_SXT_W'(sxt);
      sums.stt = LSQ_STT_W'(stt);
      return sums;
    endfunction

    function kt_fin_job_t lsq_job(kt_mode_e mode, kt_lsq_sums_t sums);
      kt_fin_job_t job;
      job = base(JOB_LSQ, mode);
      job.meta.ftb     = FTB_W'(random_length(FTB_W));
      job.meta.nominal = random_length(NOMINAL_W);
      job.operands     = OPERAND_W'(sums);
      return job;
    endfunction

    // an instrument-like gate: 96 MHz timebase, input with jitter, 2 to 40 samples
    function kt_fin_job_t regression_typical();
      wide_t xs[$], ts[$], weights[$];
      longint unsigned sample;
      longint unsigned hz;
      int count;
      kt_fin_job_t job;
      sample = 64'($urandom_range(96_000, 96)) << 16;
      hz     = 64'($urandom_range(100_000_000, 1000));
      count  = $urandom_range(40, 2);
      for (int i = 0; i < count; i++) begin
        longint unsigned t;
        t = (i == 0) ? 0 : 64'(i) * sample + 64'($urandom_range(2000, 0));
        xs.push_back(wide_t'(t * hz / (64'd96_000_000 * 64'd65536)));
        ts.push_back(wide_t'(t));
        weights.push_back(1);
      end
      job = lsq_job(MODE_LSQ, sums_of(xs, ts, weights));
      job.meta.ftb     = 32'd96_000_000;
      job.meta.nominal = 64'(hz) << 16;
      return job;
    endfunction

    // random points anywhere in the sums' ranges, from a few stamps to 2^30 + 1
    function kt_fin_job_t regression_random();
      wide_t xs[$], ts[$], weights[$];
      int points;
      int weight_bits;
      points      = $urandom_range(5, 2);
      weight_bits = $urandom_range(30, 1) / points;
      xs.push_back(0);
      ts.push_back(0);
      weights.push_back(1);
      // x and t rise together, as they do in a gate
      for (int j = 1; j < points; j++) begin
        xs.push_back(random_wide($urandom_range(LSQ_X_W, 1)));
        ts.push_back(random_wide($urandom_range(LSQ_T_W, 1)) | 1);
        weights.push_back(random_wide(weight_bits) + 1);
      end
      xs.sort();
      ts.sort();
      return lsq_job(MODE_LSQ, sums_of(xs, ts, weights));
    endfunction

    // the largest sums: 2^30 + 1 stamps at the ends of the ranges
    function kt_fin_job_t regression_largest();
      wide_t xs[$], ts[$], weights[$];
      xs = '{0, (wide_t'(1) << LSQ_X_W) - 1 - random_wide(8)};
      ts = '{0, (wide_t'(1) << LSQ_T_W) - 1 - random_wide(8)};
      weights = '{1, wide_t'(1) << 30};
      if ($urandom_range(1, 0) == 1) begin
        xs = '{0, (wide_t'(1) << LSQ_X_W) - 1, (wide_t'(1) << (LSQ_X_W - 1))};
        ts = '{0, (wide_t'(1) << LSQ_T_W) - 1, (wide_t'(1) << (LSQ_T_W - 1)) + random_wide(40)};
        weights = '{1, wide_t'(1) << 29, wide_t'(1) << 29};
      end
      return lsq_job(MODE_LSQ, sums_of(xs, ts, weights));
    endfunction

    // samples exactly on t = a * x, so the residual is zero
    function kt_fin_job_t regression_exact_line();
      wide_t xs[$], ts[$], weights[$];
      wide_t slope;
      int count;
      slope = random_wide($urandom_range(14, 1)) + 1;
      count = $urandom_range(12, 2);
      for (int i = 0; i < count; i++) begin
        xs.push_back((i == 0) ? 0 : random_wide($urandom_range(38, 1)));
        ts.push_back(xs[i] * slope);
        weights.push_back((i == 0) ? 1 : random_wide(8) + 1);
      end
      return lsq_job(MODE_LSQ, sums_of(xs, ts, weights));
    endfunction

    // every x equal (no events counted): Dxx = Dxt = 0
    function kt_fin_job_t regression_no_events();
      wide_t xs[$], ts[$], weights[$];
      xs = '{0, 0, 0};
      ts = '{0, random_wide(20), random_wide(40)};
      weights = '{1, 1, random_wide(10) + 1};
      return lsq_job(MODE_LSQ, sums_of(xs, ts, weights));
    endfunction

    // time interval: x = 0 and t = the interval, N measurements
    function kt_fin_job_t interval_random();
      wide_t xs[$], ts[$], weights[$];
      kt_fin_job_t job;
      int points;
      int bits;
      points = $urandom_range(4, 1);
      bits   = $urandom_range(LSQ_T_W, 1);
      // the gate's opening stamp, a zero placeholder
      xs.push_back(0);
      ts.push_back(0);
      weights.push_back(1);
      for (int j = 0; j < points; j++) begin
        xs.push_back(0);
        ts.push_back(random_wide(bits));
        weights.push_back(($urandom_range(3, 0) == 0) ? random_wide($urandom_range(30, 1) / points) + 1
                                                      : 1);
      end
      // one interval, and equal intervals
      if ($urandom_range(7, 0) == 0) begin
        xs = '{0, 0};
        ts = '{0, ts[1]};
        weights = '{1, 1};
      end
      if ($urandom_range(7, 0) == 0) begin
        xs = '{0, 0};
        ts = '{0, ts[1]};
        weights = '{1, 3};
      end
      job = lsq_job(MODE_TI, sums_of(xs, ts, weights));
      if ($urandom_range(31, 0) == 0) job.meta.ftb = '0;
      return job;
    endfunction

    // statistics of k values, listed or as runs of equal values
    static function kt_stats_ops_t stats_of(longint values[$], wide_t runs[$]);
      wide_t sv, svv, sdd;
      wide_t k;
      longint low, high;
      kt_stats_ops_t ops;
      sv = 0; svv = 0; sdd = 0; k = 0;
      low = values[0];
      high = values[0];
      foreach (values[j]) begin
        wide_t value;
        wide_t step;
        value = wide_t'(values[j]);
        k   += runs[j];
        sv  += runs[j] * value;
        svv += runs[j] * value * value;
        if (j > 0) begin
          step = wide_t'(values[j]) - wide_t'(values[j-1]);
          sdd += step * step;
        end
        if (values[j] < low) low = values[j];
        if (values[j] > high) high = values[j];
      end
      ops.k   = BLOCK_W'(k);
      ops.sv  = STATS_SV_W'(sv);
      ops.svv = STATS_SVV_W'(svv);
      ops.sdd = STATS_SDD_W'(sdd);
      ops.min = 64'(low);
      ops.max = 64'(high);
      if (k > wide_t'(BLOCK_MAX) || svv >= (wide_t'(1) << STATS_SVV_W) || sdd >= (wide_t'(1) << STATS_SDD_W)) begin
        $fatal(1, "generator: statistics beyond their widths");
      end
      return ops;
    endfunction

    // a block job as kt_stats builds it: samples = k, the unused fields zero
    function kt_fin_job_t stats_job(kt_stats_ops_t ops);
      kt_fin_job_t job;
      job = base(JOB_STATS, kt_mode_e'($urandom_range(5, 0)));
      job.meta.samples     = SAMPLES_W'(ops.k);
      job.meta.delta_count = '0;
      job.meta.delta_time  = '0;
      job.meta.ftb         = '0;
      job.meta.nominal     = '0;
      job.operands         = OPERAND_W'(ops);
      return job;
    endfunction

    // a block closed with fewer than two gates: flagged no-data, operands zero
    function kt_fin_job_t stats_no_data();
      kt_fin_job_t job;
      job = stats_job('0);
      job.meta.samples       = SAMPLES_W'($urandom_range(1, 0));
      job.meta.flags.no_data = 1'b1;
      return job;
    endfunction

    function kt_fin_job_t stats_random();
      longint values[$];
      wide_t runs[$];
      int count;
      int bits;
      count = $urandom_range(30, 2);
      bits  = $urandom_range(64, 1);
      for (int j = 0; j < count; j++) begin
        longint value;
        value = longint'(random64());
        if (bits < 64) value = value >>> (64 - bits);
        values.push_back(value);
        runs.push_back(1);
      end
      if ($urandom_range(7, 0) == 0) begin
        foreach (values[j]) values[j] = values[0];
      end
      return stats_job(stats_of(values, runs));
    endfunction

    // a full block of 65,536 gates alternating between the extremes, which fills Sdd, or
    // all at one extreme, which fills Svv
    function kt_fin_job_t stats_largest(int which);
      longint values[$];
      wide_t runs[$];
      kt_stats_ops_t ops;
      unique case (which)
        0: begin
          values = '{longint'(64'h8000_0000_0000_0000)};
          runs   = '{wide_t'(BLOCK_MAX)};
          ops = stats_of(values, runs);
        end
        1: begin
          values = '{longint'(64'h7FFF_FFFF_FFFF_FFFF)};
          runs   = '{wide_t'(BLOCK_MAX)};
          ops = stats_of(values, runs);
        end
        default: begin
          for (int j = 0; j < 64; j++) begin
            values.push_back((j % 2 == 0) ? longint'(64'h8000_0000_0000_0000)
                                          : longint'(64'h7FFF_FFFF_FFFF_FFFF));
            runs.push_back(1);
          end
          ops = stats_of(values, runs);
        end
      endcase
      return stats_job(ops);
    endfunction

    // alternating extremes over a whole block, with Sdd summed in closed form
    function kt_fin_job_t stats_largest_alternating();
      kt_stats_ops_t ops;
      wide_t k;
      wide_t low;
      wide_t high;
      wide_t step;
      k    = wide_t'(BLOCK_MAX);
      low  = wide_t'(-(wide_t'(1) << 63));
      high = (wide_t'(1) << 63) - 1;
      step = (wide_t'(1) << 64) - 1;
      ops.k   = BLOCK_W'(k);
      ops.sv  = STATS_SV_W'((k / 2) * (low + high));
      ops.svv = STATS_SVV_W'((k / 2) * (low * low + high * high));
      ops.sdd = STATS_SDD_W'((k - 1) * step * step);
      ops.min = 64'h8000_0000_0000_0000;
      ops.max = 64'h7FFF_FFFF_FFFF_FFFF;
      return stats_job(ops);
    endfunction

    // Allan deviation whose exact root is just above a tie: Sdd / 2 = m^2 + 1/2 with m of 55
    // or 56 bits ending in a tie pattern. Whether the half shows up in the quotient or only in
    // the bit that an odd exponent drops depends on the bit length, so both lengths are drawn.
    function kt_fin_job_t stats_root_tie();
      kt_stats_ops_t ops;
      wide_t root;
      int bits;
      bits = $urandom_range(56, 55);
      root = random_wide(bits) | (wide_t'(1) << (bits - 1));
      if (bits == 56) root = (root & ~wide_t'(7)) | 4;
      else root = (root & ~wide_t'(3)) | 2;
      ops.k   = BLOCK_W'(2);
      ops.sv  = '0;
      ops.svv = STATS_SVV_W'(random_wide(100));
      ops.sdd = STATS_SDD_W'(2 * root * root + 1);
      ops.min = random64();
      ops.max = random64();
      return stats_job(ops);
    endfunction

    // an odd 54-bit value whose bit 1 decides the tie: set, it rounds up to even
    static function bit [63:0] odd54(bit round_up);
      bit [63:0] value;
      value    = random_odd(54, 54);
      value[1] = round_up;
      return value;
    endfunction

    // ratio halfway: dt_B an odd 54-bit value and dt_A a power of two
    function kt_fin_job_t ratio_tie(bit round_up);
      kt_fin_job_t   job;
      kt_ratio_ops_t ops;
      job = base(JOB_RECIP, MODE_RATIO);
      job.meta.delta_count = 48'd1;
      job.meta.delta_time  = 64'd1 << $urandom_range(63, 0);
      ops.delta_count_b    = 48'd1;
      ops.delta_time_b     = odd54(round_up);
      job.meta.nominal     = random_length(NOMINAL_W);
      job.operands         = OPERAND_W'(ops);
      return job;
    endfunction

    // totalize period halfway: dt an odd 54-bit value and F a power of two
    function kt_fin_job_t total_tie(bit round_up);
      kt_fin_job_t job;
      job = base(JOB_RECIP, MODE_TOTAL);
      job.meta.delta_count = COUNT_W'(random_length(COUNT_W));
      job.meta.delta_time  = odd54(round_up) << $urandom_range(10, 0);
      job.meta.ftb         = FTB_W'(64'd1 << $urandom_range(31, 0));
      return job;
    endfunction

    // duty halfway: sum_width an odd 54-bit value and sum_period a power of two
    function kt_fin_job_t pulse_tie(bit round_up);
      kt_fin_job_t   job;
      kt_pulse_ops_t ops;
      localparam int SUM_BITS = $bits(ops.sum_width);
      job = base(JOB_RECIP, MODE_PULSE);
      ops.n          = 1;
      ops.sum_width  = SUM_BITS'(odd54(round_up));
      ops.sum_period = SUM_BITS'(wide_t'(1) << $urandom_range(60, 55));
      job.meta.ftb   = FTB_W'(64'd1 << $urandom_range(31, 0));
      job.operands   = OPERAND_W'(ops);
      return job;
    endfunction

    // Allan deviation exactly halfway: Sdd / 2 = m^2 with m odd of 54 bits
    function kt_fin_job_t stats_root_exact_tie(bit round_up);
      kt_stats_ops_t ops;
      wide_t root;
      root    = wide_t'(odd54(round_up));
      ops.k   = BLOCK_W'(2);
      ops.sv  = '0;
      ops.svv = STATS_SVV_W'(random_wide(100));
      ops.sdd = STATS_SDD_W'(2 * root * root);
      ops.min = random64();
      ops.max = random64();
      return stats_job(ops);
    endfunction

    function kt_fin_job_t seq_mixed();
      int pick;
      pick = $urandom_range(99, 0);
      if (pick < 25) return recip_random();
      if (pick < 35) return recip_typical();
      if (pick < 42) return tie_value0(1'($urandom()));
      if (pick < 49) return tie_deviation(1'($urandom()));
      if (pick < 52) return saturation_edge($urandom_range(3, 0));
      if (pick < 65) return ratio_random();
      if (pick < 78) return pulse_random();
      if (pick < 90) return total_random();
      if (pick < 96) return pass();
      return no_data(SOURCE_SEQ);
    endfunction

    function kt_fin_job_t lsq_mixed();
      int pick;
      pick = $urandom_range(99, 0);
      if (pick < 30) return regression_random();
      if (pick < 45) return regression_typical();
      if (pick < 55) return regression_exact_line();
      if (pick < 60) return regression_largest();
      if (pick < 63) return regression_no_events();
      if (pick < 95) return interval_random();
      // kt_lsq passes a no-data gate on as a PASS job
      if (pick < 97) return pass();
      return no_data(SOURCE_LSQ);
    endfunction

    function kt_fin_job_t stats_mixed();
      int pick;
      pick = $urandom_range(99, 0);
      if (pick < 5) return stats_no_data();
      if (pick < 90) return stats_random();
      if (pick < 95) return stats_largest($urandom_range(2, 0));
      return stats_largest_alternating();
    endfunction

  endclass

  // Scoreboard: expected results in arrival order, compared field by field
  class fin_scoreboard;

    kt_result_t   expected[$];
    bit [BLOCK_W-1:0] expected_block[$];
    kt_job_kind_e expected_kind[$];
    longint       accept_cycle[$];
    int unsigned  checks;
    int unsigned  errors;
    int unsigned  results;
    int unsigned  saturations;
    longint       latency_max[string];

    function new();
      checks      = 0;
      errors      = 0;
      results     = 0;
      saturations = 0;
    endfunction

    function void flush();
      expected.delete();
      expected_block.delete();
      expected_kind.delete();
      accept_cycle.delete();
    endfunction

    function void push(kt_fin_job_t job, longint cycle);
      expected.push_back(fin_model::expect_result(job));
      expected_block.push_back(job.meta.block);
      expected_kind.push_back(job.meta.kind);
      accept_cycle.push_back(cycle);
    endfunction

    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        $error("check failed: %s", what);
      end
    endfunction

    function void compare(kt_result_t actual, bit [BLOCK_W-1:0] block, longint cycle,
                          bit count_latency);
      kt_result_t   want;
      kt_job_kind_e kind;
      longint       latency;
      if (expected.size() == 0) begin
        check(1'b0, "result without a job");
        return;
      end
      want    = expected.pop_front();
      kind    = expected_kind.pop_front();
      latency = cycle - accept_cycle.pop_front();
      results++;
      if (want.header.flags.saturated) saturations++;
      if (count_latency) begin
        string name;
        if (kind == JOB_STATS) name = want.header.flags.no_data ? "statistics, no-data" : "statistics";
        else if (kind == JOB_PASS) name = "pass-through";
        else name = want.header.mode.name();
        if (!latency_max.exists(name) || latency > latency_max[name]) latency_max[name] = latency;
      end
      check(block == expected_block.pop_front(), "result_block");
      check(actual.header == want.header,
            $sformatf("header %h, expected %h", actual.header, want.header));
      check({actual.epoch, actual.gate, actual.samples} == {want.epoch, want.gate, want.samples},
            $sformatf("epoch, gate or samples (kind %s)", kind.name()));
      check(actual.delta_count == want.delta_count,
            $sformatf("delta_count %h, expected %h", actual.delta_count, want.delta_count));
      check(actual.delta_time == want.delta_time,
            $sformatf("delta_time %h, expected %h (kind %s mode %0d)", actual.delta_time,
                      want.delta_time, kind.name(), want.header.mode));
      check(actual.open_ts == want.open_ts, "open_ts");
      check(actual.value0 == want.value0,
            $sformatf("value0 %h, expected %h (kind %s mode %0d)", actual.value0, want.value0,
                      kind.name(), want.header.mode));
      check(actual.value1 == want.value1,
            $sformatf("value1 %h, expected %h (kind %s mode %0d)", actual.value1, want.value1,
                      kind.name(), want.header.mode));
      check(actual.deviation == want.deviation,
            $sformatf("deviation %h, expected %h (kind %s mode %0d)", actual.deviation,
                      want.deviation, kind.name(), want.header.mode));
    endfunction

  endclass

endpackage
