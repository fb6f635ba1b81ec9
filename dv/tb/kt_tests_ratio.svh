// Top-level tests of ratio pairing across switches and stops

class kt_test_ratio_cases extends kt_test_gate;

  // cycles from the call of a COMMIT write to its completing cycle, idle bus
  longint unsigned commit_latency = 6;

  function new(kt_env env, string scenario);
    super.new(env, scenario);
  endfunction

  function longint unsigned budget();
    return 400_000;
  endfunction

  task body();
    env.model.stream.keep_history = 1'b1;
    collect(4'b1111);
    setup_rings();
    case (scenario)
      "ratio_leave_b_switch": leave_b_switch();
      "ratio_leave_stop_order": leave_stop_order();
      "ratio_leave_a_joins": leave_a_joins();
      "ratio_leave_both_silent": leave_both_silent();
      "ratio_partner_change": partner_change();
      "ratio_third_gate": third_gate();
      default: env.fail($sformatf("no scenario %s", scenario));
    endcase
  endtask

  // settings and stimulus

  // A in ratio on its own schedule with partner b, and b armed on A's schedule
  function void ratio_pair(int a, int b, int unsigned sample, int unsigned gate, int unsigned timeout_a,
                           int unsigned timeout_b, real hz_a, real hz_b);
    env.settings[a] = recip(a, sample, gate, hz_a / hz_b, timeout_a);
    env.settings[a].mode = 3'd2;
    env.settings[a].partner = 2'(b);
    env.settings[b] = recip(b, sample, gate, hz_b, timeout_b);
    env.settings[b].arm_source = 1'b1;
    env.settings[b].partner = 2'(a);
  endfunction

  // channel ch's input falls silent from now until the end of the test
  function void mute(int ch);
    silence(ch, env.sys.cycle, env.sys.cycle + 1_000_000_000);
  endfunction

  // A COMMIT write that completes in cycle `target` when the bus is idle.
  // The collector is held off meanwhile, so that its reads do not delay it.
  task commit_at(bit [3:0] mask, longint unsigned target, output bit accepted, output bit [3:0] code,
                 output longint unsigned w);
    longint unsigned call;
    for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch]) env.set_channel(ch, env.settings[ch]);
    if (target > env.sys.cycle + commit_latency + 100) env.wait_until_cycle(target - commit_latency - 100);
    env.collecting = 1'b0;
    while (env.servicing) env.wait_cycles(1);
    if (target > env.sys.cycle + commit_latency) env.wait_until_cycle(target - commit_latency);
    call = env.sys.cycle;
    env.host.next_gap = 0;
    env.commit(mask, 1'b0, accepted, code, w);
    if (accepted) commit_latency = w - call;
    env.collecting = 1'b1;
    env.note($sformatf("commit of mask 0x%0h written for cycle %0d completed in %0d, accepted %0d code %0d", mask,
                       target, w, accepted, code));
  endtask

  // results

  // the model's result of a channel's gate, null when it closed no such gate
  function kt_ref_pkg::kt_ref_result model_result(int ch, bit [31:0] epoch, bit [31:0] gate);
    foreach (env.model.channels[ch].results[i]) begin
      kt_ref_pkg::kt_ref_result result = env.model.channels[ch].results[i];
      if (result.words[1] == epoch && result.words[2] == gate) return result;
    end
    return null;
  endfunction

  // the cycle in which kt_fin presented a channel's result, NEVER when it did not
  function longint unsigned result_out(int ch, bit [31:0] epoch, bit [31:0] gate);
    foreach (env.model.fin_out[ch][i])
      if (env.model.fin_out[ch][i].epoch == epoch && env.model.fin_out[ch][i].gate == gate)
        return env.model.fin_out[ch][i].cycle;
    return kt_ref_pkg::NEVER;
  endfunction

  // Wait until kt_fin has presented the result, then require the model's
  // flags: every bit of `set` present and none of `clear`. The result ring
  // holds the design's words against the model's.
  task expect_result(int ch, bit [31:0] epoch, bit [31:0] gate, bit [15:0] set, bit [15:0] clear,
                     longint unsigned max_cycles, string what);
    longint unsigned start = env.sys.cycle;
    kt_ref_pkg::kt_ref_result result;
    while (result_out(ch, epoch, gate) == kt_ref_pkg::NEVER && env.sys.cycle < start + max_cycles) env.wait_cycles(20);
    result = model_result(ch, epoch, gate);
    env.check(result != null, $sformatf("%s: the model closed gate %0d of epoch %0d on channel %0d", what, gate, epoch,
                                        ch));
    env.check(result_out(ch, epoch, gate) != kt_ref_pkg::NEVER,
              $sformatf("%s: channel %0d result of epoch %0d gate %0d left kt_fin within %0d cycles", what, ch, epoch,
                        gate, max_cycles));
    if (result == null) return;
    env.check(result.known[0] && (result.words[0][31:16] & set) == set && (result.words[0][31:16] & clear) == 0,
              $sformatf("%s: channel %0d epoch %0d gate %0d flags 0x%03h, expected all of 0x%03h and none of 0x%03h",
                        what, ch, epoch, gate, result.words[0][31:16], set, clear));
    if (set[FLAG_NO_DATA])
      env.check(result.known[13:4] == 10'h3FF && result.words[4] == 0 && result.words[5] == 0 && result.words[6] == 0
                && result.words[7] == 0 && result.words[8] == 0 && result.words[9] == 0 && result.words[10] == 0
                && result.words[11] == 0 && result.words[12] == 0 && result.words[13] == 0,
                $sformatf("%s: no-data ratio result with nonzero values, dn or dt", what));
  endtask

  // Every result has left kt_fin and the ring; FIN_ROOM is back at 32 free
  // entries and no reservation, and a commit naming the channels is taken at
  // its first write.
  task expect_room_back(bit [3:0] mask, string what);
    longint unsigned start = env.sys.cycle;
    bit [31:0] room;
    bit done;
    bit accepted;
    bit [3:0] code;
    longint unsigned w;
    do begin
      env.wait_cycles(50);
      done = 1'b1;
      for (int ch = 0; ch < NUM_CH; ch++)
        if (env.model.fin_out[ch].size() != env.model.channels[ch].results.size()) done = 1'b0;
    end while (!done && env.sys.cycle < start + 40_000);
    expect_all_out(4'b1111, what);

    // statistics jobs of the stops are not gate results, so FIN_ROOM is polled
    start = env.sys.cycle;
    do begin
      bit err;
      env.wait_cycles(20);
      env.read_reg(REG_FIN_ROOM, room, err);
    end while (room != 32'h0000_0020 && env.sys.cycle < start + 5_000);
    env.check(room == 32'h0000_0020, $sformatf("%s: FIN_ROOM 0x%08h %0d cycles after the last gate result, expected 0x00000020",
                                               what, room, env.sys.cycle - start));
    for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch]) env.set_channel(ch, env.settings[ch]);
    env.commit(mask, 1'b0, accepted, code, w);
    env.check(accepted, $sformatf("%s: commit of mask 0x%0h naming the channels accepted (code %0d)", what, mask, code));
    if (accepted) env.wait_not_pending(mask, 40_000, what);
  endtask

  // the cycle of a channel's latest token record, 0 when it has none
  function longint unsigned last_token(int ch);
    kt_ref_pkg::hist_t records[$] = env.model.stream.history[ch];
    for (int i = records.size() - 1; i >= 0; i--)
      if (records[i].kind == kt_ref_pkg::REC_KIND_TOKEN) return records[i].cycle;
    return 0;
  endfunction

  // the first record of a channel with the given epoch, 0 when there is none
  function longint unsigned first_record(int ch, bit [31:0] epoch);
    kt_ref_pkg::hist_t records[$] = env.model.stream.history[ch];
    foreach (records[i]) if (records[i].epoch == epoch && !records[i].trig) return records[i].cycle;
    return 0;
  endfunction

  function bit [15:0] flag(int unsigned bit_index);
    return 16'd1 << bit_index;
  endfunction

  // A ratio job that waits for B's gate of its index leaves without B once
  // B's switch has moved B's position past it. Channel 2 (A, S = 200, G = 5)
  // and channel 1 (B) run on 9.1 and 7.3 MHz with TIMEOUT 4,000, B's input
  // stops in A's gate N, and a commit 14 to 23 cycles after A's boundary tick
  // of gate N + 1 stops A and puts B on its own schedule. A's stop closes
  // gate N + 1 (partial), and B's deferred switch arm, after its outstanding
  // arm's timeout, times out too and closes B's gate N no-signal, 8,000
  // cycles later. B closes no further gate, so A's job leaves by B's position.
  task leave_b_switch();
    localparam int A = 2;
    localparam int B = 1;
    localparam bit [3:0] PAIR = 4'b0110;
    longint unsigned offsets[2] = '{14, 23};
    int unsigned reached = 0;
    bit ok;
    for (int round = 0; round < 2; round++) begin
      longint unsigned boundary;
      longint unsigned w;
      bit [3:0] code;
      bit [31:0] old_epoch;
      bit [31:0] gate;
      int unsigned by_position = env.model.reached("ratio_left_by_position");
      kt_ref_pkg::kt_ref_result b_gate;

      signal(A, 9.1e6, 2.0e-6, 5.0);
      signal(B, 7.3e6, -3.0e-6, 5.0);
      ratio_pair(A, B, 200, 5, 4_000, 4_000, 9.1e6, 7.3e6);
      start_named(PAIR, ok);
      if (!ok) return;
      old_epoch = env.epoch;
      env.wait_cycles(2_000);

      // B falls silent 50 cycles into A's gate N
      do begin
        env.wait_cycles(1);
        boundary = next_boundary(A);
      end while (boundary == kt_ref_pkg::NEVER || boundary < env.sys.cycle + 100);
      env.wait_until_cycle(boundary + 50);
      mute(B);
      gate = env.model.channels[A].gate_index;
      boundary = next_boundary(A);
      env.note($sformatf("round %0d: B silent in gate %0d, A's boundary tick of gate %0d in cycle %0d", round, gate,
                         gate + 1, boundary));

      env.settings[A].enable = 1'b0;
      env.settings[B] = recip(B, 960, 10, 7.3e6, 4_000);
      commit_at(PAIR, boundary + offsets[round], ok, code, w);
      env.check(ok && w == boundary + offsets[round],
                $sformatf("round %0d: stop of A and switch of B completed in cycle %0d (accepted %0d), wanted %0d",
                          round, w, ok, boundary + offsets[round]));
      if (!ok) return;

      // the partial gate N + 1 leaves without B, flagged no-signal and no-data
      expect_result(A, old_epoch, gate + 1, flag(FLAG_PARTIAL) | flag(FLAG_NO_SIGNAL) | flag(FLAG_NO_DATA), 16'h0,
                    20_000, $sformatf("round %0d: A's partial gate", round));
      b_gate = model_result(B, old_epoch, gate);
      if (b_gate != null && b_gate.words[0][16 + FLAG_NO_SIGNAL] && model_result(B, old_epoch, gate + 1) == null &&
          env.model.reached("ratio_left_by_position") > by_position)
        reached++;
      env.note($sformatf("round %0d: B's gate %0d %s, A's job left by B's position %0d times", round, gate,
                         b_gate == null ? "never closed" : b_gate.describe(),
                         env.model.reached("ratio_left_by_position") - by_position));

      // ROOM takes the pair again
      signal(B, 7.3e6, -3.0e-6, 5.0);
      ratio_pair(A, B, 200, 5, 4_000, 4_000, 9.1e6, 7.3e6);
      env.settings[A].enable = 1'b0;
      env.settings[B].enable = 1'b0;
      expect_room_back(PAIR, $sformatf("round %0d", round));
    end
    env.check(reached == 2, $sformatf("reached: %0d of 2 rounds with B's gate N closed by its switch and A's job sent away by B's position",
                                      reached));
    rings.drain(100_000, "ratio job after B's switch");
    env.check(mode_check.check_ratios("ratio job after B's switch") > 0,
              "ratio results compared with the own partner's gates");
  endtask

  // The one-commit form: a commit stops A (channel 2) and B (channel 1) while
  // B lags A by one gate, and B's stop token reaches kt_seq first. B's input
  // pauses so that its tick arm of A's last tick in gate N answers in w or
  // w + 1 (w = T + 200 or T + 199, T being A's boundary tick of gate N + 1),
  // which defers B's ticks T and T + 200 until the stop drops them. B is free
  // in w + 2, so its stop token closes gate N in w + 3, while A's tick arm of
  // T + 200 is still out and its stop token follows its response. A's job N
  // pairs with B's partial gate N, and A's partial job N + 1 leaves because
  // B's position is already past it.
  task leave_stop_order();
    localparam int A = 2;
    localparam int B = 1;
    localparam bit [3:0] PAIR = 4'b0110;
    localparam int ROUNDS = 4;
    int unsigned reached = 0;
    bit ok;
    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned boundary;
      longint unsigned w;
      longint unsigned target;
      bit [3:0] code;
      bit [31:0] old_epoch;
      bit [31:0] gate;
      int unsigned early = env.model.reached("ratio_left_by_position_before_close");
      kt_ref_pkg::kt_ref_result paired;

      signal(A, 9.1e6, 2.0e-6, 5.0);
      signal(B, 7.3e6, -3.0e-6, 5.0);
      ratio_pair(A, B, 200, 5, 4_000, 4_000, 9.1e6, 7.3e6);
      start_named(PAIR, ok);
      if (!ok) return;
      old_epoch = env.epoch;
      env.wait_cycles(1_500 + 200 * round);

      do begin
        env.wait_cycles(1);
        boundary = next_boundary(A);
      end while (boundary == kt_ref_pkg::NEVER || boundary < env.sys.cycle + 500);
      gate = env.model.channels[A].gate_index;
      target = boundary + 200 - longint'(round[0]);
      env.wait_until_cycle(boundary - 375);
      restart_input(B, real'(boundary) + 195.4);
      env.settings[A].enable = 1'b0;
      env.settings[B].enable = 1'b0;
      commit_at(PAIR, target, ok, code, w);
      env.check(ok && w == target, $sformatf("round %0d: stop completed in cycle %0d (accepted %0d), wanted %0d", round,
                                             w, ok, target));
      if (!ok) return;

      expect_result(A, old_epoch, gate + 1, flag(FLAG_PARTIAL) | flag(FLAG_NO_SIGNAL) | flag(FLAG_NO_DATA), 16'h0,
                    20_000, $sformatf("round %0d: A's partial gate", round));
      paired = model_result(A, old_epoch, gate);
      env.note($sformatf("round %0d: gate %0d, B's stop token %0d, A's %0d, A's gate %0d: %s", round, gate,
                         last_token(B), last_token(A), gate, paired == null ? "none" : paired.describe()));
      if (last_token(B) < last_token(A) && paired != null && paired.words[0][16 + FLAG_PARTIAL] &&
          !paired.words[0][16 + FLAG_NO_SIGNAL] && env.model.reached("ratio_left_by_position_before_close") > early)
        reached++;
      expect_room_back(PAIR, $sformatf("round %0d", round));
    end
    env.check(reached >= 2,
              $sformatf("reached: %0d of %0d rounds with B's stop first, A's gate N paired with it and gate N + 1 sent away",
                        reached, ROUNDS));
    rings.drain(100_000, "stops with B's token first");
    env.check(mode_check.check_ratios("stops with B's token first") > 0,
              "ratio results compared with the own partner's gates");
  endtask

  // Case B. Channel 0 (A, S = 300, G = 4) and channel 1 (B) in ratio, channel
  // 3 on its own schedule (S = 2,833, G = 4, TIMEOUT 47) with a silent input.
  // One commit stops B, puts A in gated totalize by channel 3 and changes
  // channel 3's edge. A's switch at channel 3's switching boundary closes its
  // last ratio gate short, and no further gate of A can close while channel
  // 3 is silent, so that job leaves by the position of B's stop.
  task leave_a_joins();
    localparam int A = 0;
    localparam int B = 1;
    localparam int P = 3;
    localparam bit [3:0] NAMED = 4'b1011;
    int unsigned reached = 0;
    bit ok;
    mute(P);
    env.settings[P] = recip(P, 2_833, 4, 1.0e6, 47);
    for (int round = 0; round < 2; round++) begin
      bit [31:0] old_epoch;
      bit [31:0] new_epoch;
      longint unsigned w;
      bit [3:0] code;
      int unsigned by_position = env.model.reached("ratio_left_by_position");
      kt_ref_pkg::kt_ref_result last;

      signal(A, 9.1e6, 2.0e-6, 5.0);
      signal(B, 7.3e6, -3.0e-6, 5.0);
      ratio_pair(A, B, 300, 4, 4_000, 4_000, 9.1e6, 7.3e6);
      env.settings[P].enable = 1'b1;
      start_named(NAMED, ok);
      if (!ok) return;
      old_epoch = env.epoch;
      env.wait_cycles(3_000 + 700 * round);

      env.settings[B].enable = 1'b0;
      env.settings[A].mode = MODE_TOTALIZE;
      env.settings[A].arm_source = 1'b1;
      env.settings[A].partner = 2'(P);
      env.settings[P].fall_edge = !env.settings[P].fall_edge;
      commit_at(NAMED, env.sys.cycle + 20, ok, code, w);
      env.check(ok, $sformatf("round %0d: commit 0xB accepted (code %0d)", round, code));
      if (!ok) return;
      new_epoch = env.epoch;
      env.wait_not_pending(NAMED, 20_000, "A joins channel 3");

      // A's last ratio gate, closed short by its switch stamp
      env.wait_cycles(200);
      last = null;
      foreach (env.model.channels[A].results[i])
        if (env.model.channels[A].results[i].words[1] == old_epoch) last = env.model.channels[A].results[i];
      env.check(last != null, $sformatf("round %0d: A closed ratio gates", round));
      if (last == null) return;
      expect_result(A, old_epoch, last.words[2], flag(FLAG_SHORT) | flag(FLAG_NO_SIGNAL) | flag(FLAG_NO_DATA), 16'h0,
                    5_000, $sformatf("round %0d: A's last ratio gate", round));
      if (last.words[0][16 + FLAG_SHORT] && env.model.reached("ratio_left_by_position") > by_position &&
          model_result(A, new_epoch, 0) == null)
        reached++;
      env.note($sformatf("round %0d: A's last ratio gate %s", round, last.describe()));

      // stop all three, then the pair starts again from its own settings
      env.settings[A].enable = 1'b0;
      env.settings[P].enable = 1'b0;
      expect_room_back(NAMED, $sformatf("round %0d", round));
    end
    env.check(reached == 2, $sformatf("reached: %0d of 2 rounds with A's last ratio gate closed by its switch and sent away by B's stop",
                                      reached));
    rings.drain(100_000, "ratio A joining a silent channel");
    env.check(mode_check.check_ratios("ratio A joining a silent channel") > 0,
              "ratio results compared with the own partner's gates");
  endtask

  // Case B with both inputs silent. Channel 0 (A, S = 300, G = 4, TIMEOUT
  // 2,000) and channel 1 (B, TIMEOUT 600). B's input stops and B closes its
  // last gate no-signal; later A's input stops 30 cycles into gate K, and a
  // commit puts A on mode 0 and keeps B on A's schedule. B's switch arm times
  // out first and closes no gate; A's switch arm times out later and closes
  // gate K, whose job leaves at once because B's position is past it.
  task leave_both_silent();
    localparam int A = 0;
    localparam int B = 1;
    localparam bit [3:0] PAIR = 4'b0011;
    int unsigned reached = 0;
    bit ok;
    for (int round = 0; round < 2; round++) begin
      longint unsigned boundary;
      longint unsigned w;
      bit [3:0] code;
      bit [31:0] old_epoch;
      bit [31:0] gate;
      int unsigned early = env.model.reached("ratio_left_by_position_before_close");

      signal(A, 9.1e6, 2.0e-6, 5.0);
      signal(B, 7.3e6, -3.0e-6, 5.0);
      ratio_pair(A, B, 300, 4, 2_000, 600, 9.1e6, 7.3e6);
      start_named(PAIR, ok);
      if (!ok) return;
      old_epoch = env.epoch;
      env.wait_cycles(2_500);
      mute(B);
      env.wait_cycles(4 * 1_200 + 300 * round);

      do begin
        env.wait_cycles(1);
        boundary = next_boundary(A);
      end while (boundary == kt_ref_pkg::NEVER || boundary < env.sys.cycle + 100);
      env.wait_until_cycle(boundary + 30);
      mute(A);
      gate = env.model.channels[A].gate_index;
      env.settings[A].mode = 3'd0;
      commit_at(PAIR, boundary + 100, ok, code, w);
      env.check(ok, $sformatf("round %0d: switch of A to mode 0 accepted (code %0d)", round, code));
      if (!ok) return;

      expect_result(A, old_epoch, gate, flag(FLAG_NO_SIGNAL) | flag(FLAG_NO_DATA), 16'h0, 20_000,
                    $sformatf("round %0d: A's last ratio gate", round));
      env.note($sformatf("round %0d: gate %0d, B's first record of the new epoch %0d, A's %0d", round, gate,
                         first_record(B, env.epoch), first_record(A, env.epoch)));
      if (first_record(B, env.epoch) != 0 && first_record(B, env.epoch) < first_record(A, env.epoch) &&
          env.model.reached("ratio_left_by_position_before_close") > early)
        reached++;

      signal(A, 9.1e6, 2.0e-6, 5.0);
      signal(B, 7.3e6, -3.0e-6, 5.0);
      env.settings[A].enable = 1'b0;
      env.settings[B].enable = 1'b0;
      expect_room_back(PAIR, $sformatf("round %0d", round));
    end
    env.check(reached == 2, $sformatf("reached: %0d of 2 rounds with B's switch first and A's last ratio job sent away by it",
                                      reached));
    rings.drain(100_000, "ratio pair switched with both inputs silent");
    env.check(mode_check.check_ratios("ratio pair switched with both inputs silent") > 0,
              "ratio results compared with the own partner's gates");
  endtask

  // A ratio A takes only its own partner's gates. Channel 2 runs mode 0 on its
  // own schedule (S = 96, G = 10, 40 MHz) and channel 1 follows it (10 MHz).
  // A commit makes channel 1 a ratio A on its own schedule (S = 96, G = 20)
  // with channel 0 as its B and keeps channel 2, so all three switch at
  // channel 2's boundary. Channel 1's input is silent across that boundary,
  // so its switch stamp comes after channel 2 has closed gates of the new
  // epoch, and those gates must never pair with channel 1's.
  task partner_change();
    localparam int A = 1;
    localparam int B = 0;
    localparam int OLD = 2;
    longint unsigned silent[2] = '{1_200, 2_100};
    int unsigned reached = 0;
    int unsigned paired = 0;
    bit ok;
    signal(B, 10.0e6, 1.0e-6, 5.0);
    signal(A, 10.0e6, -2.0e-6, 5.0);
    signal(OLD, 40.0e6, 3.0e-6, 5.0);
    for (int round = 0; round < 2; round++) begin
      longint unsigned boundary;
      longint unsigned w;
      longint unsigned switch_record;
      bit [3:0] code;
      bit [31:0] new_epoch;
      int unsigned earlier = 0;
      int unsigned compared;

      env.settings[OLD] = recip(OLD, 96, 10, 40.0e6, 6_000);
      env.settings[A] = recip(A, 96, 10, 10.0e6, 6_000);
      env.settings[A].arm_source = 1'b1;
      env.settings[A].partner = 2'(OLD);
      env.settings[B] = disabled(recip(B, 96, 10, 10.0e6, 6_000));
      start_named(4'b0111, ok);
      if (!ok) return;
      env.wait_cycles(1_000);

      env.settings[A] = recip(A, 96, 20, 1.0, 6_000);
      env.settings[A].mode = 3'd2;
      env.settings[A].partner = 2'(B);
      env.settings[B] = recip(B, 96, 20, 10.0e6, 6_000);
      env.settings[B].arm_source = 1'b1;
      env.settings[B].partner = 2'(A);
      for (int ch = 0; ch < 3; ch++) env.set_channel(ch, env.settings[ch]);
      do begin
        env.wait_cycles(1);
        boundary = next_boundary(OLD);
      end while (boundary == kt_ref_pkg::NEVER || boundary < env.sys.cycle + 300);
      silence(A, boundary - 50, boundary + silent[round]);
      commit_at(4'b0111, boundary - 200, ok, code, w);
      env.check(ok && w + 2 <= boundary, $sformatf("round %0d: commit 0x7 accepted in cycle %0d before the boundary in %0d",
                                                   round, w, boundary));
      if (!ok) return;
      new_epoch = env.epoch;
      env.wait_not_pending(4'b0111, 20_000, "channel 1 into ratio");
      env.wait_cycles(96 * 20 * 6);

      // channel 2's gates of the new epoch that closed before channel 1's switch record
      switch_record = first_record(A, new_epoch);
      foreach (env.model.channels[OLD].results[i])
        if (env.model.channels[OLD].results[i].words[1] == new_epoch &&
            env.model.channels[OLD].results[i].closed < switch_record)
          earlier++;
      compared = 0;
      foreach (env.results[A][i]) begin
        kt_result_t record = env.results[A][i].record;
        kt_ref_pkg::kt_ref_result b_gate;
        if (record.epoch != new_epoch) continue;
        b_gate = model_result(B, new_epoch, record.gate);
        if (b_gate == null || record.header.flags.no_data) continue;
        compared++;
      end
      env.note($sformatf("round %0d: channel 1's switch record in cycle %0d, %0d gates of channel 2 of the new epoch before it, %0d ratio results with data",
                         round, switch_record, earlier, compared));
      if (switch_record != 0 && earlier >= 1 && compared >= 4) reached++;
      paired += compared;

      // back to the old layout
      env.settings[A].enable = 1'b0;
      env.settings[B].enable = 1'b0;
      expect_room_back(4'b0011, $sformatf("round %0d", round));
    end
    env.check(reached == 2, $sformatf("reached: %0d of 2 rounds with gates of channel 2 of the new epoch closed before channel 1's switch record",
                                      reached));
    env.check(mode_check.check_ratios("ratio after a partner change") >= paired,
              "ratio results compared with the own partner's gates");
    rings.drain(100_000, "ratio after a partner change");
  endtask

  // A third B gate in the cycle of A's close. Channel 0 (A, S = 96, G = 10)
  // and channel 1 (B) on 10 and 5.2 MHz with TIMEOUT 6,000. A's input stops
  // 30 cycles into gate N, so its arm waits and B closes gates N and N + 1
  // unused. A stop of both completes one cycle before a tick inside B's gate
  // N + 2, so both arms are disarmed in w + 2 and both stop tokens reach
  // kt_seq in one cycle. A's partial gate N must take B's gate N.
  task third_gate();
    localparam int A = 0;
    localparam int B = 1;
    localparam bit [3:0] PAIR = 4'b0011;
    localparam int ROUNDS = 6;
    int unsigned reached = 0;
    bit ok;
    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned boundary;
      longint unsigned w;
      longint unsigned target;
      bit [3:0] code;
      bit [31:0] old_epoch;
      bit [31:0] gate;
      kt_ref_pkg::kt_ref_result a_gate;
      kt_ref_pkg::kt_ref_result b_last;

      signal(A, 10.0e6, 2.0e-6, 5.0);
      signal(B, 5.2e6, -3.0e-6, 5.0);
      ratio_pair(A, B, 96, 10, 6_000, 6_000, 10.0e6, 5.2e6);
      start_named(PAIR, ok);
      if (!ok) return;
      old_epoch = env.epoch;
      env.wait_cycles(2_000);

      do begin
        env.wait_cycles(1);
        boundary = next_boundary(A);
      end while (boundary == kt_ref_pkg::NEVER || boundary < env.sys.cycle + 100);
      env.wait_until_cycle(boundary + 30);
      mute(A);
      gate = env.model.channels[A].gate_index;
      target = boundary + 2 * 960 + 96 * (longint'(round) + 1) - 1;
      env.settings[A].enable = 1'b0;
      env.settings[B].enable = 1'b0;
      commit_at(PAIR, target, ok, code, w);
      env.check(ok && w == target, $sformatf("round %0d: stop completed in cycle %0d (accepted %0d), wanted %0d", round,
                                             w, ok, target));
      if (!ok) return;

      expect_result(A, old_epoch, gate, flag(FLAG_PARTIAL) | flag(FLAG_NO_DATA), flag(FLAG_NO_SIGNAL), 20_000,
                    $sformatf("round %0d: A's partial gate", round));
      a_gate = model_result(A, old_epoch, gate);
      b_last = model_result(B, old_epoch, gate + 2);
      env.note($sformatf("round %0d: gate %0d, stop tokens of A %0d and B %0d, B's gate %0d %s", round, gate,
                         last_token(A), last_token(B), gate + 2, b_last == null ? "never closed" : b_last.describe()));
      if (last_token(A) == last_token(B) && model_result(B, old_epoch, gate) != null &&
          model_result(B, old_epoch, gate + 1) != null && b_last != null && b_last.words[0][16 + FLAG_PARTIAL])
        reached++;

      restart_input(A, real'(env.sys.cycle) + 5.0);
      expect_room_back(PAIR, $sformatf("round %0d", round));
    end
    env.check(reached >= 3, $sformatf("reached: %0d of %0d rounds with both stop tokens in one cycle and B's gates N to N + 2 closed",
                                      reached, ROUNDS));
    rings.drain(100_000, "third B gate in the cycle of A's close");
    env.check(mode_check.check_ratios("third B gate in the cycle of A's close") > 0,
              "ratio results compared with the own partner's gates");
  endtask
endclass

class kt_test_list_ratio;
  static function kt_test create(string name, kt_env env);
    case (name)
      "ratio_leave_b_switch", "ratio_leave_stop_order", "ratio_leave_a_joins", "ratio_leave_both_silent",
      "ratio_partner_change", "ratio_third_gate": begin
        kt_test_ratio_cases test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
