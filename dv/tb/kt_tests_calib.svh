// Calibration, regression, resolution and precision tests

localparam bit [2:0] MODE_REGRESSION = 3'd1;

// A regression result against the macro's true edges. delta_time holds the
// RMS residual, so only the opening stamp is found among the captures.
function void kt_env::check_regression(int ch, int index);
  kt_result_t record;
  kt_ch_settings used;
  int open_index;
  real open_distance;
  real value0;
  real value1;
  real residual;
  real true_hz;
  real span_ps;
  string where;

  record = results[ch][index].record;
  where = $sformatf("channel %0d epoch %0d gate %0d (regression)", ch, record.epoch, record.gate);
  used = settings_of(ch, record.epoch);
  value0 = $bitstoreal(record.value0);
  value1 = $bitstoreal(record.value1);
  residual = $bitstoreal(record.delta_time);
  check(value0 > 0.0 && value1 > 0.0 && value0 * value1 > 1.0 - 1.0e-12 && value0 * value1 < 1.0 + 1.0e-12,
        $sformatf("%s: value0 %0.17g and value1 %0.17g are not reciprocal", where, value0, value1));
  check(residual >= 0.0 && residual * cfg.period_ps / 65536.0 <= stamp_tolerance_ps,
        $sformatf("%s: RMS residual %0.3f ps", where, residual * cfg.period_ps / 65536.0));
  open_index = find_capture(ch, record.open_ts, results[ch][index].reset_gen, open_distance);
  check(open_index >= 0 && open_distance <= stamp_tolerance_ps,
        $sformatf("%s: opening stamp 0x%016h is %0.1f ps from the nearest true edge", where, record.open_ts,
                  open_distance));

  // the fitted rate against the input's own, over the gate's span
  if (used != null && record.samples >= 2) begin
    span_ps = real'(record.samples - 1) * real'(used.sample) * cfg.period_ps;
    true_hz = fe[ch].input_signal.freq_hz * (1.0 + fe[ch].input_signal.offset)
              * real'(epoch_ftb[ch][record.epoch]) * cfg.period_ps * 1.0e-12;
    if (fe[ch].input_signal.drift == 0.0 && fe[ch].input_signal.stop_ps >= 1.0e29)
      check((value0 - true_hz) / true_hz <= 4.0 * stamp_tolerance_ps / span_ps
            && (true_hz - value0) / true_hz <= 4.0 * stamp_tolerance_ps / span_ps,
            $sformatf("%s: value0 %0.12g Hz, input %0.12g Hz on the nominal timebase", where, value0, true_hz));
  end
  if (open_index >= 0) search_from[ch] = open_index;
endfunction

virtual class kt_calib_test extends kt_test;

  // Oscillator periods in clock periods. Every one is at least T, which the
  // first-period rule needs for a uniform phase.
  real osc_periods[NUM_CH] = '{1.0313, 1.0771, 1.1137, 1.1493};
  bit ok;

  function new(kt_env env);
    super.new(env);
  endfunction

  function void oscillators();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.fe[ch].oscillator.freq_hz = 1.0e12 / (osc_periods[ch] * env.cfg.period_ps);
      env.note($sformatf("channel %0d calibration oscillator at %0.4f T", ch, osc_periods[ch]));
    end
    fork
      phase_walk();
    join_none
  endfunction

  // Calibration arms fall on slots 8 cycles apart, and an oscillator whose
  // period is near a rational fraction of 8 T would be sampled at a few phases
  // only (at 10.5 T, exactly 21). A real ring oscillator drifts against the
  // clock, so its phase is moved by a random amount every 53 cycles.
  task phase_walk();
    forever begin
      env.wait_cycles(53);
      for (int ch = 0; ch < NUM_CH; ch++)
        env.fe[ch].oscillator.start_ps += env.fe[ch].rng.range(0.0, 1.0e12 / env.fe[ch].oscillator.freq_hz);
    end
  endtask

  task calibration(bit background, int log2_hits, int unsigned interval, int unsigned timeout = 960_000_000,
                   int unsigned max_bin = 32'h1000);
    bit err;
    env.write_reg(REG_CAL_CTRL, {19'd0, 5'(log2_hits), 7'd0, background}, err);
    env.check(!err, "CAL_CTRL write accepted");
    env.write_reg(REG_CAL_INTERVAL, interval, err);
    env.check(!err, "CAL_INTERVAL write accepted");
    env.write_reg(REG_CAL_TIMEOUT, timeout, err);
    env.check(!err, "CAL_TIMEOUT write accepted");
    env.write_reg(REG_CAL_MAXBIN, max_bin, err);
    env.check(!err, "CAL_MAXBIN write accepted");
    env.commit_ok(4'b0000, 1'b1);
    env.note($sformatf("calibration: background %0d, 2^%0d hits, interval %0d, timeout %0d, widest bin %0d",
                       background, log2_hits, interval, timeout, max_bin));
  endtask

  // The reset CAL_MAXBIN of 4,096 is below the average bin at 2^20 hits, so
  // long runs allow 64 times the average share of 256 bins.
  function int unsigned widest_bin(int log2_hits);
    return 32'd1 << (log2_hits - 2);
  endfunction

  function kt_ch_settings regression(int ch, int unsigned sample, int unsigned gate, real nominal_hz,
                                     int unsigned timeout = 20_000);
    kt_ch_settings value;
    value = recip(ch, sample, gate, nominal_hz, timeout);
    value.mode = MODE_REGRESSION;
    return value;
  endfunction

  task read_cal_status(output bit [31:0] data);
    bit err;
    env.read_reg(REG_CAL_STATUS, data, err);
    env.check(!err, "CAL_STATUS read without PSLVERR");
  endtask

  // waits until the model has seen `count` runs swap in, reading CAL_STATUS on the way
  task wait_swaps(int unsigned count, longint unsigned max_cycles, string what, output bit ok);
    bit [31:0] status;
    longint unsigned start_cycle;
    start_cycle = env.sys.cycle;
    ok = 1'b0;
    while (env.model.calib.swaps < count) begin
      if (env.sys.cycle - start_cycle > max_cycles) begin
        env.fail($sformatf("%s: %0d table swaps after %0d cycles, expected %0d (%0d runs failed)", what,
                           env.model.calib.swaps, max_cycles, count, env.model.calib.failures));
        return;
      end
      env.wait_cycles(2_000);
      read_cal_status(status);
    end
    env.note($sformatf("%s: %0d swaps after %0d cycles", what, env.model.calib.swaps, env.sys.cycle - start_cycle));
    ok = 1'b1;
  endtask

  task wait_failures(int unsigned count, longint unsigned max_cycles, string what, output bit ok);
    bit [31:0] status;
    longint unsigned start_cycle;
    start_cycle = env.sys.cycle;
    ok = 1'b0;
    while (env.model.calib.failures < count) begin
      if (env.sys.cycle - start_cycle > max_cycles) begin
        env.fail($sformatf("%s: %0d failed runs after %0d cycles, expected %0d", what, env.model.calib.failures,
                           max_cycles, count));
        return;
      end
      env.wait_cycles(2_000);
      read_cal_status(status);
    end
    ok = 1'b1;
  endtask

  // a start that the design refuses ends the test instead of waiting for gates
  task start_checked(bit [3:0] mask, output bit ok, input longint unsigned max_cycles = 5_000);
    bit [3:0] code;
    longint unsigned cycle;
    for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch]) env.set_channel(ch, env.settings[ch]);
    env.commit(mask, 1'b0, ok, code, cycle);
    env.check(ok, $sformatf("commit of mask 0x%0h accepted (refused with code %0d)", mask, code));
    if (ok) env.wait_not_pending(mask, max_cycles, "start");
  endtask

  // center of a code's bin on the macro's true taps, in T/65536
  function real ideal_fine(int ch, int code);
    real low;
    real high;
    low = (code == 0) ? 0.0 : env.fe[ch].reach_ps[code-1];
    high = (code >= 256) ? env.cfg.period_ps : env.fe[ch].reach_ps[code];
    if (high > env.cfg.period_ps) high = env.cfg.period_ps;
    return (low + high) / 2.0 / env.cfg.period_ps * 65536.0;
  endfunction

  // the active table of a channel against its taps, worst entry in T/65536
  function real table_error(int ch);
    real worst;
    real error;
    bit which;
    worst = 0.0;
    which = env.model.calib.active_bank(ch);
    for (int code = 0; code <= env.model.calib.top_code(ch); code++) begin
      if (code > 0 && env.fe[ch].reach_ps[code-1] >= env.cfg.period_ps) break;
      error = real'(env.model.calib.tables[ch][which][code]) - ideal_fine(ch, code);
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
    end
    return worst;
  endfunction

  // Worst table error expected from counting alone: five standard deviations
  // of the cumulative count at mid-period, plus one tap.
  function real table_tolerance(int log2_hits);
    return 5.0 * 65536.0 * $sqrt(0.25 / real'(64'd1 << log2_hits)) + 63.0 / env.cfg.period_ps * 65536.0;
  endfunction

  function void expect_table(int ch, int log2_hits, string what);
    real worst;
    if (!env.model.calib.calibrated(ch)) begin
      env.fail($sformatf("%s: channel %0d has no accepted table", what, ch));
      return;
    end
    worst = table_error(ch);
    env.check(worst <= table_tolerance(log2_hits),
              $sformatf("%s: channel %0d table is %0.0f units from its taps at worst, tolerance %0.0f", what, ch,
                        worst, table_tolerance(log2_hits)));
    env.note($sformatf("%s: channel %0d table within %0.0f units (%0.2f ps) of its taps", what, ch, worst,
                       worst * env.cfg.period_ps / 65536.0));
  endfunction

  function bit [15:0] calibrated_flags(int ch, int index);
    return flags_of(ch, index) & ~(16'd1 << FLAG_CLAMP);
  endfunction

  function int unsigned count_calibrated(int ch);
    int unsigned count = 0;
    for (int i = 0; i < env.results[ch].size(); i++) if (!flags_of(ch, i)[FLAG_UNCAL]) count++;
    return count;
  endfunction

  // channels that every model stamp of a run must be checked on: one result per tick
  task run_gates(bit [3:0] mask, int unsigned sample, int unsigned gate);
    real hz[NUM_CH] = '{7.3137e6, 11.0317e6, 3.1113e6, 23.417e6};
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!mask[ch]) continue;
      signal(ch, hz[ch], env.fe[ch].rng.range(-20.0e-6, 20.0e-6), 3.0);
      env.settings[ch] = recip(ch, sample, gate, hz[ch]);

      // statistics blocks are left to their own tests
      env.settings[ch].block = 65_536;
    end
    collect(mask);
    start_channels(mask);
  endtask

  function void print_cycles();
    env.note($sformatf("cycle count %0d", env.sys.cycle));
  endfunction

  task run();
    super.run();
    print_cycles();
  endtask

endclass

// Short calibration of every channel with 2^12 hits; stamps checked exactly against the tables
class kt_test_cal_table extends kt_calib_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 2_000_000;
  endfunction

  task body();
    int unsigned first[NUM_CH];
    oscillators();
    run_gates(4'b1111, 960, 1);
    calibration(1'b1, 12, 10_000);
    wait_swaps(4, 1_600_000, "a table for every channel", ok);
    if (!ok) return;
    for (int ch = 0; ch < NUM_CH; ch++) first[ch] = env.results[ch].size();
    for (int ch = 0; ch < NUM_CH; ch++) env.wait_results(ch, first[ch] + 20, 60_000, "calibrated gates");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      expect_table(ch, 12, "2^12 hits");
      env.check(count_calibrated(ch) >= 19, $sformatf("channel %0d: %0d calibrated results", ch, count_calibrated(ch)));

      // the first gate after the swap can open on a stamp of the old table
      for (int i = first[ch] + 1; i < env.results[ch].size(); i++)
        env.check(calibrated_flags(ch, i) == 0, $sformatf("channel %0d result %0d flags 0x%03h after its swap", ch, i,
                                                          flags_of(ch, i)));
    end
    stop_channels(4'b1111);
  endtask
endclass

// A capture whose lookup falls in the swap's own cycle uses the old table,
// and one a cycle later the new one. Once a run has its last hit in cycle r,
// the input is moved so that a capture responds in cycle r + 263, and after
// that in r + 264. This works when the channel's next tick comes before that
// capture's sample cycle, so runs are repeated until both cases were met.
class kt_test_cal_swap_race extends kt_calib_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 1_200_000;
  endfunction

  // An input of one edge per `ticks` cycles whose edges fall in cycle
  // `sample - 1`, so the next capture has that sample cycle.
  function void edge_in_cycle(int ch, longint unsigned sample, int unsigned ticks);
    real cycle_start;
    signal(ch, 1.0e12 / (real'(ticks) * env.cfg.period_ps));
    cycle_start = $realtime - env.cfg.period_ps / 2.0 + real'(sample - 1 - env.sys.cycle) * env.cfg.period_ps;
    env.fe[ch].input_signal.start_ps = cycle_start + env.cfg.period_ps / 2.0;
    env.fe[ch].retarget($realtime);
  endfunction

  function bit stamp_at(int ch, longint unsigned cycle);
    for (int i = 0; i < env.model.calib.stamps[ch].size(); i++)
      if (env.model.calib.stamps[ch][i].response_cycle == cycle) return 1'b1;
    return 1'b0;
  endfunction

  task body();
    longint unsigned target;
    longint unsigned latency;
    int unsigned runs_seen;
    int unsigned met;
    kt_ref_pkg::kt_ref_cal_run current;
    env.model.calib.log_stamps = 1'b1;
    latency = longint'(env.cfg.fe_latency);
    oscillators();
    run_gates(4'b0001, 960, 1);
    calibration(1'b1, 12, 1_000);
    met = 0;
    for (int attempt = 0; attempt < 24 && met < 2; attempt++) begin
      runs_seen = env.model.calib.finished_runs.size();
      do begin
        @(negedge env.sys.clk);
        current = env.model.calib.run;
      end while ((current == null || !current.complete()) && env.sys.cycle < budget() - 100_000);
      if (current == null || !current.complete()) break;
      target = current.last_hit + 263 + longint'(met);
      if (env.model.channels[0].next_tick + 2 <= target - latency) begin
        edge_in_cycle(0, target - latency, 960);
        env.note($sformatf("last hit in cycle %0d, a capture is placed to respond in cycle %0d", current.last_hit,
                           target));
      end else begin
        target = 0;
      end
      while (env.model.calib.finished_runs.size() == runs_seen) env.wait_cycles(100);
      env.wait_results(0, env.results[0].size() + 2, 5_000, "gates around the swap");
      if (target != 0) begin
        env.check(stamp_at(0, target), $sformatf("a stamp responds in cycle %0d", target));
        if (stamp_at(0, target)) met++;
      end
    end
    env.check(met == 2, $sformatf("captures on the swap's cycle and the next one: %0d of 2 placed", met));
    stop_channels(4'b0001);
  endtask
endclass

// A stop while a calibration arm is outstanding abandons the run without a
// second disarm. The stop's cycle is stepped through the eight phases of the
// calibration slots.
class kt_test_cal_stop extends kt_calib_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 1_500_000;
  endfunction

  function int unsigned aborted();
    int unsigned count = 0;
    foreach (env.model.calib.finished_runs[i]) if (env.model.calib.finished_runs[i].aborted) count++;
    return count;
  endfunction

  task body();
    longint unsigned start_cycle;
    oscillators();
    env.settings[0] = recip(0, 4_800, 1, 7.0e6);
    signal(0, 7.0e6);
    collect(4'b0001);
    calibration(1'b1, 12, 300);
    for (int attempt = 0; attempt < 16; attempt++) begin
      start_channels(4'b0001);
      env.set_channel(0, disabled(env.settings[0]));
      env.settings[0].enable = 1'b1;
      start_cycle = env.sys.cycle;
      do @(negedge env.sys.clk);
      while (!env.model.calib.want(0, env.sys.cycle) && env.sys.cycle - start_cycle < 20_000);
      env.wait_cycles(64'd64 + longint'(attempt) % 64'd8);
      env.commit_ok(4'b0001);
      env.wait_not_pending(4'b0001, 5_000, "stop");
      env.wait_cycles(longint'(attempt) * 64'd3);
    end
    env.note($sformatf("%0d runs abandoned, %0d of them with a calibration arm outstanding",
                       env.model.calib.runs_with(kt_ref_pkg::CAL_ABANDONED), aborted()));
    env.check(aborted() > 0, "a stop met an outstanding calibration arm");
    env.check(env.model.calib.runs_with(kt_ref_pkg::CAL_ABANDONED) >= 14, "the stops abandoned their runs");
  endtask
endclass

// A channel at S = 96 still lets a run complete between its arms
class kt_test_cal_busy extends kt_calib_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 2_500_000;
  endfunction

  task body();
    oscillators();
    run_gates(4'b1111, 96, 10);
    calibration(1'b1, 12, 1_000);
    wait_swaps(4, 2_200_000, "every busy channel calibrated", ok);
    if (!ok) return;
    for (int ch = 0; ch < NUM_CH; ch++) expect_table(ch, 12, "busy channel");
    stop_channels(4'b1111);
  endtask
endclass

// Oscillator at 10.5 T: only the first sample cycle after an arm counts, so
// the table stays centered although half the period would see 11 shares
class kt_test_cal_osc_10p5 extends kt_calib_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 4_000_000;
  endfunction

  task body();
    int unsigned discarded;
    int unsigned hits;
    discarded = 0;
    hits = 0;
    osc_periods = '{10.5, 10.5, 10.5, 10.5};
    oscillators();
    run_gates(4'b0001, 960, 1);
    calibration(1'b1, 12, 1_000);
    wait_swaps(1, 3_800_000, "one table at 10.5 T", ok);
    if (!ok) return;
    foreach (env.model.calib.finished_runs[i]) begin
      discarded += env.model.calib.finished_runs[i].empties;
      hits += env.model.calib.finished_runs[i].seen.size();
    end
    env.note($sformatf("%0d hits taken, %0d arms returned empty", hits, discarded));
    env.check(discarded > 5 * hits, "arms whose edge came after the first sample cycle returned empty");
    for (int ch = 0; ch < NUM_CH; ch++) if (env.model.calib.calibrated(ch)) expect_table(ch, 12, "10.5 T");
    stop_channels(4'b0001);
  endtask
endclass

// A run that cannot collect its hits before CAL_TIMEOUT
class kt_test_cal_timeout extends kt_calib_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 400_000;
  endfunction

  task body();
    bit [31:0] status;
    bit err;
    oscillators();
    run_gates(4'b0011, 960, 1);
    calibration(1'b1, 14, 3_000, 4_000);
    wait_failures(2, 300_000, "timed-out runs", ok);
    if (!ok) return;
    env.read_reg(REG_STATUS, status, err);
    env.check(!err && status[ST_CAL_FAIL], $sformatf("STATUS 0x%08h has CAL_FAIL", status));
    env.check(env.model.calib.swaps == 0, "no table swapped in");
    read_cal_status(status);
    env.check(status[3:0] == 4'h0, $sformatf("CAL_STATUS 0x%08h: no channel calibrated", status));
    stop_channels(4'b0011);
  endtask
endclass

// A dead tap region leaves a hole in the histogram: the run fails its
// checks, and the table accepted before stays in use
class kt_test_cal_dead_taps extends kt_calib_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 2_500_000;
  endfunction

  task body();
    bit [31:0] status;
    bit err;
    int unsigned failed_before;
    oscillators();
    run_gates(4'b1111, 960, 1);
    calibration(1'b1, 12, 5_000);
    wait_swaps(4, 1_200_000, "good tables first", ok);
    if (!ok) return;

    // three taps of channel 2 stop delaying; their codes never occur
    for (int tap = 60; tap < 63; tap++) env.fe[2].tap_ps[tap] = 0.0;
    for (int tap = 0; tap < 256; tap++)
      env.fe[2].reach_ps[tap] = env.fe[2].tap_ps[tap] + (tap == 0 ? 0.0 : env.fe[2].reach_ps[tap-1]);
    env.note("channel 2 taps 60 to 62 dead");
    failed_before = env.model.calib.failures;
    wait_failures(failed_before + 1, 1_000_000, "a run over the dead taps", ok);
    if (!ok) return;
    env.read_reg(REG_STATUS, status, err);
    env.check(!err && status[ST_CAL_FAIL], $sformatf("STATUS 0x%08h has CAL_FAIL", status));
    read_cal_status(status);
    env.check(status[2] && status[10], $sformatf("CAL_STATUS 0x%08h: channel 2 calibrated, last run failed", status));
    env.check(env.model.calib.runs_with(kt_ref_pkg::CAL_GAP) >= 1, "the run over the dead taps failed GAP");
    env.wait_results(2, env.results[2].size() + 10, 30_000, "the old table in use");

    // a widest bin below the widest tap's share
    failed_before = env.model.calib.failures;
    calibration(1'b1, 12, 5_000, 960_000_000, 20);
    wait_failures(failed_before + 2, 600_000, "runs with CAL_MAXBIN 20", ok);
    if (!ok) return;
    env.check(env.model.calib.runs_with(kt_ref_pkg::CAL_WIDE) >= 2, "runs failed WIDE");
    stop_channels(4'b1111);
  endtask
endclass

// One tap of channel 0 spans half a period, so its bin takes about half of
// the 2^14 hits, near 8,000 and above the reset CAL_MAXBIN of 4,096. The run
// must fail WIDE and swap nothing.
class kt_test_cal_wide_bin extends kt_calib_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    int log2_hits = 14;
    void'($value$plusargs("WIDE_HITS=%d", log2_hits));
    return 64'd10 * (64'd1 << log2_hits) + 400_000;
  endfunction

  // +WIDE_HITS, +WIDE_MAXBIN and +WIDE_TAP=0 (no wide tap) probe other cases
  task body();
    int log2_hits = 14;
    int unsigned max_bin = 32'h1000;
    int wide_tap = 1;
    void'($value$plusargs("WIDE_HITS=%d", log2_hits));
    void'($value$plusargs("WIDE_MAXBIN=%d", max_bin));
    void'($value$plusargs("WIDE_TAP=%d", wide_tap));

    // the nominal table misses such a tap by up to half a period
    env.stamp_tolerance_ps = env.cfg.period_ps * 0.6;
    if (wide_tap != 0) env.fe[0].tap_ps[10] = env.cfg.period_ps / 2.0;
    for (int tap = 0; tap < 256; tap++)
      env.fe[0].reach_ps[tap] = env.fe[0].tap_ps[tap] + (tap == 0 ? 0.0 : env.fe[0].reach_ps[tap-1]);
    oscillators();
    run_gates(4'b0001, 960, 1);
    calibration(1'b1, log2_hits, 1_000_000, 960_000_000, max_bin);
    wait_failures(1, budget() - 100_000, "the run over the wide tap", ok);
    if (!ok) return;
    env.check(env.model.calib.runs_with(kt_ref_pkg::CAL_WIDE) == 1, "the run failed WIDE");
    env.check(!env.model.calib.calibrated(0), "no table swapped in");
    stop_channels(4'b0001);
  endtask
endclass

// Background recalibration on four live channels: every tick gives a result,
// so a lost stamp or one from a half-written table shows in a result
class kt_test_cal_background extends kt_calib_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 3_000_000;
  endfunction

  // The channels keep running at the end, because a stop would close a
  // statistics block, which is not what this test is about.
  task body();
    int unsigned captures;
    longint unsigned cutoff;
    oscillators();
    for (int ch = 0; ch < NUM_CH; ch++) env.model.expect_all_results(ch);
    run_gates(4'b1111, 960, 1);
    calibration(1'b1, 12, 3_000);
    wait_swaps(8, 2_600_000, "two swaps per channel", ok);
    if (!ok) return;
    cutoff = env.sys.cycle;
    env.wait_cycles(3_000);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      captures = 0;
      foreach (env.fe[ch].captures[i])
        if (!env.fe[ch].captures[i].cal && !env.fe[ch].captures[i].in_reset &&
            env.fe[ch].captures[i].sample_cycle < cutoff) captures++;
      env.check(env.results[ch].size() + 1 >= captures,
                $sformatf("channel %0d: %0d results for %0d measurement captures", ch, env.results[ch].size(), captures));
    end
  endtask
endclass

// A 500 kHz input at 1 us sampling keeps channel 0's arm outstanding nearly
// all the time, so it offers no slot. Its calibration arms go first on
// deferred ticks instead, each delaying that arm by FE_LATENCY + 4 cycles,
// and its run still completes.
class kt_test_cal_never_idle extends kt_calib_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 1_600_000;
  endfunction

  task body();
    oscillators();
    signal(0, 500.0e3);

    // long gates keep the result reads few, so the run fits the test time
    env.settings[0] = recip(0, 96, 100, 500.0e3);
    env.settings[0].block = 65_536;
    collect(4'b0001);
    start_channels(4'b0001);
    calibration(1'b1, 12, 1_000, 1_400_000);
    wait_swaps(1, 1_500_000, "channel 0's run", ok);
    if (!ok) return;
    env.check(env.model.calib.calibrated(0), "channel 0 calibrated");
    env.note($sformatf("%0d calibration arms on channel 0", env.monitor.cal_arms[0]));
    stop_channels(4'b0001);
  endtask
endclass

// Regression on four channels at 1 MS/s with offset, drift and jitter
class kt_test_lsq_four extends kt_calib_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 200_000;
  endfunction

  task body();
    real hz[NUM_CH] = '{10.0e6, 1.234567e6, 99.99e6, 400.0e6};
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, hz[ch], env.fe[ch].rng.range(-50.0e-6, 50.0e-6), env.fe[ch].rng.range(1.0, 20.0),
             env.fe[ch].rng.range(-1.0e-3, 1.0e-3));
      env.settings[ch] = regression(ch, 96, 20 + 10 * ch, hz[ch]);
    end
    collect(4'b1111);
    start_checked(4'b1111, ok);
    if (!ok) return;
    for (int ch = 0; ch < NUM_CH; ch++) env.wait_results(ch, 10, 100_000, "regression gates");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      expect_clean(ch, 0, 10, "regression");
      expect_samples(ch, 0, 10, env.settings[ch].gate + 1, "regression");
    end
    stop_channels(4'b1111);
  endtask
endclass

// The 32-bit event counter wraps inside a regression gate
class kt_test_lsq_count_wrap extends kt_calib_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 150_000;
  endfunction

  task body();
    signal(0, 50.0e6, 3.0e-6, 5.0);
    env.fe[0].count_preset = 64'h1_0000_0000 - 64'd30_000;
    env.settings[0] = regression(0, 96, 100, 50.0e6);
    collect(4'b0001);
    start_checked(4'b0001, ok);
    if (!ok) return;
    env.wait_results(0, 8, 100_000, "wrap");
    expect_clean(0, 0, 8, "32-bit wrap inside a gate");
    env.check(env.fe[0].captures[$].count > 64'hFFFF_FFFF, "the counter passed its 32-bit wrap");
    stop_channels(4'b0001);
  endtask
endclass

// The input stops in the middle of a regression gate and comes back
class kt_test_lsq_input_stop extends kt_calib_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 150_000;
  endfunction

  task body();
    kt_signal input_signal;
    signal(0, 2.5e6, 1.0e-6, 10.0);
    env.settings[0] = regression(0, 96, 50, 2.5e6, 500);
    collect(4'b0001);
    start_checked(4'b0001, ok);
    if (!ok) return;
    env.wait_results(0, 3, 30_000, "before the stop");
    env.wait_cycles(50 * 96 / 2);
    input_signal = env.fe[0].input_signal;
    input_signal.stop_ps = $realtime;
    input_signal.resume_ps = $realtime + 3_000.0 * env.cfg.period_ps;
    env.fe[0].retarget($realtime);
    env.wait_cycles(3_000);
    env.wait_results(0, 7, 40_000, "after the input returned");
    env.check(count_flag(0, 0, FLAG_NO_SIGNAL) == 1,
              $sformatf("exactly one no-signal gate, saw %0d", count_flag(0, 0, FLAG_NO_SIGNAL)));
    env.check(count_flag(0, 0, FLAG_GAP) == 1, $sformatf("exactly one gap gate, saw %0d", count_flag(0, 0, FLAG_GAP)));
    stop_channels(4'b0001);
  endtask
endclass

// Regression on every channel at 10 us gates with a commit at every boundary
class kt_test_lsq_full_load extends kt_calib_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 400_000;
  endfunction

  task body();
    real hz[NUM_CH] = '{10.0e6, 25.0e6, 5.0e6, 50.0e6};
    int unsigned commits;
    bit accepted;
    bit [3:0] code;
    longint unsigned cycle;
    int unsigned retries;
    int unsigned room_retries;
    int unsigned most_retries;
    int unsigned first_epoch;
    int unsigned last_epoch;
    int unsigned missed;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, hz[ch], 1.0e-6 * real'(ch + 1), 4.0);
      env.settings[ch] = regression(ch, 96, 10, hz[ch]);
    end
    collect(4'b1111);
    start_checked(4'b1111, ok);
    if (!ok) return;

    // commit again as soon as the previous one completes, alternating the nominal value
    commits = 0;
    room_retries = 0;
    most_retries = 0;
    first_epoch = env.epoch + 1;
    while (commits < 150) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        env.settings[ch].nominal = env.settings[ch].nominal ^ 64'h1;
        env.set_channel(ch, env.settings[ch]);
      end
      commit_retry(4'b1111, 1'b0, accepted, code, cycle, retries, 100, 8);
      room_retries += retries;
      if (retries > most_retries) most_retries = retries;
      env.check(accepted || code == REFUSE_OVERLAP, $sformatf("commit at full load refused with code %0d", code));
      if (accepted) commits++;
      env.wait_not_pending(4'b1111, 5_000, "full-load commit");
    end
    last_epoch = env.epoch;
    env.wait_cycles(3_000);

    // A commit landed at every boundary when each epoch of the run but the
    // last closed exactly its gate 0. A later gate of such an epoch is a
    // boundary that passed without a switch.
    missed = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int i = 0; i < env.results[ch].size(); i++) begin
        if (env.results[ch][i].record.epoch >= first_epoch && env.results[ch][i].record.epoch < last_epoch &&
            env.results[ch][i].record.gate != 0) missed++;
      end
    end
    $display("FULL_LOAD commits %0d, ROOM retries %0d, at most %0d for one commit, boundaries without a switch %0d",
             commits, room_retries, most_retries, missed);
    env.check(missed == 0, $sformatf("a commit at every boundary: %0d gates of the run closed without a switch",
                                     missed));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.check(count_flag(ch, 0, FLAG_PARTIAL) == 0 && count_flag(ch, 0, FLAG_NO_SIGNAL) == 0,
                $sformatf("channel %0d: no partial or no-signal gate under load", ch));
      env.check(env.results[ch].size() + 2 >= env.model.predicted_results(ch),
                $sformatf("channel %0d: %0d results read of %0d gates", ch, env.results[ch].size(),
                          env.model.predicted_results(ch)));
    end
    env.note($sformatf("%0d commits accepted at full load", commits));
    stop_channels(4'b1111);
  endtask
endclass

// Single-shot resolution: 2^HITS hits (20 by default), then captures on the
// calibrated channel. +STAMP_DUMP and +FE_DUMP write what the scoring needs.
class kt_test_resolution extends kt_calib_test;
  int log2_hits = 20;
  int unsigned gates = 2_000;

  function new(kt_env env);
    super.new(env);
    void'($value$plusargs("HITS=%d", log2_hits));
    void'($value$plusargs("GATES=%d", gates));
  endfunction

  function longint unsigned budget();
    return 64'd16 * (64'd1 << log2_hits) + 64'd1000 * gates + 2_000_000;
  endfunction

  // Runs go only to running channels, so channel 0 measures throughout and
  // is the one calibrated. Its stamps count from the swap on.
  task body();
    string path;
    int unsigned first;
    oscillators();
    env.model.calib.log_stamps = 1'b1;

    // one tick per millisecond while the hits are collected, which keeps the
    // run short, then one result per tick
    run_gates(4'b0001, 96_000, 1);
    calibration(1'b1, log2_hits, 1_000, 960_000_000, widest_bin(log2_hits));
    wait_swaps(1, budget() - 64'd1000 * gates - 1_000_000, "the first table", ok);
    if (!ok) return;
    calibration(1'b0, log2_hits, 1_000, 960_000_000, widest_bin(log2_hits));
    expect_table(0, log2_hits, "resolution run");
    env.settings[0].sample = 960;
    start_checked(4'b0001, ok, 100_000);
    if (!ok) return;
    first = env.results[0].size();
    env.wait_results(0, first + gates, 64'd1000 * gates + 100_000, "calibrated stamps");
    stop_channels(4'b0001);
    print_cycles();
    if ($value$plusargs("STAMP_DUMP=%s", path)) env.model.calib.dump_stamps(path);
    if ($value$plusargs("RESULT_DUMP=%s", path)) dump_results(path);
    if ($value$plusargs("TABLE_DUMP=%s", path)) env.model.calib.dump_tables(path);
  endtask

  // every result read, with both of its stamps as the design gave them
  function void dump_results(string path);
    int file;
    file = $fopen(path, "w");
    if (file == 0) begin
      env.fail($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(file, "channel,epoch,gate,flags,samples,open_ts,close_ts,value0");
    for (int c = 0; c < NUM_CH; c++)
      for (int i = 0; i < env.results[c].size(); i++)
        $fdisplay(file, "%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d", c, env.results[c][i].record.epoch,
                  env.results[c][i].record.gate, env.results[c][i].record.header.flags,
                  env.results[c][i].record.samples, env.results[c][i].record.open_ts,
                  env.results[c][i].record.open_ts + env.results[c][i].record.delta_time,
                  env.results[c][i].record.value0);
    $fclose(file);
  endfunction
endclass

// Regression precision: calibrated tables, then GATES regression gates of
// 200 us at 1 us sampling on jitter-free inputs. Channel 3 takes the
// near-commensurate input, 10 MHz plus 0.1 ppm. +INPUT<c>_HZ sets another
// input on channel c.
class kt_test_precision extends kt_calib_test;
  int log2_hits = 20;
  int unsigned gates = 100;
  int unsigned calibration_sample = 96_000;
  int unsigned first[NUM_CH];
  real input_hz[NUM_CH] = '{7.31371e6, 13.1713e6, 2.71828e6, 10.0e6};

  function new(kt_env env);
    super.new(env);

    // 10 MHz plus 0.1 ppm on the testbench clock: ten edges per 96 cycles
    input_hz[3] = 1.0e12 / (9.6 * env.cfg.period_ps) * (1.0 + 1.0e-7);
    for (int ch = 0; ch < NUM_CH; ch++) void'($value$plusargs($sformatf("INPUT%0d_HZ=%%f", ch), input_hz[ch]));
    void'($value$plusargs("HITS=%d", log2_hits));
    void'($value$plusargs("GATES=%d", gates));
  endfunction

  function longint unsigned budget();
    return 64'd4 * 12 * (64'd1 << log2_hits) + 64'd19_300 * gates + 2_000_000;
  endfunction

  // Calibration needs running channels, so the channels measure in
  // reciprocal mode until every one has its table, and then switch to
  // regression on the precision inputs. One tick per millisecond keeps the
  // testbench's work small while the hits are collected.
  task body();
    string path;
    oscillators();
    env.model.calib.log_stamps = 1'b1;
    run_gates(4'b1111, calibration_sample, 1);
    calibration(1'b1, log2_hits, 1_000, 960_000_000, widest_bin(log2_hits));
    wait_swaps(4, 64'd4 * 12 * (64'd1 << log2_hits) + 500_000, "a table for every channel", ok);
    if (!ok) return;
    calibration(1'b0, log2_hits, 1_000, 960_000_000, widest_bin(log2_hits));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, input_hz[ch]);
      env.settings[ch] = regression(ch, 96, 200, input_hz[ch]);
    end
    start_checked(4'b1111, ok, 64'(calibration_sample) + 64'd5_000);
    if (!ok) return;
    // The gates of the four channels run side by side, so every count is taken first.
    for (int ch = 0; ch < NUM_CH; ch++) first[ch] = env.results[ch].size();
    for (int ch = 0; ch < NUM_CH; ch++)
      env.wait_results(ch, first[ch] + gates + 2, 64'd19_300 * gates + 100_000, "regression gates");
    stop_channels(4'b1111);
    if ($value$plusargs("RESULT_DUMP=%s", path)) dump_results(path);
    if ($value$plusargs("STAMP_DUMP=%s", path)) env.model.calib.dump_stamps(path);
    if ($value$plusargs("TABLE_DUMP=%s", path)) env.model.calib.dump_tables(path);
    print_cycles();
  endtask

  // Regression gates only, without the epoch's gate 0. The input rate is
  // the true one, and the scoring takes value0 back to the testbench clock.
  function void dump_results(string path);
    int file;
    file = $fopen(path, "w");
    if (file == 0) begin
      env.fail($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(file, "channel,gate,flags,samples,sample_cycles,ftb,period_ps,input_hz,open_ts,value0");
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int i = 0; i < env.results[ch].size(); i++) begin
        if (env.results[ch][i].record.header.mode != MODE_REGRESSION || env.results[ch][i].record.gate == 0) continue;
        $fdisplay(file, "%0d,%0d,%0d,%0d,%0d,%0d,%0.4f,%0.9f,%0d,%0d", ch, env.results[ch][i].record.gate,
                  env.results[ch][i].record.header.flags, env.results[ch][i].record.samples,
                  env.settings[ch].sample, env.ftb, env.cfg.period_ps,
                  env.fe[ch].input_signal.freq_hz * (1.0 + env.fe[ch].input_signal.offset),
                  env.results[ch][i].record.open_ts, env.results[ch][i].record.value0);
      end
    $fclose(file);
  endfunction
endclass

// The precision run's short form for CI: 2^12 hits and ten gates, checked
// against the model only
class kt_test_precision_short extends kt_test_precision;
  function new(kt_env env);
    super.new(env);
    log2_hits = 12;
    gates = 10;
    calibration_sample = 960;
  endfunction
endclass

class kt_test_list_calib;
  static function kt_test create(string name, kt_env env);
    kt_test_cal_table       cal_table;
    kt_test_cal_swap_race   cal_swap_race;
    kt_test_cal_stop        cal_stop;
    kt_test_cal_busy        cal_busy;
    kt_test_cal_osc_10p5    cal_osc_10p5;
    kt_test_cal_timeout     cal_timeout;
    kt_test_cal_dead_taps   cal_dead_taps;
    kt_test_cal_background  cal_background;
    kt_test_cal_never_idle  cal_never_idle;
    kt_test_cal_wide_bin    cal_wide_bin;
    kt_test_lsq_four        lsq_four;
    kt_test_lsq_count_wrap  lsq_count_wrap;
    kt_test_lsq_input_stop  lsq_input_stop;
    kt_test_lsq_full_load   lsq_full_load;
    kt_test_resolution      resolution;
    kt_test_precision       precision;
    kt_test_precision_short precision_short;
    case (name)
      "cal_table": begin cal_table = new(env); return cal_table; end
      "cal_swap_race": begin cal_swap_race = new(env); return cal_swap_race; end
      "cal_stop": begin cal_stop = new(env); return cal_stop; end
      "cal_busy": begin cal_busy = new(env); return cal_busy; end
      "cal_osc_10p5": begin cal_osc_10p5 = new(env); return cal_osc_10p5; end
      "cal_timeout": begin cal_timeout = new(env); return cal_timeout; end
      "cal_dead_taps": begin cal_dead_taps = new(env); return cal_dead_taps; end
      "cal_background": begin cal_background = new(env); return cal_background; end
      "cal_never_idle": begin cal_never_idle = new(env); return cal_never_idle; end
      "cal_wide_bin": begin cal_wide_bin = new(env); return cal_wide_bin; end
      "lsq_four": begin lsq_four = new(env); return lsq_four; end
      "lsq_count_wrap": begin lsq_count_wrap = new(env); return lsq_count_wrap; end
      "lsq_input_stop": begin lsq_input_stop = new(env); return lsq_input_stop; end
      "lsq_full_load": begin lsq_full_load = new(env); return lsq_full_load; end
      "resolution": begin resolution = new(env); return resolution; end
      "precision": begin precision = new(env); return precision; end
      "precision_short": begin precision_short = new(env); return precision_short; end
      default: return null;
    endcase
  endfunction
endclass
