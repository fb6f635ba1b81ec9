// Top-level test of the stream budget of streaming followers that a commit moves to a faster schedule

// Channels 0 and 1 stream in pulse width mode on channel 2's schedule (S =
// 288, three records per tick), and channel 3 streams in mode 0 on its own
// (S = 96, G = 1,000). Just after channel 3's first boundary, a COMMIT 0xF
// stops channel 2 and moves 0 and 1 to channel 3. That commit must be refused
// with STREAM, because until their join at channel 3's next boundary the
// moved channels would be armed every 96 cycles under their streaming pulse
// width settings. After a COMMIT 0x7 that clears their stream bits the same
// move must be accepted. The memory takes one beat in four and stalls for
// 480 cycles after every 300 to 500 free cycles, which the budgeted load
// rides without a loss.
class kt_test_budget_cases extends kt_test_switch_cases;

  localparam int unsigned NEAR_SAMPLE = 288;
  localparam int unsigned NEAR_GATE = 4;
  localparam int unsigned FAR_SAMPLE = 96;
  localparam int unsigned FAR_GATE = 1_000;
  localparam int unsigned MOVED_GATE = 10;
  localparam int unsigned BUDGET_TIMEOUT = 2_000;
  localparam int unsigned STALL_CYCLES = 480;
  localparam int unsigned FREE_MIN = 300;
  localparam int unsigned FREE_MAX = 500;
  localparam longint unsigned HOLD_CYCLES = 60_000;
  localparam longint unsigned AFTER_JOIN = 10_000;
  localparam longint unsigned WINDOW = 9_600;
  localparam longint unsigned BUDGET_SPACING = 96;

  real input_hz[NUM_CH] = '{9.97e6, 10.03e6, 10.01e6, 9.99e6};

  int unsigned stalls;

  function new(kt_env env, string scenario);
    super.new(env, scenario);
  endfunction

  function longint unsigned budget();
    return 400_000;
  endfunction

  task body();
    collect(4'b1111);
    fork
      watch_arms();
    join_none
    case (scenario)
      "stream_moved_budget": moved_budget();
      default: env.fail($sformatf("no scenario %s", scenario));
    endcase
  endtask

  // memory stalls

  task drive_stalls();
    forever begin
      env.wait_cycles(longint'($urandom_range(FREE_MAX, FREE_MIN)));
      env.memory.stall_left = STALL_CYCLES;
      stalls++;
      env.wait_cycles(longint'(STALL_CYCLES));
    end
  endtask

  // settings

  function kt_ch_settings pulse_follower(int ch, int partner, int unsigned sample, int unsigned gate, bit streams);
    kt_ch_settings value = recip(ch, sample, gate, input_hz[ch], BUDGET_TIMEOUT);
    value.mode = MODE_PULSE_WIDTH;
    value.stream = streams;
    value.arm_source = 1'b1;
    value.partner = 2'(partner);
    return value;
  endfunction

  function void old_settings(bit streams);
    env.settings[0] = pulse_follower(0, 2, NEAR_SAMPLE, NEAR_GATE, streams);
    env.settings[1] = pulse_follower(1, 2, NEAR_SAMPLE, NEAR_GATE, streams);
    env.settings[2] = recip(2, NEAR_SAMPLE, NEAR_GATE, input_hz[2], BUDGET_TIMEOUT);
  endfunction

  // channel 2 off, channels 0 and 1 onto channel 3, channel 3 as it is
  function void move_settings();
    env.settings[0] = pulse_follower(0, 3, FAR_SAMPLE, MOVED_GATE, 1'b0);
    env.settings[1] = pulse_follower(1, 3, FAR_SAMPLE, MOVED_GATE, 1'b0);
    env.settings[2] = disabled(env.settings[2]);
  endfunction

  // records a channel can make per tick of the schedule it follows
  function int unsigned per_tick(int ch);
    return ch < 2 ? 3 : 1;
  endfunction

  // stream ring checks

  task service_now();
    while (rings.busy) env.wait_cycles(1);
    rings.service_all();
  endtask

  // Records of each channel in every window of WINDOW cycles of stamp time.
  // The budget allows WINDOW / 96 of them, and a window can cut into the
  // records of one tick at each end, so the limit adds 2k.
  function void check_windows(string what);
    longint unsigned times[NUM_CH][$];
    string line = "";
    foreach (rings.stream_seen[i]) begin
      srec_t rec = rings.stream_seen[i];
      if (rec.kind == kt_ref_pkg::SREC_STAMP || rec.kind == kt_ref_pkg::SREC_STATUS)
        times[rec.channel].push_back(longint'(rec.time_stamp >> 16));
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      int unsigned most = 0;
      longint unsigned most_at = 0;
      int unsigned last = 0;
      int unsigned limit = int'(WINDOW / BUDGET_SPACING) + 2 * per_tick(ch);
      for (int first = 0; first < times[ch].size(); first++) begin
        while (last < times[ch].size() && times[ch][last] < times[ch][first] + WINDOW) last++;
        if (last - first > most) begin
          most = last - first;
          most_at = times[ch][first];
        end
      end
      line = {line, $sformatf(" ch%0d %0d records, at most %0d in a window (from cycle %0d);", ch, times[ch].size(),
                              most, most_at)};
      env.check(most <= limit,
                $sformatf("%s: budget: channel %0d has %0d stream records in the %0d cycles from cycle %0d, the budget allows %0d",
                          what, ch, most, WINDOW, most_at, limit));
    end
    env.note($sformatf("%s: stream records per %0d-cycle window:%s", what, WINDOW, line));
  endfunction

  function bit named_epoch(int ch, bit [7:0] low);
    int unsigned epoch;
    if (env.epoch_settings[ch].first(epoch) == 0) return 1'b0;
    do if (epoch[7:0] == low) return 1'b1;
    while (env.epoch_settings[ch].next(epoch) != 0);
    return 1'b0;
  endfunction

  // time order, epochs the channel was committed with, marker contents
  function void check_order(string what);
    bit [63:0] previous = '0;
    bit started = 1'b0;
    int unsigned bad_order = 0;
    int unsigned bad_epoch = 0;
    int unsigned bad_marker = 0;
    foreach (rings.stream_seen[i]) begin
      srec_t rec = rings.stream_seen[i];
      if (!named_epoch(int'(rec.channel), rec.epoch)) bad_epoch++;
      if (rec.kind == SREC_MARKER && (rec.count[47:32] != 0 || rec.count[7:0] != rec.epoch)) bad_marker++;
      if (rec.kind == SREC_OVERFLOW) continue;
      if (started && longint'(rec.time_stamp - previous) < 0) bad_order++;
      previous = rec.time_stamp;
      started = 1'b1;
    end
    env.check(bad_order == 0 && bad_epoch == 0 && bad_marker == 0,
              $sformatf("%s: %0d stream records out of time order, %0d of an epoch that never named their channel, %0d markers whose count is not their epoch",
                        what, bad_order, bad_epoch, bad_marker));
  endfunction

  task check_stream(string what);
    bit [31:0] lost;
    bit [31:0] status;
    bit err;
    bit status_err;
    service_now();
    env.read_reg(REG_STREAM_LOST, lost, err);
    env.read_reg(REG_STATUS, status, status_err);
    env.note($sformatf("%s: STREAM_LOST %0d, STREAM_OVF %0d, %0d overflow records for %0d lost, %0d records read, %0d memory stalls",
                       what, lost, status[ST_STREAM_OVF], rings.rings[0].overflow_records,
                       rings.rings[0].overflow_lost, rings.rings[0].records, stalls));
    env.check(!err && lost == 0, $sformatf("%s: loss: STREAM_LOST reads %0d (PSLVERR %0d)", what, lost, err));
    env.check(rings.rings[0].overflow_records == 0,
              $sformatf("%s: loss: the ring holds %0d overflow records for %0d lost records", what,
                        rings.rings[0].overflow_records, rings.rings[0].overflow_lost));
    env.check(!status_err && !status[ST_STREAM_OVF], $sformatf("%s: loss: STREAM_OVF set", what));
    check_windows(what);
    check_order(what);
  endtask

  // The move's join: channel 2's stop marker, channel 3's switch on its
  // boundary `join_at`, and the switch markers of channels 0 and 1 on that
  // boundary. A follower's switch arm can wait for the two triggered arms of
  // the old measurement, hence the bound. The gate the followers had open at
  // the move closes short on the switch stamp.
  task check_join(longint unsigned w, longint unsigned join_at, int unsigned move_epoch, int unsigned old_epoch,
                  string what);
    longint unsigned bound = 3 * (longint'(BUDGET_TIMEOUT) + longint'(env.cfg.fe_latency) + 12);
    srec_t markers[NUM_CH][$];
    kt_result_t list[$];
    service_now();
    foreach (rings.stream_seen[i]) begin
      srec_t rec = rings.stream_seen[i];
      if (rec.kind == SREC_MARKER && rec.count == 48'(move_epoch)) markers[rec.channel].push_back(rec);
    end
    for (int ch = 0; ch < NUM_CH; ch++)
      env.check(markers[ch].size() == 1,
                $sformatf("%s: %0d markers of channel %0d for epoch %0d, expected one (the ring holds %0d overflow records)",
                          what, markers[ch].size(), ch, move_epoch, rings.rings[0].overflow_records));
    if (markers[0].size() != 1 || markers[1].size() != 1 || markers[2].size() != 1 || markers[3].size() != 1) return;

    env.check(markers[2][0].flags[0] && arm_from(2, w + 2) == kt_ref_pkg::NEVER,
              $sformatf("%s: channel 2 stops (marker stop flag %0d, first arm from w + 2 in %0d)", what,
                        markers[2][0].flags[0], arm_from(2, w + 2)));
    env.check(!markers[3][0].flags[0] && arm_from(3, join_at) == join_at
              && markers[3][0].time_stamp >> 16 >= join_at
              && markers[3][0].time_stamp >> 16 <= join_at + longint'(BUDGET_TIMEOUT) + 2,
              $sformatf("%s: channel 3 switches on its boundary %0d (armed in %0d, marker at cycle %0d)", what, join_at,
                        arm_from(3, join_at), markers[3][0].time_stamp >> 16));
    for (int ch = 0; ch < 2; ch++) begin
      longint unsigned at = longint'(markers[ch][0].time_stamp >> 16);
      env.note($sformatf("%s: channel %0d's switch marker of epoch %0d at cycle %0d, channel 3's boundary %0d",
                         what, ch, move_epoch, at, join_at));
      env.check(!markers[ch][0].flags[0] && at >= join_at && at <= join_at + bound,
                $sformatf("%s: channel %0d joins channel 3 at its boundary %0d, marker at cycle %0d (bound %0d)",
                          what, ch, join_at, at, join_at + bound));
      read_epoch(ch, old_epoch, list);
      env.check(list.size() != 0 && list[$].header.flags.short_gate,
                $sformatf("%s: channel %0d's last gate of epoch %0d closed short by its switch (%0d results, flags 0x%03h)",
                          what, ch, old_epoch, list.size(), list.size() != 0 ? list[$].header.flags : 16'h0));
    end
  endtask

  task moved_budget();
    bit accepted;
    bit [3:0] code;
    int unsigned retries;
    longint unsigned start_w;
    longint unsigned move_w;
    longint unsigned clear_w;
    longint unsigned boundary;
    longint unsigned join_at;
    int unsigned move_epoch;
    int unsigned old_epoch;
    int unsigned stalls_before;

    // slow memory, big rings, software frees the rings every 200 cycles
    env.memory.w_ready_chance = 0.25;
    env.memory.aw_ready_chance = 0.25;
    env.memory.stall_chance = 0.0;
    stream_log2 = 16;
    result_log2 = 16;
    rings.poll_cycles = 200;
    rings.keep_stream = 1'b1;
    setup_rings();
    env.continuity_strict = 1'b0;
    fork
      drive_stalls();
    join_none

    // start
    for (int ch = 0; ch < NUM_CH; ch++)
      signal(ch, input_hz[ch], env.fe[ch].rng.range(-20.0e-6, 20.0e-6), 3.0, 0.0, 0.3);
    old_settings(1'b1);
    env.settings[3] = recip(3, FAR_SAMPLE, FAR_GATE, input_hz[3], BUDGET_TIMEOUT);
    env.settings[3].stream = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) env.set_channel(ch, env.settings[ch]);
    commit_retry(4'b1111, 1'b0, accepted, code, start_w, retries);
    env.check(accepted, $sformatf("start: COMMIT 0xF accepted (code %0d)", code));
    if (!accepted) return;
    old_epoch = env.epoch;
    env.wait_not_pending(4'b1111, 5_000, "start");
    boundary = start_w + 3;
    env.check(arm_from(3, start_w) == boundary,
              $sformatf("channel 3's first boundary arm in %0d, w + 3 = %0d", arm_from(3, start_w), boundary));

    // the move, just after channel 3's boundary
    move_settings();
    for (int ch = 0; ch < NUM_CH; ch++) env.set_channel(ch, env.settings[ch]);
    commit_retry(4'b1111, 1'b0, accepted, code, move_w, retries);
    env.note($sformatf("move commit written in %0d, %0d cycles after channel 3's boundary: accepted %0d, code %0d",
                       move_w, move_w - boundary, accepted, code));
    env.check(move_w < boundary + 1_000, $sformatf("reached: move commit in %0d, just after channel 3's boundary %0d",
                                                   move_w, boundary));
    env.check(!accepted && code == REFUSE_STREAM,
              $sformatf("refusal: move commit of streaming pulse width followers onto S = %0d accepted %0d, code %0d, expected refusal with STREAM (%0d)",
                        FAR_SAMPLE, accepted, code, REFUSE_STREAM));
    if (!accepted) begin
      env.read_expect(REG_EPOCH, env.epoch, 32'hFFFF_FFFF, "refused move: EPOCH unchanged");
      env.read_expect(REG_PENDING, 32'h0, 32'hF, "refused move: nothing pending");
    end else begin
      move_epoch = env.epoch;
    end

    // 60,000 cycles under the stalls, whatever the answer
    stalls_before = stalls;
    env.wait_until_cycle(move_w + HOLD_CYCLES);
    env.check(stalls - stalls_before >= int'(HOLD_CYCLES) / (STALL_CYCLES + FREE_MAX),
              $sformatf("the memory stalled %0d times in %0d cycles", stalls - stalls_before, HOLD_CYCLES));
    check_stream($sformatf("%0d cycles after the move commit", HOLD_CYCLES));

    if (accepted) begin
      // the move runs on to its join, which is checked as well
      join_at = boundary + longint'(FAR_SAMPLE) * longint'(FAR_GATE);
      env.fail("COMMIT 0x7 and the second move not run, because the first move commit was accepted");
    end else begin
      // stream bits off on the old partner
      old_settings(1'b0);
      for (int ch = 0; ch < 3; ch++) env.set_channel(ch, env.settings[ch]);
      commit_retry(4'b0111, 1'b0, accepted, code, clear_w, retries);
      env.check(accepted, $sformatf("COMMIT 0x7 that clears the stream bits accepted (code %0d)", code));
      if (!accepted) return;
      old_epoch = env.epoch;
      env.wait_not_pending(4'b0111, 5_000, "stream bits cleared");

      // the same move again
      move_settings();
      for (int ch = 0; ch < NUM_CH; ch++) env.set_channel(ch, env.settings[ch]);
      commit_retry(4'b1111, 1'b0, accepted, code, move_w, retries);
      env.check(accepted, $sformatf("move commit after the stream bits were cleared accepted (code %0d)", code));
      if (!accepted) return;
      move_epoch = env.epoch;
      join_at = boundary;
      while (join_at < move_w + 2) join_at += longint'(FAR_SAMPLE) * longint'(FAR_GATE);
      env.note($sformatf("second move commit written in %0d, channel 3's next boundary in %0d", move_w, join_at));
      env.check(join_at >= move_w + 10_000,
                $sformatf("reached: channels 0 and 1 ride channel 3's schedule from %0d to %0d", move_w + 2, join_at));
    end

    // through the join
    env.wait_until_cycle(join_at + AFTER_JOIN);
    begin
      bit done;
      expect_done(4'b1111, move_w, join_at + AFTER_JOIN - move_w, "move", done);
    end
    check_join(move_w, join_at, move_epoch, old_epoch, "join");
    check_stream($sformatf("%0d cycles after channel 3's boundary", AFTER_JOIN));

    stop_and_drain(4'b1111, "moved followers", 1'b0);
    check_stream("drained");
    $display("BUDGET %0d stream records read, STREAM_LOST %0d, %0d overflow records, %0d memory stalls",
             rings.rings[0].records, rings.rings[0].lost, rings.rings[0].overflow_records, stalls);
  endtask

endclass

class kt_test_list_budget;
  static function kt_test create(string name, kt_env env);
    case (name)
      "stream_moved_budget": begin
        kt_test_budget_cases test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
