// Results of the paired and counting modes, exact from the gate's integers

  localparam int MODE_TOTAL = 5;
  localparam int MODE_RAW = 6;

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

  // gated totalize between the partner's tick captures
  function automatic bit total_by_partner(ch_regs_t regs);
    return cfg_enable(regs) && cfg_mode(regs) == MODE_TOTAL && regs[S_CFG][6];
  endfunction

  class kt_ref_modes;

    // Result words the model predicts exactly from one channel's own records.
    // Ratio needs B's gate and ORs B's flags into the header, and a ratio job
    // that leaves without B carries dn and dt zero. Time interval and pulse
    // width need the triggered captures. So only epoch and gate (and for the
    // ratio samples and open_ts) are predicted there.
    // time interval, pulse width and raw streaming give no statistics
    static function bit has_stats(int mode);
      return !(mode inside {MODE_TI, MODE_PULSE, MODE_RAW});
    endfunction

    // Pulse width keeps samples, delta_count, delta_time and open_ts of its
    // tick stamps, as reciprocal mode does.
    static function bit [15:0] known_words(int mode);
      case (mode)
        MODE_RATIO: return 16'b1100_0000_0000_1110;
        MODE_TI: return 16'b0000_0000_0000_0110;
        MODE_PULSE: return 16'b1111_1100_0000_1110;
        default: return 16'hFFFF;
      endcase
    endfunction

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
      values.value1 = num == 0 ? BINARY64_INF : rational_to_binary64(den, num);
      values.value1_known = 1'b1;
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

    // Pulse width and duty from the sums of pulse_terms, in T/65536. The width
    // sum is given as its magnitude and sign.
    static function mode_values_t pulse_values(wide_t width_magnitude, bit width_negative, wide_t sum_period,
                                               longint unsigned n, bit [31:0] ftb);
      mode_values_t values = '{default: '0};
      if (n == 0 || sum_period == 0) return values;
      values.value0 = rational_to_binary64(width_magnitude, wide_t'(n) * (wide_t'(ftb) << 16));
      values.value1 = rational_to_binary64(width_magnitude, sum_period);
      if (width_magnitude != 0) begin
        values.value0[63] = width_negative;
        values.value1[63] = width_negative;
      end
      values.value1_known = 1'b1;
      return values;
    endfunction

    // One pulse measurement from r1 (configured edge E), f (the other edge) and
    // r2 (E again), with rising edges counted: p whole periods from r1 to r2,
    // pw of them before f. Width and period are in T/65536 and the width term
    // can go below zero on a jittered input.
    static function void pulse_terms(bit [63:0] ts_r1, bit [47:0] n_r1, bit [63:0] ts_f, bit [47:0] n_f,
                                     bit [63:0] ts_r2, bit [47:0] n_r2, bit falling,
                                     output longint signed width, output longint unsigned period,
                                     output longint unsigned periods);
      bit [47:0] whole = n_r2 - n_r1;
      bit [47:0] before_f = n_f - n_r1;
      longint unsigned pw;
      periods = 64'(whole);
      pw = 64'(before_f) - (falling ? 64'd1 : 64'd0);
      period = ts_r2 - ts_r1;
      width = longint'(periods * (ts_f - ts_r1) - pw * period);
    endfunction
  endclass

  // sums of one gate of a time interval or pulse width replay
  class kt_ref_gate_sums;
    bit [31:0] epoch;
    bit [31:0] gate;
    longint unsigned used;
    longint unsigned ambiguous;
    longint unsigned newer_epoch_ended;
    wide_t sum;
    wide_t sum_squares;
    bit [63:0] low = '1;
    bit [63:0] high = '0;
    wide_t width_up;
    wide_t width_down;
    bit [63:0] open_ts;
    bit [63:0] delta_time;
    bit [47:0] delta_count;

    // uncal and clamp of the A and B stamps of the intervals used
    bit uncal;
    bit clamp;

    // a result's flags hold the uncal and clamp of the interval stamps
    function bit flags_cover(bit [15:0] flags);
      return (flags[F_UNCAL] || !uncal) && (flags[F_CLAMP] || !clamp);
    endfunction

    function void add_interval(bit [63:0] interval);
      used++;
      sum += wide_t'(interval);
      sum_squares += wide_t'(interval) * wide_t'(interval);
      if (interval < low) low = interval;
      if (interval > high) high = interval;
    endfunction

    function void add_pulse(longint signed width, longint unsigned period, longint unsigned periods);
      longint unsigned size = width < 0 ? longint'(-width) : longint'(width);
      used += periods;
      sum += wide_t'(period);
      if (width < 0) width_down += wide_t'(size);
      else width_up += wide_t'(size);
    endfunction

    // time interval: mean and sample standard deviation, each rounded once
    function mode_values_t interval_result(bit [31:0] ftb);
      mode_values_t values = '{default: '0};
      wide_t spread_num;
      wide_t spread_den;
      longint unsigned divisor = used - 1;
      values.delta_count = 48'(used);
      values.samples = 32'(ambiguous);
      if (used == 0) return values;
      values.value0 = rational_to_binary64(sum, wide_t'(used) * (wide_t'(ftb) << 16));
      values.delta_time = low;
      values.open_ts = high;
      values.value1_known = 1'b1;
      if (used > 1) begin
        spread_num = wide_t'(used) * sum_squares - sum * sum;
        spread_den = (wide_t'(used) * wide_t'(divisor) * wide_t'(ftb) * wide_t'(ftb)) << 32;
        values.value1 = sqrt_rational_to_binary64(spread_num, spread_den);
      end
      return values;
    endfunction

    function mode_values_t total_result(bit [31:0] ftb);
      return kt_ref_modes::total_values(delta_count, delta_time, ftb);
    endfunction

    function mode_values_t pulse_result(bit [31:0] ftb);
      bit negative = width_down > width_up;
      wide_t magnitude = negative ? width_down - width_up : width_up - width_down;
      return kt_ref_modes::pulse_values(magnitude, negative, sum, used, ftb);
    endfunction
  endclass

  // Time interval as A's sequencer runs it, fed with the records of A and B
  // in the order the sequencer takes them. latest is L, the tick number of
  // A's latest tick record with its tick_channel, and every B record is
  // classed against it.
  localparam int TICK_OTHER = 0;
  localparam int TICK_CURRENT = 1;
  localparam int TICK_AHEAD = 2;

  class kt_ref_interval;
    int a_index;
    bit loaded;
    bit [31:0] epoch;
    bit [TICK_W-1:0] latest;
    int latest_channel;
    bit waiting;
    bit switch_start;
    bit empty_other;
    bit [63:0] start_ts;
    bit [31:0] start_epoch;
    bit [31:0] start_gate;
    bit start_uncal;
    bit start_clamp;
    int unsigned holdoff;

    // what one B record did
    int position;
    bit past;
    bit paired;
    bit ambiguous;
    bit checked;
    bit ended;
    bit rearm;
    bit [63:0] interval;

    function void clear();
      loaded = 1'b0;
      epoch = '0;
      latest = '0;
      latest_channel = -1;
      waiting = 1'b0;
      switch_start = 1'b0;
      empty_other = 1'b0;
    endfunction

    function new(int a_index = 0);
      this.a_index = a_index;
      clear();
    endfunction

    // A's token, which leaves L as it is
    function void a_token(bit [31:0] new_epoch, bit interval_mode);
      waiting = 1'b0;
      loaded = interval_mode;
      epoch = new_epoch;
    endfunction

    // A's tick record (stamp or empty, kind not TRIG), after any switch it
    // carries has loaded interval_mode and new_epoch
    function void a_tick(bit stamp, bit switch_record, bit [31:0] new_epoch, bit [31:0] gate, bit [63:0] ts,
                         bit interval_mode, int unsigned new_holdoff, bit [TICK_W-1:0] tick, int tick_channel,
                         bit uncal = 1'b0, bit clamp = 1'b0);
      loaded = interval_mode;
      epoch = new_epoch;
      latest = tick;
      latest_channel = tick_channel;
      waiting = interval_mode && stamp;
      empty_other = 1'b0;
      if (!waiting) return;
      switch_start = switch_record;
      start_ts = ts;
      start_epoch = new_epoch;
      start_gate = gate;
      start_uncal = uncal;
      start_clamp = clamp;
      holdoff = new_holdoff;
    endfunction

    // Class of a B record against L. While L is not a tick of A's own
    // schedule, every tick of A's schedule is after it. A newer epoch is
    // ahead only as A's active epoch, because a B that moved onto A's
    // schedule under an older commit still carries tick_channel A. A's
    // loaded epoch is ahead only from the partner of A's loaded settings,
    // because a new partner made such a record under its own old settings.
    function int classify(bit [31:0] b_epoch, int tick_channel, bit [TICK_W-1:0] tick, bit active_interval,
                          bit [31:0] active_epoch, bit loaded_partner = 1'b1);
      bit [TICK_W-1:0] distance = tick - latest;
      bit own = latest_channel == a_index;
      bit after = !own || (distance != 0 && !distance[TICK_W-1]);
      int age = $signed(b_epoch - epoch);
      bit loaded_ahead = age == 0 && loaded && loaded_partner;
      bit active_ahead = age > 0 && active_interval && b_epoch == active_epoch;
      if (tick_channel != a_index) return TICK_OTHER;
      if (own && age == 0 && tick == latest) return TICK_CURRENT;
      if (after && (loaded_ahead || active_ahead)) return TICK_AHEAD;
      return TICK_OTHER;
    endfunction

    // A B record. active_interval tells that A's active mode is time
    // interval; previous_count and previous_fall are of B's previous stamp.
    // moved marks a record of the new partner between A's switch cycle and
    // A's switch record, while the loaded settings still name the old one.
    function void b_record(bit stamp, bit trig, bit late, bit [31:0] b_epoch, int tick_channel, bit [TICK_W-1:0] tick,
                           bit fall, bit [63:0] ts, bit [47:0] count, bit have_previous, bit [47:0] previous_count,
                           bit previous_fall, bit active_interval, bit [31:0] active_epoch, bit moved = 1'b0);
      bit measuring = loaded && waiting;
      position = classify(b_epoch, tick_channel, tick, active_interval, active_epoch, !moved);
      past = measuring && longint'(ts - start_ts) >= longint'(holdoff) * 65536;
      paired = 1'b0;
      ambiguous = 1'b0;
      checked = 1'b0;
      ended = 1'b0;
      rearm = 1'b0;

      // The new partner's edges say nothing about the old partner's, so its
      // records leave the waiting measurement alone and an ahead stamp (of
      // A's active epoch only) just re-arms it.
      if (moved) begin
        rearm = stamp && position == TICK_AHEAD;
        return;
      end

      if (!stamp) begin
        if (position == TICK_CURRENT) waiting = 1'b0;
        else if (measuring) empty_other = 1'b1;
        return;
      end

      // the stamp table, left column while a measurement waits
      if (!measuring) begin
        rearm = position == TICK_AHEAD;
        return;
      end
      case (position)
        TICK_CURRENT: begin
          if (past) begin
            paired = 1'b1;
            interval = ts - start_ts;
            checked = trig || late;
            ambiguous = checked && (!have_previous || count - previous_count > 48'd1 || previous_fall != fall);
            waiting = 1'b0;
          end else begin
            rearm = 1'b1;
          end
        end
        TICK_AHEAD: begin
          rearm = 1'b1;
          ended = past;
        end
        default: ended = past;
      endcase
      if (ended) begin
        ambiguous = 1'b1;
        waiting = 1'b0;
      end
    endfunction

    // A record of the partner of A's loaded settings after A's switch moved
    // the pair, up to A's switch stamp. Only a current record answers the
    // waiting measurement, and none re-arms the old partner, so a stamp before
    // the threshold ends the measurement as ambiguous.
    function void old_partner_record(bit stamp, bit trig, bit late, bit [31:0] b_epoch, int tick_channel,
                                     bit [TICK_W-1:0] tick, bit fall, bit [63:0] ts, bit [47:0] count,
                                     bit have_previous, bit [47:0] previous_count, bit previous_fall);
      bit measuring = loaded && waiting;
      position = classify(b_epoch, tick_channel, tick, 1'b0, epoch);
      past = measuring && longint'(ts - start_ts) >= longint'(holdoff) * 65536;
      paired = 1'b0;
      ambiguous = 1'b0;
      checked = 1'b0;
      ended = 1'b0;
      rearm = 1'b0;
      if (position != TICK_CURRENT || !measuring) return;

      if (!stamp) begin
        waiting = 1'b0;
        return;
      end
      if (past) begin
        paired = 1'b1;
        interval = ts - start_ts;
        checked = trig || late;
        ambiguous = checked && (!have_previous || count - previous_count > 48'd1 || previous_fall != fall);
      end else begin
        ended = 1'b1;
        ambiguous = 1'b1;
      end
      waiting = 1'b0;
    endfunction
  endclass

  // Time interval and pulse width gates replayed from the records of the
  // channels as the sequencer takes them (by response cycle, A before B).
  class kt_ref_replay;
    kt_ref_gate_sums gates[$];
    kt_ref_gate_sums totals[$];
    int unsigned edge_errors;

    function kt_ref_gate_sums gate_of(bit [31:0] epoch, bit [31:0] gate);
      kt_ref_gate_sums sums;
      foreach (gates[i]) if (gates[i].epoch == epoch && gates[i].gate == gate) return gates[i];
      sums = new();
      sums.epoch = epoch;
      sums.gate = gate;
      gates.push_back(sums);
      return sums;
    endfunction

    function kt_ref_gate_sums find(bit [31:0] epoch, bit [31:0] gate);
      foreach (gates[i]) if (gates[i].epoch == epoch && gates[i].gate == gate) return gates[i];
      return null;
    endfunction

    // A pulse width gate is found by its opening stamp as well, because one
    // epoch can hold two gates of the same index. A follower that a commit
    // moves stays in its old epoch while the old partner's switching boundary
    // opens gate 0 again.
    function kt_ref_gate_sums find_opened(bit [31:0] epoch, bit [31:0] gate, bit [63:0] open_ts);
      foreach (gates[i])
        if (gates[i].epoch == epoch && gates[i].gate == gate && gates[i].open_ts == open_ts) return gates[i];
      return null;
    endfunction

    // a measurement that A's sequencer paired or ended as ambiguous
    function void interval_taken(kt_ref_interval sequencer, bit b_uncal, bit b_clamp);
      kt_ref_gate_sums sums = gate_of(sequencer.start_epoch, sequencer.start_gate);
      if (sequencer.ambiguous) begin
        sums.ambiguous++;
        return;
      end
      sums.add_interval(sequencer.interval);
      sums.uncal |= sequencer.start_uncal || b_uncal;
      sums.clamp |= sequencer.start_clamp || b_clamp;
    endfunction

    // r1 from a tick stamp of edge E, f the first triggered stamp of the other
    // edge after it, r2 the first triggered stamp of E after f
    function void pulse(hist_t records[$], bit falling);
      bit falls[bit [31:0]];
      foreach (records[i]) falls[records[i].epoch] = falling;
      pulse_epochs(records, falls);
    endfunction

    // Triggers are matched to TRIG records by counting: only the record that
    // answers the latest trigger moves the measurement, and only TRIG records
    // of the loaded epoch (that of the last tick record or token) answer. A
    // switch record or a token clears the count. A tick stamp of an epoch in
    // falls (the pulse width epochs) starts a new measurement, and a tick
    // stamp of any other epoch, an empty record or a token abandons it. Each
    // trigger's edge is that of its measurement's epoch, and a TRIG record of
    // another edge counts in edge_errors.
    //
    // Gates follow the tick records alone. A tick stamp opens a gate when none
    // is open, on a boundary, or when it carries a new epoch (a switch whose
    // arm has no boundary flag). An empty boundary or switch record and a
    // token close the gate. A measurement belongs to the gate open at its r1,
    // whatever gate index r1 carries, because a moved follower's ticks carry
    // the indices of the schedule it moved onto.
    function void pulse_epochs(hist_t records[$], bit falls[bit [31:0]]);
      int state = 0;
      bit sent[$];
      bit loaded_known = 1'b0;
      bit [31:0] loaded = '0;
      bit falling = 1'b0;
      hist_t r1;
      hist_t f;
      kt_ref_gate_sums open_gate;
      kt_ref_gate_sums r1_gate;
      longint signed width;
      longint unsigned period;
      longint unsigned periods;
      edge_errors = 0;
      foreach (records[i]) begin
        hist_t record = records[i];
        bit latest = 1'b0;
        bit switched;
        if (record.kind == REC_KIND_TOKEN) begin
          state = 0;
          sent.delete();
          loaded = record.epoch;
          loaded_known = 1'b1;
          open_gate = null;
          continue;
        end
        switched = !record.trig && (!loaded_known || record.epoch != loaded);
        if (switched) begin
          sent.delete();
          loaded = record.epoch;
          loaded_known = 1'b1;
        end

        // gate of the tick records
        if (!record.trig && record.kind == REC_KIND_STAMP) begin
          if (open_gate == null || record.boundary || record.epoch != open_gate.epoch) begin
            open_gate = new();
            open_gate.epoch = record.epoch;
            open_gate.gate = record.gate;
            open_gate.open_ts = record.ts;
            gates.push_back(open_gate);
          end
        end else if (!record.trig && (record.boundary || switched)) begin
          open_gate = null;
        end

        if (record.trig && record.epoch == loaded && sent.size() > 0) begin
          bit expected = sent.pop_front();
          if (record.kind == REC_KIND_STAMP && record.fall != expected) edge_errors++;
          latest = sent.size() == 0;
        end
        if (record.kind != REC_KIND_STAMP) begin
          state = 0;
        end else if (!record.trig && !falls.exists(record.epoch)) begin
          state = 0;
        end else if (!record.trig) begin
          r1 = record;
          r1_gate = open_gate;
          falling = falls[record.epoch];
          state = 1;
          sent.push_back(!falling);
        end else if (latest && state == 1) begin
          f = record;
          state = 2;
          sent.push_back(falling);
        end else if (latest && state == 2) begin
          kt_ref_modes::pulse_terms(r1.ts, r1.count, f.ts, f.count, record.ts, record.count, falling, width,
                                    period, periods);
          r1_gate.add_pulse(width, period, periods);
          state = 0;
        end
      end
    endfunction

    // Gated totalize by the partner: every triggered stamp of the counted
    // channel closes the gate opened by the one before it. An empty TRIG
    // record of the open gate's epoch and a token close it as well, and an
    // empty tick record only flags it missed.
    function void total_partner(hist_t records[$]);
      bit open = 1'b0;
      hist_t first;
      foreach (records[i]) begin
        hist_t record = records[i];
        if (record.kind == REC_KIND_TOKEN) begin
          open = 1'b0;
          continue;
        end
        if (record.kind != REC_KIND_STAMP) begin
          if (record.trig && open && record.epoch == first.epoch) open = 1'b0;
          continue;
        end
        if (!record.trig) continue;
        if (open && record.epoch == first.epoch) begin
          kt_ref_gate_sums sums = new();
          sums.epoch = first.epoch;
          sums.gate = first.gate;
          sums.open_ts = first.ts;
          sums.delta_time = record.ts - first.ts;
          sums.delta_count = record.count - first.count;
          totals.push_back(sums);
        end
        first = record;
        open = 1'b1;
      end
    endfunction

    function kt_ref_gate_sums total_at(bit [63:0] open_ts);
      foreach (totals[i]) if (totals[i].open_ts == open_ts) return totals[i];
      return null;
    endfunction
  endclass
