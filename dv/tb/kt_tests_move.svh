// Top-level tests of a follower moved to another partner

// Channel 1 follows channel 2 and one commit moves it to channel 3, whose
// switching boundary is some 78,000 cycles off, while channel 2 stops (stop
// form) or joins channel 0 at channel 0's near boundary (join form). From
// that stop or join on, channel 1 must be armed on every tick of channel 3's
// schedule under its old epoch, keep the gate it has open, and switch at
// channel 3's boundary, where its switch stamp closes that gate flagged
// short. The calibration form runs the join form with a calibration run
// collecting on channel 1, which must take no calibration arm in w + 2 and
// after that only arms in slots clear of channel 3's ticks and, up to the
// join, of channel 2's.
class kt_test_move_cases extends kt_test_edge_cases;

  localparam int unsigned FAR_SAMPLE = 2_000;
  localparam int unsigned FAR_GATE = 40;
  localparam int unsigned MOVE_TIMEOUT = 3_000;

  function new(kt_env env, string scenario);
    super.new(env, scenario);
  endfunction

  function longint unsigned budget();
    return scenario == "switch_wait_cal" || scenario == "mode_interval_moved_epoch" ? 600_000 : 400_000;
  endfunction

  task body();
    env.model.stream.keep_history = 1'b1;
    collect(4'b1111);
    fork
      watch_arms();
    join_none
    case (scenario)
      "switch_move_stop": move_stop();
      "switch_move_join": move_join(1'b0);
      "switch_move_cal": move_join(1'b1);
      "switch_wait_cal": wait_calibration();
      "mode_interval_moved_epoch": moved_epoch();
      default: env.fail($sformatf("no scenario %s", scenario));
    endcase
  endtask

  // longest gap between arms of one schedule's tick plus TIMEOUT and the deferral of a tick arm
  function longint unsigned arm_bound(longint unsigned sample);
    return sample + longint'(MOVE_TIMEOUT) + 6 + longint'(env.cfg.fe_latency);
  endfunction

  // The ticks of a schedule with sample interval `sample` and a tick in
  // `anchor`, from `from` up to and excluding `to`, and how many of them
  // found no measurement arm of channel ch in their own cycle.
  function int unsigned ticks_missed(int ch, longint unsigned anchor, longint unsigned sample, longint unsigned from,
                                     longint unsigned to, output int unsigned ticks,
                                     output longint unsigned first_missed);
    int unsigned missed = 0;
    longint unsigned tick = anchor;
    ticks = 0;
    first_missed = kt_ref_pkg::NEVER;
    while (tick >= from + sample) tick -= sample;
    while (tick < from) tick += sample;
    for (; tick < to; tick += sample) begin
      ticks++;
      if (arm_from(ch, tick) == tick) continue;
      missed++;
      if (first_missed == kt_ref_pkg::NEVER) first_missed = tick;
    end
    return missed;
  endfunction

  // The checks that every form makes on channel 1 from the move up to its
  // switch in `switch_at`, and on the gate that the switch stamp closes.
  task check_move(longint unsigned w, longint unsigned move_at, longint unsigned switch_at, int unsigned old_epoch,
                  string what);
    longint unsigned bound = arm_bound(longint'(FAR_SAMPLE));
    longint unsigned waited;
    longint unsigned since;
    longint unsigned first_missed;
    int unsigned ticks;
    int unsigned missed;
    kt_result_t list[$];

    // armed on channel 3's ticks, never longer apart than the bound
    waited = longest_wait(1, w + 2, switch_at - 1, since);
    env.note($sformatf("%s: channel 1's longest wait for an arm from w + 2 to %0d is %0d cycles, from %0d (bound %0d)",
                       what, switch_at, waited, since, bound));
    env.check(waited <= bound, $sformatf("%s: channel 1 enabled but not armed for %0d cycles from cycle %0d (bound %0d)",
                                         what, waited, since, bound));
    missed = ticks_missed(1, switch_at, longint'(FAR_SAMPLE), move_at, switch_at, ticks, first_missed);
    env.note($sformatf("%s: %0d ticks of channel 3 from the move in %0d to the switch, %0d without an arm of channel 1",
                       what, ticks, move_at, missed));
    env.check(ticks >= 15, $sformatf("%s: %0d ticks of channel 3 in the wait", what, ticks));
    env.check(missed == 0, $sformatf("%s: channel 1 not armed on %0d of channel 3's %0d ticks after the move, first in %0d",
                                     what, missed, ticks, first_missed));

    // switch on channel 3's boundary tick, with channel 3
    env.check(arm_from(1, switch_at) == switch_at,
              $sformatf("%s: channel 1's switch arm in %0d, channel 3's switching boundary in %0d", what,
                        arm_from(1, switch_at), switch_at));
    env.check(arm_from(3, switch_at) == switch_at,
              $sformatf("%s: channel 3 armed in %0d on its switching boundary %0d", what, arm_from(3, switch_at),
                        switch_at));

    // the gate open at the move holds its stamps and closes short on the switch stamp
    read_epoch(1, old_epoch, list);
    env.check(list.size() > 0, $sformatf("%s: channel 1 has results of epoch %0d", what, old_epoch));
    if (list.size() == 0) return;
    env.note($sformatf("%s: channel 1's last gate of epoch %0d: gate %0d, %0d samples, flags 0x%03h", what, old_epoch,
                       list[$].gate, list[$].samples, list[$].header.flags));
    env.check(list[$].header.flags.short_gate,
              $sformatf("%s: channel 1's last gate of epoch %0d closed short by its switch", what, old_epoch));
    env.check(list[$].samples >= ticks + 2,
              $sformatf("%s: channel 1's last gate of epoch %0d holds %0d stamps, the %0d ticks of the wait need %0d",
                        what, old_epoch, list[$].samples, ticks, ticks + 2));
    env.check(env.model.reached("move_tick") >= ticks,
              $sformatf("reached: the model armed channel 1 on %0d ticks of a new partner's schedule",
                        env.model.reached("move_tick")));
  endtask

  // Channel 2 on its own schedule (S = 300, G = 4), channel 1 following it
  // with the same settings, and channel 3 on its own (S = 2,000, G = 40),
  // all near 10 MHz and started by one COMMIT 0xE. One tick after channel
  // 3's first boundary a COMMIT 0xE stops channel 2 and moves channel 1 to
  // partner 3.
  task move_stop();
    localparam int unsigned NEAR_SAMPLE = 300;
    localparam int unsigned NEAR_GATE = 4;
    longint unsigned boundary;
    longint unsigned switch_at;
    longint unsigned w;
    int unsigned old_epoch;
    bit ok;
    setup_rings();
    env.continuity_strict = 1'b0;
    signal(1, 9.9e6, 1.0e-6, 3.0);
    signal(2, 10.1e6, -1.0e-6, 3.0);
    signal(3, 10.0e6, 2.0e-6, 3.0);
    env.settings[2] = recip(2, NEAR_SAMPLE, NEAR_GATE, 10.1e6, MOVE_TIMEOUT);
    env.settings[1] = recip(1, NEAR_SAMPLE, NEAR_GATE, 9.9e6, MOVE_TIMEOUT);
    env.settings[1].arm_source = 1'b1;
    env.settings[1].partner = 2'd2;
    env.settings[3] = recip(3, FAR_SAMPLE, FAR_GATE, 10.0e6, MOVE_TIMEOUT);
    start_named(4'b1110, ok);
    if (!ok) return;
    old_epoch = env.model.channels[1].epoch;
    boundary = arm_from(3, 0);
    env.check(boundary != kt_ref_pkg::NEVER && next_boundary(3) == boundary + longint'(FAR_SAMPLE * FAR_GATE),
              $sformatf("channel 3's first boundary in %0d, next in %0d", boundary, next_boundary(3)));

    env.set_channel(2, disabled(env.settings[2]));
    env.settings[1].partner = 2'd3;
    env.set_channel(1, env.settings[1]);
    env.set_channel(3, env.settings[3]);
    commit_at(4'b1110, boundary + longint'(FAR_SAMPLE), ok, w);
    if (!ok) return;
    switch_at = boundary + longint'(FAR_SAMPLE * FAR_GATE);
    env.note($sformatf("commit written in %0d, channel 3's boundary in %0d, switching boundary in %0d", w, boundary,
                       switch_at));
    env.check(w == boundary + longint'(FAR_SAMPLE), $sformatf("reached: commit in %0d, one tick after channel 3's boundary %0d",
                                                    w, boundary));

    env.wait_until_cycle(switch_at + 10);
    expect_done(4'b1110, w, switch_at - w + 200, "channel 1 moved from a stopped partner", ok);
    if (!ok) return;
    env.check(arm_from(2, w + 3) == kt_ref_pkg::NEVER, "channel 2 arms nothing after its stop");
    env.wait_cycles(3 * longint'(FAR_SAMPLE));
    check_move(w, w + 2, switch_at, old_epoch, "stop form");
    stop_and_drain(4'b1110, "follower moved from a stopped partner");
    expect_all_out(4'b1110, "follower moved from a stopped partner");
  endtask

  // Channel 0 on its own schedule (S = 300, G = 4), channel 2 on its own (S
  // = 316, G = 4) with channel 1 following it, and channel 3 on its own (S =
  // 2,000, G = 40). A COMMIT 0xF makes channel 2 follow channel 0 and moves
  // channel 1 to channel 3, with channel 0's switching boundary j a few
  // hundred cycles off and clear of the ticks of channels 2 and 3, and
  // channel 3's switching boundary at least 40,000 cycles after it. Channel
  // 2 joins channel 0 in j, which is the move. In the calibration form
  // channel 0 starts only after a calibration run has begun, so that the
  // run goes to channel 1 and collects through the wait.
  task move_join(bit calibrate);
    localparam int unsigned NEAR_SAMPLE = 300;
    localparam int unsigned NEAR_GATE = 4;
    localparam int unsigned OLD_SAMPLE = 316;
    longint unsigned target;
    longint unsigned join_at;
    longint unsigned switch_at;
    longint unsigned w;
    longint unsigned started;
    longint unsigned old_tick;
    int unsigned old_epoch;
    int unsigned want_cycles = 0;
    string form = calibrate ? "calibration form" : "join form";
    bit ok;
    setup_rings();
    env.continuity_strict = 1'b0;
    signal(0, 10.2e6, 1.0e-6, 3.0);
    signal(1, 9.9e6, -1.0e-6, 3.0);
    signal(2, 10.1e6, -2.0e-6, 3.0);
    signal(3, 10.0e6, 2.0e-6, 3.0);
    env.settings[0] = recip(0, NEAR_SAMPLE, NEAR_GATE, 10.2e6, MOVE_TIMEOUT);
    env.settings[2] = recip(2, OLD_SAMPLE, NEAR_GATE, 10.1e6, MOVE_TIMEOUT);
    env.settings[1] = recip(1, OLD_SAMPLE, NEAR_GATE, 9.9e6, MOVE_TIMEOUT);
    env.settings[1].arm_source = 1'b1;
    env.settings[1].partner = 2'd2;
    env.settings[3] = recip(3, FAR_SAMPLE, FAR_GATE, 10.0e6, MOVE_TIMEOUT);
    if (calibrate) begin
      // with channel 0 stopped the first run goes to channel 1
      start_named(4'b1110, ok);
      if (!ok) return;
      background_calibration(12, 300, 400_000);
      started = env.sys.cycle;
      while (!env.model.calib.want(1, env.sys.cycle - 1) && env.sys.cycle < started + 5_000) env.wait_cycles(1);
      env.check(env.model.calib.want(1, env.sys.cycle - 1), "a calibration run wants channel 1 before the move");
      start_named(4'b0001, ok);
    end else begin
      start_named(4'b1111, ok);
    end
    if (!ok) return;
    started = env.sys.cycle;

    env.settings[2].arm_source = 1'b1;
    env.settings[2].partner = 2'd0;
    env.settings[1].partner = 2'd3;
    for (int ch = 0; ch < NUM_CH; ch++) env.set_channel(ch, env.settings[ch]);

    // j clear of the ticks of channels 2 and 3, channel 3's boundary far after it
    forever begin
      longint unsigned tick;
      bit clear;
      env.wait_cycles(1);
      target = env.sys.cycle + 2 * write_latency;
      join_at = next_boundary(0);
      while (join_at < target + 2) join_at += longint'(NEAR_SAMPLE * NEAR_GATE);
      switch_at = next_boundary(3);
      while (switch_at < target + 2) switch_at += longint'(FAR_SAMPLE * FAR_GATE);
      clear = join_at >= target + 100 && switch_at >= join_at + 40_000;
      tick = env.model.channels[3].next_tick;
      while (tick < join_at + 60) begin
        if (tick + 60 > join_at) clear = 1'b0;
        tick += longint'(FAR_SAMPLE);
      end
      tick = env.model.channels[2].next_tick;
      while (tick < join_at + 8) begin
        if (tick + 60 > join_at) clear = 1'b0;
        tick += longint'(OLD_SAMPLE);
      end
      if (clear) break;
      if (env.sys.cycle > started + 40_000) begin
        env.fail($sformatf("%s: no commit cycle found clear of the ticks of channels 2 and 3", form));
        return;
      end
    end
    old_tick = env.model.channels[2].next_tick;
    old_epoch = env.model.channels[1].epoch;
    commit_at(4'b1111, target, ok, w);
    if (!ok) return;
    env.note($sformatf("%s: commit written in %0d (aimed at %0d), channel 0's switching boundary in %0d, channel 3's in %0d",
                       form, w, target, join_at, switch_at));
    env.check(w + 40 <= join_at, $sformatf("reached: %s commit in %0d well before channel 0's boundary %0d", form, w,
                                           join_at));
    if (w + 40 > join_at) return;

    while (env.sys.cycle < switch_at + 10) begin
      @(negedge env.sys.clk);
      if (env.sys.cycle > join_at && env.sys.cycle < switch_at && env.model.calib.want(1, env.sys.cycle - 1))
        want_cycles++;
    end
    expect_done(4'b1111, w, switch_at - w + 200, $sformatf("%s: channel 1 moved from a joining partner", form), ok);
    if (!ok) return;

    // channel 2 joins channel 0 in j, and channel 1 stays on channel 2's ticks up to then
    env.check(arm_from(0, join_at) == join_at && arm_from(2, join_at) == join_at,
              $sformatf("%s: channels 0 and 2 armed in %0d and %0d on channel 0's switching boundary %0d", form,
                        arm_from(0, join_at), arm_from(2, join_at), join_at));
    begin
      int unsigned ticks;
      longint unsigned first_missed;
      int unsigned missed = ticks_missed(1, old_tick, longint'(OLD_SAMPLE), w + 2, join_at, ticks, first_missed);
      env.check(missed == 0, $sformatf("%s: channel 1 not armed on %0d of channel 2's %0d ticks before the join, first in %0d",
                                       form, missed, ticks, first_missed));
    end
    env.wait_cycles(3 * longint'(FAR_SAMPLE));
    check_move(w, join_at, switch_at, old_epoch, form);
    if (calibrate) check_move_calibration(w, old_tick, longint'(OLD_SAMPLE), join_at, switch_at, want_cycles, form);
    stop_and_drain(4'b1111, "follower moved from a joining partner");
    expect_all_out(4'b1111, "follower moved from a joining partner");
  endtask

  // Channel 0 on its own schedule (S = 960, G = 10) with channel 1 following
  // it, and channel 3 on its own (S = 2,000, G = 60), with a calibration run
  // collecting on channel 1. A COMMIT 0xB just after a boundary of channel 3
  // keeps channel 0 running and makes channel 1 follow channel 3. Channel 1
  // never moves, and it waits some 120,000 cycles for channel 3's switching
  // boundary, taking calibration arms clear of the ticks of both schedules.
  task wait_calibration();
    localparam int unsigned OLD_SAMPLE = 960;
    localparam int unsigned OLD_GATE = 10;
    localparam int unsigned NEW_GATE = 60;
    longint unsigned span = 4 + longint'(env.cfg.fe_latency);
    longint unsigned started;
    longint unsigned boundary;
    longint unsigned switch_at;
    longint unsigned anchor;
    longint unsigned first_missed;
    longint unsigned w;
    int unsigned want_cycles = 0;
    int unsigned during = 0;
    int unsigned misplaced = 0;
    int unsigned ticks;
    int unsigned missed;
    bit ok;
    setup_rings();
    env.continuity_strict = 1'b0;
    signal(0, 10.2e6, 1.0e-6, 3.0);
    signal(1, 9.9e6, -1.0e-6, 3.0);
    signal(3, 10.0e6, 2.0e-6, 3.0);

    // a run on channel 1 while channel 0 is still stopped
    env.settings[1] = recip(1, OLD_SAMPLE, OLD_GATE, 9.9e6, MOVE_TIMEOUT);
    env.settings[3] = recip(3, FAR_SAMPLE, NEW_GATE, 10.0e6, MOVE_TIMEOUT);
    start_named(4'b1010, ok);
    if (!ok) return;
    background_calibration(14, 300, 600_000);
    started = env.sys.cycle;
    while (!env.model.calib.want(1, env.sys.cycle - 1) && env.sys.cycle < started + 5_000) env.wait_cycles(1);
    env.check(env.model.calib.want(1, env.sys.cycle - 1), "reached: a calibration run wants channel 1");

    // channel 1 joins channel 0 as channel 0 starts
    env.settings[0] = recip(0, OLD_SAMPLE, OLD_GATE, 10.2e6, MOVE_TIMEOUT);
    env.settings[1].arm_source = 1'b1;
    env.settings[1].partner = 2'd0;
    start_named(4'b0011, ok);
    if (!ok) return;
    env.check(env.model.channels[1].follows_partner(), "channel 1 follows channel 0 before the commit");

    // commit just after a boundary of channel 3
    env.settings[1].partner = 2'd3;
    for (int ch = 0; ch < NUM_CH; ch++) env.set_channel(ch, env.settings[ch]);
    boundary = next_boundary(3);
    while (boundary < env.sys.cycle + 2 * write_latency + 20) boundary += longint'(FAR_SAMPLE * NEW_GATE);
    commit_at(4'b1011, boundary + 40, ok, w);
    if (!ok) return;
    switch_at = boundary + longint'(FAR_SAMPLE * NEW_GATE);
    env.note($sformatf("commit written in %0d, channel 3's boundary in %0d, switching boundary in %0d", w, boundary,
                       switch_at));
    env.check(w > boundary && w + 1_000 < boundary + longint'(FAR_SAMPLE),
              $sformatf("reached: commit in %0d just after channel 3's boundary %0d", w, boundary));
    while (env.sys.cycle < switch_at + 10) begin
      @(negedge env.sys.clk);
      if (env.sys.cycle > w + 2 && env.sys.cycle < switch_at && env.model.calib.want(1, env.sys.cycle - 1))
        want_cycles++;
    end
    expect_done(4'b1011, w, switch_at - w + 200, "channel 1 waits for channel 3", ok);
    if (!ok) return;
    env.wait_cycles(3 * longint'(FAR_SAMPLE));

    // on channel 0's ticks up to the join, which is on channel 3's switching boundary
    anchor = env.model.channels[0].next_tick;
    missed = ticks_missed(1, anchor, longint'(OLD_SAMPLE), w + 2, switch_at, ticks, first_missed);
    env.check(!env.model.channels[1].moving() && env.model.channels[0].running,
              "channel 0 kept running and channel 1 never moved");
    env.check(missed == 0, $sformatf("channel 1 not armed on %0d of channel 0's %0d ticks in the wait, first in %0d",
                                     missed, ticks, first_missed));
    env.check(arm_from(1, switch_at) == switch_at && arm_from(3, switch_at) == switch_at,
              $sformatf("channels 1 and 3 armed in %0d and %0d, channel 3's switching boundary in %0d",
                        arm_from(1, switch_at), arm_from(3, switch_at), switch_at));

    // calibration arms in the wait, in slots clear of both schedules
    for (int i = 0; i < arm_log[1].size(); i++) begin
      longint unsigned arm = arm_log[1][i];
      longint unsigned old_distance;
      longint unsigned new_distance;
      if (!cal_log[1][i] || arm < w + 2 || arm >= switch_at) continue;
      during++;
      old_distance = (anchor - arm) % longint'(OLD_SAMPLE);
      new_distance = (switch_at - arm) % longint'(FAR_SAMPLE);
      if (arm % 8 != 0 || old_distance < span || new_distance < span) begin
        misplaced++;
        env.note($sformatf("calibration arm of channel 1 in %0d, %0d cycles before a tick of channel 0, %0d before one of channel 3",
                           arm, old_distance, new_distance));
      end
    end
    env.note($sformatf("%0d calibration arms of channel 1 in the wait from %0d to %0d, cal_want high in %0d cycles",
                       during, w + 2, switch_at, want_cycles));
    env.check(want_cycles > 0, "reached: a run wanted channel 1 in the wait");
    env.check(arms_between(1, w + 2, w + 2, 1'b1) == 0,
              $sformatf("channel 1 took a calibration arm in w + 2 (%0d)", w + 2));
    env.check(during > 0, $sformatf("channel 1 took no calibration arm in the %0d cycles it waited for channel 3",
                                    switch_at - w - 2));
    env.check(misplaced == 0, $sformatf("%0d calibration arms of channel 1 outside a slot or with a tick in their span",
                                        misplaced));
    stop_and_drain(4'b1011, "follower waiting for a new partner");
    expect_all_out(4'b1011, "follower waiting for a new partner");
  endtask

  // Channel 2 is a time interval A with B = channel 3 (epoch e), and channel
  // 1 a streaming mode 0 follower of channel 0 (a newer epoch e'). A COMMIT
  // 0xF stops channels 0 and 3, gives channel 2 partner 1, and makes channel
  // 1 a non-streaming follower of channel 2, so channel 1 moves onto channel
  // 2's schedule in w + 2 under e'. Both inputs fall silent before tick T -
  // S, where T is channel 2's switching boundary, and come back after T with
  // channel 1's edge first. Channel 1's stamp of T - S (e', tick_channel 2)
  // then reaches kt_seq after A's switch in kt_timebase and before A's stamp
  // of that tick. It must be of class other, so it neither re-arms channel 1
  // under e' nor ends a measurement of channel 2. Three rounds bring channel
  // 1 back at different distances after T.
  task moved_epoch();
    localparam int unsigned SAMPLE = 480;
    localparam int unsigned GATE = 4;
    real hz = tick_hz(SAMPLE);
    int unsigned offsets[3] = '{20, 110, 260};
    int unsigned hazard_rounds = 0;
    rings.keep_stream = 1'b1;
    setup_rings();
    env.continuity_strict = 1'b0;
    foreach (offsets[round]) begin
      longint unsigned boundary;
      longint unsigned w;
      bit [31:0] interval_epoch;
      bit [31:0] follower_epoch;
      bit [31:0] switch_epoch;
      int unsigned hazards = env.model.reached("ti_newer_epoch_not_active");
      int unsigned ahead = env.model.reached("ti_newer_epoch_not_active_ahead");
      int unsigned rearms = env.model.reached("ti_newer_epoch_not_active_rearm");
      int unsigned ended = env.model.reached("ti_newer_epoch_not_active_ended");
      int unsigned first_stamp = env.model.newer_epoch_stamps.size();
      int unsigned newer;
      int unsigned marker_at = 0;
      int unsigned stale = 0;
      int unsigned rearmed = 0;
      bit hazard_streamed = 1'b0;
      bit [63:0] last_stamp_ts = '0;
      srec_t stream_round[$];
      kt_result_t list[$];
      kt_result_t switched[$];
      bit ok;

      // the pair, then the follower under a newer epoch
      signal(0, hz);
      signal(1, 2.0 * hz);
      signal(2, 2.0 * hz);
      signal(3, 2.0 * hz);
      interval_pair(2, 3, SAMPLE, GATE, hz, 150);

      // Channel 2's active settings still name channel 1 after a round, so
      // the start names 1 as well, stopped and armed on its own, or PAIRING
      // refuses it.
      env.settings[1] = disabled(recip(1, SAMPLE, GATE, 2.0 * hz, SAMPLE + 20_000));
      start_named(4'b1110, ok);
      if (!ok) return;
      interval_epoch = env.model.channels[2].epoch;
      env.settings[0] = recip(0, SAMPLE, GATE, hz, SAMPLE + 20_000);
      env.settings[1] = recip(1, SAMPLE, GATE, 2.0 * hz, SAMPLE + 20_000);
      env.settings[1].arm_source = 1'b1;
      env.settings[1].partner = 2'd0;
      env.settings[1].stream = 1'b1;
      start_named(4'b0011, ok);
      if (!ok) return;
      follower_epoch = env.model.channels[1].epoch;
      align_input(2, 2, 30);
      align_input(3, 2, 60);
      env.wait_cycles(4 * SAMPLE * GATE);

      // commit two ticks or more ahead of channel 2's boundary T
      env.settings[0] = disabled(env.settings[0]);
      env.settings[3] = disabled(env.settings[3]);
      env.settings[2].partner = 2'd1;
      env.settings[1].partner = 2'd2;
      env.settings[1].stream = 1'b0;
      for (int ch = 0; ch < NUM_CH; ch++) env.set_channel(ch, env.settings[ch]);
      boundary = next_boundary(2);
      while (boundary < env.sys.cycle + 2 * write_latency + 3 * SAMPLE) boundary += longint'(SAMPLE * GATE);
      commit_at(4'b1111, boundary - 2 * SAMPLE - 100, ok, w);
      if (!ok) return;

      // both inputs silent over tick T - S, channel 1 back first
      env.wait_until_cycle(boundary - longint'(SAMPLE) - 20);
      restart_input(1, real'(boundary + longint'(offsets[round])) + 0.5);
      restart_input(2, real'(boundary + longint'(offsets[round]) + 150) + 0.5);
      env.wait_until_cycle(boundary + 2_000);
      switch_epoch = env.model.channels[1].epoch;
      env.check(env.model.channels[1].moving() == 1'b0 && switch_epoch != follower_epoch &&
                env.model.channels[2].epoch == switch_epoch,
                $sformatf("round %0d: channels 1 and 2 switched to epoch %0d in %0d", round, switch_epoch, boundary));
      env.check(follower_epoch > interval_epoch, $sformatf("round %0d: follower epoch %0d newer than A's %0d",
                                                           round, follower_epoch, interval_epoch));
      signal(1, 2.0 * hz);
      signal(2, 2.0 * hz);
      align_input(2, 2, 30);
      align_input(1, 2, 60);
      env.wait_results(2, 2, 40_000, "time interval after the move");
      stop_channels(4'b1111, 40_000);
      env.wait_cycles(2_000);
      rings.service_all();

      // the stream after channel 1's marker of the switch
      foreach (rings.stream_seen[i]) begin
        srec_t record = rings.stream_seen[i];
        if (record.channel != 1) continue;
        if (record.kind == SREC_MARKER && record.epoch == switch_epoch[7:0]) marker_at = i + 1;
        else if (marker_at != 0 && record.epoch == follower_epoch[7:0]) stale++;
      end
      stream_round = rings.stream_seen;
      rings.stream_seen.delete();
      env.check(marker_at != 0, $sformatf("round %0d: channel 1's marker of epoch %0d in the stream", round,
                                          switch_epoch));
      env.check(stale == 0, $sformatf("round %0d: %0d records of channel 1 with epoch %0d after its epoch %0d marker",
                                      round, stale, follower_epoch, switch_epoch));

      // the model's account of the stamps of epoch e' that met A
      newer = env.model.reached("ti_newer_epoch_not_active") - hazards;
      env.check(env.model.reached("ti_newer_epoch_not_active_ahead") == ahead,
                $sformatf("round %0d: the model classed %0d of the %0d stamps of epoch %0d ahead", round,
                          env.model.reached("ti_newer_epoch_not_active_ahead") - ahead, newer, follower_epoch));
      env.check(env.model.reached("ti_newer_epoch_not_active_rearm") == rearms,
                $sformatf("round %0d: the model re-armed channel 1 on %0d of the %0d stamps of epoch %0d", round,
                          env.model.reached("ti_newer_epoch_not_active_rearm") - rearms, newer, follower_epoch));
      env.check(env.model.reached("ti_newer_epoch_not_active_ended") == ended,
                $sformatf("round %0d: the model ended %0d measurements of channel 2 on the stamps of epoch %0d", round,
                          env.model.reached("ti_newer_epoch_not_active_ended") - ended, follower_epoch));

      // Channel 1 sends no arm of epoch e' after the one of that stamp, so a
      // later stamp of e' in the stream can only answer a re-arm.
      for (int i = first_stamp; i < env.model.newer_epoch_stamps.size(); i++) begin
        kt_ref_pkg::kt_ref_crossing stamp = env.model.newer_epoch_stamps[i];
        if (stamp.channel == 1 && stamp.tag.epoch == follower_epoch) last_stamp_ts = stamp.ts;
      end
      foreach (stream_round[i]) begin
        srec_t record = stream_round[i];
        if (newer == 0 || record.channel != 1 || record.kind != kt_ref_pkg::SREC_STAMP ||
            record.epoch != follower_epoch[7:0])
          continue;
        if (record.time_stamp == last_stamp_ts) hazard_streamed = 1'b1;
        else if ($signed(record.time_stamp - last_stamp_ts) > 0) rearmed++;
      end
      env.check(newer == 0 || hazard_streamed,
                $sformatf("round %0d: channel 1's stamp of epoch %0d at 0x%016h in the stream", round, follower_epoch,
                          last_stamp_ts));
      env.check(rearmed == 0, $sformatf("round %0d: %0d stamps of channel 1 with epoch %0d after the one that met A",
                                        round, rearmed, follower_epoch));

      // ambiguous measurements of channel 2, none of them ended by such a stamp
      read_epoch(2, interval_epoch, list);
      read_epoch(2, switch_epoch, switched);
      list = {list, switched};
      env.check(switched.size() > 0, $sformatf("round %0d: channel 2 has results of epoch %0d", round, switch_epoch));
      foreach (list[i]) begin
        kt_ref_gate_sums sums = env.model.channels[2].interval_gates.find(list[i].epoch, list[i].gate);
        longint unsigned expected = sums == null ? 0 : sums.ambiguous - sums.newer_epoch_ended;
        if (list[i].header.flags.no_data && sums == null) continue;
        env.check(longint'(list[i].samples) == expected,
                  $sformatf("round %0d: channel 2 epoch %0d gate %0d has %0d ambiguous measurements, the model %0d, %0d of them ended by a stamp of epoch %0d",
                            round, list[i].epoch, list[i].gate, list[i].samples, sums == null ? 0 : sums.ambiguous,
                            sums == null ? 0 : sums.newer_epoch_ended, follower_epoch));
      end

      env.note($sformatf("round %0d: T = %0d, channel 1 back at T + %0d, %0d stamps of epoch %0d met A's active epoch %0d",
                         round, boundary, offsets[round], newer, follower_epoch, switch_epoch));
      if (newer > 0) hazard_rounds++;
    end
    env.note($sformatf("rounds that reached the hazard: %0d of %0d", hazard_rounds, $size(offsets)));
    env.check(hazard_rounds > 0, "reached: a moved follower's stamp of an older commit met A's new epoch");
    env.check(check_interval(2, "moved follower's old epoch") > 0, "time interval results compared");
  endtask

  // Channel 1 waits for its switch from w + 2. It takes no calibration arm
  // in w + 2, and every later one in the wait is in a slot whose span holds
  // no tick of channel 3 and, up to the move, none of the old partner's own
  // schedule (a tick every `old_sample` cycles from `old_tick`).
  task check_move_calibration(longint unsigned w, longint unsigned old_tick, longint unsigned old_sample,
                              longint unsigned move_at, longint unsigned switch_at, int unsigned want_cycles,
                              string what);
    longint unsigned span = 4 + longint'(env.cfg.fe_latency);
    int unsigned early = 0;
    int unsigned after = 0;
    int unsigned misplaced = 0;
    env.check(arms_between(1, w + 2, w + 2, 1'b1) == 0,
              $sformatf("%s: channel 1 took a calibration arm in w + 2 (%0d)", what, w + 2));
    for (int i = 0; i < arm_log[1].size(); i++) begin
      longint unsigned arm = arm_log[1][i];
      bit old_tick_near;
      bit new_tick_near;
      if (!cal_log[1][i] || arm < w + 3 || arm >= switch_at) continue;
      if (arm < move_at) early++;
      else after++;
      old_tick_near = tick_in_span(old_tick, old_sample, arm, span, move_at);
      new_tick_near = tick_in_span(switch_at, longint'(FAR_SAMPLE), arm, span, switch_at + 1);
      if (arm % 8 != 0 || old_tick_near || new_tick_near) begin
        misplaced++;
        env.note($sformatf("%s: calibration arm of channel 1 in %0d, tick of channel 2 in its span %0b, of channel 3 %0b",
                           what, arm, old_tick_near, new_tick_near));
      end
    end
    env.note($sformatf("%s: %0d calibration arms of channel 1 from w + 3 to the move in %0d, %0d from there to the switch in %0d, cal_want high in %0d cycles after the move",
                       what, early, move_at, after, switch_at, want_cycles));
    env.check(want_cycles > 0, $sformatf("reached: %s: a run wanted channel 1 after the move", what));
    env.check(after > 0, $sformatf("%s: channel 1 took no calibration arm in the %0d cycles from the move to its switch",
                                   what, switch_at - move_at));
    env.check(misplaced == 0, $sformatf("%s: %0d calibration arms of channel 1 outside a slot or with a tick of channel 2 or 3 in their span",
                                        what, misplaced));
  endtask
endclass

class kt_test_list_move;
  static function kt_test create(string name, kt_env env);
    case (name)
      "switch_move_stop", "switch_move_join", "switch_move_cal", "switch_wait_cal",
          "mode_interval_moved_epoch": begin
        kt_test_move_cases test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
