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

  task random_phase(int unsigned commits);
    tb_settings_item   item;
    logic [NUM_CH-1:0] mask;
    longint            w;
    longint            last_w;
    longint            first_tick;
    item   = new();
    last_w = env.now();
    env.junk = 1;
    for (int unsigned i = 0; i < commits; i++) begin
      env.wait_cycles($urandom_range(300, 1));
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
      if (mask == '0) continue;
      for (int c = 0; c < NUM_CH; c++) begin
        if (mask[c]) begin
          void'(item.randomize());
          env.set_shadow(c, make_cfg(c, item.enable, item.sample, item.gate, item.timeout,
                                     item.fall));
          env.set_signal(c, signal_e'(item.signal), longint'(item.sample));
        end
      end
      w      = later(env.now() + 2 + longint'($urandom_range(3, 0)), last_w + 2);
      last_w = w;
      env.commit_at(w, mask);
    end
    env.junk = 0;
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
  endfunction

  task main(int unsigned commits);
    directed();
    random_phase(commits);
    drain();
    require_cases();
  endtask
endclass
