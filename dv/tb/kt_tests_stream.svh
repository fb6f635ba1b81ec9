// Top-level tests of the record stream, the ring writer, the paired and counting modes,
// statistics blocks and reconfiguration under load

localparam int unsigned FLAG_AMBIGUOUS = 8;
localparam bit [3:0] REFUSE_STREAM = 4'd6;

localparam bit [31:0] STREAM_RING_BASE = 32'h1000_0000;
localparam bit [31:0] RESULT_RING_BASE = 32'h2000_0000;

// Result checks of modes 2 to 6 against the macro models' true edges. The
// reciprocal checks of the environment do not apply to these modes.
class kt_mode_check;

  kt_env env;
  int unsigned checked[8];

  // A test that pauses a counted input without a timeout gets clean gates
  // whose rate is not the input's, so only their exact values are checked.
  bit input_paused[NUM_CH];

  // Ratio results against the partner's own gate of the same epoch and index,
  // exactly, once both have arrived; returns how many could be paired
  function int unsigned check_ratios(string what);
    int unsigned paired = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int i = 0; i < env.results[ch].size(); i++) begin
        kt_result_t a = env.results[ch][i].record;
        kt_ch_settings used = env.settings_of(ch, a.epoch);
        kt_result_flags_t flags = a.header.flags;
        if (used == null || used.mode != 3'd2) continue;
        if (flags.no_data) begin
          env.check(a.delta_count == 0 && a.delta_time == 0,
                    $sformatf("%s: no-data ratio of channel %0d epoch %0d gate %0d with dn %0d dt %0d", what, ch,
                              a.epoch, a.gate, a.delta_count, a.delta_time));
          continue;
        end
        for (int j = 0; j < env.results[used.partner].size(); j++) begin
          kt_result_t b = env.results[used.partner][j].record;
          kt_result_flags_t b_flags;
          mode_values_t values;
          if (b.epoch != a.epoch || b.gate != a.gate || b.header.flags.no_data) continue;
          values = kt_ref_modes::ratio_values(a.delta_count[47:0], a.delta_time, b.delta_count[47:0],
                                              b.delta_time, used.nominal);
          env.check(a.value0 == values.value0 && a.value1 == values.value1 && a.deviation == values.deviation,
                    $sformatf("%s: ratio of channel %0d epoch %0d gate %0d: 0x%016h 0x%016h %0d, expected 0x%016h 0x%016h %0d from B's gate",
                              what, ch, a.epoch, a.gate, a.value0, a.value1, $signed(a.deviation),
                              values.value0, values.value1, $signed(values.deviation)));
          // B's saturated bit comes from B's own deviation and is not a gate flag
          b_flags = b.header.flags;
          b_flags.saturated = 1'b0;
          env.check((a.header.flags & b_flags) == b_flags,
                    $sformatf("%s: ratio flags 0x%03h do not hold B's gate flags 0x%03h", what, a.header.flags,
                              b_flags));
          paired++;
          break;
        end
      end
    end
    return paired;
  endfunction

  // Time interval results against the sums of the model's sequencer, and
  // pulse width results against a replay of the records the model saw. The
  // edge of a pulse width channel may not change between epochs.
  function int unsigned check_replay(int ch, string what);
    kt_ref_replay replay = new();
    kt_ch_settings used = env.settings[ch];
    int unsigned compared = 0;
    if (used.mode == 3'd3)
      replay = env.model.channels[ch].interval_gates;
    else
      replay.pulse(env.model.stream.history[ch], used.fall_edge);
    for (int i = 0; i < env.results[ch].size(); i++) begin
      kt_result_t record = env.results[ch][i].record;
      kt_result_flags_t flags = record.header.flags;
      kt_ref_gate_sums sums = used.mode == 3'd3 ? replay.find(record.epoch, record.gate)
                                                : replay.find_opened(record.epoch, record.gate, record.open_ts);
      kt_ch_settings epoch_settings = env.settings_of(ch, record.epoch);
      mode_values_t values;
      string where = $sformatf("%s: channel %0d epoch %0d gate %0d", what, ch, record.epoch, record.gate);
      if (epoch_settings == null || epoch_settings.mode != used.mode) continue;
      if (flags.partial || flags.no_signal || flags.short_gate || flags.gap) continue;
      if (sums == null) begin
        env.check(flags.no_data, $sformatf("%s: a result where the replay has no measurement", where));
        continue;
      end
      if (used.mode == 3'd3) begin
        values = sums.interval_result(env.epoch_ftb[ch][record.epoch]);
        env.check(flags.no_data == (sums.used == 0) && flags.ambiguous == (sums.ambiguous != 0),
                  $sformatf("%s: no-data %0d ambiguous %0d, replay used %0d left out %0d", where, flags.no_data,
                            flags.ambiguous, sums.used, sums.ambiguous));
        if (sums.used != 0) begin
          env.check(record.value0 == values.value0 && record.delta_count[47:0] == values.delta_count
                    && record.samples == values.samples && record.delta_time == values.delta_time
                    && record.open_ts == values.open_ts,
                    $sformatf("%s: mean 0x%016h n %0d ambiguous %0d min %0d max %0d, replay 0x%016h %0d %0d %0d %0d",
                              where, record.value0, record.delta_count, record.samples, record.delta_time,
                              record.open_ts, values.value0, values.delta_count, values.samples,
                              values.delta_time, values.open_ts));
          env.check(record.value1 == values.value1,
                    $sformatf("%s: spread 0x%016h (%0.15g s), replay 0x%016h (%0.15g s)", where, record.value1,
                              $bitstoreal(record.value1), values.value1, $bitstoreal(values.value1)));
          env.check(sums.flags_cover(record.header.flags),
                    $sformatf("%s: flags 0x%03h, the stamps of the intervals used carry uncal %0d clamp %0d", where,
                              record.header.flags, sums.uncal, sums.clamp));
        end
      end else begin
        values = sums.pulse_result(env.epoch_ftb[ch][record.epoch]);
        env.check(flags.no_data == (sums.used == 0), $sformatf("%s: no-data %0d, replay n %0d", where,
                                                               flags.no_data, sums.used));
        if (sums.used != 0)
          env.check(record.value0 == values.value0 && record.value1 == values.value1 && record.deviation == 0,
                    $sformatf("%s: width 0x%016h duty 0x%016h, replay 0x%016h 0x%016h", where, record.value0,
                              record.value1, values.value0, values.value1));
      end
      compared++;
    end
    return compared;
  endfunction

  // Pulse width results of a channel whose edge changes between epochs,
  // against a replay with each epoch's own edge; returns the results
  // compared. Gates are matched by their opening stamp, and gates flagged
  // spacing are left out.
  function int unsigned check_pulse_epochs(int ch, string what);
    kt_ref_replay replay = new();
    bit falls[bit [31:0]];
    int unsigned compared = 0;
    int unsigned epoch;
    if (env.epoch_settings[ch].first(epoch) != 0) begin
      do if (env.epoch_settings[ch][epoch].mode == 3'd4) falls[epoch] = env.epoch_settings[ch][epoch].fall_edge;
      while (env.epoch_settings[ch].next(epoch) != 0);
    end
    replay.pulse_epochs(env.model.stream.history[ch], falls);
    env.check(replay.edge_errors == 0,
              $sformatf("%s: %0d triggered captures of channel %0d took another edge than their measurement's epoch",
                        what, replay.edge_errors, ch));
    for (int i = 0; i < env.results[ch].size(); i++) begin
      kt_result_t record = env.results[ch][i].record;
      kt_result_flags_t flags = record.header.flags;
      kt_ch_settings used = env.settings_of(ch, record.epoch);
      kt_ref_gate_sums sums = replay.find_opened(record.epoch, record.gate, record.open_ts);
      mode_values_t values;
      string where = $sformatf("%s: channel %0d epoch %0d gate %0d", what, ch, record.epoch, record.gate);
      if (used == null || used.mode != 3'd4 || flags.spacing) continue;
      compared++;
      if (sums == null || sums.used == 0) begin
        env.check(flags.no_data, $sformatf("%s: a result where the replay has no measurement", where));
        continue;
      end
      values = sums.pulse_result(env.epoch_ftb[ch][record.epoch]);
      env.check(!flags.no_data && record.value0 == values.value0 && record.value1 == values.value1
                && record.deviation == 0,
                $sformatf("%s: width 0x%016h duty 0x%016h flags 0x%03h, replay 0x%016h 0x%016h over %0d periods",
                          where, record.value0, record.value1, record.header.flags, values.value0, values.value1,
                          sums.used));
    end
    return compared;
  endfunction

  // the skew between A and B that a time interval test set up
  bit  expected_skew_known;
  real expected_skew_s;

  function new(kt_env env);
    this.env = env;
  endfunction

  function bit near(real seen, real expected, real tolerance);
    real diff = seen - expected;
    if (diff < 0.0) diff = -diff;
    return diff <= tolerance;
  endfunction

  // the first true capture of a channel at or after a true time, -1 if none
  function int capture_at_or_after(int ch, real time_ps, int unsigned reset_gen, bit fall);
    for (int i = 0; i < env.fe[ch].captures.size(); i++) begin
      kt_fe_capture_t capture = env.fe[ch].captures[i];
      if (capture.cal || capture.in_reset || capture.reset_gen != reset_gen || capture.fall != fall) continue;
      if (capture.edge_ps >= time_ps) return i;
    end
    return -1;
  endfunction

  function real stamp_ps(bit [63:0] stamp);
    return real'(stamp) / 65536.0 * env.cfg.period_ps;
  endfunction

  function void check(int ch, int index, kt_ch_settings used, bit [31:0] ftb);
    kt_result_t record = env.results[ch][index].record;
    kt_result_flags_t flags = record.header.flags;
    string where = $sformatf("channel %0d mode %0d epoch %0d gate %0d", ch, used.mode, record.epoch, record.gate);
    mode_values_t values;
    real value0 = $bitstoreal(record.value0);
    real value1 = $bitstoreal(record.value1);
    real span_ps;
    real tolerance;
    real expected;
    real duty;
    kt_signal partner_signal;
    kt_signal own_signal;

    checked[used.mode]++;
    own_signal = env.fe[ch].input_signal;
    partner_signal = env.fe[used.partner].input_signal;
    env.check(record.header.kind == RESULT_GATE && record.header.channel == 2'(ch)
              && record.header.mode == used.mode && flags.spare == 0,
              $sformatf("%s: header 0x%08h", where, record.header));
    env.check(used.mode != 6, $sformatf("%s: raw streaming gave a result", where));
    env.check(used.mode == 3 || !flags.ambiguous, $sformatf("%s: ambiguous outside time interval", where));
    // A gate flagged missed lost edges, so its rate is not the input's own.
    if (flags.no_data || flags.partial || flags.no_signal || flags.short_gate || flags.missed) return;

    span_ps = real'(record.delta_time) / 65536.0 * env.cfg.period_ps;
    case (used.mode)
      // gated totalize: values follow exactly from dn and dt
      5: begin
        values = kt_ref_modes::total_values(record.delta_count[47:0], record.delta_time, ftb);
        env.check(record.value0 == values.value0 && record.value1 == values.value1,
                  $sformatf("%s: value0 0x%016h value1 0x%016h, expected 0x%016h 0x%016h", where,
                            record.value0, record.value1, values.value0, values.value1));
        expected = real'(record.delta_count) / (span_ps * 1.0e-12);
        env.check(input_paused[ch] || span_ps > 0.0 && near(expected, own_signal.freq_hz * (1.0 + own_signal.offset),
                                         own_signal.freq_hz * 3.0e-3 + 2.0e12 / span_ps),
                  $sformatf("%s: %0d events in %0.1f ns against an input of %0.6g Hz", where,
                            record.delta_count, span_ps / 1000.0, own_signal.freq_hz));
      end
      // ratio A/B against the true frequencies; stamps are uncalibrated
      2: begin
        expected = own_signal.freq_hz * (1.0 + own_signal.offset)
                   / (partner_signal.freq_hz * (1.0 + partner_signal.offset));
        tolerance = expected * (4.0 * env.stamp_tolerance_ps / span_ps + 1.0e-6);
        env.check(input_paused[ch] || input_paused[used.partner] || span_ps > 0.0 && near(value0, expected, tolerance),
                  $sformatf("%s: ratio %0.12g, true %0.12g", where, value0, expected));
        expected = (value0 * 65536.0 / real'(used.nominal) - 1.0) * 281474976710656.0;
        env.check(flags.saturated || near(real'($signed(record.deviation)), expected,
                                          1.0e-9 * (expected < 0 ? -expected : expected) + 1024.0),
                  $sformatf("%s: deviation %0d for ratio %0.15g", where, $signed(record.deviation), value0));
      end
      // time interval: mean, spread and extremes against the true skew
      3: begin
        tolerance = 2.0 * env.stamp_tolerance_ps * 1.0e-12;
        env.check(flags.ambiguous == (record.samples != 0),
                  $sformatf("%s: ambiguous flag %0d with %0d left out", where, flags.ambiguous, record.samples));
        env.check(record.delta_count != 0 || flags.ambiguous,
                  $sformatf("%s: no measurement and not ambiguous", where));
        if (record.delta_count != 0) begin
          env.check(record.delta_time <= record.open_ts,
                    $sformatf("%s: minimum %0d above maximum %0d", where, record.delta_time, record.open_ts));
          env.check(value0 >= real'(record.delta_time) / (real'(ftb) * 65536.0) - 1.0e-15
                    && value0 <= real'(record.open_ts) / (real'(ftb) * 65536.0) + 1.0e-15,
                    $sformatf("%s: mean %0.6g s outside [min, max]", where, value0));
          env.check(value1 >= 0.0, $sformatf("%s: negative spread %0.6g", where, value1));
          env.check(record.delta_count != 1 || record.value1 == 64'h0,
                    $sformatf("%s: one measurement with spread 0x%016h", where, record.value1));
          env.check(record.deviation == 0, $sformatf("%s: deviation %0d", where, $signed(record.deviation)));
          env.check(record.delta_count != 1 || record.delta_time == record.open_ts,
                    $sformatf("%s: one measurement with minimum %0d and maximum %0d", where,
                              record.delta_time, record.open_ts));
          env.check(real'(record.delta_time) >= real'(used.holdoff) * 65536.0,
                    $sformatf("%s: minimum interval %0d inside the holdoff of %0d cycles", where,
                              record.delta_time, used.holdoff));
          if (expected_skew_known) begin
            env.check(near(value0, expected_skew_s, tolerance),
                      $sformatf("%s: mean interval %0.6g s, true %0.6g s", where, value0, expected_skew_s));
          end
        end
      end
      // pulse width and duty against the input's duty cycle; on the falling edge the width is the low time
      4: begin
        duty = used.fall_edge ? 1.0 - own_signal.duty : own_signal.duty;
        expected = duty / (own_signal.freq_hz * (1.0 + own_signal.offset));
        env.check(near(value0, expected, 2.0 * env.stamp_tolerance_ps * 1.0e-12),
                  $sformatf("%s: width %0.6g s, true %0.6g s", where, value0, expected));
        env.check(near(value1, duty, 2.0 * env.stamp_tolerance_ps * 1.0e-12 * own_signal.freq_hz + 1.0e-6),
                  $sformatf("%s: duty %0.6g, true %0.6g", where, value1, duty));
      end
      default: begin
      end
    endcase
  endfunction

endclass

virtual class kt_stream_test extends kt_test;

  kt_ring_check rings;
  kt_mode_check mode_check;
  int unsigned  stream_log2 = 16;
  int unsigned  result_log2 = 14;

  function new(kt_env env);
    super.new(env);
    rings = env.rings;
    mode_check = env.mode_check;
  endfunction

  // globals of both rings, committed with the global bit alone
  task setup_rings(bit stream_on = 1'b1, bit result_on = 1'b1, bit [31:0] stream_wm = 32'd2048,
                   bit [31:0] result_wm = 32'd2048);
    bit err;
    env.write_reg(REG_STREAM_BASE, STREAM_RING_BASE, err);
    env.write_reg(REG_STREAM_SIZE, stream_log2, err);
    env.write_reg(REG_STREAM_WM, stream_wm, err);
    env.write_reg(REG_RESULT_BASE, RESULT_RING_BASE, err);
    env.write_reg(REG_RESULT_SIZE, result_log2, err);
    env.write_reg(REG_RESULT_WM, result_wm, err);
    env.write_reg(REG_DMA_CTRL, {30'd0, result_on, stream_on}, err);
    env.memory.expect_idle = 1'b0;
    env.model.stream.live = 1'b1;
    rings.configure(0, STREAM_RING_BASE, stream_log2, stream_wm, stream_on);
    rings.configure(1, RESULT_RING_BASE, result_log2, result_wm, result_on);
    env.commit_ok(4'b0000, 1'b1);
    env.read_expect(REG_DMA_CTRL + GLOBAL_ACTIVE_OFFSET, {30'd0, result_on, stream_on}, 32'hFFFF_FFFF,
                    "active DMA_CTRL after the global commit");
    env.read_expect(REG_STREAM_SIZE + GLOBAL_ACTIVE_OFFSET, stream_log2, 32'hFFFF_FFFF,
                    "active STREAM_SIZE after the global commit");
    rings.start();
  endtask

  function kt_ch_settings streaming(int ch, int unsigned sample, int unsigned gate, real hz, int mode = 0);
    kt_ch_settings value;
    value = recip(ch, sample, gate, hz, sample + 20_000);
    value.stream = 1'b1;
    value.mode = 3'(mode);
    return value;
  endfunction

  // stop everything, let the rings drain and check that nothing is missing
  task stop_and_drain(bit [3:0] mask, string what, bit expect_no_loss = 1'b1);
    stop_channels(mask, 20_000);
    env.wait_cycles(3_000);
    rings.drain(200_000, what);
    if (expect_no_loss) begin
      env.check(rings.rings[0].lost == 0 && rings.rings[0].overflow_records == 0,
                $sformatf("%s: %0d stream records lost, %0d overflow records", what, rings.rings[0].lost,
                          rings.rings[0].overflow_records));
    end
    env.note(rings.summary());
  endtask

  // STREAM_LOST read back to back around an error stop, with the cycle in
  // which each read completed, and the reads that fell right before and on
  // the cycle of LOST's step
  longint unsigned lost_cycles[$];
  bit [31:0]       lost_values[$];
  int unsigned     reads_before_step;
  int unsigned     reads_on_step;

  // until 12 cycles after the planned error response, for at most 3,000 cycles
  task poll_stop_lost();
    kt_apb_result_t result;
    longint unsigned start = env.sys.cycle;
    lost_cycles.delete();
    lost_values.delete();
    while (env.sys.cycle < start + 3_000
           && (env.memory.plan != PLAN_OFF || env.sys.cycle < env.memory.plan_error_cycle + 12)) begin
      env.host.next_gap = 0;
      env.host.read(REG_STREAM_LOST, result);
      if (result.aborted || result.err) continue;
      lost_cycles.push_back(result.cycle);
      lost_values.push_back(result.rdata);
    end
  endtask

  // The stream bursts outstanding at the error response in cycle `response`
  // must hold the records from HEAD to the end of the last burst issued, and
  // write nothing else past HEAD. STREAM_LOST reads `lost_start` up to the
  // cycle after the response and `lost_start` plus those records from two cycles after
  // it. Returns the records.
  function int unsigned check_stop_lost(longint unsigned response, bit [31:0] lost_start, bit [31:0] head,
                                        bit [31:0] ring_base, string what);
    bit [31:0] size = rings.rings[0].size;
    bit [31:0] last_end = head;
    longint unsigned last_valid = 0;
    int unsigned records = 0;
    int unsigned open = 0;
    kt_axi_burst_t bursts[$];

    foreach (env.memory.addresses[i]) if (env.memory.addresses[i].ring == 0) open++;
    foreach (env.memory.responses[i]) if (env.memory.responses[i].ring == 0) open++;
    env.check(open == 0 && !env.memory.aw_waiting,
              $sformatf("%s: every stream burst out at the error response answered (%0d open)", what, open));
    foreach (env.memory.finished[i])
      if (env.memory.finished[i].ring == 0 && env.memory.finished[i].valid_cycle <= response
          && env.memory.finished[i].response_cycle >= response)
        bursts.push_back(env.memory.finished[i]);

    foreach (bursts[i]) begin
      bit [31:0] offset = (bursts[i].addr - ring_base) & (size - 1);
      bit [31:0] bytes = (32'(bursts[i].len) + 1) * 8;
      records += bytes / SREC_BYTES;
      env.check(bursts[i].addr >= ring_base && bursts[i].addr - ring_base < size,
                $sformatf("%s: burst at 0x%08h out at the error lies in the stopped ring at 0x%08h", what,
                          bursts[i].addr, ring_base));
      if (bursts[i].valid_cycle >= last_valid) begin
        last_valid = bursts[i].valid_cycle;
        last_end = (offset + bytes) & (size - 1);
      end
    end
    env.check(records == ((last_end - head) & (size - 1)) / SREC_BYTES,
              $sformatf("%s: %0d records in the bursts out at the error, %0d from HEAD 0x%08h to the end 0x%08h of the last one issued",
                        what, records, ((last_end - head) & (size - 1)) / SREC_BYTES, head, last_end));
    foreach (bursts[i]) begin
      bit [31:0] offset = (bursts[i].addr - ring_base) & (size - 1);
      bit [31:0] bytes = (32'(bursts[i].len) + 1) * 8;
      env.check(((offset - head) & (size - 1)) + bytes <= records * SREC_BYTES,
                $sformatf("%s: burst at offset 0x%08h of %0d bytes inside the %0d records from HEAD 0x%08h", what,
                          offset, bytes, records, head));
    end

    foreach (lost_cycles[i]) begin
      bit [31:0] expected = lost_cycles[i] >= response + 2 ? lost_start + records : lost_start;
      env.check(lost_values[i] == expected,
                $sformatf("%s: STREAM_LOST %0d in cycle %0d, %0d expected with the error response in %0d", what,
                          lost_values[i], lost_cycles[i], expected, response));
      if (lost_cycles[i] == response + 1) reads_before_step++;
      if (lost_cycles[i] == response + 2) reads_on_step++;
    end
    env.check(lost_cycles.size() != 0 && lost_cycles[0] <= response + 1 && lost_cycles[$] >= response + 2,
              $sformatf("%s: STREAM_LOST read both before and after its step for the error response in %0d", what,
                        response));
    env.note($sformatf("%s: %0d records in %0d bursts out at the error response in %0d, STREAM_LOST from %0d, read in %0d cycles from %0d to %0d",
                       what, records, bursts.size(), response, lost_start, lost_cycles.size(),
                       lost_cycles.size() != 0 ? lost_cycles[0] : 0, lost_cycles.size() != 0 ? lost_cycles[$] : 0));
    return records;
  endfunction

  // some round read LOST in the cycle before its step and some in the cycle of it
  function void check_step_reached();
    env.note($sformatf("STREAM_LOST read in the cycle after an error response %0d times, two cycles after it %0d times",
                       reads_before_step, reads_on_step));
    env.check(reads_before_step != 0 && reads_on_step != 0,
              "reached: STREAM_LOST read one and two cycles after an error response");
  endfunction

  // the slowest memory that the streaming target names
  function void slow_memory();
    env.memory.w_ready_chance = 0.25;
    env.memory.aw_ready_chance = 0.25;
    env.memory.stall_chance = 0.0005;
    env.memory.stall_max = 480;
  endfunction

  // until a stream burst is in flight, for at most 20,000 cycles
  task wait_for_burst(string what);
    int unsigned waited = 0;
    while (env.memory.addresses.size() == 0 && env.memory.outstanding[0] == 0 && waited < 20_000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.check(waited < 20_000, $sformatf("%s: a stream burst in flight", what));
  endtask

  function void expect_mode_checked(int mode, string what);
    env.check(env.mode_check.checked[mode] > 0, $sformatf("%s: no result of mode %0d was checked", what, mode));
  endfunction

endclass

// records in kt_dma's stream FIFO
localparam int unsigned STREAM_FIFO_DEPTH = 256;

// Four channels at 1 MS/s into a memory that takes one beat in four and stalls
// up to 5 us. `cycles` sets the length; the long form is the streaming target.
class kt_test_stream_four extends kt_stream_test;
  longint unsigned cycles;

  function new(kt_env env, longint unsigned cycles);
    super.new(env);
    this.cycles = cycles;
  endfunction

  function longint unsigned budget();
    return cycles + 400_000;
  endfunction

  task body();
    slow_memory();
    collect(4'b1111);
    setup_rings();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, 5.0e6 * real'(ch + 1), env.fe[ch].rng.range(-20.0e-6, 20.0e-6), 10.0, 1.0e-9);
      env.settings[ch] = streaming(ch, 96, 100, 5.0e6 * real'(ch + 1));
    end
    start_channels(4'b1111);
    env.wait_cycles(cycles);
    stop_and_drain(4'b1111, "four channels at 1 MS/s");
    env.check(env.memory.stall_count > 0, "the memory stalled at least once");
    env.check(env.memory.outstanding_max[0] >= 4,
              $sformatf("at most %0d stream bursts were outstanding, at least four expected",
                        env.memory.outstanding_max[0]));
    env.check(env.sys.stream_fifo_peak > 0 && env.sys.stream_fifo_peak < STREAM_FIFO_DEPTH,
              $sformatf("the stream FIFO held records and was never full (highest fill %0d)",
                        env.sys.stream_fifo_peak));
    $display("STREAMING highest stream ring fill %0d of %0d bytes, highest stream FIFO fill %0d of %0d records, %0d records, %0d lost",
             rings.rings[0].fill_max, rings.rings[0].size, env.sys.stream_fifo_peak, STREAM_FIFO_DEPTH,
             rings.rings[0].records, rings.rings[0].lost);
  endtask
endclass

// the stream across the 2^64 wrap of timestamps, with markers on both sides
class kt_test_stream_wrap extends kt_stream_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 600_000;
  endfunction

  task body();
    if (!needs(env.cfg.coarse_preset >= 64'hFFFF_FFFF_0000, "COARSE_PRESET just below 2^48")) return;
    collect(4'b1111);
    setup_rings();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, 3.0e6 + 1.0e6 * real'(ch));
      env.settings[ch] = streaming(ch, 96 * (ch + 1), 20, 3.0e6 + 1.0e6 * real'(ch));
    end
    start_channels(4'b1111);
    env.wait_cycles(20_000);
    env.settings[1] = streaming(1, 192, 10, 4.0e6);
    start_channels(4'b0010);
    env.wait_cycles(20_000);
    stop_and_drain(4'b1111, "stream across the timestamp wrap");
    env.check(env.sys.cycle > 64'd281474976710656, "the run crossed the coarse wrap");
  endtask
endclass

// software stops reading, the ring fills, a commit arrives while it is full,
// then reading resumes: the overflow record must stand for exactly the lost records
class kt_test_ring_full extends kt_stream_test;
  function new(kt_env env);
    super.new(env);
    stream_log2 = 12;
  endfunction

  function longint unsigned budget();
    return 600_000;
  endfunction

  task body();
    bit [31:0] status;
    bit [31:0] head;
    bit err;
    collect(4'b0011);
    setup_rings();
    for (int ch = 0; ch < 2; ch++) begin
      signal(ch, 8.0e6 + 1.0e6 * real'(ch));
      env.settings[ch] = streaming(ch, 96, 50, 8.0e6 + 1.0e6 * real'(ch));
    end
    start_channels(4'b0011);
    rings.hold_tail[0] = 1'b1;
    env.wait_cycles(30_000);
    env.read_reg(REG_STREAM_HEAD, head, err);
    env.check(((head - rings.rings[0].tail) & (rings.rings[0].size - 1)) == rings.rings[0].size - SREC_BYTES,
              $sformatf("stream ring full: head 0x%03h tail 0x%03h", head, rings.rings[0].tail));

    // a commit while the ring is full still completes
    env.settings[0] = streaming(0, 192, 25, 8.0e6);
    env.set_channel(0, env.settings[0]);
    env.commit_ok(4'b0001);
    env.wait_not_pending(4'b0001, 20_000, "commit while the ring is full");
    env.wait_cycles(5_000);

    env.read_reg(REG_STATUS, status, err);
    env.check(status[ST_STREAM_OVF], "STREAM_OVF set after records were dropped");
    env.read_reg(REG_STREAM_LOST, head, err);
    env.check(head != 0, "STREAM_LOST counts the dropped records");
    rings.hold_tail[0] = 1'b0;
    env.wait_cycles(20_000);
    stop_and_drain(4'b0011, "ring full", 1'b0);
    env.check(rings.rings[0].overflow_records != 0, "an overflow record was written after the loss");
    env.check(rings.rings[0].overflow_lost == uint64_t'(rings.rings[0].lost),
              $sformatf("overflow records count %0d lost, LOST reads %0d", rings.rings[0].overflow_lost,
                        rings.rings[0].lost));
  endtask
endclass

// the stream ring moves while bursts are in flight; OLD_HEAD is the old ring's
// final head and the new ring continues the stream without a gap
class kt_test_ring_change extends kt_stream_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 600_000;
  endfunction

  task body();
    bit [31:0] old_head;
    bit [31:0] head;
    bit err;
    bit [31:0] new_base;
    slow_memory();
    collect(4'b1111);
    setup_rings();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, 6.0e6 + 0.5e6 * real'(ch));
      env.settings[ch] = streaming(ch, 96, 40, 6.0e6 + 0.5e6 * real'(ch));
    end
    start_channels(4'b1111);
    for (int change = 0; change < 3; change++) begin
      env.wait_cycles(uint64_t'($urandom_range(20_000, 5_000)));
      wait_for_burst($sformatf("ring change %0d", change));

      // drain what the old ring holds, then move it
      rings.running = 1'b0;
      while (rings.busy) env.wait_cycles(1);
      rings.service(0);
      new_base = STREAM_RING_BASE + 32'h0100_0000 * (change + 1);
      env.write_reg(REG_STREAM_BASE, new_base, err);
      env.write_reg(REG_STREAM_SIZE, 13 + change, err);
      env.memory.add_region(0, new_base, 32'd1 << (13 + change));
      wait_for_burst($sformatf("ring change %0d, right before the commit", change));
      env.commit_ok(4'b0000, 1'b1);

      // the old ring's last records, up to OLD_HEAD
      env.wait_cycles(6_000);
      env.read_reg(REG_STREAM_OLD_HEAD, old_head, err);
      env.check(old_head % SREC_BYTES == 0 && old_head < rings.rings[0].size,
                $sformatf("change %0d: OLD_HEAD 0x%08h", change, old_head));
      env.check(env.memory.all_acked(rings.rings[0].base + rings.rings[0].tail,
                                     (old_head - rings.rings[0].tail) & (rings.rings[0].size - 1)),
                $sformatf("change %0d: OLD_HEAD covers only acknowledged bytes", change));
      env.read_reg(REG_STREAM_HEAD, head, err);
      rings.service_old(old_head);
      rings.configure(0, new_base, 13 + change, 2048, 1'b1, 1'b1);
      env.memory.retire_regions(0);
      rings.running = 1'b1;
    end
    env.wait_cycles(10_000);
    stop_and_drain(4'b1111, "ring changes with bursts in flight");
  endtask
endclass

// An error response on one ring stops that ring with HEAD after the last OKAY
// burst and sets DMA_ERR, the other ring goes on, and a ring change restarts it
class kt_test_ring_error extends kt_stream_test;
  int ring;
  bit [1:0] resp;

  function new(kt_env env, int ring, bit [1:0] resp);
    super.new(env);
    this.ring = ring;
    this.resp = resp;
  endfunction

  function longint unsigned budget();
    return 600_000;
  endfunction

  task body();
    bit [31:0] status;
    bit [31:0] head;
    bit [31:0] old_head;
    bit [31:0] other_head;
    bit [31:0] later;
    bit [11:0] head_reg;
    bit [31:0] new_base;
    bit err;
    int unsigned bursts;
    int unsigned other_bursts;
    head_reg = ring == 0 ? REG_STREAM_HEAD : REG_RESULT_HEAD;
    env.memory.error_after[ring] = 20;
    env.memory.error_resp[ring] = resp;
    collect(4'b0011);
    setup_rings();
    for (int ch = 0; ch < 2; ch++) begin
      signal(ch, 4.0e6 + 1.0e6 * real'(ch));
      env.settings[ch] = streaming(ch, 96, 12, 4.0e6 + 1.0e6 * real'(ch));
    end
    start_channels(4'b0011);
    env.wait_cycles(40_000);
    env.check(env.memory.errors_sent[ring] == 1, $sformatf("ring %0d got its error response", ring));
    env.read_reg(REG_STATUS, status, err);
    env.check(status[ST_DMA_ERR], "DMA_ERR set after the error response");

    // HEAD stops where the error burst began, and the ring issues nothing more
    rings.running = 1'b0;
    while (rings.busy) env.wait_cycles(1);
    rings.service(ring);
    env.read_reg(head_reg, head, err);
    env.check(head == ((env.memory.error_addr[ring] - rings.rings[ring].base) & (rings.rings[ring].size - 1)),
              $sformatf("ring %0d HEAD 0x%08h after the error, the error burst was at 0x%08h", ring, head,
                        env.memory.error_addr[ring]));
    bursts = env.memory.ring_bursts[ring];
    other_bursts = env.memory.ring_bursts[1 - ring];
    env.read_reg(ring == 0 ? REG_RESULT_HEAD : REG_STREAM_HEAD, other_head, err);
    rings.rings[ring].enabled = 1'b0;
    rings.running = 1'b1;
    env.wait_cycles(20_000);
    env.check(env.memory.ring_bursts[ring] == bursts,
              $sformatf("ring %0d issued %0d bursts after its error", ring, env.memory.ring_bursts[ring] - bursts));
    env.read_reg(head_reg, later, err);
    env.check(later == head, $sformatf("ring %0d HEAD moved from 0x%08h to 0x%08h after its error", ring, head, later));
    env.check(env.memory.ring_bursts[1 - ring] > other_bursts, $sformatf("ring %0d kept writing", 1 - ring));

    // a ring change restarts the stopped ring; the records of the bursts that
    // were outstanding at the error are gone, counted in LOST with no
    // overflow record
    new_base = (ring == 0 ? STREAM_RING_BASE : RESULT_RING_BASE) + 32'h0400_0000;
    env.write_reg(ring == 0 ? REG_STREAM_BASE : REG_RESULT_BASE, new_base, err);
    env.memory.add_region(ring, new_base, rings.rings[ring].size);
    env.commit_ok(4'b0000, 1'b1);
    env.wait_cycles(2_000);
    env.read_reg(ring == 0 ? REG_STREAM_OLD_HEAD : REG_RESULT_OLD_HEAD, old_head, err);
    env.check(old_head == head, $sformatf("ring %0d OLD_HEAD 0x%08h, HEAD was 0x%08h", ring, old_head, head));
    rings.configure(ring, new_base, ring == 0 ? stream_log2 : result_log2, 2048, 1'b1, 1'b1);
    env.memory.retire_regions(ring);
    if (ring == 0) env.model.stream.skip_allowed = 4 * 8;
    else rings.result_skip_allowed = 4 * 2;
    env.wait_cycles(20_000);
    stop_and_drain(4'b0011, $sformatf("ring %0d restarted after its error", ring), 1'b0);
  endtask
endclass

// reset while bursts are in flight; the first cycle after it carries an APB
// access and an AXI handshake, and streaming then starts over cleanly
class kt_test_reset_burst extends kt_stream_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 600_000;
  endfunction

  task body();
    bit [31:0] data;
    bit err;
    collect(4'b1111);
    for (int round = 0; round < 3; round++) begin
      setup_rings();
      for (int ch = 0; ch < NUM_CH; ch++) begin
        signal(ch, 7.0e6 + 0.3e6 * real'(ch));
        env.settings[ch] = streaming(ch, 96, 30, 7.0e6 + 0.3e6 * real'(ch));
      end
      start_channels(4'b1111);
      env.wait_cycles(uint64_t'($urandom_range(8_000, 2_000)));
      wait_for_burst($sformatf("reset %0d", round));

      rings.running = 1'b0;
      while (rings.busy) env.wait_cycles(1);
      env.memory.ready_after_reset = 1'b1;
      env.collecting = 1'b0;
      while (env.servicing || env.host.busy) @(negedge env.sys.clk);
      fork
        env.reset(5, 2_500.0);
        begin
          // setup phase in the last cycle of reset, so the access completes in the first cycle after it
          kt_apb_result_t result;
          wait (env.sys.rst_ni === 1'b0);
          env.host.next_gap = 0;
          env.host.early_setup = 1'b1;
          env.host.read(REG_STREAM_HEAD, result);
          env.check(!result.aborted && !result.err && result.rdata == 0 && result.cycle == env.cfg.coarse_preset,
                    $sformatf("round %0d: HEAD read in cycle %0d after reset gave 0x%08h", round, result.cycle,
                              result.rdata));
        end
      join
      env.read_reg(REG_STREAM_LOST, data, err);
      env.check(!err && data == 0, $sformatf("round %0d: LOST 0x%08h after reset", round, data));
      env.read_reg(REG_STREAM_OLD_HEAD, data, err);
      env.check(!err && data == 0, $sformatf("round %0d: OLD_HEAD 0x%08h after reset", round, data));
      rings.after_reset();
      env.model.stream.clear();
      for (int ch = 0; ch < NUM_CH; ch++) env.settings[ch] = new(ch);
      env.collecting = 1'b1;
      env.memory.ready_after_reset = 1'b0;
    end
    setup_rings();
    for (int ch = 0; ch < NUM_CH; ch++) env.settings[ch] = streaming(ch, 96, 30, 7.0e6 + 0.3e6 * real'(ch));
    env.memory.ready_after_reset = 1'b1;
    start_channels(4'b1111);
    env.wait_cycles(20_000);
    stop_and_drain(4'b1111, "streaming after resets in mid-burst");
  endtask
endclass

// tail writes at random moments, racing the head updates
class kt_test_tail_race extends kt_stream_test;
  function new(kt_env env);
    super.new(env);
    stream_log2 = 12;
  endfunction

  function longint unsigned budget();
    return 600_000;
  endfunction

  task body();
    collect(4'b1111);
    rings.poll_cycles = 37;
    setup_rings(1'b1, 1'b1, 32'd1024, 32'd512);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, 9.0e6 - 1.0e6 * real'(ch));
      env.settings[ch] = streaming(ch, 96 + 48 * ch, 20, 9.0e6 - 1.0e6 * real'(ch));
    end
    start_channels(4'b1111);
    for (int burst = 0; burst < 40; burst++) begin
      rings.hold_tail[0] = ($urandom_range(3, 0) == 0);
      env.wait_cycles(uint64_t'($urandom_range(3_000, 50)));
    end
    stop_and_drain(4'b1111, "tail writes racing head updates");
  endtask
endclass

// a ring of one page and a slow memory: records are dropped and reported
class kt_test_stream_overflow extends kt_stream_test;
  function new(kt_env env);
    super.new(env);
    stream_log2 = 12;
  endfunction

  function longint unsigned budget();
    return 600_000;
  endfunction

  task body();
    slow_memory();
    env.memory.w_ready_chance = 0.02;
    collect(4'b1111);
    setup_rings();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, 10.0e6);
      env.settings[ch] = streaming(ch, 96, 10, 10.0e6);
    end
    start_channels(4'b1111);
    env.wait_cycles(60_000);
    env.memory.w_ready_chance = 0.5;
    stop_and_drain(4'b1111, "overflow", 1'b0);
    env.check(rings.rings[0].overflow_records != 0 && rings.rings[0].lost != 0,
              $sformatf("records were dropped (LOST %0d) and reported in %0d overflow records",
                        rings.rings[0].lost, rings.rings[0].overflow_records));
    env.check(rings.rings[0].overflow_lost == uint64_t'(rings.rings[0].lost),
              $sformatf("overflow records count %0d lost, LOST reads %0d", rings.rings[0].overflow_lost,
                        rings.rings[0].lost));
  endtask
endclass

// Paired and counting modes on channels 0 (A) and 1 (B), with frequency
// offset, drift and jitter on both inputs
class kt_test_mode extends kt_stream_test;
  string scenario;

  function new(kt_env env, string scenario);
    super.new(env);
    this.scenario = scenario;
  endfunction

  function longint unsigned budget();
    return scenario == "room" ? 800_000 : 500_000;
  endfunction

  // PENDING polled back to back, where wait_not_pending's spacing is too coarse
  task wait_pending_clear(bit [3:0] mask);
    bit [31:0] data;
    bit err;
    for (int poll = 0; poll < 2_000; poll++) begin
      env.read_reg(REG_PENDING, data, err);
      if (!err && (data[3:0] & mask) == 0) return;
    end
    env.fail($sformatf("PENDING 0x%0h did not clear", data[3:0]));
  endtask

  // A in the given mode with B as partner; B armed on A's schedule
  task start_pair(int mode, int unsigned sample, int unsigned gate, real nominal_hz, int unsigned holdoff = 0,
                  bit fall_b = 1'b0);
    env.settings[0] = recip(0, sample, gate, nominal_hz, sample + 20_000);
    env.settings[0].mode = 3'(mode);
    env.settings[0].partner = 2'd1;
    env.settings[0].holdoff = holdoff;
    env.settings[1] = recip(1, sample, gate, nominal_hz, sample + 20_000, fall_b);
    env.settings[1].arm_source = 1'b1;
    env.settings[1].partner = 2'd0;
    env.settings[1].holdoff = holdoff;
    start_channels(4'b0011);
  endtask

  // the same square wave on A and B, B delayed by `skew_ps`
  function void skewed(real hz, real skew_ps, real jitter_ps = 5.0);
    signal(0, hz, 3.0e-6, jitter_ps, 1.0e-10);
    signal(1, hz, 3.0e-6, jitter_ps, 1.0e-10);
    env.fe[1].input_signal.start_ps = env.fe[0].input_signal.start_ps + skew_ps;
    env.fe[1].retarget($realtime);
    env.mode_check.expected_skew_known = 1'b1;
    env.mode_check.expected_skew_s = skew_ps * 1.0e-12;
  endfunction

  task body();
    env.model.stream.keep_history = 1'b1;
    collect(4'b1111);
    case (scenario)
      "ratio": begin
        signal(0, 7.3e6, 12.0e-6, 8.0, 2.0e-10);
        signal(1, 2.1e6, -5.0e-6, 8.0, -1.0e-10);
        start_pair(2, 960, 20, 7.3e6 / 2.1e6);
        env.wait_results(0, 10, 300_000, "ratio");
        expect_mode_checked(2, "ratio");
        env.wait_cycles(2_000);
        env.check(mode_check.check_ratios("ratio") >= 8, "ratio results paired with B's own gates");
      end
      "ratio_stopped": begin
        signal(0, 5.0e6, 0.0, 5.0);
        signal(1, 1.0e6, 0.0, 5.0);
        start_pair(2, 960, 20, 5.0);
        env.wait_results(0, 4, 100_000, "ratio before B stops");
        env.fe[1].input_signal.stop_ps = $realtime;
        env.wait_cycles(60_000);
        env.check(count_flag(0, 0, FLAG_NO_SIGNAL) + count_flag(0, 0, FLAG_NO_DATA) > 0
                  || count_flag(1, 0, FLAG_NO_SIGNAL) > 0,
                  "a ratio with B stopped reports no-signal or no-data");
        for (int i = 0; i < env.results[0].size(); i++) begin
          kt_result_t record = env.results[0][i].record;
          env.check(!$isunknown(record.value0) && record.value0 != BINARY64_NAN,
                    $sformatf("ratio result %0d with B stopped is a number or infinity", i));
        end
      end
      "interval_30ns": begin
        skewed(1.0e6, 30_000.0);
        start_pair(3, 960, 20, 1.0e6);
        env.wait_results(0, 6, 200_000, "time interval at 30 ns");
        expect_mode_checked(3, "time interval at 30 ns");
        expect_clean(0, 1, env.results[0].size(), "time interval at 30 ns");
        env.check(mode_check.check_replay(0, "time interval at 30 ns") >= 4, "time interval results replayed");
      end
      "interval_holdoff": begin
        // B leads A by 200 ns; the holdoff of 20 cycles pushes the pair to B's next edge
        skewed(1.0e6, -200_000.0);
        env.mode_check.expected_skew_s = 1.0e-6 - 200.0e-9;
        start_pair(3, 960, 20, 1.0e6, 20);
        env.wait_results(0, 6, 200_000, "time interval, B before A plus holdoff");
        expect_mode_checked(3, "time interval with holdoff");
        env.check(mode_check.check_replay(0, "time interval with holdoff") >= 4, "time interval results replayed");
      end
      "interval_zero": begin
        // identical edges on A and B; a B stamp a hair before A's is early
        skewed(1.0e6, 0.0);
        env.mode_check.expected_skew_known = 1'b0;
        start_pair(3, 960, 20, 1.0e6);
        env.wait_results(0, 6, 200_000, "time interval at 0 ns");
        env.check(mode_check.check_replay(0, "time interval at 0 ns") >= 4, "time interval results replayed");
      end
      "partner_commit": begin
        // commits that change B's edge and the holdoff while the pair runs
        skewed(1.0e6, 120_000.0);
        env.mode_check.expected_skew_known = 1'b0;
        start_pair(3, 960, 10, 1.0e6);
        env.wait_results(0, 4, 200_000, "time interval before the commits");
        for (int round = 0; round < 4; round++) begin
          env.settings[0].holdoff = 4 * round;
          env.settings[1].fall_edge = round[0];
          env.settings[1].holdoff = env.settings[0].holdoff;
          start_channels(4'b0011, 20_000);
          env.wait_results(0, env.results[0].size() + 3, 200_000, "time interval after a partner commit");
        end
        env.check(mode_check.check_replay(0, "partner commits") >= 10, "time interval results replayed");
      end
      "interval_fast_b": begin
        // B edges every 4 cycles, faster than the re-arm time, so pairs are ambiguous
        signal(0, 1.0e6, 0.0, 5.0);
        signal(1, 24.0e6, 0.0, 5.0);
        env.mode_check.expected_skew_known = 1'b0;
        start_pair(3, 960, 20, 1.0e6, 40);
        env.wait_results(0, 6, 200_000, "time interval with a fast B");
        env.check(count_flag(0, 0, FLAG_AMBIGUOUS) > 0, "a fast B flags results ambiguous");
        env.check(mode_check.check_replay(0, "time interval with a fast B") >= 4, "time interval results replayed");
      end
      "pulse_shortest": begin
        // 2 MHz at 3 % duty: a 15 ns pulse, under two clock periods
        signal(0, 2.0e6, 4.0e-6, 3.0, 0.0, 0.03);
        env.settings[0] = recip(0, 288, 20, 2.0e6);
        env.settings[0].mode = 3'd4;
        env.settings[0].stream = 1'b1;
        setup_rings();
        start_channels(4'b0001);
        env.wait_results(0, 8, 200_000, "pulse width at the shortest pulse");
        expect_mode_checked(4, "pulse width");
        env.check(mode_check.check_replay(0, "pulse width") >= 6, "pulse width results replayed");
        stop_and_drain(4'b0001, "pulse width streaming");
      end
      "pulse_stream_budget": begin
        // S = 288 is the smallest that streams three captures per tick
        bit accepted;
        bit [3:0] code;
        longint unsigned w;
        signal(0, 3.0e6, 0.0, 3.0, 0.0, 0.4);
        env.settings[0] = recip(0, 287, 20, 3.0e6);
        env.settings[0].mode = 3'd4;
        env.settings[0].stream = 1'b1;
        env.set_channel(0, env.settings[0]);
        env.commit(4'b0001, 1'b0, accepted, code, w);
        env.check(!accepted && code == REFUSE_STREAM,
                  $sformatf("pulse width streaming at S = 287: accepted %0d code %0d, expected STREAM", accepted, code));
        env.read_expect(env.ch_reg(0, CH_CFG + CH_ACTIVE_OFFSET), 32'h0, 32'hFFFF_FFFF,
                        "a refused commit leaves the active CFG");
        setup_rings();
        env.settings[0].sample = 288;
        start_channels(4'b0001);
        env.wait_cycles(60_000);
        env.check(mode_check.check_replay(0, "pulse width streaming at the budget") >= 2,
                  "pulse width results replayed");
        stop_and_drain(4'b0001, "pulse width streaming at the budget");
      end
      "disabled_commit": begin
        // a disabled channel may hold any mode; the commit is accepted and nothing runs
        for (int mode = 1; mode <= 6; mode++) begin
          env.settings[0] = recip(0, 960, 10, 1.0e6);
          env.settings[0].enable = 1'b0;
          env.settings[0].mode = 3'(mode);
          start_channels(4'b0001);
          env.wait_cycles(3_000);
        end
        env.check(env.monitor.arms[0] == 0, $sformatf("%0d arms on a disabled channel", env.monitor.arms[0]));
      end
      "total": begin
        signal(0, 12.5e6, 7.0e-6, 10.0, 1.0e-10);
        env.settings[0] = recip(0, 480, 25, 12.5e6);
        env.settings[0].mode = 3'd5;
        start_channels(4'b0001);
        env.wait_results(0, 10, 200_000, "gated totalize");
        expect_mode_checked(5, "gated totalize");
      end
      "total_partner_gate": begin
        // the gate comes from channel 1's edges
        signal(0, 12.5e6, 0.0, 10.0);
        signal(1, 50.0e3, 0.0, 10.0);
        env.settings[0] = recip(0, 480, 2, 12.5e6);
        env.settings[0].mode = 3'd5;
        env.settings[0].arm_source = 1'b1;
        env.settings[0].partner = 2'd1;
        env.settings[1] = recip(1, 960, 25, 50.0e3);
        start_channels(4'b0011);
        env.wait_results(0, 10, 200_000, "gated totalize on partner edges");
        expect_mode_checked(5, "gated totalize on partner edges");
      end
      "raw": begin
        signal(2, 2.0e6, 0.0, 5.0);
        env.settings[2] = streaming(2, 96, 10, 2.0e6, 6);
        setup_rings();
        start_channels(4'b0100);
        env.wait_cycles(30_000);
        env.check(env.results[2].size() == 0, $sformatf("raw streaming gave %0d results", env.results[2].size()));
        stop_and_drain(4'b0100, "raw streaming");
        env.check(rings.rings[0].records > 250, $sformatf("raw streaming wrote %0d records", rings.rings[0].records));
      end
      "pairs_load": begin
        // pairs formed and broken by commits while all four channels stream
        setup_rings();
        for (int ch = 0; ch < NUM_CH; ch++) begin
          signal(ch, 2.0e6 + 0.25e6 * real'(ch), 0.0, 5.0);
          env.settings[ch] = streaming(ch, 96, 25, 2.0e6 + 0.25e6 * real'(ch));
        end
        start_channels(4'b1111);
        for (int round = 0; round < 8; round++) begin
          env.wait_cycles(uint64_t'($urandom_range(8_000, 2_000)));
          for (int pair = 0; pair < 2; pair++) begin
            int a = 2 * pair;
            int b = 2 * pair + 1;
            bit form = ((round + pair) % 2) == 0;
            env.settings[a] = streaming(a, 192, 25, 2.0e6 + 0.25e6 * real'(a), form ? (pair == 0 ? 2 : 3) : 0);
            env.settings[a].partner = form ? 2'(b) : 2'(a);
            env.settings[b] = streaming(b, 192, 25, 2.0e6 + 0.25e6 * real'(b));
            env.settings[b].arm_source = form;
            env.settings[b].partner = form ? 2'(a) : 2'(b);
            // B of a time interval pair never streams
            if (form && pair == 1) env.settings[b].stream = 1'b0;
          end
          start_channels(4'b1111, 20_000);
        end
        stop_and_drain(4'b1111, "pairs formed and broken under load");
        void'(mode_check.check_ratios("pairs under load"));
        expect_mode_checked(2, "pairs under load");
        expect_mode_checked(3, "pairs under load");
      end
      "room": begin
        // All four channels are started and stopped together, each stop
        // about 100 cycles after the start so that every partial gate holds
        // two stamps and costs a reciprocal job of 152 cycles. A round then
        // brings four jobs faster than three units finish them, and the
        // backlog grows until a start naming four channels finds fewer than
        // 8 free entries.
        bit accepted;
        bit [3:0] code;
        longint unsigned w;
        bit refused_room;
        int unsigned rounds;
        bit err;
        // The collector's window reads would slow the rounds below the
        // units' rate, so results are left unread until the storm ends.
        env.collecting = 1'b0;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          signal(ch, 10.0e6, 0.0, 5.0);
          env.settings[ch] = recip(ch, 96, 10, 10.0e6);
          env.settings[ch].enable = 1'b0;
          env.set_channel(ch, env.settings[ch]);
        end
        refused_room = 1'b0;
        rounds = 0;
        while (rounds < 200 && !refused_room) begin
          rounds++;
          for (int ch = 0; ch < NUM_CH; ch++) begin
            env.settings[ch].enable = 1'b1;
            env.write_reg(env.ch_reg(ch, CH_CFG), env.settings[ch].cfg_word(), err);
          end
          env.commit(4'b1111, 1'b0, accepted, code, w);
          if (!accepted && code == REFUSE_ROOM) begin
            refused_room = 1'b1;
            break;
          end
          env.check(accepted, $sformatf("start of all four refused with code %0d", code));
          wait_pending_clear(4'b1111);
          env.wait_until_cycle(w + 100);

          for (int ch = 0; ch < NUM_CH; ch++) begin
            env.settings[ch].enable = 1'b0;
            env.write_reg(env.ch_reg(ch, CH_CFG), env.settings[ch].cfg_word(), err);
          end
          env.commit(4'b1111, 1'b0, accepted, code, w);
          if (!accepted && code == REFUSE_ROOM) refused_room = 1'b1;
          env.check(accepted || code == REFUSE_ROOM, $sformatf("stop of all four refused with code %0d", code));
          wait_pending_clear(4'b1111);
        end
        env.note($sformatf("ROOM %s after %0d rounds", refused_room ? "reached" : "not reached", rounds));
        env.check(refused_room, "ROOM refused a commit at the top level");
        for (int ch = 0; ch < NUM_CH; ch++) begin
          env.settings[ch].enable = 1'b0;
          env.write_reg(env.ch_reg(ch, CH_CFG), env.settings[ch].cfg_word(), err);
        end
        wait_pending_clear(4'b1111);
        env.commit(4'b1111, 1'b0, accepted, code, w);
        env.collecting = 1'b1;
        env.wait_cycles(8_000);
      end
      default: env.fail($sformatf("no mode scenario %s", scenario));
    endcase
  endtask
endclass

// Statistics blocks. Every closed block must reach the channel's STATS window,
// a block of one gate as a no-data record; blocks are predicted from the gate results.
class kt_test_stats extends kt_stream_test;
  string scenario;

  function new(kt_env env, string scenario);
    super.new(env);
    this.scenario = scenario;
  endfunction

  function longint unsigned budget();
    return 800_000;
  endfunction

  task read_stats(int ch, output kt_result_t record, output bit err);
    bit [31:0] word;
    bit e;
    bit [RESULT_W-1:0] bits;
    err = 1'b0;
    for (int i = 0; i < RESULT_WORDS; i++) begin
      env.read_reg(env.ch_reg(ch, CH_STATS + 12'(4 * i)), word, e);
      err |= e;
      bits[32*i +: 32] = word;
    end
    record = bits;
  endtask

  // After the channel stopped, the STATS window holds its last closed block:
  // header, epoch, first gate, k and open_ts, the mean, minimum and maximum
  // exactly, and the two deviations, which are square roots, within a relative
  // 1e-9 of the model's. A block of one gate holds zero in all five values.
  task expect_last_block(int ch, string what);
    kt_result_t record;
    kt_ref_block last;
    bit err;
    bit [31:0] status;
    real mean;
    real spread;
    real allan;
    real seen_spread;
    real seen_allan;
    stop_channels(4'(1 << ch), 20_000);
    env.wait_cycles(5_000);
    if (env.model.stats[ch].closed.size() == 0) begin
      env.fail($sformatf("%s: no block closed on channel %0d", what, ch));
      return;
    end
    last = env.model.stats[ch].closed[$];
    env.read_reg(REG_STATUS, status, err);
    env.check(status[ST_STATS_LSB + ch], $sformatf("%s: STATS[%0d] set", what, ch));
    read_stats(ch, record, err);
    env.check(!err && record.header.kind == RESULT_STATS && record.header.channel == 2'(ch)
              && record.header.mode == env.settings_of(ch, last.epoch).mode
              && record.header.flags == last.flags(),
              $sformatf("%s: STATS window header 0x%08h, expected flags 0x%03h", what, record.header, last.flags()));
    env.check(record.epoch == last.epoch && record.gate == last.first_gate && record.samples == last.gates
              && record.open_ts == last.open_ts,
              $sformatf("%s: STATS window epoch %0d gate %0d k %0d open 0x%016h, expected %s open 0x%016h", what,
                        record.epoch, record.gate, record.samples, record.open_ts, last.describe(), last.open_ts));
    if (last.no_data) begin
      env.check(record.value0 == 0 && record.value1 == 0 && record.deviation == 0 && record.delta_count == 0
                && record.delta_time == 0,
                $sformatf("%s: no-data block with mean 0x%016h, deviations 0x%016h 0x%016h, min %0d max %0d", what,
                          record.value0, record.value1, record.deviation, $signed(record.delta_count),
                          $signed(record.delta_time)));
      return;
    end
    if (!last.values_known) return;
    env.check(record.value0 == kt_ref_stats::mean_bits(last.values),
              $sformatf("%s: mean 0x%016h, expected 0x%016h", what, record.value0,
                        kt_ref_stats::mean_bits(last.values)));
    env.check($signed(record.delta_count) == last.low && $signed(record.delta_time) == last.high,
              $sformatf("%s: minimum %0d maximum %0d, expected %0d and %0d", what, $signed(record.delta_count),
                        $signed(record.delta_time), last.low, last.high));
    kt_ref_stats::finish(last.values, mean, spread, allan);
    seen_spread = $bitstoreal(record.value1);
    seen_allan = $bitstoreal(record.deviation);
    env.check(mode_check.near(seen_spread, spread, 1.0e-9 * spread + 1.0e-300)
              && mode_check.near(seen_allan, allan, 1.0e-9 * allan + 1.0e-300),
              $sformatf("%s: standard deviation %0.12g and Allan deviation %0.12g, expected %0.12g and %0.12g",
                        what, seen_spread, seen_allan, spread, allan));
  endtask

  function int unsigned blocks(int ch, bit partial, bit no_data);
    int unsigned count = 0;
    foreach (env.model.stats[ch].closed[i]) begin
      if (env.model.stats[ch].closed[i].partial == partial && env.model.stats[ch].closed[i].no_data == no_data)
        count++;
    end
    return count;
  endfunction

  task body();
    kt_ch_settings value;
    collect(4'b1111);
    for (int ch = 0; ch < NUM_CH; ch++) signal(ch, 5.0e6 + 1.0e5 * real'(ch), 2.0e-6, 8.0, 1.0e-10);
    case (scenario)
      "epoch": begin
        value = recip(0, 96, 10, 5.0e6);
        value.block = 8;
        env.settings[0] = value;
        start_channels(4'b0001);
        env.wait_results(0, 12, 200_000, "first epoch");
        value = recip(0, 192, 5, 5.0e6);
        value.block = 8;
        env.settings[0] = value;
        start_channels(4'b0001);
        env.wait_results(0, 30, 300_000, "second epoch");
        env.check(blocks(0, 1'b1, 1'b0) >= 1, "the epoch change closed a block early");
        expect_last_block(0, "epoch change mid-block");
      end
      "no_signal": begin
        // ticks that merge while the arm waits for its timeout can cross two
        // boundaries, so the gate after the gap may skip an index
        env.continuity_strict = 1'b0;
        value = recip(1, 96, 10, 5.1e6, 3_000);
        value.block = 16;
        env.settings[1] = value;
        start_channels(4'b0010);
        env.wait_results(1, 8, 200_000, "before the signal loss");
        env.fe[1].input_signal.stop_ps = $realtime;
        env.fe[1].input_signal.resume_ps = $realtime + 50.0e6;
        env.wait_results(1, 40, 400_000, "after the signal loss");
        env.check(blocks(1, 1'b1, 1'b0) + blocks(1, 1'b1, 1'b1) >= 1, "the gate cut by signal loss closed a block");
        expect_last_block(1, "signal loss inside a block");
      end
      "smallest": begin
        value = recip(2, 96, 10, 5.2e6);
        value.block = 4;
        env.settings[2] = value;
        start_channels(4'b0100);
        env.wait_results(2, 20, 200_000, "blocks of four gates");
        env.check(blocks(2, 1'b0, 1'b0) >= 3, "full blocks of four gates closed");
        expect_last_block(2, "smallest block");
      end
      "large": begin
        value = recip(3, 96, 10, 5.3e6);
        value.block = 300;
        env.settings[3] = value;
        start_channels(4'b1000);
        env.wait_results(3, 310, 1_000_000, "a block of 300 gates");
        env.check(blocks(3, 1'b0, 1'b0) >= 1, "a full block of 300 gates closed");
        expect_last_block(3, "large block");
      end
      "one_gate": begin
        // Two full blocks of four, then a commit whose switch closes gate 8,
        // the first of the third block. The stop right after it cuts gate 0
        // of the new epoch, and that result closes the third block at one
        // gate, so the STATS window ends with its no-data record.
        value = recip(0, 96, 10, 5.0e6);
        value.block = 4;
        env.settings[0] = value;
        start_channels(4'b0001);
        env.wait_results(0, 8, 200_000, "two blocks of four gates");
        start_channels(4'b0001);
        expect_last_block(0, "block of one gate");
        env.check(blocks(0, 1'b1, 1'b1) >= 1, "a block of one gate was cut");
        env.check(env.model.stats[0].closed.size() > 0 && env.model.stats[0].closed[$].no_data
                  && env.model.stats[0].closed[$].gates == 1, "the last block is the one of one gate");
      end
      "wrap": begin
        if (!needs(env.cfg.coarse_preset >= 64'hFFFF_FFFF_0000, "COARSE_PRESET just below 2^48")) return;
        value = recip(0, 96, 10, 5.0e6);
        value.block = 20;
        env.settings[0] = value;
        start_channels(4'b0001);
        env.wait_results(0, 60, 400_000, "blocks across the counter wrap");
        expect_last_block(0, "block across the counter wrap");
      end
      default: env.fail($sformatf("no statistics scenario %s", scenario));
    endcase
  endtask
endclass

// Random commits under full streaming load: modes, intervals, gates, edges,
// enables, stream settings, F and moves of a follower to the other pair's A.
// Nothing may be lost, duplicated or carry the wrong epoch, and gates follow
// each other without a gap except at an edge change.
class kt_test_reconfig extends kt_stream_test;
  int unsigned commits;
  bit calibrate;

  function new(kt_env env, int unsigned commits, bit calibrate = 1'b0);
    super.new(env);
    this.commits = commits;
    this.calibrate = calibrate;
  endfunction

  // Background runs of 2^12 hits, so calibration arms fall between the ticks
  // of channels that join and leave their partner's schedule. The outcome of
  // a run does not matter here, only that the model predicts it.
  task background_calibration();
    bit err;
    for (int ch = 0; ch < NUM_CH; ch++)
      env.fe[ch].oscillator.freq_hz = 1.0e12 / ((1.03 + 0.04 * real'(ch)) * env.cfg.period_ps);
    env.write_reg(REG_CAL_CTRL, 32'h0C01, err);
    env.check(!err, "CAL_CTRL write accepted");
    env.write_reg(REG_CAL_INTERVAL, 20_000, err);
    env.check(!err, "CAL_INTERVAL write accepted");
    env.commit_ok(4'b0000, 1'b1);
  endtask

  function longint unsigned budget();
    return 200_000 + 12_000 * longint'(commits);
  endfunction

  function bit gated_by_partner(kt_ch_settings value);
    return value.mode == 3'd5 && value.arm_source;
  endfunction

  function kt_ch_settings draw(int ch);
    kt_ch_settings value;
    int unsigned modes[] = '{0, 0, 2, 3, 4, 5, 6};
    value = new(ch);
    value.enable = ($urandom_range(99, 0) < 85);
    value.mode = 3'(modes[$urandom_range(modes.size() - 1, 0)]);
    value.stream = ($urandom_range(99, 0) < 80);
    value.sample = 96 * $urandom_range(4, 1);
    // pulse width streams three captures per tick
    if (value.mode == 3'd4 && value.stream) value.sample = 96 * $urandom_range(4, 3);
    value.gate = $urandom_range(40, 1);
    if (value.sample * value.gate < 960) value.gate = (960 + value.sample - 1) / value.sample;
    value.fall_edge = ($urandom_range(99, 0) < 20) ? !env.settings[ch].fall_edge : env.settings[ch].fall_edge;
    value.timeout = value.sample + 20_000;
    value.block = $urandom_range(12, 4);
    value.set_nominal_hz(env.fe[ch].input_signal.freq_hz);
    // paired modes take the neighbour; it follows on A's schedule
    value.partner = 2'(ch ^ 1);
    if (value.mode != 2 && value.mode != 3) value.partner = 2'(ch);
    return value;
  endfunction

  // a schedule slow enough for every mode a follower can ride it in
  function void slow(kt_ch_settings value);
    value.sample = 96 * $urandom_range(12, 10);
    value.gate = $urandom_range(6, 1);
    value.timeout = value.sample + 20_000;
  endfunction

  // a link between the pairs (0, 1) and (2, 3), which every commit must then name
  function bit crossed();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      kt_ch_settings value = env.settings[ch];
      if ((value.mode == 2 || value.mode == 3 || value.arm_source) && int'(value.partner) / 2 != ch / 2)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A B on its own A's schedule to move to the other A, -1 for none. A B
  // streaming pulse width comes first, because only its move can be refused,
  // and so does one counting between its partner's ticks, whose move must be
  // accepted although it keeps counting on its old partner until its join.
  function int pick_mover();
    int followers[$];
    int riders[$];
    for (int b = 1; b < NUM_CH; b += 2) begin
      kt_ch_settings value = env.settings[b];
      if (!value.enable || !value.arm_source || int'(value.partner) != b - 1) continue;
      followers.push_back(b);
      if ((value.mode == 3'd4 && value.stream) || gated_by_partner(value)) riders.push_back(b);
    end
    if (riders.size() != 0) return riders[$urandom_range(riders.size() - 1, 0)];
    if (followers.size() != 0 && $urandom_range(1, 0) == 1) return followers[$urandom_range(followers.size() - 1, 0)];
    return -1;
  endfunction

  // The mover follows the other pair's A from here on. Both As keep their
  // drawn schedules or, sometimes, take slow ones, so that the move of a
  // streaming pulse width mover is refused in some rounds and passes in others.
  function void draw_move(int mover, kt_ch_settings next[NUM_CH]);
    int unsigned modes[] = '{0, 4, 5, 6};
    int old_a = mover - 1;
    int new_a = (mover + 1) % NUM_CH;
    kt_ch_settings value = next[mover];
    if (next[old_a].mode == 2 || next[old_a].mode == 3) begin
      next[old_a].mode = 3'd0;
      next[old_a].partner = 2'(old_a);
    end
    if (!next[new_a].enable) begin
      next[new_a].enable = 1'b1;
      if (next[new_a].mode == 2 || next[new_a].mode == 3) begin
        next[new_a].mode = 3'd0;
        next[new_a].partner = 2'(new_a);
      end
    end
    if ($urandom_range(99, 0) < 40) begin
      slow(next[old_a]);
      slow(next[new_a]);
    end
    value.enable = 1'b1;
    value.arm_source = 1'b1;
    value.partner = 2'(new_a);
    value.mode = 3'(modes[$urandom_range(modes.size() - 1, 0)]);
    if (value.mode == 3'd5 && next[new_a].sample < 960) value.mode = 3'd0;
    if (value.mode == 3'd4 && next[new_a].sample < 288) value.stream = 1'b0;
  endfunction

  // enabled on a partner's schedule before and after, with another partner
  function bit [3:0] moved(kt_ch_settings next[NUM_CH], bit [3:0] mask);
    bit [3:0] channels = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      kt_ch_settings value = env.settings[ch];
      channels[ch] = mask[ch] && value.enable && value.arm_source && next[ch].enable && next[ch].arm_source &&
                     value.partner != next[ch].partner;
    end
    return channels;
  endfunction

  task body();
    bit accepted;
    bit [3:0] code;
    longint unsigned w;
    bit [31:0] pending;
    bit err;
    bit [3:0] mask;
    bit globals;
    int unsigned done;
    int unsigned retries;
    int unsigned room_retries;
    int unsigned gaps;
    int unsigned breaks;
    int unsigned edge_changes[NUM_CH];
    int unsigned partner_total_switches[NUM_CH];
    int unsigned partner_totals = 0;
    int unsigned partner_pulses = 0;
    int unsigned pulse_checked;
    int unsigned long_intervals;
    int mover;
    bit [3:0] moves;
    kt_ch_settings next[NUM_CH];
    kt_ch_settings previous[NUM_CH];
    int unsigned moves_accepted = 0;
    int unsigned stream_refusals = 0;
    int unsigned pairing_refusals = 0;

    env.continuity_strict = 1'b0;
    env.model.stream.keep_history = 1'b1;
    slow_memory();
    collect(4'b1111);
    setup_rings();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, 3.0e6 + 0.7e6 * real'(ch), env.fe[ch].rng.range(-20.0e-6, 20.0e-6), 10.0, 1.0e-10);
      env.settings[ch] = streaming(ch, 96, 20, 3.0e6 + 0.7e6 * real'(ch));
      edge_changes[ch] = 0;
      partner_total_switches[ch] = 0;
    end
    start_channels(4'b1111);
    if (calibrate) background_calibration();

    done = 0;
    room_retries = 0;
    for (int round = 0; done < commits && round < 200 * commits; round++) begin
      env.read_reg(REG_PENDING, pending, err);
      // A move to the other pair, and any commit while the pairs are linked,
      // names all four channels once nothing is pending, so that the active
      // settings are the ones last committed.
      mover = -1;
      if (!crossed() && $urandom_range(99, 0) < 30) mover = pick_mover();
      if (crossed() || mover >= 0) begin
        mask = 4'b1111;
        if (pending[3:0] != 0) begin
          env.wait_cycles(100);
          continue;
        end
      end else begin
        mask = 4'($urandom_range(15, 1)) & ~pending[3:0];
      end
      if (mask == 0) begin
        env.wait_cycles(100);
        continue;
      end
      // pairs are named together
      for (int ch = 0; ch < NUM_CH; ch += 2) if (mask[ch] || mask[ch+1]) mask[ch +: 2] = 2'b11;
      if ((mask & pending[3:0]) != 0) begin
        env.wait_cycles(100);
        continue;
      end
      for (int ch = 0; ch < NUM_CH; ch++) next[ch] = env.settings[ch];
      for (int ch = 0; ch < NUM_CH; ch += 2) begin
        kt_ch_settings a;
        kt_ch_settings b;
        if (!mask[ch]) continue;
        a = draw(ch);
        b = draw(ch + 1);
        if (a.mode == 2 || a.mode == 3) begin
          b.mode = 3'd0;
          b.arm_source = 1'b1;
          b.partner = 2'(ch);
          b.sample = a.sample;
          b.gate = a.gate;
          b.enable = a.enable;
          // B of a time interval pair never streams
          if (a.mode == 3) b.stream = 1'b0;
        end else begin
          if (b.mode == 2 || b.mode == 3) begin
            b.mode = 3'd0;
            b.partner = 2'(ch + 1);
          end
          // B counts its events between A's tick captures, at an S of A of at least 960
          if ($urandom_range(99, 0) < 25) begin
            a.sample = 96 * $urandom_range(12, 10);
            a.gate = $urandom_range(6, 1);
            a.timeout = a.sample + 20_000;
            b.mode = 3'd5;
            b.arm_source = 1'b1;
            b.partner = 2'(ch);
            b.sample = a.sample;
            b.gate = a.gate;
            b.timeout = a.timeout;
            b.enable = b.enable && a.enable;
          end else if (b.mode == 3'd4 && $urandom_range(99, 0) < 50) begin
            // pulse width on A's schedule streams three records per tick of A
            b.arm_source = 1'b1;
            b.partner = 2'(ch);
            b.enable = b.enable && a.enable;
            if (a.sample < 288) b.stream = 1'b0;
          end
        end
        next[ch] = a;
        next[ch+1] = b;
      end
      if (mover >= 0) begin
        draw_move(mover, next);
        env.note($sformatf("move drawn: channel %0d from channel %0d (mode %0d, stream %0d) to channel %0d (mode %0d, stream %0d, S %0d), old partner's S %0d",
                           mover, env.settings[mover].partner, env.settings[mover].mode, env.settings[mover].stream,
                           next[mover].partner, next[mover].mode, next[mover].stream, next[next[mover].partner].sample,
                           next[mover - 1].sample));
      end
      moves = moved(next, mask);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!mask[ch]) continue;
        previous[ch] = env.settings[ch];
        env.set_channel(ch, next[ch]);
      end
      // F changes only with every running channel named
      globals = (mask == 4'b1111) && ($urandom_range(3, 0) == 0);
      if (globals) begin
        env.shadow_ftb = 32'(96_000_000 + int'($urandom_range(2_000, 0)) - 1_000);
        env.write_reg(REG_FTB, env.shadow_ftb, err);
      end
      // ROOM is a legal answer while a named channel's last gate job is still in kt_fin, so the
      // commit is written again as a driver would
      commit_retry(mask, globals, accepted, code, w, retries);
      room_retries += retries;

      // The model tells whether a move is refused, and with which code.
      // The shadows go back to the settings in force.
      if (!accepted && moves != 0 && (code == REFUSE_STREAM || code == REFUSE_PAIRING)) begin
        if (code == REFUSE_STREAM) stream_refusals++;
        else pairing_refusals++;
        env.note($sformatf("commit of mask 0x%0h moving channels 0x%0h refused with code %0d", mask, moves, code));
        for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch]) env.set_channel(ch, previous[ch]);
        env.wait_cycles(uint64_t'($urandom_range(3_000, 200)));
        continue;
      end
      env.check(accepted, $sformatf("random commit %0d of mask 0x%0h accepted (code %0d)", done, mask, code));
      if (accepted) begin
        done++;
        if (moves != 0) moves_accepted++;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (!mask[ch]) continue;
          if (next[ch].fall_edge != previous[ch].fall_edge && next[ch].enable) edge_changes[ch]++;
          // a switch into or out of gate-by-partner totalize opens its next gate after a gap
          if (next[ch].enable && previous[ch].enable && (gated_by_partner(next[ch]) || gated_by_partner(previous[ch])))
            partner_total_switches[ch]++;
          if (next[ch].enable && gated_by_partner(next[ch])) partner_totals++;
          if (next[ch].enable && next[ch].arm_source && next[ch].mode == 3'd4) partner_pulses++;
        end
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (!mask[ch]) continue;
          env.note($sformatf("commit of epoch %0d written in cycle %0d: channel %0d %s, arm source %0d, partner %0d, stream %0d",
                             env.epoch, w, ch, env.settings[ch].describe(), env.settings[ch].arm_source,
                             env.settings[ch].partner, env.settings[ch].stream));
        end
      end
      env.wait_cycles(uint64_t'($urandom_range(3_000, 200)));
    end
    env.wait_not_pending(4'b1111, 40_000, "random commits");
    stop_and_drain(4'b1111, $sformatf("%0d commits under streaming load", done));
    void'(mode_check.check_ratios("random commits"));
    pulse_checked = 0;
    for (int ch = 0; ch < NUM_CH; ch++) pulse_checked += mode_check.check_pulse_epochs(ch, "random commits");

    // Across a switch the new epoch's gate 0 opens on the stamp that closed
    // the old gate. This is checked where both epochs count events on their
    // own schedule (modes 0 and 5) and follow each other directly, because an
    // epoch in raw streaming or a stop in between leaves no result to compare.
    breaks = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int i = 1; i < env.results[ch].size(); i++) begin
        kt_result_t previous = env.results[ch][i-1].record;
        kt_result_t record = env.results[ch][i].record;
        kt_ch_settings earlier = env.settings_of(ch, previous.epoch);
        kt_ch_settings later = env.settings_of(ch, record.epoch);
        int unsigned next_epoch = previous.epoch;
        if (record.epoch == previous.epoch || earlier == null || later == null) continue;
        if (env.epoch_settings[ch].next(next_epoch) == 0 || next_epoch != record.epoch) continue;
        if (!(earlier.mode inside {3'd0, 3'd5}) || !(later.mode inside {3'd0, 3'd5})) continue;
        if (earlier.arm_source || later.arm_source) continue;
        if ((previous.header.flags & 16'h001F) != 0 || (record.header.flags & 16'h001F) != 0) continue;
        if (record.gate != 0 || record.open_ts != previous.open_ts + previous.delta_time) breaks++;
        env.check(record.gate == 0 && record.open_ts == previous.open_ts + previous.delta_time,
                  $sformatf("channel %0d: epoch %0d gate %0d opens at 0x%016h, epoch %0d closed at 0x%016h", ch,
                            record.epoch, record.gate, record.open_ts, previous.epoch,
                            previous.open_ts + previous.delta_time));
      end
    end

    // No gap between gates except where the edge changed or a switch went into or out of
    // gate-by-partner totalize. A ratio result carries its B gate's flags as well, so only
    // B's own result is counted.
    gaps = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      int unsigned channel_gaps = 0;
      for (int i = 0; i < env.results[ch].size(); i++) begin
        kt_ch_settings used = env.settings_of(ch, env.results[ch][i].record.epoch);
        if (flags_of(ch, i)[FLAG_GAP] && (used == null || used.mode != 3'd2)) channel_gaps++;
      end
      env.check(channel_gaps <= edge_changes[ch] + partner_total_switches[ch] + count_flag(ch, 0, FLAG_NO_SIGNAL),
                $sformatf("channel %0d: %0d gates opened after a gap, %0d edge changes, %0d switches of gated totalize",
                          ch, channel_gaps, edge_changes[ch], partner_total_switches[ch]));
      gaps += channel_gaps;
    end
    long_intervals = interval_bound_misses();
    $display("RECONFIG %0d commits (%0d ROOM refusals written again, %0d moves refused with STREAM and %0d with PAIRING, %0d moves accepted), %0d stream records checked, %0d lost, %0d overflow records",
             done, room_retries, stream_refusals, pairing_refusals, moves_accepted, rings.rings[0].records,
             rings.rings[0].lost, rings.rings[0].overflow_records);
    $display("RECONFIG %0d stream ring mismatches against the model", env.model.stream.errors);
    $display("RECONFIG %0d gap flags, %0d switches where gate 0 did not open on the closing stamp", gaps, breaks);
    $display("RECONFIG %0d commits of gate-by-partner totalize, %0d of pulse width on the partner's schedule",
             partner_totals, partner_pulses);
    $display("RECONFIG %0d pulse width results (%0d replayed), %0d gate-by-partner results", mode_results(3'd4, 1'b0),
             pulse_checked, mode_results(3'd5, 1'b1));
    $display("RECONFIG %0d time interval results, %0d with an interval past the holdoff plus one period of B",
             mode_results(3'd3, 1'b0), long_intervals);
    env.check(done == commits, $sformatf("%0d of %0d commits accepted", done, commits));
  endtask

  // The largest used interval of a time interval gate ends on the first B edge
  // at or after A's stamp plus the holdoff, so it stays below the holdoff plus
  // one period of B. INTERVAL_SLACK covers a tick arm of B deferred by a few
  // cycles. A longer interval paired B with the wrong tick of A.
  function int unsigned interval_bound_misses();
    localparam real INTERVAL_SLACK = 32.0;
    int unsigned misses = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int i = 0; i < env.results[ch].size(); i++) begin
        kt_result_t record = env.results[ch][i].record;
        kt_ch_settings used = env.settings_of(ch, record.epoch);
        kt_signal input_b;
        real period_b;
        real limit;
        real longest;
        if (used == null || used.mode != 3'd3 || !used.enable || record.delta_count == 0) continue;
        input_b = env.fe[used.partner].input_signal;
        period_b = 1.0e12 / (input_b.freq_hz * (1.0 + input_b.offset)) / env.cfg.period_ps;
        limit = real'(used.holdoff) + period_b + INTERVAL_SLACK;
        longest = real'(record.open_ts) / 65536.0;
        if (longest <= limit) continue;
        misses++;
        env.check(1'b0, $sformatf("channel %0d epoch %0d gate %0d: longest interval %.1f cycles, bound %.1f", ch,
                                  record.epoch, record.gate, longest, limit));
      end
    end
    env.check(mode_results(3'd3, 1'b0) > 0, "time interval results were collected");
    return misses;
  endfunction

  // results of one mode over all channels, for gated totalize split by arm source
  function int unsigned mode_results(bit [2:0] mode, bit by_partner);
    int unsigned count = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int i = 0; i < env.results[ch].size(); i++) begin
        kt_ch_settings used = env.settings_of(ch, env.results[ch][i].record.epoch);
        if (used != null && used.mode == mode && (mode != 3'd5 || used.arm_source == by_partner)) count++;
      end
    end
    return count;
  endfunction
endclass

class kt_stream_test_list;
  static function kt_test create(string name, kt_env env);
    kt_test_stream_four     stream_four;
    kt_test_stream_wrap     stream_wrap;
    kt_test_ring_full       ring_full;
    kt_test_ring_change     ring_change;
    kt_test_ring_error      ring_error;
    kt_test_reset_burst     reset_burst;
    kt_test_tail_race       tail_race;
    kt_test_stream_overflow stream_overflow;
    kt_test_mode            mode;
    kt_test_stats           stats;
    kt_test_reconfig        reconfig;
    case (name)
      "stream_four": begin stream_four = new(env, 100_000); return stream_four; end
      "streaming_full": begin stream_four = new(env, 10_000_000); return stream_four; end
      "stream_wrap": begin stream_wrap = new(env); return stream_wrap; end
      "ring_full": begin ring_full = new(env); return ring_full; end
      "ring_change": begin ring_change = new(env); return ring_change; end
      "ring_slverr": begin ring_error = new(env, 0, 2'b10); return ring_error; end
      "ring_decerr": begin ring_error = new(env, 1, 2'b11); return ring_error; end
      "reset_burst": begin reset_burst = new(env); return reset_burst; end
      "tail_race": begin tail_race = new(env); return tail_race; end
      "stream_overflow": begin stream_overflow = new(env); return stream_overflow; end
      "reconfig": begin reconfig = new(env, 50); return reconfig; end
      "reconfig_full": begin reconfig = new(env, 1_000); return reconfig; end
      "reconfig_cal": begin reconfig = new(env, 50, 1'b1); return reconfig; end
      default: ;
    endcase
    if (name.len() > 5 && name.substr(0, 4) == "mode_") begin
      mode = new(env, name.substr(5, name.len() - 1));
      return mode;
    end
    if (name.len() > 6 && name.substr(0, 5) == "stats_") begin
      stats = new(env, name.substr(6, name.len() - 1));
      return stats;
    end
    return null;
  endfunction
endclass
