// Reference model of the calibration engine and the fine-table lookups, and the testbench's
// random source
package tb_kt_calib_pkg;
  import kt_pkg::*;

  localparam longint unsigned END_AFTER_LAST_HIT = 263;
  localparam longint unsigned COLLECT_AFTER_START = 257;
  localparam longint unsigned LOOKUP_LATENCY = 2;
  localparam longint unsigned PERIOD_PS = 10_417;

  // xorshift64, the same sequence under every simulator
  class tb_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    // uniform in [low, high]
    function int unsigned range(int unsigned low, int unsigned high);
      return low + int'(next() % longint'({32'd0, high - low + 1}));
    endfunction

    function bit chance(int unsigned percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  // A delay line of 256 taps. The code of an edge at phase f (ps before the clock edge) is the
  // number of taps whose cumulative delay is at most f.
  class tb_delay_line;
    longint unsigned edge_ps[TAPS];

    function new(tb_random rng, int unsigned low_ps, int unsigned high_ps);
      longint unsigned sum;
      sum = 0;
      for (int tap = 0; tap < TAPS; tap++) begin
        sum += {32'd0, rng.range(low_ps, high_ps)};
        edge_ps[tap] = sum;
      end
    endfunction

    // taps first to last - 1 take no time, so their codes never occur
    function void kill(int first, int last);
      longint unsigned shift;
      shift = edge_ps[last] - (first == 0 ? 0 : edge_ps[first-1]);
      for (int tap = first; tap < TAPS; tap++) begin
        edge_ps[tap] = (tap <= last) ? (first == 0 ? 0 : edge_ps[first-1]) : edge_ps[tap] - shift;
      end
    endfunction

    function void widen(int tap, int unsigned extra_ps);
      for (int later = tap; later < TAPS; later++) edge_ps[later] += {32'd0, extra_ps};
    endfunction

    function int unsigned code(longint unsigned phase_ps);
      int unsigned count;
      count = 0;
      for (int tap = 0; tap < TAPS; tap++) begin
        if (edge_ps[tap] <= phase_ps) count++;
      end
      return count;
    endfunction

    function int unsigned draw(tb_random rng);
      return code(1 + (rng.next() % PERIOD_PS));
    endfunction
  endclass

  // inputs of one cycle
  typedef struct {
    bit                     rst_n;
    bit [31:0]              cal_ctrl;
    bit [31:0]              cal_interval;
    bit [31:0]              cal_timeout;
    bit [31:0]              cal_maxbin;
    bit [NUM_CH-1:0]        running;
    bit [NUM_CH-1:0]        cal_valid;
    bit [NUM_CH-1:0]        cal_hit;
    int unsigned            cal_code[NUM_CH];
    bit [NUM_CH-1:0]        cal_abort;
    bit [NUM_CH-1:0]        lookup_valid;
    int unsigned            lookup_code[NUM_CH];
  } tb_inputs_t;

  // outputs of one cycle
  typedef struct {
    bit [NUM_CH-1:0] cal_want;
    bit              busy;
    int unsigned     channel;
    int unsigned     outcome;
    bit [NUM_CH-1:0] failed;
    bit [NUM_CH-1:0] bank;
    bit [NUM_CH-1:0] calibrated;
    bit              done;
    bit              fail;
    bit [FINE_W-1:0] fine[NUM_CH];
    bit [NUM_CH-1:0] uncal;
    bit [NUM_CH-1:0] clamp;
    bit [NUM_CH-1:0] fine_bank;
  } tb_outputs_t;

  typedef struct {
    bit              valid;
    longint unsigned cycle;
    bit [FINE_W-1:0] fine;
    bit              uncal;
    bit              clamp;
    bit              bank;
  } tb_answer_t;

  class tb_calib_model;
    int unsigned     checks;
    int unsigned     errors;
    int unsigned     runs_ended;
    int unsigned     outcome_count[8];
    int unsigned     channel_runs[NUM_CH];
    int unsigned     max_error_prints = 30;

    // table state per channel
    bit              calibrated[NUM_CH];
    bit              bank[NUM_CH];
    int unsigned     top[NUM_CH];
    int unsigned     table_value[NUM_CH][TAPS];
    bit              failed[NUM_CH];
    kt_cal_outcome_e outcome;
    int unsigned     last_channel;

    // run state
    bit              active;
    bit              collecting;
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    int unsigned     channel;
    int unsigned     log_hits;
    longint unsigned hits_wanted;
    longint unsigned maxbin;
    longint unsigned count;
    bit              overrange;
    longint unsigned histogram[TAPS];
    bit              done_next;
    bit              fail_next;
    bit              have_start;
    longint unsigned last_start;
    bit              rise_pending;
    bit              enable_before;

    // pending lookup answers
    tb_answer_t      answers[NUM_CH][$];
    // outcome of the run that ended, for the test sequence
    kt_cal_outcome_e history[$];
    longint unsigned predicted_end;

    function new();
      checks = 0;
      errors = 0;
      runs_ended = 0;
      foreach (outcome_count[i]) outcome_count[i] = 0;
      foreach (channel_runs[i]) channel_runs[i] = 0;
      reset();
    endfunction

    function void reset();
      foreach (calibrated[ch]) begin
        calibrated[ch] = 0;
        bank[ch] = 0;
        top[ch] = 0;
        failed[ch] = 0;
        answers[ch].delete();
      end
      outcome = OUTCOME_NONE;
      last_channel = 0;
      active = 0;
      collecting = 0;
      done_next = 0;
      fail_next = 0;
      have_start = 0;
      rise_pending = 0;
      enable_before = 0;
      predicted_end = 0;
    endfunction

    function void check(bit ok, string what);
      checks++;
      if (!ok) report(what);
    endfunction

    // a mismatch of a check already counted
    function void report(string what);
      errors++;
      if (errors <= max_error_prints) $display("ERROR %s", what);
    endfunction

    // nominal or table value of a lookup, as the specification gives it
    function tb_answer_t answer(int unsigned ch, int unsigned code, longint unsigned cycle);
      tb_answer_t result;
      result.valid = 1;
      result.cycle = cycle + LOOKUP_LATENCY;
      result.bank  = bank[ch];
      if (!calibrated[ch]) begin
        result.uncal = 1;
        result.clamp = code * NOMINAL_STEP >= FULL_PERIOD;
        result.fine  = result.clamp ? FINE_W'(FULL_PERIOD) : FINE_W'(code * NOMINAL_STEP);
      end else begin
        result.uncal = 0;
        result.clamp = code > top[ch];
        result.fine  = result.clamp ? FINE_W'(FULL_PERIOD) : FINE_W'(table_value[ch][code]);
      end
      return result;
    endfunction

    // the run's table and checks at its end
    function void finish_run(longint unsigned cycle);
      longint unsigned cum;
      longint unsigned total;
      int              low;
      int              high;
      bit              gap;
      bit              wide;
      int unsigned     entry[TAPS];
      kt_cal_outcome_e result;

      cum = 0;
      total = 0;
      low = -1;
      high = -1;
      wide = 0;
      for (int code = 0; code < TAPS; code++) begin
        total += histogram[code];
        if (histogram[code] != 0) begin
          if (low < 0) low = code;
          high = code;
        end
        // CAL_MAXBIN is a width in T/65536
        if (histogram[code] * FULL_PERIOD > maxbin * hits_wanted) wide = 1;
        entry[code] = 32'(((2 * cum + histogram[code]) * FULL_PERIOD) / (2 * hits_wanted));
        cum += histogram[code];
      end
      gap = 0;
      for (int code = low; low >= 0 && code <= high; code++) begin
        if (histogram[code] == 0) gap = 1;
      end

      if (overrange) result = OUTCOME_RANGE;
      else if (total != hits_wanted) result = OUTCOME_TOTAL;
      else if (gap) result = OUTCOME_GAP;
      else if (wide) result = OUTCOME_WIDE;
      else result = OUTCOME_SWAPPED;

      if (result == OUTCOME_SWAPPED) begin
        calibrated[channel] = 1;
        bank[channel] = !bank[channel];
        top[channel] = high;
        for (int code = 0; code < TAPS; code++) table_value[channel][code] = entry[code];
        failed[channel] = 0;
        done_next = 1;
      end else begin
        failed[channel] = 1;
        fail_next = 1;
      end
      end_run(result, cycle);
    endfunction

    function void end_run(kt_cal_outcome_e result, longint unsigned cycle);
      outcome = result;
      history.push_back(result);
      outcome_count[result]++;
      runs_ended++;
      active = 0;
      collecting = 0;
      predicted_end = 0;
      $display("[%0d] run on channel %0d ends with outcome %0d", cycle, channel, result);
    endfunction

    // outputs of cycle x come from what happened before it
    // The messages are formatted only on a mismatch, which keeps the per-cycle cost low.
    function void compare(longint unsigned cycle, tb_outputs_t got);
      bit [NUM_CH-1:0] want;

      want = '0;
      if (active && collecting && cycle >= start_cycle + COLLECT_AFTER_START) want[channel] = 1;
      checks += 6;
      if (got.cal_want != want) begin
        report($sformatf("[%0d] cal_want %b, expected %b", cycle, got.cal_want, want));
      end
      if (got.busy != active) begin
        report($sformatf("[%0d] busy %0d, expected %0d", cycle, got.busy, active));
      end
      if (got.channel != last_channel) begin
        report($sformatf("[%0d] channel %0d, expected %0d", cycle, got.channel, last_channel));
      end
      if (got.outcome != {29'd0, outcome}) begin
        report($sformatf("[%0d] outcome %0d, expected %0d", cycle, got.outcome, outcome));
      end
      if (got.done != done_next) begin
        report($sformatf("[%0d] cal_done %0d, expected %0d", cycle, got.done, done_next));
      end
      if (got.fail != fail_next) begin
        report($sformatf("[%0d] cal_fail %0d, expected %0d", cycle, got.fail, fail_next));
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        checks++;
        if (got.failed[ch] != failed[ch] || got.bank[ch] != bank[ch]
            || got.calibrated[ch] != calibrated[ch]) begin
          report($sformatf("[%0d] channel %0d status failed/bank/calibrated %0d%0d%0d, expected %0d%0d%0d",
                             cycle, ch, got.failed[ch], got.bank[ch], got.calibrated[ch],
                             failed[ch], bank[ch], calibrated[ch]));
        end
        if (answers[ch].size() != 0 && answers[ch][0].cycle == cycle) begin
          tb_answer_t expected;
          expected = answers[ch].pop_front();
          checks++;
          if (got.fine[ch] != expected.fine || got.uncal[ch] != expected.uncal
              || got.clamp[ch] != expected.clamp || got.fine_bank[ch] != expected.bank) begin
            report($sformatf("[%0d] channel %0d lookup fine %0d uncal %0d clamp %0d bank %0d, expected %0d %0d %0d %0d",
                               cycle, ch, got.fine[ch], got.uncal[ch], got.clamp[ch],
                               got.fine_bank[ch], expected.fine, expected.uncal, expected.clamp,
                               expected.bank));
          end
        end
      end
    endfunction

    // events of cycle x, in the order the specification puts them
    function void step(longint unsigned cycle, tb_inputs_t in);
      bit              enable;
      int unsigned     log_setting;
      bit              ended;

      done_next = 0;
      fail_next = 0;

      // lookups of this cycle see the tables as they stand before any swap in it
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (in.lookup_valid[ch]) answers[ch].push_back(answer(ch, in.lookup_code[ch], cycle));
      end

      ended = 0;
      if (active && cycle > start_cycle) begin
        if (in.cal_abort[channel] || !in.running[channel]) begin
          end_run(OUTCOME_ABANDONED, cycle);
          ended = 1;
        end else if (collecting && cycle - start_cycle >= {32'd0, in.cal_timeout}) begin
          failed[channel] = 1;
          fail_next = 1;
          end_run(OUTCOME_TIMEOUT, cycle);
          ended = 1;
        end else if (collecting && cycle >= start_cycle + COLLECT_AFTER_START
                     && in.cal_valid[channel] && in.cal_hit[channel]) begin
          count++;
          if (in.cal_code[channel] >= TAPS) overrange = 1;
          else histogram[in.cal_code[channel]]++;
          if (count == hits_wanted) begin
            collecting = 0;
            end_cycle = cycle + END_AFTER_LAST_HIT;
            predicted_end = end_cycle;
          end
        end else if (!collecting && cycle == end_cycle) begin
          finish_run(cycle);
          ended = 1;
        end
      end

      // start
      enable = in.cal_ctrl[0];
      if (!enable) rise_pending = 0;
      else if (!enable_before) rise_pending = 1;
      enable_before = enable;
      if (!active && !ended && enable && in.running != 0
          && (rise_pending || (have_start && cycle - last_start >= {32'd0, in.cal_interval}))) begin
        int unsigned first;
        first = (outcome == OUTCOME_NONE) ? 0 : (last_channel + 1) % NUM_CH;
        for (int offset = NUM_CH - 1; offset >= 0; offset--) begin
          if (in.running[(first+offset)%NUM_CH]) channel = (first + offset) % NUM_CH;
        end
        last_channel = channel;
        channel_runs[channel]++;
        active = 1;
        collecting = 1;
        start_cycle = cycle;
        have_start = 1;
        last_start = cycle;
        rise_pending = 0;
        log_setting = {27'd0, in.cal_ctrl[12:8]};
        log_hits = log_setting < CAL_LOG_MIN ? CAL_LOG_MIN
                 : log_setting > CAL_LOG_MAX ? CAL_LOG_MAX : log_setting;
        hits_wanted = 64'd1 << log_hits;
        maxbin = {32'd0, in.cal_maxbin};
        count = 0;
        overrange = 0;
        foreach (histogram[code]) histogram[code] = 0;
        $display("[%0d] run on channel %0d starts, k = %0d", cycle, channel, log_hits);
      end
    endfunction
  endclass

endpackage
