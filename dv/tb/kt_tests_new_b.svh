// Top-level test of a streaming follower that becomes the new B of a time interval A

// Channel 0 is a time interval A (S = 96, G = 10, TIMEOUT = 192,000) with
// B = channel 2, and channel 1 a streaming mode 0 follower of channel 0, all
// three started by one commit (epoch e). A commit of M = 0111b (epoch e')
// then gives channel 0 partner 1, clears channel 1's stream bit and stops
// channel 2. Channel 0's input runs at 1 kHz with an edge 300 cycles after
// its switching boundary b, so its switch stamp reaches kt_seq about one
// input period after b. Channel 1's last capture of epoch e is steered to
// respond `lead` cycles before b, so its record reaches kt_seq after A's
// switch with A's loaded epoch. That record is of class other and must not
// re-arm channel 1. The slow rounds run channel 1 near 1 MHz, the fast ones
// near 24 MHz with a pause before the edge of tick b - 96. In an `across`
// round channel 1's last arm of epoch e is still out at b instead.
class kt_test_new_b_cases extends kt_test_edge_cases;

  localparam int unsigned SAMPLE = 96;
  localparam int unsigned GATE = 10;
  localparam int unsigned A_TIMEOUT = 192_000;
  localparam int unsigned WINDOW = 9_600;

  typedef struct {
    bit          fast;
    int unsigned lead;
    bit          across;
  } plan_t;

  // time of the clock edge that begins a known cycle
  real             anchor_ps;
  longint unsigned anchor_cycle;

  // responses of channel 1 as the core sees them
  longint unsigned response_log[$];

  // figures over all rounds
  int unsigned     reached_rounds;
  int unsigned     across_rounds;
  int unsigned     stale_total;
  int unsigned     extra_total;
  int unsigned     busiest_window;
  int unsigned     e2_epochs[$];

  function new(kt_env env, string scenario);
    super.new(env, scenario);
  endfunction

  function longint unsigned budget();
    return 1_400_000;
  endfunction

  task body();
    env.model.stream.keep_history = 1'b1;
    collect(4'b1111);
    fork
      watch_arms();
      watch_responses();
    join_none
    case (scenario)
      "mode_interval_new_b_stream": new_b_stream();
      default: env.fail($sformatf("no scenario %s", scenario));
    endcase
  endtask

  task watch_responses();
    forever begin
      @(negedge env.sys.clk);
      if (env.sys.in_reset) continue;
      if (env.fe[1].vif.valid === 1'b1) response_log.push_back(env.sys.cycle);
    end
  endtask

  task take_anchor();
    @(negedge env.sys.clk);
    anchor_cycle = env.sys.cycle;
    anchor_ps = $realtime - 0.5 * env.cfg.period_ps;
  endtask

  function real posedge_ps(longint unsigned cycle);
    return anchor_ps + real'(longint'(cycle) - longint'(anchor_cycle)) * env.cfg.period_ps;
  endfunction

  // an input edge half a period before the clock edge that begins `cycle`,
  // so that `cycle` is its sample cycle
  function real sampled_in(longint unsigned cycle);
    return posedge_ps(cycle) - 0.5 * env.cfg.period_ps;
  endfunction

  // the first response of channel 1 after an arm in cycle `arm`
  function longint unsigned response_after(longint unsigned arm);
    foreach (response_log[i]) if (response_log[i] > arm) return response_log[i];
    return kt_ref_pkg::NEVER;
  endfunction

  function longint unsigned last_arm_before(int ch, longint unsigned cycle);
    longint unsigned last = kt_ref_pkg::NEVER;
    for (int i = 0; i < arm_log[ch].size(); i++)
      if (!cal_log[ch][i] && arm_log[ch][i] < cycle) last = arm_log[ch][i];
    return last;
  endfunction

  // the sample cycle of a stamp (a fine value of a full period gives the cycle before)
  function longint unsigned sample_of(srec_t record);
    return longint'((record.time_stamp + 64'hFFFF) >> 16);
  endfunction

  function kt_ch_settings interval_a(int b);
    kt_ch_settings value = recip(0, SAMPLE, GATE, 1.0e3, A_TIMEOUT);
    value.mode = MODE_INTERVAL;
    value.partner = 2'(b);
    value.holdoff = 0;
    return value;
  endfunction

  function kt_ch_settings on_a(int ch, real hz, bit stream);
    kt_ch_settings value = recip(ch, SAMPLE, GATE, hz, 20_000);
    value.arm_source = 1'b1;
    value.partner = 2'd0;
    value.stream = stream;
    return value;
  endfunction

  // Channel ch's input goes on at its frequency with an edge sampled in
  // `cycle` and none between now and that edge.
  function void edge_next_in(int ch, longint unsigned cycle);
    kt_signal input_signal = env.fe[ch].input_signal;
    real edge_ps = sampled_in(cycle);
    env.fe[ch].count_preset += uint64_t'(input_signal.count_upto($realtime));
    input_signal.start_ps = edge_ps;
    input_signal.stop_ps = 1.0e30;
    input_signal.resume_ps = 1.0e30;
    env.fe[ch].retarget($realtime);
  endfunction

  // Channel ch's input takes the phase of an edge sampled in `cycle`, with
  // its first edge at least `distance_ps` from now.
  function void phase_to(int ch, longint unsigned cycle, real distance_ps);
    kt_signal input_signal = env.fe[ch].input_signal;
    real period_ps = 1.0e12 / input_signal.freq_hz;
    real edge_ps = sampled_in(cycle);
    longint periods = longint'($floor((edge_ps - $realtime - distance_ps) / period_ps));
    env.fe[ch].count_preset += uint64_t'(input_signal.count_upto($realtime));
    input_signal.start_ps = edge_ps - real'(periods) * period_ps;
    env.fe[ch].retarget($realtime);
  endfunction

  task memory_speed(bit every_beat);
    env.memory.w_ready_chance = every_beat ? 1.0 : 0.25;
    env.memory.aw_ready_chance = every_beat ? 1.0 : 0.25;
    env.memory.stall_chance = 0.0;
  endtask

  task new_b_stream();
    plan_t plans[8] = '{'{1'b0, 5, 1'b0}, '{1'b0, 4, 1'b0}, '{1'b0, 3, 1'b0}, '{1'b0, 2, 1'b0}, '{1'b0, 0, 1'b0},
                        '{1'b0, 4, 1'b1}, '{1'b1, 4, 1'b0}, '{1'b1, 2, 1'b0}};
    bit [31:0] lost;
    bit err;
    int unsigned compared;
    rings.keep_stream = 1'b1;
    setup_rings();
    env.continuity_strict = 1'b0;
    take_anchor();
    signal(0, 200.0e3);
    signal(1, 1.0e6 * (1.0 - 2.0e-4));
    signal(2, 1.3e6);

    foreach (plans[index]) begin
      bit ok;
      new_b_round(index, plans[index].fast, plans[index].lead, plans[index].across, ok);
      if (!ok) return;
    end

    // the rounds that met the case, and the figures over all rounds
    env.note($sformatf("rounds whose last old-epoch record of channel 1 reached kt_seq after A's switch: %0d with its response before b, %0d with its arm still out at b, of %0d",
                       reached_rounds, across_rounds, $size(plans)));
    env.note($sformatf("over all rounds: %0d records of the old epoch after channel 1's marker, %0d streamed records of channel 1 that answer no arm of its old epoch, at most %0d records of channel 1 in a window of %0d cycles (%0.2f per 96 cycles)",
                       stale_total, extra_total, busiest_window, WINDOW,
                       real'(busiest_window) * 96.0 / real'(WINDOW)));
    env.check(reached_rounds > 0,
              "reached: channel 1's old-epoch record answered before b met A between its switch and its switch stamp");

    // loss at the FIFO input, and the results against the reference model
    rings.drain(40_000, "new B stream");
    env.read_reg(REG_STREAM_LOST, lost, err);
    env.check(!err && lost == 0, $sformatf("STREAM_LOST reads %0d", lost));
    env.check(rings.rings[0].overflow_records == 0,
              $sformatf("%0d overflow records in the stream ring", rings.rings[0].overflow_records));
    compared = check_interval(0, "new B stream");
    begin
      int unsigned new_epoch_results = 0;
      foreach (env.results[0][i])
        foreach (e2_epochs[j])
          if (env.results[0][i].record.epoch == e2_epochs[j] && !env.results[0][i].record.header.flags.partial)
            new_epoch_results++;
      env.note($sformatf("time interval results of channel 0 compared with the model: %0d, %0d of them of the new epochs",
                         compared, new_epoch_results));
      env.check(new_epoch_results > 0, "channel 0 gave time interval results under partner 1");
    end
  endtask

  task new_b_round(int index, bit fast, int unsigned lead, bit across, output bit ok);
    longint unsigned latency = longint'(env.cfg.fe_latency);
    real b_hz = fast ? 24.0e6 * (1.0 + 3.0e-5) : 1.0e6 * (1.0 - 2.0e-4);
    real period_ps = 1.0e12 / b_hz;
    string what = $sformatf("round %0d (%s, lead %0d%s)", index, fast ? "24 MHz" : "1 MHz", lead,
                            across ? ", across b" : "");
    longint unsigned w_start;
    longint unsigned w;
    longint unsigned boundary;
    longint unsigned first_arm;
    longint unsigned switch_arm;
    longint unsigned marker_sample = 0;
    longint unsigned last_arm;
    longint unsigned last_response;
    bit [31:0] old_epoch;
    bit [31:0] new_epoch;
    int unsigned marker_at = 0;
    int unsigned stale = 0;
    int unsigned old_records = 0;
    int unsigned old_arms;
    bit last_streamed = 1'b0;
    bit reached;
    bit reached_across;
    int unsigned windows[longint unsigned];
    int unsigned busiest = 0;
    longint unsigned busiest_at = 0;
    longint unsigned first_stale = 0;
    longint unsigned last_stale = 0;
    bit [31:0] lost;
    bit err;
    srec_t stream_round[$];

    // epoch e: A with B = channel 2, channel 1 streaming on A's schedule
    memory_speed(!fast);
    signal(1, b_hz);
    env.settings[0] = interval_a(2);
    env.settings[1] = on_a(1, b_hz, 1'b1);
    env.settings[2] = on_a(2, 1.3e6, 1'b0);
    commit_named(4'b0111, ok, w_start);
    if (!ok) return;
    env.wait_not_pending(4'b0111, 40_000, what);
    old_epoch = env.epoch;
    first_arm = arm_from(1, w_start + 3);

    // A's boundary b, A's edge at b + 300, channel 1's answer to tick b - 96 at b - lead
    env.wait_cycles(2_000);
    boundary = next_boundary(0);
    while (boundary < env.sys.cycle + 3_000) boundary += longint'(SAMPLE * GATE);
    signal(0, 1.0e3);
    edge_next_in(0, boundary + 300);
    // A phase change leaves ticks merged into an arm that waits for the new
    // edge, and at 1 MHz channel 1 then keeps arming on responses, each arm
    // taking the next tick with it. A lead of 2 puts its arms back on the
    // ticks, and a later shift moves the edges earlier without losing that.
    if (!fast) phase_to(1, boundary - ((lead < 2 || across) ? longint'(lead) : longint'(2)) - latency, period_ps);

    // epoch e': partner 1 without streaming, channel 2 stopped
    env.settings[0] = interval_a(1);
    env.settings[1] = on_a(1, b_hz, 1'b0);
    env.settings[2] = disabled(env.settings[2]);
    for (int ch = 0; ch < 3; ch++) env.set_channel(ch, env.settings[ch]);
    commit_at(4'b0111, boundary - 400, ok, w);
    if (!ok) return;
    new_epoch = env.epoch;
    e2_epochs.push_back(new_epoch);
    env.check(w + 2 <= boundary && w + 2 + longint'(SAMPLE * GATE) > boundary,
              $sformatf("%s: commit in w = %0d makes %0d A's switching boundary", what, w, boundary));
    if (fast) begin
      env.wait_until_cycle(boundary - 150);
      edge_next_in(1, boundary - longint'(lead) - latency);
    end else if (lead > 2 && !across) begin
      env.wait_until_cycle(boundary - 3 * SAMPLE - 1);
      env.check(response_log.size() != 0 && response_log[$] == boundary - 3 * SAMPLE - 2,
                $sformatf("%s: channel 1 answered in b - %0d, two cycles before A's tick b - %0d", what,
                          response_log.size() != 0 ? longint'(boundary) - longint'(response_log[$]) : 0,
                          3 * SAMPLE));
      phase_to(1, boundary - longint'(lead) - latency, 1.5 * env.cfg.period_ps);
    end

    // A's switch stamp waits for its edge after the one at b + 300
    env.wait_not_pending(4'b0111, 2 * A_TIMEOUT, what);
    env.wait_cycles(3_000);

    // results under partner 1 from a faster A, then a stop of all three
    signal(0, 200.0e3);
    env.wait_results(0, env.results[0].size() + 3, 40_000, what);
    stop_channels(4'b0111, 40_000);
    env.wait_cycles(2_000);
    while (rings.busy) env.wait_cycles(1);
    rings.service_all();
    stream_round = rings.stream_seen;
    rings.stream_seen.delete();

    // Every arm of channel 1 before b is of epoch e, and its switch arm is
    // the first one from b on.
    switch_arm = arm_from(1, boundary);
    last_arm = last_arm_before(1, boundary);
    last_response = response_after(last_arm);
    old_arms = arms_between(1, first_arm, boundary - 1, 1'b0);
    env.check(last_response != kt_ref_pkg::NEVER && switch_arm == (last_response + 2 > boundary ? last_response + 2 : boundary),
              $sformatf("%s: channel 1's first arm from b = %0d in %0d, its last arm before b in %0d answered in %0d", what,
                        boundary, switch_arm, last_arm, last_response));

    // the stream of this round, channel 1 only
    foreach (stream_round[i]) begin
      srec_t record = stream_round[i];
      if (record.channel != 1) continue;
      if (record.kind == SREC_MARKER) begin
        if (record.epoch == new_epoch[7:0]) begin
          marker_at = i + 1;
          marker_sample = sample_of(record);
        end
        continue;
      end
      if (record.kind == SREC_OVERFLOW) continue;
      begin
        longint unsigned window = sample_of(record) / longint'(WINDOW);
        windows[window] = windows.exists(window) ? windows[window] + 1 : 1;
      end
      if (record.epoch != old_epoch[7:0]) continue;
      old_records++;
      if (sample_of(record) + 1 >= last_response - latency && sample_of(record) <= last_response - latency)
        last_streamed = 1'b1;
      if (marker_at != 0) begin
        if (stale == 0) first_stale = sample_of(record);
        last_stale = sample_of(record);
        stale++;
      end
    end
    foreach (windows[window]) begin
      if (windows[window] > busiest) begin
        busiest = windows[window];
        busiest_at = window * longint'(WINDOW);
      end
    end

    // The record reaches kt_seq six cycles after its response, and A's
    // active settings change at the end of b.
    reached = last_response != kt_ref_pkg::NEVER && last_response + 6 >= boundary + 1 && last_response + 2 <= boundary
              && last_response - latency > boundary - longint'(SAMPLE) && last_streamed;
    reached_across = last_response != kt_ref_pkg::NEVER && last_response + 2 > boundary && last_streamed;
    if (reached) reached_rounds++;
    if (reached_across) across_rounds++;
    env.note($sformatf("%s: b = %0d, channel 1's last arm of epoch %0d in %0d answered in b - %0d%s, switch arm in %0d, %0d records of epoch %0d after its marker of %0d (samples %0d to %0d), %0d old-epoch records for %0d arms, busiest window %0d records from %0d",
                       what, boundary, old_epoch, last_arm, longint'(boundary) - longint'(last_response),
                       reached ? " (case reached)" : reached_across ? " (arm out at b)" : "", switch_arm, stale, old_epoch, new_epoch, first_stale,
                       last_stale, old_records, old_arms, busiest, busiest_at));

    // port-level checks of the round
    env.check(marker_at != 0, $sformatf("%s: channel 1's marker of epoch %0d in the stream", what, new_epoch));
    env.check(marker_sample > switch_arm && marker_sample <= switch_arm + longint'($ceil(period_ps / env.cfg.period_ps)) + 1,
              $sformatf("%s: channel 1's switch record sampled in %0d, its switch arm in %0d takes the next edge", what,
                        marker_sample, switch_arm));
    env.check(stale == 0, $sformatf("%s: %0d records of channel 1 with epoch %0d after its epoch %0d marker", what,
                                    stale, old_epoch, new_epoch));
    env.check(old_records == old_arms,
              $sformatf("%s: %0d streamed records of channel 1's epoch %0d for its %0d arms of that epoch (the rest answer re-arms)",
                        what, old_records, old_epoch, old_arms));
    // A record's time lags its tick by up to one input period, so a window
    // can also hold the record of the tick before it.
    env.check(busiest <= WINDOW / 96 + 1,
              $sformatf("%s: %0d records of channel 1 in the %0d cycles from %0d, the budget allows %0d", what, busiest,
                        WINDOW, busiest_at, WINDOW / 96));
    env.read_reg(REG_STREAM_LOST, lost, err);
    env.check(!err && lost == 0, $sformatf("%s: STREAM_LOST reads %0d", what, lost));
    stale_total += stale;
    if (old_records > old_arms) extra_total += old_records - old_arms;
    if (busiest > busiest_window) busiest_window = busiest;
  endtask
endclass

class kt_test_list_new_b;
  static function kt_test create(string name, kt_env env);
    case (name)
      "mode_interval_new_b_stream": begin
        kt_test_new_b_cases test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
