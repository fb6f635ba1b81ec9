// Top-level tests of switch waits, ring changes and time interval edges

// A stream burst whose address still waits on AW when its ring stops. In the
// error form four raw streaming channels write a 16 KB ring, and the memory
// holds the write data with two bursts out and a third address waiting, then
// answers the oldest with SLVERR while it keeps AWREADY low, and takes the
// waiting address only 40 cycles after that response. That burst is still
// taken, written past HEAD into the stopped ring and answered, and STREAM_LOST
// takes the records of every burst out at the response, the waiting one
// included, two cycles after it. Those bursts must lie in the records from
// HEAD to the end of the last one issued. In the change form one raw
// streaming channel on an input locked to its ticks writes the ring. AWREADY
// is held low with no burst out and an address waiting, or the commit is
// timed so that an address rises in w + 1, a commit moves STREAM_BASE, and
// AWREADY stays low for 600 cycles after it. The waiting burst goes to the old
// ring, OLD_HEAD is loaded only after its response and covers it, nothing of
// the old ring is presented, written or answered after that, and LOST does
// not move.
class kt_test_ring_waiting extends kt_stream_test;
  localparam int unsigned ROUNDS = 6;
  localparam int unsigned ADDRESS_WAIT = 40;
  localparam int unsigned CHANGE_HOLD = 600;
  localparam int unsigned STREAM_S = 96;

  string scenario;
  bit [31:0] base = STREAM_RING_BASE;
  bit [31:0] lost_seen;

  function new(kt_env env, string scenario);
    super.new(env);
    this.scenario = scenario;
    stream_log2 = 14;
  endfunction

  function longint unsigned budget();
    return 400_000;
  endfunction

  task body();
    real hz[NUM_CH] = '{3.0e6, 11.0e6, 19.5e6, 30.0e6};
    env.memory.aw_ready_chance = 0.3;
    env.memory.w_ready_chance = 0.5;
    env.memory.stall_chance = 0.0;
    env.memory.response_lead = 1;
    env.memory.response_delay_max = 1;
    env.memory.keep_finished = 1'b1;
    setup_rings(1'b1, 1'b0);
    if (scenario == "ring_change_waiting_address") begin
      real tick_rate = 1.0e12 / (real'(STREAM_S) * env.cfg.period_ps);
      // one raw streaming channel on an input locked to its ticks
      env.memory.aw_ready_chance = 1.0;
      env.memory.w_ready_chance = 1.0;
      signal(0, tick_rate);
      env.settings[0] = streaming(0, STREAM_S, 20, tick_rate, 6);
      start_channels(4'b0001);
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        signal(ch, hz[ch], env.fe[ch].rng.range(-20.0e-6, 20.0e-6), 5.0);
        env.settings[ch] = streaming(ch, STREAM_S, 20, hz[ch], 6);
      end
      start_channels(4'b1111);
    end
    case (scenario)
      "ring_error_waiting_address": error_rounds();
      "ring_change_waiting_address": change_rounds();
      default: env.fail($sformatf("no scenario %s", scenario));
    endcase
    env.wait_cycles(5_000);
    if (scenario == "ring_error_waiting_address") begin
      stop_and_drain(4'b1111, scenario, 1'b0);
      env.check(rings.rings[0].lost == lost_seen && rings.rings[0].overflow_records == 0,
                $sformatf("%s: STREAM_LOST %0d at the end, %0d after the last stop, %0d overflow records", scenario,
                          rings.rings[0].lost, lost_seen, rings.rings[0].overflow_records));
      check_step_reached();
    end else begin
      stop_and_drain(4'b1111, scenario);
    end
    every_burst_answered(scenario);
  endtask

  function int unsigned records_of(kt_axi_burst_t burst);
    return (int'(burst.len) + 1) / 2;
  endfunction

  function bit in_ring(bit [31:0] addr, bit [31:0] ring_base, bit [31:0] size);
    return addr >= ring_base && addr - ring_base < size;
  endfunction

  function void every_burst_answered(string what);
    env.check(env.memory.outstanding[0] == 0 && env.memory.addresses.size() == 0 && env.memory.responses.size() == 0
              && !env.memory.aw_waiting,
              $sformatf("%s: every stream burst answered (%0d outstanding, %0d waiting for data, %0d responses)",
                        what, env.memory.outstanding[0], env.memory.addresses.size(), env.memory.responses.size()));
    env.check(env.memory.rule_violations == 0, $sformatf("%s: %0d AXI rule violations", what,
                                                         env.memory.rule_violations));
  endfunction

  // LOST since the last call
  task lost_since(output bit [31:0] delta);
    bit [31:0] lost;
    bit err;
    env.read_reg(REG_STREAM_LOST, lost, err);
    delta = lost - lost_seen;
    lost_seen = lost;
  endtask

  // Takes the records of the given bursts out of the model's expected stream,
  // so that the drain at the end reports each loss once, here.
  function int unsigned drop_records(kt_axi_burst_t bursts[$], string what);
    int unsigned count = 0;
    foreach (bursts[i])
      for (int k = 0; k <= int'(bursts[i].len) / 2; k++) begin
        env.check(env.model.stream.drop({bursts[i].beats[2 * k + 1], bursts[i].beats[2 * k]}),
                  $sformatf("%s: record %0d of the burst at 0x%08h is a record the model expects", what, k,
                            bursts[i].addr));
        count++;
      end
    return count;
  endfunction

  task error_rounds();
    int unsigned reached = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      string what = $sformatf("round %0d", round);
      longint unsigned response;
      kt_axi_burst_t gone[$];
      kt_axi_burst_t late[$];
      int unsigned late_records = 0;
      int unsigned early = 0;
      int unsigned waited = 0;
      bit [31:0] head;
      bit [31:0] later;
      bit [31:0] status;
      bit [31:0] lost;
      bit [31:0] lost_start;
      int unsigned records;
      bit err;

      env.wait_cycles(uint64_t'($urandom_range(4_000, 1_500)));
      lost_since(lost);
      env.check(lost == 0, $sformatf("%s: STREAM_LOST rose by %0d before the error", what, lost));
      lost_start = lost_seen;
      env.memory.finished.delete();

      // two bursts out, a third address waiting on AW
      env.memory.plan_hold(0, 2);
      while (!(env.memory.outstanding[0] == 2 && env.memory.aw_waiting) && waited < 5_000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.check(waited < 5_000, $sformatf("%s: two stream bursts out and a third address waiting", what));
      env.wait_cycles(uint64_t'($urandom_range(400, 200)));
      rings.running = 1'b0;
      while (rings.busy) env.wait_cycles(1);
      env.memory.plan_address_wait = ADDRESS_WAIT;
      waited = 0;
      fork
        poll_stop_lost();
        begin
          env.check(env.memory.plan_error(2'b10, round % 2), $sformatf("%s: the oldest stream burst waits for its data",
                                                                      what));
          while (env.memory.plan != PLAN_OFF && waited < 2_000) begin
            env.wait_cycles(1);
            waited++;
          end
        end
      join
      env.check(env.memory.plan == PLAN_OFF, $sformatf("%s: the error response was taken", what));
      response = env.memory.plan_error_cycle;
      env.memory.plan_address_wait = 0;
      env.wait_cycles(1_000);

      // bursts out at the response, and the one whose address waited across it
      foreach (env.memory.finished[i]) begin
        kt_axi_burst_t burst = env.memory.finished[i];
        if (burst.ring != 0) continue;
        if (burst.valid_cycle <= response && burst.response_cycle >= response) gone.push_back(burst);
        if (burst.address_cycle > response) begin
          late.push_back(burst);
          late_records += records_of(burst);
          if (burst.valid_cycle > response) early++;
          env.note($sformatf("%s: burst at 0x%08h of %0d records, AWVALID from %0d, taken in %0d, response %0d in %0d",
                             what, burst.addr, records_of(burst), burst.valid_cycle, burst.address_cycle, burst.resp,
                             burst.response_cycle));
        end
      end
      env.note($sformatf("%s: SLVERR response in cycle %0d, %0d bursts out, %0d taken after it", what, response,
                         gone.size(), late.size()));
      env.check(early == 0, $sformatf("%s: %0d stream bursts requested after the error response in %0d", what, early,
                                      response));
      if (late.size() == 1 && early == 0 && late[0].address_cycle >= response + longint'(ADDRESS_WAIT)) reached++;
      every_burst_answered(what);
      env.read_reg(REG_STATUS, status, err);
      env.check(!err && status[ST_DMA_ERR], $sformatf("%s: DMA_ERR set after the error response", what));
      env.write_reg(REG_STATUS, 32'd1 << ST_DMA_ERR, err);

      // HEAD stays at the error burst
      rings.running = 1'b0;
      while (rings.busy) env.wait_cycles(1);
      rings.service(0);
      env.read_reg(REG_STREAM_HEAD, head, err);
      env.check(head == ((env.memory.error_addr[0] - base) & (rings.rings[0].size - 1)),
                $sformatf("%s: HEAD 0x%08h after the error, the error burst was at 0x%08h", what, head,
                          env.memory.error_addr[0]));
      records = check_stop_lost(response, lost_start, head, base, what);

      // move the ring; the old one ends at its HEAD
      base = STREAM_RING_BASE + 32'h0100_0000 * (round + 1);
      env.write_reg(REG_STREAM_BASE, base, err);
      env.memory.add_region(0, base, rings.rings[0].size);
      env.commit_ok(4'b0000, 1'b1);
      env.wait_cycles(2_000);
      env.read_reg(REG_STREAM_OLD_HEAD, later, err);
      env.check(later == head, $sformatf("%s: OLD_HEAD 0x%08h, HEAD was 0x%08h", what, later, head));

      // the waiting burst is among those out at the response, and LOST
      // took their records and nothing more
      foreach (late[i]) env.check(late[i].valid_cycle <= response,
                               $sformatf("%s: burst at 0x%08h taken after the error response was waiting at it", what,
                                         late[i].addr));
      env.check(drop_records(gone, what) == records,
                $sformatf("%s: records of the bursts out at the error response found, %0d counted", what, records));
      lost_since(lost);
      env.check(lost == records,
                $sformatf("%s: STREAM_LOST rose by %0d up to the ring change, %0d records in the bursts out at the error (%0d taken after it)",
                          what, lost, records, late_records));
      rings.configure(0, base, stream_log2, 2048, 1'b1, 1'b1);
      env.memory.retire_regions(0);
      rings.running = 1'b1;
    end
    env.note($sformatf("rounds with one address taken %0d cycles after the error response: %0d of %0d", ADDRESS_WAIT,
                       reached, ROUNDS));
    env.check(reached >= ROUNDS - 1, "reached: an address waited across the error response");
  endtask

  task change_rounds();
    int unsigned reached = 0;
    int unsigned rising = 0;
    longint unsigned write_latency = 6;
    longint signed aim = 1;
    bit [31:0] old_head_before = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      string what = $sformatf("round %0d", round);
      bit rise_form = round % 2 == 1;
      bit [31:0] old_base = base;
      bit [31:0] old_size = rings.rings[0].size;
      bit [31:0] old_head = old_head_before;
      bit [31:0] lost;
      kt_axi_burst_t late[$];
      int unsigned late_records = 0;
      int unsigned waiting = 0;
      int unsigned past = 0;
      longint unsigned last_valid = 0;
      bit [31:0] last_end = 0;
      bit have_last = 1'b0;
      longint unsigned w;
      longint unsigned call;
      longint unsigned rise = 0;
      longint unsigned moved = 0;
      longint unsigned released;
      bit accepted;
      bit [3:0] code;
      int unsigned waited = 0;
      bit err;

      env.wait_cycles(uint64_t'($urandom_range(6_000, 3_000)));
      lost_since(lost);
      env.memory.finished.delete();
      rings.running = 1'b0;
      while (rings.busy) env.wait_cycles(1);
      rings.service(0);
      base = STREAM_RING_BASE + 32'h0100_0000 * (round + 1);
      env.write_reg(REG_STREAM_BASE, base, err);
      env.memory.add_region(0, base, rings.rings[0].size);

      if (!rise_form) begin
        // no burst out and an address waiting on AW
        env.memory.address_hold = 1'b1;
        while (!(env.memory.outstanding[0] == 0 && env.memory.aw_waiting) && waited < 5_000) begin
          env.wait_cycles(1);
          waited++;
        end
        env.check(waited < 5_000, $sformatf("%s: an address waiting with no stream burst out", what));
        env.host.next_gap = 0;
      end else begin
        // The stream's bursts rise once per tick at a fixed phase, so the
        // commit is timed for a rise in w + 1 with AWREADY already low.
        while ((env.memory.aw_waiting || env.memory.outstanding[0] != 0 || env.memory.finished.size() == 0)
               && waited < 5_000) begin
          env.wait_cycles(1);
          waited++;
        end
        rise = env.memory.finished[$].valid_cycle;
        while (rise < env.sys.cycle + write_latency + 20) rise += longint'(STREAM_S);
        env.memory.address_hold = 1'b1;
        // the write's latency from the call differs between the two forms, so
        // the aim follows the last miss
        env.wait_until_cycle(longint'(rise - 1 - write_latency) + aim);
        env.host.next_gap = 0;
      end
      call = env.sys.cycle;
      env.commit(4'b0000, 1'b1, accepted, code, w);
      env.check(accepted, $sformatf("%s: ring change accepted (code %0d)", what, code));
      if (accepted && !rise_form) write_latency = w - call;
      if (rise_form) aim += longint'(rise - 1) - longint'(w);
      if (rise_form) begin
        env.wait_cycles(4);
        env.note($sformatf("%s: ring change written in %0d, AWVALID %0d since %0d (aimed at %0d)", what, w,
                           env.memory.aw_waiting, env.memory.valid_since, rise));
        if (env.memory.aw_waiting && env.memory.valid_since == w + 1) rising++;
      end

      // OLD_HEAD stays while the address still waits
      while (env.sys.cycle < w + longint'(CHANGE_HOLD)) begin
        env.read_reg(REG_STREAM_OLD_HEAD, old_head, err);
        if (old_head != old_head_before) begin
          moved = env.sys.cycle;
          break;
        end
      end
      env.check(moved == 0 || !env.memory.aw_waiting,
                $sformatf("%s: OLD_HEAD 0x%08h loaded by cycle %0d while an address waits since %0d", what, old_head,
                          moved, env.memory.valid_since));
      env.wait_until_cycle(w + longint'(CHANGE_HOLD));
      if (!rise_form)
        env.check(env.memory.aw_waiting && env.memory.valid_since <= w + 1,
                  $sformatf("%s: the address waiting since %0d still waits at w + %0d", what, env.memory.valid_since,
                            CHANGE_HOLD));
      released = env.sys.cycle;
      env.memory.address_hold = 1'b0;
      env.note($sformatf("%s: ring change written in %0d, address waiting since %0d, OLD_HEAD 0x%08h seen in %0d, AWREADY back in %0d",
                         what, w, env.memory.valid_since, old_head, moved, released));
      // OLD_HEAD after the waiting burst's response, read back to back
      while (moved == 0 && env.sys.cycle < released + 2_000) begin
        env.host.next_gap = 0;
        env.read_reg(REG_STREAM_OLD_HEAD, old_head, err);
        if (old_head != old_head_before) moved = env.sys.cycle;
      end
      env.wait_cycles(2_000);
      old_head_before = old_head;

      // OLD_HEAD is HEAD after the last old-ring burst. When it repeats the
      // previous round's value its load is not seen, and the new ring's first
      // burst, which comes after the load, bounds it instead.
      foreach (env.memory.finished[i]) begin
        kt_axi_burst_t burst = env.memory.finished[i];
        if (burst.ring != 0) continue;
        if (in_ring(burst.addr, old_base, old_size) && burst.valid_cycle >= last_valid) begin
          last_valid = burst.valid_cycle;
          last_end = (burst.addr - old_base + (32'(burst.len) + 1) * 8) & (old_size - 1);
          have_last = 1'b1;
        end
        if (moved == 0 && in_ring(burst.addr, base, rings.rings[0].size)) moved = burst.valid_cycle;
      end
      env.check(!have_last || old_head == last_end,
                $sformatf("%s: OLD_HEAD 0x%08h, the last burst of the old ring ended at 0x%08h", what, old_head,
                          last_end));
      env.check(moved != 0, $sformatf("%s: OLD_HEAD loaded or the new ring written within 2,000 cycles of AWREADY's return",
                                      what));
      if (moved == 0) moved = env.sys.cycle;

      // The burst that waited goes to the old ring, and nothing of the old
      // ring is presented, written or answered once OLD_HEAD is loaded.
      foreach (env.memory.finished[i]) begin
        kt_axi_burst_t burst = env.memory.finished[i];
        if (burst.ring != 0) continue;
        if (burst.valid_cycle <= w + 1 && burst.address_cycle >= released) begin
          waiting++;
          env.check(in_ring(burst.addr, old_base, old_size) && burst.resp == 2'b00 && burst.response_cycle < moved,
                    $sformatf("%s: the burst at 0x%08h that waited from %0d to %0d goes to the old ring at 0x%08h, response %0d in %0d, OLD_HEAD seen in %0d",
                              what, burst.addr, burst.valid_cycle, burst.address_cycle, old_base, burst.resp,
                              burst.response_cycle, moved));
        end
        if (!in_ring(burst.addr, old_base, old_size) || burst.response_cycle < moved) continue;
        late.push_back(burst);
        late_records += records_of(burst);
        env.check(1'b0, $sformatf("%s: burst at 0x%08h of the old ring (AWVALID from %0d) taken in %0d, response in %0d, after OLD_HEAD 0x%08h was read in %0d",
                                  what, burst.addr, burst.valid_cycle, burst.address_cycle, burst.response_cycle,
                                  old_head, moved));
      end
      env.check(rise_form || waiting == 1, $sformatf("%s: %0d bursts waited across the hold", what, waiting));
      if (waiting != 0) reached++;
      env.check(env.memory.all_acked(rings.rings[0].base + rings.rings[0].tail,
                                     (old_head - rings.rings[0].tail) & (rings.rings[0].size - 1)),
                $sformatf("%s: OLD_HEAD 0x%08h covers only acknowledged bytes", what, old_head));

      // every OKAY write of the old ring lies below OLD_HEAD, and no record is lost
      rings.service_old(old_head);
      foreach (env.memory.finished[i]) begin
        kt_axi_burst_t burst = env.memory.finished[i];
        int unsigned bytes = (int'(burst.len) + 1) * 8;
        if (burst.ring != 0 || !in_ring(burst.addr, old_base, old_size)) continue;
        for (int unsigned b = 0; b < bytes; b++) if (env.memory.acked.exists(burst.addr + b)) past++;
      end
      env.check(past == 0, $sformatf("%s: %0d bytes of the old ring written past OLD_HEAD 0x%08h", what, past,
                                     old_head));
      lost_since(lost);
      env.check(lost == 0,
                $sformatf("%s: LOST rose by %0d at the ring change, %0d records of the old ring answered after OLD_HEAD",
                          what, lost, late_records));
      void'(drop_records(late, what));
      rings.configure(0, base, stream_log2, 2048, 1'b1, 1'b1);
      env.memory.retire_regions(0);
      rings.running = 1'b1;
    end
    env.note($sformatf("rounds with an old-ring address waiting across the change: %0d of %0d", reached, ROUNDS));
    env.note($sformatf("rounds with AWVALID rising in w + 1: %0d of %0d", rising, ROUNDS / 2));
    env.check(rising >= ROUNDS / 2 - 1, "reached: an address rose in w + 1 of a ring change and waited");
  endtask
endclass

// Paired channels at a switch that waits, and a time interval pair whose B
// starts inside a disarm gap
class kt_test_edge_cases extends kt_test_switch_cases;

  function new(kt_env env, string scenario);
    super.new(env, scenario);
  endfunction

  function longint unsigned budget();
    if (scenario == "switch_far_leader" || scenario == "mode_interval_late_trigger") return 600_000;
    return 200_000;
  endfunction

  task body();
    env.model.stream.keep_history = 1'b1;
    collect(4'b1111);
    fork
      watch_arms();
    join_none
    case (scenario)
      "switch_far_leader": far_leader();
      "switch_stop_partner_arms": stop_partner_arms();
      "mode_interval_first_b": interval_first_b();
      "mode_interval_late_trigger": interval_late_trigger();
      default: env.fail($sformatf("no scenario %s", scenario));
    endcase
  endtask

  // measurement arms of channel ch from `from` on, and the longest wait from
  // `from` to an arm or between two of them, up to `to`
  function longint unsigned longest_wait(int ch, longint unsigned from, longint unsigned to,
                                         output longint unsigned at);
    longint unsigned last = from;
    longint unsigned longest = 0;
    at = from;
    for (int i = 0; i < arm_log[ch].size(); i++) begin
      if (cal_log[ch][i] || arm_log[ch][i] < from || arm_log[ch][i] > to) continue;
      if (arm_log[ch][i] - last > longest) begin
        longest = arm_log[ch][i] - last;
        at = last;
      end
      last = arm_log[ch][i];
    end
    if (to - last > longest) begin
      longest = to - last;
      at = last;
    end
    return longest;
  endfunction

  // Ratio A on channel 0 with B on channel 1 at S = 960 and G = 2, and
  // channel 3 on its own schedule at S = 960 and G = 100, all started
  // together. After two ratio results one commit stops A and makes B follow
  // channel 3, whose next switching boundary is some 90,000 cycles off. A
  // pair broken this way must not leave B on a stopped schedule, so B must be
  // armed at least once per tick of the schedules in play (S = 960) plus its
  // TIMEOUT and the deferral of a tick arm. The 10 s bound of SPAN is out of a simulation's
  // reach.
  task far_leader();
    localparam int unsigned S = 960;
    localparam int unsigned FAR_GATE = 100;
    localparam int unsigned B_TIMEOUT = 3_000;
    longint unsigned bound = longint'(S) + longint'(B_TIMEOUT) + 6 + longint'(env.cfg.fe_latency);
    longint unsigned boundary;
    longint unsigned w;
    longint unsigned waited;
    longint unsigned since;
    longint unsigned switched;
    bit ok;
    setup_rings();
    env.continuity_strict = 1'b0;
    signal(0, 10.3e6, 1.0e-6, 3.0);
    signal(1, 9.7e6, -1.0e-6, 3.0);
    signal(3, 10.1e6, 2.0e-6, 3.0);
    env.settings[0] = recip(0, S, 2, 10.3e6, B_TIMEOUT);
    env.settings[0].mode = 3'd2;
    env.settings[0].partner = 2'd1;
    env.settings[1] = recip(1, S, 2, 9.7e6, B_TIMEOUT);
    env.settings[1].arm_source = 1'b1;
    env.settings[1].partner = 2'd0;
    env.settings[3] = recip(3, S, FAR_GATE, 10.1e6, B_TIMEOUT);
    start_named(4'b1011, ok);
    if (!ok) return;
    env.wait_results(0, 2, 100_000, "ratio pair before the break");

    env.set_channel(0, disabled(env.settings[0]));
    env.settings[1].mode = 3'd0;
    env.settings[1].partner = 2'd3;
    env.set_channel(1, env.settings[1]);
    env.set_channel(3, env.settings[3]);
    boundary = next_boundary(3);
    begin
      bit [3:0] code;
      env.commit(4'b1011, 1'b0, ok, code, w);
      // A rule that refuses this commit keeps the pair running, which also
      // keeps B armed, so the arm bound is checked either way.
      if (!ok) env.note($sformatf("commit refused with code %0d, the pair runs on", code));
    end
    env.note($sformatf("commit written in %0d, channel 3's next boundary tick in %0d, %0d cycles on", w, boundary,
                       boundary - w));
    env.check(boundary > w + 20 * bound, "channel 3's switching boundary is far beyond the arm bound");

    // B armed while it waits for channel 3's boundary
    env.wait_until_cycle(boundary - 100);
    waited = longest_wait(1, w + 2, env.sys.cycle, since);
    env.note($sformatf("channel 1: longest wait for an arm from w + 2 is %0d cycles, from %0d (bound %0d)", waited,
                       since, bound));
    env.check(waited <= bound, $sformatf("channel 1 enabled but not armed for %0d cycles from cycle %0d (bound %0d)",
                                         waited, since, bound));

    // the commit completes at channel 3's boundary at the latest
    begin
      bit accepted = ok;
      if (accepted) begin
        expect_done(4'b1011, w, boundary - w + 200, "B follows a far leader", ok);
        if (!ok) return;
      end
    end
    switched = arm_from(1, boundary);
    env.check(switched != kt_ref_pkg::NEVER && switched <= boundary + bound,
              $sformatf("channel 1 armed from channel 3's boundary %0d in %0d", boundary, switched));
    env.wait_cycles(3 * S);
    stop_and_drain(4'b1011, "B follows a far leader");
  endtask

  // Channels 0 and 1 follow channel 2. A commit written two cycles before a
  // boundary tick t of channel 2 stops 2, puts 1 on its own schedule and
  // makes 0 follow 1. Both switch in t = w + 2 with one arm each, channel 0
  // joining channel 1's first tick, and neither takes an arm of the old epoch
  // from channel 2's tick in that cycle. Both close their old gate on that
  // arm with the same index, and both count gates of the new epoch from 0.
  task stop_partner_arms();
    localparam int unsigned ROUNDS = 6;
    localparam int unsigned NEW_S = 106;
    int unsigned reached = 0;
    bit ok;
    setup_rings();
    env.continuity_strict = 1'b0;
    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned boundary;
      longint unsigned w;
      int unsigned old_epoch;
      int unsigned new_epoch;
      kt_result_t zero_old[$];
      kt_result_t one_old[$];
      kt_result_t list[$];
      signal(0, 9.1e6 + 0.3e6 * real'(round), 1.0e-6, 3.0);
      signal(1, 8.3e6 + 0.5e6 * real'(round), -1.0e-6, 3.0);
      signal(2, 11.6e6 - 0.5e6 * real'(round), 2.0e-6, 3.0);
      env.settings[2] = recip(2, 316, 4, 11.6e6, 3_000);
      env.settings[1] = recip(1, 316, 4, 8.3e6, 3_000);
      env.settings[1].arm_source = 1'b1;
      env.settings[1].partner = 2'd2;
      env.settings[0] = recip(0, 316, 4, 9.1e6, 3_000);
      env.settings[0].arm_source = 1'b1;
      env.settings[0].partner = 2'd2;
      start_named(4'b0111, ok);
      if (!ok) return;
      old_epoch = env.epoch;
      env.wait_cycles(uint64_t'($urandom_range(1_600, 1_000)));

      env.set_channel(2, disabled(env.settings[2]));
      env.settings[1] = recip(1, NEW_S, 68, 8.3e6, 3_000);
      env.set_channel(1, env.settings[1]);
      env.settings[0].partner = 2'd1;
      env.set_channel(0, env.settings[0]);
      do begin
        env.wait_cycles(1);
        boundary = next_boundary(2);
      end while (boundary < env.sys.cycle + 40);
      commit_at(4'b0111, boundary - 2, ok, w);
      if (!ok) return;
      new_epoch = env.epoch;
      env.note($sformatf("round %0d: commit written in %0d, channel 2's boundary tick in %0d", round, w, boundary));
      expect_done(4'b0111, w, 200, "leader stops on its boundary tick, one follower joins the other", ok);
      if (!ok) return;
      env.wait_cycles(2 * NEW_S * 68 + 1_000);

      if (w + 2 == boundary) begin
        bit zero = arm_in(0, w + 2, "channel 0 joins channel 1 in the stop cycle");
        bit one = arm_in(1, w + 2, "channel 1 switches on its own schedule in the stop cycle");
        int unsigned arms = arms_between(0, w + 2, w + 1 + longint'(NEW_S), 1'b0);
        env.check(arms == 1, $sformatf("round %0d: channel 0 armed %0d times from w + 2 up to channel 1's next tick",
                                       round, arms));
        env.check(arms_between(1, w + 2, w + 1 + longint'(NEW_S), 1'b0) == 1,
                  $sformatf("round %0d: channel 1 armed once from w + 2 up to its next tick", round));
        env.check(arm_from(2, w + 3) == kt_ref_pkg::NEVER, $sformatf("round %0d: channel 2 arms nothing after its stop",
                                                                    round));
        if (zero && one && arms == 1) reached++;
      end

      // old gates closed alike, new gates from 0
      read_epoch(0, old_epoch, zero_old);
      read_epoch(1, old_epoch, one_old);
      for (int i = 1; i < zero_old.size(); i++)
        env.check(zero_old[i].gate == zero_old[i-1].gate + 1,
                  $sformatf("round %0d: channel 0's gates of epoch %0d: gate %0d follows gate %0d", round, old_epoch,
                            zero_old[i].gate, zero_old[i-1].gate));
      env.check(zero_old.size() > 0 && one_old.size() > 0 && zero_old[$].gate == one_old[$].gate,
                $sformatf("round %0d: last gates of epoch %0d: channel 0 gate %0d, channel 1 gate %0d", round,
                          old_epoch, zero_old.size() > 0 ? zero_old[$].gate : -1,
                          one_old.size() > 0 ? one_old[$].gate : -1));
      env.check(zero_old.size() > 0 && zero_old[$].header.flags.short_gate,
                $sformatf("round %0d: channel 0's last gate of epoch %0d closed short by its join", round,
                          old_epoch));
      read_epoch(0, new_epoch, list);
      env.check(list.size() >= 2 && list[0].gate == 0 && list[1].gate == 1,
                $sformatf("round %0d: channel 0 has %0d gates of epoch %0d from gate 0", round, list.size(),
                          new_epoch));
      read_epoch(1, new_epoch, list);
      env.check(list.size() >= 2 && list[0].gate == 0 && list[1].gate == 1,
                $sformatf("round %0d: channel 1 has %0d gates of epoch %0d from gate 0", round, list.size(),
                          new_epoch));
      stop_channels(4'b0011, 20_000);
      env.wait_cycles(1_500);
    end
    stop_and_drain(4'b1111, "leader stops under two followers");
    expect_all_out(4'b1111, "leader stops under two followers");
    env.note($sformatf("rounds written in t - 2: %0d of %0d", reached, ROUNDS));
    env.check(reached >= ROUNDS / 2, "reached: both followers switched in the stop cycle with one arm each");
  endtask

  // Time interval A on channel 0 (S = 960, G = 1) at 30 MHz with B on channel
  // 1 silent from reset. B's TIMEOUT of S - FE_LATENCY + 2 makes each tick arm
  // of B wait a few cycles longer behind the last one's empty response. Once
  // a disarm of B falls six or more cycles after A's tick, B's first edge
  // after reset is placed just after that disarm, before B is free again.
  // The late arm then captures B's second edge. Gate n of A, the gate of
  // that tick, must be flagged ambiguous, carry no interval, or hold the
  // interval to B's first edge, which B's macro never captured.
  task interval_first_b();
    localparam int unsigned S = 960;
    localparam real B_PERIOD = 96.0;
    int unsigned b_timeout = S - env.cfg.fe_latency + 2;
    longint unsigned first_tick;
    longint unsigned tick = 0;
    longint unsigned disarm = 0;
    longint unsigned edge_cycle = 0;
    int unsigned gate = 0;
    int unsigned epoch;
    bit placed = 1'b0;
    bit ok;
    setup_rings();
    signal(0, 30.0e6, 1.0e-6, 2.0);
    signal(1, 1.0e12 / (B_PERIOD * env.cfg.period_ps));
    restart_input(1, 1.0e12);
    interval_pair(0, 1, S, 1, 30.0e6, 0);
    env.settings[0].timeout = 400;
    env.settings[1].timeout = b_timeout;
    env.check(env.fe[1].capture_count == 0, "B has captured nothing since reset");
    start_named(4'b0011, ok);
    if (!ok) return;
    epoch = env.epoch;
    first_tick = arm_from(0, 0);

    // the first tick whose B disarm falls six or more cycles after it
    for (int n = 1; n < 40 && !placed; n++) begin
      longint unsigned last_arm;
      tick = first_tick + longint'(n) * S;
      env.wait_until_cycle(tick + 1);
      last_arm = 0;
      for (int i = 0; i < arm_log[1].size(); i++)
        if (!cal_log[1][i] && arm_log[1][i] < tick) last_arm = arm_log[1][i];
      disarm = last_arm + longint'(b_timeout);
      if (disarm >= tick + 6) begin
        edge_cycle = disarm + 2;
        restart_input(1, real'(edge_cycle) + 0.5);
        gate = n;
        placed = 1'b1;
      end
    end
    env.check(placed, "a disarm of B six or more cycles after A's tick");
    if (!placed) return;
    env.wait_cycles(4 * S);
    env.note($sformatf("tick %0d (gate %0d), B disarmed in %0d, B's first edge in %0d, B armed again in %0d",
                       tick, gate, disarm, edge_cycle, arm_from(1, tick + 1)));
    env.check(arm_from(1, tick + 1) > edge_cycle + 1,
              $sformatf("B's first edge in %0d falls before its next arm in %0d", edge_cycle, arm_from(1, tick + 1)));
    env.check(arm_from(0, tick) == tick, $sformatf("A armed on its tick %0d", tick));

    // the gate of that tick: flagged, empty or right
    stop_channels(4'b0011, 20_000);
    env.wait_cycles(2_000);
    begin
      kt_result_t list[$];
      bit found = 1'b0;
      bit b_first = 1'b0;
      real first_ps = cycle_ps(edge_cycle) + 0.5 * env.cfg.period_ps;
      real a_ps = 0.0;
      foreach (env.fe[1].captures[i])
        if (!env.fe[1].captures[i].cal && env.fe[1].captures[i].edge_ps < first_ps + 1.0) b_first = 1'b1;
      env.check(!b_first, "B's macro never captured its first edge");
      foreach (env.fe[0].captures[i])
        if (!env.fe[0].captures[i].cal && env.fe[0].captures[i].edge_ps > cycle_ps(tick) - env.cfg.period_ps) begin
          a_ps = env.fe[0].captures[i].edge_ps;
          break;
        end
      read_epoch(0, epoch, list);
      foreach (list[i]) begin
        real interval_ps = real'(list[i].delta_time) / 65536.0 * env.cfg.period_ps;
        bit right = list[i].delta_count == 1 && interval_ps > first_ps - a_ps - 2.0 * env.cfg.period_ps
                    && interval_ps < first_ps - a_ps + 2.0 * env.cfg.period_ps;
        if (list[i].gate != gate) continue;
        found = 1'b1;
        env.note($sformatf("gate %0d: %0d intervals used, %0d ambiguous, flags 0x%03h, shortest %0.2f cycles; A's edge to B's first edge %0.2f cycles",
                           gate, list[i].delta_count, list[i].samples, list[i].header.flags,
                           interval_ps / env.cfg.period_ps, (first_ps - a_ps) / env.cfg.period_ps));
        env.check(list[i].header.flags.ambiguous || list[i].header.flags.no_data || right,
                  $sformatf("gate %0d of A: %0d intervals, shortest %0.2f cycles, flags 0x%03h; B's first edge after A's stamp came %0.2f cycles after A's edge and was never captured",
                            gate, list[i].delta_count, interval_ps / env.cfg.period_ps, list[i].header.flags,
                            (first_ps - a_ps) / env.cfg.period_ps));
      end
      env.check(found, $sformatf("a result of A's gate %0d", gate));
    end
    stop_and_drain(4'b1111, "B's first edge in a disarm gap");
  endtask

  // Time interval A on channel 0 and B on channel 1 at S = 96, with A's edge
  // 40 cycles and B's edges 10 and 58 cycles after each tick, so B's tick
  // stamp is ahead and a re-arm takes the edge at 58. B's input falls silent
  // right after its edge at 10 of tick k and comes back 180,000 cycles later,
  // inside B's TIMEOUT of 200,000, so the re-arm's stamp carries tick k and
  // arrives some 1,875 ticks after it. The bound of the TICK_W argument
  // (2^27 ticks, about 1.3 x 10^10 cycles at S = 96) is far out of a
  // simulation's reach, so this case stays well inside it. Every result of A
  // must match the sequencer's replay in the model, and B's re-arms must
  // take the edge of their trigger's epoch.
  task interval_late_trigger();
    localparam int unsigned S = 96;
    localparam int unsigned B_TIMEOUT = 200_000;
    localparam longint unsigned SILENT = 180_000;
    kt_ref_pkg::hist_t own[$];
    kt_ref_pkg::hist_t records[$];
    longint unsigned tick;
    longint unsigned latest = 0;
    longint unsigned delay = 0;
    bit ok;
    setup_rings();
    // B's ticks merge across many of its own boundaries while it waits
    env.continuity_strict = 1'b0;
    interval_pair(0, 1, S, 10, tick_hz(S), 0);
    env.settings[0].timeout = 400;
    env.settings[1].timeout = B_TIMEOUT;
    start_named(4'b0011, ok);
    if (!ok) return;
    tick_input(0, S, 40);
    tick_input(1, S, 10, 0.5, 2);
    env.wait_results(0, 3, 100_000, "time interval before the pause");

    tick = env.model.channels[0].next_tick;
    while (tick < env.sys.cycle + 200) tick += longint'(S);
    pause_input(1, tick + 11, tick + SILENT);
    env.wait_until_cycle(tick + SILENT + 20 * longint'(S));
    env.wait_results(0, 3, 100_000, "time interval after the pause");
    stop_channels(4'b0011, 20_000);
    env.wait_cycles(3_000);

    // B's first TRIG stamp after the pause against A's own record of that tick
    history(0, own);
    history(1, records);
    foreach (records[i]) begin
      if (records[i].kind != kt_ref_pkg::REC_KIND_STAMP || !records[i].trig || records[i].cycle < tick + SILENT) continue;
      foreach (own[j])
        if (!own[j].trig && own[j].tick == records[i].tick && own[j].cycle < records[i].cycle) latest = own[j].cycle;
      if (latest != 0) delay = records[i].cycle - latest;
      env.note($sformatf("B's re-arm stamp of tick %0d in cycle %0d, %0d cycles after A's record of that tick",
                         records[i].tick, records[i].cycle, delay));
      break;
    end
    env.check(delay > SILENT - 1_000, $sformatf("reached: a B stamp %0d cycles after its tick, %0d wanted", delay,
                                               SILENT - 1_000));
    env.check(check_interval(0, "late re-arm stamp") >= 10, "time interval results compared with the replay");
    env.check(check_rearm_edges(1, "late re-arm stamp") > 0, "B re-arms checked");
    stop_and_drain(4'b1111, "late re-arm stamp");
  endtask
endclass

class kt_test_list_edges;
  static function kt_test create(string name, kt_env env);
    case (name)
      "ring_error_waiting_address", "ring_change_waiting_address": begin
        kt_test_ring_waiting test = new(env, name);
        return test;
      end
      "switch_far_leader", "switch_stop_partner_arms", "mode_interval_first_b",
      "mode_interval_late_trigger": begin
        kt_test_edge_cases test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
