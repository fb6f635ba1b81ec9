// Top-level tests of closes that bunch after a wait for an edge, in gate-by-partner totalize and time interval

class kt_test_review_cases extends kt_test_gate;

  // kt_fin's entries as ROOM counts them, sampled every cycle
  int unsigned most_ordinary;
  int unsigned most_entries;

  function new(kt_env env, string scenario);
    super.new(env, scenario);
  endfunction

  function longint unsigned budget();
    return 1_500_000;
  endfunction

  task body();
    env.model.stream.keep_history = 1'b1;
    collect(4'b1111);
    fork
      watch_room();
    join_none
    case (scenario)
      "review_partner_burst": partner_burst(1'b0);
      "review_partner_burst_stop": partner_burst(1'b1);
      "review_interval_burst": interval_burst();
      default: env.fail($sformatf("no scenario %s", scenario));
    endcase
  endtask

  task watch_room();
    forever begin
      env.wait_cycles(1);
      if (env.model.room == null) continue;
      begin
        int ordinary = env.model.room.in_use(env.sys.cycle);
        int entries = ordinary + env.model.room.reservations(env.sys.cycle);
        if (ordinary > int'(most_ordinary)) most_ordinary = 32'(ordinary);
        if (entries > int'(most_entries)) most_entries = 32'(entries);
      end
    end
  endtask

  function bit is_partial(kt_ref_pkg::kt_ref_result result);
    return result.words[0][16 + FLAG_PARTIAL];
  endfunction

  // The most closes of channel ch, closed in cycle `from` or later, that fit
  // in fewer than `span` cycles. Partial gates count only with `with_stop`.
  function int unsigned closes_in_span(int ch, longint unsigned from, longint unsigned span, bit with_stop,
                                       output longint unsigned first, output longint unsigned last);
    longint unsigned cycles[$];
    int unsigned most = 0;
    int unsigned start = 0;
    first = 0;
    last = 0;
    foreach (env.model.channels[ch].results[i]) begin
      kt_ref_pkg::kt_ref_result result = env.model.channels[ch].results[i];
      if (result.closed < from || (!with_stop && is_partial(result))) continue;
      cycles.push_back(result.closed);
    end
    for (int i = 0; i < cycles.size(); i++) begin
      while (cycles[i] - cycles[start] >= span) start++;
      if (i - start + 1 > int'(most)) begin
        most = 32'(i - start + 1);
        first = cycles[start];
        last = cycles[i];
      end
    end
    return most;
  endfunction

  // Review case A. Channel 0 (P) runs reciprocal at S = 960, G = 1 on a
  // 1 MHz input, and channels 1 to 3 count 10 MHz in gated totalize by P
  // with TIMEOUT = 10,000. Each round, P's tick T stamp comes at T + d and
  // both inputs then pause until about T + 2,850. The trigger of tick T
  // waits for the counted edge, so its stamp (T0) closes a gate, and P's
  // waiting stamp, its merged arm and the arm of tick T + 2,880 each
  // trigger a further close. Four closes then fit in less than one tick of
  // P. The stop form writes a stop of channels 1 to 3 right after the third
  // or the fourth close of a round and starts them again.
  task partner_burst(bit stop_after);
    localparam int unsigned ROUNDS = 8;
    localparam longint unsigned SPAN = 960;
    longint unsigned delays[4] = '{8, 22, 37, 52};
    longint unsigned p_resumes[4] = '{2850, 2866, 2806, 2130};
    longint unsigned c_leads[4] = '{5, 2, 12, 30};
    real p_hz = tick_hz(96);
    real c_hz = 10.0e6;
    int unsigned most = 0;
    int unsigned most_with_stop = 0;
    int unsigned rounds_four = 0;
    int unsigned stops = 0;
    bit ok;

    signal(0, p_hz);
    env.settings[0] = recip(0, 960, 1, p_hz, 10_000);
    for (int ch = 1; ch < NUM_CH; ch++) begin
      signal(ch, c_hz, 1.0e-6 * real'(ch), 3.0);
      env.settings[ch] = recip(ch, 960, 1, c_hz, 10_000);
      env.settings[ch].mode = MODE_TOTALIZE;
      env.settings[ch].arm_source = 1'b1;
      env.settings[ch].partner = 2'd0;
    end
    // Four closes in a few hundred cycles overwrite the result windows before
    // software reads them, so every result is checked in the result ring.
    setup_rings();
    for (int ch = 1; ch < NUM_CH; ch++) env.mode_check.input_paused[ch] = 1'b1;
    start_named(4'b1111, ok);
    if (!ok) return;
    env.wait_cycles(4_000);

    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned tick;
      longint unsigned d = delays[round % 4];
      longint unsigned p_resume = p_resumes[(round / 4 + round) % 4];
      longint unsigned c_resume = p_resume - c_leads[(round / 2) % 4];
      int unsigned round_most = 0;
      longint unsigned first;
      longint unsigned last;

      do begin
        env.wait_cycles(1);
        tick = env.model.channels[0].next_tick;
      end while (tick == kt_ref_pkg::NEVER || tick < env.sys.cycle + 300);

      // P's tick stamp at T + d, then the pause
      env.wait_until_cycle(tick - 150);
      restart_input(0, real'(tick + d) + 0.4);
      env.wait_until_cycle(tick + d + 2);
      restart_input(0, real'(tick + p_resume) + 0.4);
      for (int ch = 1; ch < NUM_CH; ch++) restart_input(ch, real'(tick + c_resume) + 0.4);
      env.note($sformatf("round %0d: P tick %0d, P stamp at +%0d, counted inputs back at +%0d, P back at +%0d",
                         round, tick, d, c_resume, p_resume));

      if (stop_after) begin
        int unsigned wanted = 3 + round % 2;
        bit [3:0] code;
        longint unsigned w;
        int unsigned retries;
        // a pair is always named together, so P is named with its settings unchanged
        env.set_channel(0, env.settings[0]);
        for (int ch = 1; ch < NUM_CH; ch++) env.set_channel(ch, disabled(env.settings[ch]));
        do begin
          env.wait_cycles(1);
          round_most = closes_in_span(1, tick + c_resume, SPAN, 1'b0, first, last);
        end while (round_most < wanted && env.sys.cycle < tick + p_resume + 1_500);
        commit_retry(4'b1111, 1'b0, ok, code, w, retries);
        env.check(ok, $sformatf("round %0d: stop of the counted channels accepted (code %0d)", round, code));
        if (!ok) return;
        stops++;
        env.note($sformatf("round %0d: stop written in cycle %0d, %0d closes after the pause, the last in %0d",
                           round, w, round_most, last));
        env.wait_not_pending(4'b1111, 20_000, "stop after the burst");
        env.wait_cycles(1_500);
        for (int ch = 1; ch < NUM_CH; ch++) env.settings[ch].enable = 1'b1;
        start_named(4'b1111, ok);
        if (!ok) return;
      end else begin
        env.wait_until_cycle(tick + p_resume + 1_500);
      end

      for (int ch = 1; ch < NUM_CH; ch++) begin
        int unsigned with_stop = closes_in_span(ch, tick + c_resume, SPAN, 1'b1, first, last);
        int unsigned closes = closes_in_span(ch, tick + c_resume, SPAN, 1'b0, first, last);
        env.note($sformatf("round %0d: channel %0d closed %0d gates in under %0d cycles (%0d with the stop), %0d to %0d",
                           round, ch, closes, SPAN, with_stop, first, last));
        if (closes > most) most = closes;
        if (with_stop > most_with_stop) most_with_stop = with_stop;
        if (ch == 1 && closes >= 4) rounds_four++;
      end
      env.wait_cycles(uint64_t'($urandom_range(2_000, 1_000)));
    end

    env.wait_cycles(3_000);
    stop_and_drain(4'b1111, "bunched partner closes");
    expect_all_out(4'b1111, "bunched partner closes");
    env.note($sformatf("most closes of one counted channel within one tick of P: %0d, %0d with a stop; rounds with four: %0d of %0d",
                       most, most_with_stop, rounds_four, ROUNDS));
    env.note($sformatf("kt_fin: most ordinary entries in use %0d, most entries with reservations %0d", most_ordinary,
                       most_entries));
    env.check(most >= 4, $sformatf("reached: %0d closes of one counted channel within one tick of P, 4 required", most));
    if (stop_after) begin
      env.check(stops == ROUNDS, $sformatf("%0d stops after a burst", stops));
      env.check(most_with_stop >= 5,
                $sformatf("reached: %0d closes with the stop's within one tick of P, 5 required", most_with_stop));
    end
    env.check(most_ordinary <= 24, $sformatf("at most 24 ordinary kt_fin entries in use, %0d seen", most_ordinary));
    for (int ch = 1; ch < NUM_CH; ch++)
      env.check(check_total_partner(ch, "bunched partner closes") >= 3 * ROUNDS,
                $sformatf("channel %0d: gated totalize results replayed", ch));
  endtask

  // Review case B. Channel 0 (A) measures time interval to channel 1 (B) at
  // S = 96, G = 10, and B, 2 and 3 run regression at S = 96. Each round, A's
  // input pauses from 30 cycles before a boundary T until shortly before
  // T + 1,920, in two rounds of three with 2's and 3's and in one of them
  // with B's as well. A's late boundary stamp of T, its merged arm and the
  // arm of T + 1,920 then close three gates within a few dozen cycles, each
  // with its interval. Every job's entry into kt_fin and every result are
  // timed against the record that closed the gate.
  task interval_burst();
    localparam int unsigned ROUNDS = 12;
    localparam longint unsigned WAIT = 2 * 960;
    localparam longint unsigned LSQ_JOB_TO_FIN = 335;
    longint unsigned leads[6] = '{48, 44, 40, 36, 32, 28};
    real hz[NUM_CH] = '{6.2e6, 7.3e6, 11.0e6, 13.0e6};
    int unsigned rounds_three = 0;
    int unsigned most_closes = 0;
    int unsigned burst_intervals = 0;
    longint unsigned worst_lsq[NUM_CH];
    longint unsigned worst_window[NUM_CH];
    int unsigned over_lsq[NUM_CH];
    int unsigned over_window[NUM_CH];
    int unsigned over_idle[NUM_CH];
    int unsigned timed[NUM_CH];
    longint unsigned start_cycle;
    bit ok;

    for (int ch = 0; ch < NUM_CH; ch++) signal(ch, hz[ch], 1.0e-6 * real'(ch), 3.0);
    interval_pair(0, 1, 96, 10, hz[0], 0);
    env.settings[1].mode = MODE_REGRESSION;
    for (int ch = 2; ch < NUM_CH; ch++) begin
      env.settings[ch] = recip(ch, 96, 10, hz[ch]);
      env.settings[ch].mode = MODE_REGRESSION;
    end
    setup_rings();
    start_named(4'b1111, ok);
    if (!ok) return;
    env.wait_cycles(3_000);
    start_cycle = env.sys.cycle;

    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned boundary;
      longint unsigned lead = leads[(round / 3 + round) % 6];
      longint unsigned first;
      longint unsigned last;
      int unsigned closes;
      do begin
        env.wait_cycles(1);
        boundary = next_boundary(0);
      end while (boundary == kt_ref_pkg::NEVER || boundary < env.sys.cycle + 150);
      silence(0, boundary - 30, boundary + WAIT - lead);
      // the others come back up to 16 cycles ahead of A, so their samples queue first
      if (round % 3 != 0)
        for (int ch = 2; ch < NUM_CH; ch++) silence(ch, boundary - 30, boundary + WAIT - lead - 8 * (longint'(round) % 3));
      if (round % 3 == 2) silence(1, boundary - 30, boundary + WAIT - lead - 16);
      env.wait_until_cycle(boundary + WAIT + 1_500);
      closes = closes_in_span(0, boundary + WAIT - lead, 96, 1'b0, first, last);
      if (closes >= 3) rounds_three++;
      if (closes > most_closes) most_closes = closes;

      // intervals used by the short gates that the burst closed
      foreach (env.model.channels[0].results[i]) begin
        kt_ref_pkg::kt_ref_result result = env.model.channels[0].results[i];
        if (closes >= 3 && result.closed > first && result.closed <= last)
          burst_intervals += result.words[10];
      end
      env.note($sformatf("round %0d: boundary %0d, A back at +%0d, %0d closes of A in cycles %0d to %0d",
                         round, boundary, WAIT - lead, closes, first, last));
      env.wait_cycles(uint64_t'($urandom_range(1_500, 600)));
    end
    stop_mid_gate(4'b1111);
    env.wait_cycles(3_000);
    rings.drain(200_000, "time interval burst");
    env.note(rings.summary());
    expect_all_out(4'b1111, "time interval burst");

    // The closing record reaches kt_seq in m = response + 6. A kt_lsq job
    // of regression or time interval enters kt_fin by m + 335, and the
    // window reads as written one cycle after the result.
    for (int ch = 0; ch < NUM_CH; ch++) begin
      int unsigned searched = 0;
      for (int i = 0; i < env.model.channels[ch].results.size() && i < env.model.fin_out[ch].size(); i++) begin
        kt_ref_pkg::kt_ref_result result = env.model.channels[ch].results[i];
        kt_ref_pkg::fin_out_t out = env.model.fin_out[ch][i];
        longint unsigned record = result.closed + kt_ref_pkg::RECORD_TO_SEQ;
        longint unsigned arrival = 0;
        if (result.closed < start_cycle) continue;
        if (out.epoch != result.words[1] || out.gate != result.words[2]) continue;
        while (searched < env.model.fin_in[ch].size()) begin
          kt_ref_pkg::fin_out_t job = env.model.fin_in[ch][searched];
          searched++;
          if (job.epoch == result.words[1] && job.gate == result.words[2] && job.cycle >= record) begin
            arrival = job.cycle;
            break;
          end
        end
        if (arrival == 0) begin
          env.fail($sformatf("channel %0d epoch %0d gate %0d: no job entered kt_fin for it", ch, result.words[1],
                             result.words[2]));
          break;
        end
        timed[ch]++;
        if (arrival - record > worst_lsq[ch]) worst_lsq[ch] = arrival - record;
        if (out.cycle + 1 - record > worst_window[ch]) worst_window[ch] = out.cycle + 1 - record;
        if (arrival - record > LSQ_JOB_TO_FIN) over_lsq[ch]++;
        if (arrival - record > LSQ_JOB_TO_FIN || ch == 0 && arrival - record > 150) begin
          env.note($sformatf("channel %0d epoch %0d gate %0d: record in %0d, kt_lsq job into kt_fin in %0d (m + %0d)",
                             ch, result.words[1], result.words[2], record, arrival, arrival - record));
        end
        if (out.cycle + 1 - record > 1_000) over_idle[ch]++;
        if (out.cycle + 1 - record > 1_128) over_window[ch]++;
      end
      env.note($sformatf("channel %0d: %0d jobs timed, kt_lsq job into kt_fin at most m + %0d (bound m + %0d, %0d over), window at most m + %0d (%0d over 1,000, %0d over 1,128)",
                         ch, timed[ch], worst_lsq[ch], LSQ_JOB_TO_FIN, over_lsq[ch], worst_window[ch], over_idle[ch],
                         over_window[ch]));
    end
    env.note($sformatf("rounds with three closes of A within one tick: %0d of %0d, most %0d; intervals in the burst gates %0d",
                       rounds_three, ROUNDS, most_closes, burst_intervals));
    env.note($sformatf("kt_fin: most ordinary entries in use %0d, most entries with reservations %0d", most_ordinary,
                       most_entries));
    env.check(rounds_three >= ROUNDS / 2,
              $sformatf("reached: three closes of A within one tick in %0d of %0d rounds, %0d required", rounds_three,
                        ROUNDS, ROUNDS / 2));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.check(timed[ch] >= 4 * ROUNDS, $sformatf("channel %0d: %0d kt_lsq jobs timed", ch, timed[ch]));
      env.check(over_lsq[ch] == 0,
                $sformatf("channel %0d: %0d kt_lsq jobs entered kt_fin after m + %0d, the latest at m + %0d", ch,
                          over_lsq[ch], LSQ_JOB_TO_FIN, worst_lsq[ch]));
      env.check(over_window[ch] == 0,
                $sformatf("channel %0d: %0d results written after m + 1,128, the latest at m + %0d", ch,
                          over_window[ch], worst_window[ch]));
    end
    env.check(check_interval(0, "time interval burst") >= 4 * ROUNDS, "time interval results compared");
  endtask
endclass

class kt_test_list_review;
  static function kt_test create(string name, kt_env env);
    case (name)
      "review_partner_burst", "review_partner_burst_stop", "review_interval_burst": begin
        kt_test_review_cases test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
