// Top-level tests of ratio pairing when a pair's settings change

class kt_test_pairing_cases extends kt_test_ratio_cases;

  // what the pairing checks compared over the whole test
  int unsigned compared;
  int unsigned carried;
  int unsigned bounded;
  int unsigned spanned;

  // A's jobs of a new partner's gate that closed while the old job waited,
  // with the new partner's record that their leave bound counts from
  longint unsigned late_kept_due[string];

  function new(kt_env env, string scenario);
    super.new(env, scenario);
  endfunction

  function longint unsigned budget();
    if (scenario == "pairing_merged_switch_tick") return 800_000;
    return 400_000;
  endfunction

  // Gate indices can step back or skip within an epoch here (a follower
  // renumbered by its leader's switch, ticks merged across boundaries), and
  // paused inputs give clean gates whose rate is not the input's own.
  task body();
    env.model.stream.keep_history = 1'b1;
    env.continuity_strict = 1'b0;
    collect(4'b1111);
    setup_rings();
    case (scenario)
      "pairing_renumbered_b": renumbered_b();
      "pairing_b_three_ahead": b_three_ahead();
      "pairing_new_partner_kept": new_partner_kept();
      "pairing_b_moves_first": b_moves_first();
      "pairing_b_lags_gate": b_lags_gate();
      "pairing_merged_switch_tick": merged_switch_tick();
      default: env.fail($sformatf("no scenario %s", scenario));
    endcase
  endtask

  // records of the model's history

  function bit tick_not_before(bit [kt_ref_pkg::TICK_W-1:0] tick, bit [kt_ref_pkg::TICK_W-1:0] since);
    bit [kt_ref_pkg::TICK_W-1:0] difference = tick - since;
    return !difference[kt_ref_pkg::TICK_W-1];
  endfunction

  // The ticks of channel a's schedule in which the tick of its record `at`
  // fell. A late record carries the latest tick merged into its arm, so its
  // own tick came after that of the record before it. Returns 0 for a token,
  // a TRIG record or a record off a's own schedule.
  function bit tick_range(int a, int at, output bit [kt_ref_pkg::TICK_W-1:0] low,
                          output bit [kt_ref_pkg::TICK_W-1:0] high);
    kt_ref_pkg::hist_t record = env.model.stream.history[a][at];
    low = record.tick;
    high = record.tick;
    if (record.trig || record.kind == kt_ref_pkg::REC_KIND_TOKEN || record.tick_channel != a) return 1'b0;
    if (!record.late) return 1'b1;
    for (int i = at - 1; i >= 0; i--) begin
      kt_ref_pkg::hist_t previous = env.model.stream.history[a][i];
      if (previous.trig || previous.kind == kt_ref_pkg::REC_KIND_TOKEN) continue;
      if (previous.tick_channel != a) return 1'b0;
      low = previous.tick + 1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // channel ch's first record of an epoch and gate index, -1 when there is none
  function int first_of_gate(int ch, bit [31:0] epoch, bit [31:0] gate);
    foreach (env.model.stream.history[ch][i])
      if (!env.model.stream.history[ch][i].trig && env.model.stream.history[ch][i].epoch == epoch &&
          env.model.stream.history[ch][i].gate == gate)
        return i;
    return -1;
  endfunction

  // channel ch's tick or switch stamp with timestamp ts, -1 when there is none
  function int stamp_at(int ch, bit [63:0] ts);
    for (int i = env.model.stream.history[ch].size() - 1; i >= 0; i--)
      if (env.model.stream.history[ch][i].kind == kt_ref_pkg::REC_KIND_STAMP && !env.model.stream.history[ch][i].trig
          && env.model.stream.history[ch][i].ts == ts)
        return i;
    return -1;
  endfunction

  // The record that closed a gate the model closed in cycle `closed`, -1 when
  // there is none. A token reaches the sequencer one cycle after that cycle.
  function int close_at(int ch, longint unsigned closed);
    foreach (env.model.stream.history[ch][i]) begin
      kt_ref_pkg::hist_t record = env.model.stream.history[ch][i];
      if (record.trig) continue;
      if (record.kind != kt_ref_pkg::REC_KIND_TOKEN && record.cycle == closed) return i;
      if (record.kind == kt_ref_pkg::REC_KIND_TOKEN && record.cycle == closed + 1) return i;
    end
    return -1;
  endfunction

  // B's gate of `epoch` that was open at B's first record of A's tick `opened`
  // or a later tick of that schedule, null when B had none open there
  function kt_ref_pkg::kt_ref_result gate_holding(int b, bit [31:0] epoch, kt_ref_pkg::hist_t opened);
    int at = -1;
    foreach (env.model.stream.history[b][i]) begin
      kt_ref_pkg::hist_t record = env.model.stream.history[b][i];
      if (record.trig || record.kind == kt_ref_pkg::REC_KIND_TOKEN || record.epoch != epoch ||
          record.tick_channel != opened.tick_channel)
        continue;
      if (tick_not_before(record.tick, opened.tick)) begin
        at = i;
        break;
      end
    end
    if (at < 0) return null;
    foreach (env.model.channels[b].results[j]) begin
      kt_ref_pkg::kt_ref_result gate = env.model.channels[b].results[j];
      int first;
      int last;
      if (gate.words[1] != epoch) continue;
      first = stamp_at(b, {gate.words[15], gate.words[14]});
      last = close_at(b, gate.closed);
      if (first >= 0 && first <= at && (last < 0 || last > at)) return gate;
    end
    return null;
  endfunction

  // pairing checks

  // Every ratio result of channel a in the result ring against B's gate that
  // was open at A's opening tick. A result with data must overlap that gate
  // in time and carry exactly its operands and flags. With `carry` set, a gate
  // of two or more stamps whose B gate of the same index holds two or more
  // and closes after A's opening stamp must not leave without it.
  function void check_pairing(int a, bit carry, string what);
    foreach (rings.ring_results[a][i]) begin
      kt_result_t record = rings.ring_results[a][i];
      kt_ch_settings used = env.settings_of(a, record.epoch);
      kt_ref_pkg::kt_ref_result b_gate;
      bit b_data;
      bit same_index;
      bit b_after_open = 1'b0;
      bit [63:0] b_open;
      bit [63:0] b_close;
      int opening;
      string where;
      if (used == null || used.mode != 3'd2) continue;
      where = $sformatf("%s: ratio result of channel %0d epoch %0d gate %0d", what, a, record.epoch, record.gate);
      opening = stamp_at(a, record.open_ts);
      if (opening < 0) begin
        env.fail($sformatf("%s: no stamp of channel %0d opened it (open_ts 0x%016h)", where, a, record.open_ts));
        continue;
      end
      b_gate = gate_holding(int'(used.partner), record.epoch, env.model.stream.history[a][opening]);
      b_data = b_gate != null && b_gate.words[3] >= 2;
      same_index = b_gate != null && b_gate.words[2] == record.gate;

      // A deferred opening arm carries an early tick, so B's gate must also
      // reach past A's opening stamp in time to cover any of A's gate.
      if (b_data) begin
        b_open = {b_gate.words[15], b_gate.words[14]};
        b_close = b_open + {b_gate.words[13], b_gate.words[12]};
        b_after_open = $signed(b_close - record.open_ts) > 0;
      end

      if (!record.header.flags.no_data) begin
        mode_values_t values;
        bit [15:0] b_flags;
        env.check(b_data, $sformatf("%s: has data, but channel %0d had no gate of two or more stamps open at A's opening tick",
                                    where, used.partner));
        if (!b_data) continue;
        env.check(b_after_open && $signed(b_open - (record.open_ts + record.delta_time)) < 0,
                  $sformatf("%s: spans 0x%016h to 0x%016h, but B's gate of its opening tick spans 0x%016h to 0x%016h",
                            where, record.open_ts, record.open_ts + record.delta_time, b_open, b_close));
        values = kt_ref_modes::ratio_values(record.delta_count[47:0], record.delta_time, 48'({b_gate.words[11],
                                            b_gate.words[10]}), {b_gate.words[13], b_gate.words[12]}, used.nominal);
        env.check(record.value0 == values.value0 && record.value1 == values.value1 && record.deviation == values.deviation,
                  $sformatf("%s: 0x%016h 0x%016h %0d, expected 0x%016h 0x%016h %0d from B's gate %0d of that tick (open 0x%016h, closed in cycle %0d)",
                            where, record.value0, record.value1, $signed(record.deviation), values.value0,
                            values.value1, $signed(values.deviation), b_gate.words[2],
                            {b_gate.words[15], b_gate.words[14]}, b_gate.closed));
        b_flags = b_gate.words[0][31:16];
        b_flags[9] = 1'b0;
        env.check((record.header.flags & b_flags) == b_flags,
                  $sformatf("%s: flags 0x%03h do not hold the flags 0x%03h of B's gate of that tick", where,
                            record.header.flags, b_flags));
        compared++;
        if (same_index) carried++;
      end else if (carry && record.samples >= 2 && b_data && same_index && b_after_open) begin
        env.check(1'b0, $sformatf("%s: left without B (flags 0x%03h, %0d samples), although channel %0d's gate %0d of that tick closed in cycle %0d with %0d stamps and flags 0x%03h",
                                  where, record.header.flags, record.samples, used.partner, b_gate.words[2],
                                  b_gate.closed, b_gate.words[3], b_gate.words[0][31:16]));
      end
    end
  endfunction

  // B's gate lies in A's gate by A's ticks: every record of it up to the one
  // that closes it is on A's schedule and before A's closing tick, it opens
  // at or after the tick that opened A's gate, and it closes on B's record
  // of A's closing tick or a later one, or on B's switch or stop.
  function bit b_gate_inside(int a, int b, kt_ref_pkg::kt_ref_result gate, bit open_known,
                             bit [kt_ref_pkg::TICK_W-1:0] open_low, bit close_known,
                             bit [kt_ref_pkg::TICK_W-1:0] close_low, bit [kt_ref_pkg::TICK_W-1:0] close_high);
    int first = stamp_at(b, {gate.words[15], gate.words[14]});
    int last = close_at(b, gate.closed);
    kt_ref_pkg::hist_t ending;
    if (first < 0 || last <= first) return 1'b0;
    for (int i = first; i < last; i++) begin
      kt_ref_pkg::hist_t record = env.model.stream.history[b][i];
      if (record.trig) continue;
      if (record.tick_channel != a || (close_known && tick_not_before(record.tick, close_high))) return 1'b0;
    end
    if (open_known && !tick_not_before(env.model.stream.history[b][first].tick, open_low)) return 1'b0;
    ending = env.model.stream.history[b][last];
    if (ending.epoch != gate.words[1]) return 1'b1;
    return ending.tick_channel == a && (!close_known || tick_not_before(ending.tick, close_low));
  endfunction

  // Every ratio result with data of channel a must carry the operands of a
  // gate of B of its epoch that lies in A's gate, whatever the gate indices
  // say. The gates of B are the model's, which the result ring holds to the
  // design's, and a gate matches when its dn and dt give exactly the
  // result's values.
  function void check_inside(int a, string what);
    foreach (rings.ring_results[a][i]) begin
      kt_result_t record = rings.ring_results[a][i];
      kt_ch_settings used = env.settings_of(a, record.epoch);
      kt_ref_pkg::kt_ref_result a_gate;
      int b;
      int opening;
      int closing;
      bit open_known;
      bit close_known;
      bit [kt_ref_pkg::TICK_W-1:0] open_low;
      bit [kt_ref_pkg::TICK_W-1:0] open_high;
      bit [kt_ref_pkg::TICK_W-1:0] close_low;
      bit [kt_ref_pkg::TICK_W-1:0] close_high;
      bit found = 1'b0;
      string outside = "";
      string where;
      if (used == null || used.mode != 3'd2 || record.header.flags.no_data) continue;
      b = int'(used.partner);
      where = $sformatf("%s: ratio result of channel %0d epoch %0d gate %0d", what, a, record.epoch, record.gate);
      a_gate = model_result(a, record.epoch, record.gate);
      opening = first_of_gate(a, record.epoch, record.gate);
      closing = a_gate == null ? -1 : close_at(a, a_gate.closed);
      if (opening < 0 || closing < 0) begin
        env.fail($sformatf("%s: the model has no record of channel %0d that opened or closed that gate", where, a));
        continue;
      end
      open_known = tick_range(a, opening, open_low, open_high);
      close_known = tick_range(a, closing, close_low, close_high);

      foreach (env.model.channels[b].results[j]) begin
        kt_ref_pkg::kt_ref_result gate = env.model.channels[b].results[j];
        mode_values_t values;
        if (gate.words[1] != record.epoch || gate.words[3] < 2) continue;
        values = kt_ref_modes::ratio_values(record.delta_count[47:0], record.delta_time, 48'({gate.words[11],
                                            gate.words[10]}), {gate.words[13], gate.words[12]}, used.nominal);
        if (record.value0 != values.value0 || record.value1 != values.value1 || record.deviation != values.deviation)
          continue;
        if (b_gate_inside(a, b, gate, open_known, open_low, close_known, close_low, close_high)) found = 1'b1;
        else outside = {outside, $sformatf(" gate %0d closed in cycle %0d", gate.words[2], gate.closed)};
      end
      env.check(found, $sformatf("%s, A's ticks %s to %s: its B operands come from no gate of channel %0d that lies in A's gate (%s)",
                                  where, open_known ? $sformatf("%0d", open_low) : "unknown",
                                  close_known ? $sformatf("%0d", close_high) : "unknown", b,
                                  outside == "" ? "they match no gate of that epoch" : {"they match", outside}));
      spanned++;
    end
  endfunction

  // Every ratio job of channel a enters kt_fin within the bound that follows
  // from leaving four cycles after the later of its closing record and B's
  // record that ends A's gate: B's record of A's closing tick or a later one,
  // or B's first record of a newer epoch (switch, stop or token).
  function void check_leave_bound(int a, string what);
    foreach (env.model.channels[a].results[i]) begin
      kt_ref_pkg::kt_ref_result result = env.model.channels[a].results[i];
      kt_ch_settings used = env.settings_of(a, result.words[1]);
      kt_ref_pkg::hist_t closing;
      int close_index;
      int b_end = -1;
      longint unsigned due;
      longint unsigned arrival = kt_ref_pkg::NEVER;
      longint unsigned bound;
      string where;
      if (used == null || used.mode != 3'd2) continue;
      where = $sformatf("%s: ratio job of channel %0d epoch %0d gate %0d", what, a, result.words[1], result.words[2]);
      close_index = close_at(a, result.closed);
      if (close_index < 0) begin
        env.fail($sformatf("%s: no record of channel %0d closed it in cycle %0d", where, a, result.closed));
        continue;
      end
      closing = env.model.stream.history[a][close_index];

      foreach (env.model.stream.history[used.partner][j]) begin
        kt_ref_pkg::hist_t record = env.model.stream.history[used.partner][j];
        if (record.trig) continue;
        if ($signed(record.epoch - result.words[1]) > 0 ||
            (closing.kind != kt_ref_pkg::REC_KIND_TOKEN && record.kind != kt_ref_pkg::REC_KIND_TOKEN &&
             record.epoch == result.words[1] && record.tick_channel == closing.tick_channel &&
             tick_not_before(record.tick, closing.tick))) begin
          b_end = j;
          break;
        end
      end
      if (b_end < 0) begin
        env.fail($sformatf("%s: no record of channel %0d ended A's gate", where, used.partner));
        continue;
      end
      due = closing.cycle;
      if (late_kept_due.exists(kt_ref_pkg::kt_ref_room::key(a, result.words[1], result.words[2]))) begin
        longint unsigned record_cycle = late_kept_due[kt_ref_pkg::kt_ref_room::key(a, result.words[1], result.words[2])];
        if (record_cycle > due) due = record_cycle;
        where = {where, " (new partner's gate closed while the old job waited)"};
      end else if (env.model.stream.history[used.partner][b_end].cycle > due) begin
        due = env.model.stream.history[used.partner][b_end].cycle;
      end

      foreach (env.model.fin_in[a][j])
        if (env.model.fin_in[a][j].epoch == result.words[1] && env.model.fin_in[a][j].gate == result.words[2]) begin
          arrival = env.model.fin_in[a][j].cycle;
          break;
        end
      if (arrival == kt_ref_pkg::NEVER) begin
        env.fail($sformatf("%s: never entered kt_fin; its gate closed in cycle %0d and B's record in %0d", where,
                           closing.cycle, env.model.stream.history[used.partner][b_end].cycle));
        continue;
      end
      bound = env.model.ratio_arrival_bound(a, due, arrival);
      env.check(arrival <= bound,
                $sformatf("%s: entered kt_fin in cycle %0d, due by %0d (A's closing record in %0d, channel %0d's record of that tick or switch in %0d)",
                          where, arrival, bound, closing.cycle, used.partner,
                          env.model.stream.history[used.partner][b_end].cycle));
      bounded++;
    end
  endfunction

  // Drain the rings and run every pairing check on channel a, then the
  // check of each ratio against B's gate of the same epoch and index. A
  // test whose ratio jobs all leave without B clears `with_data`.
  task check_all(int a, bit carry, string what, bit with_data = 1'b1);
    wait_result_ring(20_000);
    rings.drain(100_000, what);
    check_pairing(a, carry, what);
    check_inside(a, what);
    check_leave_bound(a, what);
    env.note($sformatf("%s: %0d ratio results with data compared with B's gate of A's opening tick (%0d of the same index), %0d checked for a B gate inside A's gate, %0d jobs checked against the leave bound",
                       what, compared, carried, spanned, bounded));
    env.check((compared > 0 || !with_data) && bounded > 0, $sformatf("%s: pairing checks ran on ratio results", what));
    void'(mode_check.check_ratios(what));
  endtask

  // The stop's last results reach the result ring some cycles after their
  // windows, and the drain reads the rings only while stream records wait.
  task wait_result_ring(longint unsigned max_cycles);
    longint unsigned start = env.sys.cycle;
    bit behind;
    do begin
      env.wait_cycles(100);
      rings.service_all();
      behind = 1'b0;
      for (int ch = 0; ch < NUM_CH; ch++)
        if (rings.result_index[ch] < env.model.channels[ch].results.size()) behind = 1'b1;
    end while (behind && env.sys.cycle < start + max_cycles);
  endtask

  // stimulus

  // one pulse per tick of channel `schedule`, `delay` cycles after each tick
  function void locked_input(int ch, int schedule, int unsigned sample, longint unsigned delay);
    longint unsigned tick = env.model.channels[schedule].next_tick;
    signal(ch, tick_hz(sample));
    env.fe[ch].input_signal.start_ps = cycle_ps(tick + delay) + 0.4 * env.cfg.period_ps;
    env.fe[ch].retarget($realtime);
  endfunction

  // the next boundary tick of channel ch at least `ahead` cycles from now
  task boundary_after(int ch, longint unsigned ahead, output longint unsigned boundary);
    do begin
      env.wait_cycles(1);
      boundary = next_boundary(ch);
    end while (boundary == kt_ref_pkg::NEVER || boundary < env.sys.cycle + ahead);
  endtask

  // results of a channel's model gates of one epoch and index
  function int unsigned gates_of(int ch, bit [31:0] epoch, bit [31:0] gate);
    int unsigned found = 0;
    foreach (env.model.channels[ch].results[i])
      if (env.model.channels[ch].results[i].words[1] == epoch && env.model.channels[ch].results[i].words[2] == gate)
        found++;
    return found;
  endfunction

  // R10-14. Channel 0 (A, S = 96, G = 10) and channel 1 (B) in ratio, with
  // channel 3 on its own schedule (S = 2,000, G = 20). A commit puts A on mode
  // 0 and B on channel 3's schedule, so A switches at its boundary T and B
  // follows A's new schedule under the old epoch until channel 3's boundary,
  // some 18,000 cycles on, taking A's new gate indices from 0. In the first
  // round A's input pauses over T for 3,600 cycles, so A's switch stamp comes
  // after B has closed a second gate 1 of the old epoch. In the second B is
  // silent for three gates before T and A's last ratio gate is gate 22, so B's
  // position passes it only at B's switch.
  task renumbered_b();
    localparam int A = 0;
    localparam int B = 1;
    localparam int P = 3;
    localparam bit [3:0] NAMED = 4'b1011;
    int unsigned reached = 0;
    bit ok;
    env.mode_check.input_paused[A] = 1'b1;
    for (int round = 0; round < 2; round++) begin
      longint unsigned boundary;
      longint unsigned w;
      bit [3:0] code;
      bit [31:0] old_epoch;
      bit [31:0] gate;
      longint unsigned arrival = kt_ref_pkg::NEVER;
      kt_ref_pkg::kt_ref_result a_gate;
      int unsigned b_before = 0;

      signal(A, 9.1e6, 2.0e-6, 5.0);
      signal(B, 7.3e6, -3.0e-6, 5.0);
      signal(P, 3.1e6, 1.0e-6, 5.0);
      ratio_pair(A, B, 96, 10, 6_000, round == 0 ? 6_000 : 600, 9.1e6, 7.3e6);
      env.settings[P] = recip(P, 2_000, 20, 3.1e6, 6_000);
      start_named(NAMED, ok);
      if (!ok) return;
      old_epoch = env.epoch;

      if (round == 0) begin
        env.wait_cycles(300);
        boundary_after(A, 100, boundary);
        gate = env.model.channels[A].gate_index + 1;
        silence(A, boundary + 500, boundary + 4_100);
        boundary += 960;
      end else begin
        env.wait_cycles(17_500);
        mute(B);
        env.wait_cycles(3_600);
        boundary_after(A, 300, boundary);
        gate = env.model.channels[A].gate_index;
      end
      env.note($sformatf("round %0d: A's switch due at its boundary tick %0d, which closes gate %0d", round, boundary,
                         gate));

      // A's next close would end the wait, so its new gate is long in round 1
      env.settings[A].mode = MODE_RECIP;
      env.settings[A].partner = 2'(A);
      if (round == 1) env.settings[A].gate = 500;
      env.settings[B].partner = 2'(P);
      commit_at(NAMED, boundary - 200, ok, code, w);
      env.check(ok, $sformatf("round %0d: commit 0xB accepted (code %0d)", round, code));
      if (!ok) return;
      env.wait_not_pending(NAMED, 60_000, "B onto channel 3's schedule");
      env.wait_cycles(2_000);

      // B's gates of the old epoch that closed after A's switch tick and before A's gate
      a_gate = model_result(A, old_epoch, gate);
      foreach (env.model.channels[B].results[i])
        if (a_gate != null && env.model.channels[B].results[i].words[1] == old_epoch &&
            env.model.channels[B].results[i].closed > boundary && env.model.channels[B].results[i].closed < a_gate.closed)
          b_before++;
      foreach (env.model.fin_in[A][i])
        if (env.model.fin_in[A][i].epoch == old_epoch && env.model.fin_in[A][i].gate == gate)
          arrival = env.model.fin_in[A][i].cycle;
      env.note($sformatf("round %0d: B closed %0d gates of epoch %0d between A's switch tick and A's close of gate %0d, %0d of them of index %0d, its first record of epoch %0d came in cycle %0d, A's job entered kt_fin in cycle %0d",
                         round, b_before, old_epoch, gate, gates_of(B, old_epoch, gate), gate, env.epoch,
                         first_record(B, env.epoch), arrival));
      if (round == 0 && b_before >= 3) reached++;
      if (round == 1 && a_gate != null && gates_of(B, old_epoch, gate) == 0 &&
          first_record(B, env.epoch) > boundary + 10_000)
        reached++;

      env.settings[A].enable = 1'b0;
      env.settings[B].enable = 1'b0;
      env.settings[P].enable = 1'b0;
      expect_room_back(NAMED, $sformatf("round %0d", round));
    end
    env.check(reached == 2, $sformatf("reached: %0d of 2 rounds with B on A's new schedule under its old epoch as planned",
                                      reached));
    check_all(A, 1'b0, "B renumbered under its old epoch");
  endtask

  // R10-15. Channel 0 (A, S = 96, G = 10) and channel 1 (B) on 10 and 5.2 MHz
  // with TIMEOUT 6,000. A's input stops 500 cycles into gate N, so its arm
  // waits while B closes gates N and N + 1. In the first two rounds a stop of
  // both completes 40 cycles after a tick in B's gate N + 2, when B's arm has
  // answered, so B's stop token closes B's third gate some cycles before A's
  // disarmed arm and stop token close A's gate N. In the last two A's input
  // comes back after B's third close and A's merged boundary closes gate N.
  task b_three_ahead();
    localparam int A = 0;
    localparam int B = 1;
    localparam bit [3:0] PAIR = 4'b0011;
    int unsigned reached = 0;
    bit ok;
    env.mode_check.input_paused[A] = 1'b1;
    for (int round = 0; round < 4; round++) begin
      longint unsigned boundary;
      longint unsigned w;
      bit [3:0] code;
      bit [31:0] old_epoch;
      bit [31:0] gate;
      kt_ref_pkg::kt_ref_result a_gate;
      kt_ref_pkg::kt_ref_result b_third;

      signal(A, 10.0e6, 2.0e-6, 5.0);
      signal(B, 5.2e6, -3.0e-6, 5.0);
      ratio_pair(A, B, 96, 10, 6_000, 6_000, 10.0e6, 5.2e6);
      start_named(PAIR, ok);
      if (!ok) return;
      old_epoch = env.epoch;
      env.wait_cycles(2_000);
      boundary_after(A, 100, boundary);
      env.wait_until_cycle(boundary + 20);
      gate = env.model.channels[A].gate_index;

      env.settings[A].enable = 1'b0;
      env.settings[B].enable = 1'b0;
      if (round < 2) begin
        silence(A, boundary + 500, boundary + 1_000_000_000);
        commit_at(PAIR, boundary + 2 * 960 + 96 * (3 * longint'(round)) + 40, ok, code, w);
        env.check(ok, $sformatf("round %0d: stop accepted (code %0d)", round, code));
        if (!ok) return;
        expect_result(A, old_epoch, gate, flag(FLAG_PARTIAL), 16'h0, 20_000,
                      $sformatf("round %0d: A's partial gate", round));
        restart_input(A, real'(env.sys.cycle) + 5.0);
      end else begin
        silence(A, boundary + 500, boundary + 3 * 960 + 150 + 200 * (longint'(round) - 2));
        env.wait_until_cycle(boundary + 5_000);
        stop_mid_gate(PAIR);
      end

      a_gate = model_result(A, old_epoch, gate);
      b_third = model_result(B, old_epoch, gate + 2);
      env.note($sformatf("round %0d: gate %0d, stop tokens of A %0d and B %0d, A's gate %s, B's gate %0d %s", round,
                         gate, last_token(A), last_token(B), a_gate == null ? "never closed" : a_gate.describe(),
                         gate + 2, b_third == null ? "never closed" : b_third.describe()));
      if (a_gate != null && a_gate.words[3] >= 2 && b_third != null && b_third.closed < a_gate.closed &&
          model_result(B, old_epoch, gate) != null && model_result(B, old_epoch, gate).words[3] >= 2 &&
          (round >= 2 || last_token(B) < last_token(A)))
        reached++;
      expect_room_back(PAIR, $sformatf("round %0d", round));
    end
    env.check(reached == 4, $sformatf("reached: %0d of 4 rounds with B's gate N + 2 closed before A's gate N", reached));
    check_all(A, 1'b1, "three B gates ahead of A's close");
  endtask

  // R10-16. Channel 0 (A, S = 480, G = 2) in ratio with channel 1, and a
  // commit that makes stopped channel 2 the new B and puts channel 1, silent
  // from 300 cycles before A's switching boundary, on its own schedule. Both
  // inputs of the new pair have one pulse per tick, channel 2's some cycles
  // after A's tick and A's 60 cycles after it, so channel 2's gate 0 closes
  // while A's last job of channel 1 still waits, and A's gate 0 of the new
  // pair waits for channel 2's next record, a tick later. That job's leave
  // bound counts from channel 2's first record after the old job left.
  task new_partner_kept();
    localparam int A = 0;
    localparam int OLD = 1;
    localparam int NEW = 2;
    localparam bit [3:0] NAMED = 4'b0111;
    longint unsigned delays[2] = '{10, 25};
    int unsigned reached = 0;
    int unsigned kept = 0;
    bit ok;
    env.mode_check.input_paused[A] = 1'b1;
    for (int round = 0; round < 2; round++) begin
      longint unsigned boundary;
      longint unsigned w;
      bit [3:0] code;
      bit [31:0] old_epoch;
      bit [31:0] new_epoch;
      kt_ref_pkg::kt_ref_result a_gate;
      kt_ref_pkg::kt_ref_result b_gate;

      signal(OLD, 7.3e6, -3.0e-6, 5.0);
      ratio_pair(A, OLD, 480, 2, 6_000, 6_000, tick_hz(480), 7.3e6);
      env.settings[NEW] = disabled(recip(NEW, 480, 2, 1.0, 6_000));
      start_named(NAMED, ok);
      if (!ok) return;
      old_epoch = env.epoch;
      locked_input(A, A, 480, 60);
      env.wait_cycles(4_000);

      boundary_after(A, 400, boundary);
      locked_input(NEW, A, 480, delays[round]);
      silence(OLD, boundary - 300, boundary + 1_000_000_000);
      env.settings[A].partner = 2'(NEW);
      env.settings[OLD] = recip(OLD, 960, 10, 7.3e6, 6_000);
      env.settings[NEW] = recip(NEW, 480, 2, 1.0, 6_000);
      env.settings[NEW].arm_source = 1'b1;
      env.settings[NEW].partner = 2'(A);
      commit_at(NAMED, boundary - 200, ok, code, w);
      env.check(ok, $sformatf("round %0d: commit 0x7 accepted (code %0d)", round, code));
      if (!ok) return;
      new_epoch = env.epoch;
      env.wait_cycles(4_000);

      a_gate = model_result(A, new_epoch, 0);
      b_gate = model_result(NEW, new_epoch, 0);
      env.note($sformatf("round %0d: A's gate 0 %s, channel 2's gate 0 %s", round,
                         a_gate == null ? "never closed" : a_gate.describe(),
                         b_gate == null ? "never closed" : b_gate.describe()));
      if (a_gate != null && b_gate != null && b_gate.closed < a_gate.closed && b_gate.words[3] >= 2) reached++;
      if (a_gate != null && a_gate.known[0] && !a_gate.words[0][16 + FLAG_NO_DATA]) kept++;
      if (b_gate != null) note_late_kept(A, NEW, old_epoch, new_epoch, b_gate, round);

      env.settings[A].enable = 1'b0;
      env.settings[OLD].enable = 1'b0;
      env.settings[NEW].enable = 1'b0;
      expect_room_back(NAMED, $sformatf("round %0d", round));
      signal(OLD, 7.3e6, -3.0e-6, 5.0);
    end
    env.note($sformatf("A's gate 0 of the new pair carried channel 2's gate 0 in %0d of 2 rounds", kept));
    env.check(reached == 2, $sformatf("reached: %0d of 2 rounds with channel 2's gate 0 closed before A's", reached));
    check_all(A, 1'b0, "new partner's gate while the old job waits");
  endtask

  // When the new partner's gate 0 closed before A's last job of the old
  // partner left, A's job of gate 0 may wait for the new partner's first
  // record other than a TRIG record after that leave.
  function void note_late_kept(int a, int b, bit [31:0] old_epoch, bit [31:0] new_epoch,
                               kt_ref_pkg::kt_ref_result b_gate, int round);
    kt_ref_pkg::kt_ref_result old_job;
    string old_key;
    longint unsigned left;
    foreach (env.model.channels[a].results[i])
      if (env.model.channels[a].results[i].words[1] == old_epoch) old_job = env.model.channels[a].results[i];
    if (old_job == null) return;
    old_key = kt_ref_pkg::kt_ref_room::key(a, old_epoch, old_job.words[2]);
    if (!env.model.ratio_left_key.exists(old_key)) return;
    left = env.model.ratio_left_key[old_key];
    if (b_gate.closed >= left) return;
    foreach (env.model.stream.history[b][i]) begin
      kt_ref_pkg::hist_t record = env.model.stream.history[b][i];
      if (record.trig || record.cycle <= left) continue;
      late_kept_due[kt_ref_pkg::kt_ref_room::key(a, new_epoch, 32'h0)] = record.cycle;
      env.note($sformatf("round %0d: A's old job of gate %0d left on the record of cycle %0d, after channel %0d's gate 0 closed in %0d, so A's gate 0 is due from channel %0d's record of cycle %0d",
                         round, old_job.words[2], left, b, b_gate.closed, b, record.cycle));
      return;
    end
  endfunction

  // R10-17. Channel 0 (A, S = 960, G = 4) and channel 1 (B) in ratio, with
  // channel 3 on its own schedule (S = 96, G = 10). A commit 100 or 400
  // cycles into A's gate N puts A on mode 0 and B on channel 3's schedule. B
  // switches at channel 3's boundary, within 960 cycles, and its switch stamp
  // closes B's gate N short. Channel 3's next two boundaries close B's gates
  // 0 and 1 of the new epoch before A's switch stamp closes A's gate N.
  task b_moves_first();
    localparam int A = 0;
    localparam int B = 1;
    localparam int P = 3;
    localparam bit [3:0] NAMED = 4'b1011;
    longint unsigned offsets[2] = '{100, 400};
    int unsigned reached = 0;
    bit ok;
    for (int round = 0; round < 2; round++) begin
      longint unsigned boundary;
      longint unsigned w;
      bit [3:0] code;
      bit [31:0] old_epoch;
      bit [31:0] new_epoch;
      bit [31:0] gate;
      kt_ref_pkg::kt_ref_result a_gate;
      kt_ref_pkg::kt_ref_result b_gate;
      kt_ref_pkg::kt_ref_result b_second;

      signal(A, 9.1e6, 2.0e-6, 5.0);
      signal(B, 7.3e6, -3.0e-6, 5.0);
      signal(P, 3.1e6, 1.0e-6, 5.0);
      ratio_pair(A, B, 960, 4, 6_000, 6_000, 9.1e6, 7.3e6);
      env.settings[P] = recip(P, 96, 10, 3.1e6, 6_000);
      start_named(NAMED, ok);
      if (!ok) return;
      old_epoch = env.epoch;
      env.wait_cycles(5_000);
      boundary_after(A, 200, boundary);
      env.wait_until_cycle(boundary + 20);
      gate = env.model.channels[A].gate_index;

      env.settings[A].mode = MODE_RECIP;
      env.settings[A].partner = 2'(A);
      env.settings[B].partner = 2'(P);
      commit_at(NAMED, boundary + offsets[round], ok, code, w);
      env.check(ok, $sformatf("round %0d: commit 0xB accepted (code %0d)", round, code));
      if (!ok) return;
      new_epoch = env.epoch;
      env.wait_not_pending(NAMED, 20_000, "A and B apart");
      env.wait_cycles(2_000);

      a_gate = model_result(A, old_epoch, gate);
      b_gate = model_result(B, old_epoch, gate);
      b_second = model_result(B, new_epoch, 1);
      env.note($sformatf("round %0d: A's gate %0d %s, B's %s, B's new gate 1 %s", round, gate,
                         a_gate == null ? "never closed" : a_gate.describe(),
                         b_gate == null ? "never closed" : b_gate.describe(),
                         b_second == null ? "never closed" : b_second.describe()));
      if (a_gate != null && b_gate != null && b_second != null && b_gate.words[0][16 + FLAG_SHORT] &&
          b_gate.words[3] >= 2 && b_second.closed < a_gate.closed)
        reached++;

      env.settings[A].enable = 1'b0;
      env.settings[B].enable = 1'b0;
      env.settings[P].enable = 1'b0;
      expect_room_back(NAMED, $sformatf("round %0d", round));
    end
    env.check(reached == 2, $sformatf("reached: %0d of 2 rounds with B's short gate and two new gates before A's close",
                                      reached));
    check_all(A, 1'b1, "B on another schedule first");
  endtask

  // R10-27. Channel 0 (A, S = 96, G = 10) and channel 1 (B) in ratio on 9.1
  // and 7.3 MHz with TIMEOUT 6,000. B's input pauses 300 cycles into gate N
  // and comes back 150 to 750 cycles after A's boundary of gate N + 2, so
  // A's close of gate N + 1 comes first. B's waiting arm and its merged
  // boundary arm then close B's gate N without a flag, as no timeout fell.
  task b_lags_gate();
    localparam int A = 0;
    localparam int B = 1;
    localparam bit [3:0] PAIR = 4'b0011;
    int unsigned reached = 0;
    bit ok;
    env.mode_check.input_paused[B] = 1'b1;
    for (int round = 0; round < 3; round++) begin
      longint unsigned boundary;
      bit [31:0] old_epoch;
      bit [31:0] gate;
      kt_ref_pkg::kt_ref_result a_next;
      kt_ref_pkg::kt_ref_result b_gate;

      signal(A, 9.1e6, 2.0e-6, 5.0);
      signal(B, 7.3e6, -3.0e-6, 5.0);
      ratio_pair(A, B, 96, 10, 6_000, 6_000, 9.1e6, 7.3e6);
      start_named(PAIR, ok);
      if (!ok) return;
      old_epoch = env.epoch;
      env.wait_cycles(2_000);
      boundary_after(A, 100, boundary);
      env.wait_until_cycle(boundary + 20);
      gate = env.model.channels[A].gate_index;
      silence(B, boundary + 300, boundary + 2 * 960 + 150 + 300 * longint'(round));
      env.wait_until_cycle(boundary + 5_000);

      a_next = model_result(A, old_epoch, gate + 1);
      b_gate = model_result(B, old_epoch, gate);
      env.note($sformatf("round %0d: B's gate %0d %s, A's gate %0d %s", round, gate,
                         b_gate == null ? "never closed" : b_gate.describe(), gate + 1,
                         a_next == null ? "never closed" : a_next.describe()));
      if (a_next != null && b_gate != null && b_gate.closed > a_next.closed && b_gate.words[3] >= 2 &&
          b_gate.words[0][16 + FLAG_NO_SIGNAL +: 3] == 3'b000 && !b_gate.words[0][16 + FLAG_MISSED])
        reached++;

      stop_mid_gate(PAIR);
      env.settings[A].enable = 1'b0;
      env.settings[B].enable = 1'b0;
      expect_room_back(PAIR, $sformatf("round %0d", round));
    end
    env.check(reached == 3, $sformatf("reached: %0d of 3 rounds with B's clean gate N after A's close of N + 1",
                                      reached));
    check_all(A, 1'b1, "B a gate behind A");
  endtask

  // Channel 0 (A) is a ratio A on its own schedule (S = 96, G = 10, TIMEOUT
  // 20,000) with channel 1 (B) on its schedule, and channel 3 runs on its
  // own (S = 2,000, G = 40, TIMEOUT 3,000), on 10, 7 and 10 MHz. A's first
  // tick f opens gate 0, and B's input pauses from f + 140 to f + 2,980, so
  // B has no stamp in A's gate 1. A commit that completes in f + 1,060 puts
  // A on mode 0 and moves B to channel 3, whose boundary is 80,000 cycles
  // off. A switches in f + 1,920, and B follows A's new schedule under its
  // old epoch with A's new gate indices. B's arm of f + 192 is answered
  // late, and its deferred arm then merges A's switching tick with A's new
  // ticks up to the boundary of A's new gate 1. A's input pauses from
  // f + 1,950 to f + 4,140, so A's next close is late. A's job of gate 1
  // must leave without B, within the leave bound, in every round.
  task merged_switch_tick();
    localparam int A = 0;
    localparam int B = 1;
    localparam int P = 3;
    localparam bit [3:0] NAMED = 4'b1011;
    localparam int ROUNDS = 3;
    int unsigned reached = 0;
    bit ok;
    env.mode_check.input_paused[A] = 1'b1;
    env.mode_check.input_paused[B] = 1'b1;
    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned start;
      longint unsigned first;
      longint unsigned w;
      bit [3:0] code;
      bit [31:0] ratio_epoch;
      string where = $sformatf("round %0d", round);

      signal(A, 10.0e6, 0.0, 5.0);
      signal(B, 7.0e6, 0.0, 5.0);
      signal(P, 10.0e6, 0.0, 5.0);
      ratio_pair(A, B, 96, 10, 20_000, 20_000, 10.0e6, 7.0e6);
      env.settings[P] = recip(P, 2_000, 40, 10.0e6, 3_000);
      commit_named(NAMED, ok, start);
      if (!ok) return;
      ratio_epoch = env.epoch;
      first = start + 3;
      silence(B, first + 140, first + 2_980);
      env.wait_not_pending(NAMED, 40_000, where);
      env.check(next_boundary(A) == first + 960,
                $sformatf("%s: A's first tick in cycle %0d, its next boundary in %0d", where, first, next_boundary(A)));

      // Hold the ring checker off as well, because its reads would delay the COMMIT write.
      env.settings[A] = recip(A, 96, 10, 10.0e6, 20_000);
      env.settings[B].partner = 2'(P);
      rings.running = 1'b0;
      while (rings.busy) env.wait_cycles(1);
      commit_at(NAMED, first + 1_060, ok, code, w);
      rings.running = 1'b1;
      env.check(ok && w == first + 1_060, $sformatf("%s: commit 0xB completed in cycle %0d (accepted %0d, code %0d), wanted f + 1,060 = %0d",
                                                    where, w, ok, code, first + 1_060));
      if (!ok) return;
      silence(A, first + 1_950, first + 4_140);
      env.wait_not_pending(NAMED, 100_000, "B onto channel 3's schedule");
      env.wait_cycles(2_000);
      wait_result_ring(20_000);
      if (merged_round(A, B, ratio_epoch, where)) reached++;

      env.settings[A].enable = 1'b0;
      env.settings[B].enable = 1'b0;
      env.settings[P].enable = 1'b0;
      expect_room_back(NAMED, where);
    end
    env.check(reached == ROUNDS, $sformatf("reached: %0d of %0d rounds with B's record of A's switching tick merged into a higher gate index",
                                           reached, ROUNDS));
    check_all(A, 1'b0, "B's record of A's switching tick merged with later ticks", 1'b0);
  endtask

  // One round of merged_switch_tick: whether the stimulus met the case, and
  // A's result of gate 1 as the result ring holds it, which must have left
  // without B, flagged no-signal and no-data with zero values.
  function bit merged_round(int a, int b, bit [31:0] epoch, string where);
    kt_ref_pkg::kt_ref_result a_gate = model_result(a, epoch, 1);
    kt_ref_pkg::hist_t switching;
    kt_ref_pkg::hist_t merged;
    int closing = a_gate == null ? -1 : close_at(a, a_gate.closed);
    int merged_at = -1;
    int b_inside = 0;
    int later_gates = 0;
    int results = 0;
    bit met;

    if (closing < 0) begin
      env.fail($sformatf("%s: A closed no gate 1 of epoch %0d", where, epoch));
      return 1'b0;
    end
    switching = env.model.stream.history[a][closing];

    // B's first record of the epoch at or after A's switching tick, and B's stamps in A's gate
    foreach (env.model.stream.history[b][i]) begin
      kt_ref_pkg::hist_t record = env.model.stream.history[b][i];
      if (record.trig || record.epoch != epoch) continue;
      if (record.kind == kt_ref_pkg::REC_KIND_STAMP && $signed(record.ts - {a_gate.words[15], a_gate.words[14]}) > 0
          && $signed(record.ts - switching.ts) < 0)
        b_inside++;
      if (merged_at < 0 && record.tick_channel == a && tick_not_before(record.tick, switching.tick)) merged_at = i;
    end
    if (merged_at >= 0) begin
      merged = env.model.stream.history[b][merged_at];
      foreach (env.model.channels[b].results[j])
        if (env.model.channels[b].results[j].words[1] == epoch && env.model.channels[b].results[j].words[2] == 1 &&
            env.model.channels[b].results[j].words[3] >= 2 && env.model.channels[b].results[j].closed > merged.cycle)
          later_gates++;
    end
    met = switching.epoch != epoch && switching.tick_channel == a && b_inside == 0 && merged_at > 0 && merged.late &&
          merged.boundary && $signed(merged.gate - env.model.stream.history[b][merged_at - 1].gate) > 0 &&
          later_gates > 0;
    env.note($sformatf("%s: A's switch stamp of tick %0d closed gate 1 in cycle %0d, B had %0d stamps in it, B's first record of tick %0d or later is %s, %0d gates of B numbered 1 with data closed after it",
                       where, switching.tick, switching.cycle, b_inside, switching.tick,
                       merged_at < 0 ? "missing" : $sformatf("tick %0d gate %0d late %0d boundary %0d in cycle %0d",
                                                             merged.tick, merged.gate, merged.late,
                                                             merged.boundary, merged.cycle),
                       later_gates));

    foreach (rings.ring_results[a][i]) begin
      kt_result_t record = rings.ring_results[a][i];
      if (record.epoch != epoch || record.gate != 1) continue;
      results++;
      env.check(record.header.flags.no_signal && record.header.flags.no_data && record.delta_count == 0 &&
                record.delta_time == 0 && record.value0 == 0 && record.value1 == 0 && record.deviation == 0,
                $sformatf("%s: A's ratio result of epoch %0d gate 1 has flags 0x%03h, value0 %0.6g, dn %0d, dt %0d; it should have left without B, flagged no-signal and no-data with zero values, as channel %0d had no stamp in that gate",
                          where, epoch, record.header.flags, $bitstoreal(record.value0), record.delta_count,
                          record.delta_time, b));
    end
    env.check(results == 1, $sformatf("%s: %0d results of A's epoch %0d gate 1 in the result ring, expected 1", where,
                                      results, epoch));
    return met;
  endfunction
endclass

class kt_test_list_pairing;
  static function kt_test create(string name, kt_env env);
    case (name)
      "pairing_renumbered_b", "pairing_b_three_ahead", "pairing_new_partner_kept", "pairing_b_moves_first",
      "pairing_b_lags_gate", "pairing_merged_switch_tick": begin
        kt_test_pairing_cases test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
