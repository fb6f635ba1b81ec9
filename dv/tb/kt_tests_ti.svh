// Top-level tests of time interval pairing by tick number, and of the commit and trigger rules around it

class kt_test_ti extends kt_test_review;

  int unsigned commit_waits;

  function new(kt_env env, string scenario);
    super.new(env, scenario);
  endfunction

  function longint unsigned budget();
    return 1_500_000;
  endfunction

  task body();
    env.model.stream.keep_history = 1'b1;
    collect(4'b1111);
    case (scenario)
      "mode_interval_b_pause": b_pause();
      "mode_interval_partner_move": partner_move();
      "mode_interval_late_fast_b": late_fast_b(1'b0);
      "mode_interval_rearm_late_tick": late_fast_b(1'b1);
      "mode_interval_trig_ahead": trig_ahead();
      "mode_interval_to_total": interval_to_total();
      "commit_rules_pairing": commit_rules_pairing();
      "mode_room_exact": room_exact();
      "mode_regression_to_recip": regression_to_recip();
      "mode_interval_old_partner": old_partner();
      "mode_interval_empty_other": empty_other();
      "mode_ratio_fast_b_stream": fast_b_stream();
      "mode_pulse_stop_trigger": pulse_stop_trigger();
      "mode_interval_new_partner": new_partner();
      "mode_interval_old_empty_cal": old_empty_calibration();
      "mode_total_to_partner_b": total_to_partner_b();
      default: env.fail($sformatf("no scenario %s", scenario));
    endcase
  endtask

  // a case of the model's time interval rules that must have occurred
  function void require(string name, string what);
    env.note($sformatf("%s (%s): %0d", what, name, env.model.reached(name)));
    env.check(env.model.reached(name) > 0, $sformatf("reached: %s", what));
  endfunction

  // an input with one edge per tick
  function real tick_hz(int unsigned sample);
    return 1.0e12 / (real'(sample) * env.cfg.period_ps);
  endfunction

  function real cycle_ps(longint unsigned cycle);
    return $realtime + (real'(cycle) - real'(env.sys.cycle)) * env.cfg.period_ps;
  endfunction

  // channel ch's input falls silent from cycle `from` up to cycle `to`
  function void pause_input(int ch, longint unsigned from, longint unsigned to);
    env.fe[ch].input_signal.stop_ps = cycle_ps(from);
    env.fe[ch].input_signal.resume_ps = cycle_ps(to);
    env.fe[ch].retarget($realtime);
  endfunction

  // the next tick of channel ch at least `ahead` cycles from now
  task next_tick_after(int ch, longint unsigned ahead, output longint unsigned tick);
    kt_ref_pkg::kt_ref_channel schedule = env.model.channels[ch];
    do begin
      env.wait_cycles(1);
      tick = schedule.next_tick;
    end while (tick < env.sys.cycle + ahead);
  endtask

  // R7-6: a pulse width channel (S = 960 on a 100 kHz input with 30 % duty)
  // is stopped by a COMMIT write that completes a few cycles after the
  // response to a tick arm (r1), whose trigger of the other edge kt_seq
  // drives in r + 10. The write is timed by the latency of the previous one
  // to complete in r + 7 to r + 14, so w sweeps across r + 9, where the
  // trigger falls in w + 1 and its arm would go out in the stop cycle w + 2.
  // No arm may go out after w + 1, the COMMIT write takes exactly four wait
  // states, and PENDING must clear soon after the stop token's marker.
  task pulse_stop_trigger();
    kt_ref_pkg::kt_ref_channel channel = env.model.channels[0];
    int unsigned met = 0;
    int unsigned offsets[int];
    longint unsigned latency = 6;
    signal(0, 100.0e3, 1.0e-6, 3.0, 0.0, 0.3);
    env.settings[0] = pulse(0, 960, 4, 100.0e3);
    for (int round = 0; round < 24; round++) begin
      longint unsigned target = 7 + longint'(round[2:0]);
      longint unsigned call;
      int unsigned earlier = env.model.reached("stop_trigger_w1");
      longint unsigned seen;
      longint unsigned response;
      longint unsigned w;
      longint unsigned cleared;
      bit ok;
      bit [3:0] code;
      bit [31:0] pending;
      bit err;
      env.settings[0].enable = 1'b1;
      start_named(4'b0001, ok);
      if (!ok) return;
      env.wait_cycles(3 * 960 + 97 * round);
      env.set_channel(0, disabled(env.settings[0]));
      env.settings[0].enable = 1'b1;

      // the next response to a tick arm
      seen = channel.last_response;
      forever begin
        env.wait_cycles(1);
        if (channel.last_response == seen) continue;
        seen = channel.last_response;
        if (channel.outstanding != null && !channel.outstanding.trig && !channel.outstanding.cal &&
            !channel.outstanding.token && seen + 1 >= env.sys.cycle)
          break;
      end
      response = seen;
      if (response + target > env.sys.cycle + latency) env.wait_until_cycle(response + target - latency);
      call = env.sys.cycle;
      fork
        commit_wait_states();
      join_none
      env.host.next_gap = 0;
      env.commit(4'b0001, 1'b0, ok, code, w);
      latency = w - call;
      env.check(ok, $sformatf("round %0d: stop accepted (code %0d)", round, code));
      if (!ok) return;
      env.check(commit_waits == 4, $sformatf("round %0d: COMMIT write with %0d wait states", round, commit_waits));

      // PENDING clears after the marker of the stop token
      do begin
        env.read_reg(REG_PENDING, pending, err);
        cleared = env.sys.cycle;
      end while (pending[0] && env.sys.cycle < w + 200);
      env.check(!pending[0] && cleared <= w + 30,
                $sformatf("round %0d: stop written in %0d still pending in cycle %0d", round, w, cleared));
      env.check(env.fe[0].arm_cycle <= w + 1,
                $sformatf("round %0d: channel 0 armed in cycle %0d after its stop in %0d", round,
                          env.fe[0].arm_cycle, w + 2));
      offsets[int'(w - response)] = offsets.exists(int'(w - response)) ? offsets[int'(w - response)] + 1 : 1;
      if (env.model.reached("stop_trigger_w1") > earlier) met++;
      env.note($sformatf("round %0d: r1 response %0d, stop written %0d (r + %0d) after %0d wait states, trigger in w + 1 %0d, PENDING clear in %0d",
                         round, response, w, w - response, commit_waits, env.model.reached("stop_trigger_w1") > earlier, cleared));
      env.wait_cycles(500);
    end
    env.note($sformatf("stops that met a trigger in w + 1: %0d of 24", met));
    env.check(met >= 2, "reached: a stop with a pulse width trigger driven in w + 1");
    env.check(offsets.exists(9), "a stop written exactly 9 cycles after an r1 response");
    env.check(check_pulse(0, "stops around a trigger") >= 20, "pulse width results replayed");
  endtask

  // wait states of the next COMMIT write's access phase
  task commit_wait_states();
    virtual kt_apb_if bus = env.host.vif;
    commit_waits = 0;
    do @(negedge env.sys.clk);
    while (!(bus.psel === 1'b1 && bus.penable === 1'b1 && bus.pwrite === 1'b1 && bus.paddr == REG_COMMIT));
    while (bus.pready !== 1'b1) begin
      commit_waits++;
      @(negedge env.sys.clk);
    end
  endtask

  // R7-4: two pairs that stream, where B's tick capture usually reaches
  // kt_seq before A's stamp of the same tick and so would be ahead of A.
  // Ratio A = 0 at 1 MHz with S = 96 and G = 10, its B = 1 at 24 MHz.
  // Gate-by-partner totalize counts channel 2 at 24 MHz between the tick
  // captures of channel 3 at 1 MHz (S = 960, G = 4), whose partner field
  // names 2. Neither A is in time interval, so no such record may re-arm its
  // B. Every tick of A gives exactly one record of 1, and every tick of 3
  // gives channel 2 its tick record and exactly one TRIG record.
  task fast_b_stream();
    bit ok;
    int unsigned ahead_ratio;
    int unsigned ahead_total;
    setup_rings();
    signal(0, 1.0e6, 2.0e-6, 3.0);
    signal(1, 24.0e6, -1.0e-6, 3.0);
    signal(2, 24.0e6, 1.5e-6, 3.0);
    signal(3, 1.0e6, -2.5e-6, 3.0);
    env.settings[0] = streaming(0, 96, 10, 1.0e6, 2);
    env.settings[0].partner = 2'd1;
    env.settings[1] = streaming(1, 96, 10, 24.0e6);
    env.settings[1].arm_source = 1'b1;
    env.settings[1].partner = 2'd0;
    env.settings[2] = streaming(2, 960, 4, 24.0e6, int'(MODE_TOTALIZE));
    env.settings[2].arm_source = 1'b1;
    env.settings[2].partner = 2'd3;
    env.settings[3] = streaming(3, 960, 4, 1.0e6);
    env.settings[3].partner = 2'd2;
    start_named(4'b1111, ok);
    if (!ok) return;
    env.wait_cycles(100_000);
    stop_and_drain(4'b1111, "fast B streams");

    ahead_ratio = stream_per_tick(1, 0, 1'b0, 1_000);
    ahead_total = stream_per_tick(2, 3, 1'b1, 100);
    env.note($sformatf("tick records of a B that reached kt_seq before A's stamp of their tick: ratio %0d, gated totalize %0d",
                       ahead_ratio, ahead_total));
    env.check(ahead_ratio >= 500, "reached: ratio B records ahead of A");
    env.check(ahead_total >= 50, "reached: counted-channel tick records ahead of the partner's");
    for (int ch = 0; ch < NUM_CH; ch++)
      env.check(env.model.stream.stamps_read[ch] == env.model.stream.stamps_made[ch],
                $sformatf("channel %0d: %0d stamp records in the ring, the model made %0d", ch,
                          env.model.stream.stamps_read[ch], env.model.stream.stamps_made[ch]));
    env.check(env.mode_check.check_ratios("fast B streams") >= 80, "ratio results compared with B's gates");
    env.check(check_total_partner(2, "fast counted channel") >= 20, "gated totalize results replayed");
  endtask

  // Records of channel b per tick of channel a's schedule, from the model's
  // history: exactly one tick record per tick, and with `triggered` exactly
  // one TRIG record per tick after the first. Returns the tick records of b
  // that came before a's own record of that tick.
  function int unsigned stream_per_tick(int b, int a, bit triggered, int unsigned minimum);
    kt_ref_pkg::hist_t own[$];
    kt_ref_pkg::hist_t records[$];
    int unsigned ticks[bit [kt_ref_pkg::TICK_W-1:0]];
    int unsigned trigs[bit [kt_ref_pkg::TICK_W-1:0]];
    int unsigned ahead = 0;
    int unsigned next_own = 0;
    bit [kt_ref_pkg::TICK_W-1:0] latest = '0;
    bit have_latest = 1'b0;
    bit [kt_ref_pkg::TICK_W-1:0] tick;
    history(a, own);
    history(b, records);
    foreach (records[i]) begin
      kt_ref_pkg::hist_t record = records[i];
      if (record.kind == kt_ref_pkg::REC_KIND_TOKEN || record.tick_channel != a) continue;
      while (next_own < own.size() && own[next_own].cycle <= record.cycle) begin
        if (!own[next_own].trig && own[next_own].kind != kt_ref_pkg::REC_KIND_TOKEN) begin
          latest = own[next_own].tick;
          have_latest = 1'b1;
        end
        next_own++;
      end
      if (record.trig) begin
        trigs[record.tick] = trigs.exists(record.tick) ? trigs[record.tick] + 1 : 1;
        continue;
      end
      ticks[record.tick] = ticks.exists(record.tick) ? ticks[record.tick] + 1 : 1;
      if (have_latest && $signed(record.tick - latest) > 0 && !record.trig) ahead++;
    end
    env.check(ticks.num() >= minimum, $sformatf("channel %0d: tick records of %0d ticks of channel %0d", b, ticks.num(), a));
    if (ticks.first(tick) != 0) begin
      bit [kt_ref_pkg::TICK_W-1:0] first = tick;
      bit [kt_ref_pkg::TICK_W-1:0] last = tick;
      do begin
        env.check(ticks[tick] == 1, $sformatf("channel %0d: %0d tick records of tick %0d", b, ticks[tick], tick));
        if (tick != first)
          env.check(trigs.exists(tick) == triggered && (!triggered || trigs[tick] == 1),
                    $sformatf("channel %0d: %0d TRIG records of tick %0d, expected %0d", b,
                              trigs.exists(tick) ? trigs[tick] : 0, tick, triggered));
        last = tick;
      end while (ticks.next(tick) != 0);
      env.check(int'(32'(last - first)) + 1 == ticks.num(), $sformatf("channel %0d: ticks %0d to %0d, %0d with records",
                                                              b, first, last, ticks.num()));
    end
    if (trigs.first(tick) != 0) begin
      do env.check(ticks.exists(tick), $sformatf("channel %0d: TRIG record of tick %0d without a tick record", b, tick));
      while (trigs.next(tick) != 0);
    end
    return ahead;
  endfunction

  // R7-1 with the row's figures divided by 100: S = 960, TIMEOUT = 480 on
  // both channels and H = 700. A's edge comes 30 cycles after each tick and
  // B's 290 and 770 cycles after it, so B's re-arm pairs. In a round B's
  // edges of tick m - 1 (from t) come at t + 320 and, before the threshold,
  // at t + 614, so its second re-arm goes out near t + 630 and times out near
  // t + 1110, 120 cycles after A's stamp of tick m. Its empty record is of an
  // older tick and must leave measurement m waiting. B's tick arm of m waits
  // behind it, captures at t + 1496, before the threshold, and its re-arm
  // pairs at t + 1790. In the second form the re-arm goes out near t + 736,
  // after an edge at t + 720, and times out near t + 1216, so the late tick
  // arm itself can reach an edge past the threshold t + 1690. Its edge is
  // swept over the few cycles in which that holds. From tick m + 1 B's edges
  // are back at 290 and 770 cycles after each tick.
  task empty_other();
    real hz = tick_hz(960);
    real late_edges[5] = '{1691.5, 1694.5, 1697.5, 1700.5, 1703.5};
    bit ok;
    signal(0, hz);
    signal(1, 2.0 * hz);
    interval_pair(0, 1, 960, 4, hz, 700);
    start_named(4'b0011, ok);
    if (!ok) return;
    align_input(0, 0, 30);
    align_input(1, 0, 290);
    env.wait_results(0, 2, 200_000, "time interval before the rounds");

    // the short timeout only once the inputs are aligned, so no arm times out before the rounds
    env.settings[0].timeout = 480;
    env.settings[1].timeout = 480;
    start_named(4'b0011, ok);
    if (!ok) return;
    env.wait_results(0, env.results[0].size() + 2, 200_000, "time interval with TIMEOUT = 480");

    for (int round = 0; round < 9; round++) begin
      bit direct = round >= 4;
      longint unsigned tick;
      next_tick_after(0, 40, tick);
      env.wait_until_cycle(tick - 20);
      edge_train(1, direct ? 400.0 : 294.0, real'(tick) + 320.5);
      env.wait_until_cycle(tick + (direct ? 740 : 640));
      edge_train(1, 294.0, real'(tick) + (direct ? late_edges[round - 4] : 1496.5));
      env.wait_until_cycle(tick + 1_800);
      edge_train(1, 480.0, real'(tick) + 2_210.5);
      env.wait_cycles(3_000);
      env.note($sformatf("round %0d: tick %0d, empty other-tick records met by a waiting measurement %0d, paired after one %0d, by the late tick itself %0d",
                         round, tick, env.model.reached("ti_empty_other_waiting"),
                         env.model.reached("ti_empty_other_paired"), env.model.reached("ti_empty_other_late_tick")));
    end
    stop_channels(4'b0011);
    require("ti_empty_other_waiting", "an empty B record of an older tick while a measurement waited");
    require("ti_empty_other_paired", "that measurement paired afterwards");
    require("ti_empty_other_late_tick", "that measurement paired with B's late tick stamp");
    env.check(check_interval(0, "empty records of older ticks") >= 8, "time interval results compared");
  endtask

  // R7-3: A (channel 0) moves between partners 1 and 2 at its boundary T
  // while the old partner's re-arm of tick m - 1 is out. S = 480, A's edge
  // comes 30 cycles after each tick and B's 60 and 300 cycles after it, so
  // B's re-arm pairs and B is free at every tick. Each round moves A's
  // edge of tick m - 1 to T - 80 and its next one to T + 400, so A's switch
  // stamp reaches kt_seq about 410 cycles after the switch cycle. The old
  // partner has one edge at T - S + 10, which its tick arm takes ahead of A's
  // stamp, and its re-arm waits for its next edge. Variants, by the settings
  // of the epoch before the round:
  //   paired     H = 150, old partner's edge at T + 100, past the threshold T + 70
  //   before     H = 250, the same edge before the threshold T + 170
  //   empty      the old partner's TIMEOUT ends its re-arm near T + 100, edge at T + 240
  // The new partner's switch stamp comes at T + 200, or at T + 450 in the
  // before variant, and ends nothing before A's switch stamp. Where the old
  // partner is not seen, A's switch stamp replaces the measurement
  // uncounted, so a missed stamp shows as a lost interval or a lost
  // ambiguous count. The results cannot tell a missed empty record from a
  // seen one, because both leave the measurement uncounted, so
  // old_empty_calibration shows it by the new partner's calibration arms.
  localparam int OLD_PAIRED = 0;
  localparam int OLD_BEFORE = 1;
  localparam int OLD_EMPTY = 2;

  function string old_variant_name(int variant);
    case (variant)
      OLD_PAIRED: return "ti_old_partner_paired";
      OLD_BEFORE: return "ti_old_partner_before";
      default: return "ti_old_partner_empty";
    endcase
  endfunction

  // settings of A and its partner that make the next round meet `variant`
  function void old_partner_settings(int partner, int variant, real hz);
    interval_pair(0, partner, 480, 4, hz, variant == OLD_BEFORE ? 250 : 150);
    if (variant == OLD_EMPTY) env.settings[partner].timeout = 480 + 74;
    env.settings[3 - partner] = recip(3 - partner, 480, 4, hz);
  endfunction

  // a periodic input of `period` cycles with an edge at cycle `at`
  function void edge_train(int ch, real period, real at);
    signal(ch, 1.0e12 / (period * env.cfg.period_ps));
    restart_input(ch, at);
  endfunction

  task old_partner();
    real hz = tick_hz(480);
    int variants[9] = '{OLD_PAIRED, OLD_BEFORE, OLD_EMPTY, OLD_BEFORE, OLD_EMPTY, OLD_PAIRED, OLD_EMPTY,
                        OLD_PAIRED, OLD_BEFORE};
    int unsigned hits[3] = '{0, 0, 0};
    int b = 1;
    bit ok;
    signal(0, hz);
    signal(1, 2.0 * hz);
    signal(2, 2.0 * hz);
    old_partner_settings(b, variants[0], hz);
    start_named(4'b0111, ok);
    if (!ok) return;
    align_input(0, 0, 30);
    align_input(1, 0, 60);
    env.wait_results(0, 2, 200_000, "time interval before the moves");

    foreach (variants[round]) begin
      int variant = variants[round];
      int other = 3 - b;
      kt_ref_pkg::kt_ref_channel primary = env.model.channels[0];
      longint unsigned boundary;
      longint unsigned cycle;
      bit [3:0] code;
      int unsigned retries;
      int unsigned earlier = env.model.reached(old_variant_name(variant));
      int unsigned triggers;
      bit rearm_out;
      bit [31:0] old_epoch = primary.epoch;
      kt_ref_pkg::hist_t records[$];

      // A moves to `other` with the settings of the next round
      old_partner_settings(other, round + 1 < $size(variants) ? variants[round + 1] : OLD_PAIRED, hz);
      for (int ch = 0; ch < 3; ch++) env.set_channel(ch, env.settings[ch]);

      // steer the inputs from T - S - 20, then commit for boundary T
      do begin
        env.wait_cycles(1);
        boundary = primary.next_tick + (longint'(primary.active[kt_ref_pkg::S_GATE]) -
                                        longint'(primary.since_boundary) - 1) * 480;
      end while (primary.next_tick < env.sys.cycle || boundary < env.sys.cycle + 2 * 480 + 100);
      env.wait_cycles(boundary - 480 - 20 - env.sys.cycle);
      restart_input(0, real'(boundary) - 79.5);
      edge_train(b, variant == OLD_EMPTY ? 710.0 : 570.0, real'(boundary) - 469.5);
      edge_train(other, 480.0, real'(boundary) - 480.0 + (variant == OLD_BEFORE ? 450.5 : 200.5));
      commit_retry(4'b0111, 1'b0, ok, code, cycle, retries);
      env.check(ok, $sformatf("round %0d: commit accepted (code %0d)", round, code));
      if (!ok) return;
      env.wait_until_cycle(boundary);
      rearm_out = env.model.channels[b].rearm_out();
      env.wait_until_cycle(boundary + 2);
      env.check(primary.epoch != old_epoch, $sformatf("round %0d: A switched at its boundary in cycle %0d",
                                                       round, boundary));
      env.wait_cycles(1_000);
      signal(b, 2.0 * hz);
      signal(other, 2.0 * hz);
      align_input(0, 0, 30);
      align_input(other, 0, 60);

      // The old partner gets no trigger after the switch, so its only TRIG
      // record after it answers the re-arm that was out.
      env.wait_cycles(1_000);
      history(b, records);
      triggers = 0;
      foreach (records[i]) if (records[i].trig && records[i].cycle > boundary) triggers++;
      env.check(triggers == int'(rearm_out),
                $sformatf("round %0d: %0d TRIG records of the old partner %0d after A's switch in %0d, re-arm out %0d",
                          round, triggers, b, boundary, rearm_out));
      env.check(rearm_out, $sformatf("round %0d: the old partner's re-arm was out at A's switch", round));
      env.note($sformatf("round %0d: %s %0d -> %0d, switch at %0d", round, old_variant_name(variant), earlier,
                         env.model.reached(old_variant_name(variant)), boundary));
      if (env.model.reached(old_variant_name(variant)) > earlier) hits[variant]++;
      b = other;
    end
    env.wait_cycles(3_000);
    stop_channels(4'b0111);
    for (int variant = 0; variant < 3; variant++) begin
      env.note($sformatf("rounds of %s that reached it: %0d of 3", old_variant_name(variant), hits[variant]));
      env.check(hits[variant] > 0, $sformatf("reached: %s", old_variant_name(variant)));
    end
    env.check(check_interval(0, "old partner's answers") >= 20, "time interval results compared");
  endtask

  // R7-3 and R8-4, the new partner's records in the window. As in
  // old_partner, A moves between partners 1 and 2 at its boundary T, its
  // stamp of tick m - 1 comes at T - 80 and its switch stamp near T + 410.
  // H = 150, so the threshold is T + 70, and the old partner's re-arm
  // answers at T + 300, past it. The new partner's first edge after T is
  // at T + 80, past the threshold as well, so a design that let its records
  // end the measurement would count it ambiguous instead of pairing it.
  //   other  its own tick arm of T - S is still out and takes that edge
  //          (class other), and its late switch arm takes the next ones
  //          every 60 cycles (ahead, re-armed)
  //   ahead  its tick arm took an edge at T - 400, so its switch arm goes
  //          out in T and takes the edge at T + 80 (ahead, re-armed)
  function void new_partner_settings(int partner, real hz);
    interval_pair(0, partner, 480, 4, hz, 150);
    env.settings[3 - partner] = recip(3 - partner, 480, 4, hz);
  endfunction

  task new_partner();
    real hz = tick_hz(480);
    int unsigned ahead_rounds[2] = '{0, 0};
    int unsigned ignored_rounds = 0;
    int unsigned paired_rounds = 0;
    int unsigned compared;
    int b = 1;
    bit ok;
    signal(0, hz);
    signal(1, 2.0 * hz);
    signal(2, 2.0 * hz);
    new_partner_settings(b, hz);
    start_named(4'b0111, ok);
    if (!ok) return;
    align_input(0, 0, 30);
    align_input(1, 0, 60);
    env.wait_results(0, 2, 200_000, "time interval before the moves");

    for (int round = 0; round < 8; round++) begin
      bit ahead_only = round[0];
      int other = 3 - b;
      kt_ref_pkg::kt_ref_channel primary = env.model.channels[0];
      longint unsigned boundary;
      longint unsigned cycle;
      bit [3:0] code;
      int unsigned retries;
      int unsigned ahead_before = env.model.reached("ti_new_partner_ahead");
      int unsigned ignored_before = env.model.reached("ti_new_partner_ignored");
      int unsigned paired_before = env.model.reached("ti_old_partner_paired");
      bit [31:0] old_epoch = primary.epoch;

      new_partner_settings(other, hz);
      for (int ch = 0; ch < 3; ch++) env.set_channel(ch, env.settings[ch]);

      do begin
        env.wait_cycles(1);
        boundary = primary.next_tick + (longint'(primary.active[kt_ref_pkg::S_GATE]) -
                                        longint'(primary.since_boundary) - 1) * 480;
      end while (primary.next_tick < env.sys.cycle || boundary < env.sys.cycle + 2 * 480 + 100);
      env.wait_cycles(boundary - 480 - 20 - env.sys.cycle);
      restart_input(0, real'(boundary) - 79.5);
      edge_train(b, 770.0, real'(boundary) - 469.5);
      if (ahead_only) edge_train(other, 480.0, real'(boundary) - 399.5);
      else edge_train(other, 60.0, real'(boundary) + 80.5);
      commit_retry(4'b0111, 1'b0, ok, code, cycle, retries);
      env.check(ok, $sformatf("round %0d: commit accepted (code %0d)", round, code));
      if (!ok) return;
      env.wait_until_cycle(boundary + 2);
      env.check(primary.epoch != old_epoch, $sformatf("round %0d: A switched at its boundary in cycle %0d",
                                                       round, boundary));
      env.wait_cycles(1_000);
      signal(b, 2.0 * hz);
      signal(other, 2.0 * hz);
      align_input(0, 0, 30);
      align_input(other, 0, 60);
      env.wait_cycles(1_000);

      env.note($sformatf("round %0d (%s): switch at %0d, new partner %0d ahead %0d ignored %0d, old partner paired %0d",
                         round, ahead_only ? "ahead" : "other", boundary, other,
                         env.model.reached("ti_new_partner_ahead") - ahead_before,
                         env.model.reached("ti_new_partner_ignored") - ignored_before,
                         env.model.reached("ti_old_partner_paired") - paired_before));
      if (env.model.reached("ti_new_partner_ahead") > ahead_before) ahead_rounds[ahead_only]++;
      if (!ahead_only && env.model.reached("ti_new_partner_ignored") > ignored_before) ignored_rounds++;
      if (env.model.reached("ti_old_partner_paired") > paired_before) paired_rounds++;
      b = other;
    end
    env.wait_cycles(3_000);
    stop_channels(4'b0111);
    env.note($sformatf("rounds with the new partner's ahead records: %0d of 4 (other), %0d of 4 (ahead)",
                       ahead_rounds[0], ahead_rounds[1]));
    env.note($sformatf("rounds with its ignored records: %0d of 4, old partner paired after them: %0d of 8",
                       ignored_rounds, paired_rounds));
    env.check(ahead_rounds[0] >= 3 && ahead_rounds[1] >= 3, "reached: the new partner's ahead records in the window");
    env.check(ignored_rounds >= 3, "reached: the new partner's ignored records in the window");
    env.check(paired_rounds >= 6, "reached: the old partner's answer pairing after the new partner's records");
    compared = check_interval(0, "new partner's records");
    env.check(compared >= 12, $sformatf("%0d time interval results compared", compared));
  endtask

  // R7-3, the old partner's empty answer. A measurement ended by it leaves
  // no interval, and one that A's switch stamp replaces leaves none either,
  // but the end also raises cal_quiet of the new partner, which is A's
  // active partner from T. So a calibration run on the new partner takes
  // slots between that empty record and A's switch stamp only when the
  // record ended the measurement. TIMEOUT = 100 on both partners and H = 150.
  // The old partner has edges every 70 cycles from T - 440 to T - 90, all
  // before A's stamp at T - 80, so they are ahead and re-arm it, and its last
  // re-arm goes out near T - 75 and times out near T + 25, current by then.
  // The new partner's switch arm in T finds no edge and times out near
  // T + 100, after which it is free up to its next tick T + 480. Between
  // rounds B runs at 80 cycles a period.
  function void old_empty_settings(int partner, real hz);
    interval_pair(0, partner, 480, 4, hz, 150);
    env.settings[partner].timeout = 100;
    env.settings[3 - partner] = recip(3 - partner, 480, 4, hz, 100);
  endfunction

  task old_empty_calibration();
    localparam int unsigned ROUNDS = 30;
    real hz = tick_hz(480);
    int unsigned empty_rounds = 0;
    int unsigned window_rounds = 0;
    int b = 1;
    bit ok;
    signal(0, hz);
    signal(1, 6.0 * hz);
    signal(2, 6.0 * hz);
    old_empty_settings(b, hz);
    start_named(4'b0111, ok);
    if (!ok) return;
    align_input(0, 0, 30);
    align_input(1, 0, 60);
    align_input(2, 0, 60);
    env.wait_results(0, 2, 200_000, "time interval before the moves");
    background_calibration(12, 2_000, 400_000);

    for (int round = 0; round < ROUNDS; round++) begin
      int other = 3 - b;
      kt_ref_pkg::kt_ref_channel primary = env.model.channels[0];
      longint unsigned boundary;
      longint unsigned cycle;
      bit [3:0] code;
      int unsigned retries;
      int unsigned empty_before = env.model.reached("ti_old_partner_empty");
      int unsigned window_before = env.model.reached("cal_arm_partner_window");
      bit [31:0] old_epoch = primary.epoch;
      bit wanted;

      old_empty_settings(other, hz);
      for (int ch = 0; ch < 3; ch++) env.set_channel(ch, env.settings[ch]);

      do begin
        env.wait_cycles(1);
        boundary = primary.next_tick + (longint'(primary.active[kt_ref_pkg::S_GATE]) -
                                        longint'(primary.since_boundary) - 1) * 480;
      end while (primary.next_tick < env.sys.cycle || boundary < env.sys.cycle + 2 * 480 + 100);
      env.wait_cycles(boundary - 480 - 20 - env.sys.cycle);
      restart_input(0, real'(boundary) - 79.5);
      edge_train(b, 70.0, real'(boundary) - 439.5);
      pause_input(b, boundary - 85, boundary + 900);
      edge_train(other, 1_000.0, real'(boundary) - 399.5);
      commit_retry(4'b0111, 1'b0, ok, code, cycle, retries);
      env.check(ok, $sformatf("round %0d: commit accepted (code %0d)", round, code));
      if (!ok) return;
      env.wait_until_cycle(boundary + 2);
      env.check(primary.epoch != old_epoch, $sformatf("round %0d: A switched at its boundary in cycle %0d",
                                                       round, boundary));
      env.wait_until_cycle(boundary + 200);
      wanted = env.model.calib.want(other, env.sys.cycle);
      env.wait_cycles(800);
      signal(b, 6.0 * hz);
      signal(other, 6.0 * hz);
      align_input(0, 0, 30);
      align_input(other, 0, 60);
      env.wait_cycles(1_000);

      env.note($sformatf("round %0d: switch at %0d, old partner %0d empty %0d, new partner %0d wanted hits %0d, calibration arms in the window %0d",
                         round, boundary, b, env.model.reached("ti_old_partner_empty") - empty_before, other, wanted,
                         env.model.reached("cal_arm_partner_window") - window_before));
      if (env.model.reached("ti_old_partner_empty") > empty_before) empty_rounds++;
      if (env.model.reached("cal_arm_partner_window") > window_before) window_rounds++;
      b = other;
    end
    env.wait_cycles(3_000);
    stop_channels(4'b0111);
    env.note($sformatf("rounds with the old partner's empty answer: %0d of %0d, with calibration arms of the new partner after it: %0d",
                       empty_rounds, ROUNDS, window_rounds));
    env.check(empty_rounds >= ROUNDS - 2, "reached: the old partner's empty answer in the window");
    env.check(window_rounds >= 3, "reached: calibration arms of the new partner between that answer and A's switch stamp");
    env.check(check_interval(0, "old partner's empty answers") >= 20, "time interval results compared");
  endtask

  // R8-8 with the partner kept. C = 1 counts in gated totalize between the
  // tick captures of P = 0 (S = 960, G = 4), and a commit makes 0 and 1 a
  // time interval pair, A = 0 and B = 1, so C's active settings still name P
  // from its switch in T. P's edge of tick T - S comes at T - 10 + x, its
  // stamp reaches kt_seq near T + x, and C's switch arm in T takes C's edge at
  // T + 40, whose stamp reaches kt_seq near T + 51. For x from 1 to about 50
  // P's old-epoch stamp falls between C's switch and C's switch stamp and
  // must send no trigger. The rounds sweep x from -6 to 50, and a commit
  // back to gated totalize ends each round.
  function void total_layout(real hz);
    env.settings[0] = recip(0, 960, 4, hz);
    env.settings[0].partner = 2'd1;
    env.settings[1] = recip(1, 960, 4, tick_hz(48));
    env.settings[1].mode = MODE_TOTALIZE;
    env.settings[1].arm_source = 1'b1;
    env.settings[1].partner = 2'd0;
  endfunction

  task total_to_partner_b();
    real hz = tick_hz(960);
    int unsigned rounds_reached = 0;
    bit ok;
    signal(0, hz);
    signal(1, tick_hz(48));
    total_layout(hz);
    start_named(4'b0011, ok);
    if (!ok) return;
    align_input(0, 0, 300);
    env.wait_results(1, 3, 200_000, "gated totalize before the rounds");

    for (int round = 0; round < 8; round++) begin
      int x = -6 + 8 * round;
      kt_ref_pkg::kt_ref_channel partner = env.model.channels[0];
      longint unsigned boundary;
      longint unsigned cycle;
      bit [3:0] code;
      int unsigned retries;
      int unsigned earlier = env.model.reached("total_partner_kept_after_switch");
      bit [31:0] old_epoch = partner.epoch;

      interval_pair(0, 1, 960, 4, hz, 20);
      for (int ch = 0; ch < 2; ch++) env.set_channel(ch, env.settings[ch]);
      do begin
        env.wait_cycles(1);
        boundary = partner.next_tick + (longint'(partner.active[kt_ref_pkg::S_GATE]) -
                                        longint'(partner.since_boundary) - 1) * 960;
      end while (partner.next_tick < env.sys.cycle || boundary < env.sys.cycle + 2 * 960 + 100);
      env.wait_cycles(boundary - 960 - 20 - env.sys.cycle);
      edge_train(0, 960.0, real'(boundary) - 10.5 + real'(x));
      edge_train(1, 48.0, real'(boundary) - 439.5);
      commit_retry(4'b0011, 1'b0, ok, code, cycle, retries);
      env.check(ok, $sformatf("round %0d: commit into the pair accepted (code %0d)", round, code));
      if (!ok) return;
      env.wait_until_cycle(boundary + 2);
      env.check(partner.epoch != old_epoch, $sformatf("round %0d: P switched at its boundary in cycle %0d",
                                                       round, boundary));
      env.wait_cycles(1_500);
      env.note($sformatf("round %0d: x = %0d, switch at %0d, old-epoch stamps of P in C's window %0d",
                         round, x, boundary,
                         env.model.reached("total_partner_kept_after_switch") - earlier));
      if (env.model.reached("total_partner_kept_after_switch") > earlier) rounds_reached++;

      total_layout(hz);
      start_named(4'b0011, ok);
      if (!ok) return;
      signal(0, hz);
      signal(1, tick_hz(48));
      align_input(0, 0, 300);
      env.wait_results(1, env.results[1].size() + 3, 200_000, "gated totalize after the round");
    end
    env.wait_cycles(2_000);
    stop_channels(4'b0011);
    env.note($sformatf("rounds in which an old-epoch stamp of P reached kt_seq in C's window: %0d of 8",
                       rounds_reached));
    env.check(rounds_reached >= 6, "reached: P's old-epoch stamp between C's switch and its switch stamp, partner kept");
    env.check(check_total_partner(1, "counted channel made B of its partner") >= 8, "gated totalize results replayed");
    env.check(check_interval(0, "pair on the counted channel") >= 4, "time interval results compared");
  endtask

  // R5-1: B pauses over three ticks of A. S = 960, A's edge 30 cycles after
  // each tick and B at two edges per tick, 60 and 540 cycles after it, with
  // a holdoff of 100. While B runs, its tick capture is early and its re-arm
  // pairs. After the pause B's arm of the first silent tick captures an edge
  // of a later tick (class other, before the threshold), and the merged arm
  // of the later ticks goes out late and pairs, checked by its event count.
  // In a second phase A's edge comes 300 cycles after the tick, so B's tick
  // capture comes before A's stamp and is ahead.
  task b_pause();
    real a_hz = tick_hz(960);
    bit ok;
    longint unsigned tick;
    signal(0, a_hz);
    signal(1, 2.0 * a_hz);
    interval_pair(0, 1, 960, 4, a_hz, 100);
    start_named(4'b0011, ok);
    if (!ok) return;
    for (int phase = 0; phase < 2; phase++) begin
      align_input(0, 0, phase == 0 ? 30 : 300);
      align_input(1, 0, 60);
      env.wait_results(0, env.results[0].size() + 2, 200_000, "time interval before the pauses");
      for (int round = 0; round < 6; round++) begin
        longint unsigned ticks = round[0] ? 4 : 3;
        next_tick_after(0, 100, tick);
        pause_input(1, tick + 600, tick + ticks * 960 + 20);
        env.wait_cycles((ticks + 3) * 960);
      end
    end
    stop_channels(4'b0011);
    require("ti_b_merged", "a tick record of B two or more ticks of A after B's previous one");
    require("ti_late_paired", "a late tick stamp of B paired after its event count check");
    env.check(check_interval(0, "B pausing") >= 8, "time interval results compared");
  endtask

  // R5-1: commits that keep channel 0 in time interval and move its partner
  // between channels 1 and 2 while the old partner's re-arm is outstanding.
  // The old partner then runs reciprocal mode on its own schedule. Set up as
  // mode_interval_rearm_commit, with B slower than A so re-arms are long.
  task partner_move();
    real a_hz = 1.0e6 / 1.5;
    bit ok;
    int b = 1;
    signal(0, a_hz, 2.0e-6, 4.0);
    signal(1, 1.0e6 / 1.9, -3.0e-6, 4.0);
    signal(2, 1.0e6 / 1.8, 1.0e-6, 4.0);
    interval_pair(0, 1, 192, 5, a_hz, 0);
    env.settings[2] = recip(2, 192, 5, 1.0e6 / 1.8);
    start_named(4'b0111, ok);
    if (!ok) return;
    env.wait_results(0, 3, 200_000, "time interval before the moves");
    for (int round = 0; round < 12; round++) begin
      int other = 3 - b;
      env.settings[0].partner = 2'(other);
      env.settings[other].arm_source = 1'b1;
      env.settings[other].partner = 2'd0;
      env.settings[b].arm_source = 1'b0;
      env.settings[b].partner = 2'(b);
      wait_rearm_before_boundary(0, b, 50_000);
      start_named(4'b0111, ok);
      if (!ok) return;
      b = other;
      env.wait_results(0, env.results[0].size() + 2, 200_000, "time interval after a move");
    end
    env.wait_cycles(3_000);
    stop_channels(4'b0111);
    require("ti_partner_moved_rearm_out", "a switch of A that moved its partner while a re-arm was out");
    env.check(check_interval(0, "partner moves") >= 30, "time interval results compared");
  endtask

  // R5-2 and the open part of R4-3: B at 24 MHz falls silent and comes back
  // 3 cycles before A's threshold, so B's held arm captures just before it
  // and B's late tick arm, which waited behind that arm, captures two or
  // more edges on, past the threshold. The pairing must be checked by its
  // event count and left out as ambiguous. In the first form B stops before
  // A's tick, so its tick arm waits and the next ticks merge (R5-2). In the
  // second the holdoff is 500 and B stops 200 cycles after the tick, in the
  // middle of its re-arm chain, so a re-arm waits across A's next tick and
  // B's tick arm of that tick waits behind it (R4-3).
  task late_fast_b(bit behind_rearm);
    real a_hz = tick_hz(960);
    int unsigned holdoff = behind_rearm ? 500 : 100;
    bit ok;
    longint unsigned tick;
    signal(0, a_hz);
    signal(1, 24.0e6, 1.0e-6);
    interval_pair(0, 1, 960, 4, a_hz, holdoff);
    start_named(4'b0011, ok);
    if (!ok) return;
    align_input(0, 0, 30);
    env.wait_results(0, 2, 200_000, "time interval before the pauses");
    for (int round = 0; round < 8; round++) begin
      longint unsigned resume;
      next_tick_after(0, 200, tick);
      resume = tick + 960 + 30 + longint'(holdoff) - 3 + longint'(round[1:0]);
      if (behind_rearm) pause_input(1, tick + 200, resume);
      else pause_input(1, tick - 100, resume);
      env.wait_cycles(4 * 960);
    end
    stop_channels(4'b0011);
    if (behind_rearm)
      require("ti_late_skipped_behind_rearm", "a late tick stamp of B behind a re-arm paired with skipped edges");
    else
      require("ti_late_skipped_behind_tick", "a late tick stamp of B behind its tick arm paired with skipped edges");
    env.check(count_flag(0, 0, FLAG_AMBIGUOUS) >= 1, "a time interval result flagged ambiguous");
    env.check(check_interval(0, "B at 24 MHz after a pause") >= 8, "time interval results compared");
  endtask

  // R5-5: A's edge comes 400 cycles after its tick at S = 960 and B has an
  // edge every 96 cycles, so B's tick capture and the re-arms it asks for
  // all come before A's stamp of that tick. Each is ahead, TRIG records
  // included, and B is re-armed until A's stamp makes the chain current.
  task trig_ahead();
    real a_hz = tick_hz(960);
    bit ok;
    signal(0, a_hz);
    signal(1, 1.0e6, 2.0e-6, 4.0);
    interval_pair(0, 1, 960, 4, a_hz, 50);
    start_named(4'b0011, ok);
    if (!ok) return;
    align_input(0, 0, 400);
    env.wait_results(0, 6, 200_000, "time interval with B ahead");
    stop_channels(4'b0011);
    require("ti_ahead_trig", "a TRIG record of B of A's next tick");
    require("ti_ahead_tick", "a tick record of B of A's next tick");
    env.check(check_interval(0, "B ahead of A") >= 5, "time interval results compared");
  endtask

  // R5-3: a time interval pair (A = 2, B = 3) turned into reciprocal on 2 and
  // gate-by-partner totalize on 3 while B's re-arm is still to go out, set
  // up and steered as mode_interval_to_pulse. The re-arm answers after 3's
  // switch stamp with the old epoch, and totalize must neither take it as a
  // boundary nor as the answer to its first trigger. Channel 3's input runs
  // at 70 kHz from just after the switch tick, slower than the partner's
  // ticks, so the old re-arm answers while the first trigger of the new epoch
  // waits behind it.
  task interval_to_total();
    real a_hz = tick_hz(192);
    bit ok;
    int unsigned compared;
    signal(2, a_hz, 0.0, 4.0);
    signal(3, 1.0e6, -3.0e-6, 4.0);
    for (int round = 0; round < 8; round++) begin
      interval_pair(2, 3, 192, 5, a_hz, 0);
      start_named(4'b1100, ok);
      if (!ok) return;
      align_input(2, 2, 100);
      align_input(3, 2, 60);
      env.wait_results(2, env.results[2].size() + 2, 200_000, "time interval before the commit");
      env.settings[2] = recip(2, 960, 2, a_hz);
      env.settings[3] = recip(3, 960, 2, 1.0e6);
      env.settings[3].mode = MODE_TOTALIZE;
      env.settings[3].arm_source = 1'b1;
      env.settings[3].partner = 2'd2;
      commit_rearm_across_switch(2, 3, 4'b1100, ok, 70.0e3);
      if (!ok) return;
      env.wait_results(3, env.results[3].size() + 5, 200_000, "gated totalize after the pair");
      signal(3, 1.0e6, -3.0e-6, 4.0);
      env.wait_results(3, env.results[3].size() + 4, 200_000, "gated totalize at 1 MHz");
    end
    stop_channels(4'b1100);
    env.note($sformatf("%0d old-epoch TRIG stamps of channel 3 after its switch into gated totalize",
                       late_old_total(3)));
    env.check(late_old_total(3) > 0, "reached: an old-epoch TRIG stamp after the switch into gated totalize");
    compared = check_total_partner(3, "gated totalize after a pair");
    env.check(compared >= 8, $sformatf("%0d gated totalize results replayed", compared));
  endtask

  // old-epoch TRIG stamps of channel ch after a switch into gate-by-partner totalize
  function int unsigned late_old_total(int ch);
    kt_ref_pkg::hist_t records[$];
    bit [31:0] loaded = 0;
    int unsigned count = 0;
    history(ch, records);
    foreach (records[i]) begin
      kt_ch_settings used;
      if (!records[i].trig) begin
        loaded = records[i].epoch;
        continue;
      end
      used = env.settings_of(ch, loaded);
      if (records[i].kind == kt_ref_pkg::REC_KIND_STAMP && $signed(records[i].epoch - loaded) < 0 && used != null
          && used.mode == MODE_TOTALIZE && used.arm_source)
        count++;
    end
    return count;
  endfunction

  // R5-6: PAIRING refuses a time interval or ratio channel that names itself
  // and one whose enabled partner is not armed from it, and ratio with a
  // disabled partner, while time interval accepts one. The 10 s limit of
  // SPAN takes the own SAMPLE.
  task commit_rules_pairing();
    real a_hz = 1.0e6;
    bit ok;
    for (int ch = 0; ch < NUM_CH; ch++) signal(ch, a_hz + 0.1e6 * real'(ch), 1.0e-6, 3.0);
    foreach (env.settings[ch]) env.settings[ch] = recip(ch, 960, 4, a_hz);

    // A naming itself
    env.settings[0].mode = MODE_INTERVAL;
    env.settings[0].partner = 2'd0;
    refuse_expect(4'b0001, REFUSE_PAIRING, "time interval channel as its own partner");
    env.settings[0].mode = 3'd2;
    refuse_expect(4'b0001, REFUSE_PAIRING, "ratio channel as its own partner");

    // B on its own schedule, and B armed from another channel
    interval_pair(0, 1, 960, 4, a_hz, 0);
    env.settings[1].arm_source = 1'b0;
    refuse_expect(4'b0011, REFUSE_PAIRING, "time interval B on its own schedule");
    interval_pair(0, 1, 960, 4, a_hz, 0);
    env.settings[1].partner = 2'd2;
    env.settings[2] = recip(2, 960, 4, a_hz);
    refuse_expect(4'b0111, REFUSE_PAIRING, "time interval B armed from a third channel");
    env.settings[0].mode = 3'd2;
    env.settings[1].partner = 2'd0;
    env.settings[1].arm_source = 1'b0;
    refuse_expect(4'b0011, REFUSE_PAIRING, "ratio B on its own schedule");

    // a disabled B is accepted in time interval, not in ratio
    interval_pair(0, 1, 960, 4, a_hz, 0);
    env.settings[0].mode = 3'd2;
    env.settings[1] = disabled(env.settings[1]);
    refuse_expect(4'b0011, REFUSE_PAIRING, "ratio with a disabled B");
    env.settings[0].mode = MODE_INTERVAL;
    start_named(4'b0011, ok);
    env.check(ok, "time interval with a disabled B accepted");
    if (ok) env.wait_results(0, 2, 200_000, "time interval with B disabled");
    stop_channels(4'b0011);

    // SPAN's 10 s limit on a channel armed from its partner
    interval_pair(2, 3, 960, 4, a_hz, 0);
    env.settings[2].mode = 3'd0;
    env.settings[3].sample = 96_000_000;
    env.settings[3].gate = 10;
    env.settings[3].timeout = 500_000_000;
    env.settings[3].holdoff = 364_000_001;
    refuse_expect(4'b1100, REFUSE_SPAN, "SAMPLE + TIMEOUT + HOLDOFF above 10 s on a partner-armed channel");
    env.settings[3].holdoff = 364_000_000;
    start_named(4'b1100, ok);
    env.check(ok, "the same at exactly 10 s accepted");
    if (ok) env.wait_results(2, 2, 200_000, "partner-armed channel with a long own SAMPLE");
    stop_channels(4'b1100);
  endtask

  // R4-10: a stop of one channel and then its start, written again one
  // cycle after each ROOM refusal and its COMMIT_ERR read, on four channels
  // with 960-cycle gates. The model predicts every ROOM outcome from the
  // cycles that kt_fin took the jobs and gave the results, so a write refused
  // where the model accepts, or the reverse, fails. A write completes only
  // every 9 or so cycles, so the write that lands in the first cycle after a
  // return is counted but not required.
  task room_exact();
    bit accepted;
    bit [3:0] code;
    longint unsigned cycle;
    int unsigned retries;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, 2.0e6 + 0.37e6 * real'(ch), 1.0e-6 * real'(ch), 3.0);
      env.settings[ch] = recip(ch, 96, 10, 2.0e6 + 0.37e6 * real'(ch));
    end
    start_channels(4'b1111);
    env.wait_results(0, 2, 100_000, "channels running");
    for (int round = 0; round < 40; round++) begin
      int ch = int'(round[1:0]);
      bit [3:0] mask = 4'b0001 << ch;
      env.wait_cycles(uint64_t'($urandom_range(900, 50)));
      env.set_channel(ch, disabled(env.settings[ch]));
      commit_retry(mask, 1'b0, accepted, code, cycle, retries, 2000, 1);
      env.check(accepted, $sformatf("stop of channel %0d accepted (code %0d)", ch, code));
      env.wait_not_pending(mask, 5_000, "stop");
      env.wait_cycles(uint64_t'(round[2:0]));
      env.set_channel(ch, env.settings[ch]);

      commit_retry(mask, 1'b0, accepted, code, cycle, retries, 2000, 1);
      env.check(accepted, $sformatf("start of channel %0d accepted after %0d refusals (code %0d)", ch, retries,
                                    code));
      env.wait_not_pending(mask, 5_000, "start");
    end
    stop_channels(4'b1111);
    require("room_gate_out", "a commit refused with ROOM while a named channel's gate reservation was out");
    env.note($sformatf("commits accepted in the first cycle after the reservation came back: %0d",
                       env.model.reached("room_first_cycle")));
  endtask

  // R6-3: channel 0 turns from regression to reciprocal while channels 1 to 3
  // keep kt_lsq busy with regression. Its input pauses right after the switch
  // stamp, so the next tick times out near m + 117. That only marks gate 0
  // of the new epoch no-signal, and the gate closes at its boundary, 960
  // cycles after the switch, when the old epoch's last regression job (at
  // most m + 335) has entered kt_fin. Every result must leave in gate order
  // and match the model.
  task regression_to_recip();
    real hz[NUM_CH];
    int unsigned early = 0;
    int unsigned rounds = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      hz[ch] = ch == 0 ? 5.05e6 : 10.0e6 + 2.0e6 * real'(ch);
      signal(ch, hz[ch], 1.0e-6 * real'(ch), 3.0);
      env.settings[ch] = recip(ch, 96, 10, hz[ch]);
      env.settings[ch].mode = MODE_REGRESSION;
    end
    start_channels(4'b1111);
    env.wait_results(0, 2, 100_000, "regression running");

    for (int round = 0; round < 10; round++) begin
      bit [31:0] old_epoch;
      bit [31:0] new_epoch;
      longint unsigned boundary;
      longint unsigned old_out = 0;
      longint unsigned old_in = 0;
      bit [31:0] old_gate = 0;
      longint unsigned gate0_closed = 0;
      bit gate0_seen = 1'b0;
      int unsigned from = env.results[0].size();

      // Commit two ticks before a boundary m. Every input pauses over tick
      // m - 96, so that arm captures late near m and defers the boundary arm.
      // Each channel then brings two samples to kt_lsq within a few cycles,
      // and channel 0's closing sample waits behind up to seven others.
      do begin
        env.wait_cycles(1);
      end while (env.model.channels[0].since_boundary != env.settings[0].gate - 2 ||
                 env.model.channels[0].next_tick < env.sys.cycle + 40);
      boundary = env.model.channels[0].next_tick + 96;
      for (int ch = 0; ch < NUM_CH; ch++) pause_input(ch, boundary - 97, boundary - 6);
      old_epoch = env.model.channels[0].epoch;
      env.settings[0] = recip(0, 96, 10, hz[0], 16);
      env.set_channel(0, env.settings[0]);
      commit_ok_retry(4'b0001);
      while (env.model.channels[0].epoch == old_epoch && env.sys.cycle < boundary + 20) env.wait_cycles(1);
      if (env.model.channels[0].epoch == old_epoch) begin
        env.fail($sformatf("round %0d: channel 0 did not switch at the boundary in cycle %0d", round, boundary));
        break;
      end
      new_epoch = env.model.channels[0].epoch;

      // The deferred switch arm has TIMEOUT = 16 and takes the edge one
      // period (19 cycles) after the late one, so a pause from m + 40 is
      // past it and covers the arm of tick m + 96.
      pause_input(0, boundary + 40, boundary + 500);
      env.wait_cycles(4_000);

      // did gate 0 close before the old epoch's last result left kt_fin
      for (int i = 0; i < env.model.fin_out[0].size(); i++) begin
        if (env.model.fin_out[0][i].epoch != old_epoch) continue;
        old_out = env.model.fin_out[0][i].cycle;
        old_gate = env.model.fin_out[0][i].gate;
      end

      // the gate's own job, not the statistics job that follows it
      for (int i = 0; i < env.model.fin_in[0].size() && old_in == 0; i++)
        if (env.model.fin_in[0][i].epoch == old_epoch && env.model.fin_in[0][i].gate == old_gate)
          old_in = env.model.fin_in[0][i].cycle;
      for (int i = 0; i < env.model.channels[0].results.size(); i++) begin
        kt_ref_pkg::kt_ref_result expected = env.model.channels[0].results[i];
        if (expected.words[1] == new_epoch)
          env.note($sformatf("round %0d: expected %s", round, expected.describe()));
        if (expected.words[1] == new_epoch && expected.words[2] == 0 && !gate0_seen) begin
          gate0_seen = 1'b1;
          gate0_closed = expected.closed;
        end
      end
      env.check(gate0_seen && old_out != 0, $sformatf("round %0d: gate 0 of epoch %0d predicted, epoch %0d's last result out",
                                                      round, new_epoch, old_epoch));
      env.note($sformatf("round %0d: switch at %0d, gate 0 closed %0d, old regression job in %0d, result out %0d",
                         round, boundary, gate0_closed, old_in, old_out));
      if (gate0_seen && old_in != 0 && gate0_closed < old_in) early++;
      rounds++;

      // back to regression for the next round
      env.settings[0] = recip(0, 96, 10, hz[0]);
      env.settings[0].mode = MODE_REGRESSION;
      env.set_channel(0, env.settings[0]);
      commit_ok_retry(4'b0001);
      env.wait_not_pending(4'b0001, 5_000, "back to regression");
      env.wait_results(0, from + 4, 100_000, "regression after the round");
    end
    stop_channels(4'b1111);
    env.wait_cycles(3_000);

    // channel 0's results left kt_fin in the order in which their gates closed
    env.check(env.model.fin_out[0].size() == env.model.channels[0].results.size(),
              $sformatf("%0d results of channel 0 left kt_fin, the model closed %0d gates",
                        env.model.fin_out[0].size(), env.model.channels[0].results.size()));
    for (int i = 0; i < env.model.fin_out[0].size() && i < env.model.channels[0].results.size(); i++) begin
      kt_ref_pkg::fin_out_t out = env.model.fin_out[0][i];
      kt_ref_pkg::kt_ref_result expected = env.model.channels[0].results[i];
      env.check(out.epoch == expected.words[1] && out.gate == expected.words[2],
                $sformatf("result %0d out of kt_fin in cycle %0d is epoch %0d gate %0d, expected epoch %0d gate %0d",
                          i, out.cycle, out.epoch, out.gate, expected.words[1], expected.words[2]));
    end
    env.check(env.model.fin_out[0].size() >= 40, $sformatf("%0d results of channel 0 left kt_fin",
                                                           env.model.fin_out[0].size()));
    env.note($sformatf("rounds whose gate 0 closed before the old regression job entered kt_fin: %0d of %0d", early,
                       rounds));
    env.check(rounds == 10 && early == 0,
              $sformatf("gate 0 of the new epoch closed after the old epoch's regression job entered kt_fin in %0d of %0d rounds",
                        rounds - early, rounds));
  endtask
endclass

class kt_test_list_ti;
  static function kt_test create(string name, kt_env env);
    case (name)
      "mode_interval_b_pause", "mode_interval_partner_move", "mode_interval_late_fast_b",
      "mode_interval_rearm_late_tick", "mode_interval_trig_ahead", "mode_interval_to_total",
      "commit_rules_pairing", "mode_room_exact", "mode_regression_to_recip", "mode_interval_old_partner",
      "mode_interval_empty_other", "mode_ratio_fast_b_stream", "mode_pulse_stop_trigger", "mode_interval_new_partner",
      "mode_interval_old_empty_cal", "mode_total_to_partner_b": begin
        kt_test_ti test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
