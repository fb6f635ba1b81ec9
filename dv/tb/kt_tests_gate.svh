// Top-level tests of the no-signal gate rules and of gate order into regression and time interval

class kt_test_gate extends kt_test_ti;

  function new(kt_env env, string scenario);
    super.new(env, scenario);
  endfunction

  function longint unsigned budget();
    if (scenario == "calib_triggered_deferred") return 3_000_000;
    return 2_000_000;
  endfunction

  task body();
    env.model.stream.keep_history = 1'b1;
    collect(4'b1111);
    case (scenario)
      "nosignal_budget": nosignal_budget();
      "nosignal_pulse_room": nosignal_pulse_room();
      "nosignal_modes": nosignal_modes();
      "order_into_regression": order_into_regression();
      "nosignal_burst": nosignal_burst();
      "order_hold_envelope": order_hold_envelope();
      "calib_triggered_deferred": calib_triggered_deferred();
      default: env.fail($sformatf("no scenario %s", scenario));
    endcase
  endtask

  // schedule helpers

  // the next boundary tick of the schedule channel ch keeps, NEVER when stopped
  function longint unsigned next_boundary(int ch);
    kt_ref_pkg::kt_ref_channel schedule = env.model.channels[ch];
    longint unsigned sample = longint'(schedule.active[kt_ref_pkg::S_SAMPLE]);
    longint unsigned gate = longint'(schedule.active[kt_ref_pkg::S_GATE]);
    if (!schedule.running || schedule.next_tick == kt_ref_pkg::NEVER) return kt_ref_pkg::NEVER;
    if (schedule.first_tick) return schedule.next_tick;
    return schedule.next_tick + (gate - longint'(schedule.since_boundary) - 1) * sample;
  endfunction

  // the channel whose ticks channel ch takes
  function int schedule_of(int ch);
    if (env.model.channels[ch].follows_partner()) return kt_ref_pkg::cfg_partner(env.model.channels[ch].active);
    return ch;
  endfunction

  // An input with one pulse per tick of S, its rising edge `delay` cycles
  // after each tick of channel ch. Edges sit 0.4 cycles off the clock edge.
  function void tick_input(int ch, int unsigned sample, longint unsigned delay, real duty = 0.5,
                            int unsigned per_tick = 1);
    longint unsigned tick = env.model.channels[schedule_of(ch)].next_tick;
    signal(ch, tick_hz(sample) * real'(per_tick), 0.0, 0.0, 0.0, duty);
    env.fe[ch].input_signal.start_ps = cycle_ps(tick + delay) + 0.4 * env.cfg.period_ps;
    env.fe[ch].retarget($realtime);
  endfunction

  // Channel ch's input falls silent from cycle `from` up to cycle `to`. The
  // signal keeps one silent window only, so the event counter is rebased on
  // the new window to keep the edges of the last one uncounted.
  function void silence(int ch, longint unsigned from, longint unsigned to);
    kt_signal input_signal = env.fe[ch].input_signal;
    longint counted = input_signal.count_upto($realtime);
    input_signal.stop_ps = cycle_ps(from);
    input_signal.resume_ps = cycle_ps(to);
    env.fe[ch].count_preset += uint64_t'(counted - input_signal.count_upto($realtime));
    env.fe[ch].retarget($realtime);
  endfunction

  function void skip_pulses(int ch, int unsigned every);
    env.fe[ch].input_signal.skip_every = every;
    env.fe[ch].retarget($realtime);
    env.note($sformatf("channel %0d input misses every pulse %0d of %0d", ch, every, every));
  endfunction

  function int unsigned count_reached(string name);
    env.note($sformatf("reached %s: %0d", name, env.model.reached(name)));
    return env.model.reached(name);
  endfunction

  // Every gate result of the channels has left kt_fin. The model checks
  // their order one by one as they leave.
  function void expect_all_out(bit [3:0] mask, string what);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!mask[ch]) continue;
      env.check(env.model.fin_out[ch].size() == env.model.channels[ch].results.size(),
                $sformatf("%s: %0d results of channel %0d left kt_fin, the model closed %0d gates", what,
                          env.model.fin_out[ch].size(), ch, env.model.channels[ch].results.size()));
    end
  endfunction

  // Stop the channels in the middle of channel 0's gate, so that the
  // collector has read every boundary result before the partial ones
  // replace them in the result windows.
  task stop_mid_gate(bit [3:0] mask);
    longint unsigned boundary;
    do begin
      env.wait_cycles(1);
      boundary = next_boundary(0);
    end while (boundary != kt_ref_pkg::NEVER && (boundary < env.sys.cycle + 400 || boundary > env.sys.cycle + 560));
    stop_channels(mask, 20_000);
  endtask

  // R6-2: four regression channels at S = 96, G = 10 and TIMEOUT = 16 on an
  // input with one pulse per tick that misses every third pulse. Every gate
  // then misses a pulse in its middle and is flagged missed, and one in three
  // is closed by a timed-out boundary and flagged no-signal. A gate that
  // opens on its boundary stamp spans 11 ticks, of which 3 or 4 are missed,
  // and closes on 7 or 8 stamps, or on 7 when its closing boundary is the
  // missed one. After such a timed-out boundary the next tick opens a gate
  // of 10 ticks, 3 of them missed, so that gate also holds 7 stamps. Over W
  // cycles each channel closes one gate per 960 cycles, so at least
  // 4 * (W / 960 - 2) gates with a timeout in them and 7 or more samples must
  // come, and no channel may close more than W / 960 + 3. The old rule closed
  // a gate of two stamps at every missed pulse instead.
  task nosignal_budget();
    localparam int unsigned WINDOW = 24_000;
    int unsigned kept = 0;
    int unsigned from[NUM_CH];
    int unsigned closed[NUM_CH];
    int unsigned bound;
    real hz = tick_hz(96);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, hz);
      env.settings[ch] = recip(ch, 96, 10, hz, 16);
      env.settings[ch].mode = MODE_REGRESSION;
    end
    start_channels(4'b1111);
    env.wait_cycles(300);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      tick_input(ch, 96, 4);
      skip_pulses(ch, 3);
      env.model.expect_all_results(ch);
    end
    env.wait_cycles(2_000);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      from[ch] = env.results[ch].size();
      closed[ch] = env.model.fin_out[ch].size();
    end
    env.wait_cycles(uint64_t'(WINDOW));
    for (int ch = 0; ch < NUM_CH; ch++) closed[ch] = env.model.fin_out[ch].size() - closed[ch];
    env.wait_cycles(1_500);

    for (int ch = 0; ch < NUM_CH; ch++) begin
      int unsigned mine = 0;
      for (int i = from[ch]; i < env.results[ch].size(); i++) begin
        kt_result_t record = env.results[ch][i].record;
        bit timed_out;
        if (record.header.flags.partial) continue;
        timed_out = record.header.flags.missed || record.header.flags.no_signal;
        env.check(timed_out && !record.header.flags.no_data && record.samples >= 7,
                  $sformatf("channel %0d epoch %0d gate %0d: flags 0x%03h and %0d samples, expected missed or no-signal and 7 or more",
                            ch, record.epoch, record.gate, record.header.flags, record.samples));
        if (timed_out && !record.header.flags.no_data && record.samples >= 7) mine++;
      end
      env.note($sformatf("channel %0d: %0d gate results out of kt_fin in %0d cycles, %0d results with a timeout and 7 or more samples",
                         ch, closed[ch], WINDOW, mine));
      env.check(closed[ch] <= WINDOW / 960 + 3,
                $sformatf("channel %0d: %0d gate results out of kt_fin in %0d cycles, at most %0d allowed", ch,
                          closed[ch], WINDOW, WINDOW / 960 + 3));
      kept += mine;
    end
    bound = 4 * (WINDOW / 960 - 2);
    env.note($sformatf("gates with a timeout that kept their samples: %0d, bound %0d", kept, bound));
    env.check(kept >= bound, $sformatf("reached: %0d gates with a timeout kept 7 or more samples, %0d required",
                                       kept, bound));
    env.check(count_reached("missed_mode1") > 0, "reached: a regression gate flagged missed");
    stop_mid_gate(4'b1111);
    env.wait_cycles(3_000);
    expect_all_out(4'b1111, "missed pulses");
  endtask

  // R8-1: two regression and two reciprocal channels at S = 96, G = 10 and
  // TIMEOUT = 2,400, started together on inputs near 6 MHz. Each round
  // silences every input from 30 cycles before a boundary tick T up to 48
  // cycles before T + 1,920, so the boundary arm of T waits across the next
  // boundary and the ticks up to T + 1,824 merge behind it. When the inputs
  // come back, the late boundary stamp of T, the merged arm that holds the
  // boundary T + 960 and the arm of T + 1,920 close three gates of every
  // channel within one tick, twelve gate jobs at once.
  task nosignal_burst();
    localparam int unsigned ROUNDS = 8;
    localparam longint unsigned WAIT = 2 * 960 - 48;
    int unsigned rounds_four = 0;
    int unsigned most_in_use = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      real hz = 5.8e6 + 0.13e6 * real'(ch);
      signal(ch, hz, 0.0, 4.0);
      env.settings[ch] = recip(ch, 96, 10, hz, 2_400);
      env.settings[ch].mode = ch < 2 ? MODE_REGRESSION : MODE_RECIP;
    end
    start_channels(4'b1111);
    for (int ch = 0; ch < NUM_CH; ch++) env.model.expect_all_results(ch);
    env.wait_cycles(3_000);

    for (int round = 0; round < ROUNDS; round++) begin
      int unsigned earlier = env.model.reached("close_burst_four");
      longint unsigned boundary[NUM_CH];
      longint unsigned last = 0;
      int unsigned in_use = 0;
      bit ready;
      do begin
        env.wait_cycles(1);
        ready = 1'b1;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          boundary[ch] = next_boundary(ch);
          if (boundary[ch] == kt_ref_pkg::NEVER || boundary[ch] < env.sys.cycle + 150) ready = 1'b0;
        end
      end while (!ready);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        silence(ch, boundary[ch] - 30, boundary[ch] + WAIT);
        if (boundary[ch] > last) last = boundary[ch];
      end

      // the jobs of the burst in kt_fin
      env.wait_until_cycle(last + WAIT);
      repeat (400) begin
        env.wait_cycles(1);
        if (env.model.room.in_use(env.sys.cycle) > int'(in_use)) in_use = 32'(env.model.room.in_use(env.sys.cycle));
      end
      if (in_use > most_in_use) most_in_use = in_use;
      if (env.model.reached("close_burst_four") > earlier) rounds_four++;
      env.note($sformatf("round %0d: boundaries %0d %0d %0d %0d silenced, bursts on all four %0d -> %0d, up to %0d ordinary kt_fin entries in use",
                         round, boundary[0], boundary[1], boundary[2], boundary[3], earlier,
                         env.model.reached("close_burst_four"), in_use));
      env.wait_cycles(uint64_t'($urandom_range(2_400, 1_200)));
    end

    env.note($sformatf("rounds with three closes on all four channels within one tick: %0d of %0d; most ordinary kt_fin entries in use %0d",
                       rounds_four, ROUNDS, most_in_use));
    env.check(count_reached("close_burst_regression") >= 2 * ROUNDS,
              "reached: three regression closes of one channel within one tick, in every round");
    env.check(count_reached("close_burst_recip") >= 2 * ROUNDS,
              "reached: three reciprocal closes of one channel within one tick, in every round");
    env.check(rounds_four == ROUNDS, "reached: three closes on all four channels at once, in every round");
    stop_mid_gate(4'b1111);
    env.wait_cycles(3_000);
    expect_all_out(4'b1111, "bunched closes");
    for (int ch = 0; ch < NUM_CH; ch++)
      env.check(env.results[ch].size() >= 4 * ROUNDS,
                $sformatf("channel %0d: %0d results read and compared with the model", ch, env.results[ch].size()));
  endtask

  // R6-4: three pulse width channels whose falling edge comes 62 cycles after
  // the rising one, past the trigger's timeout of 16, so that every
  // measurement times out, and one regression channel. Commits that name all
  // four channels are written while kt_fin holds ordinary jobs, and every
  // ROOM answer and result is checked against the model.
  task nosignal_pulse_room();
    localparam int unsigned ROUNDS = 12;
    real hz = tick_hz(96);
    int unsigned with_jobs = 0;
    int unsigned pulse_results = 0;
    int unsigned from[NUM_CH];
    int unsigned out_from[NUM_CH];
    longint unsigned start_cycle;
    bit [31:0] room;
    bit err;
    for (int ch = 0; ch < 3; ch++) begin
      signal(ch, hz);
      env.settings[ch] = recip(ch, 96, 10, hz, 16);
      env.settings[ch].mode = MODE_PULSE_WIDTH;
    end
    signal(3, 5.3e6, 2.0e-6, 5.0);
    env.settings[3] = recip(3, 96, 10, 5.3e6, 60);
    env.settings[3].mode = MODE_REGRESSION;
    start_channels(4'b1111);
    env.wait_cycles(300);
    for (int ch = 0; ch < 3; ch++) tick_input(ch, 96, 4, 0.65);
    for (int ch = 0; ch < NUM_CH; ch++) env.model.expect_all_results(ch);
    env.wait_cycles(3_000);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      from[ch] = env.results[ch].size();
      out_from[ch] = env.model.fin_out[ch].size();
    end
    start_cycle = env.sys.cycle;

    for (int round = 0; round < ROUNDS; round++) begin
      bit accepted;
      bit [3:0] code;
      longint unsigned w;
      int unsigned retries;
      int unsigned waited = 0;
      env.settings[3].set_nominal_hz(5.3e6 + 1.0e3 * real'(round));
      for (int ch = 0; ch < NUM_CH; ch++) env.set_channel(ch, env.settings[ch]);
      env.wait_cycles(uint64_t'($urandom_range(1_500, 600)));
      while (env.model.room.in_use(env.sys.cycle) == 0 && waited < 2_000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.read_reg(REG_FIN_ROOM, room, err);
      commit_retry(4'b1111, 1'b0, accepted, code, w, retries);
      env.check(accepted, $sformatf("round %0d: commit of all four accepted (code %0d)", round, code));
      if (accepted && env.model.room.in_use(w) > 0) with_jobs++;
      env.note($sformatf("round %0d: commit in cycle %0d after %0d ROOM refusals, %0d ordinary entries in use",
                         round, w, retries, env.model.room.in_use(w)));
      env.read_reg(REG_FIN_ROOM, room, err);
      env.wait_not_pending(4'b1111, 20_000, "pulse width and regression commit");
      env.read_reg(REG_FIN_ROOM, room, err);
    end
    env.wait_cycles(2_000);

    // One gate per 960 cycles, at most, whatever the measurements do. A
    // commit moves a boundary by no more than one gate.
    for (int ch = 0; ch < 3; ch++) begin
      int unsigned bound = int'((env.sys.cycle - start_cycle) / 960) + ROUNDS + 3;
      int unsigned closed = env.model.fin_out[ch].size() - out_from[ch];
      env.check(closed <= bound, $sformatf("channel %0d: %0d gate results out of kt_fin in %0d cycles, at most %0d allowed",
                                           ch, closed, env.sys.cycle - start_cycle, bound));
    end

    // every pulse width gate lost all its measurements and is flagged missed
    for (int ch = 0; ch < 3; ch++) begin
      for (int i = from[ch]; i < env.results[ch].size(); i++) begin
        kt_result_t record = env.results[ch][i].record;
        env.check((record.header.flags.missed || record.header.flags.partial) && record.header.flags.no_data,
                  $sformatf("channel %0d epoch %0d gate %0d: flags 0x%03h, expected missed and no-data", ch,
                            record.epoch, record.gate, record.header.flags));
        pulse_results++;
      end
    end
    env.note($sformatf("pulse width results checked: %0d; commits accepted with ordinary entries in use: %0d of %0d",
                       pulse_results, with_jobs, ROUNDS));
    env.check(with_jobs > 0, "reached: a commit of all four channels accepted while ordinary jobs held kt_fin entries");
    env.check(pulse_results >= 3 * 10, $sformatf("%0d pulse width results", pulse_results));
    env.check(count_reached("missed_mode4") > 0, "reached: a pulse width gate flagged missed");
    stop_mid_gate(4'b1111);
    env.wait_cycles(3_000);
    expect_all_out(4'b1111, "pulse width timeouts");
  endtask

  // settings of one channel in the mixed test
  function kt_ch_settings mixed(int ch, int mode, int unsigned sample = 96, int unsigned gate = 10);
    kt_ch_settings value = recip(ch, sample, gate, 4.0e6, 48);
    value.mode = 3'(mode);
    value.stream = mode == 6;
    return value;
  endfunction

  function kt_ch_settings follower(int ch, int a, int mode = 0);
    kt_ch_settings value = mixed(ch, mode);
    value.arm_source = 1'b1;
    value.partner = 2'(a);
    return value;
  endfunction

  function kt_ch_settings leader(int ch, int b, int mode);
    kt_ch_settings value = mixed(ch, mode);
    value.partner = 2'(b);
    return value;
  endfunction

  // Five layouts of the four channels that hold every mode between them
  function void layout(int which);
    case (which)
      0: begin
        env.settings[0] = mixed(0, 0);
        env.settings[1] = mixed(1, 1);
        env.settings[2] = mixed(2, 4);
        env.settings[3] = mixed(3, 6);
      end
      1: begin
        env.settings[0] = leader(0, 1, 2);
        env.settings[1] = follower(1, 0);
        env.settings[2] = leader(2, 3, 3);
        env.settings[3] = follower(3, 2);
      end
      2: begin
        env.settings[0] = mixed(0, 5);
        env.settings[1] = follower(1, 2, 5);
        env.settings[2] = mixed(2, 1, 960, 4);
        env.settings[3] = mixed(3, 1);
      end
      3: begin
        env.settings[0] = leader(0, 1, 3);
        env.settings[1] = follower(1, 0, 1);
        env.settings[2] = leader(2, 3, 2);
        env.settings[3] = follower(3, 2, 6);
      end
      default: begin
        env.settings[0] = mixed(0, 4);
        env.settings[1] = mixed(1, 5);
        env.settings[2] = mixed(2, 6);
        env.settings[3] = mixed(3, 0);
      end
    endcase
  endfunction

  // Silence channel ch's input over one tick of its schedule: a tick in the
  // middle of a gate (kind 0), a boundary (kind 1), or a boundary and the
  // tick after it (kind 2), so that the second arm finds no gate open.
  task drop_edges(int ch, int kind);
    int source = schedule_of(ch);
    longint unsigned sample = longint'(env.model.channels[source].active[kt_ref_pkg::S_SAMPLE]);
    longint unsigned gate = longint'(env.model.channels[source].active[kt_ref_pkg::S_GATE]);
    longint unsigned timeout = longint'(env.model.channels[ch].active[kt_ref_pkg::S_TIMEOUT]);
    longint unsigned boundary = next_boundary(source);
    longint unsigned at;
    longint unsigned resume;
    if (boundary == kt_ref_pkg::NEVER) return;
    while (boundary < env.sys.cycle + 8) boundary += sample * gate;
    if (kind == 0) begin
      if (gate < 3) return;
      at = boundary + sample * longint'($urandom_range(int'(gate) - 2, 1));
      resume = at + timeout + 8;
    end else begin
      at = boundary;
      resume = at + timeout + 8 + (kind == 2 ? sample : 0);
    end
    silence(ch, at - 2, resume);
    env.wait_until_cycle(resume + 40);
  endtask

  // Every mode in turn and at random, with edges dropped in the middle of
  // gates, at boundaries and at the switch arms of the commits between them.
  task nosignal_modes();
    localparam int unsigned ROUNDS = 16;
    int order[$];
    int previous = -1;
    string marks[$] = '{"missed_mode0", "missed_mode1", "missed_mode2", "missed_mode3", "missed_mode4",
                        "missed_mode5", "missed_mode5_partner", "missed_mode6", "no_signal_close_boundary",
                        "no_signal_close_switch", "no_signal_no_gate"};
    for (int which = 0; which < 5; which++) order.push_back(which);
    order.shuffle();
    while (order.size() < ROUNDS) order.push_back($urandom_range(4, 0));
    for (int ch = 0; ch < NUM_CH; ch++) signal(ch, 3.1e6 + 0.7e6 * real'(ch), 1.0e-6 * real'(ch + 1), 5.0);
    setup_rings();

    // Across a layout change the previous result can be a regression one,
    // whose delta_time is the residual, and a partner-armed channel's gate
    // indices can skip, so continuity is checked within an epoch only.
    env.continuity_strict = 1'b0;

    foreach (order[round]) begin
      int which = order[round];
      bit accepted;
      bit [3:0] code;
      longint unsigned w;
      int unsigned retries;
      if (which == previous) which = (which + 1) % 5;
      previous = which;
      env.note($sformatf("round %0d: layout %0d", round, which));
      layout(which);
      for (int ch = 0; ch < NUM_CH; ch++) env.set_channel(ch, env.settings[ch]);

      // a switch arm that times out on some of the channels with a schedule of their own
      if (round > 0) begin
        longint unsigned soonest = kt_ref_pkg::NEVER;
        for (int ch = 0; ch < NUM_CH; ch++)
          if (schedule_of(ch) == ch && next_boundary(ch) < soonest) soonest = next_boundary(ch);
        while (soonest != kt_ref_pkg::NEVER && (soonest < env.sys.cycle + 150 || soonest > env.sys.cycle + 400)) begin
          env.wait_cycles(1);
          soonest = kt_ref_pkg::NEVER;
          for (int ch = 0; ch < NUM_CH; ch++)
            if (schedule_of(ch) == ch && next_boundary(ch) < soonest) soonest = next_boundary(ch);
        end
        for (int ch = 0; ch < NUM_CH; ch++) begin
          longint unsigned boundary = next_boundary(ch);
          longint unsigned timeout = longint'(env.model.channels[ch].active[kt_ref_pkg::S_TIMEOUT]);
          if (schedule_of(ch) != ch || boundary == kt_ref_pkg::NEVER || $urandom_range(1, 0) == 0) continue;
          silence(ch, boundary - 2, boundary + timeout + 8);
        end
      end
      commit_retry(4'b1111, 1'b0, accepted, code, w, retries);
      env.check(accepted, $sformatf("round %0d: layout %0d accepted (code %0d)", round, which, code));
      env.wait_not_pending(4'b1111, 20_000, "layout commit");
      env.wait_cycles(600);

      // a dropped tick in the middle of a gate on every channel, then two more at random
      for (int ch = 0; ch < NUM_CH; ch++) drop_edges(ch, 0);
      for (int extra = 0; extra < 2; extra++) drop_edges($urandom_range(NUM_CH - 1, 0), $urandom_range(2, 1));
    end
    stop_and_drain(4'b1111, "dropped edges in every mode");

    foreach (marks[i]) env.check(count_reached(marks[i]) > 0, $sformatf("reached: %s", marks[i]));
    void'(mode_check.check_ratios("dropped edges"));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      void'(check_pulse(ch, "dropped edges"));
      void'(check_interval(ch, "dropped edges"));
      void'(check_total_partner(ch, "dropped edges"));
    end
    expect_all_out(4'b1111, "dropped edges");
  endtask

  // R6-3: A (channel 3) in ratio with B (channel 2), B on A's schedule with a
  // timeout of 3,000 cycles. B's input stops 40 cycles before A's switch tick
  // and stays silent past A's first boundary of the new mode, so the ratio
  // job of A's switch gate still waits for B when A's first regression or
  // time interval gate closes, and leaves kt_seq on that very record.
  // Channels 0 and 1 close reciprocal gates on records one cycle ahead of
  // A's, so their jobs hold kt_seq's staging register when A's job comes.
  // Every input has one pulse per tick. A goes into regression and into
  // time interval, and back to ratio between.
  task order_into_regression();
    localparam int unsigned ROUNDS = 8;
    localparam int A = 3;
    localparam int B = 2;
    real hz = tick_hz(96);

    // B's late switch arm merges later ticks of A, so B's first gate of a new
    // epoch can carry a later gate index than 0
    env.continuity_strict = 1'b0;

    // inputs aligned to the ticks first, then the pair formed
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, hz);
      env.settings[ch] = recip(ch, 96, 10, hz, 150);
    end
    start_channels(4'b1111);
    env.wait_cycles(300);
    for (int ch = 0; ch < NUM_CH; ch++) tick_input(ch, 96, ch == A ? 5 : 4);
    env.settings[A].mode = 3'd2;
    env.settings[A].partner = 2'(B);
    env.settings[B].timeout = 3_000;
    env.settings[B].arm_source = 1'b1;
    env.settings[B].partner = 2'(A);
    start_channels((4'b1 << A) | (4'b1 << B), 20_000);
    env.wait_results(A, 4, 100_000, "ratio running");

    for (int round = 0; round < ROUNDS; round++) begin
      bit into = round % 2 == 0;
      int mode = !into ? 2 : (round % 4 == 0 ? 1 : 3);
      longint unsigned boundary;
      env.settings[A].mode = 3'(mode);
      env.set_channel(A, env.settings[A]);
      env.set_channel(B, env.settings[B]);
      do begin
        env.wait_cycles(1);
        boundary = next_boundary(A);
      end while (boundary < env.sys.cycle + 200 || boundary > env.sys.cycle + 400);
      if (into) silence(B, boundary - 40, boundary + 96 * 10 + 400);
      commit_ok_retry((4'b1 << A) | (4'b1 << B));
      env.wait_not_pending((4'b1 << A) | (4'b1 << B), 20_000, "switch of the pair");
      env.note($sformatf("round %0d: channel %0d into mode %0d at the boundary in cycle %0d", round, A, mode,
                         boundary));
      env.wait_cycles(into ? 96 * 10 * 3 + 3_000 : 96 * 10 * 3);
    end
    stop_channels(4'b1111, 20_000);
    env.wait_cycles(3_000);

    env.check(count_reached("ratio_waits_at_mode1_close") > 0,
              "reached: the ratio job still waited for B at A's first regression close");
    env.check(count_reached("ratio_waits_at_mode3_close") > 0,
              "reached: the ratio job still waited for B at A's first time interval close");
    expect_all_out(4'b1111, "switches into regression and time interval");
  endtask

  // The case that kt_lsq's queue bound leaves open. A (channel 3) goes from
  // ratio into regression and back as soon as ROOM takes each commit, at
  // S = 96 and G = 10, and B (channel 2) is silent from A's switch into
  // regression until just after A's first regression close, so the ratio job
  // of A's last ratio gate still waits for B when that close goes to kt_lsq.
  // Inputs have six pulses per tick. A, channel 0 (reciprocal) and channel 1
  // (regression) pause over A's first regression boundary, so when they
  // resume the late boundary stamps close gates on all three together,
  // channel 0 one cycle ahead of A, and A's merged arm and next tick add two
  // samples behind the held close.
  task order_hold_envelope();
    localparam int unsigned ROUNDS = 12;
    localparam int A = 3;
    localparam int B = 2;
    localparam longint unsigned GATE_CYCLES = 96 * 10;
    localparam longint unsigned WAIT = 400;
    localparam bit [3:0] PAIR = (4'b1 << A) | (4'b1 << B);
    longint unsigned phase[NUM_CH] = '{3, 4, 6, 5};
    int unsigned switched = 0;
    int unsigned holds = 0;
    int unsigned holds_with_samples = 0;
    int unsigned close_spaced = 0;
    longint unsigned longest = 0;
    int unsigned deepest = 0;
    longint unsigned shortest_spacing = kt_ref_pkg::NEVER;
    longint unsigned previous_hold = 0;

    // B's late switch stamp can carry a later gate index than 0
    env.continuity_strict = 1'b0;
    setup_rings();

    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.settings[ch] = recip(ch, 96, 10, 6.0 * tick_hz(96), 2_400);
      env.settings[ch].stream = 1'b1;
    end
    env.settings[1].mode = MODE_REGRESSION;
    start_channels(4'b1111);
    env.wait_cycles(300);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      tick_input(ch, 96, phase[ch], 0.5, 6);
      env.model.expect_all_results(ch);
    end
    env.settings[A].mode = 3'd2;
    env.settings[A].partner = 2'(B);
    env.settings[B].timeout = 3_000;
    env.settings[B].arm_source = 1'b1;
    env.settings[B].partner = 2'(A);
    start_channels(PAIR, 20_000);
    env.wait_results(A, 3, 100_000, "ratio running");

    for (int round = 0; round < ROUNDS; round++) begin
      bit accepted;
      bit [3:0] code;
      longint unsigned w;
      int unsigned retries;
      longint unsigned into;
      longint unsigned first_close;

      // into regression at the first boundary the commit can reach
      env.settings[A].mode = MODE_REGRESSION;
      env.set_channel(A, env.settings[A]);
      env.set_channel(B, env.settings[B]);
      commit_retry(PAIR, 1'b0, accepted, code, w, retries, 400, 4);
      env.check(accepted, $sformatf("round %0d: switch into regression accepted (code %0d)", round, code));
      into = next_boundary(A);
      if (into < w + 2) into += GATE_CYCLES;
      first_close = into + GATE_CYCLES;
      silence(B, into > env.sys.cycle + 41 ? into - 40 : env.sys.cycle + 1, first_close + WAIT + 1);
      foreach (phase[ch]) if (ch != B) silence(ch, first_close - 30, first_close + WAIT);
      env.wait_not_pending(PAIR, 20_000, "switch into regression");
      env.note($sformatf("round %0d: commit in cycle %0d after %0d ROOM refusals, switch at %0d, first close near %0d",
                         round, w, retries, into, first_close + WAIT));

      // back to ratio once the reservation of the ratio job has come back
      env.wait_until_cycle(first_close + WAIT + 60);
      env.settings[A].mode = 3'd2;
      env.set_channel(A, env.settings[A]);
      env.set_channel(B, env.settings[B]);
      commit_retry(PAIR, 1'b0, accepted, code, w, retries, 400, 4);
      env.check(accepted, $sformatf("round %0d: switch back to ratio accepted (code %0d)", round, code));
      env.wait_not_pending(PAIR, 20_000, "switch back to ratio");
      if (accepted) switched++;
    end
    stop_and_drain(4'b1111, "ratio and regression every few gates");
    env.wait_cycles(3_000);
    expect_all_out(4'b1111, "ratio and regression every few gates");

    // Each ratio job that waited at a regression close, and the cycles in
    // which the close could not be taken. The close reaches kt_lsq 10 cycles
    // after its response, and seq_pending shows the ratio job up to its
    // arrival in kt_fin, so the close waits until the cycle after it.
    foreach (env.model.ratio_behind[A][i]) begin
      kt_ref_pkg::ratio_behind_t behind = env.model.ratio_behind[A][i];
      longint unsigned at_lsq = behind.cycle + kt_ref_pkg::RECORD_TO_SEQ + 4;
      longint unsigned ratio_in = kt_ref_pkg::NEVER;
      longint unsigned close_in = kt_ref_pkg::NEVER;
      longint unsigned held;
      int unsigned behind_samples = 0;
      foreach (env.model.fin_in[A][j]) begin
        kt_ref_pkg::fin_out_t job = env.model.fin_in[A][j];
        if (job.epoch == behind.ratio_epoch && job.gate == behind.ratio_gate && ratio_in == kt_ref_pkg::NEVER)
          ratio_in = job.cycle;
        if (job.epoch == behind.close_epoch && job.gate == behind.close_gate && close_in == kt_ref_pkg::NEVER)
          close_in = job.cycle;
      end
      env.check(ratio_in != kt_ref_pkg::NEVER && close_in != kt_ref_pkg::NEVER,
                $sformatf("ratio job of epoch %0d gate %0d and regression job of epoch %0d gate %0d entered kt_fin",
                          behind.ratio_epoch, behind.ratio_gate, behind.close_epoch, behind.close_gate));
      if (ratio_in == kt_ref_pkg::NEVER || close_in == kt_ref_pkg::NEVER) continue;
      env.check(close_in > ratio_in,
                $sformatf("regression job of epoch %0d gate %0d entered kt_fin in cycle %0d, not after the ratio job (%0d)",
                          behind.close_epoch, behind.close_gate, close_in, ratio_in));
      env.check(close_in <= behind.cycle + kt_ref_pkg::RECORD_TO_SEQ + kt_ref_pkg::HELD_JOB_TO_FIN,
                $sformatf("regression job of epoch %0d gate %0d entered kt_fin %0d cycles after its close reached kt_seq, past %0d",
                          behind.close_epoch, behind.close_gate, close_in - behind.cycle - kt_ref_pkg::RECORD_TO_SEQ,
                          kt_ref_pkg::HELD_JOB_TO_FIN));
      held = ratio_in >= at_lsq ? ratio_in + 1 - at_lsq : 0;

      // A's samples that reached kt_lsq while the close still waited
      foreach (env.model.stream.history[A][j]) begin
        kt_ref_pkg::hist_t record = env.model.stream.history[A][j];
        if (record.kind == kt_ref_pkg::REC_KIND_STAMP && record.epoch == behind.close_epoch &&
            record.cycle > behind.cycle && record.cycle + kt_ref_pkg::RECORD_TO_SEQ + 4 <= ratio_in)
          behind_samples++;
      end
      env.note($sformatf("close of epoch %0d gate %0d (response %0d): ratio job in kt_fin %0d, regression job %0d, held %0d cycles, %0d samples behind it",
                         behind.close_epoch, behind.close_gate, behind.cycle, ratio_in, close_in, held,
                         behind_samples));
      if (held == 0) continue;
      holds++;
      if (behind_samples > 0) holds_with_samples++;
      if (held > longest) longest = held;
      if (behind_samples + 1 > deepest) deepest = behind_samples + 1;
      if (previous_hold != 0) begin
        if (behind.cycle - previous_hold < shortest_spacing) shortest_spacing = behind.cycle - previous_hold;
        if (behind.cycle - previous_hold < 4_800) close_spaced++;
      end
      previous_hold = behind.cycle;
    end
    env.note($sformatf("holds: %0d in %0d rounds, %0d with samples behind the held close, longest %0d cycles, at least %0d samples queued, %0d less than 4,800 cycles after the previous one (shortest spacing %0d)",
                       holds, switched, holds_with_samples, longest, deepest, close_spaced, shortest_spacing));
    env.check(count_reached("ratio_waits_at_mode1_close") >= ROUNDS,
              "reached: the ratio job still waited for B at A's first regression close, in every round");
    env.check(holds >= ROUNDS, $sformatf("reached: %0d kt_lsq holds, one per round required", holds));
    env.check(holds_with_samples > 0, "reached: samples of A queued behind a held close");
    env.check(close_spaced >= ROUNDS / 2,
              $sformatf("reached: %0d holds less than 4,800 cycles after the previous one", close_spaced));
  endtask

  // Calibration beside two triggered roles whose ticks are deferred all the
  // time. B (channel 1) of channel 0's time interval pair at S = 96 re-arms
  // until a holdoff of 88 cycles has passed, so its re-arm is out at A's next
  // tick. Channel 3 counts by channel 2's ticks (S = 960) on an input with an
  // edge every 530 cycles, so its tick and triggered arms wait in turn. The
  // model predicts every arm, so a calibration arm in the first cycle of a
  // deferred tick shows at fe_arm_o and fe_cal_o. Then channel 2's input
  // stops for long enough that a run reaches channel 3, whose quiet bit stays
  // low while its partner's ticks send no trigger.
  task calib_triggered_deferred();
    localparam longint unsigned SILENT = 240_000;
    localparam int P = 2;
    localparam int C = 3;
    real slow_hz = 1.0e12 / (530.0 * env.cfg.period_ps);
    bit ok;
    int unsigned deferred_b;
    int unsigned deferred_c;
    int unsigned arms_before;
    int unsigned silent_arms = 0;
    int unsigned silent_want = 0;
    int unsigned later_arms = 0;
    longint unsigned silent_from;
    longint unsigned silent_to;
    longint unsigned started;

    signal(1, 9.1e6, 1.0e-6, 4.0);
    signal(P, 1.7e6, 2.0e-6, 4.0);
    signal(C, slow_hz, -1.0e-6, 4.0);
    interval_pair(0, 1, 96, 10, tick_hz(96), 88);
    env.settings[0].timeout = 200;
    env.settings[1].timeout = 200;
    env.settings[P] = recip(P, 960, 10, 1.7e6, 600);
    env.settings[C] = recip(C, 960, 10, slow_hz, 20_000);
    env.settings[C].mode = MODE_TOTALIZE;
    env.settings[C].arm_source = 1'b1;
    env.settings[C].partner = 2'(P);
    start_named(4'b1111, ok);
    if (!ok) return;
    tick_input(0, 96, 5);
    env.wait_results(0, 2, 100_000, "time interval before calibration");
    env.wait_results(C, 2, 100_000, "gated totalize before calibration");
    background_calibration(12, 30_000, 60_000);

    // deferred ticks of both roles in the cycles the calibration engine wants them
    started = env.sys.cycle;
    while (env.sys.cycle < started + 1_200_000 &&
           (env.model.reached("cal_withheld_deferred_interval_b") < 20 ||
            env.model.reached("cal_withheld_deferred_total_partner") < 20))
      env.wait_cycles(1_000);
    deferred_b = count_reached("cal_withheld_deferred_interval_b");
    deferred_c = count_reached("cal_withheld_deferred_total_partner");
    void'(count_reached("cal_withheld_deferred_quiet"));
    env.check(deferred_b >= 20, "reached: deferred ticks of B that only the triggered role kept from calibration");
    env.check(deferred_c >= 20,
              "reached: deferred ticks of the counted channel that only the triggered role kept from calibration");

    // the partner times out on every tick
    arms_before = env.model.reached("cal_arm_total_partner");
    silent_from = env.sys.cycle + 10;
    silent_to = silent_from + SILENT;
    silence(P, silent_from, silent_to);
    fork
      begin
        env.wait_until_cycle(silent_from + 960 * 3);
        while (env.sys.cycle < silent_to) begin
          @(negedge env.sys.clk);
          if (env.fe[C].vif.arm === 1'b1 && env.fe[C].vif.cal === 1'b1) silent_arms++;
          if (env.model.calib.want(C, env.sys.cycle)) silent_want++;
        end
      end
    join
    env.note($sformatf("partner silent for %0d cycles: %0d calibration arms on channel %0d, cal_want high in %0d cycles",
                       SILENT, silent_arms, C, silent_want));
    env.check(silent_want > 0, "reached: a run wanted the counted channel while its partner timed out");
    env.check(silent_arms == 0, $sformatf("%0d calibration arms on the counted channel while its partner timed out",
                                          silent_arms));
    env.check(env.model.reached("cal_arm_total_partner") == arms_before,
              "the model predicted no calibration arm on the counted channel while its partner timed out");

    // the partner back, and the counted channel calibrates again
    started = env.sys.cycle;
    while (env.sys.cycle < started + 600_000 && later_arms == 0) begin
      @(negedge env.sys.clk);
      if (env.fe[C].vif.arm === 1'b1 && env.fe[C].vif.cal === 1'b1) later_arms++;
    end
    env.note($sformatf("first calibration arm on channel %0d %0d cycles after its partner resumed", C,
                       env.sys.cycle - started));
    env.check(later_arms > 0, "calibration arms on the counted channel once its partner answers again");
    env.check(check_interval(0, "time interval with deferred B ticks") >= 20, "time interval results replayed");
    env.check(check_total_partner(C, "gated totalize by a partner that times out") >= 10,
              "gated totalize results replayed");
    stop_channels(4'b1111, 20_000);
  endtask
endclass

class kt_test_list_gate;
  static function kt_test create(string name, kt_env env);
    case (name)
      "nosignal_budget", "nosignal_pulse_room", "nosignal_modes", "order_into_regression", "nosignal_burst",
      "order_hold_envelope", "calib_triggered_deferred": begin
        kt_test_gate test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
