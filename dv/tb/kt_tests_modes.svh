// Top-level tests of pulse width, gated totalize by the partner, and the
// design review's cases R3-1 to R3-4

localparam bit [2:0] MODE_PULSE_WIDTH = 3'd4;
localparam bit [2:0] MODE_TOTALIZE = 3'd5;
localparam bit [2:0] MODE_INTERVAL = 3'd3;
localparam bit [15:0] FLAGS_GATE_EVENTS = 16'h001F | (16'd1 << FLAG_SPACING) | (16'd1 << FLAG_AMBIGUOUS);
localparam bit [15:0] PULSE_SKIP = (16'd1 << FLAG_NO_SIGNAL) | (16'd1 << FLAG_GAP) | (16'd1 << FLAG_SPACING);

class kt_test_modes extends kt_stream_test;
  string scenario;

  function new(kt_env env, string scenario);
    super.new(env);
    this.scenario = scenario;
  endfunction

  function longint unsigned budget();
    case (scenario)
      "mode_fin_storm", "calib_ti_partner": return 1_500_000;
      "mode_pulse_duty", "mode_pulse_stop", "mode_epoch_purity", "mode_interval_rearm_commit": return 1_000_000;
      default: return 600_000;
    endcase
  endfunction

  // settings

  function kt_ch_settings pulse(int ch, int unsigned sample, int unsigned gate, real hz, bit fall = 1'b0);
    kt_ch_settings value;
    value = recip(ch, sample, gate, hz, sample + 20_000, fall);
    value.mode = MODE_PULSE_WIDTH;
    return value;
  endfunction

  // A in time interval with B as its partner, B armed on A's schedule
  function void interval_pair(int a, int b, int unsigned sample, int unsigned gate, real hz, int unsigned holdoff);
    env.settings[a] = recip(a, sample, gate, hz, sample + 20_000);
    env.settings[a].mode = MODE_INTERVAL;
    env.settings[a].partner = 2'(b);
    env.settings[a].holdoff = holdoff;
    env.settings[b] = recip(b, sample, gate, hz, sample + 20_000);
    env.settings[b].arm_source = 1'b1;
    env.settings[b].partner = 2'(a);
  endfunction

  // a commit that the test means to be accepted, with the settings it names
  task commit_named(bit [3:0] mask, output bit accepted, output longint unsigned cycle);
    bit [3:0] code;
    int unsigned retries;
    for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch]) env.set_channel(ch, env.settings[ch]);
    // ROOM is a legal answer while a named channel's last gate job is still in kt_fin
    commit_retry(mask, 1'b0, accepted, code, cycle, retries);
    env.check(accepted, $sformatf("%s: commit of mask 0x%0h accepted (refused with code %0d)", scenario, mask,
                                  code));
  endtask

  task start_named(bit [3:0] mask, output bit accepted);
    longint unsigned cycle;
    commit_named(mask, accepted, cycle);
    if (accepted) env.wait_not_pending(mask, 40_000, scenario);
  endtask

  task refuse_expect(bit [3:0] mask, bit [3:0] expected, string what);
    bit accepted;
    bit [3:0] code;
    longint unsigned cycle;
    for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch]) env.set_channel(ch, env.settings[ch]);
    env.commit(mask, 1'b0, accepted, code, cycle);
    env.check(!accepted && code == expected,
              $sformatf("%s: accepted %0d code %0d, expected refusal with code %0d", what, accepted, code, expected));
    if (accepted) begin
      env.wait_not_pending(mask, 40_000, what);
      stop_channels(mask, 40_000);
    end
  endtask

  // history of one channel's records, in the order the sequencer took them
  function void history(int ch, output kt_ref_pkg::hist_t records[$]);
    records = env.model.stream.history[ch];
  endfunction

  function bit [15:0] event_flags(kt_result_t record);
    return record.header.flags & FLAGS_GATE_EVENTS;
  endfunction

  // Pulse width results of one channel against a replay of its records with
  // each epoch's own edge; returns the results compared. Gates flagged
  // no-signal, gap or spacing are skipped.
  function int unsigned check_pulse(int ch, string what);
    kt_ref_replay replay = new();
    kt_ref_pkg::hist_t records[$];
    bit falls[bit [31:0]];
    int unsigned compared = 0;
    int unsigned epoch;
    history(ch, records);
    // the replay takes the epochs it is given as the pulse width ones
    if (env.epoch_settings[ch].first(epoch) != 0) begin
      do
        if (env.epoch_settings[ch][epoch].mode == MODE_PULSE_WIDTH)
          falls[epoch] = env.epoch_settings[ch][epoch].fall_edge;
      while (env.epoch_settings[ch].next(epoch) != 0);
    end
    replay.pulse_epochs(records, falls);
    env.check(replay.edge_errors == 0,
              $sformatf("%s: %0d triggered captures of channel %0d took another edge than their measurement's epoch",
                        what, replay.edge_errors, ch));
    for (int i = 0; i < env.results[ch].size(); i++) begin
      kt_result_t record = env.results[ch][i].record;
      kt_ch_settings used = env.settings_of(ch, record.epoch);
      kt_ref_gate_sums sums = replay.find_opened(record.epoch, record.gate, record.open_ts);
      mode_values_t values;
      string where = $sformatf("%s: channel %0d epoch %0d gate %0d", what, ch, record.epoch, record.gate);
      if (used == null || used.mode != MODE_PULSE_WIDTH || (event_flags(record) & PULSE_SKIP) != 0) continue;
      if (sums == null || sums.used == 0) begin
        env.check(record.header.flags.no_data, $sformatf("%s: a result where the replay has no measurement", where));
        compared++;
        continue;
      end
      values = sums.pulse_result(env.epoch_ftb[ch][record.epoch]);
      env.check(!record.header.flags.no_data && record.value0 == values.value0 && record.value1 == values.value1
                && record.deviation == 0,
                $sformatf("%s: width 0x%016h duty 0x%016h flags 0x%03h, replay 0x%016h 0x%016h over %0d periods",
                          where, record.value0, record.value1, record.header.flags, values.value0, values.value1,
                          sums.used));
      compared++;
    end
    return compared;
  endfunction

  // Time interval results of A against the sums its sequencer collected in
  // the model, measurement by measurement; returns the results compared
  function int unsigned check_interval(int a, string what);
    kt_ref_replay replay = env.model.channels[a].interval_gates;
    int unsigned compared = 0;
    for (int i = 0; i < env.results[a].size(); i++) begin
      kt_result_t record = env.results[a][i].record;
      kt_ch_settings used = env.settings_of(a, record.epoch);
      kt_ref_gate_sums sums = replay.find(record.epoch, record.gate);
      mode_values_t values;
      string where = $sformatf("%s: channel %0d epoch %0d gate %0d", what, a, record.epoch, record.gate);
      if (used == null || used.mode != MODE_INTERVAL) continue;
      if ((event_flags(record) & ~((16'd1 << FLAG_NO_DATA) | (16'd1 << FLAG_AMBIGUOUS))) != 0) continue;
      if (sums == null) begin
        env.check(record.header.flags.no_data && record.delta_count == 0,
                  $sformatf("%s: %0d intervals where the replay has none", where, record.delta_count));
        compared++;
        continue;
      end
      values = sums.interval_result(env.epoch_ftb[a][record.epoch]);
      env.check(record.header.flags.no_data == (sums.used == 0)
                && record.header.flags.ambiguous == (sums.ambiguous != 0)
                && record.delta_count[47:0] == values.delta_count && record.samples == values.samples,
                $sformatf("%s: %0d used, %0d ambiguous, flags 0x%03h; replay %0d used, %0d ambiguous", where,
                          record.delta_count, record.samples, record.header.flags, sums.used, sums.ambiguous));
      if (sums.used != 0)
        env.check(record.value0 == values.value0 && record.value1 == values.value1
                  && record.delta_time == values.delta_time && record.open_ts == values.open_ts,
                  $sformatf("%s: mean 0x%016h spread 0x%016h min %0d max %0d, replay 0x%016h 0x%016h %0d %0d", where,
                            record.value0, record.value1, record.delta_time, record.open_ts, values.value0,
                            values.value1, values.delta_time, values.open_ts));
      compared++;
    end
    return compared;
  endfunction

  // Gated totalize by the partner: each clean gate holds two triggered stamps
  // of the counted channel, one after the other
  function int unsigned check_total_partner(int ch, string what);
    kt_ref_replay replay = new();
    kt_ref_pkg::hist_t records[$];
    int unsigned compared = 0;
    history(ch, records);
    replay.total_partner(records);
    for (int i = 0; i < env.results[ch].size(); i++) begin
      kt_result_t record = env.results[ch][i].record;
      kt_ch_settings used = env.settings_of(ch, record.epoch);
      kt_ref_gate_sums gate;
      mode_values_t values;
      string where = $sformatf("%s: channel %0d epoch %0d gate %0d", what, ch, record.epoch, record.gate);
      if (used == null || used.mode != MODE_TOTALIZE || !used.arm_source || event_flags(record) != 0) continue;
      gate = replay.total_at(record.open_ts);
      if (gate == null) begin
        env.fail($sformatf("%s: opens at 0x%016h, which is no triggered stamp of the channel", where,
                           record.open_ts));
        continue;
      end
      values = gate.total_result(env.epoch_ftb[ch][record.epoch]);
      env.check(record.samples == 2 && record.delta_count[47:0] == values.delta_count
                && record.delta_time == values.delta_time && record.value0 == values.value0
                && record.value1 == values.value1 && record.deviation == 0,
                $sformatf({"%s: samples %0d dn %0d dt %0d value0 0x%016h value1 0x%016h, ",
                           "expected 2 %0d %0d 0x%016h 0x%016h"},
                          where, record.samples, record.delta_count, record.delta_time, record.value0, record.value1,
                          values.delta_count, values.delta_time, values.value0, values.value1));
      compared++;
    end
    return compared;
  endfunction

  // Re-arms of B: each triggered B arm captures B's edge of the epoch of the
  // B stamp that asked for it, which is one of the two B stamps before it
  function int unsigned check_rearm_edges(int b, string what);
    kt_ref_pkg::hist_t records[$];
    int unsigned checked = 0;
    history(b, records);
    for (int i = 1; i < records.size(); i++) begin
      bit ok = 1'b0;
      int found = 0;
      if (records[i].kind != kt_ref_pkg::REC_KIND_STAMP || !records[i].trig) continue;
      for (int j = i - 1; j >= 0 && found < 2; j--) begin
        kt_ch_settings used;
        if (records[j].kind != kt_ref_pkg::REC_KIND_STAMP) continue;
        found++;
        used = env.settings_of(b, records[j].epoch);
        if (used != null && used.fall_edge == records[i].fall) ok = 1'b1;
      end
      env.check(ok, $sformatf("%s: B re-arm answered in cycle %0d took the %s edge of no epoch of its trigger",
                              what, records[i].cycle, records[i].fall ? "falling" : "rising"));
      checked++;
    end
    return checked;
  endfunction

  // results of one epoch, in order
  function void epoch_results(int ch, int unsigned epoch, output kt_result_t list[$]);
    list.delete();
    for (int i = 0; i < env.results[ch].size(); i++)
      if (env.results[ch][i].record.epoch == epoch) list.push_back(env.results[ch][i].record);
  endfunction

  // calibration in the background, oscillators a little above T
  task background_calibration(int log2_hits, int unsigned interval, int unsigned timeout);
    bit err;
    for (int ch = 0; ch < NUM_CH; ch++)
      env.fe[ch].oscillator.freq_hz = 1.0e12 / ((1.04 + 0.037 * real'(ch)) * env.cfg.period_ps);
    fork
      forever begin
        env.wait_cycles(53);
        for (int ch = 0; ch < NUM_CH; ch++)
          env.fe[ch].oscillator.start_ps += env.fe[ch].rng.range(0.0, 1.0e12 / env.fe[ch].oscillator.freq_hz);
      end
    join_none
    env.write_reg(REG_CAL_CTRL, {19'd0, 5'(log2_hits), 7'd0, 1'b1}, err);
    env.write_reg(REG_CAL_INTERVAL, interval, err);
    env.write_reg(REG_CAL_TIMEOUT, timeout, err);
    env.commit_ok(4'b0000, 1'b1);
  endtask

  task body();
    env.model.stream.keep_history = 1'b1;
    collect(4'b1111);
    case (scenario)
      "mode_pulse_duty": pulse_duty();
      "mode_pulse_stop": pulse_stop();
      "mode_pulse_disable": pulse_disable();
      "mode_pulse_edge_change": pulse_edge_change();
      "mode_pulse_stream_refuse": pulse_stream_refuse();
      "mode_epoch_purity": epoch_purity();
      "mode_fin_storm": fin_storm();
      "mode_room_cap": room_cap();
      "mode_interval_rearm_commit": interval_rearm_commit();
      "calib_ti_partner": calib_ti_partner();
      "commit_rules_holdoff": commit_rules_holdoff();
      default: env.fail($sformatf("no scenario %s", scenario));
    endcase
  endtask

  // Four channels at duties from 20 to 72 %, each with its own offset, drift
  // and jitter; channels 1 and 3 measure from the falling edge
  task pulse_duty();
    real hz[NUM_CH] = '{1.3e6, 2.2e6, 0.8e6, 3.1e6};
    real duty[NUM_CH] = '{0.2, 0.35, 0.5, 0.72};
    bit ok;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, hz[ch], (ch % 2 == 0 ? 1.0 : -1.0) * 2.0e-6 * real'(ch + 1), 4.0, 1.0e-10 * real'(ch - 1), duty[ch]);
      env.settings[ch] = pulse(ch, 960, 10, hz[ch], ch[0]);
    end
    start_named(4'b1111, ok);
    if (!ok) return;
    for (int ch = 0; ch < NUM_CH; ch++) env.wait_results(ch, 6, 200_000, "pulse width at four duties");
    expect_mode_checked(4, "pulse width at four duties");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      expect_clean(ch, 0, env.results[ch].size(), "pulse width at four duties");
      env.check(check_pulse(ch, "pulse width at four duties") >= 5,
                $sformatf("channel %0d: pulse width results replayed", ch));
    end
  endtask

  // The input stops twice for longer than the timeout, once at a random point
  // of a gate and once right after a tick stamp, when a measurement is under
  // way. S of 50 us keeps each measurement of up to 17 us clear of the next tick.
  task pulse_stop();
    bit ok;
    int unsigned from;
    signal(0, 120.0e3, 3.0e-6, 5.0, 0.0, 0.4);
    env.settings[0] = pulse(0, 4800, 4, 120.0e3);
    env.settings[0].timeout = 6_000;
    start_named(4'b0001, ok);
    if (!ok) return;
    env.wait_results(0, 3, 400_000, "pulse width before the input stops");
    for (int round = 0; round < 2; round++) begin
      from = env.results[0].size();
      if (round == 0) begin
        env.wait_cycles(uint64_t'($urandom_range(17_000, 2_000)));
      end else begin
        int unsigned seen = env.model.stream.history[0].size();
        while (env.model.stream.history[0].size() == seen || env.model.stream.history[0][$].trig)
          env.wait_cycles(1);
        env.wait_cycles(30);
      end
      env.fe[0].input_signal.stop_ps = $realtime;
      env.fe[0].input_signal.resume_ps = $realtime + 300.0e6;
      env.fe[0].retarget($realtime);
      env.note($sformatf("pulse input stopped for 300 us (round %0d)", round));
      env.wait_results(0, from + 4, 400_000, "pulse width after the input comes back");
      env.check(count_flag(0, from, FLAG_NO_SIGNAL) >= 1,
                $sformatf("round %0d: a gate closed flagged no-signal", round));
      env.check(count_flag(0, from, FLAG_GAP) >= 1, $sformatf("round %0d: the gate after the stop is flagged gap",
                                                                round));
    end
    env.check(env.no_signal_seen[0] > 0, "NO_SIGNAL[0] set while the input was stopped");
    env.check(check_pulse(0, "pulse input stopped") >= 4, "pulse width results replayed");
  endtask

  // a stop in the middle of a long gate gives exactly one partial result
  task pulse_disable();
    bit ok;
    int unsigned from;
    signal(0, 1.0e6, -4.0e-6, 3.0, 0.0, 0.3);
    env.settings[0] = pulse(0, 960, 50, 1.0e6);
    start_named(4'b0001, ok);
    if (!ok) return;
    env.wait_results(0, 2, 200_000, "pulse width before the stop");
    env.wait_cycles(uint64_t'($urandom_range(40_000, 5_000)));
    from = env.results[0].size();
    stop_channels(4'b0001);
    expect_one_partial(0, from, "pulse width stopped mid-gate");
    if (env.results[0].size() > from) begin
      kt_result_t last = env.results[0][$].record;
      env.check(last.header.mode == MODE_PULSE_WIDTH && (event_flags(last) & ~(16'd1 << FLAG_NO_DATA)) == 1,
                $sformatf("partial pulse width result: mode %0d flags 0x%03h", last.header.mode,
                          last.header.flags));
    end
    env.check(check_pulse(0, "pulse width stopped mid-gate") >= 2, "pulse width results replayed");
  endtask

  // Commits that change the edge close the old gate flagged short and open
  // gate 0 of the new epoch flagged gap (DR-12)
  task pulse_edge_change();
    bit ok;
    signal(0, 1.5e6, 6.0e-6, 4.0, 0.0, 0.25);
    env.settings[0] = pulse(0, 960, 10, 1.5e6);
    start_named(4'b0001, ok);
    if (!ok) return;
    env.wait_results(0, 3, 200_000, "pulse width before the edge changes");
    for (int round = 0; round < 3; round++) begin
      int unsigned old_epoch = env.epoch;
      kt_result_t old_list[$];
      kt_result_t new_list[$];
      env.settings[0].fall_edge = !env.settings[0].fall_edge;
      env.wait_cycles(uint64_t'($urandom_range(9_000, 100)));
      start_named(4'b0001, ok);
      if (!ok) return;
      env.wait_results(0, env.results[0].size() + 3, 200_000, "pulse width after an edge change");
      epoch_results(0, old_epoch, old_list);
      epoch_results(0, env.epoch, new_list);
      if (old_list.size() == 0 || new_list.size() == 0) begin
        env.fail($sformatf("edge change %0d: results of epochs %0d and %0d missing", round, old_epoch, env.epoch));
        continue;
      end
      env.check(old_list[$].header.flags.short_gate && !old_list[$].header.flags.gap,
                $sformatf("edge change %0d: last gate of epoch %0d has flags 0x%03h, expected short", round,
                          old_epoch, old_list[$].header.flags));
      env.check(new_list[0].gate == 0 && new_list[0].header.flags.gap && !new_list[0].header.flags.short_gate,
                $sformatf("edge change %0d: first gate %0d of epoch %0d has flags 0x%03h, expected gate 0 with gap",
                          round, new_list[0].gate, env.epoch, new_list[0].header.flags));
      for (int i = 1; i < new_list.size(); i++)
        env.check(event_flags(new_list[i]) == 0, $sformatf("edge change %0d: gate %0d of the new epoch flags 0x%03h",
                                                           round, new_list[i].gate, new_list[i].header.flags));
    end
    env.check(check_pulse(0, "pulse width edge changes") >= 6, "pulse width results replayed");
  endtask

  // Streaming pulse width needs S of at least 3 us (DR-10)
  task pulse_stream_refuse();
    int unsigned refused[3] = '{96, 192, 287};
    bit ok;
    setup_rings();
    foreach (refused[i]) begin
      env.settings[0] = pulse(0, refused[i], 20, 1.0e6);
      env.settings[0].stream = 1'b1;
      refuse_expect(4'b0001, REFUSE_STREAM, $sformatf("pulse width streaming at S = %0d", refused[i]));
    end

    // SPAN comes before STREAM, PAIRING after it
    env.settings[0] = pulse(0, 200, 20, 1.0e6);
    env.settings[0].stream = 1'b1;
    env.settings[0].timeout = 960_000_000;
    refuse_expect(4'b0001, REFUSE_SPAN, "pulse width streaming at S = 200 with too long a span");
    env.settings[0] = pulse(0, 200, 20, 1.0e6);
    env.settings[0].stream = 1'b1;
    env.settings[1] = recip(1, 200, 20, 1.0e6);
    env.settings[1].arm_source = 1'b1;
    env.settings[1].partner = 2'd0;
    env.set_channel(1, env.settings[1]);
    refuse_expect(4'b0001, REFUSE_STREAM, "pulse width streaming at S = 200 with its partner left out");

    // accepted: without the stream bit, at the budget, and one capture per tick
    for (int ch = 0; ch < NUM_CH; ch++) signal(ch, 1.2e6 + 0.1e6 * real'(ch), 2.0e-6, 3.0, 0.0, 0.45);
    env.settings[1] = disabled(recip(1, 960, 10, 1.0e6));
    env.set_channel(1, env.settings[1]);
    env.settings[0] = pulse(0, 287, 20, 1.2e6);
    start_named(4'b0001, ok);
    if (ok) stop_channels(4'b0001);
    env.settings[2] = streaming(2, 96, 20, 1.4e6);
    start_named(4'b0100, ok);
    if (ok) stop_channels(4'b0100);

    // four channels streaming pulse width at S = 288 lose nothing
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.settings[ch] = pulse(ch, 288, 20, 1.2e6 + 0.1e6 * real'(ch), ch[1]);
      env.settings[ch].stream = 1'b1;
    end
    start_named(4'b1111, ok);
    if (!ok) return;
    env.wait_cycles(40_000);
    stop_and_drain(4'b1111, "pulse width streaming on four channels at S = 288");
    for (int ch = 0; ch < NUM_CH; ch++)
      env.check(check_pulse(ch, "pulse width streaming at the budget") >= 4,
                $sformatf("channel %0d: pulse width results replayed", ch));
  endtask

  // Commits that change the partner's edge and the holdoff while time
  // interval, pulse width and gated totalize by the partner run (DR-5).
  // Every result must come from the records of its own epoch.
  task epoch_purity();
    bit ok;
    int unsigned compared;
    int unsigned rearms;
    signal(0, 1.0e6 / 1.5, 3.0e-6, 4.0, 1.0e-10);
    signal(1, 1.0e6 / 1.9, -2.0e-6, 4.0, 1.0e-10, 0.35);
    signal(2, 1.7e6, -5.0e-6, 4.0, 0.0, 0.3);
    signal(3, 4.0e6, 2.0e-6, 4.0);

    // Time interval, A on channel 0 and B on channel 1 in reciprocal mode. Each
    // commit flips B's edge or the holdoff while a B re-arm is out just
    // before A's boundary, so that triggers of the old epoch meet the switch.
    interval_pair(0, 1, 192, 5, 1.0e6 / 1.5, 0);
    start_named(4'b0011, ok);
    if (!ok) return;
    env.wait_results(0, 3, 200_000, "time interval before the commits");
    for (int round = 0; round < 16; round++) begin
      if (round % 2 == 0) env.settings[1].fall_edge = !env.settings[1].fall_edge;
      else env.settings[0].holdoff = env.settings[0].holdoff == 0 ? 40 : 0;
      wait_rearm_before_boundary(0, 1, 50_000);
      start_named(4'b0011, ok);
      env.wait_results(0, env.results[0].size() + 1, 200_000, "time interval after a commit");
    end
    compared = check_interval(0, "time interval commits");
    env.check(compared >= 30, $sformatf("%0d time interval results replayed", compared));
    rearms = check_rearm_edges(1, "time interval commits");
    env.check(rearms >= 20, $sformatf("%0d B re-arms checked for their epoch's edge", rearms));
    stop_channels(4'b0011);

    // pulse width on channel 2, its edge and holdoff changed by commits that
    // switch while a measurement's trigger is out
    env.settings[2] = pulse(2, 960, 2, 1.7e6);
    start_named(4'b0100, ok);
    if (!ok) return;
    env.wait_results(2, 3, 200_000, "pulse width before the commits");
    for (int round = 0; round < 8; round++) begin
      env.settings[2].fall_edge = round[0];
      env.settings[2].holdoff = 5 * round;
      wait_rearm_before_boundary(2, 2, 50_000);
      start_named(4'b0100, ok);
      env.wait_results(2, env.results[2].size() + 2, 200_000, "pulse width after a commit");
    end
    env.check(check_pulse(2, "pulse width commits") >= 8, "pulse width results replayed");
    stop_channels(4'b0100);

    // gated totalize on channel 3 by the edges of channel 2
    env.settings[2] = recip(2, 960, 10, 1.7e6);
    env.settings[3] = recip(3, 960, 10, 4.0e6);
    env.settings[3].mode = MODE_TOTALIZE;
    env.settings[3].arm_source = 1'b1;
    env.settings[3].partner = 2'd2;
    start_named(4'b1100, ok);
    if (!ok) return;
    env.wait_results(3, 4, 200_000, "gated totalize before the commits");
    for (int round = 0; round < 5; round++) begin
      env.settings[2].fall_edge = round[0];
      env.settings[3].holdoff = 7 * round;
      env.wait_cycles(uint64_t'($urandom_range(900, 20)));
      start_named(4'b1100, ok);
      env.wait_results(3, env.results[3].size() + 4, 200_000, "gated totalize after a commit");
    end
    env.check(check_total_partner(3, "gated totalize commits") >= 10, "gated totalize results replayed");
    stop_channels(4'b1100);
  endtask

  // R3-1: channel 0 in regression mode is stopped and started again and
  // again while channels 1 to 3 run regression at 10 us gates with a commit
  // at every boundary. Every result must reach the result ring, and ROOM may
  // refuse only where the model's reservations allow it.
  task fin_storm();
    real hz[NUM_CH] = '{8.0e6, 10.0e6, 25.0e6, 5.0e6};
    bit [31:0] pending;
    bit err;
    bit accepted;
    bit [3:0] code;
    longint unsigned cycle;
    longint unsigned started_at;
    int unsigned storms = 0;
    longint unsigned finish_at;
    int unsigned gate_commits = 0;
    int unsigned room_refusals = 0;
    setup_rings();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, hz[ch], 1.0e-6 * real'(ch + 1), 4.0);
      env.settings[ch] = recip(ch, 96, 10, hz[ch]);
      env.settings[ch].mode = 3'd1;
    end
    start_named(4'b1111, accepted);
    if (!accepted) return;
    started_at = env.sys.cycle;
    finish_at = env.sys.cycle + 100_000;
    while (env.sys.cycle < finish_at) begin
      // leave the APB port free often enough for the ring reader
      env.wait_cycles(24);
      env.read_reg(REG_PENDING, pending, err);
      if (!err && pending[3:1] == 0) begin
        for (int ch = 1; ch < NUM_CH; ch++) begin
          env.settings[ch].nominal ^= 64'h1;
          env.write_reg(env.ch_reg(ch, CH_NOMINAL_LO), env.settings[ch].nominal[31:0], err);
        end
        env.commit(4'b1110, 1'b0, accepted, code, cycle);
        env.check(accepted || code == REFUSE_ROOM, $sformatf("gate commit refused with code %0d", code));
        if (accepted) gate_commits++;
        else room_refusals++;
      end
      if (!err && !pending[0] && env.sys.cycle >= started_at + 110) begin
        env.settings[0].enable = !env.settings[0].enable;
        env.write_reg(env.ch_reg(0, CH_CFG), env.settings[0].cfg_word(), err);
        env.commit(4'b0001, 1'b0, accepted, code, cycle);
        env.check(accepted || code == REFUSE_ROOM, $sformatf("storm commit refused with code %0d", code));
        if (accepted) begin
          storms++;
          if (env.settings[0].enable) started_at = cycle;
        end else begin
          room_refusals++;
          env.settings[0].enable = !env.settings[0].enable;
          env.write_reg(env.ch_reg(0, CH_CFG), env.settings[0].cfg_word(), err);
        end
      end
    end
    env.note($sformatf("storm: %0d stop and start commits, %0d gate commits, %0d ROOM refusals", storms,
                       gate_commits, room_refusals));
    env.wait_not_pending(4'b1111, 20_000, "end of the storm");
    stop_with_retry(4'b1111);
    env.wait_cycles(5_000);
    rings.drain(200_000, "stop and start storm");
    env.check(rings.rings[1].lost == 0 && rings.rings[1].overflow_records == 0,
              $sformatf("storm: %0d results lost from the result ring", rings.rings[1].lost));
    for (int ch = 0; ch < NUM_CH; ch++)
      env.check(rings.result_index[ch] == env.model.predicted_results(ch),
                $sformatf("storm: channel %0d has %0d results in the ring of %0d gates the model closed", ch,
                          rings.result_index[ch], env.model.predicted_results(ch)));
    env.check(gate_commits >= 20 && storms >= 200,
              $sformatf("storm: %0d gate commits and %0d stops and starts", gate_commits, storms));
    env.note(rings.summary());
  endtask

  // A stop that ROOM refuses while gate reservations are still out is
  // written again, as software would
  task stop_with_retry(bit [3:0] mask);
    bit accepted;
    bit [3:0] code;
    longint unsigned cycle;
    for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch]) env.set_channel(ch, disabled(env.settings[ch]));
    for (int attempt = 0; attempt < 50; attempt++) begin
      env.commit(mask, 1'b0, accepted, code, cycle);
      if (accepted || code != REFUSE_ROOM) break;
      env.wait_cycles(100);
    end
    env.check(accepted, $sformatf("stop of mask 0x%0h accepted (last refusal code %0d)", mask, code));
    if (accepted) env.wait_not_pending(mask, 20_000, "stop");
  endtask

  // ROOM at the top level. Right after a commit on regression channels
  // completes, their gate reservations are still out until their jobs finish,
  // so naming the same channels again is refused, while a channel that holds
  // no reservation of its own can still be named.
  task room_cap();
    real hz[NUM_CH] = '{6.0e6, 9.0e6, 12.0e6, 15.0e6};
    bit [31:0] data;
    bit err;
    bit accepted;
    bit [3:0] code;
    bit [3:0] first;
    longint unsigned cycle;
    int unsigned refused = 0;
    int unsigned accepted_other = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, hz[ch], 0.0, 4.0);
      env.settings[ch] = recip(ch, 96, 20, hz[ch]);
      env.settings[ch].mode = 3'd1;
    end
    start_named(4'b1111, accepted);
    if (!accepted) return;
    for (int round = 0; round < 10; round++) begin
      first = round % 2 == 0 ? 4'b1111 : 4'b0111;
      env.wait_cycles(uint64_t'($urandom_range(4_000, 2_000)));
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!first[ch]) continue;
        env.settings[ch].nominal ^= 64'h1;
        env.write_reg(env.ch_reg(ch, CH_NOMINAL_LO), env.settings[ch].nominal[31:0], err);
      end
      commit_named(first, accepted, cycle);
      if (!accepted) continue;
      do env.read_reg(REG_PENDING, data, err); while (err || data[3:0] != 0);
      if (first == 4'b1111) begin
        env.commit(4'b1111, 1'b0, accepted, code, cycle);
        env.check(!accepted && code == REFUSE_ROOM,
                  $sformatf("round %0d: four channels named again at once: accepted %0d code %0d, expected ROOM",
                            round, accepted, code));
        if (!accepted && code == REFUSE_ROOM) refused++;
        if (accepted) env.wait_not_pending(4'b1111, 5_000, "unexpected commit");
      end else begin
        env.commit(4'b1000, 1'b0, accepted, code, cycle);
        env.check(accepted, $sformatf("round %0d: channel 3 named beside three reservations: code %0d", round, code));
        if (accepted) accepted_other++;
        env.wait_not_pending(4'b1000, 5_000, "channel 3 commit");
      end
      env.read_reg(REG_FIN_ROOM, data, err);
      env.check(!err && data[12:8] <= 8, $sformatf("FIN_ROOM 0x%08h: more than eight entries reserved", data));
    end
    env.check(refused >= 4 && accepted_other >= 4,
              $sformatf("%0d ROOM refusals and %0d commits beside reservations, of five each", refused, accepted_other));
    env.wait_cycles(1_000);
    stop_channels(4'b1111);
  endtask

  // R3-3: commits that keep B's edge while B's re-arm is outstanding. With
  // S = 2 us, A at 667 kHz is captured 0 to 1.5 us after each tick, and B at
  // 526 kHz is early when it beats A's stamp of its tick. Its re-arm then
  // waits 1.9 us and often spans the next tick. Each commit is written when a
  // re-arm is out shortly before A's boundary tick, and a re-arm stamp that
  // comes after A's switch stamp gives the new epoch's first interval. B runs
  // reciprocal mode on A's ticks and does not stream, since STREAM refuses a
  // streaming B.
  task interval_rearm_commit();
    bit ok;
    int unsigned compared;
    signal(0, 1.0e6 / 1.5, 2.0e-6, 4.0);
    signal(1, 1.0e6 / 1.9, -3.0e-6, 4.0);
    interval_pair(0, 1, 192, 5, 1.0e6 / 1.5, 0);
    start_named(4'b0011, ok);
    if (!ok) return;
    env.wait_results(0, 3, 200_000, "time interval before the commits");
    for (int round = 0; round < 24; round++) begin
      env.settings[0].holdoff = round % 2;
      wait_rearm_before_boundary(0, 1, 50_000);
      start_named(4'b0011, ok);
      env.wait_results(0, env.results[0].size() + 1, 200_000, "time interval after a commit");
    end
    env.wait_cycles(3_000);

    compared = check_interval(0, "unchanged-edge commits");
    env.check(compared >= 30, $sformatf("%0d time interval results replayed", compared));
    env.note($sformatf("%0d old-epoch B re-arm stamps while A's switch stamp waited",
                       env.model.reached("ti_old_epoch_after_switch")));
    env.check(env.model.reached("ti_old_epoch_after_switch") > 0,
              "an outstanding B re-arm at a switch answered after A's switch stamp");
    env.check(env.model.reached("ti_old_epoch_past") > 0,
              "such a re-arm past the threshold, ending the switch stamp's measurement as ambiguous");
  endtask

  // Until channel b has a triggered arm outstanding and channel a's next
  // boundary tick is 15 to 150 cycles away, so that a commit written now
  // switches while the arm waits
  task wait_rearm_before_boundary(int a, int b, int unsigned max_cycles);
    for (int unsigned waited = 0; waited < max_cycles; waited++) begin
      kt_ref_pkg::kt_ref_channel primary = env.model.channels[a];
      kt_ref_pkg::kt_ref_channel partner = env.model.channels[b];
      longint gate = longint'(primary.active[kt_ref_pkg::S_GATE]);
      longint unsigned boundary = primary.next_tick + (gate - longint'(primary.since_boundary) - 1)
                                  * longint'(primary.active[kt_ref_pkg::S_SAMPLE]);
      if (partner.outstanding != null && partner.outstanding.trig && !partner.response_seen
          && boundary >= env.sys.cycle + 15 && boundary <= env.sys.cycle + 150)
        return;
      env.wait_cycles(1);
    end
  endtask

  // R3-2 and R5-4: B of a time interval pair takes its run's calibration arms
  // in quiet slots only, and no measurement on the clean input is ambiguous
  // while they go out. A and B see
  // the same 4.36 MHz input (22 cycles), B 30 ns behind A, and the holdoff of
  // 5 cycles makes every B tick stamp early. Its re-arm catches the next B
  // edge unless something delays it by a few cycles.
  task calib_ti_partner();
    bit ok;
    int unsigned compared;
    int unsigned cal_arms_b;
    int unsigned waited = 0;
    real hz = 1.0e12 / (22.0 * env.cfg.period_ps);
    signal(0, hz, 0.0, 3.0);
    signal(1, hz, 0.0, 3.0);
    env.fe[1].input_signal.start_ps = env.fe[0].input_signal.start_ps + 30_000.0;
    env.fe[1].retarget($realtime);
    interval_pair(0, 1, 192, 20, hz, 5);
    start_named(4'b0011, ok);
    if (!ok) return;
    env.wait_results(0, 4, 100_000, "time interval before calibration");
    env.check(count_flag(0, 0, FLAG_AMBIGUOUS) == 0 && env.results[0].size() > 0,
              $sformatf("%0d of %0d results ambiguous before calibration", count_flag(0, 0, FLAG_AMBIGUOUS),
                        env.results[0].size()));
    cal_arms_b = env.monitor.cal_arms[1];
    background_calibration(12, 150_000, 400_000);

    // the second run is the one on B, after A's
    while (waited < 1_200_000 && !(env.model.calib.finished_runs.size() >= 2)) begin
      env.wait_cycles(5_000);
      waited += 5_000;
    end
    env.check(env.model.calib.finished_runs.size() >= 2, "runs on A and B ended");
    env.check(env.monitor.cal_arms[1] > cal_arms_b && env.model.calib.swaps_of[1].size() > 0,
              $sformatf("%0d calibration arms on B of a time interval pair, %0d swaps",
                        env.monitor.cal_arms[1] - cal_arms_b, env.model.calib.swaps_of[1].size()));
    env.check(count_flag(0, 0, FLAG_AMBIGUOUS) == 0,
              $sformatf("%0d time interval results ambiguous on a clean input", count_flag(0, 0, FLAG_AMBIGUOUS)));
    compared = check_interval(0, "time interval during calibration");
    env.check(compared >= 20, $sformatf("%0d time interval results replayed", compared));
    stop_channels(4'b0011);
  endtask

  // R3-4 and R4-9: SPAN refuses a time interval holdoff above S_f + TIMEOUT,
  // beyond which no measurement can pair, after RANGE and before PAIRING.
  // S_f is the S of the schedule the channel follows.
  task commit_rules_holdoff();
    bit ok;
    int unsigned limit;
    interval_pair(0, 1, 960, 10, 1.0e6, 0);
    limit = 960 + env.settings[0].timeout;
    env.settings[0].holdoff = limit + 1;
    refuse_expect(4'b0011, REFUSE_SPAN, "time interval with a holdoff one above S + TIMEOUT");
    env.settings[0].holdoff = 5_000_000;
    refuse_expect(4'b0011, REFUSE_SPAN, "time interval with a holdoff far above S + TIMEOUT");
    env.settings[0].gate = 0;
    refuse_expect(4'b0011, REFUSE_RANGE, "time interval with a holdoff above the limit and G = 0");
    env.settings[0].gate = 10;
    refuse_expect(4'b0001, REFUSE_SPAN, "time interval with a holdoff above the limit, its partner left out");

    // A on its partner's schedule takes the partner's S as S_f
    env.settings[2] = recip(2, 96_000, 10, 1.0e6, 20_000);
    env.settings[2].mode = MODE_INTERVAL;
    env.settings[2].arm_source = 1'b1;
    env.settings[2].partner = 2'd3;
    env.settings[2].holdoff = 1920 + 20_000 + 1;
    env.settings[3] = recip(3, 1920, 10, 1.0e6);
    refuse_expect(4'b1100, REFUSE_SPAN, "time interval on the partner's schedule, holdoff one above S_f + TIMEOUT");

    // At the limit, the old limit of S, the same holdoff outside time
    // interval and a disabled channel are accepted. The run at the limit
    // waits for its gates, whose measurements cannot pair, so every gate
    // is no-data. The accepted A on its partner's schedule is not run
    // because the model runs a partner-armed channel on its own S.
    signal(0, 1.0e6, 0.0, 3.0);
    signal(1, 1.0e6, 0.0, 3.0);
    signal(2, 1.0e6, 0.0, 3.0);
    signal(3, 1.0e6, 0.0, 3.0);
    env.settings[0].holdoff = limit;
    start_named(4'b0011, ok);
    if (ok) begin
      env.wait_results(0, 2, 100_000, "time interval with a holdoff at the limit");
      stop_channels(4'b0011);
    end
    env.settings[0].holdoff = 960;
    env.settings[0].enable = 1'b1;
    env.settings[1].enable = 1'b1;
    start_named(4'b0011, ok);
    if (ok) begin
      env.wait_results(0, env.results[0].size() + 2, 100_000, "time interval with a holdoff of S");
      stop_channels(4'b0011);
    end
    env.settings[2] = recip(2, 960, 10, 1.0e6);
    env.settings[2].holdoff = 5_000_000;
    env.settings[3] = disabled(env.settings[3]);
    start_named(4'b1100, ok);
    if (ok) stop_channels(4'b1100);
    env.settings[2] = recip(2, 960, 10, 1.0e6);
    env.settings[2].mode = MODE_INTERVAL;
    env.settings[2].partner = 2'd3;
    env.settings[2].holdoff = 5_000_000;
    env.settings[2].enable = 1'b0;
    start_named(4'b1100, ok);
  endtask
endclass

// Directed tests of the design review's R4 rows, and the status record of the
// record stream
class kt_test_review extends kt_test_modes;

  function new(kt_env env, string scenario);
    super.new(env, scenario);
  endfunction

  function longint unsigned budget();
    case (scenario)
      "mode_interval_rearm_chain", "calib_triggered_channels": return 2_000_000;
      "calib_triggered_background": return 3_000_000;
      "mode_pulse_fast_tick", "mode_interval_rearm_edge", "mode_interval_to_pulse", "mode_total_partner_pause",
      "mode_interval_to_pulse_drift":
      return 1_000_000;
      default: return 600_000;
    endcase
  endfunction

  function real cycles_of(real hz);
    return 1.0e12 / (hz * env.cfg.period_ps);
  endfunction

  task body();
    env.model.stream.keep_history = 1'b1;
    collect(4'b1111);
    case (scenario)
      "mode_pulse_fast_tick": pulse_fast_tick();
      "mode_interval_rearm_chain": interval_rearm_chain();
      "mode_interval_rearm_edge": interval_rearm_edge();
      "mode_interval_to_pulse": interval_to_pulse();
      "mode_interval_to_pulse_drift": interval_to_pulse(1.004e6, 16);
      "calib_triggered_channels": calib_triggered_channels();
      "calib_triggered_background": calib_triggered_background();
      "mode_total_partner_pause": total_partner_pause();
      "commit_rules_partner": commit_rules_partner();
      "stream_status": stream_status();
      default: env.fail($sformatf("no scenario %s", scenario));
    endcase
  endtask

  // pulse width results of one channel and epoch that hold a measurement
  function int unsigned pulse_data(int ch, int unsigned epoch, output int unsigned total);
    int unsigned with_data = 0;
    total = 0;
    for (int i = 0; i < env.results[ch].size(); i++) begin
      kt_result_t record = env.results[ch][i].record;
      if (record.epoch != epoch || record.header.mode != MODE_PULSE_WIDTH) continue;
      total++;
      if (!record.header.flags.no_data) with_data++;
    end
    return with_data;
  endfunction

  // R4-1: ticks much faster than the input (S = 96 on a 100 kHz square wave,
  // whose E to E' time is 480 cycles), then S = 520, a few dozen cycles
  // longer than E to E'. Every gate holds several whole measurements.
  task pulse_fast_tick();
    int unsigned samples[2] = '{96, 520};
    int unsigned gates[2] = '{200, 40};
    bit ok;
    signal(0, 100.0e3, 2.0e-6, 4.0);
    signal(1, 100.0e3, -3.0e-6, 4.0);
    for (int setting = 0; setting < 2; setting++) begin
      int unsigned epoch;
      for (int ch = 0; ch < 2; ch++) env.settings[ch] = pulse(ch, samples[setting], gates[setting], 100.0e3, ch[0]);
      start_named(4'b0011, ok);
      if (!ok) return;
      epoch = env.epoch;
      for (int ch = 0; ch < 2; ch++) env.wait_results(ch, env.results[ch].size() + 5, 400_000, "pulse width");
      for (int ch = 0; ch < 2; ch++) begin
        int unsigned total;
        int unsigned with_data = pulse_data(ch, epoch, total);
        env.check(total >= 4 && with_data == total,
                  $sformatf("S = %0d: channel %0d has %0d of %0d gates of epoch %0d with a measurement",
                            samples[setting], ch, with_data, total, epoch));
      end
    end
    stop_channels(4'b0011);
    for (int ch = 0; ch < 2; ch++) begin
      expect_clean(ch, 0, env.results[ch].size() - 1, "pulse width at fast ticks");
      env.check(check_pulse(ch, "pulse width at fast ticks") >= 10,
                $sformatf("channel %0d: pulse width results replayed", ch));
    end
  endtask

  // The most records of channel b between two records of channel a, over
  // the records of a of the given epochs in cycles from to to. A takes no
  // triggered arms, so its records mark its ticks.
  function int unsigned worst_rearms(int a, int b, bit epochs[int unsigned], longint unsigned from,
                                     longint unsigned to, output int unsigned ticks);
    kt_ref_pkg::hist_t records_a[$];
    kt_ref_pkg::hist_t records_b[$];
    int unsigned worst = 0;
    history(a, records_a);
    history(b, records_b);
    ticks = 0;
    for (int i = 0; i + 1 < records_a.size(); i++) begin
      int unsigned count = 0;
      if (!epochs.exists(records_a[i].epoch) || records_a[i].cycle < from || records_a[i + 1].cycle >= to) continue;
      ticks++;
      foreach (records_b[j])
        if (records_b[j].cycle >= records_a[i].cycle && records_b[j].cycle < records_a[i + 1].cycle) count++;
      if (count > worst) worst = count;
    end
    return worst;
  endfunction

  // R4-3: B is re-armed only while A waits for B's capture of the current
  // tick. S = 3840 with A near 1 MHz and B at 1.03 MHz, so a re-arm chain
  // would give about 40 arms per tick. Epochs with a holdoff of 3,830 keep B
  // early past most boundaries, so a re-arm is out at the switch of the
  // commit into a holdoff of 0 (the R3-3 case). Last, A's input stops for
  // six ticks with a timeout of 600 while B runs.
  task interval_rearm_chain();
    real a_hz = 0.97e6;
    real b_hz = 1.03e6;
    bit ok;
    bit short_epochs[int unsigned];
    bit stop_epoch[int unsigned];
    int unsigned ticks;
    int unsigned worst;
    int unsigned bound;
    longint unsigned stop_cycle;
    longint unsigned resume_cycle;
    signal(0, a_hz, 2.0e-6, 4.0);
    signal(1, b_hz, -3.0e-6, 4.0);
    interval_pair(0, 1, 3840, 4, a_hz, 3830);
    env.settings[0].timeout = 600;
    start_named(4'b0011, ok);
    if (!ok) return;
    env.wait_results(0, 2, 200_000, "time interval before the commits");

    for (int round = 0; round < 10; round++) begin
      env.settings[0].holdoff = 0;
      wait_rearm_before_boundary(0, 1, 100_000);
      start_named(4'b0011, ok);
      short_epochs[env.epoch] = 1'b1;
      env.wait_results(0, env.results[0].size() + 3, 200_000, "time interval without holdoff");
      env.settings[0].holdoff = 3830;
      start_named(4'b0011, ok);
      env.wait_results(0, env.results[0].size() + 2, 200_000, "time interval with a long holdoff");
    end

    // A's input stops while B runs
    env.settings[0].holdoff = 0;
    start_named(4'b0011, ok);
    stop_epoch[env.epoch] = 1'b1;
    env.wait_results(0, env.results[0].size() + 1, 200_000, "time interval before A's input stops");
    stop_cycle = env.sys.cycle;
    resume_cycle = stop_cycle + 6 * 3840;
    env.fe[0].input_signal.stop_ps = $realtime;
    env.fe[0].input_signal.resume_ps = $realtime + 6.0 * 3840.0 * env.cfg.period_ps;
    env.fe[0].retarget($realtime);
    env.wait_cycles(10 * 3840);
    stop_channels(4'b0011);

    // B's tick record, the B edges until A's record and the pairing one after it
    bound = 3 + int'($ceil((cycles_of(a_hz) + 60.0) / cycles_of(b_hz)));
    worst = worst_rearms(0, 1, short_epochs, 0, env.sys.cycle, ticks);
    env.check(ticks >= 30 && worst <= bound,
              $sformatf("holdoff 0 after an R3-3 switch: up to %0d records of B per tick of A over %0d ticks, bound %0d",
                        worst, ticks, bound));
    bound = 3 + int'($ceil((600.0 + 60.0) / cycles_of(b_hz)));
    worst = worst_rearms(0, 1, stop_epoch, stop_cycle + 3840, resume_cycle, ticks);
    env.check(ticks >= 4 && worst <= bound,
              $sformatf("A timed out: up to %0d records of B per tick of A over %0d ticks, bound %0d", worst, ticks,
                        bound));
    env.check(count_flag(0, 0, FLAG_NO_SIGNAL) >= 1, "a gate of A closed flagged no-signal while its input stopped");
    env.check(check_interval(0, "re-arm chain") >= 20, "time interval results replayed");
    env.note($sformatf("%0d old-epoch B re-arm stamps while A's switch stamp waited",
                       env.model.reached("ti_old_epoch_after_switch")));
    env.check(env.model.reached("ti_old_epoch_after_switch") > 0,
              "an outstanding B re-arm at a switch answered after A's switch stamp");
  endtask

  // A's switch stamp of an epoch, and B's first edge of that epoch's edge at
  // or after it plus the holdoff, from the macro models' true edges. Returns
  // 1 when B's macro captured that edge.
  function bit first_edge_taken(int a, int b, int unsigned epoch, output bit found);
    kt_ref_pkg::hist_t records[$];
    kt_ch_settings used_a = env.settings_of(a, epoch);
    kt_ch_settings used_b = env.settings_of(b, epoch);
    real distance;
    real t_a;
    real t_b;
    longint n;
    int index;
    found = 1'b0;
    if (used_a == null || used_b == null) return 1'b0;
    history(a, records);
    foreach (records[i]) begin
      if (records[i].epoch != epoch || records[i].kind != kt_ref_pkg::REC_KIND_STAMP || records[i].trig) continue;
      index = env.find_capture(a, records[i].ts, env.sys.reset_count, distance);
      if (index < 0 || distance > env.stamp_tolerance_ps) return 1'b0;
      found = 1'b1;
      t_a = env.fe[a].captures[index].edge_ps;
      break;
    end
    if (!found) return 1'b0;
    n = env.fe[b].input_signal.next_edge(t_a + real'(used_a.holdoff) * env.cfg.period_ps - 0.5, used_b.fall_edge);
    if (n < 0) begin
      found = 1'b0;
      return 1'b0;
    end
    t_b = env.fe[b].input_signal.edge_time(n, used_b.fall_edge);
    for (int i = 0; i < env.fe[b].captures.size(); i++) begin
      kt_fe_capture_t capture = env.fe[b].captures[i];
      if (capture.cal || capture.fall != used_b.fall_edge) continue;
      if (capture.edge_ps > t_b - 1.0 && capture.edge_ps < t_b + 1.0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Whether a record of b older than the epoch came while the measurement of
  // a's switch stamp of that epoch waited, before any B stamp of the epoch
  function bit old_record_ignored(int a, int b, int unsigned epoch);
    kt_ref_pkg::hist_t records_a[$];
    kt_ref_pkg::hist_t records_b[$];
    longint unsigned from = 0;
    longint unsigned to = 0;
    bit found = 1'b0;
    history(a, records_a);
    history(b, records_b);
    foreach (records_a[i]) begin
      if (found) begin
        to = records_a[i].cycle;
        break;
      end
      if (records_a[i].epoch == epoch && records_a[i].kind == kt_ref_pkg::REC_KIND_STAMP && !records_a[i].trig) begin
        found = 1'b1;
        from = records_a[i].cycle;
        to = 64'hFFFF_FFFF_FFFF_FFFF;
      end
    end
    if (!found) return 1'b0;
    foreach (records_b[i]) begin
      if (records_b[i].cycle < from || records_b[i].cycle >= to) continue;
      if (records_b[i].epoch == epoch) return 1'b0;
      if ($signed(records_b[i].epoch - epoch) < 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // R3-3 with B's edge changed by the commit. Set up as the unchanged-edge
  // case, but every commit flips B's edge while B's re-arm of the old edge is
  // out. That re-arm's record is ignored, so the pairing after it is
  // ambiguous, and B's first new-edge edge at or after A's switch stamp plus
  // the holdoff is either paired or gate 0 is flagged ambiguous.
  task interval_rearm_edge();
    bit ok;
    int unsigned missed = 0;
    int unsigned taken = 0;
    int unsigned ignored = 0;
    int unsigned epochs[$];
    signal(0, 1.0e6 / 1.5, 2.0e-6, 4.0);
    signal(1, 1.0e6 / 1.9, -3.0e-6, 4.0, 0.0, 0.4);
    interval_pair(0, 1, 192, 5, 1.0e6 / 1.5, 0);
    start_named(4'b0011, ok);
    if (!ok) return;
    env.wait_results(0, 3, 200_000, "time interval before the commits");
    for (int round = 0; round < 24; round++) begin
      env.settings[1].fall_edge = !env.settings[1].fall_edge;
      env.settings[0].holdoff = round % 3;
      wait_rearm_before_boundary(0, 1, 50_000);
      start_named(4'b0011, ok);
      epochs.push_back(env.epoch);
      env.wait_results(0, env.results[0].size() + 2, 200_000, "time interval after an edge change");
    end
    env.wait_cycles(3_000);

    foreach (epochs[i]) begin
      bit found;
      kt_result_t list[$];
      bit taken_here = first_edge_taken(0, 1, epochs[i], found);
      epoch_results(0, epochs[i], list);
      if (list.size() == 0 || list[0].gate != 0) begin
        env.fail($sformatf("edge change into epoch %0d: no result of gate 0", epochs[i]));
        continue;
      end
      if (old_record_ignored(0, 1, epochs[i]) && (list[0].delta_count != 0 || list[0].samples != 0)) begin
        ignored++;
        env.check(list[0].header.flags.ambiguous,
                  $sformatf("edge change into epoch %0d: an old-epoch B record was ignored, and gate 0 has flags 0x%03h",
                            epochs[i], list[0].header.flags));
      end
      if (!found) continue;
      if (taken_here) begin
        taken++;
        continue;
      end
      missed++;
      env.check(list[0].header.flags.ambiguous,
                $sformatf({"edge change into epoch %0d: B's first new-edge edge after A's switch stamp was not ",
                           "captured, and gate 0 has flags 0x%03h"}, epochs[i], list[0].header.flags));
    end
    env.note($sformatf("edge changes: first B edge captured %0d times, missed %0d times, old B record ignored %0d times",
                       taken, missed, ignored));
    env.check(taken + missed >= 20, $sformatf("%0d of 24 edge changes traced to their first B edge", taken + missed));
    env.check(ignored > 0, "an old-epoch B record ignored while the switch measurement waited");
    env.check(check_interval(0, "edge-change commits") >= 30, "time interval results replayed");
    env.check(check_rearm_edges(1, "edge-change commits") >= 20, "B re-arms checked for their epoch's edge");
  endtask

  // Old-epoch TRIG stamps of channel b that came after its switch into pulse
  // width, where pulse width must ignore them
  function int unsigned late_old_triggers(int b);
    kt_ref_pkg::hist_t records[$];
    bit [31:0] loaded = 0;
    int unsigned count = 0;
    history(b, records);
    foreach (records[i]) begin
      kt_ch_settings used;
      if (!records[i].trig) begin
        loaded = records[i].epoch;
        continue;
      end
      used = env.settings_of(b, loaded);
      if (records[i].kind == kt_ref_pkg::REC_KIND_STAMP && $signed(records[i].epoch - loaded) < 0 && used != null
          && used.mode == MODE_PULSE_WIDTH)
        count++;
    end
    return count;
  endfunction

  // Moves channel ch's edges to `offset` cycles after each tick of channel
  // ticker, for an input whose period is the ticker's S. The first edge comes
  // one period before that, so that an arm already out takes it and the
  // ticker's next tick finds the macro free.
  task align_input(int ch, int ticker, longint unsigned offset);
    kt_signal input_signal = env.fe[ch].input_signal;
    longint unsigned sample = longint'(env.model.channels[ticker].active[kt_ref_pkg::S_SAMPLE]);
    longint unsigned tick;
    do begin
      env.wait_cycles(1);
      tick = env.model.channels[ticker].next_tick;
    end while (tick + offset < env.sys.cycle + sample + 20);
    env.fe[ch].count_preset += uint64_t'(input_signal.count_upto($realtime));
    input_signal.start_ps = $realtime + real'(tick + offset - sample - env.sys.cycle) * env.cfg.period_ps;
    env.fe[ch].retarget($realtime);
  endtask

  // channel ch's input falls silent now and comes back with an edge at cycle `at`
  function void restart_input(int ch, real at);
    kt_signal input_signal = env.fe[ch].input_signal;
    real edge_ps = $realtime + (at - real'(env.sys.cycle)) * env.cfg.period_ps;
    env.fe[ch].count_preset += uint64_t'(input_signal.count_upto($realtime));
    input_signal.start_ps = edge_ps;
    input_signal.stop_ps = $realtime;
    input_signal.resume_ps = edge_ps - 0.25 * env.cfg.period_ps;
    env.fe[ch].retarget($realtime);
  endfunction

  // A commit of `mask` that switches the time interval pair (a, b) at a's
  // boundary tick T while an early B stamp's re-arm is still to go out. Both
  // inputs fall silent 20 cycles before a's tick T - S, after B's last
  // capture of the tick before, so B is free on that tick. Its tick arm then
  // captures B's first edge again, at T - 12.5. Its response comes in T - 8,
  // so B is free for its switch arm in T and the record reaches the
  // sequencer in T - 2, while A still names B. A's first edge again is at
  // T - 3, so A's stamp of that tick comes after B's and B's is ahead. The
  // re-arm it asks for is driven in T + 2 and goes out after B's switch arm,
  // so its old-epoch record comes after B's switch record. With after_hz, B's
  // input changes to that frequency in T + 20.
  task commit_rearm_across_switch(int a, int b, bit [3:0] mask, output bit accepted, input real after_hz = 0.0);
    kt_ref_pkg::kt_ref_channel primary = env.model.channels[a];
    longint unsigned sample = longint'(primary.active[kt_ref_pkg::S_SAMPLE]);
    longint unsigned gate = longint'(primary.active[kt_ref_pkg::S_GATE]);
    longint unsigned boundary;
    longint unsigned cycle;
    do begin
      env.wait_cycles(1);
      boundary = primary.next_tick + (gate - longint'(primary.since_boundary) - 1) * sample;
    end while (primary.next_tick < env.sys.cycle || boundary < env.sys.cycle + 2 * sample + 100);
    env.wait_cycles(boundary - sample - 20 - env.sys.cycle);
    restart_input(b, real'(boundary) - 12.5);
    restart_input(a, real'(boundary) - 3.0);
    commit_named(mask, accepted, cycle);
    if (accepted && after_hz > 0.0 && env.sys.cycle < boundary + 20) begin
      env.wait_cycles(boundary + 20 - env.sys.cycle);
      signal(b, after_hz, -3.0e-6, 4.0);
    end
    if (accepted) env.wait_not_pending(mask, 40_000, scenario);
  endtask

  // R4-4: a commit that turns a time interval pair into reciprocal on A and
  // pulse width on B's own schedule while B's re-arm is still to go out, and
  // back again. Before each commit A's edges come 100 cycles after its ticks
  // at S = 192 and B's 60 and 156 cycles after them, so B's second capture
  // of a tick pairs and B is free at every tick. The commit is then steered
  // so that B's last stamp before the switch asks for a re-arm that goes out
  // after B's switch arm. The drifting form runs B at 1.004 MHz.
  task interval_to_pulse(real b_hz = 1.0e6, int rounds = 8);
    real a_hz = 1.0e12 / (192.0 * env.cfg.period_ps);
    bit ok;
    int unsigned late;
    signal(0, a_hz, 0.0, 4.0);
    signal(1, b_hz, -3.0e-6, 4.0, 0.0, 0.35);
    for (int round = 0; round < rounds; round++) begin
      interval_pair(0, 1, 192, 5, a_hz, 0);
      start_named(4'b0011, ok);
      if (!ok) return;
      align_input(0, 0, 100);
      align_input(1, 0, 60);
      env.wait_results(0, env.results[0].size() + 2, 200_000, "time interval before the commit");
      env.settings[0] = recip(0, 192, 5, a_hz);
      env.settings[1] = pulse(1, 960, 2, 1.0e6, round[1]);
      commit_rearm_across_switch(0, 1, 4'b0011, ok);
      if (!ok) return;
      env.wait_results(1, env.results[1].size() + 3, 200_000, "pulse width on the former B");
    end
    stop_channels(4'b0011);
    late = late_old_triggers(1);
    env.note($sformatf("%0d re-arms of the pair answered after B's switch into pulse width", late));
    env.check(late > 0, "a re-arm of the pair's epoch answered after B's switch into pulse width");
    env.check(check_pulse(1, "pulse width after a time interval pair") >= 16, "pulse width results replayed");
    env.check(check_interval(0, "time interval before the commits") >= 16,
              "time interval results replayed");
    env.check(env.mode_check.checked[4] >= 16, $sformatf("%0d pulse width results checked against the input",
                                                        env.mode_check.checked[4]));
  endtask

  // R4-5: background calibration with a time interval pair (0, 1), pulse
  // width on 2 and reciprocal on 3. Runs go to channels 0 and 3 only, none
  // fails, and once A is calibrated its results still carry uncal from B.
  task calib_triggered_channels();
    bit ok;
    bit err;
    bit [31:0] status;
    bit [31:0] cal_status;
    bit busy = 1'b0;
    int unsigned runs = 0;
    int unsigned run_channels[4] = '{0, 0, 0, 0};
    int unsigned failed_polls = 0;
    bit [31:0] failed_status = 0;
    longint unsigned swap_cycle = 0;
    longint unsigned started;
    int unsigned after_swap = 0;
    int unsigned without_uncal = 0;
    signal(0, 1.2e6, 2.0e-6, 4.0);
    signal(1, 0.9e6, -1.0e-6, 4.0);
    signal(2, 1.7e6, 3.0e-6, 4.0, 0.0, 0.3);
    signal(3, 2.5e6, -2.0e-6, 4.0);
    interval_pair(0, 1, 960, 10, 1.2e6, 0);
    env.settings[2] = pulse(2, 960, 10, 1.7e6);
    env.settings[3] = recip(3, 960, 10, 2.5e6);
    start_named(4'b1111, ok);
    if (!ok) return;
    env.wait_results(0, 2, 100_000, "time interval before calibration");
    background_calibration(12, 150_000, 400_000);

    started = env.sys.cycle;
    while (runs < 5 && env.sys.cycle < started + 1_500_000) begin
      env.wait_cycles(2_000);
      env.read_reg(REG_CAL_STATUS, cal_status, err);
      if (err) continue;
      if (cal_status[20]) run_channels[cal_status[17:16]]++;
      if (busy && !cal_status[20]) runs++;
      busy = cal_status[20];
      if (cal_status[0] && cal_status[1] && swap_cycle == 0) swap_cycle = env.sys.cycle;
      if (cal_status[11:8] != 0 || cal_status[14:12] inside {3'd2, 3'd4, 3'd5, 3'd6, 3'd7}) begin
        if (failed_polls == 0) failed_status = cal_status;
        failed_polls++;
      end
    end
    env.check(failed_polls == 0, $sformatf("CAL_STATUS showed a failed run in %0d polls, first 0x%08h", failed_polls,
                                           failed_status));
    env.read_reg(REG_STATUS, status, err);
    env.check(!err && !status[ST_CAL_FAIL], $sformatf("STATUS 0x%08h: CAL_FAIL set", status));
    env.read_reg(REG_CAL_STATUS, cal_status, err);
    env.check(runs >= 4, $sformatf("%0d calibration runs ended", runs));
    env.check(run_channels[0] > 0 && run_channels[1] > 0 && run_channels[2] > 0 && run_channels[3] > 0,
              $sformatf("runs seen on channels 0 to 3: %0d %0d %0d %0d polls", run_channels[0], run_channels[1],
                        run_channels[2], run_channels[3]));
    env.check(cal_status[3:0] == 4'b1111, $sformatf("CAL_STATUS 0x%08h: calibrated channels 0x%0h, expected 0xf",
                                                   cal_status, cal_status[3:0]));

    // once A and B both have tables, A's intervals lose uncal
    for (int i = 0; i < env.results[0].size(); i++) begin
      kt_result_t record = env.results[0][i].record;
      if (swap_cycle == 0 || env.results[0][i].cycle < swap_cycle + 3 * 9600 || record.delta_count == 0) continue;
      after_swap++;
      if (!record.header.flags.uncal) without_uncal++;
    end
    env.check(after_swap >= 5 && without_uncal >= 3,
              $sformatf("%0d of %0d time interval results lack uncal after A and B were calibrated", without_uncal,
                        after_swap));
    require_count("cal_arm_interval_b", "calibration arms on B of the pair");
    require_count("cal_arm_pulse", "calibration arms on the pulse width channel");
    env.check(check_interval(0, "time interval during calibration") >= 20,
              "time interval results replayed");
    env.check(check_pulse(2, "pulse width during calibration") >= 20, "pulse width results replayed");
    stop_channels(4'b1111);
  endtask

  function void require_count(string name, string what);
    env.note($sformatf("%s (%s): %0d", what, name, env.model.reached(name)));
    env.check(env.model.reached(name) > 0, $sformatf("reached: %s", what));
  endfunction

  // results of channel ch read before and after a cycle
  function void around(int ch, longint unsigned cycle, output int unsigned before_count,
                       output int unsigned after_count);
    before_count = 0;
    after_count = 0;
    for (int i = 0; i < env.results[ch].size(); i++) begin
      if (env.results[ch][i].cycle < cycle) before_count++;
      else after_count++;
    end
  endfunction

  // R5-4: background runs on every triggered role. Channel 1 is B of channel
  // 0's time interval pair, channel 2 runs pulse width and channel 3 counts
  // by channel 0's edges. Each takes a run that swaps while the channel
  // measures, and results are checked on both sides of every swap.
  task calib_triggered_background();
    bit ok;
    bit err;
    bit [31:0] cal_status;
    longint unsigned started;
    longint unsigned swapped[NUM_CH];
    signal(0, 1.2e6, 2.0e-6, 4.0);
    signal(1, 0.9e6, -1.0e-6, 4.0);
    signal(2, 1.7e6, 3.0e-6, 4.0, 0.0, 0.3);
    signal(3, 2.5e6, -2.0e-6, 4.0);
    interval_pair(0, 1, 960, 10, 1.2e6, 0);
    env.settings[2] = pulse(2, 960, 10, 1.7e6);
    env.settings[3] = recip(3, 960, 10, 2.5e6);
    env.settings[3].mode = MODE_TOTALIZE;
    env.settings[3].arm_source = 1'b1;
    env.settings[3].partner = 2'd0;
    start_named(4'b1111, ok);
    if (!ok) return;
    env.wait_results(0, 2, 100_000, "time interval before calibration");
    env.wait_results(3, 2, 100_000, "gated totalize before calibration");
    background_calibration(12, 150_000, 400_000);

    // wait for a swap on each triggered channel
    started = env.sys.cycle;
    while (env.sys.cycle < started + 2_200_000 && (env.model.calib.swaps_of[1].size() == 0 ||
           env.model.calib.swaps_of[2].size() == 0 || env.model.calib.swaps_of[3].size() == 0)) begin
      env.wait_cycles(2_000);
      env.read_reg(REG_CAL_STATUS, cal_status, err);
    end
    env.wait_cycles(6 * 9600);
    env.read_reg(REG_CAL_STATUS, cal_status, err);
    env.check(!err && cal_status[3:1] == 3'b111, $sformatf("CAL_STATUS 0x%08h: channels 1 to 3 calibrated",
                                                          cal_status));

    // every swap of a triggered channel lies between results of its role
    for (int ch = 1; ch < NUM_CH; ch++) begin
      int result_channel = ch == 1 ? 0 : ch;
      int unsigned before_count;
      int unsigned after_count;
      swapped[ch] = env.model.calib.swaps_of[ch].size() > 0 ? env.model.calib.swaps_of[ch][0].from : 0;
      around(result_channel, swapped[ch], before_count, after_count);
      env.note($sformatf("channel %0d swapped in cycle %0d, %0d results of channel %0d before and %0d after", ch,
                         swapped[ch], before_count, result_channel, after_count));
      env.check(swapped[ch] != 0 && before_count >= 3 && after_count >= 3,
                $sformatf("reached: channel %0d swapped a table while its role measured", ch));
    end
    require_count("cal_arm_interval_b", "calibration arms on B of the pair");
    require_count("cal_arm_pulse", "calibration arms on the pulse width channel");
    require_count("cal_arm_total_partner", "calibration arms on the counted channel");
    env.check(check_interval(0, "time interval across B's swap") >= 20, "time interval results replayed");
    env.check(check_pulse(2, "pulse width across its swap") >= 20, "pulse width results replayed");
    stop_channels(4'b1111);
  endtask

  // R4-7: gated totalize on channel 3 by channel 2's edges while channel 2's
  // input stops for three to five ticks. A gate may span one partner
  // interval only: a tick of the partner without a trigger closes it
  // flagged no-signal, and the next gate is flagged gap.
  task total_partner_pause();
    real partner_hz = 1.7e6;
    bit ok;
    longint unsigned bound;
    signal(2, partner_hz, 2.0e-6, 4.0);
    signal(3, 4.0e6, -1.0e-6, 4.0);
    env.settings[2] = recip(2, 960, 10, partner_hz);
    env.settings[2].timeout = 600;
    env.settings[3] = recip(3, 960, 10, 4.0e6);
    env.settings[3].mode = MODE_TOTALIZE;
    env.settings[3].arm_source = 1'b1;
    env.settings[3].partner = 2'd2;
    start_named(4'b1100, ok);
    if (!ok) return;
    env.wait_results(3, 4, 200_000, "gated totalize before the partner stops");
    for (int round = 0; round < 3; round++) begin
      int unsigned from = env.results[3].size();
      env.wait_cycles(uint64_t'($urandom_range(5_000, 500)));
      env.fe[2].input_signal.stop_ps = $realtime;
      env.fe[2].input_signal.resume_ps = $realtime + real'(3 + round) * 960.0 * env.cfg.period_ps;
      env.fe[2].retarget($realtime);
      env.note($sformatf("partner input stopped for %0d ticks", 3 + round));
      for (int tick = 0; tick < 13 + round; tick++) env.wait_cycles(960);
      env.wait_results(3, from + 4, 200_000, "gated totalize after the partner resumes");
      env.check(count_flag(3, from, FLAG_NO_SIGNAL) >= 1,
                $sformatf("round %0d: a counted gate closed flagged no-signal", round));
      env.check(count_flag(3, from, FLAG_GAP) >= 1, $sformatf("round %0d: the gate after it flagged gap", round));
    end
    stop_channels(4'b1100);

    // a clean gate lies between the triggered stamps of two adjacent partner ticks
    bound = longint'(960.0 + 2.0 * cycles_of(partner_hz) + 100.0) << 16;
    for (int i = 0; i < env.results[3].size(); i++) begin
      kt_result_t record = env.results[3][i].record;
      if (record.header.mode != MODE_TOTALIZE || event_flags(record) != 0) continue;
      env.check(record.delta_time <= bound,
                $sformatf("epoch %0d gate %0d: a clean gate of %0d cycles spans more than one partner interval",
                          record.epoch, record.gate, record.delta_time >> 16));
    end
    env.check(env.no_signal_seen[2] > 0, "NO_SIGNAL[2] set while the partner's input stopped");
    env.check(env.no_signal_seen[3] == 0, "NO_SIGNAL[3] left clear, since the counted channel never timed out");
    env.check(check_total_partner(3, "partner pauses") >= 10, "gated totalize results replayed");
  endtask

  // R4-2 and R4-8: gate-by-partner totalize needs a partner S of 960, STREAM
  // counts the records per tick of the schedule a channel follows, and B of a
  // time interval pair never streams
  task commit_rules_partner();
    bit ok;
    setup_rings();
    for (int ch = 0; ch < NUM_CH; ch++) signal(ch, 1.0e6 + 0.3e6 * real'(ch), 1.0e-6 * real'(ch), 3.0, 0.0, 0.4);

    // gate-by-partner totalize, partner S at 959 and 960
    env.settings[0] = recip(0, 959, 10, 1.0e6);
    env.settings[1] = recip(1, 96_000, 10, 1.3e6);
    env.settings[1].mode = MODE_TOTALIZE;
    env.settings[1].arm_source = 1'b1;
    env.settings[1].partner = 2'd0;
    refuse_expect(4'b0011, REFUSE_PAIRING, "gate-by-partner totalize with the partner at S = 959");
    env.settings[0].sample = 960;
    start_named(4'b0011, ok);
    if (ok) begin
      env.wait_results(1, 3, 100_000, "gate-by-partner totalize at S = 960");
      stop_channels(4'b0011);
    end

    // pulse width on the partner's schedule: three captures per partner tick
    env.settings[0] = recip(0, 287, 20, 1.0e6);
    env.settings[1] = pulse(1, 96_000, 10, 1.3e6);
    env.settings[1].arm_source = 1'b1;
    env.settings[1].partner = 2'd0;
    env.settings[1].stream = 1'b1;
    refuse_expect(4'b0011, REFUSE_STREAM, "partner-armed pulse width streaming at partner S = 287");
    env.settings[0].sample = 288;
    start_named(4'b0011, ok);
    if (ok) begin
      env.wait_cycles(30_000);
      stop_and_drain(4'b0011, "partner-armed pulse width streaming at partner S = 288");
    end

    // gate-by-partner totalize: its tick capture and its triggered one
    env.settings[2] = recip(2, 191, 20, 1.6e6);
    env.settings[2].stream = 1'b1;
    env.settings[3] = recip(3, 96_000, 10, 1.9e6);
    env.settings[3].mode = MODE_TOTALIZE;
    env.settings[3].arm_source = 1'b1;
    env.settings[3].partner = 2'd2;
    env.settings[3].stream = 1'b1;
    refuse_expect(4'b1100, REFUSE_STREAM, "gate-by-partner totalize streaming at partner S = 191");
    env.settings[2].sample = 192;
    refuse_expect(4'b1100, REFUSE_PAIRING, "gate-by-partner totalize streaming at partner S = 192");
    env.settings[2].sample = 960;
    start_named(4'b1100, ok);
    if (ok) begin
      env.wait_cycles(30_000);
      stop_and_drain(4'b1100, "gate-by-partner totalize streaming at partner S = 960");
    end

    // B of a time interval pair never streams, whatever its S; A may
    interval_pair(0, 1, 960, 10, 1.0e6, 0);
    env.settings[1].stream = 1'b1;
    refuse_expect(4'b0011, REFUSE_STREAM, "B of a time interval pair streaming at S = 960");
    env.settings[1].stream = 1'b0;
    env.settings[0].stream = 1'b1;
    start_named(4'b0011, ok);
    if (ok) begin
      env.wait_cycles(30_000);
      stop_and_drain(4'b0011, "A of a time interval pair streaming at S = 960");
    end
  endtask

  // Status records: a streaming channel whose input stops longer than its
  // timeout, then a stop while its arm waits for an edge that never comes
  task stream_status();
    bit ok;
    int unsigned empties = 0;
    kt_ref_pkg::hist_t records[$];
    setup_rings();
    signal(0, 1.0e6, 1.0e-6, 4.0);
    env.settings[0] = streaming(0, 960, 10, 1.0e6);
    env.settings[0].timeout = 2_000;
    start_named(4'b0001, ok);
    if (!ok) return;
    env.wait_results(0, 2, 100_000, "streaming before the input stops");
    env.fe[0].input_signal.stop_ps = $realtime;
    env.fe[0].input_signal.resume_ps = $realtime + 12_000.0 * env.cfg.period_ps;
    env.fe[0].retarget($realtime);
    env.wait_cycles(30_000);
    env.fe[0].input_signal.stop_ps = $realtime;
    env.fe[0].input_signal.resume_ps = 1.0e30;
    env.fe[0].retarget($realtime);
    while (!(env.model.channels[0].outstanding != null && !env.model.channels[0].response_seen
             && env.model.channels[0].last_arm + 200 < env.sys.cycle))
      env.wait_cycles(1);
    stop_and_drain(4'b0001, "streaming channel stopped with its arm out");
    history(0, records);
    foreach (records[i]) if (records[i].kind == kt_ref_pkg::REC_KIND_EMPTY) empties++;
    env.check(empties >= 4, $sformatf("%0d empty records of the streaming channel", empties));
    env.check(env.no_signal_seen[0] > 0, "NO_SIGNAL[0] set while the input stopped");
    // The boundary inside the pause times out, or, in its last TIMEOUT
    // cycles, captures late and closes a gate flagged missed.
    env.check(count_flag(0, 0, FLAG_NO_SIGNAL) + count_flag(0, 0, FLAG_MISSED) >= 1
              && count_flag(0, 0, FLAG_PARTIAL) == 1,
              "a gate with a timeout in it, flagged no-signal or missed, and the stop's partial gate");
  endtask
endclass

class kt_test_list_modes;
  static function kt_test create(string name, kt_env env);
    kt_test_modes test;
    case (name)
      "mode_pulse_duty", "mode_pulse_stop", "mode_pulse_disable", "mode_pulse_edge_change",
      "mode_pulse_stream_refuse", "mode_epoch_purity", "mode_fin_storm", "mode_room_cap",
      "mode_interval_rearm_commit", "calib_ti_partner", "commit_rules_holdoff": begin
        test = new(env, name);
        return test;
      end
      "mode_pulse_fast_tick", "mode_interval_rearm_chain", "mode_interval_rearm_edge", "mode_interval_to_pulse",
      "mode_interval_to_pulse_drift", "calib_triggered_channels", "mode_total_partner_pause", "commit_rules_partner",
      "stream_status", "calib_triggered_background": begin
        kt_test_review review = new(env, name);
        return review;
      end
      default: return null;
    endcase
  endfunction
endclass
