// Settings drawn for the random commits
class tb_settings_item;
  rand bit          fall;
  rand bit          short_sample;
  rand int unsigned sample;
  rand int unsigned gate;
  rand int unsigned timeout;
  rand int unsigned signal;
  bit               enable;

  constraint c_sample {
    short_sample -> sample inside {[96 : 300]};
    !short_sample -> sample inside {[301 : 1500]};
  }
  constraint c_gate {gate inside {[1 : 12]};}
  constraint c_timeout {timeout inside {[16 : 3000]};}
  constraint c_signal {signal inside {[0 : 3]};}

  // S * G must reach 960 cycles, as commit validation requires
  function void post_randomize();
    if (sample * gate < 960) gate = (960 + sample - 1) / sample;
    enable = $urandom_range(3, 0) != 0;
  endfunction
endclass

// Directed cases with expectations worked out by hand, then random commits
class tb_program;
  tb_env       env;
  longint      latency;
  int unsigned epoch;
  bit          expect_window;
  bit          expect_rearm;
  bit          expect_wrap;
  int unsigned directed_joins;

  function new(tb_env env, bit expect_window, bit expect_rearm, bit expect_wrap);
    this.env           = env;
    this.latency       = env.latency;
    this.expect_window = expect_window;
    this.expect_rearm  = expect_rearm;
    this.expect_wrap   = expect_wrap;
    epoch              = 0;
  endfunction

  function void expect_that(bit ok, string what);
    env.tally.check(ok, $sformatf("cycle %0d: %s", env.now(), what));
  endfunction

  function longint later(longint a, longint b);
    return a > b ? a : b;
  endfunction

  // first cycle at or after 'from' on a schedule that ticks every 'period' from 'origin'
  function longint next_on(longint origin, longint period, longint from);
    if (from <= origin) return origin;
    return origin + ((from - origin + period - 1) / period) * period;
  endfunction

  task wait_idle(int unsigned channel);
    longint limit;
    limit = env.now() + 20000;
    while ((env.pending[channel] || env.plan_w.size() != 0) && env.now() < limit) begin
      env.wait_cycles(1);
    end
    expect_that(!env.pending[channel], $sformatf("channel %0d commit never completed", channel));
  endtask

  // Commit in the first cycle after reset with settings written during reset: channels
  // 0 to 2 start at w + 2, channel 3 stays off, and no arm goes out in the window.
  task start_after_reset(ref longint first_tick);
    longint  release_cycle;
    longint  w;
    longint  first;
    kt_tag_t tag;

    env.set_shadow(0, make_cfg(0, 1, 96, 10, 2000, 0));
    env.set_shadow(1, make_cfg(1, 1, 200, 5, 2000, 0));
    env.set_shadow(2, make_cfg(2, 1, 480, 2, 40, 1));
    env.set_shadow(3, make_cfg(3, 0, 960, 1, 6000, 0));
    env.set_signal(0, SIGNAL_FAST, 96);
    env.set_signal(1, SIGNAL_FAST, 200);
    env.set_signal(2, SIGNAL_DEAD, 480);
    env.set_signal(3, SIGNAL_FAST, 960);
    env.wait_release();
    release_cycle = env.release_cycle;
    epoch         = 1;

    w = release_cycle;
    env.commit_at(w, 4'b1111);
    env.wait_until(w + 60 + latency);

    first      = later(w + 3, release_cycle + latency + 1);
    first_tick = w + 3;
    for (int c = 0; c < NUM_CH; c++) begin
      expect_that(env.first_switch(c, release_cycle) == w + 2,
                  $sformatf("channel %0d switch after the first-cycle commit", c));
      tag = env.token_tag(c, w + 2);
      expect_that(tag.kind == TAG_SWITCH && tag.epoch == epoch && tag.epoch_switch &&
                  tag.stop == (c == 3), $sformatf("channel %0d token %s", c, tag_text(tag)));
    end
    for (int c = 0; c < 3; c++) begin
      expect_that(env.first_arm(c, release_cycle) == first,
                  $sformatf("channel %0d first arm in %0d, expected %0d", c,
                            env.first_arm(c, release_cycle), first));
      tag = env.arm_tag(c, first);
      expect_that(tag.kind == TAG_MEAS && tag.boundary && tag.gate == 0 && tag.epoch == epoch &&
                  !tag.epoch_switch, $sformatf("channel %0d first arm tag %s", c,
                                               tag_text(tag)));
    end
    expect_that(env.first_arm(3, release_cycle) == NEVER, "channel 3 armed while off");

    // the dead channel is disarmed TIMEOUT cycles after its arm
    expect_that(env.first_disarm(2, release_cycle) == first + 40,
                $sformatf("channel 2 timeout disarm in %0d, expected %0d",
                          env.first_disarm(2, release_cycle), first + 40));
  endtask

  task directed();
    longint  first_tick;
    longint  w;
    longint  w_other;
    longint  boundary;
    longint  switch_cycle;
    longint  tick;
    longint  tick_other;
    longint  start;
    longint  arm_first;
    longint  arm_second;
    kt_tag_t tag;
    int      arms_checked;

    start_after_reset(first_tick);

    // A boundary in w + 1 is passed over and the switch takes the next one.
    boundary = first_tick + 2 * 960;
    env.set_shadow(0, make_cfg(0, 1, 150, 7, 2000, 0));
    env.commit_at(boundary - 1, 4'b0001);
    epoch++;
    switch_cycle = boundary + 960;
    env.wait_until(switch_cycle + 200);
    expect_that(env.first_switch(0, boundary - 1) == switch_cycle,
                $sformatf("channel 0 switch in %0d, expected %0d",
                          env.first_switch(0, boundary - 1), switch_cycle));
    expect_that(env.first_arm(0, switch_cycle) == switch_cycle, "switch arm not at the tick");
    tag = env.arm_tag(0, switch_cycle);
    expect_that(tag.boundary && tag.epoch_switch && tag.gate == 0 && tag.epoch == epoch,
                $sformatf("switch arm tag %s", tag_text(tag)));
    expect_that(env.first_arm(0, switch_cycle + 1) == switch_cycle + 150,
                "first tick of the new schedule");
    tag = env.arm_tag(0, switch_cycle + 150);
    expect_that(!tag.boundary && !tag.epoch_switch && tag.gate == 0 && tag.epoch == epoch,
                $sformatf("arm after the switch %s", tag_text(tag)));

    // A boundary in w + 2 takes the switch; the edge changes with it.
    wait_idle(0);
    boundary = switch_cycle + 150 * 7;
    env.set_shadow(0, make_cfg(0, 1, 96, 10, 2000, 1));
    env.commit_at(boundary - 2, 4'b0001);
    epoch++;
    env.wait_until(boundary + 40);
    expect_that(env.first_switch(0, boundary - 2) == boundary, "switch at w + 2");
    tag = env.arm_tag(0, boundary);
    expect_that(env.first_arm(0, boundary) == boundary && env.arm_fall(0, boundary) &&
                tag.fall_edge && tag.epoch_switch && tag.epoch == epoch,
                $sformatf("switch arm at w + 2 with the new edge %s", tag_text(tag)));

    // A late response defers the next tick's arm to three cycles before a tick, so the
    // arm for that tick waits for the four-cycle rule (or, with a latency above 0, for
    // the response).
    tick = next_on(boundary, 96, env.now() + 1);
    env.macro[0].forced_gap.push_back(186 - latency);
    env.macro[0].forced_gap.push_back(0);
    env.wait_until(tick + 300);
    expect_that(env.first_arm(0, tick) == tick, "channel 0 arm before the late response");
    expect_that(env.first_arm(0, tick + 1) == tick + 189, "deferred arm after the response");
    expect_that(env.first_arm(0, tick + 190) == tick + 189 + later(4, 3 + latency),
                $sformatf("arm after the deferred one in %0d, expected %0d",
                          env.first_arm(0, tick + 190), tick + 189 + later(4, 3 + latency)));

    // Stop channel 2 while its arm waits for an edge that never comes.
    tick = next_on(first_tick, 480, env.now() + 4);
    w    = tick + 8;
    env.set_shadow(2, make_cfg(2, 0, 480, 2, 40, 1));
    env.commit_at(w, 4'b0100);
    epoch++;
    // Stop channel 1 between two ticks, with no arm outstanding.
    tick_other = next_on(first_tick, 200, w + 4);
    w_other    = tick_other + 98;
    env.set_shadow(1, make_cfg(1, 0, 200, 5, 2000, 0));
    env.commit_at(w_other, 4'b0010);
    epoch++;
    env.wait_until(w_other + 100);
    expect_that(env.first_arm(2, tick) == tick, "channel 2 arm before its stop");
    expect_that(env.first_switch(2, w) == w + 2, "channel 2 stop in w + 2");
    expect_that(env.first_disarm(2, tick) == w + 2, "channel 2 stop disarm in w + 2");
    expect_that(env.first_disarm(2, w + 3) == NEVER, "channel 2 disarmed twice");
    tag = env.token_tag(2, w + 2);
    expect_that(tag.kind == TAG_SWITCH && tag.stop && tag.epoch == epoch - 1,
                $sformatf("channel 2 stop token %s", tag_text(tag)));
    expect_that(env.first_switch(1, w_other) == w_other + 2, "channel 1 stop in w + 2");
    expect_that(env.first_disarm(1, 0) == NEVER, "channel 1 disarmed with nothing outstanding");
    tag = env.token_tag(1, w_other + 2);
    expect_that(tag.kind == TAG_SWITCH && tag.stop && tag.epoch == epoch,
                $sformatf("channel 1 stop token %s", tag_text(tag)));
    expect_that(env.first_arm(1, w_other + 2) == NEVER && env.first_arm(2, w + 2) == NEVER,
                "arm after a stop");

    // Slow inputs: ticks merge, and with G = 1 several boundaries merge into one arm.
    wait_idle(1);
    wait_idle(2);
    env.set_shadow(1, make_cfg(1, 1, 96, 10, 1000, 0));
    env.set_shadow(3, make_cfg(3, 1, 960, 1, 6000, 0));
    env.set_signal(1, SIGNAL_SLOW, 300);
    env.set_signal(3, SIGNAL_SLOW, 2500);
    w = env.now() + 2;
    env.commit_at(w, 4'b1010);
    epoch++;
    start = w + 3;
    env.wait_until(w + 30000);
    arms_checked = 0;
    for (int i = 0; i < env.arm_log[3].size(); i++) begin
      if (env.arm_log[3][i] >= start) begin
        tag = env.arm_tag_log[3][i];
        arms_checked++;
        expect_that(tag.boundary && longint'(tag.gate) == (env.arm_log[3][i] - start) / 960,
                    $sformatf("channel 3 arm in %0d carries %s", env.arm_log[3][i],
                              tag_text(tag)));
      end
    end
    expect_that(arms_checked > 5, "channel 3 made too few arms");

    // Timeout edge: a response in a + TIMEOUT - 1 prevents the disarm, one in a + TIMEOUT
    // races with it and is returned.
    env.set_shadow(2, make_cfg(2, 1, 480, 2, 40, 0));
    env.set_signal(2, SIGNAL_FAST, 480);
    env.macro[2].forced_gap.push_back(40 - 2 - latency);
    env.macro[2].forced_gap.push_back(40 - 1 - latency);
    w = env.now() + 2;
    env.commit_at(w, 4'b0100);
    epoch++;
    arm_first  = w + 3;
    arm_second = w + 3 + 480;
    env.wait_until(arm_second + 100);
    expect_that(env.first_arm(2, w) == arm_first && env.first_arm(2, arm_first + 1) == arm_second,
                "channel 2 arms around the timeout edge");
    expect_that(env.first_disarm(2, arm_first) == arm_second + 40,
                $sformatf("channel 2 disarm in %0d, expected only %0d",
                          env.first_disarm(2, arm_first), arm_second + 40));

    // A stop right after a timeout disarm, and a timeout right after a stop disarm, while
    // the empty response is still on its way: each arm is disarmed once.
    wait_idle(2);
    env.set_signal(2, SIGNAL_DEAD, 480);
    tick = next_on(arm_first, 480, env.now() + 1);
    env.set_shadow(2, make_cfg(2, 0, 480, 2, 40, 0));
    env.commit_at(tick + 39, 4'b0100);
    epoch++;
    env.wait_until(tick + 100);
    expect_that(env.first_arm(2, tick) == tick, "channel 2 arm before the timeout");
    expect_that(env.first_disarm(2, tick) == tick + 40, "timeout disarm before the stop");
    expect_that(env.first_switch(2, tick) == tick + 41, "stop right after the timeout");
    expect_that(env.first_disarm(2, tick + 41) == NEVER, "stop disarmed a disarmed arm");

    wait_idle(2);
    env.set_shadow(2, make_cfg(2, 1, 480, 2, 40, 0));
    w = env.now() + 2;
    env.commit_at(w, 4'b0100);
    epoch++;
    tick = w + 3;
    wait_idle(2);
    env.set_shadow(2, make_cfg(2, 0, 480, 2, 40, 0));
    env.commit_at(tick + 37, 4'b0100);
    epoch++;
    env.wait_until(tick + 100);
    expect_that(env.first_arm(2, tick) == tick, "channel 2 arm before the stop");
    expect_that(env.first_disarm(2, tick) == tick + 39, "stop disarm before the timeout");
    expect_that(env.first_disarm(2, tick + 40) == NEVER, "timeout disarmed a disarmed arm");

    // Reset with arms outstanding, then a commit in the first cycle after it.
    env.set_signal(2, SIGNAL_DEAD, 480);
    env.wait_cycles(1500);
    env.request_reset(longint'($urandom_range(6, 2)));
    env.wait_cycles(1);
    start_after_reset(first_tick);
  endtask


  function int count_in(longint log[$], longint from, longint upto);
    int n;
    n = 0;
    foreach (log[i]) if (log[i] >= from && log[i] <= upto) n++;
    return n;
  endfunction

  task wait_all_idle();
    for (int c = 0; c < NUM_CH; c++) wait_idle(c);
  endtask

  // Four channels at S = 96 while each in turn asks for calibration arms: every tick still
  // arms in its own cycle, and calibration arms go only to the channel that asks.
  task cal_four_at_96();
    longint  w;
    longint  start;
    longint  finish;
    longint  on_at[NUM_CH];
    longint  off_at[NUM_CH];
    longint  tick;
    kt_tag_t tag;
    int      late;

    wait_all_idle();
    for (int c = 0; c < NUM_CH; c++) env.set_shadow(c, make_cfg(c, 0, 96, 10, 2000, 0));
    w = env.now() + 2;
    env.commit_at(w, 4'b1111);
    epoch++;
    wait_all_idle();
    for (int c = 0; c < NUM_CH; c++) begin
      env.set_shadow(c, make_cfg(c, 1, 96, 10, 2000, c[0], c[1]));
      env.set_signal(c, SIGNAL_FAST, 96);
    end
    w = env.now() + 2;
    env.commit_at(w, 4'b1111);
    epoch++;
    start = w + 3;
    env.wait_until(start + 200);
    for (int c = 0; c < NUM_CH; c++) begin
      on_at[c] = env.now();
      env.cal_want[c] = 1;
      env.wait_cycles(1000);
      env.cal_want[c] = 0;
      off_at[c] = env.now();
    end
    finish = env.now();

    late = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (tick = start; tick <= finish; tick += 96) begin
        tag = env.arm_tag(c, tick);
        if (env.first_arm(c, tick) != tick || tag.kind != TAG_MEAS) late++;
      end
      expect_that(count_in(env.cal_log[c], on_at[c], off_at[c] + 1) >= 40,
                  $sformatf("channel %0d made only %0d calibration arms in 1000 cycles", c,
                            count_in(env.cal_log[c], on_at[c], off_at[c] + 1)));
      expect_that(count_in(env.cal_log[c], start, finish) ==
                  count_in(env.cal_log[c], on_at[c], off_at[c] + 1),
                  $sformatf("channel %0d calibrated while it did not ask", c));
      tag = env.arm_tag(c, start + 96);
      expect_that(tag.stream == c[1] && tag.fall_edge == c[0],
                  $sformatf("channel %0d stream bit or edge in %s", c, tag_text(tag)));
    end
    expect_that(late == 0, $sformatf("%0d ticks did not arm in their own cycle", late));
  endtask

  // A channel that is never idle still calibrates: after a deferred tick one calibration arm
  // goes first, and the late arm follows exactly FE_LATENCY + 4 cycles after it.
  task cal_never_idle();
    longint  from;
    longint  upto;
    longint  f;
    longint  last_meas;
    int      checked;
    bit      deferred;
    kt_tag_t tag;

    env.set_signal(0, SIGNAL_SLOW, 200);
    env.wait_cycles(400);
    from = env.now();
    env.cal_want[0] = 1;
    env.wait_cycles(4000);
    env.cal_want[0] = 0;
    upto = env.now();
    env.set_signal(0, SIGNAL_FAST, 96);
    env.wait_cycles(800);

    checked = 0;
    foreach (env.cal_log[0][j]) begin
      f = env.cal_log[0][j];
      if (f < from || f > upto) continue;
      last_meas = meas_before(0, f);
      deferred = 0;
      foreach (env.tick_log[0][k]) begin
        if (env.tick_log[0][k] > last_meas && env.tick_log[0][k] <= f) deferred = 1;
      end
      if (!deferred) continue;
      checked++;
      tag = env.arm_tag(0, f + latency + 4);
      expect_that(env.first_arm(0, f + 1) == f + latency + 4 && tag.kind == TAG_MEAS,
                  $sformatf("late arm after the calibration arm in %0d came in %0d", f,
                            env.first_arm(0, f + 1)));
    end
    expect_that(checked >= 5, $sformatf("only %0d calibration arms after deferred ticks",
                                        checked));
  endtask

  // cycle of the last measurement arm before a given cycle
  function longint meas_before(int unsigned channel, longint limit_cycle);
    longint found;
    found = -NEVER;
    foreach (env.arm_log[channel][i]) begin
      if (env.arm_log[channel][i] < limit_cycle && env.arm_tag_log[channel][i].kind == TAG_MEAS) begin
        found = env.arm_log[channel][i];
      end
    end
    return found;
  endfunction

  // A stop while a calibration arm is outstanding: cal_abort in the stop cycle, no second
  // disarm, and the commit completes.
  task cal_stop_outstanding();
    longint  a;
    longint  from;
    longint  limit;
    kt_tag_t tag;

    from = env.now();
    env.cal_want[1] = 1;
    limit = from + 2000;
    while (env.first_cal(1, from) == NEVER && env.now() < limit) env.wait_cycles(1);
    a = env.first_cal(1, from);
    expect_that(a == env.now(), "no calibration arm on channel 1 to stop");
    env.set_shadow(1, make_cfg(1, 0, 96, 10, 2000, 0));
    env.commit_at(a, 4'b0010);
    epoch++;
    env.wait_cycles(40);
    env.cal_want[1] = 0;
    expect_that(env.first_switch(1, a) == a + 2, "stop not in w + 2");
    expect_that(env.first_abort(1, from) == a + 2,
                $sformatf("cal_abort in %0d, expected %0d", env.first_abort(1, from), a + 2));
    expect_that(env.first_disarm(1, a) == a + 1 && env.first_disarm(1, a + 2) > a + 2,
                "calibration arm disarmed other than once in the cycle after it");
    tag = env.token_tag(1, a + 2);
    expect_that(tag.kind == TAG_SWITCH && tag.stop && tag.epoch == epoch,
                $sformatf("stop token %s", tag_text(tag)));
    wait_idle(1);
  endtask

  // A stopped channel calibrates, and a start that reaches it after a calibration arm has its
  // first tick deferred to the end of that arm's span.
  task cal_start_deferred();
    longint  a;
    longint  from;
    longint  limit;
    kt_tag_t tag;

    wait_idle(3);
    env.set_shadow(3, make_cfg(3, 0, 96, 10, 2000, 0));
    env.commit_at(env.now() + 2, 4'b1000);
    epoch++;
    wait_idle(3);
    from = env.now();
    env.cal_want[3] = 1;
    limit = from + 2000;
    while (env.first_cal(3, from) == NEVER && env.now() < limit) env.wait_cycles(1);
    a = env.first_cal(3, from);
    expect_that(a == env.now(), "no calibration arm on stopped channel 3");
    env.set_shadow(3, make_cfg(3, 1, 96, 10, 2000, 0));
    env.set_signal(3, SIGNAL_FAST, 96);
    env.commit_at(a, 4'b1000);
    epoch++;
    env.cal_want[3] = 0;
    env.wait_cycles(40);
    expect_that(env.first_switch(3, a) == a + 2, "start not in w + 2");
    tag = env.arm_tag(3, a + 4 + latency);
    expect_that(env.first_arm(3, a + 1) == a + 4 + latency && tag.kind == TAG_MEAS &&
                tag.boundary && tag.gate == 0 && tag.epoch == epoch,
                $sformatf("first arm after the start in %0d, expected %0d, tag %s",
                          env.first_arm(3, a + 1), a + 4 + latency, tag_text(tag)));
    env.set_shadow(3, make_cfg(3, 0, 96, 10, 2000, 0));
    env.commit_at(env.now() + 2, 4'b1000);
    epoch++;
    wait_idle(3);
  endtask

  // Triggered arms take their tag from the trigger, go out as soon as the channel is free,
  // and go ahead of a deferred tick.
  task trigger_cases();
    longint  tick;
    longint  t;
    kt_tag_t trig;
    kt_tag_t tag;

    wait_all_idle();
    env.set_shadow(2, make_cfg(2, 1, 480, 2, 2000, 0));
    env.set_signal(2, SIGNAL_FAST, 480);
    env.commit_at(env.now() + 2, 4'b0100);
    epoch++;
    wait_idle(2);
    env.wait_cycles(600);

    // a free channel arms in the cycle after the trigger
    tick = env.first_arm(2, env.now() - 480);
    t    = tick + 200;
    env.wait_until(t - 1);
    trig           = '0;
    trig.kind      = TAG_TRIG;
    trig.epoch     = epoch - 3;
    trig.gate      = 32'h0001_0203;
    trig.fall_edge = 1;
    trig.stream    = 1;
    env.trigger(2, trig);
    env.wait_cycles(10);
    tag = env.arm_tag(2, t + 1);
    expect_that(env.first_arm(2, t) == t + 1 && env.arm_fall(2, t + 1),
                $sformatf("triggered arm in %0d, expected %0d", env.first_arm(2, t), t + 1));
    expect_that(tag == trig, $sformatf("triggered arm tag %s, expected %s", tag_text(tag),
                                       tag_text(trig)));

    // a trigger while the tick's arm is outstanding waits for the response, and goes ahead
    // of the next tick, which is deferred behind it
    tick = next_on(tick, 480, env.now() + 2);
    env.macro[2].forced_gap.push_back(480 - 3 - latency);
    env.wait_until(tick + 5);
    trig.gate      = 32'h0004_0506;
    trig.fall_edge = 0;
    env.trigger(2, trig);
    env.wait_until(tick + 600);
    tag = env.arm_tag(2, env.first_arm(2, tick + 1));
    expect_that(tag == trig, $sformatf("trigger after the late response %s, expected %s",
                                       tag_text(tag), tag_text(trig)));
    expect_that(env.first_arm(2, tick + 1) < tick + 480 + 5 &&
                env.first_arm(2, env.first_arm(2, tick + 1) + 1) > tick + 480,
                "deferred tick did not follow the triggered arm");
  endtask

  // Pairs formed and broken by commits
  task pair_cases();
    longint  w;
    longint  x;
    longint  leader_switch;
    kt_tag_t tag;
    kt_ch_cfg_t cfg;
    int      misses;

    wait_all_idle();
    for (int c = 0; c < NUM_CH; c++) env.set_signal(c, SIGNAL_FAST, 96);
    env.set_shadow(0, make_cfg(0, 1, 96, 10, 2000, 0));
    env.set_shadow(1, make_cfg(1, 1, 200, 5, 2000, 0));
    env.set_shadow(2, make_cfg(2, 0, 480, 2, 2000, 0));
    env.set_shadow(3, make_cfg(3, 0, 96, 10, 2000, 0));
    env.commit_at(env.now() + 2, 4'b1111);
    epoch++;
    wait_all_idle();
    env.wait_cycles(700);

    // form a pair of two running channels on separate schedules: channel 1 joins channel 0
    // at channel 0's switching boundary
    env.set_shadow(0, make_cfg(0, 1, 120, 8, 2000, 0));
    cfg            = make_cfg(1, 1, 200, 5, 2000, 1);
    cfg.arm_source = ARM_PARTNER;
    cfg.partner    = 0;
    cfg.mode       = MODE_RATIO;
    env.set_shadow(1, cfg);
    w = env.now() + 2;
    env.commit_at(w, 4'b0011);
    epoch++;
    wait_idle(0);
    wait_idle(1);
    x = env.first_switch(0, w);
    expect_that(env.first_switch(1, w) == x,
                $sformatf("channel 1 joined in %0d, channel 0 switched in %0d",
                          env.first_switch(1, w), x));
    tag = env.arm_tag(1, env.first_arm(1, x));
    expect_that(tag.boundary && tag.epoch_switch && tag.gate == 0 && tag.epoch == epoch &&
                tag.fall_edge, $sformatf("channel 1 join arm %s", tag_text(tag)));
    env.wait_until(x + 120 * 20);
    misses = 0;
    for (int j = 1; j < 20; j++) begin
      tag = env.arm_tag(1, x + 120 * j);
      if (env.first_arm(1, x + 120 * j) != x + 120 * j ||
          tag.boundary != (j % 8 == 0) || tag.gate != j / 8) misses++;
    end
    expect_that(misses == 0, $sformatf("channel 1 missed %0d of channel 0's ticks", misses));

    // a stopped channel joins a running one, at its switching boundary
    cfg            = make_cfg(2, 1, 480, 2, 2000, 0);
    cfg.arm_source = ARM_PARTNER;
    cfg.partner    = 0;
    env.set_shadow(2, cfg);
    env.set_shadow(0, make_cfg(0, 1, 120, 8, 2000, 0));
    w = env.now() + 2;
    env.commit_at(w, 4'b0101);
    epoch++;
    wait_idle(0);
    wait_idle(2);
    x = env.first_switch(0, w);
    expect_that(env.first_switch(2, w) == x && env.token_tag(2, w + 2).kind != TAG_SWITCH,
                "stopped channel 2 did not join at channel 0's boundary without a token");

    // Break the pairs under load: channel 0 stops, channels 1 and 2 go back to their own
    // schedules in the stop cycle. Their switch arms carry the boundary flag only when the stop
    // cycle is one of channel 0's boundary ticks, 960 cycles apart from its switch.
    leader_switch = x;
    env.set_shadow(0, make_cfg(0, 0, 120, 8, 2000, 0));
    env.set_shadow(1, make_cfg(1, 1, 300, 4, 2000, 0));
    env.set_shadow(2, make_cfg(2, 1, 250, 4, 2000, 0));
    w = env.now() + 2;
    env.commit_at(w, 4'b0111);
    epoch++;
    env.wait_until(w + 1000);
    expect_that(env.first_switch(0, w) == w + 2, "channel 0 stop not in w + 2");
    for (int c = 1; c < 3; c++) begin
      x = env.first_arm(c, w + 2);
      tag = env.arm_tag(c, x);
      expect_that(env.first_switch(c, w) == w + 2 &&
                  tag.boundary == ((w + 2 - leader_switch) % 960 == 0) && tag.epoch_switch &&
                  tag.gate == 0, $sformatf("channel %0d after its partner stopped: switch %0d arm %0d %s",
                                           c, env.first_switch(c, w), x, tag_text(tag)));
      expect_that(env.first_arm(c, w + 3 + latency + 20) == w + 2 + (c == 1 ? 300 : 250),
                  $sformatf("channel %0d own schedule after the break", c));
    end

    // a stopped channel starts and a running one joins it on its first tick, w + 3
    wait_all_idle();
    env.set_shadow(0, make_cfg(0, 1, 96, 10, 2000, 0));
    cfg            = make_cfg(1, 1, 300, 4, 2000, 0);
    cfg.arm_source = ARM_PARTNER;
    cfg.partner    = 0;
    env.set_shadow(1, cfg);
    w = env.now() + 2;
    env.commit_at(w, 4'b0011);
    epoch++;
    wait_idle(0);
    wait_idle(1);
    expect_that(env.first_switch(0, w) == w + 2 && env.first_switch(1, w) == w + 3,
                $sformatf("start and join in %0d and %0d, expected %0d and %0d",
                          env.first_switch(0, w), env.first_switch(1, w), w + 2, w + 3));

    // break a pair whose primary keeps running: both switch at its boundary
    env.set_shadow(0, make_cfg(0, 1, 150, 7, 2000, 0));
    env.set_shadow(1, make_cfg(1, 1, 200, 5, 2000, 0));
    w = env.now() + 2;
    env.commit_at(w, 4'b0011);
    epoch++;
    wait_idle(0);
    wait_idle(1);
    x = env.first_switch(0, w);
    expect_that(x > w + 2 && env.first_switch(1, w) == x,
                "pair broken at the primary's boundary: switches differ");
    env.wait_until(x + 450);
    expect_that(env.first_arm(1, x + 1) == x + 200, "channel 1 own schedule after the break");

    // leave every channel stopped
    for (int c = 0; c < NUM_CH; c++) env.set_shadow(c, make_cfg(c, 0, 96, 10, 2000, 0));
    env.commit_at(env.now() + 2, 4'b1111);
    epoch++;
    wait_all_idle();
  endtask

  // settings of a channel that follows a partner
  function kt_ch_cfg_t follower_cfg(int unsigned channel, int unsigned partner, bit fall = 0);
    kt_ch_cfg_t cfg;
    cfg            = make_cfg(channel, 1, 480, 2, 2000, fall);
    cfg.arm_source = ARM_PARTNER;
    cfg.partner    = CH_W'(partner);
    return cfg;
  endfunction

  // The first arm at or after a cycle is a switching arm that opens gate 0. Its boundary flag is
  // clear only when it leaves the partner's schedule between that schedule's boundaries (cut).
  function bit opens_gate_zero(int unsigned channel, longint at, bit cut = 0);
    kt_tag_t tag;
    tag = env.arm_tag(channel, at);
    return env.first_arm(channel, at) == at && tag.kind == TAG_MEAS && tag.boundary == !cut &&
           tag.epoch_switch && tag.gate == 0 && tag.epoch == epoch;
  endfunction

  task stop_all();
    wait_all_idle();
    for (int c = 0; c < NUM_CH; c++) env.set_shadow(c, make_cfg(c, 0, 96, 10, 2000, 0));
    env.commit_at(env.now() + 2, 4'b1111);
    epoch++;
    wait_all_idle();
  endtask

  // tick number of a channel's latest arm on its own schedule before a cycle
  function longint own_tick_before(int unsigned channel, longint limit_cycle);
    longint number;
    number = -1;
    foreach (env.arm_log[channel][i]) begin
      if (env.arm_log[channel][i] < limit_cycle && env.arm_tag_log[channel][i].kind == TAG_MEAS &&
          env.arm_tag_log[channel][i].tick_channel == CH_W'(channel)) begin
        number = longint'(env.arm_tag_log[channel][i].tick);
      end
    end
    return number;
  endfunction

  // Chains of switches in one commit: a channel joins a partner that leaves its own partner.
  task chain_cases();
    longint w_start;
    longint w;
    longint x;
    longint last_own;
    kt_tag_t tag;

    // channel 2 stops, channel 1 leaves it, and channel 3 joins channel 1 in the stop cycle
    wait_all_idle();
    for (int c = 0; c < NUM_CH; c++) env.set_signal(c, SIGNAL_FAST, 96);
    env.set_shadow(2, make_cfg(2, 1, 300, 5, 3000, 0));
    env.set_shadow(1, follower_cfg(1, 2));
    env.set_shadow(3, make_cfg(3, 1, 200, 5, 3000, 0));
    env.commit_at(env.now() + 2, 4'b1110);
    epoch++;
    wait_all_idle();
    env.wait_cycles(2000 + $urandom_range(300, 0));
    env.set_shadow(2, make_cfg(2, 0, 300, 5, 3000, 0));
    env.set_shadow(1, make_cfg(1, 1, 96, 10, 3000, 0));
    env.set_shadow(3, follower_cfg(3, 1));
    w = env.now() + 2;
    last_own = own_tick_before(1, w);
    env.commit_at(w, 4'b1110);
    epoch++;
    wait_all_idle();
    // the switch arm of channel 1 is the first tick of its own schedule, and counts
    tag = env.arm_tag(1, env.first_arm(1, w + 2));
    expect_that(last_own >= 0 && longint'(tag.tick) > last_own && tag.tick_channel == 1 &&
                env.arm_tag(3, env.first_arm(3, w + 2)).tick == tag.tick &&
                env.arm_tag(3, env.first_arm(3, w + 2)).tick_channel == 1,
                $sformatf("switch arms of channels 1 and 3 carry tick %0d and %0d, last own tick %0d",
                          tag.tick, env.arm_tag(3, env.first_arm(3, w + 2)).tick, last_own));
    expect_that(env.first_switch(2, w) == w + 2 && env.first_switch(1, w) == w + 2 &&
                env.first_switch(3, w) == w + 2,
                $sformatf("stop, leave and join in %0d, %0d and %0d, expected %0d",
                          env.first_switch(2, w), env.first_switch(1, w),
                          env.first_switch(3, w), w + 2));
    expect_that(opens_gate_zero(3, env.first_arm(3, w + 2)),
                "channel 3 did not join channel 1 with its switching arm");
    env.wait_cycles(400);
    expect_that(env.arm_tag(3, env.first_arm(3, w + 3)).tick_channel == 1 &&
                env.arm_tag(3, env.first_arm(3, w + 3)).epoch == epoch,
                "channel 3 does not follow channel 1's schedule");
    env.tally.chain_joins++;

    // Channel 0 joins channel 3, which starts, and its follower 2 goes onto its own schedule:
    // channel 2 switches on channel 0's join in w + 3. Channel 1 joins channel 2 on that switch.
    for (int round = 0; round < 2; round++) begin
      stop_all();
      env.set_shadow(0, make_cfg(0, 1, 300, 4, 3000, 0));
      env.set_shadow(2, follower_cfg(2, 0));
      env.set_shadow(1, make_cfg(1, 1, 250, 4, 3000, 0));
      w_start = env.now() + 2;
      env.commit_at(w_start, 4'b0111);
      epoch++;
      wait_all_idle();
      env.wait_until(next_on(w_start + 3, 1200, env.now()) + 100 +
                     longint'($urandom_range(1000, 0)));
      env.set_shadow(3, make_cfg(3, 1, 96, 10, 3000, 0));
      env.set_shadow(0, follower_cfg(0, 3));
      env.set_shadow(2, make_cfg(2, 1, 500, 4, 3000, 0));
      if (round == 1) env.set_shadow(1, follower_cfg(1, 2));
      w = env.now() + 2;
      env.commit_at(w, round == 1 ? 4'b1111 : 4'b1101);
      epoch++;
      wait_all_idle();
      expect_that(env.first_switch(3, w) == w + 2 && env.first_switch(0, w) == w + 3 &&
                  env.first_switch(2, w) == w + 3,
                  $sformatf("start, join and leave in %0d, %0d and %0d, expected %0d, %0d, %0d",
                            env.first_switch(3, w), env.first_switch(0, w),
                            env.first_switch(2, w), w + 2, w + 3, w + 3));
      // channel 0's join in w + 3 falls between its boundaries, so channel 2's switch cuts its gate
      expect_that(opens_gate_zero(2, env.first_arm(2, w + 3), 1),
                  $sformatf("channel 2 did not switch with a cut arm of its own schedule: %s",
                            tag_text(env.arm_tag(2, env.first_arm(2, w + 3)))));
      if (round == 1) begin
        expect_that(env.first_switch(1, w) == w + 3 && opens_gate_zero(1, env.first_arm(1, w + 3)),
                    $sformatf("channel 1 joined channel 2 in %0d, expected %0d",
                              env.first_switch(1, w), w + 3));
      end
      env.tally.chain_joins++;
    end

    // The same with channel 3 running: channel 0 joins it at channel 3's boundary, and channel 2
    // leaves there, not at channel 0's own boundaries, which come first. Channel 0 started with
    // channel 3 and 3,840 is four of its gates, so that cycle is also a boundary of channel 0 and
    // channel 2's switch arm keeps its boundary flag.
    stop_all();
    env.set_shadow(3, make_cfg(3, 1, 480, 8, 3000, 0));
    env.set_shadow(0, make_cfg(0, 1, 96, 10, 3000, 0));
    env.set_shadow(2, follower_cfg(2, 0));
    w_start = env.now() + 2;
    env.commit_at(w_start, 4'b1101);
    epoch++;
    wait_all_idle();
    env.wait_until(next_on(w_start + 3, 3840, env.now()) + 20 + longint'($urandom_range(400, 0)));
    env.set_shadow(3, make_cfg(3, 1, 480, 8, 3000, 0));
    env.set_shadow(0, follower_cfg(0, 3));
    env.set_shadow(2, make_cfg(2, 1, 500, 4, 3000, 0));
    w = env.now() + 2;
    env.commit_at(w, 4'b1101);
    epoch++;
    // channel 2 asks for calibration while it waits, and gets no arm before its switch
    env.wait_until(w + 2);
    env.cal_want[2] = 1;
    wait_all_idle();
    env.cal_want[2] = 0;
    x = env.first_switch(3, w);
    expect_that(x == next_on(w_start + 3, 3840, w + 2) && x > w + 2 * 960 &&
                env.first_switch(0, w) == x && env.first_switch(2, w) == x &&
                opens_gate_zero(2, env.first_arm(2, x)),
                $sformatf("channel 3 switched in %0d, channel 0 in %0d, channel 2 in %0d", x,
                          env.first_switch(0, w), env.first_switch(2, w)));
    expect_that(env.first_cal(2, w) > x,
                $sformatf("calibration arm of channel 2 in %0d while it waited for its switch",
                          env.first_cal(2, w)));
    env.tally.chain_joins++;

    // Channel 2 stops on a boundary tick while its follower 1 moves to channel 3, which starts.
    // Channel 1 is armed on that tick, as a boundary arm that opens the next gate.
    stop_all();
    env.set_shadow(2, make_cfg(2, 1, 316, 4, 3000, 0));
    env.set_shadow(1, follower_cfg(1, 2));
    w = env.now() + 2;
    env.commit_at(w, 4'b0110);
    epoch++;
    wait_all_idle();
    x = next_on(w + 3, 316 * 4, env.now() + 316 * 4 + longint'($urandom_range(3, 0)) * 316 * 4);
    env.wait_until(x - 12);
    env.set_shadow(2, make_cfg(2, 0, 316, 4, 3000, 0));
    env.set_shadow(1, follower_cfg(1, 3));
    env.set_shadow(3, make_cfg(3, 1, 106, 68, 3000, 0));
    w = x - 2;
    env.commit_at(w, 4'b1110);
    epoch++;
    wait_all_idle();
    tag = env.arm_tag(1, x);
    expect_that(env.first_switch(2, w) == x && env.first_arm(1, x - 1) == x && tag.boundary &&
                !tag.epoch_switch && tag.epoch == epoch - 1 &&
                tag.gate == env.arm_tag(1, x - 316 * 4).gate + 1,
                $sformatf("channel 1 on channel 2's stop tick: arm %0d %s, gate before %0d",
                          env.first_arm(1, x - 1), tag_text(tag),
                          env.arm_tag(1, x - 316 * 4).gate));
    expect_that(env.first_switch(1, w) == w + 3 && env.first_switch(3, w) == w + 2,
                "channel 1 did not join channel 3 on its first tick");
    // channel 1 was armed on that tick, so its switch arm may be deferred
    tag = env.arm_tag(1, env.first_arm(1, w + 3));
    expect_that(tag.epoch_switch && tag.tick_channel == 3 &&
                env.arm_tag(3, env.first_arm(3, w + 3)).tick_channel == 3 &&
                tag.tick == env.arm_tag(3, env.first_arm(3, w + 3)).tick,
                $sformatf("channel 1 joins channel 3 with %s, channel 3's first tick %s",
                          tag_text(tag), tag_text(env.arm_tag(3, env.first_arm(3, w + 3)))));

    // A follower and its partner swap: both switch at the partner's first boundary tick.
    stop_all();
    env.set_shadow(1, make_cfg(1, 1, 150, 4, 3000, 0));
    env.set_shadow(0, follower_cfg(0, 1));
    env.commit_at(env.now() + 2, 4'b0011);
    epoch++;
    wait_all_idle();
    env.wait_cycles(300 + $urandom_range(300, 0));
    env.set_shadow(0, make_cfg(0, 1, 200, 5, 3000, 0));
    env.set_shadow(1, follower_cfg(1, 0));
    w = env.now() + 2;
    env.commit_at(w, 4'b0011);
    epoch++;
    wait_all_idle();
    x = env.first_switch(0, w);
    expect_that(x >= w + 2 && x < w + 2 + 600 && env.first_switch(1, w) == x &&
                opens_gate_zero(0, env.first_arm(0, x)),
                $sformatf("swap: channels 0 and 1 switched in %0d and %0d", x,
                          env.first_switch(1, w)));

    // Two pairs swap leaders crosswise: channel 1 joins channel 2 and channel 3 joins channel 0,
    // while their followers 0 and 2 go onto their own schedules. All four switch at channel 1's
    // first boundary tick, on which channel 0, the lower-numbered follower, leaves. Channel 2
    // leaves as channel 3 joins, between channel 3's boundaries, so only its switch arm is cut.
    stop_all();
    env.set_shadow(1, make_cfg(1, 1, 150, 4, 3000, 0));
    env.set_shadow(0, follower_cfg(0, 1));
    env.set_shadow(3, make_cfg(3, 1, 130, 5, 3000, 0));
    env.set_shadow(2, follower_cfg(2, 3));
    env.commit_at(env.now() + 2, 4'b1111);
    epoch++;
    wait_all_idle();
    env.wait_cycles(300 + $urandom_range(300, 0));
    env.set_shadow(0, make_cfg(0, 1, 200, 5, 3000, 0));
    env.set_shadow(1, follower_cfg(1, 2));
    env.set_shadow(2, make_cfg(2, 1, 220, 5, 3000, 0));
    env.set_shadow(3, follower_cfg(3, 0));
    w = env.now() + 2;
    env.commit_at(w, 4'b1111);
    epoch++;
    wait_all_idle();
    x = env.first_switch(0, w);
    expect_that(x >= w + 2 && x < w + 2 + 600 && env.first_switch(1, w) == x &&
                env.first_switch(2, w) == x && env.first_switch(3, w) == x &&
                opens_gate_zero(0, env.first_arm(0, x)) &&
                opens_gate_zero(2, env.first_arm(2, x), 1),
                $sformatf("crosswise swap: switches in %0d, %0d, %0d and %0d", x,
                          env.first_switch(1, w), env.first_switch(2, w),
                          env.first_switch(3, w)));
    expect_that(env.tally.leave_loops > 0, "loop of four not seen by the model");

    // The same two swaps with the commit two cycles before a boundary b of channel 1. The plain
    // swap switches in b = w + 2, while the crosswise swap waits for channel 1's next boundary.
    for (int crosswise = 0; crosswise < 2; crosswise++) begin
      stop_all();
      env.set_shadow(1, make_cfg(1, 1, 150, 4, 3000, 0));
      env.set_shadow(0, follower_cfg(0, 1));
      env.set_shadow(3, make_cfg(3, 1, 130, 5, 3000, 0));
      env.set_shadow(2, follower_cfg(2, 3));
      w_start = env.now() + 2;
      env.commit_at(w_start, (crosswise != 0) ? 4'b1111 : 4'b0011);
      epoch++;
      wait_all_idle();
      x = next_on(w_start + 3, 600, env.now() + 300 + longint'($urandom_range(300, 0)));
      env.wait_until(x - 10);
      env.set_shadow(0, make_cfg(0, 1, 200, 5, 3000, 0));
      env.set_shadow(1, follower_cfg(1, (crosswise != 0) ? 2 : 0));
      if (crosswise != 0) begin
        env.set_shadow(2, make_cfg(2, 1, 220, 5, 3000, 0));
        env.set_shadow(3, follower_cfg(3, 0));
      end
      w = x - 2;
      env.commit_at(w, (crosswise != 0) ? 4'b1111 : 4'b0011);
      epoch++;
      wait_all_idle();
      if (crosswise != 0) begin
        expect_that(env.first_switch(0, w) == x + 600 && env.first_switch(1, w) == x + 600 &&
                    env.first_switch(2, w) == x + 600 && env.first_switch(3, w) == x + 600,
                    $sformatf("crosswise swap with channel 1's boundary in w + 2 = %0d: %0d, %0d, %0d, %0d",
                              x, env.first_switch(0, w), env.first_switch(1, w),
                              env.first_switch(2, w), env.first_switch(3, w)));
      end else begin
        expect_that(env.first_switch(0, w) == x && env.first_switch(1, w) == x &&
                    opens_gate_zero(0, x),
                    $sformatf("swap with channel 1's boundary in w + 2 = %0d: %0d and %0d", x,
                              env.first_switch(0, w), env.first_switch(1, w)));
      end
    end

    // Channels 0 and 1 follow channel 2, and a commit two cycles before channel 2's boundary b
    // stops it, puts channel 1 on its own schedule and makes channel 0 follow channel 1. Both
    // switch in b = w + 2, channel 0 with only its switch arm, which carries channel 1's new tick.
    // Channel 1 leaves on a boundary, so its switch arm keeps the boundary flag.
    stop_all();
    env.set_shadow(2, make_cfg(2, 1, 316, 4, 3000, 0));
    env.set_shadow(1, follower_cfg(1, 2));
    env.set_shadow(0, follower_cfg(0, 2));
    w_start = env.now() + 2;
    env.commit_at(w_start, 4'b0111);
    epoch++;
    wait_all_idle();
    x = next_on(w_start + 3, 316 * 4, env.now() + 316 * 4);
    env.wait_until(x - 12);
    env.set_shadow(2, make_cfg(2, 0, 316, 4, 3000, 0));
    env.set_shadow(1, make_cfg(1, 1, 200, 5, 3000, 0));
    env.set_shadow(0, follower_cfg(0, 1));
    w = x - 2;
    env.commit_at(w, 4'b0111);
    epoch++;
    wait_all_idle();
    tag = env.arm_tag(0, x);
    expect_that(env.first_switch(2, w) == x && env.first_switch(1, w) == x &&
                env.first_switch(0, w) == x && opens_gate_zero(1, x) &&
                tag.epoch_switch && tag.epoch == epoch && tag.tick_channel == 1 &&
                tag.tick == env.arm_tag(1, x).tick && env.arm_tag(1, x).tick_channel == 1,
                $sformatf("stop of channel 2 on its boundary %0d: switches %0d, %0d, %0d, arm of 0 %s",
                          x, env.first_switch(2, w), env.first_switch(1, w),
                          env.first_switch(0, w), tag_text(tag)));
    env.wait_until(x + 260);
    expect_that(env.first_arm(0, x + 1) == x + 200,
                $sformatf("channel 0 armed in %0d after its switch in %0d, expected %0d",
                          env.first_arm(0, x + 1), x, x + 200));

    for (int c = 0; c < NUM_CH; c++) env.set_shadow(c, make_cfg(c, 0, 96, 10, 2000, 0));
    env.commit_at(env.now() + 2, 4'b1111);
    epoch++;
    wait_all_idle();
  endtask

  // Every tick of a leader's schedule (origin, period) in [from, upto) arms the moved channel in
  // its cycle, under the old epoch, with the leader's tick number and gate index. The leader's
  // input is fast, so its own arm marks each tick.
  function void expect_on_leader(int unsigned channel, int unsigned leader, longint origin,
                                 longint period, longint from, longint upto,
                                 int unsigned old_epoch, string what);
    kt_tag_t tag;
    kt_tag_t lead;
    int      ticks;
    ticks = 0;
    for (longint t = next_on(origin, period, from); t < upto; t += period) begin
      tag  = env.arm_tag(channel, t);
      lead = env.arm_tag(leader, t);
      expect_that(env.first_arm(channel, t) == t && tag.kind == TAG_MEAS &&
                  tag.epoch == old_epoch && !tag.epoch_switch && !tag.boundary && !tag.late &&
                  tag.tick_channel == CH_W'(leader) && lead.kind == TAG_MEAS &&
                  tag.tick == lead.tick && tag.gate == lead.gate,
                  $sformatf("%s: channel %0d on channel %0d's tick %0d: arm %0d %s tick %0d/%0d, leader %s tick %0d",
                            what, channel, leader, t, env.first_arm(channel, t), tag_text(tag),
                            tag.tick, tag.tick_channel, tag_text(lead), lead.tick));
      ticks++;
    end
    expect_that(ticks > 0, $sformatf("%s: no tick of channel %0d in the window", what, leader));
  endfunction

  // Calibration arms of a moved channel in [from, upto): there are some, and no tick of the
  // leader's schedule falls in the span of any of them.
  function void expect_cal_clear(int unsigned channel, longint origin, longint period,
                                 longint from, longint upto, string what);
    int cals;
    cals = 0;
    foreach (env.cal_log[channel][i]) begin
      longint a;
      a = env.cal_log[channel][i];
      if (a < from || a >= upto) continue;
      cals++;
      expect_that(next_on(origin, period, a) > a + latency + 3,
                  $sformatf("%s: calibration arm in %0d, leader's tick in %0d", what, a,
                            next_on(origin, period, a)));
    end
    expect_that(cals > 0, $sformatf("%s: no calibration arm between %0d and %0d", what, from,
                                    upto));
  endfunction

  // A follower that the commit moves to another partner, when its old partner stops or joins a
  // third channel first. Channel 3's schedule (S = 2,000, G = 40) puts the join 80,000 cycles
  // after its previous boundary, and channel 1 asks for calibration all along.
  task move_cases();
    longint w_start;
    longint w;
    longint x;
    longint y;
    longint origin;
    kt_tag_t tag;

    // Channel 1 follows channel 2, and a commit stops channel 2 and moves channel 1 to channel 3.
    // From w + 2 channel 1 is armed on channel 3's ticks under its old epoch, takes calibration
    // arms between them from w + 3, and joins on channel 3's boundary without waiting.
    stop_all();
    env.set_shadow(3, make_cfg(3, 1, 2000, 40, 3000, 0));
    env.set_shadow(2, make_cfg(2, 1, 316, 4, 3000, 0));
    env.set_shadow(1, follower_cfg(1, 2));
    w_start = env.now() + 2;
    origin  = w_start + 3;
    env.commit_at(w_start, 4'b1110);
    epoch++;
    wait_all_idle();
    x = next_on(origin, 80000, env.now() + 1);
    env.wait_until(x + 600);
    env.set_shadow(2, make_cfg(2, 0, 316, 4, 3000, 0));
    env.set_shadow(1, follower_cfg(1, 3));
    w = env.now() + 2;
    env.commit_at(w, 4'b1110);
    epoch++;
    env.wait_until(w + 2);
    env.cal_want[1] = 1;
    env.wait_until(x + 80000 + 20);
    env.cal_want[1] = 0;
    wait_all_idle();
    expect_that(env.first_switch(3, w) == x + 80000 && env.first_switch(1, w) == x + 80000 &&
                opens_gate_zero(1, x + 80000),
                $sformatf("move on a stop: switches %0d and %0d, boundary %0d, arm there %s",
                          env.first_switch(3, w), env.first_switch(1, w), x + 80000,
                          tag_text(env.arm_tag(1, x + 80000))));
    expect_on_leader(1, 3, origin, 2000, w + 2, x + 80000, epoch - 1, "move on a stop");
    expect_that(env.first_cal(1, w + 2) >= w + 3,
                $sformatf("move on a stop: calibration arm in %0d", env.first_cal(1, w + 2)));
    expect_cal_clear(1, origin, 2000, w + 2, x + 80000, "move on a stop");

    // Channel 2 joins channel 0 at channel 0's switching boundary y, and channel 1, its follower,
    // moves to channel 3. Channel 1 follows channel 2 up to y and channel 3 from y on, and takes
    // no calibration arm up to y.
    stop_all();
    env.set_shadow(3, make_cfg(3, 1, 2000, 40, 3000, 0));
    env.set_shadow(0, make_cfg(0, 1, 500, 4, 3000, 0));
    env.set_shadow(2, make_cfg(2, 1, 316, 4, 3000, 0));
    env.set_shadow(1, follower_cfg(1, 2));
    w_start = env.now() + 2;
    origin  = w_start + 3;
    env.commit_at(w_start, 4'b1111);
    epoch++;
    wait_all_idle();
    x = next_on(origin, 80000, env.now() + 1);
    env.wait_until(x + 600 + longint'($urandom_range(400, 0)));
    env.set_shadow(2, follower_cfg(2, 0));
    env.set_shadow(1, follower_cfg(1, 3));
    w = env.now() + 2;
    env.commit_at(w, 4'b1111);
    epoch++;
    env.wait_until(w + 2);
    env.cal_want[1] = 1;
    env.wait_until(x + 80000 + 20);
    env.cal_want[1] = 0;
    wait_all_idle();
    y = env.first_switch(2, w);
    expect_that(y == next_on(origin, 2000, w + 2) && env.first_switch(0, w) == y,
                $sformatf("move on a join: channel 2 joined in %0d, channel 0 switched in %0d",
                          y, env.first_switch(0, w)));
    expect_that(env.first_switch(3, w) == x + 80000 && env.first_switch(1, w) == x + 80000 &&
                opens_gate_zero(1, x + 80000),
                $sformatf("move on a join: switches %0d and %0d, boundary %0d, arm there %s",
                          env.first_switch(3, w), env.first_switch(1, w), x + 80000,
                          tag_text(env.arm_tag(1, x + 80000))));
    foreach (env.arm_log[1][i]) begin
      tag = env.arm_tag_log[1][i];
      if (env.arm_log[1][i] < w + 2 || env.arm_log[1][i] >= y || tag.kind != TAG_MEAS) continue;
      expect_that(tag.tick_channel == 2 && tag.epoch == epoch - 1,
                  $sformatf("move on a join: arm in %0d before the move %s on channel %0d",
                            env.arm_log[1][i], tag_text(tag), tag.tick_channel));
    end
    expect_on_leader(1, 3, origin, 2000, y + 1, x + 80000, epoch - 1, "move on a join");
    expect_that(env.first_cal(1, w + 2) > y,
                $sformatf("move on a join: calibration arm in %0d, move in %0d",
                          env.first_cal(1, w + 2), y));
    expect_cal_clear(1, origin, 2000, y + 1, x + 80000, "move on a join");

    // Channel 3 follows channel 0 and leaves it by the same commit, at channel 0's switching
    // boundary z. Channel 1 moves to channel 3 when channel 2 stops, and follows channel 0's
    // schedule from w + 2 to z. In the second round channel 0 joins channel 3, a swap, which
    // still happens at z.
    for (int round = 0; round < 2; round++) begin
      stop_all();
      env.set_shadow(0, make_cfg(0, 1, 2000, 40, 3000, 0));
      env.set_shadow(3, follower_cfg(3, 0));
      env.set_shadow(2, make_cfg(2, 1, 316, 4, 3000, 0));
      env.set_shadow(1, follower_cfg(1, 2));
      w_start = env.now() + 2;
      origin  = w_start + 3;
      env.commit_at(w_start, 4'b1111);
      epoch++;
      wait_all_idle();
      x = next_on(origin, 80000, env.now() + 1);
      env.wait_until(x + 600 + longint'($urandom_range(400, 0)));
      env.set_shadow(2, make_cfg(2, 0, 316, 4, 3000, 0));
      env.set_shadow(3, make_cfg(3, 1, 700, 3, 3000, 0));
      env.set_shadow(1, follower_cfg(1, 3));
      if (round == 1) env.set_shadow(0, follower_cfg(0, 3));
      w = env.now() + 2;
      env.commit_at(w, 4'b1111);
      epoch++;
      env.wait_until(w + 2);
      env.cal_want[1] = 1;
      env.wait_until(x + 80000 + 20);
      env.cal_want[1] = 0;
      wait_all_idle();
      expect_that(env.first_switch(0, w) == x + 80000 && env.first_switch(3, w) == x + 80000 &&
                  env.first_switch(1, w) == x + 80000 && opens_gate_zero(1, x + 80000) &&
                  env.arm_tag(1, x + 80000).tick_channel == 3,
                  $sformatf("move onto the leader of the new partner, round %0d: switches %0d, %0d, %0d, boundary %0d, arm there %s",
                            round, env.first_switch(0, w), env.first_switch(3, w),
                            env.first_switch(1, w), x + 80000,
                            tag_text(env.arm_tag(1, x + 80000))));
      expect_on_leader(1, 0, origin, 2000, w + 2, x + 80000, epoch - 1,
                       round == 0 ? "move onto the leader" : "move onto the leader of a swap");
      expect_cal_clear(1, origin, 2000, w + 3, x + 80000, "move onto the leader");
    end

    // Channel 2 ticks with channel 0 (both S = 500, G = 4 from one start) and joins it on a
    // boundary y, which is also a tick of channel 3 and a boundary of channel 2's own. Channel 1
    // takes channel 2's tick there with its fields. In the second round channel 1's input is dead
    // and its TIMEOUT 1,500, so that tick is deferred across the move and still carries channel
    // 2's count, which channel 2 holds while it follows channel 0.
    for (int round = 0; round < 2; round++) begin
      kt_ch_cfg_t cfg;
      longint     own_tick;
      longint     a;
      stop_all();
      env.set_signal(1, round == 0 ? SIGNAL_FAST : SIGNAL_DEAD, 96);
      env.set_shadow(3, make_cfg(3, 1, 2000, 40, 3000, 0));
      env.set_shadow(0, make_cfg(0, 1, 500, 4, 3000, 0));
      env.set_shadow(2, make_cfg(2, 1, 500, 4, 3000, 0));
      cfg         = follower_cfg(1, 2);
      cfg.timeout = 1500;
      env.set_shadow(1, cfg);
      w_start = env.now() + 2;
      origin  = w_start + 3;
      env.commit_at(w_start, 4'b1111);
      epoch++;
      wait_all_idle();
      x = next_on(origin, 80000, env.now() + 1);
      env.wait_until(x + 600 + longint'($urandom_range(400, 0)));
      env.set_shadow(2, follower_cfg(2, 0));
      cfg.partner = 3;
      env.set_shadow(1, cfg);
      w = env.now() + 2;
      env.commit_at(w, 4'b1111);
      epoch++;
      env.wait_until(x + 80000 + 20);
      wait_all_idle();
      y        = env.first_switch(2, w);
      own_tick = own_tick_before(2, y) + 1;
      a        = env.first_arm(1, y);
      tag      = env.arm_tag(1, a);
      expect_that(y == next_on(origin, 2000, w + 2) && own_tick > 0 &&
                  (round == 0 ? a == y && !tag.late : a > y && a < y + 2000 && tag.late) &&
                  tag.kind == TAG_MEAS && tag.boundary && !tag.epoch_switch &&
                  tag.epoch == epoch - 1 && tag.tick_channel == 2 && longint'(tag.tick) == own_tick,
                  $sformatf("move in the cycle of the old partner's tick, round %0d: join %0d, arm %0d %s tick %0d/%0d, expected tick %0d of channel 2",
                            round, y, a, tag_text(tag), tag.tick, tag.tick_channel, own_tick));
      if (round == 0) begin
        expect_on_leader(1, 3, origin, 2000, y + 1, x + 80000, epoch - 1,
                         "move in the cycle of the old partner's tick");
      end
      expect_that(env.first_switch(1, w) == x + 80000,
                  $sformatf("move in the cycle of the old partner's tick, round %0d: join in %0d, expected %0d",
                            round, env.first_switch(1, w), x + 80000));
    end
    env.set_signal(1, SIGNAL_FAST, 96);

    for (int c = 0; c < NUM_CH; c++) env.set_shadow(c, make_cfg(c, 0, 96, 10, 2000, 0));
    env.commit_at(env.now() + 2, 4'b1111);
    epoch++;
    wait_all_idle();
  endtask

  // kt_seq stand-in for the triggered modes, run once per cycle. Pulse width: a tick stamp
  // triggers the other edge, its stamp triggers the configured edge, and that stamp completes
  // the measurement. Gate-by-partner totalize: every tick stamp of the partner triggers the
  // counted channel on its own edge with the partner's tag.
  int unsigned seq_read[NUM_CH];
  bit          pulse_on[NUM_CH];
  bit          pulse_edge[NUM_CH];
  int unsigned pulse_state[NUM_CH];
  int unsigned pulse_done[NUM_CH];
  int          total_target[NUM_CH];
  bit          total_fall;
  int unsigned total_sent;
  int unsigned total_skipped;
  // time interval: every stamp of a B channel is early, so each re-arms it
  bit          ti_rearm[NUM_CH];
  int unsigned ti_sent;

  // quiet bits as kt_seq drives them for the triggered channels of the stand-in
  bit          quiet_on[NUM_CH];
  int unsigned total_pending[NUM_CH];
  longint      own_tick[NUM_CH];
  longint      answered_tick[NUM_CH];
  int unsigned trig_checked;

  // a record seen in cycle k triggers in k + HOLD_ARMS, as kt_seq does
  localparam longint SEQ_DELAY = HOLD_ARMS - 1;
  localparam int unsigned PULSE_IDLE = 0;
  localparam int unsigned PULSE_WAIT_OTHER = 1;
  localparam int unsigned PULSE_WAIT_SAME = 2;

  function void seq_reset();
    for (int c = 0; c < NUM_CH; c++) begin
      seq_read[c]     = env.record_log[c].size();
      pulse_on[c]     = 0;
      pulse_state[c]  = PULSE_IDLE;
      total_target[c] = -1;
      ti_rearm[c]     = 0;
      quiet_on[c]     = 0;
      total_pending[c] = 0;
      own_tick[c]     = 0;
      answered_tick[c] = 0;
    end
  endfunction

  function bit counted_channel(int unsigned c);
    foreach (total_target[p]) if (total_target[p] == int'(c)) return 1;
    return 0;
  endfunction

  function void seq_quiet(int unsigned c);
    if (!quiet_on[c]) return;
    env.cal_quiet[c] = pulse_state[c] == PULSE_IDLE &&
        !(counted_channel(c) && (total_pending[c] != 0 || answered_tick[c] < own_tick[c]));
  endfunction

  // A trigger must never meet a calibration arm of its channel, which would delay it.
  function void send_trigger(int unsigned c, kt_tag_t tag);
    longint last_cal;
    last_cal = env.cal_log[c].size() == 0 ? -NEVER : env.cal_log[c][$];
    expect_that(env.now() + 1 >= last_cal + latency + 4,
                $sformatf("cycle %0d: trigger of channel %0d meets the calibration arm of cycle %0d",
                          env.now() + 1, c, last_cal));
    trig_checked++;
    env.trigger(c, tag);
  endfunction

  function bit can_trigger(int unsigned channel);
    return !env.trig_plan[channel] && !env.model[channel].trig_wait;
  endfunction

  function kt_tag_t trigger_tag(kt_tag_t from, bit fall);
    kt_tag_t tag;
    tag              = from;
    tag.kind         = TAG_TRIG;
    tag.boundary     = 0;
    tag.epoch_switch = 0;
    tag.stop         = 0;
    tag.fall_edge    = fall;
    return tag;
  endfunction

  function void seq_record(int unsigned c, kt_tag_t tag, bit empty);
    if (ti_rearm[c] && !empty && tag.kind != TAG_CAL && env.model[c].running) begin
      env.trigger(c, trigger_tag(tag, tag.fall_edge));
      ti_sent++;
      env.tally.ti_triggers++;
    end
    if (counted_channel(c)) begin
      if (tag.kind == TAG_TRIG) begin
        if (total_pending[c] != 0) total_pending[c]--;
        answered_tick[c] = longint'(tag.tick);
      end else begin
        own_tick[c] = longint'(tag.tick);
      end
    end
    if (empty) begin
      pulse_state[c] = PULSE_IDLE;
      seq_quiet(c);
      return;
    end
    if (pulse_on[c]) begin
      if (tag.kind == TAG_MEAS) begin
        pulse_state[c] = PULSE_IDLE;
        pulse_edge[c]  = tag.fall_edge;
        if (can_trigger(c)) begin
          send_trigger(c, trigger_tag(tag, !tag.fall_edge));
          pulse_state[c] = PULSE_WAIT_OTHER;
        end
      end else if (tag.kind == TAG_TRIG && pulse_state[c] == PULSE_WAIT_OTHER &&
                   tag.fall_edge != pulse_edge[c] && can_trigger(c)) begin
        send_trigger(c, trigger_tag(tag, pulse_edge[c]));
        pulse_state[c] = PULSE_WAIT_SAME;
      end else if (tag.kind == TAG_TRIG && pulse_state[c] == PULSE_WAIT_SAME &&
                   tag.fall_edge == pulse_edge[c]) begin
        pulse_state[c] = PULSE_IDLE;
        pulse_done[c]++;
      end
    end
    seq_quiet(c);
    if (total_target[c] >= 0 && tag.kind == TAG_MEAS) begin
      if (can_trigger(total_target[c]) && env.model[total_target[c]].running &&
          total_pending[total_target[c]] == 0) begin
        send_trigger(total_target[c], trigger_tag(tag, total_fall));
        total_pending[total_target[c]]++;
        seq_quiet(total_target[c]);
        total_sent++;
      end else begin
        total_skipped++;
      end
    end
  endfunction

  task seq_cycles(longint count);
    for (longint i = 0; i < count; i++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        while (seq_read[c] < env.record_log[c].size() &&
               env.record_log[c][seq_read[c]] + SEQ_DELAY <= env.now()) begin
          seq_record(c, env.record_tag_log[c][seq_read[c]], env.record_empty_log[c][seq_read[c]]);
          seq_read[c]++;
        end
      end
      env.wait_cycles(1);
    end
  endtask

  // arms of a channel in a window, in order
  function void arms_in(int unsigned channel, longint from, longint upto, ref longint at[$],
                        ref kt_tag_t tags[$]);
    at.delete();
    tags.delete();
    foreach (env.arm_log[channel][i]) begin
      if (env.arm_log[channel][i] >= from && env.arm_log[channel][i] <= upto) begin
        at.push_back(env.arm_log[channel][i]);
        tags.push_back(env.arm_tag_log[channel][i]);
      end
    end
  endfunction

  // Channels that kt_seq triggers take calibration arms in the slots where it marks them quiet:
  // B of a time interval pair (on its partner's schedule, and on its own), pulse width, and the
  // counted channel of gate-by-partner totalize. No trigger of theirs meets a calibration arm.
  task cal_triggered_channels();
    kt_ch_cfg_t cfg;
    longint     w;
    longint     from;
    int         made[NUM_CH];
    int unsigned done_before;
    int unsigned sent_before;

    wait_all_idle();
    seq_reset();
    for (int c = 0; c < NUM_CH; c++) env.set_signal(c, SIGNAL_FAST, 96);
    cfg         = make_cfg(0, 1, 240, 5, 2000, 0);
    cfg.mode    = MODE_TI;
    cfg.partner = 1;
    env.set_shadow(0, cfg);
    cfg            = make_cfg(1, 1, 240, 5, 2000, 1);
    cfg.arm_source = ARM_PARTNER;
    cfg.partner    = 0;
    env.set_shadow(1, cfg);
    cfg      = make_cfg(2, 1, 400, 4, 2000, 0);
    cfg.mode = MODE_PULSE;
    env.set_shadow(2, cfg);
    cfg            = make_cfg(3, 1, 960, 1, 2000, 1);
    cfg.mode       = MODE_TOTAL;
    cfg.arm_source = ARM_PARTNER;
    cfg.partner    = 2;
    env.set_shadow(3, cfg);
    w = env.now() + 2;
    env.commit_at(w, 4'b1111);
    epoch++;
    pulse_on[2]     = 1;
    total_target[2] = 3;
    total_fall      = 1;
    quiet_on[2]     = 1;
    quiet_on[3]     = 1;
    // the stand-in sends B no re-arms, so B is quiet throughout
    env.cal_quiet[1] = 1;
    seq_cycles(300);

    for (int c = 0; c < NUM_CH; c++) begin
      from            = env.now();
      done_before     = pulse_done[2];
      sent_before     = total_sent;
      env.cal_want[c] = 1;
      seq_cycles(3000);
      env.cal_want[c] = 0;
      made[c]         = count_in(env.cal_log[c], from, env.now() + 1);
      expect_that(made[c] >= 20, $sformatf("channel %0d made %0d calibration arms", c, made[c]));
      expect_that(pulse_done[2] >= done_before + 5,
                  $sformatf("only %0d pulse measurements on channel 2 while channel %0d calibrated",
                            pulse_done[2] - done_before, c));
      expect_that(total_sent >= sent_before + 2,
                  $sformatf("only %0d triggers of channel 3 while channel %0d calibrated",
                            total_sent - sent_before, c));
    end
    expect_that(trig_checked >= 50, $sformatf("only %0d triggers checked", trig_checked));

    // without the quiet bit a triggered channel takes none
    env.cal_quiet[1] = 0;
    from             = env.now();
    env.cal_want[1]  = 1;
    seq_cycles(1500);
    env.cal_want[1]  = 0;
    expect_that(count_in(env.cal_log[1], from, env.now() + 1) == 0,
                "B took calibration arms while not quiet");

    // B of a time interval pair that runs on its own schedule is triggered as well
    cfg         = make_cfg(0, 1, 300, 4, 2000, 0);
    cfg.mode    = MODE_TI;
    cfg.partner = 1;
    env.set_shadow(0, cfg);
    env.set_shadow(1, make_cfg(1, 1, 480, 2, 2000, 0));
    w = env.now() + 2;
    env.commit_at(w, 4'b0011);
    epoch++;
    seq_cycles(600);
    from            = env.now();
    env.cal_want[1] = 1;
    seq_cycles(1500);
    expect_that(count_in(env.cal_log[1], from, env.now() + 1) == 0,
                "B on its own schedule took calibration arms while not quiet");
    env.cal_quiet[1] = 1;
    from             = env.now();
    seq_cycles(1500);
    env.cal_want[1] = 0;
    expect_that(count_in(env.cal_log[1], from, env.now() + 1) >= 20,
                "quiet B on its own schedule took too few calibration arms");

    // stopped, B calibrates again whatever its quiet bit
    env.cal_quiet[1] = 0;
    for (int c = 0; c < NUM_CH; c++) env.set_shadow(c, make_cfg(c, 0, 96, 10, 2000, 0));
    env.commit_at(env.now() + 2, 4'b1111);
    epoch++;
    seq_cycles(100);
    wait_all_idle();
    seq_reset();
    for (int c = 0; c < NUM_CH; c++) env.cal_quiet[c] = 0;
    from            = env.now();
    env.cal_want[1] = 1;
    env.wait_cycles(400);
    env.cal_want[1] = 0;
    expect_that(count_in(env.cal_log[1], from, env.now() + 1) >= 20,
                "stopped B took too few calibration arms");
  endtask

  // Pulse width: the tick arms the configured edge E, triggers arm the other edge and then E,
  // each with the edge of its trigger, starting with the first tick after a start. A stop drops
  // a waiting trigger.
  task pulse_cases();
    kt_ch_cfg_t cfg;
    longint     w;
    longint     tick;
    longint     at[$];
    kt_tag_t    tags[$];
    kt_tag_t    trig;
    int         bad;

    wait_all_idle();
    seq_reset();
    for (int fall = 0; fall < 2; fall++) begin
      cfg      = make_cfg(2, 1, 400, 4, 2000, fall[0], 1);
      cfg.mode = MODE_PULSE;
      env.set_shadow(2, cfg);
      env.set_signal(2, SIGNAL_FAST, 96);
      pulse_on[2]   = 1;
      pulse_done[2] = 0;
      w             = env.now() + 2;
      env.commit_at(w, 4'b0100);
      epoch++;
      seq_cycles(3 + 400 * 12);

      arms_in(2, w + 3, w + 400 - 1, at, tags);
      expect_that(at.size() == 3 && at[0] == w + 3,
                  $sformatf("pulse width, E falling %0d: %0d arms in the first sample", fall,
                            at.size()));
      if (at.size() == 3) begin
        expect_that(tags[0].kind == TAG_MEAS && tags[0].boundary && tags[0].gate == 0 &&
                    tags[0].fall_edge == fall[0] && env.arm_fall(2, at[0]) == fall[0],
                    $sformatf("first tick after the start %s", tag_text(tags[0])));
        expect_that(tags[1].kind == TAG_TRIG && tags[1].fall_edge != fall[0] &&
                    env.arm_fall(2, at[1]) != fall[0] && !tags[1].boundary &&
                    tags[1].epoch == epoch && tags[1].gate == 0 && tags[1].stream,
                    $sformatf("first triggered arm %s", tag_text(tags[1])));
        expect_that(tags[2].kind == TAG_TRIG && tags[2].fall_edge == fall[0] &&
                    env.arm_fall(2, at[2]) == fall[0],
                    $sformatf("second triggered arm %s", tag_text(tags[2])));
      end

      // every arm's edge select follows its tag, and triggered arms keep their gate index
      arms_in(2, w + 3, env.now(), at, tags);
      bad = 0;
      foreach (at[i]) begin
        if (env.arm_fall(2, at[i]) != tags[i].fall_edge) bad++;
        if (tags[i].kind == TAG_TRIG && longint'(tags[i].gate) != (at[i] - w - 3) / 1600 &&
            longint'(tags[i].gate) + 1 != (at[i] - w - 3) / 1600) begin
          bad++;
        end
      end
      expect_that(bad == 0, $sformatf("%0d pulse width arms with a wrong edge or gate", bad));
      expect_that(pulse_done[2] >= 10, $sformatf("only %0d pulse measurements", pulse_done[2]));

      pulse_on[2] = 0;
      env.set_shadow(2, make_cfg(2, 0, 400, 4, 2000, 0));
      env.commit_at(env.now() + 2, 4'b0100);
      epoch++;
      seq_cycles(50);
      wait_idle(2);
    end

    // stop while a trigger waits behind a tick arm that has not been answered
    env.set_shadow(2, cfg);
    w = env.now() + 2;
    env.commit_at(w, 4'b0100);
    epoch++;
    seq_cycles(600);
    tick = next_on(w + 3, 400, env.now() + 20);
    env.macro[2].forced_gap.push_back(300);
    seq_cycles(tick + 5 - env.now());
    trig           = '0;
    trig.kind      = TAG_TRIG;
    trig.epoch     = epoch;
    trig.gate      = 32'h0000_0077;
    trig.fall_edge = 0;
    env.trigger(2, trig);
    cfg      = make_cfg(2, 0, 400, 4, 2000, 1);
    cfg.mode = MODE_PULSE;
    env.set_shadow(2, cfg);
    w = tick + 20;
    env.commit_at(w, 4'b0100);
    epoch++;
    seq_cycles(w + 400 - env.now());
    expect_that(env.first_arm(2, tick) == tick, "pulse width tick arm before the stop");
    expect_that(env.first_switch(2, w) == w + 2 && env.first_disarm(2, tick) == w + 2,
                "pulse width stop with a trigger waiting: switch or disarm not in w + 2");
    expect_that(env.first_arm(2, tick + 1) == NEVER, "waiting trigger armed after the stop");

    // a restart does not bring the dropped trigger back
    cfg      = make_cfg(2, 1, 400, 4, 2000, 1);
    cfg.mode = MODE_PULSE;
    env.set_shadow(2, cfg);
    w = env.now() + 2;
    env.commit_at(w, 4'b0100);
    epoch++;
    seq_cycles(200);
    expect_that(env.first_arm(2, w) == w + 3 && env.arm_tag(2, w + 3).kind == TAG_MEAS,
                "first arm after the restart is not the boundary tick");
    env.set_shadow(2, make_cfg(2, 0, 400, 4, 2000, 0));
    env.commit_at(env.now() + 2, 4'b0100);
    epoch++;
    wait_idle(2);
  endtask

  // Pulse width hold. At S = 96 with edges 75 to 450 cycles apart, every measurement spans
  // several ticks: each triggered arm goes out in the cycle after its trigger, ten cycles after
  // the response that caused it, and the ticks in between wait and merge. A commit that
  // changes the edge while a measurement runs switches in the boundary's cycle, and its
  // deferred switch arm goes out after the old epoch's last triggered arm.
  task pulse_hold_cases();
    kt_ch_cfg_t cfg;
    longint     w;
    longint     x;
    longint     from;
    longint     at[$];
    kt_tag_t    tags[$];
    int         bad_order;
    int         bad_time;
    int         measured;
    int         held_before;
    int         switch_at;
    int unsigned old_epoch;

    wait_all_idle();
    seq_reset();
    cfg      = make_cfg(1, 1, 96, 10, 2000, 0, 1);
    cfg.mode = MODE_PULSE;
    env.set_shadow(1, cfg);
    env.set_signal(1, SIGNAL_SLOW, 150);
    pulse_on[1]   = 1;
    pulse_done[1] = 0;
    held_before   = env.tally.hold_deferred;
    w             = env.now() + 2;
    env.commit_at(w, 4'b0010);
    epoch++;
    seq_cycles(3 + 96 * 120);

    // arms follow one another as tick, other edge, own edge; triggered arms ten cycles after
    // the response before them
    from = w + 3;
    arms_in(1, from, env.now() - 20, at, tags);
    bad_order = 0;
    bad_time  = 0;
    foreach (at[i]) begin
      if (i % 3 == 0 && tags[i].kind != TAG_MEAS) bad_order++;
      if (i % 3 == 1 && !(tags[i].kind == TAG_TRIG && tags[i].fall_edge)) bad_order++;
      if (i % 3 == 2 && !(tags[i].kind == TAG_TRIG && !tags[i].fall_edge)) bad_order++;
      if (i > 0 && tags[i].kind == TAG_TRIG && at[i] != response_after(1, at[i - 1]) + 10) begin
        bad_time++;
      end
    end
    expect_that(at.size() >= 30 && bad_order == 0 && bad_time == 0,
                $sformatf("pulse width at S = 96: %0d arms, %0d out of order, %0d late triggers",
                          at.size(), bad_order, bad_time));
    expect_that(pulse_done[1] >= 10, $sformatf("only %0d measurements at S = 96",
                                                pulse_done[1]));
    expect_that(env.tally.hold_deferred > held_before, "no tick held at S = 96");

    // edge change while f waits for its edge: f's response comes after the boundary
    old_epoch = epoch;
    x         = env.now();
    measured  = pulse_done[1];
    cfg.fall_edge = 1;
    env.set_shadow(1, cfg);
    env.macro[1].forced_gap.delete();
    while (!(env.model[1].in_flight && env.arm_tag_log[1][$].kind == TAG_MEAS)) begin
      seq_cycles(1);
    end
    env.macro[1].forced_gap.push_back(1500);
    env.macro[1].forced_gap.push_back(40);
    w = env.now() + 2;
    env.commit_at(w, 4'b0010);
    epoch++;
    seq_cycles(6000);
    switch_at = env.index_at(env.switch_log[1], w);
    arms_in(1, x, env.now(), at, tags);
    bad_order = 0;
    foreach (at[i]) begin
      if (tags[i].epoch == epoch && tags[i].kind == TAG_MEAS && tags[i].epoch_switch) begin
        expect_that(i >= 2 && tags[i - 1].kind == TAG_TRIG && tags[i - 1].epoch == old_epoch &&
                    !tags[i - 1].fall_edge && tags[i - 2].kind == TAG_TRIG &&
                    tags[i - 2].fall_edge,
                    "the switch arm did not follow the old epoch's r2 arm");
        expect_that(switch_at >= 0 && at[i] > env.switch_log[1][switch_at],
                    "the switch arm was not deferred");
        expect_that(tags[i].fall_edge && env.arm_fall(1, at[i]), "switch arm on the old edge");
        for (int j = i + 1; j < at.size(); j++) begin
          if (tags[j].epoch != epoch) bad_order++;
        end
      end
    end
    expect_that(bad_order == 0, $sformatf("%0d old-epoch arms after the switch arm", bad_order));
    expect_that(pulse_done[1] > measured + 3,
                $sformatf("%0d measurements around the edge change", pulse_done[1] - measured));

    pulse_on[1] = 0;
    env.set_shadow(1, make_cfg(1, 0, 96, 10, 2000, 0));
    env.commit_at(env.now() + 2, 4'b0010);
    epoch++;
    seq_cycles(50);
    wait_idle(1);
  endtask

  // cycle in which the response to the arm of cycle 'at' reached the DUT
  function longint response_after(int unsigned channel, longint at);
    foreach (env.record_log[channel][i]) begin
      if (env.record_log[channel][i] > at) return env.record_log[channel][i];
    end
    return NEVER;
  endfunction

  // Gate-by-partner totalize: the counted channel follows its partner's ticks and every tick
  // stamp of the partner triggers it on its own edge with the partner's tag. Pairs are formed
  // from stopped channels, joined while the partner runs, and broken with a trigger waiting.
  task total_partner_cases();
    kt_ch_cfg_t cfg;
    longint     w;
    longint     x;
    longint     at[$];
    kt_tag_t    tags[$];
    int         triggered;
    int         bad;
    int unsigned sent_before;

    wait_all_idle();
    seq_reset();
    env.set_signal(0, SIGNAL_FAST, 96);
    env.set_signal(3, SIGNAL_FAST, 96);
    env.set_shadow(0, make_cfg(0, 1, 240, 4, 2000, 0));
    cfg            = make_cfg(3, 1, 960, 1, 2000, 1);
    cfg.mode       = MODE_TOTAL;
    cfg.arm_source = ARM_PARTNER;
    cfg.partner    = 0;
    env.set_shadow(3, cfg);
    total_target[0] = 3;
    total_fall      = 1;
    sent_before     = total_sent;
    w               = env.now() + 2;
    env.commit_at(w, 4'b1001);
    epoch++;
    seq_cycles(3 + 240 * 16);

    // both start together: the counted channel's first arm is its boundary arm in w + 3
    expect_that(env.first_switch(0, w) == w + 2 && env.first_switch(3, w) == w + 3,
                $sformatf("partner and counted channel switched in %0d and %0d",
                          env.first_switch(0, w), env.first_switch(3, w)));
    arms_in(3, w + 3, env.now() - 40, at, tags);
    expect_that(at.size() > 0 && at[0] == w + 3 && tags[0].kind == TAG_MEAS &&
                tags[0].boundary && tags[0].epoch_switch && tags[0].fall_edge,
                "counted channel did not start with its boundary arm in w + 3");
    triggered = 0;
    bad       = 0;
    foreach (at[i]) begin
      if (tags[i].kind == TAG_TRIG) begin
        triggered++;
        if (!tags[i].fall_edge || !env.arm_fall(3, at[i]) || tags[i].epoch != epoch ||
            longint'(tags[i].gate) > (at[i] - w - 3) / 960) begin
          bad++;
        end
      end
    end
    expect_that(triggered >= 12 && bad == 0,
                $sformatf("counted channel: %0d triggered arms, %0d wrong", triggered, bad));
    expect_that(total_sent - sent_before >= 12, "partner stamps sent too few triggers");

    // the counted channel runs alone on its own schedule, then joins the running partner at
    // the partner's switching boundary
    env.set_shadow(0, make_cfg(0, 1, 240, 4, 2000, 0));
    env.set_shadow(3, make_cfg(3, 1, 300, 4, 2000, 1));
    env.commit_at(env.now() + 2, 4'b1001);
    epoch++;
    seq_cycles(100);
    wait_idle(3);
    total_target[0] = -1;
    seq_cycles(600);
    env.set_shadow(0, make_cfg(0, 1, 200, 5, 2000, 0));
    env.set_shadow(3, cfg);
    total_target[0] = 3;
    w               = env.now() + 2;
    env.commit_at(w, 4'b1001);
    epoch++;
    seq_cycles(1200);
    x = env.first_switch(0, w);
    expect_that(x > w + 2 && env.first_switch(3, w) == x,
                $sformatf("join at %0d, partner switch at %0d", env.first_switch(3, w), x));
    expect_that(env.arm_tag(3, env.first_arm(3, x)).epoch_switch, "join arm without the switch");

    // break the pair with a trigger waiting: the counted channel's arm hangs, the partner stops,
    // and the trigger goes out ahead of the deferred switch arm, which carries the gate index of
    // the latest tick merged into it. The stop falls 43 cycles after a tick of channel 0, so the
    // switch arm has no boundary flag, although later boundary ticks merge into it.
    env.macro[3].forced_gap.push_back(NEVER);
    x = next_on(x, 200, env.now() + 10);
    seq_cycles(x + 40 - env.now());
    expect_that(env.model[3].trig_wait, "no trigger waiting on the counted channel");
    env.set_shadow(0, make_cfg(0, 0, 200, 5, 2000, 0));
    env.set_shadow(3, make_cfg(3, 1, 480, 2, 2000, 0));
    w = env.now() + 1;
    env.commit_at(w, 4'b1001);
    epoch++;
    seq_cycles(2400);
    arms_in(3, w + 2, env.now(), at, tags);
    expect_that(env.first_switch(3, w) == w + 2, "counted channel did not switch in w + 2");
    expect_that(at.size() >= 2 && tags[0].kind == TAG_TRIG && tags[1].kind == TAG_MEAS &&
                !tags[1].boundary && tags[1].epoch_switch &&
                longint'(tags[1].gate) == (at[1] - w - 2) / 960 && tags[1].epoch == epoch &&
                !tags[1].fall_edge,
                "after the break, the trigger and then the switch arm");
    total_target[0] = -1;
    env.set_shadow(3, make_cfg(3, 0, 480, 2, 2000, 0));
    env.commit_at(env.now() + 2, 4'b1000);
    epoch++;
    wait_all_idle();
  endtask

  // Time interval with a silent A: every B stamp is ahead of A's records and re-arms B, so each
  // B tick starts a chain of re-arms, and B's deferred tick arms go out between the links.
  // Triggers that arrive while others wait are held and armed in order, and none is lost.
  task ti_chain_cases();
    kt_ch_cfg_t cfg;
    longint     from;
    longint     at[$];
    kt_tag_t    tags[$];
    int         rearms;
    int unsigned sent_before;
    int unsigned behind_before;

    stop_all();
    seq_reset();
    env.set_signal(0, SIGNAL_DEAD, 96);
    env.set_signal(1, SIGNAL_FAST, 96);
    cfg         = make_cfg(0, 1, 96, 10, 20000, 0);
    cfg.mode    = MODE_TI;
    cfg.partner = 1;
    env.set_shadow(0, cfg);
    cfg         = follower_cfg(1, 0);
    cfg.timeout = 20000;
    env.set_shadow(1, cfg);
    env.commit_at(env.now() + 2, 4'b0011);
    epoch++;
    seq_cycles(20);
    sent_before   = ti_sent;
    behind_before = env.tally.trig_behind;
    from          = env.now();
    ti_rearm[1]   = 1;
    seq_cycles(4000);
    ti_rearm[1] = 0;
    seq_cycles(400);
    arms_in(1, from, env.now(), at, tags);
    rearms = 0;
    foreach (tags[i]) if (tags[i].kind == TAG_TRIG) rearms++;
    expect_that(rearms == int'(ti_sent - sent_before) && rearms > 100,
                $sformatf("B: %0d re-arms sent, %0d armed", ti_sent - sent_before, rearms));
    // Above a latency of 4 responses come at least 10 cycles apart, so no two meet.
    if (latency <= 4) begin
      expect_that(env.tally.trig_behind > behind_before,
                  "no re-arm arrived while another waited");
    end
    stop_all();
  endtask

  // Timeouts past the lower half of the counter, one with that half zero when it loads: the
  // dead channels are disarmed exactly TIMEOUT cycles after their arms.
  task long_timeouts();
    longint w;
    longint first;

    wait_all_idle();
    env.set_signal(1, SIGNAL_DEAD, 96);
    env.set_signal(2, SIGNAL_DEAD, 96);
    env.set_shadow(1, make_cfg(1, 1, 96_000, 1, 65_576, 0));
    env.set_shadow(2, make_cfg(2, 1, 96_000, 1, 65_536, 1));
    w = env.now() + 2;
    env.commit_at(w, 4'b0110);
    epoch++;
    first = w + 3;
    env.wait_until(first + 65_576 + 20);
    expect_that(env.first_arm(1, w) == first && env.first_disarm(1, first) == first + 65_576,
                $sformatf("TIMEOUT 65,576: disarm in %0d, expected %0d",
                          env.first_disarm(1, first), first + 65_576));
    expect_that(env.first_arm(2, w) == first && env.first_disarm(2, first) == first + 65_536,
                $sformatf("TIMEOUT 65,536: disarm in %0d, expected %0d",
                          env.first_disarm(2, first), first + 65_536));
    env.set_shadow(1, make_cfg(1, 0, 96_000, 1, 65_576, 0));
    env.set_shadow(2, make_cfg(2, 0, 96_000, 1, 65_536, 1));
    env.commit_at(env.now() + 2, 4'b0110);
    epoch++;
    wait_all_idle();
  endtask

  // A commit names every channel paired with a named one, as commit validation requires.
  function logic [NUM_CH-1:0] close_mask(logic [NUM_CH-1:0] mask);
    logic [NUM_CH-1:0] closed;
    closed = mask;
    for (int round = 0; round < NUM_CH; round++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (env.active[c].arm_source == ARM_PARTNER || env.active[c].mode == MODE_RATIO ||
            env.active[c].mode == MODE_TI) begin
          if (closed[c] || closed[env.active[c].partner]) begin
            closed[c]                     = 1'b1;
            closed[env.active[c].partner] = 1'b1;
          end
        end
      end
    end
    for (int c = 0; c < NUM_CH; c++) if (closed[c] && env.locked[c]) return '0;
    return closed;
  endfunction

  // own-schedule settings of a random commit, in a mode that may refuse calibration arms
  function kt_ch_cfg_t random_cfg(int unsigned channel, tb_settings_item item);
    kt_ch_cfg_t cfg;
    kt_mode_e   modes[4] = '{MODE_RECIP, MODE_LSQ, MODE_PULSE, MODE_RAW};
    cfg      = make_cfg(channel, item.enable, item.sample, item.gate, item.timeout, item.fall,
                        1'($urandom_range(1, 0)));
    cfg.mode = modes[$urandom_range(3, 0)];
    return cfg;
  endfunction

  task random_phase(int unsigned commits);
    tb_settings_item   item;
    logic [NUM_CH-1:0] mask;
    longint            w;
    longint            last_w;
    longint            first_tick;
    item   = new();
    last_w = env.now();
    env.junk = 1;
    // Most draws find a named channel still pending and are dropped. While no random commit has
    // made a channel join a partner, up to 40 more are drawn, each once every channel is idle and
    // with a pair formed.
    for (int unsigned i = 0;
         i < commits || (env.tally.joins == directed_joins && i < commits + 40); i++) begin
      random_side_inputs($urandom_range(300, 1));
      if (i >= commits) wait_all_idle();
      if (i == commits / 2) begin
        env.junk = 0;
        env.request_reset(longint'($urandom_range(6, 2)));
        env.wait_cycles(1);
        start_after_reset(first_tick);
        last_w = env.now();
        env.junk = 1;
        continue;
      end
      mask = '0;
      for (int c = 0; c < NUM_CH; c++) begin
        if (!env.locked[c] && $urandom_range(1, 0) == 1) mask[c] = 1'b1;
      end
      mask = close_mask(mask);
      if (mask == '0) continue;
      for (int c = 0; c < NUM_CH; c++) begin
        if (mask[c]) begin
          void'(item.randomize());
          env.set_shadow(c, random_cfg(c, item));
          env.set_signal(c, signal_e'(item.signal), longint'(item.sample));
        end
      end
      // mostly, two of the named channels form a pair
      if ($countones(mask) >= 2 && (i >= commits || $urandom_range(2, 0) != 0)) begin
        int unsigned primary;
        int unsigned follower;
        kt_ch_cfg_t  cfg;
        do primary = $urandom_range(NUM_CH - 1, 0); while (!mask[primary]);
        do follower = $urandom_range(NUM_CH - 1, 0); while (!mask[follower] || follower == primary);
        cfg        = env.shadow[primary];
        cfg.enable = 1;
        if ($urandom_range(1, 0) == 0) begin
          cfg.mode    = MODE_TI;
          cfg.partner = CH_W'(follower);
        end
        env.set_shadow(primary, cfg);
        cfg            = env.shadow[follower];
        cfg.enable     = 1;
        cfg.arm_source = ARM_PARTNER;
        cfg.partner    = CH_W'(primary);
        cfg.mode       = kt_mode_e'($urandom_range(5, 2));
        // now and then B of a time interval pair keeps its own schedule
        if (env.shadow[primary].mode == MODE_TI && $urandom_range(3, 0) == 0) begin
          cfg.arm_source = ARM_OWN;
        end
        env.set_shadow(follower, cfg);
      end
      w      = later(env.now() + 2 + longint'($urandom_range(3, 0)), last_w + 2);
      last_w = w;
      env.commit_at(w, mask);
    end
    env.junk = 0;
    for (int k = 0; k < NUM_CH; k++) begin
      env.cal_want[k]  = 0;
      env.cal_quiet[k] = 0;
    end
  endtask

  // Wait some cycles while one channel at a time asks for calibration arms and triggers
  // arrive now and then on running channels without one waiting.
  task random_side_inputs(int unsigned cycles);
    int unsigned c;
    kt_tag_t     trig;
    for (int unsigned i = 0; i < cycles; i++) begin
      if ($urandom_range(199, 0) == 0) begin
        for (int k = 0; k < NUM_CH; k++) env.cal_want[k] = 0;
        if ($urandom_range(3, 0) != 0) env.cal_want[$urandom_range(NUM_CH - 1, 0)] = 1;
      end
      if ($urandom_range(149, 0) == 0) begin
        c = $urandom_range(NUM_CH - 1, 0);
        env.cal_quiet[c] = !env.cal_quiet[c];
      end
      if ($urandom_range(63, 0) == 0) begin
        c = $urandom_range(NUM_CH - 1, 0);
        if (env.model[c].running && !env.model[c].trig_wait && env.quiet_settled(c)) begin
          trig              = '0;
          trig.kind         = TAG_TRIG;
          trig.epoch        = $urandom();
          trig.gate         = $urandom();
          trig.fall_edge    = 1'($urandom_range(1, 0));
          trig.stream       = 1'($urandom_range(1, 0));
          env.trigger(c, trig);
        end
      end
      env.wait_cycles(1);
    end
  endtask

  task drain();
    longint limit;
    limit = env.now() + 60000;
    while (env.busy() && env.now() < limit) env.wait_cycles(1);
    expect_that(!env.busy(), "commits still pending at the end");
    env.wait_cycles(100);
  endtask

  // every case the run is meant to reach must have been reached
  function void require_cases();
    tb_tally t;
    t = env.tally;
    expect_that(t.deferred_arms > 0, "no deferred arm");
    expect_that(t.merged_arms > 0, "no merged ticks");
    expect_that(t.late_arms > 0, "no tick arm with the late bit");
    expect_that(t.stop_tick_counted > 0, "no stop in the cycle of an own tick");
    expect_that(t.merged_boundaries > 0, "no merged boundary tick");
    expect_that(t.multi_boundaries > 0, "no arm with two boundaries merged");
    expect_that(t.timeout_disarms > 0, "no timeout disarm");
    expect_that(t.response_at_timeout > 0, "no response at the timeout edge");
    expect_that(t.disarm_races > 0, "no disarm racing a capture");
    expect_that(t.stop_disarms > 0, "no stop with an arm outstanding");
    expect_that(t.stops_idle > 0, "no stop without an arm outstanding");
    expect_that(t.starts > 0, "no start");
    expect_that(t.starts_off > 0, "no commit to a channel that stays off");
    expect_that(t.boundary_switches > 0, "no switch at a boundary");
    expect_that(t.switches_at_w2 > 0, "no switch at w + 2");
    expect_that(t.boundaries_at_w1 > 0, "no boundary in w + 1 passed over");
    expect_that(t.deferred_switch_arms > 0, "no deferred switch arm");
    expect_that(t.resets >= 2, "fewer than two resets in traffic");
    if (expect_window) expect_that(t.window_held > 0, "no arm held by the reset window");
    if (expect_rearm) expect_that(t.rearm_held > 0, "no arm held by the four-cycle rule");
    if (expect_wrap) expect_that(t.coarse_wraps > 0, "coarse count never wrapped");
    expect_that(t.cal_slot_arms > 0, "no calibration arm in a slot");
    expect_that(t.cal_defer_arms > 0, "no calibration arm after a deferred tick");
    expect_that(t.cal_quiet_arms > 0, "no calibration arm of a triggered channel");
    expect_that(t.late_after_cal > 0, "no late arm after a calibration arm");
    expect_that(t.cal_aborts > 0, "no calibration arm aborted by a stop");
    expect_that(t.trig_arms > 0, "no triggered arm");
    expect_that(t.trig_ahead > 0, "no triggered arm ahead of a deferred tick");
    expect_that(t.joins > 0, "no channel joined a partner");
    expect_that(t.orphans > 0, "no channel switched off a stopped partner");
    expect_that(t.holds > 0 && t.hold_deferred > 0, "no pulse width hold deferred a tick");
    expect_that(t.joins > directed_joins,
                $sformatf("no join under the random commits (%0d joins in the directed cases)",
                          directed_joins));
    expect_that(t.chain_joins > 0, "no join of a channel that left its partner");
    expect_that(t.leave_joins > 0, "no switch on a partner's join");
    expect_that(t.cut_switches > 0, "no switch cut between the old schedule's boundaries");
    expect_that(t.stop_ticks_followed > 0, "no follower armed on its partner's stop tick");
    expect_that(t.moves_on_stop > 0 && t.moves_on_join > 0 && t.moves_to_leader > 0,
                "no move of a follower on each cause");
    expect_that(t.moved_ticks > 0 && t.moved_cal_arms > 0,
                "no tick or calibration arm taken after a move");
    expect_that(t.move_old_ticks > 0 && t.moved_old_arms > 0,
                "no old partner's tick in the cycle of a move, or none deferred across it");
  endfunction

  // A stop in the cycle of an own tick still counts that tick, so the first arm after the next
  // start carries a tick number two above the last arm before the stop. It runs last, so that
  // the cases before it keep their timing.
  task stop_on_tick();
    longint w;
    longint w_other;
    longint tick;
    stop_all();
    env.set_shadow(2, make_cfg(2, 0, 480, 2, 40, 0));
    env.commit_at(env.now() + 2, 4'b0100);
    epoch++;
    env.wait_until(env.now() + 100);
    wait_idle(2);
    env.set_shadow(2, make_cfg(2, 1, 480, 2, 40, 0));
    w = env.now() + 2;
    env.commit_at(w, 4'b0100);
    epoch++;
    tick = w + 3 + 480;
    wait_idle(2);
    env.set_shadow(2, make_cfg(2, 0, 480, 2, 40, 0));
    env.commit_at(tick - 2, 4'b0100);
    epoch++;
    env.wait_until(tick + 60);
    expect_that(env.first_switch(2, tick - 2) == tick && env.first_arm(2, w + 4) == NEVER,
                "channel 2 stop in the cycle of its tick");
    env.set_shadow(2, make_cfg(2, 1, 480, 2, 40, 0));
    w_other = env.now() + 2;
    env.commit_at(w_other, 4'b0100);
    epoch++;
    env.wait_until(w_other + 60);
    expect_that(env.first_arm(2, w_other) == w_other + 3 && env.arm_tag(2, w_other + 3).tick
                == env.arm_tag(2, w + 3).tick + TICK_W'(2),
                $sformatf("tick number after a stop on a tick: %0d, before the stop %0d",
                          env.arm_tag(2, w_other + 3).tick, env.arm_tag(2, w + 3).tick));
    wait_idle(2);
    env.set_shadow(2, make_cfg(2, 0, 480, 2, 40, 0));
    env.commit_at(env.now() + 2, 4'b0100);
    epoch++;
    env.wait_until(env.now() + 40);
  endtask

  task main(int unsigned commits);
    directed();
    cal_four_at_96();
    cal_never_idle();
    cal_stop_outstanding();
    cal_start_deferred();
    trigger_cases();
    pair_cases();
    chain_cases();
    move_cases();
    cal_triggered_channels();
    pulse_cases();
    pulse_hold_cases();
    total_partner_cases();
    ti_chain_cases();
    long_timeouts();
    directed_joins = env.tally.joins;
    random_phase(commits);
    drain();
    stop_on_tick();
    require_cases();
  endtask
endclass
