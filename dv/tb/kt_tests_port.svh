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
// STREAM_BASE restarts the ring. The records of the bursts issued up to the
// response are gone uncounted. Every other record must reach the old ring
// up to its HEAD or the new ring, or be counted lost.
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
      bit err;
      bit case_met;
      int unsigned waited = 0;

      env.wait_cycles(uint64_t'($urandom_range(4_000, 1_500)));

      // two bursts out, a third waiting on AW, records piling up behind it
      env.memory.plan_hold(0, 2);
      while (!(env.memory.outstanding[0] == 2 && env.memory.aw_waiting) && waited < 5_000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.check(waited < 5_000, $sformatf("round %0d: two stream bursts out and a third address waiting", round));
      env.wait_cycles(uint64_t'($urandom_range(400, 200)));
      env.check(env.memory.plan_error(2'b10, delay),
                $sformatf("round %0d: the oldest stream burst waits for its data", round));
      waited = 0;
      while (env.memory.plan != PLAN_OFF && waited < 2_000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.check(env.memory.plan == PLAN_OFF, $sformatf("round %0d: the error response was taken", round));
      response = env.memory.plan_error_cycle;

      // the case: the waiting address taken in r - 1, at most three bursts
      // out with the error burst, and records in the FIFO that no burst holds
      waiting = produced_at.exists(response - 64) ? longint'(produced_at[response - 64]) - longint'(issued_by(response)) : 0;
      case_met = env.memory.plan_address_cycle + 1 == response && env.memory.plan_outstanding <= 3 && waiting > 0;
      env.note($sformatf("round %0d: SLVERR response in cycle %0d, %0d cycles after the last beat, address taken in %0d, %0d bursts out, at least %0d records waiting",
                         round, response, response - env.memory.plan_last_cycle, env.memory.plan_address_cycle,
                         env.memory.plan_outstanding, waiting));
      env.check(response - env.memory.plan_last_cycle == 1 + delay,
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
      env.check(gone > 0, $sformatf("round %0d: the error burst's records found", round));
      rings.configure(0, base, stream_log2, 2048, 1'b1, 1'b1);
      env.memory.retire_regions(0);
      rings.running = 1'b1;
      env.read_reg(REG_STREAM_LOST, lost, err);
      env.check(!err && lost == 0, $sformatf("round %0d: STREAM_LOST %0d", round, lost));
    end

    env.wait_cycles(5_000);
    stop_and_drain(4'b1111, "stream ring stopped by an error response");
    env.note($sformatf("rounds with a record waiting and a free address slot at the error response: %0d of %0d; late bursts %0d",
                       reached, ROUNDS, late_bursts));
    env.check(reached >= ROUNDS - 1,
              $sformatf("reached: %0d of %0d error responses met records that no burst held", reached, ROUNDS));
  endtask
endclass

class kt_test_list_port;
  static function kt_test create(string name, kt_env env);
    case (name)
      "ring_error_burst": begin
        kt_test_ring_error_burst test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
