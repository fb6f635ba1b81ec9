// Top-level tests of paired channels that switch together

class kt_test_switch_cases extends kt_test_gate;

  // every arm at the ports, by channel
  longint unsigned arm_log[NUM_CH][$];
  bit cal_log[NUM_CH][$];

  // cycles from the call of a COMMIT write to its completion, when the bus is free
  longint unsigned write_latency = 6;

  function new(kt_env env, string scenario);
    super.new(env, scenario);
  endfunction

  function longint unsigned budget();
    if (scenario == "switch_counted_cal") return 1_500_000;
    return 600_000;
  endfunction

  task body();
    env.model.stream.keep_history = 1'b1;
    collect(4'b1111);
    fork
      watch_arms();
    join_none
    case (scenario)
      "switch_leader_stop_join": leader_stop_join();
      "switch_leave_partner_join": leave_partner_join();
      "switch_stop_tick_gate": stop_tick_gate();
      "switch_trigger_chains": trigger_chains();
      "switch_counted_cal": counted_cal();
      "switch_counted_cal_join": counted_cal_join(0);
      "switch_counted_cal_join_own": counted_cal_join(1);
      "switch_counted_cal_join_third": counted_cal_join(2);
      default: env.fail($sformatf("no scenario %s", scenario));
    endcase
  endtask

  // arms as the macros see them

  task watch_arms();
    forever begin
      @(negedge env.sys.clk);
      if (env.sys.in_reset) continue;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (env.fe[ch].vif.arm !== 1'b1) continue;
        arm_log[ch].push_back(env.sys.cycle);
        cal_log[ch].push_back(env.fe[ch].vif.cal === 1'b1);
      end
    end
  endtask

  // the first measurement arm of channel ch in cycle `from` or later, NEVER if none
  function longint unsigned arm_from(int ch, longint unsigned from);
    for (int i = 0; i < arm_log[ch].size(); i++)
      if (arm_log[ch][i] >= from && !cal_log[ch][i]) return arm_log[ch][i];
    return kt_ref_pkg::NEVER;
  endfunction

  function int unsigned arms_between(int ch, longint unsigned from, longint unsigned to, bit cal);
    int unsigned count = 0;
    for (int i = 0; i < arm_log[ch].size(); i++)
      if (arm_log[ch][i] >= from && arm_log[ch][i] <= to && cal_log[ch][i] == cal) count++;
    return count;
  endfunction

  // A tick of the schedule with sample interval `sample` and a tick in
  // `anchor` falls in cycles `from` to `from + span - 1`, counting only ticks
  // before `limit`.
  function bit tick_in_span(longint unsigned anchor, longint unsigned sample, longint unsigned from,
                            longint unsigned span, longint unsigned limit);
    longint unsigned tick = anchor;
    while (tick >= from + sample) tick -= sample;
    while (tick < from) tick += sample;
    return tick < from + span && tick < limit;
  endfunction

  // Writes COMMIT so that the write completes in cycle `target` when the bus
  // is free. Result reads pause meanwhile, so that no other access holds the
  // bus. The measured latency steers the next timed write.
  task commit_at(bit [3:0] mask, longint unsigned target, output bit accepted, output longint unsigned w);
    bit [3:0] code;
    int unsigned retries;
    env.collecting = 1'b0;
    while (env.servicing || env.host.busy) @(negedge env.sys.clk);
    if (target > env.sys.cycle + write_latency) env.wait_until_cycle(target - write_latency);
    env.host.next_gap = 0;
    begin
      longint unsigned call = env.sys.cycle;
      env.commit(mask, 1'b0, accepted, code, w);
      if (accepted) write_latency = w - call;
    end
    env.collecting = 1'b1;
    if (!accepted && code == REFUSE_ROOM) begin
      env.note("timed commit refused with ROOM, written again");
      commit_retry(mask, 1'b0, accepted, code, w, retries);
    end
    env.check(accepted, $sformatf("%s: commit of mask 0x%0h accepted (code %0d)", scenario, mask, code));
  endtask

  // PENDING clears for the commit no later than w + limit. A commit that
  // never completes locks its channels, so the caller ends the test then.
  task expect_done(bit [3:0] mask, longint unsigned w, longint unsigned limit, string what, output bit done);
    bit [31:0] pending;
    bit err;
    do env.read_reg(REG_PENDING, pending, err);
    while ((pending[3:0] & mask) != 0 && env.sys.cycle < w + limit + 2_000);
    done = (pending[3:0] & mask) == 0;
    env.check(done && env.sys.cycle <= w + limit + 8,
              $sformatf("%s: commit written in %0d, PENDING 0x%0h in cycle %0d (limit w + %0d)", what, w,
                        pending[3:0], env.sys.cycle, limit));
  endtask

  // Results of one epoch in the order the result ring held them. Two closes a
  // few cycles apart can both pass through the window before software reads
  // it, so the ring is read first.
  task read_epoch(int ch, int unsigned epoch, output kt_result_t list[$]);
    while (rings.busy) env.wait_cycles(1);
    rings.service_all();
    list.delete();
    foreach (rings.ring_results[ch][i])
      if (rings.ring_results[ch][i].epoch == epoch) list.push_back(rings.ring_results[ch][i]);
  endtask

  // Channel ch's first measurement arm from `cycle` on is in `cycle`, or,
  // when a calibration arm's span covers that cycle, in the first cycle the
  // channel is free again.
  function bit arm_in(int ch, longint unsigned cycle, string what);
    longint unsigned expected = cycle;
    longint unsigned seen;
    longint unsigned span = 4 + longint'(env.cfg.fe_latency);
    for (int i = 0; i < arm_log[ch].size(); i++)
      if (cal_log[ch][i] && arm_log[ch][i] <= cycle && arm_log[ch][i] + span > cycle) expected = arm_log[ch][i] + span;
    seen = arm_from(ch, cycle);
    env.check(seen == expected, $sformatf("%s: channel %0d armed first in cycle %0d, expected %0d", what, ch,
                                          seen == kt_ref_pkg::NEVER ? 0 : seen, expected));
    return seen == expected;
  endfunction

  // channel ch has neither armed nor received a response since `quiet` cycles before `at`
  function bit idle_around(int ch, longint unsigned at, longint unsigned quiet);
    kt_ref_pkg::kt_ref_channel model = env.model.channels[ch];
    if (model.armed_ever && model.last_arm + quiet > at) return 1'b0;
    return model.free_at(at);
  endfunction

  // Channel 2 leads channel 1, and channel 3 runs its own schedule. One
  // commit stops 2, puts 1 on its own schedule and makes 3 follow 1. Channel
  // 1 switches in w + 2 with a boundary arm, and 3 joins it on that tick,
  // closing its old gate flagged short. The write is timed so that every
  // channel is free in w + 2.
  task leader_stop_join();
    localparam int unsigned ROUNDS = 4;
    int unsigned reached = 0;
    bit ok;
    setup_rings();
    env.continuity_strict = 1'b0;
    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned target;
      longint unsigned w;
      int unsigned old_epoch;
      int unsigned new_epoch;
      int unsigned joins = env.model.reached("join_on_partner_stop_switch");
      kt_result_t list[$];
      signal(1, 9.7e6 + 0.1e6 * real'(round), 1.0e-6, 3.0);
      signal(2, 10.3e6, -1.0e-6, 3.0);
      signal(3, 10.1e6 - 0.2e6 * real'(round), 2.0e-6, 3.0);
      env.settings[2] = recip(2, 1_297, 5, 10.3e6, 3_000);
      env.settings[1] = recip(1, 1_297, 5, 9.7e6, 3_000);
      env.settings[1].arm_source = 1'b1;
      env.settings[1].partner = 2'd2;
      env.settings[3] = recip(3, 568, 21, 10.1e6, 3_000);
      start_named(4'b1110, ok);
      if (!ok) return;
      old_epoch = env.epoch;
      env.wait_cycles(uint64_t'($urandom_range(4_000, 2_000)));

      env.set_channel(2, disabled(env.settings[2]));
      env.settings[1] = recip(1, 96, 71, 9.7e6, 3_000);
      env.set_channel(1, env.settings[1]);
      env.settings[3].arm_source = 1'b1;
      env.settings[3].partner = 2'd1;
      env.set_channel(3, env.settings[3]);

      // w + 2 clear of every tick and response of channels 1 to 3
      target = env.sys.cycle + 40;
      forever begin
        bit clear = 1'b1;
        for (int ch = 1; ch < NUM_CH; ch++) begin
          longint unsigned tick = env.model.channels[schedule_of(ch)].next_tick;
          if (tick <= target + 2 + 8) clear = 1'b0;
          if (!idle_around(ch, target + 2, 60)) clear = 1'b0;
        end
        if (clear) break;
        target++;
        if (target > env.sys.cycle + 3_000) break;
      end
      commit_at(4'b1110, target, ok, w);
      if (!ok) return;
      new_epoch = env.epoch;
      env.note($sformatf("round %0d: commit written in %0d (aimed at %0d)", round, w, target));
      expect_done(4'b1110, w, 120, "leader stops, follower leaves, third joins", ok);
      if (!ok) return;

      // arms at the ports
      begin
        bit one = arm_in(1, w + 2, "channel 1 switches on its own schedule");
        bit three = arm_in(3, w + 2, "channel 3 joins channel 1 on its switch");
        env.check(arm_from(2, w + 2) == kt_ref_pkg::NEVER, "channel 2 arms nothing after its stop");
        if (one && three && env.model.reached("join_on_partner_stop_switch") > joins) reached++;
      end
      env.wait_cycles(96 * 71 * 2 + 600);

      // channel 3 closed its old gate short and counts gates of channel 1
      read_epoch(3, old_epoch, list);
      env.check(list.size() > 0 && list[$].header.flags.short_gate,
                $sformatf("round %0d: channel 3's last gate of epoch %0d flagged short", round, old_epoch));
      read_epoch(3, new_epoch, list);
      env.check(list.size() >= 2 && list[0].gate == 0 && list[1].gate == 1,
                $sformatf("round %0d: channel 3 has %0d gates of epoch %0d from gate 0", round, list.size(),
                          new_epoch));
      read_epoch(1, new_epoch, list);
      env.check(list.size() >= 2 && list[0].gate == 0 && list[1].gate == 1,
                $sformatf("round %0d: channel 1 has %0d gates of epoch %0d from gate 0", round, list.size(),
                          new_epoch));
      stop_channels(4'b1010, 20_000);
      env.wait_cycles(1_500);
    end
    stop_and_drain(4'b1111, "leader stops under a joining channel");
    expect_all_out(4'b1111, "leader stops under a joining channel");
    env.note($sformatf("rounds with both switches in w + 2: %0d of %0d", reached, ROUNDS));
    env.check(reached >= ROUNDS - 1, "reached: a channel joined a follower that switched on its leader's stop");
  endtask

  // Channel 0 waits from w + 2 for its switch in `switch_at`. It takes no
  // calibration arm in w + 2, and every later one in the wait is in a slot
  // whose span holds no tick of channel 2's own schedule (S = 1,000, a
  // boundary in `own_boundary`) or of channel 3's (S = 96).
  function void check_leave_calibration(int round, longint unsigned w, longint unsigned own_boundary,
                                        longint unsigned switch_at, int unsigned want_cycles);
    longint unsigned span = 4 + longint'(env.cfg.fe_latency);
    int unsigned during = 0;
    int unsigned misplaced = 0;
    env.check(arms_between(0, w + 2, w + 2, 1'b1) == 0,
              $sformatf("round %0d: channel 0 took a calibration arm in w + 2 (%0d)", round, w + 2));
    for (int i = 0; i < arm_log[0].size(); i++) begin
      longint unsigned arm = arm_log[0][i];
      bit old_tick_near;
      bit new_tick_near;
      if (!cal_log[0][i] || arm < w + 3 || arm >= switch_at) continue;
      during++;
      old_tick_near = tick_in_span(own_boundary, 1_000, arm, span, switch_at);
      new_tick_near = tick_in_span(switch_at, 96, arm, span, switch_at + 1);
      if (arm % 8 != 0 || old_tick_near || new_tick_near) begin
        misplaced++;
        env.note($sformatf("round %0d: calibration arm of channel 0 in %0d, tick of channel 2 in its span %0b, of channel 3 %0b",
                           round, arm, old_tick_near, new_tick_near));
      end
    end
    env.note($sformatf("round %0d: %0d calibration arms of channel 0 in the wait from %0d to %0d, cal_want high in %0d cycles",
                       round, during, w + 2, switch_at, want_cycles));
    env.check(misplaced == 0, $sformatf("round %0d: %0d calibration arms of channel 0 outside a slot or with a tick of channel 2 or 3 in their span",
                                        round, misplaced));
  endfunction

  // Channel 2 leads channel 0. One commit makes 2 follow channel 3 and puts
  // 0 on its own schedule. Channel 0 switches when 2 joins 3: in w + 3 when
  // the commit starts 3 (form A), and at 3's switching boundary when 3 keeps
  // running, even though a boundary of 2's own schedule comes first (form
  // B). From the first form B on, calibration runs, and channel 0 takes
  // calibration arms in the wait only clear of both schedules.
  task leave_partner_join();
    localparam int unsigned ROUNDS = 6;
    int unsigned reached[2] = '{0, 0};
    int unsigned waiting_want = 0;
    bit ok;
    setup_rings();
    env.continuity_strict = 1'b0;
    for (int round = 0; round < ROUNDS; round++) begin
      bit running_three = round % 2 == 1;
      longint unsigned target;
      longint unsigned w;
      longint unsigned switch_at;
      longint unsigned own_boundary = 0;
      longint unsigned started;
      int unsigned old_epoch;
      int unsigned new_epoch;
      int unsigned leaves = env.model.reached("leave_on_partner_join");
      kt_result_t list[$];
      signal(2, 10.2e6 - 0.1e6 * real'(round), 1.0e-6, 3.0);
      signal(0, 9.8e6 + 0.1e6 * real'(round), -1.0e-6, 3.0);
      signal(3, 10.0e6, 2.0e-6, 3.0);
      // with 3 running, S = 1,000 keeps 2's ticks moving against 3's boundaries
      env.settings[2] = recip(2, running_three ? 1_000 : 960, running_three ? 4 : 40, 10.2e6, 3_000);
      env.settings[0] = recip(0, 960, 40, 9.8e6, 3_000);
      env.settings[0].arm_source = 1'b1;
      env.settings[0].partner = 2'd2;
      env.settings[3] = recip(3, 96, running_three ? 100 : 10, 10.0e6, 3_000);
      env.settings[3].enable = running_three;
      // channel 2's active settings may still name 3 from the last round, so 3 is always named
      start_named(4'b1101, ok);
      if (!ok) return;
      old_epoch = env.epoch;
      started = env.sys.cycle;

      env.wait_cycles(running_three ? 2_000 : uint64_t'($urandom_range(2_000, 100)));
      env.settings[3].enable = 1'b1;
      env.set_channel(3, env.settings[3]);
      env.settings[2].arm_source = 1'b1;
      env.settings[2].partner = 2'd3;
      env.set_channel(2, env.settings[2]);
      env.settings[0] = recip(0, 500, 4, 9.8e6, 3_000);
      env.set_channel(0, env.settings[0]);

      // The switch cycle clear of channel 2's ticks, which channel 0 takes as
      // well, and with 3 running a boundary of 2's own schedule before it.
      forever begin
        longint unsigned sample = longint'(env.model.channels[2].active[kt_ref_pkg::S_SAMPLE]);
        longint unsigned tick = env.model.channels[2].next_tick;
        longint unsigned at;
        bit clear = 1'b1;
        env.wait_cycles(1);
        target = env.sys.cycle + 2 * write_latency;
        at = running_three ? next_boundary(3) : target + 3;
        if (running_three) begin
          own_boundary = next_boundary(2);
          clear = own_boundary > target + 40 && own_boundary + 60 < at && at < target + 6_000;
        end
        for (longint unsigned t = tick > sample ? tick - sample : 0; t < at + 8; t += sample)
          if (t + 60 > at) clear = 1'b0;
        if (clear) break;
        if (env.sys.cycle > started + 40_000) begin
          env.fail($sformatf("round %0d: no commit cycle found clear of channel 2's ticks", round));
          return;
        end
      end
      // The first calibration run since reset goes to channel 0, so it wants
      // channel 0 while that waits for its switch.
      if (round == 1) background_calibration(12, 300, 400_000);
      commit_at(4'b1101, target, ok, w);
      if (!ok) return;
      new_epoch = env.epoch;
      // with 3 running, its switching boundary is its first boundary from w + 2
      switch_at = running_three ? next_boundary(3) : w + 3;
      env.note($sformatf("round %0d (%s): commit written in %0d, switch expected in %0d, 2's own boundary %0d",
                         round, running_three ? "3 running" : "3 starts", w, switch_at, own_boundary));
      if (running_three) begin
        env.check(own_boundary > w + 2 && own_boundary < switch_at,
                  $sformatf("round %0d: a boundary of channel 2's own schedule (%0d) between w + 2 and %0d", round,
                            own_boundary, switch_at));
        while (env.sys.cycle < switch_at) begin
          @(negedge env.sys.clk);
          if (env.sys.cycle > w + 2 && env.model.calib.want(0, env.sys.cycle - 1)) waiting_want++;
        end
        check_leave_calibration(round, w, own_boundary, switch_at, waiting_want);
        env.wait_until_cycle(switch_at + 10);
      end
      expect_done(4'b1101, running_three ? switch_at : w, 120, "a follower leaves a channel that joins another", ok);
      if (!ok) return;
      begin
        bit three = arm_in(3, switch_at, "channel 3's first tick under the new settings");
        bit lead = arm_in(2, switch_at, "channel 2 joins channel 3");
        bit follow = arm_in(0, switch_at, "channel 0 goes on its own schedule when channel 2 joins 3");
        if (three && lead && follow && env.model.reached("leave_on_partner_join") > leaves)
          reached[running_three]++;
      end
      if (running_three)
        env.check(arms_between(0, own_boundary, own_boundary, 1'b0) == 1,
                  $sformatf("round %0d: channel 0 still armed on channel 2's own boundary in %0d", round,
                            own_boundary));
      env.wait_cycles(500 * 4 * 2 + 1_500);

      // channel 0's gates of the new epoch start at the switch
      read_epoch(0, new_epoch, list);
      env.check(list.size() >= 2 && list[0].gate == 0 && list[1].gate == 1,
                $sformatf("round %0d: channel 0 has %0d gates of epoch %0d from gate 0", round, list.size(),
                          new_epoch));
      if (list.size() > 0)
        env.check(list[0].open_ts >= 64'(switch_at) << 16,
                  $sformatf("round %0d: channel 0's gate 0 opens at 0x%016h, before its switch in %0d", round,
                            list[0].open_ts, switch_at));
      read_epoch(0, old_epoch, list);
      env.check(list.size() > 0, $sformatf("round %0d: channel 0 closed its gate of epoch %0d", round, old_epoch));
      stop_channels(4'b1101, 20_000);
      env.wait_cycles(1_500);
    end
    crosswise();
    stop_and_drain(4'b1111, "follower leaves a joining leader");
    expect_all_out(4'b1111, "follower leaves a joining leader");
    env.note($sformatf("rounds with the three switches in one cycle: %0d with 3 starting, %0d with 3 running",
                       reached[0], reached[1]));
    env.check(reached[0] >= ROUNDS / 2 - 1, "reached: a follower switched as its leader joined a starting channel");
    env.check(reached[1] >= ROUNDS / 2 - 1,
              "reached: a follower switched as its leader joined a running channel after its own boundary");
    env.note($sformatf("cycles in which a run wanted channel 0 while it waited for its switch: %0d", waiting_want));
    env.check(waiting_want > 0, "reached: a run wanted the follower while it waited for its leader's join");
  endtask

  // Two pairs swap crosswise: 0 follows 1 and 2 follows 3, and one commit
  // puts 0 and 2 on their own schedules, 1 to follow 2 and 3 to follow 0.
  // All four switch at the first boundary tick of 1, the partner of the
  // lower-numbered follower, in w + 2 or later.
  task crosswise();
    localparam int unsigned ROUNDS = 2;
    int unsigned reached = 0;
    bit ok;
    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned target;
      longint unsigned w;
      longint unsigned switch_at;
      longint unsigned started;
      int unsigned rings_before = env.model.reached("switch_swap_crosswise");
      for (int ch = 0; ch < NUM_CH; ch++) signal(ch, 9.6e6 + 0.2e6 * real'(ch), 1.0e-6 * real'(ch - 1), 3.0);
      env.settings[1] = recip(1, 1_000, 4, 9.8e6, 3_000);
      env.settings[3] = recip(3, 960, 5, 10.2e6, 3_000);
      env.settings[0] = recip(0, 1_000, 4, 9.6e6, 3_000);
      env.settings[0].arm_source = 1'b1;
      env.settings[0].partner = 2'd1;
      env.settings[2] = recip(2, 960, 5, 10.0e6, 3_000);
      env.settings[2].arm_source = 1'b1;
      env.settings[2].partner = 2'd3;
      start_named(4'b1111, ok);
      if (!ok) return;
      started = env.sys.cycle;
      env.wait_cycles(uint64_t'($urandom_range(3_000, 1_000)));

      env.settings[0] = recip(0, 500, 4, 9.6e6, 3_000);
      env.settings[2] = recip(2, 700, 3, 10.0e6, 3_000);
      env.settings[1].arm_source = 1'b1;
      env.settings[1].partner = 2'd2;
      env.settings[3].arm_source = 1'b1;
      env.settings[3].partner = 2'd0;
      for (int ch = 0; ch < NUM_CH; ch++) env.set_channel(ch, env.settings[ch]);

      // 1's boundary clear of the ticks of 3, which 2 takes as well
      forever begin
        longint unsigned sample = longint'(env.model.channels[3].active[kt_ref_pkg::S_SAMPLE]);
        longint unsigned tick = env.model.channels[3].next_tick;
        bit clear;
        env.wait_cycles(1);
        target = env.sys.cycle + 2 * write_latency;
        switch_at = next_boundary(1);
        clear = switch_at > target + 40;
        for (longint unsigned t = tick > sample ? tick - sample : 0; t < switch_at + 8; t += sample)
          if (t + 60 > switch_at) clear = 1'b0;
        if (clear) break;
        if (env.sys.cycle > started + 40_000) begin
          env.fail($sformatf("crosswise round %0d: no commit cycle found clear of channel 3's ticks", round));
          return;
        end
      end
      commit_at(4'b1111, target, ok, w);
      if (!ok) return;
      env.note($sformatf("crosswise round %0d: commit written in %0d, switch expected at 1's boundary in %0d", round, w,
                         switch_at));
      env.wait_until_cycle(switch_at + 10);
      expect_done(4'b1111, switch_at, 120, "two pairs swap crosswise", ok);
      if (!ok) return;
      begin
        bit all = 1'b1;
        for (int ch = 0; ch < NUM_CH; ch++)
          all &= arm_in(ch, switch_at, $sformatf("crosswise round %0d: channel %0d switches at 1's boundary", round, ch));
        if (all && env.model.reached("switch_swap_crosswise") > rings_before) reached++;
      end
      env.wait_cycles(4_000);
      for (int ch = 0; ch < NUM_CH; ch++) env.settings[ch].enable = 1'b0;
      start_named(4'b1111, ok);
      if (!ok) return;
      env.wait_cycles(1_500);
    end
    env.check(reached == ROUNDS, $sformatf("reached: %0d crosswise swaps with all four switches at 1's boundary",
                                           reached));
  endtask

  // Channel 1 follows channel 2. One commit stops 2, moves 1 to channel 3
  // and starts 3, written in w = b - 2 for a boundary tick b of 2. Channel 1
  // is armed on that tick, which closes its gate and opens the next, so the
  // two last gates of the old epoch carry two indices.
  task stop_tick_gate();
    localparam int unsigned ROUNDS = 6;
    int unsigned reached = 0;
    bit ok;
    setup_rings();
    env.continuity_strict = 1'b0;
    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned boundary;
      longint unsigned w;
      int unsigned old_epoch;
      int unsigned stop_ticks = env.model.reached("stop_tick_boundary_follower");
      kt_result_t list[$];
      signal(1, 8.3e6 + 0.5e6 * real'(round), 1.0e-6, 3.0);
      signal(2, 11.6e6 - 0.5e6 * real'(round), -1.0e-6, 3.0);
      signal(3, 10.0e6, 2.0e-6, 3.0);
      env.settings[2] = recip(2, 316, 4, 11.6e6, 3_000);
      env.settings[1] = recip(1, 316, 4, 8.3e6, 3_000);
      env.settings[1].arm_source = 1'b1;
      env.settings[1].partner = 2'd2;
      env.settings[3] = disabled(recip(3, 106, 68, 10.0e6, 3_000));
      // channel 1's active settings may still name 3 from the last round, so 3 is always named
      start_named(4'b1110, ok);
      if (!ok) return;
      old_epoch = env.epoch;
      env.wait_cycles(uint64_t'($urandom_range(1_600, 1_000)));

      env.set_channel(2, disabled(env.settings[2]));
      env.settings[1].partner = 2'd3;
      env.set_channel(1, env.settings[1]);
      env.settings[3] = recip(3, 106, 68, 10.0e6, 3_000);
      env.set_channel(3, env.settings[3]);
      do begin
        env.wait_cycles(1);
        boundary = next_boundary(2);
      end while (boundary < env.sys.cycle + 40);
      commit_at(4'b1110, boundary - 2, ok, w);
      if (!ok) return;
      env.note($sformatf("round %0d: commit written in %0d, channel 2's boundary tick in %0d", round, w, boundary));
      expect_done(4'b1110, w, 200, "stop on the leader's boundary tick", ok);
      if (!ok) return;
      env.wait_cycles(2_000);

      read_epoch(1, old_epoch, list);
      for (int i = 1; i < list.size(); i++)
        env.check(list[i].gate == list[i-1].gate + 1,
                  $sformatf("round %0d: channel 1's gates of epoch %0d: gate %0d follows gate %0d", round, old_epoch,
                            list[i].gate, list[i-1].gate));
      if (w + 2 == boundary) begin
        bit armed = arm_in(1, w + 2, "channel 1 on its leader's tick in the stop cycle");
        env.check(list.size() >= 2 && list[$].header.flags.short_gate,
                  $sformatf("round %0d: channel 1's last gate of epoch %0d closed short by its switch", round,
                            old_epoch));
        if (armed && env.model.reached("stop_tick_boundary_follower") > stop_ticks) reached++;
      end
      stop_channels(4'b1010, 20_000);
      env.wait_cycles(1_500);
    end
    stop_and_drain(4'b1111, "stop on the leader's boundary tick");
    expect_all_out(4'b1111, "stop on the leader's boundary tick");
    env.note($sformatf("rounds written in b - 2: %0d of %0d", reached, ROUNDS));
    env.check(reached >= ROUNDS / 2, "reached: a follower armed on its leader's boundary tick in the stop cycle");
  endtask

  // Channel 0 measures time interval to channel 1 at S = 96 on a silent
  // input, so every B tick stamp is ahead of A's records and starts a chain
  // of re-arms, with B's deferred tick arms between the links. Then A's
  // input runs. Each round forms the pair again with B at another rate. At
  // 11 MHz and above, a deferred tick arm of B is free in the cycle in
  // which a trigger of B is driven, which is where two chains meet.
  task trigger_chains();
    localparam int unsigned ROUNDS = 4;
    real b_hz[ROUNDS] = '{10.9e6, 11.3e6, 11.7e6, 12.0e6};
    int unsigned met;
    int unsigned rounds_met = 0;
    bit ok;
    setup_rings();
    // B's gates follow A's boundaries, which merge while A's arm waits
    env.continuity_strict = 1'b0;
    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned from;
      int unsigned earlier = env.model.reached("tick_free_in_trigger_cycle");
      signal(0, 1.31e6 + 0.05e6 * real'(round), 1.0e-6, 3.0);
      signal(1, b_hz[round], 0.0, 0.0);
      interval_pair(0, 1, 96, 10, 1.3e6, 0);
      env.settings[0].timeout = 20_000;
      env.settings[1].timeout = 20_000;
      from = env.sys.cycle + 20;
      silence(0, from, from + 3_000);
      start_named(4'b0011, ok);
      if (!ok) return;
      env.wait_until_cycle(from + 3_000 + 5_000);
      met = env.model.reached("tick_free_in_trigger_cycle") - earlier;
      if (met > 0) rounds_met++;
      env.note($sformatf("round %0d: B at %0.3g MHz, %0d deferred tick arms of B free in a trigger's cycle", round,
                         b_hz[round] / 1.0e6, met));
      stop_channels(4'b0011, 40_000);
      env.wait_cycles(1_500);
    end
    stop_and_drain(4'b1111, "re-arm chains of B");
    expect_all_out(4'b1111, "re-arm chains of B");
    env.check(count_reached("trigger_met_waiting_trigger") > 0,
              "reached: a trigger of B driven while an older one still waited");
    env.check(rounds_met == ROUNDS,
              $sformatf("reached: B's deferred tick arm free in the cycle of a trigger in %0d of %0d rounds", rounds_met,
                        ROUNDS));
    begin
      int unsigned compared = check_interval(0, "re-arm chains of B");
      env.note($sformatf("time interval results compared with the model's sums: %0d", compared));
      env.check(compared >= 3 * ROUNDS, $sformatf("%0d time interval results compared", compared));
    end
  endtask

  // Channel 2 runs regression and channel 0 streams raw on its schedule,
  // with background calibration going round the two. Runs end by their
  // last hit rather than by CAL_TIMEOUT, whose last cycle of cal_want the
  // specification leaves open. While a run collects on
  // channel 2, channel 0's input slows to one edge in about 2,600 cycles and
  // one commit swaps the roles: 0 on its own schedule, 2 counting in gated
  // totalize by 0. Channel 2 must take no calibration arm from its switch
  // until the answer to its first trigger.
  task counted_cal();
    localparam int unsigned ROUNDS = 3;
    real slow_hz = 1.0e12 / (2_600.0 * env.cfg.period_ps);
    int unsigned swaps = 0;
    int unsigned wanted = 0;
    bit ok;
    setup_rings();
    background_calibration(12, 300, 400_000);
    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned w;
      longint unsigned switch_at;
      longint unsigned answer_at;
      longint unsigned started;
      int unsigned swaps_before = env.model.reached("switch_swap");
      int unsigned cal_arms;
      int unsigned want_cycles = 0;
      signal(0, 20.0e6, 1.0e-6, 3.0);
      signal(2, 20.3e6, -1.0e-6, 3.0);
      env.settings[2] = recip(2, 181, 32, 20.3e6, 3_000);
      env.settings[2].mode = MODE_REGRESSION;
      env.settings[0] = streaming(0, 106, 52, 20.0e6, 6);
      env.settings[0].fall_edge = 1'b1;
      env.settings[0].arm_source = 1'b1;
      env.settings[0].partner = 2'd2;
      start_named(4'b0101, ok);
      if (!ok) return;

      // a run that has just begun on channel 2, and channel 2's boundary soon
      started = env.sys.cycle;
      forever begin
        kt_ref_pkg::kt_ref_cal_run current = env.model.calib.run;
        longint unsigned boundary = next_boundary(2);
        env.wait_cycles(1);
        if (env.sys.cycle > started + 400_000) break;
        if (current == null || current.channel != 2 || !env.model.calib.collecting(2)) continue;
        if (env.sys.cycle > current.start + 1_500) continue;
        if (boundary < env.sys.cycle + 200 || boundary > env.sys.cycle + 400) continue;
        break;
      end
      env.note($sformatf("round %0d: run on channel 2 from %0d, channel 2's boundary in %0d", round,
                         env.model.calib.run == null ? 0 : env.model.calib.run.start, next_boundary(2)));
      signal(0, slow_hz, 1.0e-6, 3.0);
      env.settings[0] = recip(0, 2_923, 2, slow_hz, 2_500, 1'b1);
      env.settings[2].mode = MODE_TOTALIZE;
      env.settings[2].arm_source = 1'b1;
      env.settings[2].partner = 2'd0;
      commit_named(4'b0101, ok, w);
      if (!ok) return;
      switch_at = next_boundary(2);

      // the answer to channel 2's first trigger of the new epoch, with cal_want sampled on the way
      first_answer(2, env.epoch, switch_at, 20_000, answer_at, want_cycles);
      env.check(answer_at != kt_ref_pkg::NEVER, $sformatf("round %0d: channel 2 answered a trigger of epoch %0d",
                                                          round, env.epoch));
      if (answer_at == kt_ref_pkg::NEVER) answer_at = env.sys.cycle;
      cal_arms = arms_between(2, switch_at, answer_at + kt_ref_pkg::RECORD_TO_SEQ + kt_ref_pkg::SEQ_TO_TRIGGER, 1'b1);
      env.note($sformatf("round %0d: commit in %0d, switch in %0d, first answer in %0d, cal_want high in %0d of those cycles, %0d calibration arms of channel 2",
                         round, w, switch_at, answer_at, want_cycles, cal_arms));
      env.check(cal_arms == 0, $sformatf("round %0d: %0d calibration arms of channel 2 before its first answer", round,
                                         cal_arms));
      env.wait_not_pending(4'b0101, 40_000, "roles swapped");
      if (env.model.reached("switch_swap") > swaps_before) swaps++;
      if (want_cycles > 0) wanted++;
      env.wait_cycles(3_000);
      stop_channels(4'b0101, 40_000);
      env.wait_cycles(1_500);
    end
    stop_and_drain(4'b1111, "counted channel after a swap of roles");
    expect_all_out(4'b1111, "counted channel after a swap of roles");
    env.check(swaps == ROUNDS, $sformatf("reached: %0d swaps of roles at channel 2's boundary", swaps));
    env.check(wanted > 0, $sformatf("reached: a run wanted channel 2 before its first answer in %0d rounds", wanted));
  endtask

  // The answer to channel c's first trigger of the current epoch, from `from`
  // on, with the cycles in which a run wanted channel c counted on the way.
  task first_answer(int c, int unsigned epoch, longint unsigned from, longint unsigned limit,
                    output longint unsigned answer_at, output int unsigned want_cycles);
    int unsigned seen = env.model.stream.history[c].size();
    longint unsigned started = env.sys.cycle;
    answer_at = kt_ref_pkg::NEVER;
    want_cycles = 0;
    while (answer_at == kt_ref_pkg::NEVER && env.sys.cycle < started + limit) begin
      @(negedge env.sys.clk);
      if (env.sys.cycle > from && env.model.calib.want(c, env.sys.cycle - 1)) want_cycles++;
      while (seen < env.model.stream.history[c].size()) begin
        kt_ref_pkg::hist_t record = env.model.stream.history[c][seen];
        seen++;
        if (record.trig && record.epoch == epoch && answer_at == kt_ref_pkg::NEVER) answer_at = record.cycle;
      end
    end
  endtask

  // Channel 0 counts in gated totalize by channel 3 for a while, then follows
  // channel 1 together with 3 (between = 0), so that 3's count stands at the
  // tick of 0's last answer, or runs its own schedule while 3 follows 1 (1),
  // or it counts by 1 all along while 3 follows 1 (2). One commit then puts 3
  // back on its own schedule at 1's switching boundary, and 0 joins 3 there
  // in gated totalize. 3's switch arm is the first tick of its own schedule,
  // so 0's switch record carries a later tick than its latest answer (or one
  // of another channel), and 0 must take no calibration arm from that record
  // until its first answer of the new epoch. Calibration is turned on so that the first run since reset goes
  // to channel 0. The test lines set FE_LATENCY = 44.
  task counted_cal_join(int between);
    localparam int C = 0;
    localparam int P = 3;
    localparam int X = 1;
    real slow_hz = 1.0e12 / (2_600.0 * env.cfg.period_ps);
    longint unsigned w;
    longint unsigned switch_at;
    longint unsigned answer_at;
    int unsigned want_cycles;
    int unsigned cal_arms;
    int unsigned joins = env.model.reached("join_leaver_counted");
    int unsigned epoch;
    bit ok;
    setup_rings();

    signal(C, 20.3e6, -1.0e-6, 3.0);
    signal(P, 19.7e6, 1.0e-6, 3.0);
    signal(X, 10.1e6, 2.0e-6, 3.0);
    env.settings[X] = recip(X, 960, 1, 10.1e6, 3_000);
    env.settings[P] = recip(P, 960, 2, 19.7e6, 3_000);
    env.settings[C] = recip(C, 960, 2, 20.3e6, 3_000);
    env.settings[C].mode = MODE_TOTALIZE;
    env.settings[C].arm_source = 1'b1;
    if (between == 2) begin
      // 0 counts by 1, and 3 follows 1
      env.settings[C].partner = 2'(X);
      env.settings[P].arm_source = 1'b1;
      env.settings[P].partner = 2'(X);
      start_named(4'b1011, ok);
      if (!ok) return;
      env.wait_cycles(uint64_t'($urandom_range(24_000, 18_000)));
    end else if (between == 0) begin
      // 0 counts by 3, then one commit starts 1 and makes 3 and 0 follow it,
      // so that 0's last answer is of 3's last own tick
      env.settings[C].partner = 2'(P);
      env.settings[X].enable = 1'b0;
      start_named(4'b1011, ok);
      if (!ok) return;
      env.wait_cycles(20_000);
      env.settings[X].enable = 1'b1;
      env.settings[P].arm_source = 1'b1;
      env.settings[P].partner = 2'(X);
      env.settings[C] = recip(C, 960, 2, 20.3e6, 3_000);
      env.settings[C].arm_source = 1'b1;
      env.settings[C].partner = 2'(X);
      start_named(4'b1011, ok);
      if (!ok) return;
      env.wait_cycles(uint64_t'($urandom_range(12_000, 6_000)));
    end else begin
      // 0 counts by 3, then runs its own schedule, and 3 follows 1
      env.settings[C].partner = 2'(P);
      start_named(4'b1001, ok);
      if (!ok) return;
      env.wait_cycles(20_000);
      env.settings[C] = recip(C, 960, 2, 20.3e6, 3_000);
      start_named(4'b1001, ok);
      if (!ok) return;
      env.wait_cycles(2_000);
      env.settings[P].arm_source = 1'b1;
      env.settings[P].partner = 2'(X);
      start_named(4'b1010, ok);
      if (!ok) return;
      env.wait_cycles(uint64_t'($urandom_range(12_000, 6_000)));
    end

    // third phase: 3 leaves 1 at 1's switching boundary and 0 joins 3
    env.settings[P] = recip(P, 2_923, 2, slow_hz, 2_500);
    env.settings[C].enable = 1'b1;
    env.settings[C].mode = MODE_TOTALIZE;
    env.settings[C].arm_source = 1'b1;
    env.settings[C].partner = 2'(P);
    for (int ch = 0; ch < NUM_CH; ch++) if (ch != 2) env.set_channel(ch, env.settings[ch]);
    while (next_boundary(X) < env.sys.cycle + 500 || next_boundary(X) > env.sys.cycle + 900) env.wait_cycles(1);
    switch_at = next_boundary(X);

    // 3's first edge 1,200 cycles after the switch, so the first answer comes well after it
    signal(P, slow_hz, 1.0e-6, 3.0);
    env.fe[P].input_signal.start_ps = cycle_ps(switch_at + 1_200) + 0.4 * env.cfg.period_ps;
    env.fe[P].retarget($realtime);

    // channel 0 runs, so it takes the first run at once and collects from before its switch
    background_calibration(12, 300, 400_000);
    commit_named(4'b1011, ok, w);
    if (!ok) return;
    epoch = env.epoch;
    env.wait_until_cycle(switch_at + 1);
    first_answer(C, epoch, switch_at, 40_000, answer_at, want_cycles);
    env.check(answer_at != kt_ref_pkg::NEVER, $sformatf("channel %0d answered a trigger of epoch %0d", C, epoch));
    if (answer_at == kt_ref_pkg::NEVER) answer_at = env.sys.cycle;
    cal_arms = arms_between(C, switch_at, answer_at + kt_ref_pkg::RECORD_TO_SEQ + kt_ref_pkg::SEQ_TO_TRIGGER, 1'b1);
    env.note($sformatf("commit in %0d, switch in %0d, first answer in %0d, cal_want high in %0d of those cycles, %0d calibration arms of channel %0d",
                       w, switch_at, answer_at, want_cycles, cal_arms, C));
    env.check(cal_arms == 0, $sformatf("%0d calibration arms of channel %0d before its first answer", cal_arms, C));
    env.wait_not_pending(4'b1011, 40_000, "counted channel joins a leaver");
    env.wait_cycles(6_000);
    stop_and_drain(4'b1111, "counted channel joins a leaver");
    expect_all_out(4'b1111, "counted channel joins a leaver");
    env.check(env.model.reached("join_leaver_counted") > joins,
              "reached: a counted channel joined a partner that left a third");
    env.check(want_cycles > 0, "reached: a run wanted the counted channel before its first answer");
    env.check(check_total_partner(C, "counted channel joins a leaver") >= 2, "gated totalize results replayed");
  endtask
endclass

class kt_test_list_switch;
  static function kt_test create(string name, kt_env env);
    case (name)
      "switch_leader_stop_join", "switch_leave_partner_join", "switch_stop_tick_gate", "switch_trigger_chains",
      "switch_counted_cal", "switch_counted_cal_join", "switch_counted_cal_join_own",
      "switch_counted_cal_join_third": begin
        kt_test_switch_cases test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
