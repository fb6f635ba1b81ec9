// Top-level tests of faults seen at the ports of kt_dma, time interval and the sequencer's checks

// An error response stops the stream ring while its FIFO holds records that
// no burst has taken. Four raw streaming channels on 3 to 30 MHz write a
// 16 KB ring, AWREADY is high in 30 % of cycles and every response comes one
// or two cycles after its last beat. Each round the memory holds the write
// data and takes two addresses, so a third waits on AW and records pile up
// behind it. The oldest burst then gets SLVERR, and the waiting address is
// taken in the cycle before that response, so in the response cycle the
// ring would be free to issue its next burst. No burst may be issued after
// the response, HEAD stays at the error burst, and a commit that moves
// STREAM_BASE restarts the ring. The bursts out at the response hold the
// records from HEAD to the end of the last one issued, and STREAM_LOST, read
// back to back around the response, takes exactly those records two cycles
// after it and changes nowhere else. Every other record must reach the old
// ring up to its HEAD or the new ring.
class kt_test_ring_error_burst extends kt_stream_test;
  localparam int unsigned ROUNDS = 8;

  // model records produced by each cycle, for the records that must have
  // reached the FIFO by a given cycle
  longint unsigned produced_at[longint unsigned];

  function new(kt_env env);
    super.new(env);
    stream_log2 = 14;
  endfunction

  function longint unsigned budget();
    return 400_000;
  endfunction

  task count_produced();
    forever begin
      @(negedge env.sys.clk);
      produced_at[env.sys.cycle] = env.model.stream.produced;
    end
  endtask

  // records carried by the stream bursts whose AWVALID rose by `cycle`
  function longint unsigned issued_by(longint unsigned cycle);
    longint unsigned records = 0;
    foreach (env.memory.finished[i])
      if (env.memory.finished[i].ring == 0 && env.memory.finished[i].valid_cycle <= cycle)
        records += (longint'(env.memory.finished[i].len) + 1) / 2;
    foreach (env.memory.addresses[i])
      if (env.memory.addresses[i].ring == 0 && env.memory.addresses[i].valid_cycle <= cycle)
        records += (longint'(env.memory.addresses[i].len) + 1) / 2;
    foreach (env.memory.responses[i])
      if (env.memory.responses[i].ring == 0 && env.memory.responses[i].burst.valid_cycle <= cycle)
        records += (longint'(env.memory.responses[i].burst.len) + 1) / 2;
    return records;
  endfunction

  task body();
    real hz[NUM_CH] = '{3.0e6, 11.0e6, 19.5e6, 30.0e6};
    int unsigned reached = 0;
    int unsigned late_bursts = 0;
    bit [31:0] stop_lost = 0;
    bit [31:0] base = STREAM_RING_BASE;

    env.memory.aw_ready_chance = 0.3;
    env.memory.w_ready_chance = 0.5;
    env.memory.stall_chance = 0.0;
    env.memory.response_lead = 1;
    env.memory.response_delay_max = 1;
    env.memory.keep_finished = 1'b1;
    fork
      count_produced();
    join_none
    setup_rings(1'b1, 1'b0);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      signal(ch, hz[ch], env.fe[ch].rng.range(-20.0e-6, 20.0e-6), 5.0);
      env.settings[ch] = streaming(ch, 96, 20, hz[ch], 6);
    end
    start_channels(4'b1111);

    for (int round = 0; round < ROUNDS; round++) begin
      int unsigned delay = round % 2;
      longint unsigned response;
      longint signed waiting;
      int unsigned late = 0;
      int unsigned gone = 0;
      bit [31:0] head;
      bit [31:0] later;
      bit [31:0] old_head;
      bit [31:0] status;
      bit [31:0] lost;
      bit [31:0] lost_start;
      int unsigned records;
      bit err;
      bit case_met;
      int unsigned waited = 0;

      env.wait_cycles(uint64_t'($urandom_range(4_000, 1_500)));
      env.read_reg(REG_STREAM_LOST, lost_start, err);
      env.check(!err && lost_start == stop_lost, $sformatf("round %0d: STREAM_LOST %0d before the error, %0d from the earlier stops",
                                                       round, lost_start, stop_lost));

      // two bursts out, a third waiting on AW, records piling up behind it
      env.memory.plan_hold(0, 2);
      while (!(env.memory.outstanding[0] == 2 && env.memory.aw_waiting) && waited < 5_000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.check(waited < 5_000, $sformatf("round %0d: two stream bursts out and a third address waiting", round));
      env.wait_cycles(uint64_t'($urandom_range(400, 200)));
      rings.running = 1'b0;
      while (rings.busy) env.wait_cycles(1);
      waited = 0;
      fork
        poll_stop_lost();
        begin
          env.check(env.memory.plan_error(2'b10, delay),
                    $sformatf("round %0d: the oldest stream burst waits for its data", round));
          while (env.memory.plan != PLAN_OFF && waited < 2_000) begin
            env.wait_cycles(1);
            waited++;
          end
        end
      join
      env.check(env.memory.plan == PLAN_OFF, $sformatf("round %0d: the error response was taken", round));
      response = env.memory.plan_error_cycle;

      // the case: the waiting address taken in r - 1, at most three bursts
      // out with the error burst, and records in the FIFO that no burst holds
      waiting = produced_at.exists(response - 64) ? longint'(produced_at[response - 64]) - longint'(issued_by(response)) : 0;
      case_met = env.memory.plan_address_cycle + 1 == response && env.memory.plan_outstanding <= 3 && waiting > 0;
      env.note($sformatf("round %0d: SLVERR response in cycle %0d, %0d cycles after the last beat, address taken in %0d, %0d bursts out, at least %0d records waiting",
                         round, response, response - env.memory.plan_last_cycle, env.memory.plan_address_cycle,
                         env.memory.plan_outstanding, waiting));
      env.check(response - env.memory.plan_last_cycle == 1 + longint'(delay),
                $sformatf("round %0d: response %0d cycles after the last beat, %0d planned", round,
                          response - env.memory.plan_last_cycle, 1 + delay));
      if (case_met) reached++;

      // no stream burst is issued after the response
      env.wait_cycles(1_000);
      foreach (env.memory.finished[i])
        if (env.memory.finished[i].ring == 0 && env.memory.finished[i].valid_cycle > response) late++;
      foreach (env.memory.addresses[i])
        if (env.memory.addresses[i].ring == 0 && env.memory.addresses[i].valid_cycle > response) late++;
      foreach (env.memory.responses[i])
        if (env.memory.responses[i].ring == 0 && env.memory.responses[i].burst.valid_cycle > response) late++;
      if (env.memory.aw_waiting && env.memory.valid_since > response) late++;
      env.check(late == 0, $sformatf("round %0d: %0d stream bursts issued after the SLVERR response in cycle %0d",
                                     round, late, response));
      late_bursts += late;
      env.read_reg(REG_STATUS, status, err);
      env.check(!err && status[ST_DMA_ERR], $sformatf("round %0d: DMA_ERR set after the error response", round));
      env.write_reg(REG_STATUS, 32'd1 << ST_DMA_ERR, err);

      // HEAD stays at the start of the error burst
      rings.running = 1'b0;
      while (rings.busy) env.wait_cycles(1);
      rings.service(0);
      env.read_reg(REG_STREAM_HEAD, head, err);
      env.check(head == ((env.memory.error_addr[0] - base) & (rings.rings[0].size - 1)),
                $sformatf("round %0d: HEAD 0x%08h after the error, the error burst was at 0x%08h", round, head,
                          env.memory.error_addr[0]));
      records = check_stop_lost(response, lost_start, head, base, $sformatf("round %0d", round));
      stop_lost += records;
      env.wait_cycles(500);
      env.read_reg(REG_STREAM_HEAD, later, err);
      env.check(later == head, $sformatf("round %0d: HEAD moved from 0x%08h to 0x%08h after the error", round, head,
                                         later));

      // move the ring; the old one ends at its HEAD
      base = STREAM_RING_BASE + 32'h0100_0000 * (round + 1);
      env.write_reg(REG_STREAM_BASE, base, err);
      env.memory.add_region(0, base, rings.rings[0].size);
      env.commit_ok(4'b0000, 1'b1);
      env.wait_cycles(2_000);
      env.read_reg(REG_STREAM_OLD_HEAD, old_head, err);
      env.check(old_head == head, $sformatf("round %0d: OLD_HEAD 0x%08h, HEAD was 0x%08h", round, old_head, head));

      // the records of the bursts issued up to the response are gone
      foreach (env.memory.finished[i]) begin
        kt_axi_burst_t burst = env.memory.finished[i];
        if (burst.ring != 0 || burst.valid_cycle > response || burst.response_cycle < response) continue;
        for (int k = 0; k <= int'(burst.len) / 2; k++) begin
          env.check(env.model.stream.drop({burst.beats[2 * k + 1], burst.beats[2 * k]}),
                    $sformatf("round %0d: record %0d of the burst at 0x%08h is a record the model expects", round, k,
                              burst.addr));
          gone++;
        end
      end
      env.note($sformatf("round %0d: %0d records in the bursts out at the error", round, gone));
      env.check(gone > 0 && gone == records, $sformatf("round %0d: %0d of the error bursts' records found, %0d counted",
                                                     round, gone, records));
      rings.configure(0, base, stream_log2, 2048, 1'b1, 1'b1);
      env.memory.retire_regions(0);
      rings.running = 1'b1;
      env.read_reg(REG_STREAM_LOST, lost, err);
      env.check(!err && lost == stop_lost, $sformatf("round %0d: STREAM_LOST %0d after the ring change, %0d from the stops",
                                                     round, lost, stop_lost));
    end

    env.wait_cycles(5_000);
    stop_and_drain(4'b1111, "stream ring stopped by an error response", 1'b0);
    env.check(rings.rings[0].lost == stop_lost && rings.rings[0].overflow_records == 0,
              $sformatf("STREAM_LOST %0d at the end, %0d from the error stops, %0d overflow records",
                        rings.rings[0].lost, stop_lost, rings.rings[0].overflow_records));
    check_step_reached();
    env.note($sformatf("rounds with a record waiting and a free address slot at the error response: %0d of %0d; late bursts %0d",
                       reached, ROUNDS, late_bursts));
    env.check(reached >= ROUNDS - 1,
              $sformatf("reached: %0d of %0d error responses met records that no burst held", reached, ROUNDS));
  endtask
endclass

// Time interval pairings after which B's previous stamp was not taken as a
// record of B by A's sequencer, and commits that meet two sequencer checks
class kt_test_port_cases extends kt_test_gate;

  function new(kt_env env, string scenario);
    super.new(env, scenario);
  endfunction

  function longint unsigned budget();
    return 1_000_000;
  endfunction

  task body();
    env.model.stream.keep_history = 1'b1;
    collect(4'b1111);
    case (scenario)
      "mode_interval_previous_pulse": previous_stamp(0);
      "mode_interval_previous_other": previous_stamp(1);
      "mode_interval_previous_ratio": previous_stamp(2);
      "seq_order_follower_move": follower_move();
      "seq_partner_stop_near_switch": partner_stop_near_switch();
      default: env.fail($sformatf("no scenario %s", scenario));
    endcase
  endtask

  // Settings of the three channels before a pairing (`paired` clear) and
  // after it. A is channel 0 at 30 MHz and B is channel 1 on a 64 kHz input
  // (one edge in 1,500 cycles, 85 % duty), H = 0.
  //   pulse  channel 0 in mode 0 (S = 3,000, G = 1, TIMEOUT 400), channel 1
  //          in pulse width (S = 960, G = 2, TIMEOUT 900, rising edge)
  //   other  channel 1 is B of channel 2 (TIMEOUT 1,500), a time interval A
  //          at S = 960 and G = 20, channel 0 as in the pulse form
  //   ratio  channel 0 is a ratio A (S = 3,000, G = 1) with channel 2 as its
  //          B, and channel 1 runs mode 0 at S = 960, G = 2 (TIMEOUT 1,500)
  // After the pairing A is in time interval with B at S = 3,000 and G = 1,
  // B's TIMEOUT is 4,000, and channel 2 runs mode 0 on its own schedule.
  function void previous_settings(int variant, bit paired);
    real a_hz = 30.0e6;
    real b_hz = 64.0e3;
    if (paired) begin
      interval_pair(0, 1, 3_000, 1, a_hz, 0);
      env.settings[0].timeout = 400;
      env.settings[1].timeout = 4_000;
      if (variant != 0) env.settings[2] = recip(2, 960, 2, a_hz, 400);
      return;
    end
    case (variant)
      0: begin
        env.settings[0] = recip(0, 3_000, 1, a_hz, 400);
        env.settings[1] = pulse(1, 960, 2, b_hz);
        env.settings[1].timeout = 900;
      end
      1: begin
        env.settings[0] = recip(0, 3_000, 1, a_hz, 400);
        interval_pair(2, 1, 960, 20, a_hz, 0);
        env.settings[2].timeout = 400;
        env.settings[1].timeout = 1_500;
      end
      default: begin
        interval_pair(0, 2, 3_000, 1, a_hz, 0);
        env.settings[0].mode = 3'd2;
        env.settings[0].timeout = 400;
        env.settings[2].timeout = 400;
        env.settings[1] = recip(1, 960, 2, b_hz, 1_500);
      end
    endcase
  endfunction

  // B's input falls silent right after its next capture from cycle `from`
  // on, and comes back with an edge at `resume`
  task silence_after_capture(int ch, longint unsigned from, real resume, string what);
    int unsigned seen;
    env.wait_until_cycle(from);
    seen = env.fe[ch].capture_count;
    while (env.fe[ch].capture_count == seen && real'(env.sys.cycle) < resume - 2_000.0) env.wait_cycles(1);
    env.check(env.fe[ch].capture_count != seen, $sformatf("%s: a capture of channel %0d from cycle %0d", what, ch,
                                                          from));
    restart_input(ch, resume);
  endtask

  // Each round sets up the channels before the pairing, lets them run, and
  // commits the pairing, which switches A at its boundary T. B's switch arm
  // must go out late behind an arm of B's previous settings and take the
  // next rising edge, one count above B's last stamp, which reached kt_seq
  // before T and was no B stamp of A. In the pulse form B's pulse width arms
  // hold it, as they fall. In the other two B's input falls silent right
  // after a capture well before T and comes back at T + 1,600, so B's arm
  // that is out at T times out after T, its record is empty, and the switch
  // arm takes the edge at T + 1,600. Gate 0 of each new epoch must use the
  // interval to that switch stamp.
  task previous_stamp(int variant);
    localparam int ROUNDS = 8;
    bit [3:0] mask = variant == 0 ? 4'b0011 : 4'b0111;
    int unsigned epochs[$];
    int unsigned before_epochs[$];
    int unsigned reached = 0;
    bit ok;

    env.continuity_strict = 1'b0;
    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned switch_tick;
      longint unsigned cycle;
      string what = $sformatf("round %0d", round);
      previous_settings(variant, 1'b0);
      signal(0, 30.0e6, 1.0e-6, 3.0);
      signal(1, 64.0e3, -2.0e-6, 3.0, 0.0, 0.85);
      signal(2, 30.0e6, 2.0e-6, 3.0);
      // Channel 1 goes back to channel 2, and channel 2 must switch before
      // channel 0, or channel 1 would follow channel 0's new gate indices.
      if (variant == 1 && round > 0)
        do env.wait_cycles(1);
        while (next_boundary(0) != kt_ref_pkg::NEVER && next_boundary(0) < env.sys.cycle + 2_400);
      start_named(mask, ok);
      if (!ok) return;
      before_epochs.push_back(env.epoch);
      env.wait_cycles(uint64_t'($urandom_range(6_000, 3_000)));

      // the pairing switches A at a boundary T, before channel 2's next one
      previous_settings(variant, 1'b1);
      do begin
        env.wait_cycles(1);
        switch_tick = next_boundary(0);
      end while (switch_tick == kt_ref_pkg::NEVER || switch_tick < env.sys.cycle + 2_600
                 || (variant == 1 && next_boundary(2) < switch_tick + 100));
      commit_named(mask, ok, cycle);
      if (!ok) return;
      env.check(cycle + 2 < switch_tick, $sformatf("%s: commit in %0d before the boundary %0d", what, cycle,
                                                   switch_tick));
      epochs.push_back(env.epoch);
      if (variant != 0) silence_after_capture(1, switch_tick - 2_500, real'(switch_tick) + 1_600.5, what);
      env.wait_not_pending(mask, 20_000, "pairing");
      env.wait_cycles(8_000);
    end
    stop_channels(mask, 20_000);
    env.wait_cycles(3_000);

    foreach (epochs[i]) begin
      kt_ref_pkg::hist_t records[$];
      kt_ref_gate_sums sums = env.model.channels[0].interval_gates.find(epochs[i], 0);
      int first = -1;
      int previous = -1;
      bit met;
      kt_result_t list[$];
      history(1, records);
      foreach (records[k]) if (records[k].epoch == epochs[i]) begin first = k; break; end
      for (int k = first - 1; k >= 0; k--) if (records[k].kind == kt_ref_pkg::REC_KIND_STAMP) begin previous = k; break; end
      if (first < 0 || previous < 0) begin
        env.fail($sformatf("pairing into epoch %0d: B's switch record or an earlier stamp not found", epochs[i]));
        continue;
      end
      met = records[first].kind == kt_ref_pkg::REC_KIND_STAMP && records[first].late
            && records[previous].epoch == before_epochs[i] && records[first].count == records[previous].count + 1
            && records[first].fall == records[previous].fall && sums != null && sums.used != 0;
      env.note($sformatf("pairing into epoch %0d: B's switch record %s late %0d count %0d, previous stamp epoch %0d count %0d; gate 0 used %0d ambiguous %0d",
                         epochs[i], records[first].kind == kt_ref_pkg::REC_KIND_STAMP ? "stamp" : "not a stamp",
                         records[first].late, records[first].count, records[previous].epoch, records[previous].count,
                         sums == null ? 0 : sums.used, sums == null ? 0 : sums.ambiguous));
      if (!met) continue;
      reached++;
      epoch_results(0, epochs[i], list);
      env.check(list.size() != 0 && list[0].gate == 0 && list[0].delta_count != 0 && !list[0].header.flags.ambiguous
                && !list[0].header.flags.no_data,
                $sformatf("pairing into epoch %0d: gate 0 uses B's late switch stamp, one count above B's previous stamp (%s)",
                          epochs[i], list.size() != 0 ? env.describe_result(list[0]) : "no result"));
    end
    env.note($sformatf("pairings whose gate 0 used a late B stamp checked against a stamp from before the pairing: %0d of %0d",
                       reached, ROUNDS));
    env.check(reached >= (variant == 0 ? ROUNDS / 4 : ROUNDS - 1),
              $sformatf("reached: %0d of %0d pairings checked against B's stamp from before them", reached, ROUNDS));
    env.check(check_interval(0, "pairings") >= 2 * ROUNDS, "time interval results replayed");
    // TIMEOUT 900 against a high time of 1,275 cycles times most f arms out,
    // and the replay skips the gates that flags
    if (variant == 0) begin
      int unsigned replayed = check_pulse(1, "pulse width before the pairings");
      env.note($sformatf("pulse width results replayed: %0d", replayed));
      env.check(replayed >= 2, $sformatf("%0d pulse width results replayed", replayed));
    end
    if (variant == 1) env.check(check_interval(2, "the other time interval A") >= ROUNDS,
                                "time interval results of channel 2 replayed");
  endtask

  // Channel 0 (S = 96, G = 10) leads channel 1, channel 3 runs at S = 96,
  // G = 60. Right after a boundary of channel 3, COMMIT 0xB moves channel 1
  // to partner 3. Channel 0 switches at its next boundary, and channel 1
  // follows it with channel 0's new boundaries and gate indices, from 0,
  // until channel 3's boundary some 5,000 cycles later, still in its old
  // epoch. A commit then moves channel 1 back to channel 0.
  task follower_move();
    localparam int ROUNDS = 3;
    int unsigned reached = 0;
    bit ok;
    env.continuity_strict = 1'b0;
    signal(0, 10.0e6, 1.0e-6, 3.0);
    signal(1, 10.3e6, -2.0e-6, 3.0);
    signal(3, 9.7e6, 3.0e-6, 3.0);
    env.settings[0] = recip(0, 96, 10, 10.0e6, 3_000);
    env.settings[1] = recip(1, 96, 10, 10.3e6, 3_000);
    env.settings[1].arm_source = 1'b1;
    env.settings[1].partner = 2'd0;
    env.settings[3] = recip(3, 96, 60, 9.7e6, 3_000);
    start_named(4'b1011, ok);
    if (!ok) return;
    env.wait_cycles(uint64_t'($urandom_range(3_000, 1_500)));
    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned cycle;
      int unsigned epoch_before = env.model.channels[1].epoch;
      bit [31:0] last_gate;
      bit have_gate = 1'b0;
      int unsigned lower = 0;
      do env.wait_cycles(1);
      while (next_boundary(3) == kt_ref_pkg::NEVER || next_boundary(3) < env.sys.cycle + 5_000);
      env.settings[1].partner = 2'd3;
      commit_named(4'b1011, ok, cycle);
      if (!ok) return;
      env.wait_not_pending(4'b1011, 20_000, "channel 1 to partner 3");
      env.wait_cycles(3_000);
      foreach (env.model.channels[1].results[i]) begin
        kt_ref_pkg::kt_ref_result result = env.model.channels[1].results[i];
        if (result.words[1] != epoch_before) continue;
        if (have_gate && $signed(result.words[2] - last_gate) < 0) lower++;
        last_gate = result.words[2];
        have_gate = 1'b1;
      end
      env.note($sformatf("round %0d: channel 1's epoch %0d has %0d gates with a lower index than the gate before",
                         round, epoch_before, lower));
      if (lower > 0) reached++;

      env.settings[1].partner = 2'd0;
      commit_named(4'b1011, ok, cycle);
      if (!ok) return;
      env.wait_not_pending(4'b1011, 20_000, "channel 1 back to partner 0");
      env.wait_cycles(uint64_t'($urandom_range(2_000, 500)));
    end
    stop_mid_gate(4'b1011);
    env.wait_cycles(3_000);
    expect_all_out(4'b1011, "follower moved to another partner");
    env.check(reached == ROUNDS, $sformatf("reached: %0d of %0d moves gave the follower gate indices from 0 in its old epoch",
                                           reached, ROUNDS));
    for (int ch = 0; ch < NUM_CH; ch++)
      if (ch != 2) env.check(env.results[ch].size() == env.model.channels[ch].results.size(),
                             $sformatf("channel %0d: %0d results read, the model closed %0d gates", ch,
                                       env.results[ch].size(), env.model.channels[ch].results.size()));
  endtask

  // Channel 0 runs regression on its own schedule (S = 96, G = 10 or 12) on
  // 24 MHz, so its edges keep their place against its ticks, with partner
  // field 2, and channel 2 runs pulse width on its own at
  // 100 kHz, 10 MHz or 2 MHz. Each round a commit of channel 0 alone
  // switches it at its next boundary b, and a commit of channel 2 alone
  // stops it in w + 2, swept from b + 10 to b + 18 over the rounds, so that
  // the stop falls on every cycle around the one in which channel 0's switch
  // record reaches kt_seq (b + 12 to b + 15).
  task partner_stop_near_switch();
    localparam int TARGETS = 9;
    real pulse_hz[3] = '{100.0e3, 10.0e6, 2.0e6};
    longint unsigned latency = 6;
    int offsets[int];
    bit ok;
    signal(0, 24.0e6, 0.0, 3.0);
    signal(2, pulse_hz[0], 2.0e-6, 3.0, 0.0, 0.3);
    env.settings[0] = recip(0, 96, 10, 24.0e6, 3_000);
    env.settings[0].mode = 3'd1;
    env.settings[0].partner = 2'd2;
    env.settings[2] = pulse(2, 960, 2, pulse_hz[0]);
    start_named(4'b0101, ok);
    if (!ok) return;
    env.wait_cycles(3_000);
    for (int round = 0; round < 5 * TARGETS; round++) begin
      longint unsigned boundary;
      longint unsigned target = 10 + longint'(round) / 5;
      longint unsigned call;
      longint unsigned w;
      longint unsigned cycle;
      int unsigned epoch;
      longint unsigned arrival = 0;
      bit [3:0] code;
      kt_ref_pkg::hist_t records[$];

      env.settings[0].gate = round % 2 == 0 ? 12 : 10;
      env.set_channel(2, disabled(env.settings[2]));
      do begin
        env.wait_cycles(1);
        boundary = next_boundary(0);
      end while (boundary == kt_ref_pkg::NEVER || boundary < env.sys.cycle + 300);
      commit_named(4'b0001, ok, cycle);
      if (!ok) return;
      epoch = env.epoch;
      env.check(cycle + 2 < boundary, $sformatf("round %0d: commit of channel 0 in %0d before its boundary %0d", round,
                                                cycle, boundary));

      // the stop of channel 2 in b + target
      env.wait_until_cycle(boundary + target - 2 - latency);
      call = env.sys.cycle;
      env.host.next_gap = 0;
      env.commit(4'b0100, 1'b0, ok, code, w);
      latency = w - call;
      env.check(ok, $sformatf("round %0d: stop of channel 2 accepted (code %0d)", round, code));
      if (!ok) return;
      env.wait_not_pending(4'b0101, 20_000, "stop near the switch");
      history(0, records);
      foreach (records[k]) if (records[k].epoch == epoch) begin arrival = records[k].cycle + kt_ref_pkg::RECORD_TO_SEQ; break; end
      env.check(arrival != 0, $sformatf("round %0d: channel 0's switch record found", round));
      if (arrival != 0) begin
        int offset = int'(longint'(w + 2) - longint'(arrival));
        offsets[offset] = offsets.exists(offset) ? offsets[offset] + 1 : 1;
        env.note($sformatf("round %0d (%0.0f kHz): channel 0 switches in %0d, its switch record reaches kt_seq in %0d, channel 2 stops in %0d (b + %0d, record %0d)",
                           round, pulse_hz[round % 3] / 1.0e3, boundary, arrival, w + 2, w + 2 - boundary, offset));
      end
      env.wait_cycles(500);
      signal(2, pulse_hz[(round + 1) % 3], 2.0e-6, 3.0, 0.0, 0.3);
      env.settings[2].enable = 1'b1;
      start_named(4'b0100, ok);
      if (!ok) return;
      env.wait_cycles(uint64_t'($urandom_range(1_500, 800)));
    end
    stop_mid_gate(4'b0101);
    env.wait_cycles(3_000);
    expect_all_out(4'b0101, "stops near a switch");
    for (int offset = -1; offset <= 3; offset++)
      env.check(offsets.exists(offset), $sformatf("reached: channel 2 stopped %0d cycles after channel 0's switch record",
                                                  offset));
    env.check(check_pulse(2, "pulse width stopped near a switch") >= 4 * TARGETS, "pulse width results replayed");
  endtask
endclass

class kt_test_list_port;
  static function kt_test create(string name, kt_env env);
    case (name)
      "ring_error_burst": begin
        kt_test_ring_error_burst test = new(env);
        return test;
      end
      "mode_interval_previous_pulse", "mode_interval_previous_other", "mode_interval_previous_ratio",
      "seq_order_follower_move", "seq_partner_stop_near_switch": begin
        kt_test_port_cases test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
