// Model, job generator and scoreboard of the kt_fin unit testbench
package kt_fin_tb_pkg;
  import kt_pkg::*;

  localparam int unsigned WIDE_W = 512;
  typedef bit [WIDE_W-1:0] wide_t;

  localparam bit [63:0] BINARY64_INF = 64'h7FF0_0000_0000_0000;

  // Exact model of the reciprocal results, straight from the definitions:
  // wide integer quotients and remainders, then round to nearest even.
  class fin_model;

    static function int msb_index(wide_t value);
      for (int i = WIDE_W - 1; i >= 0; i--) begin
        if (value[i]) return i;
      end
      return -1;
    endfunction

    // binary64 of num / den, both positive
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

    // deviation = round((P * 2^16 - NOM * dt) * 2^48 / (NOM * dt)), saturated
    static function void deviation_of(bit [COUNT_W-1:0] delta_count, bit [FTB_W-1:0] ftb,
                                      bit [NOMINAL_W-1:0] nominal, bit [TS_W-1:0] delta_time,
                                      output bit [63:0] deviation, output bit saturated);
      wide_t p;
      wide_t num;
      wide_t den;
      wide_t offset;
      wide_t quotient;
      wide_t remainder;
      bit    negative;
      wide_t magnitude;

      p   = (wide_t'(delta_count) * wide_t'(ftb)) << 16;
      den = wide_t'(nominal) * wide_t'(delta_time);
      // numerator P * 2^16 - NOM * dt, times 2^48, kept as sign and magnitude
      if ((p << 16) >= den) begin
        negative = 1'b0;
        num = ((p << 16) - den) << 48;
      end else begin
        negative = 1'b1;
        num = (den - (p << 16)) << 48;
      end
      quotient  = num / den;
      remainder = num % den;
      if ((remainder << 1) > den || ((remainder << 1) == den && quotient[0])) quotient++;
      offset    = wide_t'(1) << 63;
      saturated = 1'b0;
      if (!negative && quotient >= offset) begin
        saturated = 1'b1;
        deviation = {1'b0, {63{1'b1}}};
      end else if (negative && quotient > offset) begin
        saturated = 1'b1;
        deviation = {1'b1, 63'd0};
      end else begin
        magnitude = quotient;
        deviation = negative ? 64'(-magnitude) : 64'(magnitude);
      end
    endfunction

    static function kt_result_t expect_result(kt_job_t job);
      kt_result_t result;
      wide_t      p;
      bit [63:0]  deviation;
      bit         saturated;

      result                = '0;
      result.header.kind    = RESULT_GATE;
      result.header.channel = job.channel;
      result.header.mode    = job.mode;
      result.header.flags   = job.flags;
      result.epoch          = job.epoch;
      result.gate           = job.gate;
      result.samples        = job.samples;
      result.delta_count    = 64'(job.delta_count);
      result.delta_time     = job.delta_time;
      result.open_ts        = job.open_ts;
      if (job.kind == JOB_RECIP) begin
        p = (wide_t'(job.delta_count) * wide_t'(job.ftb)) << 16;
        if (p == '0) begin
          result.value0 = '0;
          result.value1 = BINARY64_INF;
        end else begin
          result.value0 = binary64_of(p, wide_t'(job.delta_time));
          result.value1 = binary64_of(wide_t'(job.delta_time), p);
        end
        deviation_of(job.delta_count, job.ftb, job.nominal, job.delta_time, deviation, saturated);
        result.deviation = deviation;
        result.header.flags.saturated = job.flags.saturated | saturated;
      end
      return result;
    endfunction

  endclass

  // Job generator: random jobs over the whole range and constructed corner
  // cases. It draws with $urandom, which keeps it fast in every simulator.
  class fin_job_gen;

    int unsigned made;

    function new();
      made = 0;
    endfunction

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

    function kt_job_t base(kt_job_kind_e kind);
      kt_job_t job;
      job             = '0;
      job.kind        = kind;
      job.channel     = CH_W'($urandom());
      job.mode        = kt_mode_e'($urandom_range(6, 0));
      job.epoch       = $urandom();
      job.gate        = $urandom();
      job.flags       = kt_result_flags_t'(16'($urandom()));
      job.reserved    = 1'($urandom_range(1, 0));
      job.samples     = $urandom();
      job.delta_count = COUNT_W'(random64());
      job.delta_time  = random64();
      job.open_ts     = random64();
      job.ftb         = $urandom();
      job.nominal     = random64();
      made++;
      return job;
    endfunction

    // whole-range reciprocal job
    function kt_job_t recip_random();
      kt_job_t job;
      job             = base(JOB_RECIP);
      job.delta_count = ($urandom_range(63, 0) == 0) ? '0 : COUNT_W'(random_length(COUNT_W));
      job.delta_time  = random_length(TS_W);
      job.ftb         = ($urandom_range(63, 0) == 0) ? '0 : FTB_W'(random_length(FTB_W));
      job.nominal     = random_length(NOMINAL_W);
      return job;
    endfunction

    // an instrument-like job: 96 MHz timebase, 1 to 100 MHz input, short to long gates
    function kt_job_t recip_typical();
      kt_job_t     job;
      longint unsigned input_hz;
      longint unsigned gate_cycles;
      job         = base(JOB_RECIP);
      job.ftb     = 32'd96_000_000 + 32'($urandom_range(2000, 0)) - 32'd1000;
      input_hz    = 64'($urandom_range(100_000_000, 1_000_000));
      gate_cycles = 64'($urandom_range(96_000_000, 960));
      job.delta_count = COUNT_W'(input_hz * gate_cycles / 96_000_000 + 1);
      job.delta_time  = (gate_cycles << 16) + 64'($urandom_range(65535, 0));
      job.nominal     = (input_hz + 64'($urandom_range(20, 0)) - 64'd10) << 16;
      return job;
    endfunction

    // value0 halfway between two binary64 values: dn * F is odd with exactly
    // 54 bits and dt scales it by a power of two (times a common odd factor)
    function kt_job_t tie_value0(bit round_up);
      kt_job_t job;
      bit [63:0] ftb;
      bit [63:0] count;
      bit [63:0] low;
      bit [63:0] high;
      bit [63:0] factor;
      bit [127:0] product;
      int power;
      job = base(JOB_RECIP);
      do begin
        ftb   = random_odd(32, 20);
        low   = ((64'd1 << 53) + ftb - 1) / ftb;
        high  = ((64'd1 << 54) - 1) / ftb;
        count = low + random64() % (high - low + 1);
        count[0] = 1'b1;
        product = 128'(count) * 128'(ftb);
      end while (product < (128'd1 << 53) || product >= (128'd1 << 54) || product[1] != round_up);
      factor = random_odd(8);
      power  = $urandom_range(55, 0);
      job.delta_count = COUNT_W'(count * factor);
      job.ftb         = FTB_W'(ftb);
      job.delta_time  = factor << power;
      return job;
    endfunction

    // value1 halfway: dn * F is a power of two times an odd factor that dt shares,
    // and dt over that factor is odd with exactly 54 bits
    function kt_job_t tie_value1(bit round_up);
      kt_job_t job;
      bit [63:0] odd54;
      bit [63:0] factor;
      job = base(JOB_RECIP);
      do begin
        odd54 = random_odd(54, 54);
      end while (odd54[1] != round_up);
      factor          = random_odd(8);
      job.delta_count = COUNT_W'(factor << $urandom_range(39, 0));
      job.ftb         = FTB_W'(64'd1 << $urandom_range(31, 0));
      job.delta_time  = (odd54 * factor) << $urandom_range(1, 0);
      return job;
    endfunction

    // deviation halfway between two fixed-point values: NOM * dt = g * 2^81 and
    // dn * F = g * odd, so the quotient is odd / 2
    function kt_job_t tie_deviation(bit round_up, int max_product_bits = 64);
      kt_job_t job;
      bit [63:0] count;
      bit [63:0] ftb;
      bit [63:0] common;
      bit [127:0] product;
      int power;
      int ftb_bits;
      job = base(JOB_RECIP);
      do begin
        ftb_bits = $urandom_range((max_product_bits > 32) ? 32 : max_product_bits - 1, 1);
        ftb      = random_odd(ftb_bits);
        count    = random_odd((max_product_bits - ftb_bits >= COUNT_W - 2) ? COUNT_W - 2
                                                                          : max_product_bits - ftb_bits + 1);
        product  = 128'(count) * 128'(ftb);
      end while (product >= (128'd1 << max_product_bits) || product[1] != round_up);
      power  = $urandom_range(62, 18);
      common = ($urandom_range(1, 0) == 0) ? 64'd1 : 64'd3;
      job.delta_count = COUNT_W'(count * common);
      job.ftb         = FTB_W'(ftb);
      job.nominal     = common << power;
      job.delta_time  = 64'd1 << (81 - power);
      return job;
    endfunction

    // exactly representable results
    function kt_job_t exact(int variant);
      kt_job_t job;
      bit [63:0] count;
      bit [63:0] ftb;
      int power;
      job = base(JOB_RECIP);
      count = random_length(20);
      ftb   = random_length(20);
      job.delta_count = COUNT_W'(count);
      job.ftb         = FTB_W'(ftb);
      unique case (variant)
        // f = 2^16 exactly, period 2^-16
        0: job.delta_time = count * ftb;
        // f = P / 2^k with P of at most 53 bits
        1: job.delta_time = 64'd1 << $urandom_range(63, 0);
        // f = f_nom exactly, deviation 0; dn * F has at most 40 bits
        default: begin
          power          = $urandom_range(32, 8);
          job.delta_time = 64'd1 << power;
          job.nominal    = (count * ftb) << (32 - power);
        end
      endcase
      return job;
    endfunction

    // rounding that carries out of every kept bit: into the binary64 exponent
    // (value0 or value1) or through the deviation's whole integer part
    function kt_job_t rounding_carry(int which);
      kt_job_t job;
      int power;
      job = base(JOB_RECIP);
      unique case (which)
        // dn * F = 2^60 - 1, so value0 rounds up to a power of two
        0: begin
          job.delta_count = 48'd1073741825;
          job.ftb         = 32'd1073741823;
          job.delta_time  = 64'd1 << $urandom_range(63, 0);
        end
        // P a power of two and dt = 2^64 - r with a small r: value1 rounds up
        1: begin
          job.delta_count = 48'd1 << $urandom_range(47, 0);
          job.ftb         = 32'd1 << $urandom_range(31, 0);
          job.delta_time  = '1 - 64'($urandom_range(1000, 0));
        end
        // dn * F = 2^62 - 1 over NOM * dt = 2^81: the deviation quotient
        // 2^61 - 1/2 rounds to the even 2^61
        default: begin
          power           = $urandom_range(63, 18);
          job.delta_count = 48'd2147483649;
          job.ftb         = 32'd2147483647;
          job.nominal     = 64'd1 << power;
          job.delta_time  = 64'd1 << (81 - power);
        end
      endcase
      return job;
    endfunction

    // Operands whose deviation quotient is (2^64 + 2^49 + delta) / 2, next to the
    // saturation limit 2^63 + 2^48 of the rounded quotient; factored offline.
    function kt_job_t saturation_edge(int which);
      kt_job_t job;
      int power;
      job   = base(JOB_RECIP);
      power = $urandom_range(63, 18);
      unique case (which)
        0: begin  // delta -3: rounds to 2^63 - 2, not saturated
          job.ftb = 32'd86325;
          job.delta_count = 48'd213695997957289;
        end
        1: begin  // delta -1: the tie rounds up to the limit, saturated
          job.ftb = 32'd984713;
          job.delta_count = 48'd18733688926279;
        end
        2: begin  // delta +1: saturated
          job.ftb = 32'd1154221;
          job.delta_count = 48'd15982473914149;
        end
        default: begin  // delta +3: saturated
          job.ftb = 32'd17584729;
          job.delta_count = 48'd1049052676539;
        end
      endcase
      job.nominal    = 64'd1 << power;
      job.delta_time = 64'd1 << (81 - power);
      return job;
    endfunction

    // nominal chosen so that the deviation lands next to the saturation limit
    function kt_job_t saturation_near();
      kt_job_t job;
      wide_t numerator;
      wide_t limit;
      wide_t nominal;
      job             = base(JOB_RECIP);
      job.delta_count = COUNT_W'(random_length(COUNT_W, 24));
      job.ftb         = FTB_W'(random_length(FTB_W, 16));
      job.delta_time  = random_length(TS_W, 20);
      numerator = (wide_t'(job.delta_count) * wide_t'(job.ftb)) << 80;
      limit     = (wide_t'(1) << 63) + (wide_t'(1) << 48);
      nominal   = numerator / (limit * wide_t'(job.delta_time));
      nominal   = nominal + wide_t'($urandom_range(4, 0)) - wide_t'(2);
      if (nominal == '0 || nominal >= (wide_t'(1) << 64)) nominal = 1;
      job.nominal = 64'(nominal);
      return job;
    endfunction

    function kt_job_t largest_saturating();
      kt_job_t job;
      job             = base(JOB_RECIP);
      job.delta_count = '1;
      job.ftb         = '1;
      job.delta_time  = 64'd1;
      job.nominal     = 64'd1;
      return job;
    endfunction

    // one event over a gate near the 64-bit limit of dt
    function kt_job_t single_count_long_time();
      kt_job_t job;
      job             = base(JOB_RECIP);
      job.delta_count = 48'd1;
      job.delta_time  = '1 - 64'($urandom_range(1 << 20, 0));
      job.ftb         = ($urandom_range(1, 0) == 0) ? 32'd1 : FTB_W'(random_length(FTB_W));
      job.nominal     = random_length(NOMINAL_W);
      return job;
    endfunction

    function kt_job_t zero_count();
      kt_job_t job;
      job             = base(JOB_RECIP);
      job.delta_count = '0;
      job.delta_time  = random_length(TS_W);
      job.nominal     = random_length(NOMINAL_W);
      return job;
    endfunction

    function kt_job_t zero_ftb();
      kt_job_t job;
      job             = base(JOB_RECIP);
      job.delta_count = COUNT_W'(random_length(COUNT_W));
      job.ftb         = '0;
      job.delta_time  = random_length(TS_W);
      job.nominal     = random_length(NOMINAL_W);
      return job;
    endfunction

    function kt_job_t pass();
      return base(JOB_PASS);
    endfunction

    // the mix used by the random phases
    function kt_job_t mixed();
      int pick;
      pick = $urandom_range(99, 0);
      if (pick < 50) return recip_random();
      if (pick < 62) return recip_typical();
      if (pick < 72) return pass();
      if (pick < 76) return tie_value0(1'($urandom()));
      if (pick < 80) return tie_value1(1'($urandom()));
      if (pick < 84) return tie_deviation(1'($urandom()));
      if (pick < 88) return exact($urandom_range(2, 0));
      if (pick < 91) return saturation_near();
      if (pick < 93) return saturation_edge($urandom_range(3, 0));
      if (pick < 95) return single_count_long_time();
      if (pick < 96) return zero_count();
      if (pick < 97) return rounding_carry($urandom_range(2, 0));
      if (pick < 98) return zero_ftb();
      return largest_saturating();
    endfunction

  endclass

  // Scoreboard: expected results in job order, compared field by field
  class fin_scoreboard;

    kt_result_t  expected[$];
    longint      accept_cycle[$];
    int unsigned checks;
    int unsigned errors;
    int unsigned results;
    int unsigned saturations;
    longint      latency_min;
    longint      latency_max;

    function new();
      checks      = 0;
      errors      = 0;
      results     = 0;
      saturations = 0;
      latency_min = -1;
      latency_max = 0;
    endfunction

    function void flush();
      expected.delete();
      accept_cycle.delete();
    endfunction

    function void push(kt_job_t job, longint cycle);
      expected.push_back(fin_model::expect_result(job));
      accept_cycle.push_back(cycle);
    endfunction

    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        $error("check failed: %s", what);
      end
    endfunction

    function void compare(kt_result_t actual, longint cycle, bit count_latency);
      kt_result_t want;
      longint     latency;
      if (expected.size() == 0) begin
        check(1'b0, "result without a job");
        return;
      end
      want    = expected.pop_front();
      latency = cycle - accept_cycle.pop_front();
      results++;
      if (want.header.flags.saturated) saturations++;
      if (count_latency) begin
        if (latency_min < 0 || latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
      end
      check(actual.header == want.header,
            $sformatf("header %h, expected %h", actual.header, want.header));
      check({actual.epoch, actual.gate, actual.samples} == {want.epoch, want.gate, want.samples},
            "epoch, gate or samples");
      check({actual.delta_count, actual.delta_time, actual.open_ts} ==
            {want.delta_count, want.delta_time, want.open_ts}, "delta_count, delta_time or open_ts");
      check(actual.value0 == want.value0,
            $sformatf("value0 %h, expected %h", actual.value0, want.value0));
      check(actual.value1 == want.value1,
            $sformatf("value1 %h, expected %h", actual.value1, want.value1));
      check(actual.deviation == want.deviation,
            $sformatf("deviation %h, expected %h", actual.deviation, want.deviation));
    endfunction

  endclass

endpackage
