// Top-level tests; each one is chosen by +TEST=<name>

localparam int unsigned FLAG_PARTIAL = 0;
localparam int unsigned FLAG_NO_SIGNAL = 1;
localparam int unsigned FLAG_NO_DATA = 2;
localparam int unsigned FLAG_SHORT = 3;
localparam int unsigned FLAG_GAP = 4;
localparam int unsigned FLAG_UNCAL = 5;
localparam int unsigned FLAG_CLAMP = 6;
localparam int unsigned FLAG_SPACING = 7;
localparam int unsigned FLAG_MISSED = 10;

// commit refusal codes of the specification's table
localparam bit [3:0] REFUSE_EMPTY = 4'd1;
localparam bit [3:0] REFUSE_OVERLAP = 4'd2;
localparam bit [3:0] REFUSE_MODE = 4'd3;
localparam bit [3:0] REFUSE_RANGE = 4'd4;
localparam bit [3:0] REFUSE_SPAN = 4'd5;
localparam bit [3:0] REFUSE_PAIRING = 4'd7;
localparam bit [3:0] REFUSE_FTB = 4'd8;
localparam bit [3:0] REFUSE_ROOM = 4'd9;

// flags that any gate may carry while calibration is not built
localparam bit [15:0] FLAGS_BENIGN = (16'd1 << FLAG_UNCAL) | (16'd1 << FLAG_CLAMP);

virtual class kt_test;

  kt_env env;

  function new(kt_env env);
    this.env = env;
  endfunction

  // cycle budget for the watchdog
  virtual function longint unsigned budget();
    return 200_000;
  endfunction

  pure virtual task body();

  virtual task run();
    power_on();
    body();
    env.wait_cycles(200);
  endtask

  task power_on(int unsigned cycles = 10);
    repeat (cycles) @(posedge env.sys.clk);
    #(env.cfg.drive_ps);
    env.sys.rst_ni = 1'b1;
    do @(negedge env.sys.clk); while (env.sys.in_reset);
  endtask

  // result flag helpers

  function bit [15:0] flags_of(int ch, int index);
    return env.results[ch][index].record.header.flags;
  endfunction

  function int unsigned count_flag(int ch, int from, int unsigned flag);
    int unsigned count;
    count = 0;
    for (int i = from; i < env.results[ch].size(); i++) begin
      if (flags_of(ch, i)[flag]) count++;
    end
    return count;
  endfunction

  function void expect_clean(int ch, int from, int to, string what);
    for (int i = from; i < to && i < env.results[ch].size(); i++) begin
      env.check((flags_of(ch, i) & ~FLAGS_BENIGN) == 0,
                $sformatf("%s: channel %0d result %0d flags 0x%03h, expected none but uncal or clamp",
                          what, ch, i, flags_of(ch, i)));
    end
  endfunction

  function void expect_samples_epoch(int ch, int unsigned epoch, int unsigned samples, string what);
    for (int i = 0; i < env.results[ch].size(); i++) begin
      if (env.results[ch][i].record.epoch != epoch || (flags_of(ch, i) & ~FLAGS_BENIGN) != 0) continue;
      env.check(env.results[ch][i].record.samples == samples,
                $sformatf("%s: channel %0d result %0d holds %0d stamps, expected %0d",
                          what, ch, i, env.results[ch][i].record.samples, samples));
    end
  endfunction

  function void expect_samples(int ch, int from, int to, int unsigned samples, string what);
    for (int i = from; i < to && i < env.results[ch].size(); i++) begin
      if ((flags_of(ch, i) & ~FLAGS_BENIGN) != 0) continue;
      env.check(env.results[ch][i].record.samples == samples,
                $sformatf("%s: channel %0d result %0d holds %0d stamps, expected %0d",
                          what, ch, i, env.results[ch][i].record.samples, samples));
    end
  endfunction

  // settings and stimulus helpers

  function kt_ch_settings recip(int ch, int unsigned sample, int unsigned gate, real nominal_hz,
                                int unsigned timeout = 20_000, bit fall = 1'b0);
    kt_ch_settings value;
    value = new(ch);
    value.enable = 1'b1;
    value.mode = 3'd0;
    value.fall_edge = fall;
    value.sample = sample;
    value.gate = gate;
    value.timeout = timeout;
    value.set_nominal_hz(nominal_hz);
    return value;
  endfunction

  function kt_ch_settings disabled(kt_ch_settings from);
    kt_ch_settings value;
    value = from.copy();
    value.enable = 1'b0;
    return value;
  endfunction

  // a new input from now on; the event counter runs on from the old one
  function void signal(int ch, real hz, real offset = 0.0, real jitter_ps = 0.0, real drift = 0.0,
                       real duty = 0.5);
    kt_signal input_signal;
    input_signal = env.fe[ch].input_signal;
    env.fe[ch].count_preset += uint64_t'(input_signal.count_upto($realtime));
    input_signal.stop_ps = 1.0e30;
    input_signal.resume_ps = 1.0e30;
    input_signal.skip_every = 0;
    input_signal.freq_hz = hz;
    input_signal.offset = offset;
    input_signal.jitter_ps = jitter_ps;
    input_signal.drift = drift;
    input_signal.duty = duty;
    input_signal.start_ps = $realtime + env.fe[ch].rng.range(0.0, 1.0e12 / hz);
    env.fe[ch].retarget($realtime);
    env.note($sformatf("channel %0d input %s", ch, input_signal.describe()));
  endfunction

  task collect(bit [3:0] channels);
    bit [31:0] mask;
    mask = 32'd1 << ST_COMMIT_DONE;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (channels[ch]) mask |= (32'd1 << (ST_RESULT_LSB + ch)) | (32'd1 << (ST_NO_SIGNAL_LSB + ch));
    end
    env.enable_irq(mask);
    env.collecting = 1'b1;
  endtask

  // A commit refused with ROOM changes nothing, so software writes it again
  // once kt_fin has returned the reservations. A commit still refused after
  // `max_retries` writes fails the test.
  task commit_retry(bit [3:0] mask, bit globals, output bit accepted, output bit [3:0] code,
                    output longint unsigned cycle, output int unsigned retries,
                    input int unsigned max_retries = 200, input longint unsigned spacing = 20);
    retries = 0;
    env.commit(mask, globals, accepted, code, cycle);
    while (!accepted && code == REFUSE_ROOM) begin
      if (retries == max_retries) begin
        env.fail($sformatf("commit of mask 0x%0h still refused with ROOM after %0d retries", mask, retries));
        break;
      end
      retries++;
      env.wait_cycles(spacing);
      env.commit(mask, globals, accepted, code, cycle);
    end
  endtask

  task commit_ok_retry(bit [3:0] mask, bit globals = 1'b0);
    bit accepted;
    bit [3:0] code;
    longint unsigned cycle;
    int unsigned retries;
    commit_retry(mask, globals, accepted, code, cycle, retries);
    env.check(accepted, $sformatf("commit of mask 0x%0h accepted (refused with code %0d)", mask, code));
  endtask

  task start_channels(bit [3:0] mask, longint unsigned max_cycles = 5_000);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (mask[ch]) env.set_channel(ch, env.settings[ch]);
    end
    commit_ok_retry(mask);
    env.wait_not_pending(mask, max_cycles, "start");
  endtask

  task stop_channels(bit [3:0] mask, longint unsigned max_cycles = 5_000);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (mask[ch]) env.set_channel(ch, disabled(env.settings[ch]));
    end
    commit_ok_retry(mask);
    env.wait_not_pending(mask, max_cycles, "stop");
  endtask

  // after a stop, the channel gives one partial result and then falls silent
  task expect_one_partial(int ch, int from, string what);
    int unsigned settled;
    env.wait_cycles(2_000);
    settled = env.results[ch].size();
    env.check(count_flag(ch, from, FLAG_PARTIAL) == 1,
              $sformatf("%s: channel %0d gave %0d partial results, expected exactly one", what, ch,
                        count_flag(ch, from, FLAG_PARTIAL)));
    if (env.results[ch].size() > from) begin
      env.check(flags_of(ch, env.results[ch].size() - 1)[FLAG_PARTIAL],
                $sformatf("%s: channel %0d's last result is the partial one", what, ch));
    end
    env.wait_cycles(3_000);
    env.check(env.results[ch].size() == settled,
              $sformatf("%s: channel %0d gave %0d results after its stop completed", what, ch,
                        env.results[ch].size() - settled));
  endtask

  task expect_register(bit [11:0] addr, bit [31:0] value, string what);
    env.read_expect(addr, value, 32'hFFFF_FFFF, what);
  endtask

  // a test that needs a build parameter fails loudly without it
  function bit needs(bit condition, string what);
    if (!condition) env.fail($sformatf("this test needs %s; the build was made without it", what));
    return condition;
  endfunction

endclass

// One channel, reciprocal counting, read back over APB
class kt_test_recip_one extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  task body();
    expect_register(REG_ID, KT_ID, "ID");
    expect_register(REG_VERSION, KT_VERSION, "VERSION");
    expect_register(REG_EPOCH, 0, "EPOCH after reset");
    expect_register(REG_PENDING, 0, "PENDING after reset");
    env.read_expect(env.ch_reg(0, CH_CFG), 32'h0, 32'hFFFF_FFFF, "CFG reset, partner = channel");
    env.read_expect(env.ch_reg(2, CH_CFG), 32'h200, 32'hFFFF_FFFF, "CFG reset, partner = channel");

    signal(0, 10.0e6, 3.7e-6, 5.0);
    env.settings[0] = recip(0, 96, 20, 10.0e6, 2_000);
    collect(4'b0001);
    start_channels(4'b0001);
    expect_register(REG_EPOCH, 1, "EPOCH after the first commit");
    env.read_expect(env.ch_reg(0, CH_STATE), 32'h1, 32'h3, "channel 0 running");

    env.wait_results(0, 8, 30_000, "reciprocal gates");
    expect_clean(0, 0, 8, "steady gates");
    expect_samples(0, 0, 8, 21, "steady gates");
    env.check(env.results[0][0].record.gate == 0, "the first gate is gate 0");

    stop_channels(4'b0001);
    expect_one_partial(0, 8, "stop");
    env.read_expect(env.ch_reg(0, CH_STATE), 32'h0, 32'h3, "channel 0 stopped");
  endtask
endclass

// Four channels at once with constrained-random settings
class kt_test_recip_four extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 250_000;
  endfunction

  task body();
    kt_ch_settings value;
    real hz;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      value = new(ch);
      if (value.randomize() == 0) env.fail("settings could not be drawn");
      hz = 1.0e6 * (10.0 ** env.fe[ch].rng.range(-0.3, 2.6));
      value.set_nominal_hz(hz);
      value.timeout = value.sample + 20_000;
      env.settings[ch] = value;
      signal(ch, hz, env.fe[ch].rng.range(-50.0e-6, 50.0e-6), env.fe[ch].rng.range(0.0, 20.0),
             env.fe[ch].rng.range(-1.0e-3, 1.0e-3), env.fe[ch].rng.range(0.3, 0.7));
      env.note($sformatf("channel %0d: %s", ch, value.describe()));
    end
    collect(4'b1111);
    start_channels(4'b1111);
    for (int ch = 0; ch < NUM_CH; ch++) env.wait_results(ch, 5, 120_000, "four channels");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      expect_clean(ch, 0, 5, "four channels");
      expect_samples(ch, 0, 5, env.settings[ch].gate + 1, "four channels");
    end
    stop_channels(4'b1111);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.check(count_flag(ch, 5, FLAG_PARTIAL) <= 1, $sformatf("channel %0d: at most one partial result", ch));
    end
  endtask
endclass

// Inputs from 10 kHz to 400 MHz
class kt_test_freq_range extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 160_000;
  endfunction

  task body();
    signal(0, 10.0e3, 20.0e-6, 100.0);
    signal(1, 1.0e6, -5.0e-6, 20.0);
    signal(2, 100.0e6, 1.0e-6, 3.0);
    signal(3, 400.0e6, 0.5e-6, 2.0);
    // the 10 kHz channel waits up to 100 us for its edge, so its ticks are deferred
    env.settings[0] = recip(0, 96, 100, 10.0e3, 40_000);
    env.settings[1] = recip(1, 960, 10, 1.0e6);
    env.settings[2] = recip(2, 96, 20, 100.0e6);
    env.settings[3] = recip(3, 96, 10, 400.0e6);
    collect(4'b1111);
    start_channels(4'b1111);
    env.wait_results(1, 4, 60_000, "1 MHz");
    env.wait_results(2, 4, 60_000, "100 MHz");
    env.wait_results(3, 4, 60_000, "400 MHz");
    env.wait_results(0, 4, 100_000, "10 kHz");
    for (int ch = 1; ch < NUM_CH; ch++) expect_clean(ch, 0, 4, "frequency range");
    stop_channels(4'b1111);
  endtask
endclass

// Shortest sample interval and shortest gates
class kt_test_limits extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 120_000;
  endfunction

  task body();
    bit [31:0] room;
    bit err;
    signal(0, 10.0e6, 1.0e-6, 5.0);
    signal(1, 25.0e6, -2.0e-6, 5.0);
    signal(2, 5.0e6, 3.0e-6, 5.0);
    signal(3, 50.0e6, 0.0, 5.0);
    env.settings[0] = recip(0, 96, 10, 10.0e6);
    env.settings[1] = recip(1, 960, 1, 25.0e6);
    env.settings[2] = recip(2, 96, 10, 5.0e6, 2_000, 1'b1);
    env.settings[3] = recip(3, 480, 2, 50.0e6);
    collect(4'b1111);
    start_channels(4'b1111);
    for (int ch = 0; ch < NUM_CH; ch++) env.wait_results(ch, 20, 60_000, "10 us gates");
    expect_clean(0, 0, 20, "S = 96, G = 10");
    expect_clean(1, 0, 20, "S = 960, G = 1");
    expect_clean(2, 0, 20, "S = 96, G = 10, falling");
    expect_clean(3, 0, 20, "S = 480, G = 2");
    expect_samples(0, 0, 20, 11, "S = 96, G = 10");
    expect_samples(1, 0, 20, 2, "S = 960, G = 1");
    expect_samples(3, 0, 20, 3, "S = 480, G = 2");
    env.read_reg(REG_FIN_ROOM, room, err);
    env.check(!err && 32'(room[5:0]) <= FIN_QUEUE_DEPTH && room[12:8] <= 8, $sformatf("FIN_ROOM 0x%08h within its ranges", room));
    stop_channels(4'b1111);
  endtask
endclass

// An edge swept across a clock edge in 1 ps steps
class kt_test_edge_sweep extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 220_000;
  endfunction

  task body();
    bit accepted;
    bit [3:0] code;
    longint unsigned w;
    real step_ps;
    real first_arm_ps;
    kt_signal input_signal;
    kt_result_t record;
    kt_result_t previous;

    step_ps = 1.0;
    env.settings[0] = recip(0, 96, 10, 1.0e6);
    collect(4'b0001);
    env.set_channel(0, env.settings[0]);

    // every edge inside the metastability window is taken one clock late
    env.fe[0].meta_late_chance = 1.0;

    // The input period is 96 T + 1 ps, so each tick's edge lands 1 ps later
    // against the clock. The first one comes 150 ps before the clock edge
    // one period after the arm's own edge; the seam is crossed after 150 ticks.
    input_signal = env.fe[0].input_signal;
    input_signal.freq_hz = 1.0e12 / (96.0 * env.cfg.period_ps + step_ps);
    input_signal.start_ps = 1.0e30;
    env.commit(4'b0001, 1'b0, accepted, code, w);
    env.check(accepted, "sweep channel started");
    // first tick in w + 3, its arm sampled at the edge that begins w + 4
    @(negedge env.sys.clk);
    first_arm_ps = $realtime - env.cfg.period_ps / 2.0 + real'(w + 4 - env.sys.cycle) * env.cfg.period_ps;
    input_signal.start_ps = first_arm_ps + env.cfg.period_ps - 150.0;
    env.fe[0].retarget($realtime);
    env.note($sformatf("sweep input %s, first edge at %0.1f ps", input_signal.describe(), input_signal.start_ps));

    env.wait_results(0, 25, 180_000, "sweep");
    for (int i = 1; i < env.results[0].size(); i++) begin
      record = env.results[0][i].record;
      previous = env.results[0][i-1].record;
      env.check(record.delta_time > 0 && longint'(record.open_ts - previous.open_ts) > 0,
                $sformatf("sweep gate %0d: timestamps increase", i));
      env.check(record.open_ts == previous.open_ts + previous.delta_time,
                $sformatf("sweep gate %0d: opens where gate %0d closed", i, i - 1));
    end
    env.check(env.fe[0].late_count >= 1, $sformatf("the sweep met the metastability window (%0d late samples)",
                                                    env.fe[0].late_count));
    stop_channels(4'b0001);
  endtask
endclass

// The 32-bit event counter wraps in the middle of a gate
class kt_test_count_wrap32 extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  task body();
    signal(0, 10.0e6, 2.0e-6, 5.0);
    signal(1, 400.0e6, -1.0e-6, 2.0);
    env.fe[0].count_preset = 64'h1_0000_0000 - 64'd500;
    env.fe[1].count_preset = 64'h1_0000_0000 - 64'd20_000;
    env.settings[0] = recip(0, 96, 20, 10.0e6);
    env.settings[1] = recip(1, 96, 20, 400.0e6);
    collect(4'b0011);
    start_channels(4'b0011);
    env.wait_results(0, 8, 60_000, "wrap");
    env.wait_results(1, 8, 60_000, "wrap");
    expect_clean(0, 0, 8, "32-bit wrap");
    expect_clean(1, 0, 8, "32-bit wrap");
    env.check(env.fe[0].captures[$].count > 64'hFFFF_FFFF, "channel 0's counter passed its 32-bit wrap");
    env.check(env.fe[1].captures[$].count > 64'hFFFF_FFFF, "channel 1's counter passed its 32-bit wrap");
    stop_channels(4'b0011);
  endtask
endclass

// The 48-bit extended count wraps: top preset 0xFFFF and the counter near its top
class kt_test_count_wrap48 extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  task body();
    if (!needs(env.cfg.count_top_preset == 32'hFFFF, "COUNT_TOP_PRESET = 16'hFFFF")) return;
    signal(0, 10.0e6, 2.0e-6, 5.0);
    env.fe[0].count_preset = 64'h1_0000_0000 - 64'd500;
    env.settings[0] = recip(0, 96, 20, 10.0e6);
    collect(4'b0001);
    start_channels(4'b0001);
    env.wait_results(0, 8, 60_000, "48-bit wrap");
    expect_clean(0, 0, 8, "48-bit wrap");
    env.check(env.fe[0].captures[$].count > 64'hFFFF_FFFF, "the counter passed its wrap");
    stop_channels(4'b0001);
  endtask
endclass

// Timestamps wrap at 2^64: the coarse count starts just below 2^48
class kt_test_ts_wrap64 extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] low;
    bit [31:0] high;
    bit err;
    if (!needs(env.cfg.coarse_preset >= 64'hFFFF_FFFF_0000, "COARSE_PRESET just below 2^48")) return;
    env.read_reg(REG_TIME_LO, low, err);
    env.read_reg(REG_TIME_HI, high, err);
    env.check(high == 32'hFFFF, $sformatf("TIME_HI 0x%08h before the wrap", high));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, 2.5e6 * real'(ch + 1), 1.0e-6 * real'(ch), 5.0);
      env.settings[ch] = recip(ch, 96, 10 + 5 * ch, 2.5e6 * real'(ch + 1));
    end
    collect(4'b1111);
    start_channels(4'b1111);
    env.wait_until_cycle(64'h1_0000_0000_0000 + 5_000);
    env.read_reg(REG_TIME_LO, low, err);
    env.read_reg(REG_TIME_HI, high, err);
    env.check(high == 32'h0 && low < 32'd10_000, $sformatf("TIME 0x%04h_%08h after the wrap", high[15:0], low));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.wait_results(ch, 6, 60_000, "64-bit wrap");
      expect_clean(ch, 0, 6, "64-bit wrap");
    end
    stop_channels(4'b1111);
  endtask
endclass

// The input stops mid-gate and comes back: one no-signal gate, then a gap
class kt_test_no_signal extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  task body();
    kt_signal input_signal;
    signal(0, 1.0e6, 1.0e-6, 10.0);
    signal(1, 3.0e6, 1.0e-6, 10.0);
    env.settings[0] = recip(0, 96, 20, 1.0e6, 500);
    env.settings[1] = recip(1, 96, 20, 3.0e6, 500);
    collect(4'b0011);
    start_channels(4'b0011);
    env.wait_results(0, 3, 20_000, "before the stop");
    env.wait_cycles(20 * 96 / 2);
    input_signal = env.fe[0].input_signal;
    input_signal.stop_ps = $realtime;
    input_signal.resume_ps = $realtime + 3_000.0 * env.cfg.period_ps;
    env.fe[0].retarget($realtime);
    env.note("channel 0 input stops for 3000 cycles");
    env.wait_cycles(3_000);
    env.wait_results(0, 6, 20_000, "after the input returned");
    env.check(count_flag(0, 0, FLAG_NO_SIGNAL) == 1,
              $sformatf("exactly one no-signal gate, saw %0d", count_flag(0, 0, FLAG_NO_SIGNAL)));
    env.check(count_flag(0, 0, FLAG_GAP) == 1, $sformatf("exactly one gap gate, saw %0d", count_flag(0, 0, FLAG_GAP)));
    env.check(env.no_signal_seen[0] >= 1, "NO_SIGNAL[0] was set");
    env.check(env.no_signal_seen[1] == 0 && count_flag(1, 0, FLAG_NO_SIGNAL) == 0, "channel 1 unaffected");
    expect_clean(1, 0, env.results[1].size(), "neighbour channel");
    stop_channels(4'b0011);
  endtask
endclass

// A stop commit in the middle of a gate gives exactly one partial result
class kt_test_stop_mid_gate extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned from;
    signal(0, 7.0e6, 1.0e-6, 10.0);
    signal(1, 9.0e6, -1.0e-6, 10.0);
    env.settings[0] = recip(0, 96, 50, 7.0e6);
    env.settings[1] = recip(1, 192, 25, 9.0e6);
    collect(4'b0011);
    start_channels(4'b0011);
    env.wait_results(0, 2, 30_000, "before the stop");
    env.wait_cycles(50 * 96 / 2);
    from = env.results[0].size();
    stop_channels(4'b0001);
    expect_one_partial(0, from, "stop mid-gate");
    env.check(count_flag(1, 0, FLAG_PARTIAL) == 0, "channel 1 keeps running");
    expect_clean(1, 0, env.results[1].size(), "neighbour channel");
    stop_channels(4'b0010);
  endtask
endclass

// Commits that change S, G and then the edge at a gate boundary
class kt_test_commit_change extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 150_000;
  endfunction

  task body();
    int unsigned mark;
    int unsigned first_epoch;
    signal(0, 5.0e6, 2.0e-6, 10.0, 0.0, 0.4);
    env.settings[0] = recip(0, 96, 20, 5.0e6);
    collect(4'b0001);
    start_channels(4'b0001);
    first_epoch = env.epoch;
    env.wait_results(0, 3, 20_000, "first settings");

    // new S and G: no gap, gate 0 of the new epoch opens on the boundary stamp
    mark = env.results[0].size();
    env.settings[0] = recip(0, 192, 8, 5.0e6);
    start_channels(4'b0001, 10_000);
    env.wait_results(0, mark + 5, 30_000, "second settings");
    expect_clean(0, 0, env.results[0].size(), "S and G change");
    env.check(env.results[0][$].record.epoch == first_epoch + 1, "results carry the new epoch");
    expect_samples_epoch(0, first_epoch, 21, "G = 20");
    expect_samples_epoch(0, first_epoch + 1, 9, "G = 8");

    // new edge: the old gate closes short and the new one opens with a gap
    mark = env.results[0].size();
    env.settings[0] = recip(0, 192, 8, 5.0e6, 20_000, 1'b1);
    start_channels(4'b0001, 10_000);
    env.wait_results(0, mark + 4, 30_000, "falling edge");
    env.check(count_flag(0, 0, FLAG_SHORT) == 1, $sformatf("one short gate, saw %0d", count_flag(0, 0, FLAG_SHORT)));
    env.check(count_flag(0, 0, FLAG_GAP) == 1, $sformatf("one gap gate, saw %0d", count_flag(0, 0, FLAG_GAP)));

    // back to S = 96 without an edge change: no further gap
    mark = env.results[0].size();
    env.settings[0] = recip(0, 96, 10, 5.0e6, 20_000, 1'b1);
    start_channels(4'b0001, 10_000);
    env.wait_results(0, mark + 4, 30_000, "third settings");
    env.check(count_flag(0, mark, FLAG_GAP) == 0 && count_flag(0, mark, FLAG_SHORT) == 0,
              "no gap without an edge change");
    stop_channels(4'b0001);
  endtask
endclass

// Disjoint commits pending together, and each refusal code
class kt_test_commit_rules extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 150_000;
  endfunction

  task refuse(bit [3:0] mask, bit globals, bit [3:0] expected, string what);
    bit accepted;
    bit [3:0] code;
    longint unsigned w;
    bit [31:0] epoch_before;
    bit [31:0] pending_before;
    bit err;
    env.read_reg(REG_EPOCH, epoch_before, err);
    env.read_reg(REG_PENDING, pending_before, err);
    env.commit(mask, globals, accepted, code, w);
    env.check(!accepted && code == expected,
              $sformatf("%s: commit of mask 0x%0h global %0d %s with code %0d, expected refusal %0d",
                        what, mask, globals, accepted ? "accepted" : "refused", code, expected));
    if (accepted) begin
      env.wait_not_pending(mask, 20_000, "unexpected commit");
      return;
    end
    env.read_expect(REG_EPOCH, epoch_before, 32'hFFFF_FFFF, {what, ": EPOCH unchanged"});
    env.read_expect(REG_PENDING, pending_before, 32'hF, {what, ": PENDING unchanged"});
  endtask

  // shadow of one channel set to a bad value, refused, then restored
  task refuse_setting(int ch, kt_ch_settings bad, bit [3:0] mask, bit [3:0] expected, string what);
    kt_ch_settings good;
    good = env.settings[ch];
    env.set_channel(ch, bad);
    refuse(mask, 1'b0, expected, what);
    env.set_channel(ch, good);
  endtask

  task body();
    kt_ch_settings bad;
    int unsigned from;
    bit [2:0] refused_modes[1] = '{3'd7};

    // two channels running with 9,600-cycle gates
    signal(0, 2.0e6, 1.0e-6, 5.0);
    signal(1, 3.0e6, 1.0e-6, 5.0);
    env.settings[0] = recip(0, 96, 100, 2.0e6);
    env.settings[1] = recip(1, 96, 100, 3.0e6);
    env.settings[2] = disabled(recip(2, 96, 10, 1.0e6));
    env.settings[3] = disabled(recip(3, 96, 10, 1.0e6));
    collect(4'b1111);
    start_channels(4'b0011);
    env.wait_results(0, 1, 20_000, "running");

    // disjoint commits pending at once
    env.settings[0] = recip(0, 96, 50, 2.0e6);
    env.settings[1] = recip(1, 96, 50, 3.0e6);
    env.set_channel(0, env.settings[0]);
    env.set_channel(1, env.settings[1]);
    env.commit_ok(4'b0001);
    env.commit_ok(4'b0010);
    env.read_expect(REG_PENDING, 32'h3, 32'hF, "two disjoint commits pending");
    env.read_expect(REG_EPOCH, env.epoch, 32'hFFFF_FFFF, "each pending commit owns an epoch");
    refuse(4'b0001, 1'b0, REFUSE_OVERLAP, "overlap");
    refuse(4'b0101, 1'b0, REFUSE_OVERLAP, "overlap named with a free channel");
    env.write_expect(env.ch_reg(0, CH_SAMPLE), 32'd192, 1'b1, "shadow of a pending channel");
    env.write_expect(env.ch_reg(1, CH_GATE), 32'd7, 1'b1, "shadow of a pending channel");
    env.write_expect(REG_CAL_INTERVAL, 32'd96_000_001, 1'b0, "global shadows are never locked");
    env.write_expect(REG_CAL_INTERVAL, 32'd96_000_000, 1'b0, "global shadows are never locked");
    env.read_expect(env.ch_reg(0, CH_SAMPLE), 32'd96, 32'hFFFF_FFFF, "refused shadow write changed nothing");
    // a code later in the order is hidden behind OVERLAP
    bad = recip(2, 96, 10, 1.0e6);
    bad.mode = 3'd4;
    env.set_channel(2, bad);
    refuse(4'b0101, 1'b0, REFUSE_OVERLAP, "overlap before mode");
    env.set_channel(2, disabled(recip(2, 96, 10, 1.0e6)));
    env.wait_not_pending(4'b0011, 20_000, "disjoint commits");

    refuse(4'b0000, 1'b0, REFUSE_EMPTY, "empty");

    foreach (refused_modes[i]) begin
      bad = recip(2, 960, 10, 1.0e6);
      bad.mode = refused_modes[i];
      refuse_setting(2, bad, 4'b0100, REFUSE_MODE, $sformatf("mode %0d", refused_modes[i]));
    end
    bad = recip(2, 960, 10, 1.0e6);
    bad.mode = 3'd5;
    bad.arm_source = 1'b1;
    bad.partner = 2'd3;
    refuse_setting(2, bad, 4'b1100, REFUSE_PAIRING, "gated totalize armed by a disabled partner");

    // partner arming needs the partner enabled on its own schedule
    bad = recip(2, 960, 10, 1.0e6);
    bad.arm_source = 1'b1;
    bad.partner = 2'd3;
    refuse_setting(2, bad, 4'b1100, REFUSE_PAIRING, "arm source partner, partner disabled");
    refuse_setting(2, bad, 4'b0100, REFUSE_PAIRING, "arm source partner, partner not named");

    bad = recip(2, 95, 100, 1.0e6);
    refuse_setting(2, bad, 4'b0100, REFUSE_RANGE, "S = 95");
    bad = recip(2, 96_000_001, 1, 1.0e6);
    refuse_setting(2, bad, 4'b0100, REFUSE_RANGE, "S = 96,000,001");
    bad = recip(2, 960, 0, 1.0e6);
    refuse_setting(2, bad, 4'b0100, REFUSE_RANGE, "G = 0");
    bad = recip(2, 96, 9, 1.0e6);
    refuse_setting(2, bad, 4'b0100, REFUSE_RANGE, "S * G = 864");
    bad = recip(2, 96, (1 << 30) + 1, 1.0e6);
    refuse_setting(2, bad, 4'b0100, REFUSE_RANGE, "G = 2^30 + 1");
    bad = recip(2, 96_000_000, 1001, 1.0e6);
    refuse_setting(2, bad, 4'b0100, REFUSE_RANGE, "S * G above 96,000,000,000");
    bad = recip(2, 96, 10, 1.0e6, 15);
    refuse_setting(2, bad, 4'b0100, REFUSE_RANGE, "TIMEOUT = 15");
    bad = recip(2, 96, 10, 1.0e6);
    bad.nominal = 0;
    refuse_setting(2, bad, 4'b0100, REFUSE_RANGE, "NOMINAL = 0");
    bad = recip(2, 96, 10, 1.0e6);
    bad.block = 3;
    refuse_setting(2, bad, 4'b0100, REFUSE_RANGE, "BLOCK = 3");
    bad = recip(2, 96, 10, 1.0e6);
    bad.block = 65_537;
    refuse_setting(2, bad, 4'b0100, REFUSE_RANGE, "BLOCK = 65,537");
    bad = recip(2, 95, 10, 1.0e6, 960_000_000);
    refuse_setting(2, bad, 4'b0100, REFUSE_RANGE, "RANGE before SPAN");

    env.write_expect(REG_FTB, 32'd0, 1'b0, "FTB shadow");
    refuse(4'b0000, 1'b1, REFUSE_RANGE, "FTB = 0");
    env.write_expect(REG_FTB, FTB_RESET, 1'b0, "FTB shadow");
    env.write_expect(REG_STREAM_SIZE, 32'd11, 1'b0, "ring size shadow");
    refuse(4'b0000, 1'b1, REFUSE_RANGE, "stream ring size 11");
    env.write_expect(REG_STREAM_SIZE, 32'd12, 1'b0, "ring size shadow");
    env.write_expect(REG_RESULT_SIZE, 32'd25, 1'b0, "ring size shadow");
    refuse(4'b0000, 1'b1, REFUSE_RANGE, "result ring size 25");
    env.write_expect(REG_RESULT_SIZE, 32'd12, 1'b0, "ring size shadow");
    env.write_expect(REG_RESULT_BASE, 32'h0000_0800, 1'b0, "ring base shadow");
    refuse(4'b0000, 1'b1, REFUSE_RANGE, "result ring base not aligned");
    env.write_expect(REG_RESULT_BASE, 32'h0000_1000, 1'b0, "ring base shadow");

    bad = recip(2, 96, 10, 1.0e6, 960_000_000 - 96 + 1);
    refuse_setting(2, bad, 4'b0100, REFUSE_SPAN, "S + TIMEOUT above 10 s");
    bad = recip(2, 96, 10, 1.0e6, 900_000_000);
    bad.holdoff = 60_000_000;
    refuse_setting(2, bad, 4'b0100, REFUSE_SPAN, "S + TIMEOUT + HOLDOFF above 10 s");

    // pairing holds whether or not a channel is enabled
    bad = disabled(recip(2, 96, 10, 1.0e6));
    bad.arm_source = 1'b1;
    bad.partner = 2'd3;
    refuse_setting(2, bad, 4'b0100, REFUSE_PAIRING, "partner not named");
    env.set_channel(2, bad);
    refuse(4'b1000, 1'b0, REFUSE_PAIRING, "channel paired with a named one not named");
    env.set_channel(2, disabled(recip(2, 96, 10, 1.0e6)));

    env.shadow_ftb = 32'd95_999_000;
    env.write_expect(REG_FTB, env.shadow_ftb, 1'b0, "FTB shadow");
    refuse(4'b0000, 1'b1, REFUSE_FTB, "FTB change without the running channels");
    refuse(4'b0101, 1'b1, REFUSE_FTB, "FTB change naming one running channel");
    env.shadow_ftb = FTB_RESET;
    env.write_expect(REG_FTB, env.shadow_ftb, 1'b0, "FTB shadow");

    // The STREAM code needs a streaming mode with more than one capture per
    // tick and ROOM needs kt_fin's queue nearly full; with only mode 0 built
    // neither can be reached from the ports.
    $display("NOT COVERED commit refusal STREAM: only mode 0 is built, and S below 96 is refused as RANGE first");
    $display("NOT COVERED commit refusal ROOM: reservations never exceed 8 and gate jobs cannot fill the other 8 entries");

    // an accepted global commit that changes nothing waits for nothing
    env.commit_ok(4'b0000, 1'b1);
    env.read_expect(REG_PENDING, 32'h0, 32'hF, "M = 0, G = 1 completes at once");

    from = env.results[0].size();
    env.wait_results(0, from + 2, 20_000, "after the refusals");
    expect_clean(0, 1, env.results[0].size(), "running through refusals");
    stop_channels(4'b0011);
  endtask
endclass

// A response gap beyond SPACING_CYCLES is flagged
class kt_test_spacing extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  task body();
    kt_signal input_signal;
    if (!needs(env.cfg.spacing_cycles <= 10_000, "SPACING_CYCLES of at most 10,000")) return;
    signal(0, 1.0e6, 1.0e-6, 10.0);
    env.settings[0] = recip(0, 96, 60, 1.0e6, 30_000);
    collect(4'b0001);
    start_channels(4'b0001);
    env.wait_results(0, 2, 20_000, "before the gap");
    env.wait_cycles(60 * 96 / 3);
    input_signal = env.fe[0].input_signal;
    input_signal.stop_ps = $realtime;
    input_signal.resume_ps = $realtime + (real'(env.cfg.spacing_cycles) + 2_000.0) * env.cfg.period_ps;
    env.fe[0].retarget($realtime);
    env.note($sformatf("channel 0 input stops for %0d cycles", env.cfg.spacing_cycles + 2_000));
    env.wait_results(0, 5, 40_000, "after the gap");
    env.check(count_flag(0, 0, FLAG_SPACING) == 1,
              $sformatf("exactly one gate flagged spacing, saw %0d", count_flag(0, 0, FLAG_SPACING)));
    env.check(count_flag(0, 0, FLAG_NO_SIGNAL) == 0, "no timeout below TIMEOUT");
    stop_channels(4'b0001);
  endtask
endclass

// Reset with arms outstanding on every channel; an access and a commit in
// the first cycles after each reset
class kt_test_reset_traffic extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 150_000;
  endfunction

  task first_access(bit commit_first, bit early);
    kt_apb_result_t result;
    longint unsigned first_cycle;
    // the host may offer the setup phase in the last cycle of reset
    env.host.next_gap = 0;
    env.host.early_setup = early;
    if (commit_first) env.host.write(REG_COMMIT, 32'hF, result);
    else env.host.read(REG_ID, result);
    // a COMMIT write may take up to four wait states
    first_cycle = env.cfg.coarse_preset + (early ? 0 : 1);
    env.check(!result.aborted && result.cycle >= first_cycle && result.cycle <= first_cycle + (commit_first ? 4 : 0),
              $sformatf("first access after reset completed in cycle %0d, expected %0d%s", result.cycle, first_cycle,
                        commit_first ? " to 4 cycles later" : ""));
    if (commit_first) begin
      env.check(!result.err && !result.aborted, "commit in the first cycle after reset accepted");
      if (!result.err && !result.aborted) begin
        env.epoch++;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          env.epoch_settings[ch][env.epoch] = new(ch);
          env.epoch_ftb[ch][env.epoch] = env.ftb;
        end
      end
    end else begin
      env.check(!result.err && result.rdata == KT_ID, "ID read in the first cycle after reset");
    end
  endtask

  task run_traffic(real hz_base);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, hz_base * real'(ch + 1), 1.0e-6, 5.0);
      env.settings[ch] = recip(ch, 96, 20, hz_base * real'(ch + 1), 20_000);
    end
    start_channels(4'b1111);
  endtask

  task reset_with_arms_out(int unsigned low_cycles, bit commit_first, bit early);
    int unsigned waited;
    waited = 0;
    // slow inputs keep every macro armed most of the time
    while (!(env.fe[0].armed && env.fe[1].armed && env.fe[2].armed && env.fe[3].armed) && waited < 20_000) begin
      @(negedge env.sys.clk);
      waited++;
    end
    env.check(waited < 20_000, "all four macros armed at once before the reset");

    // an access in its setup phase when rst_ni falls is abandoned
    env.collecting = 1'b0;
    while (env.host.busy) @(negedge env.sys.clk);
    fork
      env.reset(low_cycles, 2_500.0);
      // a pulse shorter than a cycle leaves no room for it before the first access
      if (low_cycles >= 2) begin
        kt_apb_result_t cut;
        env.host.next_gap = 0;
        env.host.read(REG_VERSION, cut);
        env.check(cut.aborted, "an access cut by the reset is abandoned");
      end
      begin
        wait (env.sys.rst_ni === 1'b0);
        first_access(commit_first, early);
      end
    join
  endtask

  task body();
    collect(4'b1111);
    run_traffic(150.0e3);
    env.wait_results(0, 1, 40_000, "before the first reset");
    reset_with_arms_out(2, 1'b1, 1'b0);
    env.wait_not_pending(4'b1111, 2_000, "commit after reset");
    collect(4'b1111);
    run_traffic(1.0e6);
    for (int ch = 0; ch < NUM_CH; ch++) env.wait_results(ch, 3, 30_000, "after the first reset");

    // again, slow inputs, an ID read and a setup phase offered in reset
    run_traffic(120.0e3);
    env.wait_cycles(500);
    reset_with_arms_out(5, 1'b0, 1'b1);
    collect(4'b1111);
    run_traffic(2.0e6);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.wait_results(ch, 3, 30_000, "after the second reset");
    end

    // a pulse shorter than a clock period, with a commit offered in reset
    run_traffic(130.0e3);
    env.wait_cycles(500);
    reset_with_arms_out(0, 1'b1, 1'b1);
    env.wait_not_pending(4'b1111, 2_000, "commit after the short reset");
    collect(4'b1111);
    run_traffic(3.0e6);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.wait_results(ch, 3, 30_000, "after the third reset");
    end
    stop_channels(4'b1111);
  endtask
endclass

// Traffic after a start from random register contents
class kt_test_random_init extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  task body();
    expect_register(REG_EPOCH, 0, "EPOCH after reset");
    expect_register(REG_PENDING, 0, "PENDING after reset");
    expect_register(REG_STATUS, 0, "STATUS after reset");
    expect_register(REG_FIN_ROOM, 32'(FIN_QUEUE_DEPTH), "FIN_ROOM after reset");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.read_expect(env.ch_reg(ch, CH_STATE), 32'h0, 32'hFFFF_FFFF, "STATE after reset");
      env.read_expect(env.ch_reg(ch, CH_SAMPLE), 32'(SAMPLE_RESET), 32'hFFFF_FFFF, "SAMPLE after reset");
      env.read_expect(env.ch_reg(ch, CH_RESULT), 32'h0, 32'hFFFF_FFFF, "result window after reset");
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, 1.0e6 + 1.0e5 * real'(ch), 1.0e-6, 5.0);
      env.settings[ch] = recip(ch, 96, 10 + ch, 1.0e6 + 1.0e5 * real'(ch));
    end
    collect(4'b1111);
    start_channels(4'b1111);
    for (int ch = 0; ch < NUM_CH; ch++) env.wait_results(ch, 4, 30_000, "after a random start");
    for (int ch = 0; ch < NUM_CH; ch++) expect_clean(ch, 0, 4, "after a random start");
    stop_channels(4'b1111);
  endtask
endclass

// A stop commit after a switch's boundary arm timed out on a silent channel
class kt_test_stop_after_timeout extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  task body();
    kt_signal input_signal;
    signal(0, 1.0e6, 1.0e-6, 5.0);
    signal(1, 2.0e6, 1.0e-6, 5.0);
    env.settings[0] = recip(0, 96, 20, 1.0e6, 400);
    env.settings[1] = recip(1, 96, 20, 2.0e6, 400);
    collect(4'b0011);
    start_channels(4'b0011);
    env.wait_results(0, 2, 20_000, "before the input stops");

    input_signal = env.fe[0].input_signal;
    input_signal.stop_ps = $realtime;
    env.fe[0].retarget($realtime);
    env.note("channel 0 input stops for good");

    // the switch waits for a boundary tick whose arm then times out
    env.settings[0] = recip(0, 96, 10, 1.0e6, 400);
    env.set_channel(0, env.settings[0]);
    env.commit_ok(4'b0001);
    env.wait_not_pending(4'b0001, 20 * 96 + 2 * 400 + 2_000, "switch on a silent channel");
    env.check(env.fe[0].empty_count >= 1, "the switch arm was disarmed");
    env.wait_cycles(200);

    stop_channels(4'b0001, 2_000);
    env.wait_cycles(2_000);
    env.check(count_flag(0, 0, FLAG_PARTIAL) <= 1, "at most one partial result");
    env.check(count_flag(0, 0, FLAG_NO_SIGNAL) >= 1, "the silent gate closed as no-signal");
    env.check(env.commit_done_seen >= 2, $sformatf("COMMIT_DONE seen %0d times", env.commit_done_seen));
    expect_clean(1, 0, env.results[1].size(), "neighbour channel");
    stop_channels(4'b0010);
  endtask
endclass

// Back-to-back stop commits on four channels
class kt_test_stop_four extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned from[NUM_CH];
    int unsigned start_epoch;
    bit accepted;
    bit [3:0] code;
    longint unsigned w;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, 4.0e6 + 1.5e6 * real'(ch), 1.0e-6, 5.0);
      env.settings[ch] = recip(ch, 96 + 48 * ch, 30, 4.0e6 + 1.5e6 * real'(ch));
    end
    collect(4'b1111);
    start_channels(4'b1111);
    start_epoch = env.epoch;
    for (int ch = 0; ch < NUM_CH; ch++) env.wait_results(ch, 2, 40_000, "before the stops");
    env.wait_cycles(1_000);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      from[ch] = env.results[ch].size();
      env.set_channel(ch, disabled(env.settings[ch]));
    end
    env.host.max_idle = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.commit(4'(1 << ch), 1'b0, accepted, code, w);
      env.check(accepted, $sformatf("stop commit of channel %0d accepted (code %0d)", ch, code));
    end
    env.host.max_idle = 2;
    env.read_expect(REG_EPOCH, env.epoch, 32'hFFFF_FFFF, "one epoch per stop commit");
    env.wait_not_pending(4'b1111, 3_000, "four stops");
    env.wait_cycles(2_000);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.check(count_flag(ch, from[ch], FLAG_PARTIAL) == 1,
                $sformatf("channel %0d: %0d partial results, expected one", ch, count_flag(ch, from[ch], FLAG_PARTIAL)));
      if (env.results[ch].size() > from[ch]) begin
        env.check(env.results[ch][$].record.epoch == start_epoch,
                  $sformatf("channel %0d: the partial result carries the old epoch", ch));
      end
    end
  endtask
endclass

// Random commits on four channels: starts, stops, new S, G and edge
class kt_test_commit_random extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 400_000;
  endfunction

  task body();
    bit [31:0] pending;
    bit err;
    bit [3:0] mask;
    bit accepted;
    bit [3:0] code;
    longint unsigned w;
    int unsigned stops[NUM_CH];
    int unsigned commits;
    int unsigned retries;
    int unsigned room_retries;
    kt_ch_settings value;
    bit running[NUM_CH];

    // results of one channel can come close together here, so only gates
    // of one epoch with consecutive indices are checked for continuity
    env.continuity_strict = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, 1.0e6 * (10.0 ** env.fe[ch].rng.range(0.0, 2.0)), env.fe[ch].rng.range(-20.0e-6, 20.0e-6),
             env.fe[ch].rng.range(0.0, 15.0), 0.0, env.fe[ch].rng.range(0.3, 0.7));
      running[ch] = 1'b0;
      stops[ch] = 0;
    end
    collect(4'b1111);

    commits = 0;
    room_retries = 0;
    for (int round = 0; round < 200 && commits < 40; round++) begin
      env.read_reg(REG_PENDING, pending, err);
      mask = 4'($urandom_range(15, 1)) & ~pending[3:0];
      if (mask == 0) begin
        env.wait_cycles(200);
        continue;
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!mask[ch]) continue;
        value = new(ch);
        if (value.randomize() == 0) env.fail("settings could not be drawn");
        value.enable = ($urandom_range(99, 0) < 75);
        value.fall_edge = ($urandom_range(99, 0) < 20) ? !env.settings[ch].fall_edge : env.settings[ch].fall_edge;
        value.set_nominal_hz(env.fe[ch].input_signal.freq_hz);
        value.timeout = value.sample + 20_000;
        env.set_channel(ch, value);
      end
      commit_retry(mask, 1'b0, accepted, code, w, retries);
      room_retries += retries;
      env.check(accepted, $sformatf("random commit %0d of mask 0x%0h accepted (code %0d)", round, mask, code));
      if (accepted) begin
        commits++;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (!mask[ch]) continue;
          if (running[ch] && !env.settings[ch].enable) stops[ch]++;
          running[ch] = env.settings[ch].enable;
        end
      end
      env.wait_cycles(uint64_t'($urandom_range(4_000, 100)));
    end

    env.wait_not_pending(4'b1111, 30_000, "random commits");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (running[ch]) begin
        env.set_channel(ch, disabled(env.settings[ch]));
        stops[ch]++;
      end
    end
    commit_ok_retry(4'b1111);
    env.wait_not_pending(4'b1111, 20_000, "final stop");
    env.wait_cycles(3_000);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.check(count_flag(ch, 0, FLAG_PARTIAL) <= stops[ch],
                $sformatf("channel %0d: %0d partial results for %0d stops", ch, count_flag(ch, 0, FLAG_PARTIAL), stops[ch]));
    end
    env.note($sformatf("%0d commits accepted after %0d retries on ROOM", commits, room_retries));
  endtask
endclass

// A global commit that changes FTB must name every running channel, and each
// channel then takes the new F at its own switch
class kt_test_ftb_commit extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 200_000;
  endfunction

  task refuse_ftb(bit [3:0] mask, string what);
    bit accepted;
    bit [3:0] code;
    longint unsigned w;
    bit [31:0] epoch_before;
    bit [31:0] pending_before;
    bit err;
    env.read_reg(REG_EPOCH, epoch_before, err);
    env.read_reg(REG_PENDING, pending_before, err);
    env.commit(mask, 1'b1, accepted, code, w);
    env.check(!accepted && code == REFUSE_FTB,
              $sformatf("%s: FTB commit of mask 0x%0h %s with code %0d, expected refusal %0d", what, mask,
                        accepted ? "accepted" : "refused", code, REFUSE_FTB));
    env.read_expect(REG_EPOCH, epoch_before, 32'hFFFF_FFFF, {what, ": EPOCH unchanged"});
    env.read_expect(REG_PENDING, pending_before, 32'hF, {what, ": PENDING unchanged"});
  endtask

  // Every result of a channel uses the F of its own epoch, recomputed here
  // from the counts, and not the other value. The first gate of the epoch
  // `switch_epoch` opens on the stamp that closed the last gate before it.
  function void expect_ftb(int ch, int unsigned switch_epoch, bit [31:0] first_ftb, bit [31:0] second_ftb,
                           string what);
    kt_result_t record;
    kt_result_t previous;
    bit [31:0] used_ftb;
    real value0;
    real used;
    real other;
    bit seen_switch;
    seen_switch = 1'b0;
    for (int i = 0; i < env.results[ch].size(); i++) begin
      record = env.results[ch][i].record;
      if (!env.epoch_ftb[ch].exists(record.epoch)) continue;
      used_ftb = env.epoch_ftb[ch][record.epoch];
      if (!record.header.flags[FLAG_NO_DATA] && record.delta_count != 0 && record.delta_time != 0) begin
        value0 = $bitstoreal(record.value0);
        used = real'(record.delta_count) * real'(used_ftb) * 65536.0 / real'(record.delta_time);
        other = real'(record.delta_count) * real'(used_ftb == first_ftb ? second_ftb : first_ftb) * 65536.0
                / real'(record.delta_time);
        env.check(value0 / used - 1.0 < 1.0e-12 && 1.0 - value0 / used < 1.0e-12
                  && (value0 / other - 1.0 > 1.0e-7 || 1.0 - value0 / other > 1.0e-7),
                  $sformatf("%s: channel %0d epoch %0d gate %0d: value0 %0.17g, expected %0.17g from F = %0d",
                            what, ch, record.epoch, record.gate, value0, used, used_ftb));
      end
      if (i == 0 || record.epoch != switch_epoch) continue;
      previous = env.results[ch][i-1].record;
      if (previous.epoch >= switch_epoch) continue;
      seen_switch = 1'b1;
      env.check(record.gate == 0 && record.open_ts == previous.open_ts + previous.delta_time,
                $sformatf("%s: channel %0d: gate %0d of epoch %0d opens at 0x%016h, the old gate closed at 0x%016h",
                          what, ch, record.gate, record.epoch, record.open_ts,
                          previous.open_ts + previous.delta_time));
    end
    env.check(seen_switch, $sformatf("%s: channel %0d has results on both sides of its switch", what, ch));
  endfunction

  task wait_epoch_results(int ch, int unsigned epoch, int unsigned count, longint unsigned max_cycles,
                          string what);
    longint unsigned start_cycle;
    int unsigned seen;
    start_cycle = env.sys.cycle;
    forever begin
      seen = 0;
      for (int i = 0; i < env.results[ch].size(); i++) begin
        if (env.results[ch][i].record.epoch >= epoch) seen++;
      end
      if (seen >= count) break;
      if (env.sys.cycle - start_cycle > max_cycles) begin
        env.fail($sformatf("%s: channel %0d has %0d results of epoch %0d or later after %0d cycles, expected %0d",
                           what, ch, seen, epoch, max_cycles, count));
        break;
      end
      env.wait_cycles(20);
    end
  endtask

  task body();
    bit [31:0] old_ftb;
    bit [31:0] new_ftb;
    bit [31:0] pending;
    bit [31:0] ftb_active;
    bit accepted;
    bit [3:0] code;
    bit err;
    longint unsigned w;
    int unsigned first_switch;
    int unsigned second_switch;
    int unsigned retries;

    old_ftb = FTB_RESET;
    new_ftb = FTB_RESET + 32'd960;

    // three channels with gates of 960, 3,840 and 5,760 cycles, the fourth stopped
    signal(0, 3.0e6, 1.0e-6, 5.0);
    signal(1, 7.0e6, -2.0e-6, 5.0);
    signal(2, 11.0e6, 3.0e-6, 5.0);
    signal(3, 5.0e6, 0.5e-6, 5.0);
    env.settings[0] = recip(0, 96, 10, 3.0e6);
    env.settings[1] = recip(1, 192, 20, 7.0e6);
    env.settings[2] = recip(2, 480, 12, 11.0e6);
    env.settings[3] = disabled(recip(3, 96, 20, 5.0e6));
    collect(4'b1111);
    env.set_channel(3, env.settings[3]);
    start_channels(4'b0111);
    for (int ch = 0; ch < 3; ch++) env.wait_results(ch, 2, 30_000, "before the FTB change");

    // a new F in the shadow: refused unless every running channel is named
    env.shadow_ftb = new_ftb;
    env.write_expect(REG_FTB, new_ftb, 1'b0, "FTB shadow");
    refuse_ftb(4'b0000, "no channel named");
    refuse_ftb(4'b0011, "channel 2 left out");
    refuse_ftb(4'b1011, "a stopped channel named in place of a running one");
    expect_register(REG_FTB + GLOBAL_ACTIVE_OFFSET, old_ftb, "active FTB after the refusals");

    // without the global bit the new shadow is not used
    commit_ok_retry(4'b0001);
    env.wait_not_pending(4'b0001, 5_000, "commit without the global bit");
    expect_register(env.ch_reg(0, CH_FTB_ACTIVE), old_ftb, "FTB_ACTIVE after a commit without the global bit");

    // every running channel named: the active F changes at once, each channel's F at its switch
    commit_retry(4'b0111, 1'b1, accepted, code, w, retries);
    env.check(accepted, $sformatf("FTB commit naming every running channel accepted (code %0d)", code));
    first_switch = env.epoch;
    expect_register(REG_FTB + GLOBAL_ACTIVE_OFFSET, new_ftb, "active FTB after the accepted commit");
    do begin
      env.read_reg(REG_PENDING, pending, err);
      for (int ch = 0; ch < 3; ch++) begin
        env.read_reg(env.ch_reg(ch, CH_FTB_ACTIVE), ftb_active, err);
        if (!pending[ch]) begin
          env.check(!err && ftb_active == new_ftb,
                    $sformatf("channel %0d switched: FTB_ACTIVE %0d, expected %0d", ch, ftb_active, new_ftb));
        end
      end
      env.wait_cycles(40);
    end while ((pending[2:0] != 0 || err) && env.sys.cycle < w + 20_000);
    env.check(pending[2:0] == 0, "the FTB commit completed");
    for (int ch = 0; ch < 3; ch++) wait_epoch_results(ch, first_switch, 2, 30_000, "after the FTB change");

    // a channel started afterwards takes the new F too
    env.settings[3] = recip(3, 96, 20, 5.0e6);
    start_channels(4'b1000);
    expect_register(env.ch_reg(3, CH_FTB_ACTIVE), new_ftb, "FTB_ACTIVE of a channel started later");
    env.wait_results(3, 2, 10_000, "channel started later");

    // back to the reset F: channel 3 now runs and must be named as well
    env.shadow_ftb = old_ftb;
    env.write_expect(REG_FTB, old_ftb, 1'b0, "FTB shadow");
    refuse_ftb(4'b0111, "channel 3 left out");
    commit_ok_retry(4'b1111, 1'b1);
    second_switch = env.epoch;
    env.wait_not_pending(4'b1111, 20_000, "second FTB commit");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      expect_register(env.ch_reg(ch, CH_FTB_ACTIVE), old_ftb, "FTB_ACTIVE after the second FTB commit");
      wait_epoch_results(ch, second_switch, 1, 30_000, "after the second FTB change");
    end

    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (ch < 3) expect_ftb(ch, first_switch, old_ftb, new_ftb, "first FTB change");
      expect_ftb(ch, second_switch, old_ftb, new_ftb, "second FTB change");
      expect_clean(ch, 0, env.results[ch].size(), "FTB changes");
    end
    for (int ch = 0; ch < 3; ch++) begin
      env.check(env.results[ch][$].record.epoch == second_switch,
                $sformatf("channel %0d's last result carries the epoch of the second FTB commit", ch));
    end
    stop_channels(4'b1111);
  endtask
endclass

// Stop and start commits back to back on all four channels, each written as
// soon as the channel's previous commit completes, with FIN_ROOM read
// between them
class kt_test_reserve_storm extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 300_000;
  endfunction

  // Both reservations of a commit that closed no gate come back by 3 cycles
  // after its marker, so they may still be held this many cycles after
  // PENDING clears. The gate reservation of a stop is held until its partial
  // result leaves kt_fin, which is before the test reads it.
  localparam longint unsigned IN_FLIGHT_CYCLES = 16;
  localparam int unsigned ROOM_RETRIES = 200;
  localparam int unsigned BACK_TO_BACK = 320;
  localparam int unsigned HELD_STOPS = 80;

  bit              running[NUM_CH];
  bit              settled[NUM_CH];
  longint unsigned settled_cycle[NUM_CH];
  longint unsigned stop_from[NUM_CH];
  int unsigned     open_epochs[NUM_CH][$];
  int unsigned     stops[NUM_CH];
  int unsigned     commits;
  int unsigned     room_refusals;
  int unsigned     refusal_streak[NUM_CH];
  int unsigned     longest_streak;
  int unsigned     held_starts;
  int unsigned     room_reads;
  int unsigned     reserved_reads[9];

  // Reserved entries: two for each channel whose commit was accepted and
  // not yet seen complete by a PENDING read or seen complete too recently,
  // and one for a stopped channel whose partial result has not been read.
  // Right after a stop of a channel with an open gate, at least that
  // commit's two entries are held, because its partial job and its marker
  // are both still to come.
  task check_room(int unsigned at_least = 0);
    bit [31:0] room;
    bit err;
    int unsigned free_entries;
    int unsigned reserved;
    int unsigned bound;
    env.read_reg(REG_FIN_ROOM, room, err);
    free_entries = 32'(room[5:0]);
    reserved = 32'(room[12:8]);
    bound = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!settled[ch] || settled_cycle[ch] + IN_FLIGHT_CYCLES >= env.sys.cycle) bound += 2;
      else if (!running[ch] && count_flag(ch, 0, FLAG_PARTIAL) < stops[ch]) bound += 1;
    end
    room_reads++;
    if (reserved <= 8) reserved_reads[reserved]++;
    env.check(!err && free_entries <= FIN_QUEUE_DEPTH && reserved <= 8 && reserved <= bound && reserved >= at_least,
              $sformatf("FIN_ROOM 0x%08h: %0d reserved, expected %0d to %0d", room, reserved, at_least, bound));
  endtask

  // `count` commits; with `hold` a stop waits up to three ticks after its
  // start completed, so partial gates hold several stamps
  task storm(int unsigned count, bit hold);
    bit [31:0] pending;
    bit err;
    bit accepted;
    bit [3:0] code;
    bit [3:0] free;
    longint unsigned w;
    int unsigned target;
    int unsigned held_before;
    target = commits + count;
    held_before = held_starts;
    while (commits < target) begin
      // results are read between the commits, or a start may wait for ever
      while (env.servicing || env.apb_vif.irq === 1'b1) @(negedge env.sys.clk);
      if (env.sys.cycle > budget() - 40_000) begin
        env.fail($sformatf("storm: only %0d of %0d commits issued in time", commits, target));
        break;
      end
      env.read_reg(REG_PENDING, pending, err);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!settled[ch] && !err && !pending[ch]) begin
          settled[ch] = 1'b1;
          settled_cycle[ch] = env.sys.cycle;
          stop_from[ch] = env.sys.cycle
                          + (hold ? uint64_t'(env.fe[ch].rng.below(3 * env.settings[ch].sample)) : 0);
        end
      end
      check_room();

      // The window holds only the latest result, so a start waits until the
      // partial result of the channel's last stop has been read.
      free = '0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!settled[ch]) continue;
        if (running[ch] && env.sys.cycle < stop_from[ch]) continue;
        if (!running[ch] && count_flag(ch, 0, FLAG_PARTIAL) < stops[ch]) held_starts++;
        else free[ch] = 1'b1;
      end

      // shadows first, then the commits back to back
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!free[ch]) continue;
        env.settings[ch].enable = !running[ch];
        env.write_reg(env.ch_reg(ch, CH_CFG), env.settings[ch].cfg_word(), err);
        env.check(!err, $sformatf("CFG of channel %0d written with its commit complete", ch));
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!free[ch] || commits >= target) continue;
        env.commit(4'(1 << ch), 1'b0, accepted, code, w);
        // A refused commit is written again at the next poll, while the
        // partial job of the channel's stop is still in kt_fin.
        if (!accepted) begin
          env.check(code == REFUSE_ROOM, $sformatf("storm commit of channel %0d refused with code %0d", ch, code));
          room_refusals++;
          refusal_streak[ch]++;
          if (refusal_streak[ch] > longest_streak) longest_streak = refusal_streak[ch];
          env.check(refusal_streak[ch] <= ROOM_RETRIES,
                    $sformatf("storm commit of channel %0d refused with ROOM %0d times in a row", ch,
                              refusal_streak[ch]));
          if (refusal_streak[ch] > ROOM_RETRIES) break;
          continue;
        end
        refusal_streak[ch] = 0;
        commits++;
        settled[ch] = 1'b0;
        if (running[ch]) stops[ch]++;
        else open_epochs[ch].push_back(env.epoch);
        check_room(running[ch] ? 2 : 0);
        running[ch] = !running[ch];
      end
    end
    env.note($sformatf("storm of %0d commits%s: %0d polls with a start held for a result read", count,
                       hold ? " with held stops" : "", held_starts - held_before));
  endtask

  task body();
    bit err;
    int unsigned partials;
    int unsigned no_data;
    int unsigned k;
    real hz;
    string spread;

    // Inputs of 100 MHz and more: the first stamp after a start is back
    // before the stop commit can complete, so every stop closes an open gate.
    // Gates of 50 ticks never reach their boundary between a start and a stop.
    for (int ch = 0; ch < NUM_CH; ch++) begin
      hz = 100.0e6 + 90.0e6 * real'(ch);
      signal(ch, hz, env.fe[ch].rng.range(-20.0e-6, 20.0e-6), 3.0);
      env.settings[ch] = disabled(recip(ch, 96 + 40 * ch, 50, hz, 2_000));
      env.set_channel(ch, env.settings[ch]);
      running[ch] = 1'b0;
      settled[ch] = 1'b1;
      settled_cycle[ch] = 0;
      stops[ch] = 0;
      refusal_streak[ch] = 0;
      env.model.expect_all_results(ch);
    end
    commits = 0;
    room_refusals = 0;
    longest_streak = 0;
    held_starts = 0;
    room_reads = 0;
    foreach (reserved_reads[i]) reserved_reads[i] = 0;
    collect(4'b1111);
    // every commit completes here, so only results and timeouts interrupt
    env.enable_irq((32'hF << ST_RESULT_LSB) | (32'hF << ST_NO_SIGNAL_LSB));

    env.host.max_idle = 0;
    storm(BACK_TO_BACK, 1'b0);
    storm(HELD_STOPS, 1'b1);
    env.host.max_idle = 2;

    // the last starts stopped as well
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.wait_not_pending(4'(1 << ch), 5_000, "storm");
      if (!running[ch]) continue;
      env.settings[ch].enable = 1'b0;
      env.write_reg(env.ch_reg(ch, CH_CFG), env.settings[ch].cfg_word(), err);
      commit_ok_retry(4'(1 << ch));
      stops[ch]++;
      running[ch] = 1'b0;
    end
    env.wait_not_pending(4'b1111, 5_000, "last stops");
    env.wait_cycles(3_000);
    expect_register(REG_FIN_ROOM, 32'(FIN_QUEUE_DEPTH), "FIN_ROOM after the storm");

    // one partial result per stop, carrying the epoch of the start it ends
    partials = 0;
    no_data = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.check(count_flag(ch, 0, FLAG_PARTIAL) == stops[ch] && env.results[ch].size() == stops[ch],
                $sformatf("channel %0d: %0d results, %0d partial, for %0d stops", ch, env.results[ch].size(),
                          count_flag(ch, 0, FLAG_PARTIAL), stops[ch]));
      k = 0;
      for (int i = 0; i < env.results[ch].size(); i++) begin
        if (!flags_of(ch, i)[FLAG_PARTIAL]) continue;
        partials++;
        if (flags_of(ch, i)[FLAG_NO_DATA]) no_data++;
        env.check(k < open_epochs[ch].size() && env.results[ch][i].record.epoch == open_epochs[ch][k],
                  $sformatf("channel %0d: partial result %0d carries epoch %0d, expected %0d", ch, k,
                            env.results[ch][i].record.epoch, k < open_epochs[ch].size() ? open_epochs[ch][k] : 0));
        k++;
      end
    end
    spread = "";
    foreach (reserved_reads[i]) spread = {spread, $sformatf(" %0d", reserved_reads[i])};
    env.note($sformatf("storm: %0d commits, %0d partial results (%0d of one stamp), %0d ROOM refusals",
                       commits, partials, no_data, room_refusals));
    env.note($sformatf("storm: at most %0d ROOM refusals of one channel in a row", longest_streak));
    env.note($sformatf("storm: %0d FIN_ROOM reads, by entries reserved 0 to 8:%s", room_reads, spread));
  endtask
endclass

// Input edges within one tap of a clock edge, on both sides of it, for many
// gates: the seam between a short delay and a long one
class kt_test_edge_near_clock extends kt_test;
  function new(kt_env env);
    super.new(env);
  endfunction

  function longint unsigned budget();
    return 120_000;
  endfunction

  localparam real TAP_PS = 45.0;
  localparam longint unsigned SPAN_CYCLES = 48_000;
  localparam int unsigned GATES = 40;

  // Channel ch's input from the clock edge that begins cycle `first`, one
  // edge every `cycles` clock periods. The selected edge starts `from_ps`
  // off the clock edge and moves by `sweep_ps` over SPAN_CYCLES cycles.
  // `edge_ps` is the time of the clock edge that begins cycle `now_cycle`.
  function void near_input(int ch, longint unsigned now_cycle, real edge_ps, longint unsigned first,
                           int unsigned cycles, bit fall, real from_ps, real sweep_ps, real jitter_ps);
    kt_signal input_signal;
    real period_ps;
    period_ps = real'(cycles) * env.cfg.period_ps;
    signal(ch, 1.0e12 / period_ps, 0.0, jitter_ps);
    input_signal = env.fe[ch].input_signal;
    input_signal.offset = -sweep_ps / (real'(SPAN_CYCLES) * env.cfg.period_ps);
    input_signal.start_ps = edge_ps + real'(longint'(first - now_cycle)) * env.cfg.period_ps + from_ps
                            - (fall ? input_signal.duty * period_ps : 0.0);
    env.fe[ch].retarget($realtime);
    env.note($sformatf("channel %0d input every %0d cycles, %s edges %0.1f ps off the clock edge, moving %0.1f ps",
                       ch, cycles, fall ? "falling" : "rising", from_ps, sweep_ps));
  endfunction

  task body();
    bit accepted;
    bit [3:0] code;
    longint unsigned w;
    longint unsigned now_cycle;
    real edge_ps;
    real elapsed;
    int unsigned first_capture[NUM_CH];
    int unsigned ahead[NUM_CH];
    int unsigned behind[NUM_CH];
    int unsigned distant;
    kt_result_t record;
    kt_result_t previous;

    env.settings[0] = recip(0, 96, 10, 1.0e12 / (7.0 * env.cfg.period_ps));
    env.settings[1] = recip(1, 96, 10, 1.0e12 / (13.0 * env.cfg.period_ps), 20_000, 1'b1);
    env.settings[2] = recip(2, 96, 10, 1.0e12 / (96.0 * env.cfg.period_ps));
    env.settings[3] = recip(3, 192, 5, 1.0e12 / (2.0 * env.cfg.period_ps));
    collect(4'b1111);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.set_channel(ch, env.settings[ch]);
      first_capture[ch] = env.fe[ch].captures.size();
    end
    env.commit(4'b1111, 1'b0, accepted, code, w);
    env.check(accepted, $sformatf("channels started (code %0d)", code));

    // The first ticks fall in cycle w + 3 and their arms are sampled at the
    // edge that begins w + 4. Channel 3's edges sit on every arm edge, so
    // each of its arms races with an input edge. Channels 0 and 1 meet an arm
    // edge on every 7th and 13th tick, and channel 2 never does.
    @(negedge env.sys.clk);
    now_cycle = env.sys.cycle;
    edge_ps = $realtime - env.cfg.period_ps / 2.0;
    near_input(0, now_cycle, edge_ps, w + 9, 7, 1'b0, -40.0, 80.0, 1.0);
    near_input(1, now_cycle, edge_ps, w + 10, 13, 1'b1, 40.0, -80.0, 1.0);
    near_input(2, now_cycle, edge_ps, w + 52, 96, 1'b0, -40.0, 80.0, 0.5);
    near_input(3, now_cycle, edge_ps, w + 4, 2, 1'b0, 40.0, -80.0, 1.0);
    env.wait_not_pending(4'b1111, 5_000, "start");

    for (int ch = 0; ch < NUM_CH; ch++) env.wait_results(ch, GATES, SPAN_CYCLES - 2_000, "gates near the clock edge");
    stop_channels(4'b1111);

    // the stimulus: every capture within one tap of a clock edge, on both sides
    for (int ch = 0; ch < NUM_CH; ch++) begin
      ahead[ch] = 0;
      behind[ch] = 0;
      distant = 0;
      for (int i = int'(first_capture[ch]); i < env.fe[ch].captures.size(); i++) begin
        elapsed = env.fe[ch].captures[i].elapsed_ps;
        if (elapsed < TAP_PS || (elapsed > env.cfg.period_ps && elapsed < env.cfg.period_ps + TAP_PS)) ahead[ch]++;
        else if (elapsed > env.cfg.period_ps - TAP_PS && elapsed <= env.cfg.period_ps) behind[ch]++;
        else distant++;
      end
      env.check(distant == 0 && ahead[ch] >= 20 && behind[ch] >= 20,
                $sformatf("channel %0d: %0d captures just before a clock edge, %0d just after, %0d farther off",
                          ch, ahead[ch], behind[ch], distant));
    end

    // timestamps continuous and strictly increasing, gates clean
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.check(env.results[ch].size() >= GATES, $sformatf("channel %0d: %0d gates", ch, env.results[ch].size()));
      for (int i = 1; i < env.results[ch].size(); i++) begin
        record = env.results[ch][i].record;
        previous = env.results[ch][i-1].record;
        env.check(previous.delta_time != 0 && !previous.delta_time[63]
                  && longint'(record.open_ts - previous.open_ts) > 0
                  && record.open_ts == previous.open_ts + previous.delta_time
                  && record.gate == previous.gate + 1,
                  $sformatf("channel %0d gate %0d opens at 0x%016h after gate %0d at 0x%016h, dt %0d", ch,
                            record.gate, record.open_ts, previous.gate, previous.open_ts, previous.delta_time));
      end
      expect_clean(ch, 0, env.results[ch].size() - 1, "edges near the clock edge");
    end
  endtask
endclass

class kt_test_list;
  static function kt_test create(string name, kt_env env);
    kt_test_recip_one          recip_one;
    kt_test_recip_four         recip_four;
    kt_test_freq_range         freq_range;
    kt_test_limits             limits;
    kt_test_edge_sweep         edge_sweep;
    kt_test_count_wrap32       count_wrap32;
    kt_test_count_wrap48       count_wrap48;
    kt_test_ts_wrap64          ts_wrap64;
    kt_test_no_signal          no_signal;
    kt_test_stop_mid_gate      stop_mid_gate;
    kt_test_commit_change      commit_change;
    kt_test_commit_rules       commit_rules;
    kt_test_spacing            spacing;
    kt_test_reset_traffic      reset_traffic;
    kt_test_random_init        random_init;
    kt_test_stop_after_timeout stop_after_timeout;
    kt_test_stop_four          stop_four;
    kt_test_commit_random      commit_random;
    kt_test_ftb_commit         ftb_commit;
    kt_test_reserve_storm      reserve_storm;
    kt_test_edge_near_clock    edge_near_clock;
    case (name)
      "recip_one": begin recip_one = new(env); return recip_one; end
      "recip_four": begin recip_four = new(env); return recip_four; end
      "freq_range": begin freq_range = new(env); return freq_range; end
      "limits": begin limits = new(env); return limits; end
      "edge_sweep": begin edge_sweep = new(env); return edge_sweep; end
      "count_wrap32": begin count_wrap32 = new(env); return count_wrap32; end
      "count_wrap48": begin count_wrap48 = new(env); return count_wrap48; end
      "ts_wrap64": begin ts_wrap64 = new(env); return ts_wrap64; end
      "no_signal": begin no_signal = new(env); return no_signal; end
      "stop_mid_gate": begin stop_mid_gate = new(env); return stop_mid_gate; end
      "commit_change": begin commit_change = new(env); return commit_change; end
      "commit_rules": begin commit_rules = new(env); return commit_rules; end
      "spacing": begin spacing = new(env); return spacing; end
      "reset_traffic": begin reset_traffic = new(env); return reset_traffic; end
      "random_init": begin random_init = new(env); return random_init; end
      "stop_after_timeout": begin stop_after_timeout = new(env); return stop_after_timeout; end
      "stop_four": begin stop_four = new(env); return stop_four; end
      "commit_random": begin commit_random = new(env); return commit_random; end
      "ftb_commit": begin ftb_commit = new(env); return ftb_commit; end
      "reserve_storm": begin reserve_storm = new(env); return reserve_storm; end
      "edge_near_clock": begin edge_near_clock = new(env); return edge_near_clock; end
      default: begin
        kt_test other;
        other = kt_stream_test_list::create(name, env);
        if (other == null) other = kt_test_list_calib::create(name, env);
        return other;
      end
    endcase
  endfunction
endclass
