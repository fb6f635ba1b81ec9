// Top-level test of commits that move a streaming or gate-by-partner follower onto a faster schedule

// The commits of rounds 1 and 3 must be refused, but each round still runs on
// past the join that an accepted commit would have, so that the stream budget,
// stream loss and the result path are checked at the ports either way.
class kt_test_moved_rules extends kt_test_move_cases;

  localparam bit [3:0] REFUSE_STREAM = 4'd6;
  localparam longint unsigned WINDOW = 9_600;
  localparam int unsigned STALL_CYCLES = 480;
  // gate length of the new partner in rounds 2 to 4
  localparam longint unsigned PERIOD = 48_000;

  bit stalls_on;

  // the round's starting points
  int unsigned first_record;
  bit [31:0] stream_lost_before;
  bit [31:0] result_lost_before;
  longint unsigned overflow_before;
  longint unsigned results_lost_before;
  longint unsigned result_records_before;
  int unsigned errors_before;
  int unsigned room_refusals;
  int unsigned unrelated_commits;

  function new(kt_env env);
    super.new(env, "commit_moved_rules");
  endfunction

  function longint unsigned budget();
    return 1_500_000;
  endfunction

  task body();
    collect(4'b1111);
    fork
      watch_arms();
      memory_stalls();
    join_none
    env.continuity_strict = 1'b0;
    rings.keep_stream = 1'b1;
    setup_rings();
    for (int ch = 0; ch < NUM_CH; ch++)
      signal(ch, input_hz(ch), env.fe[ch].rng.range(-5.0e-6, 5.0e-6), 3.0, 0.0, 0.3);

    old_partner_speeds_up();
    totalize_moved(480, 1'b0, 4'd0, "round 2a (gate-by-partner totalize moved onto S = 480)");
    totalize_moved(960, 1'b0, 4'd0, "round 2b (gate-by-partner totalize moved onto S = 960)");
    totalize_moved(960, 1'b1, 4'd0, "round 2c (gate-by-partner totalize, old partner speeds up to S = 480)");
    chain();
    control_recip();
    control_pulse();
  endtask

  function real input_hz(int ch);
    return 9.9e6 + 0.1e6 * real'(ch);
  endfunction

  // memory settings

  function void every_beat();
    stalls_on = 1'b0;
    env.memory.aw_ready_chance = 1.0;
    env.memory.w_ready_chance = 1.0;
    env.memory.stall_chance = 0.0;
    rings.poll_cycles = 400;
  endfunction

  function void one_in_four();
    env.memory.aw_ready_chance = 0.25;
    env.memory.w_ready_chance = 0.25;
    env.memory.stall_chance = 0.0;
    rings.poll_cycles = 200;
    stalls_on = 1'b1;
  endfunction

  // A stall of 5 us after every 300 to 500 free cycles. The memory's own
  // random stalls are turned off, so these are the only ones.
  task memory_stalls();
    forever begin
      env.wait_cycles(longint'($urandom_range(500, 300)));
      if (!stalls_on) continue;
      env.memory.stall_left = STALL_CYCLES;
      env.memory.stall_count++;
      while (env.memory.stall_left != 0) env.wait_cycles(1);
    end
  endtask

  // arms and windows

  // first measurement arm of channel ch in cycle `from` or later
  function longint unsigned first_arm(int ch, longint unsigned from);
    int low = 0;
    int high = arm_log[ch].size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (arm_log[ch][middle] < from) low = middle + 1;
      else high = middle;
    end
    for (int i = low; i < arm_log[ch].size(); i++) if (!cal_log[ch][i]) return arm_log[ch][i];
    return kt_ref_pkg::NEVER;
  endfunction

  function longint unsigned boundary_after(longint unsigned first, longint unsigned period, longint unsigned cycle);
    longint unsigned at = first;
    while (at < cycle) at += period;
    return at;
  endfunction

  // most entries of `at` in any span of WINDOW cycles
  function int unsigned most_in_window(longint unsigned at[$]);
    int unsigned most = 0;
    int unsigned first = 0;
    at.sort();
    for (int i = 0; i < at.size(); i++) begin
      while (at[i] >= at[first] + WINDOW) first++;
      if (i - first + 1 > most) most = i - first + 1;
    end
    return most;
  endfunction

  // stamp and status records of channel ch that the ring held this round
  function int unsigned most_records(int ch, output int unsigned total);
    longint unsigned at[$];
    for (int i = first_record; i < rings.stream_seen.size(); i++) begin
      srec_t rec = rings.stream_seen[i];
      if (int'(rec.channel) == ch && (rec.kind == SREC_STAMP || rec.kind == SREC_STATUS))
        at.push_back(longint'(rec.time_stamp >> 16));
    end
    total = at.size();
    return most_in_window(at);
  endfunction

  function int unsigned most_arms(int ch, longint unsigned from, longint unsigned to);
    longint unsigned at[$];
    for (int i = 0; i < arm_log[ch].size(); i++)
      if (!cal_log[ch][i] && arm_log[ch][i] >= from && arm_log[ch][i] < to) at.push_back(arm_log[ch][i]);
    return most_in_window(at);
  endfunction

  // A window can take one tick's records more than its share when its start
  // falls just before a tick, so the bound is the budget plus k.
  function string check_budget(int ch, int unsigned per_tick, string round);
    int unsigned total;
    int unsigned most = most_records(ch, total);
    int unsigned bound = int'(WINDOW / 96) + per_tick;
    env.check(total >= 100, $sformatf("%s: channel %0d streamed %0d records", round, ch, total));
    env.check(most <= bound,
              $sformatf("%s: channel %0d streamed %0d records in %0d cycles, at most %0d allowed", round, ch, most,
                        WINDOW, bound));
    return $sformatf("channel %0d %0d records, at most %0d per %0d cycles", ch, total, most, WINDOW);
  endfunction

  function int unsigned results_between(int ch, longint unsigned from, longint unsigned to);
    int unsigned count = 0;
    for (int i = 0; i < env.results[ch].size(); i++)
      if (env.results[ch][i].cycle >= from && env.results[ch][i].cycle < to) count++;
    return count;
  endfunction

  // commits

  task commit_in(bit [3:0] mask, longint unsigned target, output bit accepted, output bit [3:0] code,
                 output longint unsigned w);
    env.wait_until_cycle(target);
    env.commit(mask, 1'b0, accepted, code, w);
  endtask

  function void expect_response(bit accepted, bit [3:0] code, bit [3:0] expected, bit [3:0] mask,
                                longint unsigned w, string round);
    if (expected == 0)
      env.check(accepted, $sformatf("%s: commit of mask 0x%0h in %0d refused with code %0d, expected accepted", round,
                                    mask, w, code));
    else
      env.check(!accepted && code == expected,
                $sformatf("%s: commit of mask 0x%0h in %0d %s with code %0d, expected refusal %0d", round, mask, w,
                          accepted ? "accepted" : "refused", accepted ? 4'd0 : code, expected));
  endfunction

  // Channel 0 takes another G while the moved channel waits. No other
  // channel is paired with it, so only ROOM could refuse it, and the spec
  // leaves room for it here. The next one waits until channel 0's gate
  // reservation is back.
  task unrelated_commit(string round);
    bit accepted;
    bit [3:0] code;
    longint unsigned w;
    env.settings[0].gate = env.settings[0].gate == 10 ? 12 : 10;
    env.set_channel(0, env.settings[0]);
    env.commit(4'b0001, 1'b0, accepted, code, w);
    unrelated_commits++;
    if (!accepted && code == REFUSE_ROOM) room_refusals++;
    env.check(accepted, $sformatf("%s: unrelated commit of channel 0 in %0d refused with code %0d", round, w, code));
    if (accepted) env.wait_not_pending(4'b0001, 5_000, $sformatf("%s: unrelated commit", round));
  endtask

  // The moved channels and their new partner switch together on the
  // partner's boundary in `switch_at`, and the movers stay pending up to it.
  task check_join(bit [3:0] movers, int partner, longint unsigned w, longint unsigned switch_at, string round);
    bit [31:0] pending;
    bit err;
    bit done;
    env.wait_until_cycle(switch_at - 300);
    env.read_reg(REG_PENDING, pending, err);
    env.check(!err && (pending[3:0] & movers) == movers,
              $sformatf("%s: PENDING 0x%0h in %0d, before the join in %0d", round, pending[3:0], env.sys.cycle,
                        switch_at));
    env.wait_until_cycle(switch_at + 10);
    expect_done(movers, w, switch_at - w + 200, round, done);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!movers[ch] && ch != partner) continue;
      env.check(first_arm(ch, switch_at) == switch_at,
                $sformatf("%s: channel %0d armed first in %0d from the join at channel %0d's boundary %0d", round, ch,
                          first_arm(ch, switch_at), partner, switch_at));
    end
  endtask

  // round bookkeeping

  task round_begin();
    bit err;
    first_record = rings.stream_seen.size();
    overflow_before = rings.rings[0].overflow_records;
    results_lost_before = rings.result_lost;
    result_records_before = rings.rings[1].records;
    env.read_reg(REG_STREAM_LOST, stream_lost_before, err);
    env.read_reg(REG_RESULT_LOST, result_lost_before, err);
    errors_before = failures();
    room_refusals = 0;
    unrelated_commits = 0;
  endtask

  function int unsigned failures();
    return env.errors + env.model.errors + env.model.stream.errors;
  endfunction

  // Stops all four channels, drains both rings and checks what the round lost.
  task round_end(string round, output string figures);
    bit [31:0] status;
    bit [31:0] stream_lost;
    bit [31:0] result_lost;
    longint unsigned overflow;
    bit err;
    stop_and_drain(4'b1111, round, 1'b0);
    env.read_reg(REG_STREAM_LOST, stream_lost, err);
    stream_lost -= stream_lost_before;
    env.read_reg(REG_RESULT_LOST, result_lost, err);
    result_lost -= result_lost_before;
    overflow = rings.rings[0].overflow_records - overflow_before;
    env.read_reg(REG_STATUS, status, err);
    env.check(stream_lost == 0 && overflow == 0 && !status[ST_STREAM_OVF],
              $sformatf("%s: STREAM_LOST rose by %0d, %0d overflow records, STREAM_OVF %0d", round, stream_lost,
                        overflow, status[ST_STREAM_OVF]));
    env.check(result_lost == 0 && rings.result_lost == results_lost_before && !status[ST_RESULT_OVF],
              $sformatf("%s: RESULT_LOST rose by %0d, %0d results in overflow records, RESULT_OVF %0d", round,
                        result_lost, rings.result_lost - results_lost_before, status[ST_RESULT_OVF]));
    env.write_reg(REG_STATUS, (32'd1 << ST_STREAM_OVF) | (32'd1 << ST_RESULT_OVF), err);
    figures = $sformatf("STREAM_LOST +%0d, overflow records %0d, RESULT_LOST +%0d, result ring records %0d",
                        stream_lost, overflow, result_lost, rings.rings[1].records - result_records_before);
  endtask

  function void report(string round, bit accepted, bit [3:0] code, bit [3:0] expected, string figures);
    env.note($sformatf("MOVED %s: commit %s, code %0d (expected %0d), %s; %0d failed checks in the round", round,
                       accepted ? "accepted" : "refused", accepted ? 4'd0 : code, expected, figures,
                       failures() - errors_before));
  endfunction

  // rounds

  // Channels 0 and 1 stream in pulse width mode on channel 2's schedule (S =
  // 288, G = 4) and channel 3 runs on its own (S = 96,000, G = 4). Some
  // 55,000 cycles before channel 3's boundary, M = 1111b puts channel 2 on S
  // = 96 and moves 0 and 1 to channel 3. Accepted, 0 and 1 would stay on
  // channel 2's ticks after its switch, three records a tick on S = 96, up
  // to the join. The memory takes one beat in four and stalls.
  task old_partner_speeds_up();
    string round = "round 1 (old partner speeds up)";
    string figures;
    longint unsigned first;
    longint unsigned boundary;
    longint unsigned from;
    longint unsigned w;
    bit accepted;
    bit [3:0] code;

    one_in_four();
    round_begin();
    env.settings[3] = recip(3, 96_000, 4, input_hz(3));
    from = env.sys.cycle;
    start_channels(4'b1000);
    first = first_arm(3, from);
    boundary = first + 384_000;
    env.wait_until_cycle(boundary - 70_000);

    env.settings[2] = recip(2, 288, 4, input_hz(2));
    for (int ch = 0; ch < 2; ch++) begin
      env.settings[ch] = streaming(ch, 288, 4, input_hz(ch), int'(MODE_PULSE));
      env.settings[ch].arm_source = 1'b1;
      env.settings[ch].partner = 2'd2;
    end
    start_channels(4'b0111);
    env.wait_cycles(10_000);

    env.settings[2] = recip(2, 96, 10, input_hz(2));
    for (int ch = 0; ch < 2; ch++) begin
      env.settings[ch] = recip(ch, 288, 4, input_hz(ch), 20_288);
      env.settings[ch].mode = MODE_PULSE;
      env.settings[ch].arm_source = 1'b1;
      env.settings[ch].partner = 2'd3;
    end
    for (int ch = 0; ch < NUM_CH; ch++) env.set_channel(ch, env.settings[ch]);
    commit_in(4'b1111, boundary - 55_000, accepted, code, w);
    expect_response(accepted, code, REFUSE_STREAM, 4'b1111, w, round);
    env.note($sformatf("%s: commit in %0d, channel 3's boundary in %0d", round, w, boundary));

    env.wait_until_cycle(boundary + 3_000);
    if (accepted) env.wait_not_pending(4'b1111, 20_000, round);
    figures = $sformatf("arms of channels 0 and 1 from w to the boundary, most per %0d cycles: %0d and %0d", WINDOW,
                        most_arms(0, w, boundary), most_arms(1, w, boundary));
    begin
      string stream_figures;
      round_end(round, stream_figures);
      figures = {figures, "; ", check_budget(0, 3, round), "; ", check_budget(1, 3, round), "; ", stream_figures};
    end
    env.note($sformatf("%s: %0d memory stalls so far", round, env.memory.stall_count));
    report(round, accepted, code, REFUSE_STREAM, figures);
  endtask

  // Channel 1 counts in gated totalize by partner 2 (S = 960) and channel 3
  // runs on its own with S = `new_sample`. Just after a boundary of channel 3,
  // M = 1110b makes channel 1 follow channel 3 in mode 0 and stops channel 2,
  // or with `speed_up` puts it on S = 480. Channel 0 runs on its own
  // throughout and takes unrelated commits.
  task totalize_moved(int unsigned new_sample, bit speed_up, bit [3:0] expected, string round);
    string figures;
    string stream_figures;
    longint unsigned first;
    longint unsigned boundary;
    longint unsigned switch_at;
    longint unsigned from;
    longint unsigned w;
    int unsigned results_before = env.results[1].size();
    bit accepted;
    bit [3:0] code;

    every_beat();
    round_begin();
    env.settings[0] = recip(0, 96, 10, input_hz(0));
    env.settings[1] = recip(1, 960, 10, input_hz(1));
    env.settings[1].mode = MODE_TOTAL;
    env.settings[1].arm_source = 1'b1;
    env.settings[1].partner = 2'd2;
    env.settings[2] = recip(2, 960, 10, input_hz(2));
    env.settings[3] = recip(3, new_sample, int'(PERIOD) / new_sample, input_hz(3));
    from = env.sys.cycle;
    start_channels(4'b1111);
    first = first_arm(3, from);
    boundary = boundary_after(first, PERIOD, env.sys.cycle + 3_000);

    env.settings[2] = speed_up ? recip(2, 480, 10, input_hz(2)) : disabled(env.settings[2]);
    env.settings[1] = recip(1, 960, 10, input_hz(1));
    env.settings[1].arm_source = 1'b1;
    env.settings[1].partner = 2'd3;
    for (int ch = 1; ch < NUM_CH; ch++) env.set_channel(ch, env.settings[ch]);
    commit_in(4'b1110, boundary + 600, accepted, code, w);
    expect_response(accepted, code, expected, 4'b1110, w, round);
    switch_at = boundary + PERIOD;
    env.note($sformatf("%s: commit in %0d, channel 3's boundaries in %0d and %0d", round, w, boundary, switch_at));

    while (env.sys.cycle + 14_000 < switch_at) begin
      env.wait_cycles(6_000);
      unrelated_commit(round);
    end
    if (accepted && expected == 0) check_join(4'b0010, 3, w, switch_at, round);
    env.wait_until_cycle(switch_at + 3_000);
    unrelated_commit(round);
    env.wait_not_pending(4'b1111, 20_000, round);
    env.wait_cycles(6_000);
    unrelated_commit(round);

    round_end(round, stream_figures);
    figures = $sformatf("%0d results of channel 1, %0d of them read from w to the join, %0d unrelated commits, %0d refused with ROOM; %s",
                        env.results[1].size() - results_before, results_between(1, w, switch_at + 500),
                        unrelated_commits, room_refusals, stream_figures);
    report(round, accepted, code, expected, figures);
  endtask

  // Channel 0 streams in pulse width mode on channel 1's schedule (S = 288),
  // and channel 2 follows channel 3 (S = 96, G = 500) in mode 0. Just after a
  // boundary of channel 3, M = 1111b stops channel 1, puts channel 2 on its
  // own schedule (S = 288) and makes channel 0 follow channel 2. Accepted,
  // channel 0 would move onto channel 3's ticks up to channel 2's switch.
  task chain();
    string round = "round 3 (moved onto the schedule the new partner leaves)";
    string figures;
    string stream_figures;
    longint unsigned first;
    longint unsigned boundary;
    longint unsigned from;
    longint unsigned w;
    bit accepted;
    bit [3:0] code;

    every_beat();
    round_begin();
    env.settings[1] = recip(1, 288, 4, input_hz(1));
    env.settings[0] = streaming(0, 288, 4, input_hz(0), int'(MODE_PULSE));
    env.settings[0].arm_source = 1'b1;
    env.settings[0].partner = 2'd1;
    env.settings[3] = recip(3, 96, 500, input_hz(3));
    env.settings[2] = recip(2, 96, 500, input_hz(2));
    env.settings[2].arm_source = 1'b1;
    env.settings[2].partner = 2'd3;
    from = env.sys.cycle;
    start_channels(4'b1111);
    first = first_arm(3, from);
    boundary = boundary_after(first, PERIOD, env.sys.cycle + 3_000);

    env.settings[0].partner = 2'd2;
    env.settings[1] = disabled(env.settings[1]);
    env.settings[2] = recip(2, 288, 4, input_hz(2));
    for (int ch = 0; ch < NUM_CH; ch++) env.set_channel(ch, env.settings[ch]);
    commit_in(4'b1111, boundary + 600, accepted, code, w);
    expect_response(accepted, code, REFUSE_STREAM, 4'b1111, w, round);
    env.note($sformatf("%s: commit in %0d, channel 3's boundaries in %0d and %0d", round, w, boundary,
                       boundary + PERIOD));

    env.wait_until_cycle(boundary + PERIOD + 3_000);
    env.wait_not_pending(4'b1111, 20_000, round);
    figures = $sformatf("arms of channel 0 from w to the boundary, most per %0d cycles: %0d", WINDOW,
                        most_arms(0, w, boundary + PERIOD));
    round_end(round, stream_figures);
    figures = {figures, "; ", check_budget(0, 3, round), "; ", stream_figures};
    report(round, accepted, code, REFUSE_STREAM, figures);
  endtask

  // Channel 1 streams in mode 0 on channel 2's schedule (S = 288) and moves
  // to channel 3 (S = 96, G = 500) while channel 2 stops. One record a tick
  // on S = 96 is the budget, so the commit is accepted, and channel 1 must
  // be armed on every tick of channel 3 from the move to the join.
  task control_recip();
    string round = "round 4a (streaming mode 0 moved onto S = 96)";
    string figures;
    string stream_figures;
    longint unsigned first;
    longint unsigned boundary;
    longint unsigned switch_at;
    longint unsigned from;
    longint unsigned w;
    longint unsigned first_missed;
    int unsigned ticks;
    int unsigned missed = 0;
    bit accepted;
    bit [3:0] code;

    one_in_four();
    round_begin();
    // channel 0 is named to take it off its last partner
    env.settings[0] = new(0);
    env.settings[2] = recip(2, 288, 4, input_hz(2));
    env.settings[1] = streaming(1, 288, 4, input_hz(1));
    env.settings[1].arm_source = 1'b1;
    env.settings[1].partner = 2'd2;
    env.settings[3] = recip(3, 96, 500, input_hz(3));
    from = env.sys.cycle;
    start_channels(4'b1111);
    first = first_arm(3, from);
    boundary = boundary_after(first, PERIOD, env.sys.cycle + 3_000);

    env.settings[2] = disabled(env.settings[2]);
    env.settings[1].partner = 2'd3;
    for (int ch = 1; ch < NUM_CH; ch++) env.set_channel(ch, env.settings[ch]);
    commit_in(4'b1110, boundary + 600, accepted, code, w);
    expect_response(accepted, code, 4'd0, 4'b1110, w, round);
    switch_at = boundary + PERIOD;
    env.note($sformatf("%s: commit in %0d, join expected on channel 3's boundary %0d", round, w, switch_at));
    if (accepted) begin
      check_join(4'b0010, 3, w, switch_at, round);
      // the first tick after the move may wait for the old partner's last arm
      missed = ticks_missed(1, switch_at, 96, w + 200, switch_at, ticks, first_missed);
      env.check(ticks > 400 && missed == 0,
                $sformatf("%s: channel 1 not armed on %0d of channel 3's %0d ticks before the join, first in %0d",
                          round, missed, ticks, first_missed));
    end
    env.wait_cycles(3_000);
    round_end(round, stream_figures);
    figures = $sformatf("%0d ticks of channel 3 without an arm of channel 1 up to the join; %s; %s", missed,
                        check_budget(1, 1, round), stream_figures);
    report(round, accepted, code, 4'd0, figures);
  endtask

  // Channels 0 and 1 stream in pulse width mode on channel 2's schedule (S =
  // 288) and move to channel 3 (S = 288, G = 170) while channel 2 stops.
  // Every linked schedule is at 288, so the commit is accepted.
  task control_pulse();
    string round = "round 4b (streaming pulse width moved onto S = 288)";
    string figures;
    string stream_figures;
    longint unsigned first;
    longint unsigned boundary;
    longint unsigned switch_at;
    longint unsigned from;
    longint unsigned w;
    bit accepted;
    bit [3:0] code;

    one_in_four();
    round_begin();
    env.settings[2] = recip(2, 288, 4, input_hz(2));
    for (int ch = 0; ch < 2; ch++) begin
      env.settings[ch] = streaming(ch, 288, 4, input_hz(ch), int'(MODE_PULSE));
      env.settings[ch].arm_source = 1'b1;
      env.settings[ch].partner = 2'd2;
    end
    env.settings[3] = recip(3, 288, 170, input_hz(3));
    from = env.sys.cycle;
    start_channels(4'b1111);
    first = first_arm(3, from);
    boundary = boundary_after(first, 288 * 170, env.sys.cycle + 3_000);

    env.settings[2] = disabled(env.settings[2]);
    for (int ch = 0; ch < 2; ch++) env.settings[ch].partner = 2'd3;
    for (int ch = 0; ch < NUM_CH; ch++) env.set_channel(ch, env.settings[ch]);
    commit_in(4'b1111, boundary + 600, accepted, code, w);
    expect_response(accepted, code, 4'd0, 4'b1111, w, round);
    switch_at = boundary + 288 * 170;
    env.note($sformatf("%s: commit in %0d, join expected on channel 3's boundary %0d", round, w, switch_at));
    if (accepted) check_join(4'b0011, 3, w, switch_at, round);
    env.wait_cycles(3_000);
    round_end(round, stream_figures);
    figures = {check_budget(0, 3, round), "; ", check_budget(1, 3, round), "; ", stream_figures};
    report(round, accepted, code, 4'd0, figures);
  endtask

endclass

class kt_test_list_moved_rules;
  static function kt_test create(string name, kt_env env);
    if (name == "commit_moved_rules") begin
      kt_test_moved_rules test = new(env);
      return test;
    end
    return null;
  endfunction
endclass
