// Testbench of the ring writer: an AXI memory with backpressure, stalls and error responses, and
// a host that reads both rings and checks them against the records sent in
module tb_kt_dma;
  import kt_pkg::*;

  localparam int RINGS = 2;
  localparam int RECORD_BYTES[RINGS] = '{16, 64};
  localparam int STALL_MAX = 480;
  localparam int QUIET_CYCLES = 4;
  localparam int STEER_WAIT = 300;

  typedef struct {
    bit [3:0]  id;
    bit [31:0] addr;
    int        beats;
    int        seen;
    bit [1:0]  resp;
  } burst_t;

  typedef struct {
    bit [63:0] data;
    bit [7:0]  strb;
    bit        last;
  } beat_t;

  typedef struct {
    bit [1:0] resp;
    longint   due;
  } response_t;

  `include "kt_dma_dut.svh"

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned checks;
  int unsigned errors;
  longint      cycle;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 30) $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // memory

  bit [7:0]    memory[bit [31:0]];
  burst_t      bursts[$];
  beat_t       early[$];
  response_t   responses[RINGS][$];
  int          outstanding[RINGS];
  int          aw_chance;
  int          aw_budget;
  bit          hold_responses[RINGS];
  longint      accepted_cycle[RINGS];
  int          w_chance;
  int          stall_per_million;
  int          stall_left;
  int          response_delay_max;
  int          fail_countdown[RINGS];
  bit [1:0]    fail_resp[RINGS];
  int unsigned bursts_seen[RINGS];
  int unsigned failures_sent[RINGS];
  int unsigned stalls_seen;

  // ring settings the memory and the host know
  bit [31:0]   ring_base[RINGS];
  int          ring_size[RINGS];
  bit [31:0]   old_base[RINGS];
  int          old_size[RINGS];
  bit          changing[RINGS];
  bit          new_ring_seen[RINGS];
  bit          ring_failed[RINGS];

  function automatic bit inside_ring(bit [31:0] addr, bit [31:0] base, int size);
    return addr >= base && addr < base + (32'd1 << size);
  endfunction

  function automatic void take_address();
    burst_t b;
    int     ring;
    b.id = awid;
    b.addr = awaddr;
    b.beats = int'(awlen) + 1;
    b.seen = 0;
    b.resp = 2'b00;
    ring = int'(awid);
    check(awid < AXI_ID_W'(RINGS), $sformatf("AWID %0d", awid));
    check(awsize == 3'd3 && awburst == 2'b01 && awlock == 1'b0 && awcache == 4'b0010
          && awprot == 3'b000, "AW attributes");
    check(b.beats <= 16, $sformatf("burst of %0d beats", b.beats));
    if (aw_budget > 0) aw_budget--;
    check(awaddr[2:0] == 3'b000, $sformatf("address 0x%08h not aligned", awaddr));
    check(int'(awaddr[11:0]) + 8 * b.beats <= 4096,
          $sformatf("burst at 0x%08h of %0d beats crosses 4 KB", awaddr, b.beats));
    if (ring < RINGS) begin
      bit [31:0] last_byte;
      last_byte = awaddr + 32'(8 * b.beats - 1);
      check((inside_ring(awaddr, ring_base[ring], ring_size[ring])
             && inside_ring(last_byte, ring_base[ring], ring_size[ring]))
            || (inside_ring(awaddr, old_base[ring], old_size[ring])
             && inside_ring(last_byte, old_base[ring], old_size[ring])),
            $sformatf("burst at 0x%08h outside ring %0d", awaddr, ring));
      check(b.beats % (RECORD_BYTES[ring] / 8) == 0, "burst of a partial record");
      bursts_seen[ring]++;
      accepted_cycle[ring] = cycle;
      if (changing[ring] && inside_ring(awaddr, ring_base[ring], ring_size[ring])) begin
        new_ring_seen[ring] = 1'b1;
      end
      if (fail_countdown[ring] > 0) begin
        fail_countdown[ring]--;
        if (fail_countdown[ring] == 0) begin
          b.resp = fail_resp[ring];
          failures_sent[ring]++;
        end
      end
      outstanding[ring]++;
    end
    bursts.push_back(b);
  endfunction

  function automatic void take_beat(beat_t beat);
    bit [31:0] addr;
    addr = bursts[0].addr + 32'(8 * bursts[0].seen);
    check(beat.strb == 8'hFF, $sformatf("WSTRB 0x%02h", beat.strb));
    // a burst that fails leaves memory as it was
    if (bursts[0].resp == 2'b00) begin
      for (int i = 0; i < 8; i++) memory[addr+32'(i)] = beat.data[8*i+:8];
    end
    bursts[0].seen++;
    check(beat.last == (bursts[0].seen == bursts[0].beats),
          $sformatf("WLAST %0d on beat %0d of %0d", beat.last, bursts[0].seen, bursts[0].beats));
    if (bursts[0].seen == bursts[0].beats) begin
      response_t r;
      r.resp = bursts[0].resp;
      r.due = cycle + 1 + longint'($urandom_range(response_delay_max));
      if (bursts[0].id < AXI_ID_W'(RINGS)) responses[int'(bursts[0].id)].push_back(r);
      void'(bursts.pop_front());
    end
  endfunction

  function automatic void memory_reset();
    bursts.delete();
    early.delete();
    for (int r = 0; r < RINGS; r++) begin
      responses[r].delete();
      outstanding[r] = 0;
    end
    stall_left = 0;
  endfunction

  // handshakes of the cycle, taken before the clock edge that completes them
  initial forever begin
    @(negedge clk);
    if (!rst_n) begin
      check(awvalid === 1'b0 && wvalid === 1'b0 && bready === 1'b0,
            "AXI valid or BREADY high in reset");
    end else begin
      beat_t beat;
      if (awvalid && awready) take_address();
      while (bursts.size() != 0 && early.size() != 0) take_beat(early.pop_front());
      if (wvalid && wready) begin
        beat = '{data: wdata, strb: wstrb, last: wlast};
        if (bursts.size() == 0) early.push_back(beat);
        else take_beat(beat);
      end
      if (bvalid && bready) begin
        if (bresp != 2'b00) ring_failed[int'(bid)] = 1'b1;
        void'(responses[int'(bid)].pop_front());
        outstanding[int'(bid)]--;
      end
    end
  end

  // A ring stopped by an error response gets no new address until a ring change restarts it.
  // The count is of error responses that met a ring with a burst otherwise ready for the grant.
  bit          steer_errors;
  bit          error_stopped[RINGS];
  bit          address_open;
  int unsigned error_with_burst_ready[RINGS];

  // Bursts from the first cycle of their address to their response. The first error response
  // of a ring stops it, and LOST takes the records of every burst still in this list then, which
  // lie from HEAD on without a gap.
  typedef struct {
    bit [31:0] addr;
    int        records;
  } issued_t;

  issued_t     issued[RINGS][$];
  int unsigned presented_count[RINGS];
  bit          stop_counted[RINGS];
  int          stop_step[RINGS];
  longint      stop_cycle[RINGS];
  int unsigned skip[RINGS];
  longint unsigned stop_lost[RINGS];

  function automatic void take_stop(int ring);
    int        step;
    bit [31:0] offset;
    int        size;
    step   = 0;
    size   = old_size[ring];
    offset = ring_regs[ring].head;
    for (int i = 0; i < issued[ring].size(); i++) begin
      check(issued[ring][i].addr == old_base[ring] + offset,
            $sformatf("ring %0d: burst %0d out at the stop starts at 0x%08h, 0x%08h expected", ring,
                      i, issued[ring][i].addr, old_base[ring] + offset));
      offset = (offset + 32'(issued[ring][i].records * RECORD_BYTES[ring])) % (32'd1 << size);
      step += issued[ring][i].records;
    end
    stop_counted[ring] = 1'b1;
    stop_step[ring]    = step;
    stop_cycle[ring]   = cycle;
    skip[ring] += step;
    stop_lost[ring] += longint'(step);
  endfunction

  function automatic bit burst_ready(int ring);
    if (ring == 0) begin
      return u_dma.address_free && u_dma.g_ring[0].u_ring.enable_q
          && !u_dma.g_ring[0].u_ring.change && !u_dma.g_ring[0].u_ring.stopped_q
          && !u_dma.g_ring[0].u_ring.settle_q && u_dma.g_ring[0].u_ring.pending_q < 4
          && u_dma.g_ring[0].u_ring.unclaimed_i != 0 && u_dma.g_ring[0].u_ring.room_q != 0;
    end
    return u_dma.address_free && u_dma.g_ring[1].u_ring.enable_q
        && !u_dma.g_ring[1].u_ring.change && !u_dma.g_ring[1].u_ring.stopped_q
        && !u_dma.g_ring[1].u_ring.settle_q && u_dma.g_ring[1].u_ring.pending_q < 4
        && u_dma.g_ring[1].u_ring.unclaimed_i != 0 && u_dma.g_ring[1].u_ring.room_q != 0;
  endfunction

  initial forever begin
    @(negedge clk);
    if (!rst_n) begin
      error_stopped = '{default: 1'b0};
      address_open  = 1'b0;
      stop_counted  = '{default: 1'b0};
      for (int r = 0; r < RINGS; r++) issued[r].delete();
    end else begin
      if (awvalid && !address_open && awid < AXI_ID_W'(RINGS)) begin
        check(!error_stopped[int'(awid)],
              $sformatf("ring %0d: burst at 0x%08h after its error response", awid, awaddr));
        presented_count[int'(awid)]++;
        issued[int'(awid)].push_back('{
            addr: awaddr,
            records: (int'(awlen) + 1) * 8 / RECORD_BYTES[int'(awid)]
        });
      end
      address_open = awvalid && !awready;
      if (bvalid && bready && bid < AXI_ID_W'(RINGS)) begin
        if (bresp != 2'b00) begin
          error_stopped[int'(bid)] = 1'b1;
          if (burst_ready(int'(bid))) error_with_burst_ready[int'(bid)]++;
          if (!stop_counted[int'(bid)]) take_stop(int'(bid));
        end
        check(issued[int'(bid)].size() != 0,
              $sformatf("ring %0d: response without a burst", bid));
        if (issued[int'(bid)].size() != 0) void'(issued[int'(bid)].pop_front());
      end
    end
  end

  // cycles in which a beat waits in the skid register behind a stalled W register
  int unsigned skid_cycles;

  initial forever begin
    @(negedge clk);
    if (rst_n && u_dma.skid_valid_q === 1'b1) skid_cycles++;
  end

  // ready and response outputs for the next cycle
  bit first_after_reset;

  initial forever begin
    @(posedge clk);
    #1;
    if (!rst_n) begin
      awready = 1'b0;
      wready  = 1'b0;
      bvalid  = 1'b0;
    end else if (first_after_reset) begin
      awready = 1'b1;
      wready  = 1'b1;
      bvalid  = 1'b0;
    end else begin
      if (stall_left == 0 && $urandom_range(999_999) < stall_per_million) begin
        stall_left = $urandom_range(STALL_MAX, STALL_MAX / 2);
        stalls_seen++;
      end
      if (stall_left != 0) begin
        stall_left--;
        awready = 1'b0;
        wready  = 1'b0;
      end else begin
        awready = $urandom_range(99) < aw_chance;
        if (aw_budget >= 0) awready = aw_budget > 0;
        wready  = $urandom_range(99) < w_chance;
      end
      // a shown response stays until taken, and each ID answers in order
      if (!(bvalid && !bready)) begin
        int pick;
        pick = -1;
        for (int r = 0; r < RINGS; r++) begin
          // A steered error response waits, up to STEER_WAIT cycles, for a cycle in which the
          // ring has a burst ready for the grant.
          if (responses[r].size() != 0 && responses[r][0].due <= cycle && stall_left == 0
              && !hold_responses[r]
              && !(steer_errors && responses[r][0].resp != 2'b00 && !burst_ready(r)
                   && cycle < responses[r][0].due + longint'(STEER_WAIT))
              && (pick < 0 || $urandom_range(1) != 0)) begin
            pick = r;
          end
        end
        bvalid = pick >= 0;
        if (pick >= 0) begin
          bid   = AXI_ID_W'(pick);
          bresp = responses[pick][0].resp;
        end
      end
    end
  end

  // records sent and the host

  bit [RESULT_W-1:0] expected[RINGS][$];
  int unsigned       sent[RINGS];
  int unsigned       read_count[RINGS];
  int unsigned       overflow_records[RINGS];
  longint unsigned   lost_since_reset[RINGS];
  longint unsigned   overflow_lost[RINGS];
  longint unsigned   longest_overflow[RINGS];
  int unsigned       error_skipped[RINGS];
  int                stream_chance_ppm;
  int                result_chance_ppm;
  int                result_burst;
  int                stream_burst;
  bit                traffic;
  bit                host_paused;
  int                tail_chance;
  int unsigned       read_offset[RINGS];
  int                quiet[RINGS];
  int unsigned       err_pulses;
  int unsigned       wm_pulses[RINGS];
  int unsigned       ovf_pulses[RINGS];
  bit [31:0]         watermark[RINGS];

  function automatic bit [RESULT_W-1:0] read_record(bit ring, bit [31:0] base, int unsigned offset);
    bit [RESULT_W-1:0] bits;
    bits = '0;
    for (int i = 0; i < RECORD_BYTES[ring]; i++) begin
      bit [31:0] addr;
      addr = base + offset + 32'(i);
      if (memory.exists(addr)) bits[8*i+:8] = memory[addr];
      else bits[8*i+:8] = 8'hXX;
    end
    return bits;
  endfunction

  function automatic bit is_overflow(bit ring, bit [1:0] stream_kind, bit [3:0] result_kind);
    if (ring == 1'b0) return stream_kind == 2'd3;
    return result_kind == 4'h3;
  endfunction

  // An overflow record stands for a run of lost records; check it against the last of them.
  function automatic void take_overflow(bit ring, bit [RESULT_W-1:0] bits);
    longint unsigned   count;
    bit [RESULT_W-1:0] want;
    count = ring == 1'b0 ? longint'(bits[111:64]) : longint'(bits[10*32+:64]);
    overflow_records[ring]++;
    overflow_lost[ring] += count;
    if (count > longest_overflow[ring]) longest_overflow[ring] = count;
    lost_since_reset[ring] += count;
    check(count >= 1 && count <= longint'(expected[ring].size()),
          $sformatf("ring %0d: overflow record of %0d with %0d records outstanding", ring, count,
                    expected[ring].size()));
    if (count < 1 || count > longint'(expected[ring].size())) return;
    want = '0;
    if (ring == 1'b0) begin
      want[63:0]    = expected[ring][count-1][63:0];
      want[111:64]  = count[47:0];
      want[113:112] = 2'd3;
      want[115:114] = expected[ring][count-1][115:114];
      want[127:120] = expected[ring][count-1][127:120];
    end else begin
      want[3:0]       = 4'h3;
      want[5:4]       = expected[ring][count-1][5:4];
      want[63:32]     = expected[ring][count-1][63:32];
      want[10*32+:64] = count;
    end
    check(bits == want, $sformatf("ring %0d: overflow record %h, expected %h", ring, bits, want));
    for (longint unsigned i = 0; i < count; i++) void'(expected[ring].pop_front());
  endfunction

  function automatic void take_record(bit ring, bit [RESULT_W-1:0] bits);
    read_count[ring]++;
    if (is_overflow(ring, bits[113:112], bits[3:0])) begin
      take_overflow(ring, bits);
      return;
    end
    check(expected[ring].size() != 0, $sformatf("ring %0d: record with none outstanding", ring));
    if (expected[ring].size() != 0) begin
      bit [RESULT_W-1:0] want;
      want = expected[ring].pop_front();
      check(bits == want, $sformatf("ring %0d record %0d: read %h, sent %h", ring,
                                    read_count[ring], bits, want));
    end
  endfunction

  // read a ring from the host's offset up to a given head
  function automatic void read_up_to(bit ring, bit [31:0] base, int size, bit [31:0] head);
    int guard;
    guard = 0;
    while (read_offset[ring] != head && guard < 70000) begin
      take_record(ring, read_record(ring, base, read_offset[ring]));
      read_offset[ring] = (read_offset[ring] + RECORD_BYTES[ring]) % (1 << size);
      guard++;
    end
  endfunction

  // stimulus, host and pulse checks, one step per cycle
  initial forever begin
    @(posedge clk);
    #2;
    cycle++;
    if (rst_n) begin
      // new records
      stream_valid = (traffic && $urandom_range(999_999) < stream_chance_ppm) || stream_burst != 0;
      if (stream_burst != 0) stream_burst--;
      stream_rec   = kt_srec_t'({$urandom, $urandom, $urandom, $urandom});
      stream_rec.kind = kt_srec_type_e'($urandom_range(2));
      if (stream_valid && global_cfg.dma_ctrl[0]) begin
        expected[0].push_back(RESULT_W'(stream_rec));
        sent[0]++;
      end
      result_valid = (traffic && $urandom_range(999_999) < result_chance_ppm) || result_burst != 0;
      if (result_burst != 0) result_burst--;
      result = kt_result_t'({16{$urandom}});
      result.header.kind = kt_result_type_e'($urandom_range(2, 1));
      if (result_valid && global_cfg.dma_ctrl[1]) begin
        expected[1].push_back(RESULT_W'(result));
        sent[1]++;
      end

      // host
      for (int r = 0; r < RINGS; r++) begin
        if (changing[r]) begin
          // The ring is loaded once its last burst is answered; then the old ring ends at
          // OLD_HEAD and the new one starts at 0.
          if (outstanding[r] == 0 && !(awvalid && awid == AXI_ID_W'(r))) quiet[r]++;
          else quiet[r] = 0;
          if (quiet[r] >= QUIET_CYCLES || new_ring_seen[r]) begin
            read_up_to(1'(r), old_base[r], old_size[r], ring_regs[r].old_head);
            read_offset[r] = 0;
            // the records of the bursts out at an error stop follow OLD_HEAD, counted in LOST
            check(int'(skip[r]) <= expected[r].size(),
                  $sformatf("ring %0d: %0d records to skip, %0d outstanding", r, skip[r],
                            expected[r].size()));
            for (int unsigned i = 0; i < skip[r] && expected[r].size() != 0; i++) begin
              void'(expected[r].pop_front());
            end
            error_skipped[r] += skip[r];
            skip[r] = 0;
            stop_counted[r] = 1'b0;
            // a ring switched off discards what its FIFO held
            if (!global_cfg.dma_ctrl[r]) expected[r].delete();
            old_base[r] = ring_base[r];
            old_size[r] = ring_size[r];
            changing[r] = 1'b0;
          end
        end else if (!host_paused) begin
          read_up_to(1'(r), ring_base[r], ring_size[r], ring_regs[r].head);
          if ($urandom_range(99) < tail_chance) ring_tail[r] = read_offset[r];
        end
      end
    end else begin
      stream_valid = 1'b0;
      result_valid = 1'b0;
    end
  end

  // status pulses against the registers
  bit [31:0] head_before[RINGS];
  bit [31:0] lost_before[RINGS];
  bit        failed_before[RINGS];

  initial forever begin
    @(negedge clk);
    if (rst_n) begin
      err_pulses += int'(dma_err);
      for (int r = 0; r < RINGS; r++) begin
        bit [31:0] fill;
        bit        moved;
        fill = (ring_regs[r].head - ring_tail[r]) & ((32'd1 << old_size[r]) - 1);
        moved = ring_regs[r].head != head_before[r] && !changing[r];
        if (ring_wm[r] && !changing[r]) begin
          wm_pulses[r]++;
          check(ring_regs[r].head != head_before[r] && fill >= watermark[r],
                $sformatf("ring %0d: watermark pulse at fill %0d", r, fill)); 
        end else if (moved) begin
          check(fill < watermark[r], $sformatf("ring %0d: no watermark pulse at fill %0d", r,
                                                fill));
        end
        if (failed_before[r] && !changing[r]) begin
          check(ring_regs[r].head == head_before[r],
                $sformatf("ring %0d: head moved after an error response", r));
        end
        if (ring_ovf[r]) ovf_pulses[r]++;
        begin
          int step;
          step = stop_counted[r] && stop_cycle[r] == cycle - 2 ? stop_step[r] : 0;
          check(ring_regs[r].lost == lost_before[r] + 32'(ring_ovf[r]) + 32'(step),
                $sformatf("ring %0d: LOST %0d after %0d, with an OVF pulse %0d and a stop of %0d",
                          r, ring_regs[r].lost, lost_before[r], ring_ovf[r], step));
        end
        head_before[r] = ring_regs[r].head;
        failed_before[r] = ring_failed[r];
        lost_before[r] = ring_regs[r].lost;
      end
    end
  end

  // directed cases with AWREADY held low

  // one record into a ring, in the next cycle
  task automatic send_one(int ring);
    if (ring == 0) stream_burst = 1;
    else result_burst = 1;
    @(posedge clk);
    #3;
  endtask

  task automatic wait_presented(int ring, int unsigned count, string what);
    int guard;
    guard = 0;
    while (presented_count[ring] < count && guard < 400) begin
      @(posedge clk);
      guard++;
    end
    check(presented_count[ring] >= count, $sformatf("ring %0d: %s", ring, what));
  endtask

  // Bursts of one record each: `accepted` of them are taken at once, the first gets `resp`, and
  // the next one's address waits for AWREADY across that response and for 60 cycles more. It must
  // then still be taken, write its data and get its response, while HEAD stays at the failed
  // burst and LOST takes all of them.
  task automatic error_behind_address(int ring, int accepted, bit [1:0] resp, bit second_fails);
    int unsigned mark;
    int unsigned err_mark;
    bit [31:0]   head_mark;
    bit [31:0]   lost_mark;
    bit [31:0]   waiting_addr;
    longint      response_cycle;
    int          guard;

    drain();
    aw_chance = 100;
    w_chance = 100;
    response_delay_max = 0;
    hold_responses[ring] = 1'b1;
    fail_resp[ring] = resp;
    fail_countdown[ring] = 1;
    aw_budget = accepted;
    mark = presented_count[ring];
    for (int i = 0; i <= accepted; i++) begin
      send_one(ring);
      wait_presented(ring, mark + i + 1, $sformatf("burst %0d of the error case never came", i));
    end
    guard = 0;
    while (responses[ring].size() < accepted && guard < 400) begin
      @(posedge clk);
      guard++;
    end
    @(negedge clk);
    check(responses[ring].size() == accepted && outstanding[ring] == accepted,
          $sformatf("ring %0d: %0d bursts taken, %0d expected", ring, outstanding[ring], accepted));
    check(awvalid && awid == AXI_ID_W'(ring) && !awready,
          $sformatf("ring %0d: no address waiting for AWREADY", ring));
    waiting_addr = awaddr;
    head_mark = ring_regs[ring].head;
    lost_mark = ring_regs[ring].lost;
    err_mark = err_pulses;

    // the error response, then the address still waits
    hold_responses[ring] = 1'b0;
    guard = 0;
    while (!stop_counted[ring] && guard < 400) begin
      @(negedge clk);
      guard++;
    end
    check(stop_counted[ring], $sformatf("ring %0d: error response never came", ring));
    response_cycle = stop_cycle[ring];
    repeat (60) begin
      @(negedge clk);
      check(awvalid && awid == AXI_ID_W'(ring) && awaddr == waiting_addr,
            $sformatf("ring %0d: address 0x%08h withdrawn after the error response", ring,
                      waiting_addr));
    end
    if (second_fails) fail_countdown[ring] = 1;
    aw_budget = -1;
    repeat (300) @(posedge clk);
    @(negedge clk);

    check(accepted_cycle[ring] > response_cycle,
          $sformatf("ring %0d: waiting address taken in %0d, error response in %0d", ring,
                    accepted_cycle[ring], response_cycle));
    check(issued[ring].size() == 0 && outstanding[ring] == 0 && responses[ring].size() == 0,
          $sformatf("ring %0d: %0d bursts left without a response", ring, issued[ring].size()));
    check(stop_step[ring] == accepted + 1,
          $sformatf("ring %0d: %0d records out at the stop, %0d expected", ring, stop_step[ring],
                    accepted + 1));
    check(ring_regs[ring].lost == lost_mark + 32'(accepted + 1),
          $sformatf("ring %0d: LOST %0d after the stop, %0d before, %0d records out", ring,
                    ring_regs[ring].lost, lost_mark, accepted + 1));
    check(ring_regs[ring].head == head_mark,
          $sformatf("ring %0d: HEAD 0x%08h, 0x%08h at the stop", ring, ring_regs[ring].head,
                    head_mark));
    check(waiting_addr == old_base[ring] + ((head_mark + 32'(accepted * RECORD_BYTES[ring]))
                                            % (32'd1 << old_size[ring])),
          $sformatf("ring %0d: waiting burst at 0x%08h, not the last record of the stop", ring,
                    waiting_addr));
    check(err_pulses == err_mark + 1 + int'(second_fails),
          $sformatf("ring %0d: %0d DMA_ERR pulses", ring, err_pulses - err_mark));

    // restart, then records reach the new ring from offset 0
    configure(ring, (ring == 0 ? 32'h1500_0000 : 32'h2500_0000) + 32'(accepted) * 32'h0001_0000,
              12, 1'b1);
    wait_settled();
    check(ring_regs[ring].old_head == head_mark,
          $sformatf("ring %0d: OLD_HEAD 0x%08h, HEAD was 0x%08h", ring, ring_regs[ring].old_head,
                    head_mark));
    for (int i = 0; i < 3; i++) send_one(ring);
    repeat (300) @(posedge clk);
    check(ring_regs[ring].head == 32'(3 * RECORD_BYTES[ring]),
          $sformatf("ring %0d: HEAD 0x%08h in the new ring", ring, ring_regs[ring].head));
    aw_chance = 50;
    w_chance = 25;
    response_delay_max = 20;
  endtask

  // A burst's address waits for AWREADY while a commit changes its ring, either from before the
  // change or rising in the first cycle of the new settings. The old ring must stay loaded for
  // as long as the address waits, the burst then goes to the old ring, and OLD_HEAD takes its
  // end.
  task automatic change_behind_address(int ring, bit rise_with_change, bit [31:0] base);
    int unsigned mark;
    bit [31:0]   head_mark;
    bit [31:0]   old_head_mark;
    bit [31:0]   waiting_addr;
    bit [31:0]   region;
    int          region_size;
    int          guard;

    drain();
    aw_chance = 100;
    w_chance = 100;
    response_delay_max = 0;
    head_mark = ring_regs[ring].head;
    old_head_mark = ring_regs[ring].old_head;
    region = old_base[ring];
    region_size = old_size[ring];
    aw_budget = 0;
    mark = presented_count[ring];
    send_one(ring);
    if (rise_with_change) begin
      guard = 0;
      @(negedge clk);
      while (!u_dma.grant[ring] && guard < 400) begin
        @(negedge clk);
        guard++;
      end
      check(u_dma.grant[ring], $sformatf("ring %0d: no grant for the change case", ring));
      configure(ring, base, 12, 1'b1);
      @(negedge clk);
      check(awvalid && awid == AXI_ID_W'(ring) && presented_count[ring] == mark + 1,
            $sformatf("ring %0d: address not rising with the new settings", ring));
    end else begin
      wait_presented(ring, mark + 1, "no address for the change case");
      configure(ring, base, 12, 1'b1);
      @(negedge clk);
    end
    waiting_addr = awaddr;
    check(waiting_addr == region + head_mark,
          $sformatf("ring %0d: waiting address 0x%08h, 0x%08h expected", ring, waiting_addr,
                    region + head_mark));
    repeat (300) begin
      @(negedge clk);
      check(awvalid && awaddr == waiting_addr && ring_regs[ring].head == head_mark
            && ring_regs[ring].old_head == old_head_mark,
            $sformatf("ring %0d: loaded while its address 0x%08h waits (HEAD 0x%08h OLD_HEAD 0x%08h)",
                      ring, waiting_addr, ring_regs[ring].head, ring_regs[ring].old_head));
    end
    aw_budget = -1;
    wait_settled();
    check(ring_regs[ring].old_head == (head_mark + 32'(RECORD_BYTES[ring]))
                                      % (32'd1 << region_size),
          $sformatf("ring %0d: OLD_HEAD 0x%08h after the waiting burst, 0x%08h expected", ring,
                    ring_regs[ring].old_head, head_mark + 32'(RECORD_BYTES[ring])));
    for (int i = 0; i < 2; i++) send_one(ring);
    repeat (300) @(posedge clk);
    check(ring_regs[ring].head == 32'(2 * RECORD_BYTES[ring]),
          $sformatf("ring %0d: HEAD 0x%08h in the new ring", ring, ring_regs[ring].head));
    aw_chance = 50;
    w_chance = 25;
    response_delay_max = 20;
  endtask

  // scenarios

  task automatic configure(int ring, bit [31:0] base, int size, bit enable);
    // A commit that changes a ring also clears its tail in the register bank. The settings change
    // just after a clock edge, as they do from the register bank's flops, and before the records
    // of that cycle are sent.
    @(posedge clk);
    #1;
    old_base[ring] = ring_base[ring];
    old_size[ring] = ring_size[ring];
    ring_base[ring] = base;
    ring_size[ring] = size;
    if (ring == 0) begin
      global_cfg.stream_base = base;
      global_cfg.stream_size = 5'(size);
    end else begin
      global_cfg.result_base = base;
      global_cfg.result_size = 5'(size);
    end
    global_cfg.dma_ctrl[ring] = enable;
    ring_tail[ring] = '0;
    error_stopped[ring] = 1'b0;
    changing[ring] = 1'b1;
    quiet[ring] = 0;
    new_ring_seen[ring] = 1'b0;
    ring_failed[ring] = 1'b0;
  endtask

  task automatic wait_settled();
    int guard;
    guard = 0;
    while ((changing[0] || changing[1]) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    check(!changing[0] && !changing[1], "ring change never completed");
  endtask

  task automatic drain();
    traffic = 1'b0;
    host_paused = 1'b0;
    repeat (6000) @(posedge clk);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    memory_reset();
    repeat (4) @(posedge clk);
    #3;
    rst_n = 1'b1;
    first_after_reset = 1'b1;
    for (int r = 0; r < RINGS; r++) begin
      expected[r].delete();
      read_offset[r] = 0;
      head_before[r] = 0;
      lost_before[r] = 0;
      lost_since_reset[r] = 0;
      stop_lost[r] = 0;
      skip[r] = 0;
    end
    @(negedge clk);
    check(!awvalid && !wvalid, "AXI valid in the first cycle after reset");
    @(posedge clk);
    #1;
    first_after_reset = 1'b0;
  endtask

  initial begin
    int unsigned seed;
    int unsigned lost_mark;
    int unsigned reads_mark;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    traffic = 1'b0;
    host_paused = 1'b0;
    tail_chance = 30;
    aw_chance = 50;
    aw_budget = -1;
    w_chance = 25;
    stall_per_million = 0;
    response_delay_max = 20;
    stream_valid = 1'b0;
    result_valid = 1'b0;
    result_burst = 0;
    stream_burst = 0;
    stream_rec = '0;
    result = '0;
    ring_tail = '0;
    global_cfg = '0;
    global_cfg.stream_size = 5'd12;
    global_cfg.result_size = 5'd12;
    for (int r = 0; r < RINGS; r++) begin
      ring_base[r] = 0;
      ring_size[r] = 12;
      old_base[r] = 0;
      old_size[r] = 12;
      fail_countdown[r] = 0;
      watermark[r] = 32'd1024;
    end
    global_cfg.stream_wm = watermark[0];
    global_cfg.result_wm = watermark[1];
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    apply_reset();
    check(ring_regs == '0, "ring registers after reset");

    // both rings on, moderate traffic, random backpressure
    configure(0, 32'h1000_0000, 12, 1'b1);
    configure(1, 32'h2000_0000, 13, 1'b1);
    wait_settled();
    stream_chance_ppm = 50_000;
    result_chance_ppm = 10_000;
    traffic = 1'b1;
    repeat (20000) @(posedge clk);

    // ten results in consecutive cycles fit the result FIFO's input stage
    drain();
    lost_mark = ring_regs[1].lost;
    result_burst = 10;
    repeat (2000) @(posedge clk);
    check(ring_regs[1].lost == lost_mark,
          $sformatf("%0d of a burst of ten results lost", ring_regs[1].lost - lost_mark));

    // the streaming budget: four channels at 1 MS/s and results at the arithmetic budget, memory
    // taking one beat in four with stalls up to 5 us, and no record may be lost
    drain();
    configure(0, 32'h1001_0000, 16, 1'b1);
    configure(1, 32'h2001_0000, 14, 1'b1);
    wait_settled();
    lost_mark = ring_regs[0].lost + ring_regs[1].lost;
    stall_per_million = 150;
    stream_chance_ppm = 4 * 1_000_000 / 96;
    result_chance_ppm = 8 * 1_000_000 / 960;
    traffic = 1'b1;
    repeat (150000) @(posedge clk);
    drain();
    check(ring_regs[0].lost + ring_regs[1].lost == lost_mark,
          $sformatf("records lost at the streaming budget: LOST %0d and %0d, before %0d in all",
                    ring_regs[0].lost, ring_regs[1].lost, lost_mark));
    check(stalls_seen >= 5, $sformatf("only %0d memory stalls", stalls_seen));
    stall_per_million = 0;

    // ring full: the host stops reading, so the ring and then the FIFO fill, and records are
    // lost; then it reads again, with tail writes racing the head
    configure(0, 32'h1002_0000, 12, 1'b1);
    configure(1, 32'h2002_0000, 12, 1'b1);
    wait_settled();
    stream_chance_ppm = 300_000;
    result_chance_ppm = 60_000;
    traffic = 1'b1;
    host_paused = 1'b1;
    repeat (4000) @(posedge clk);
    check(ring_regs[0].lost != 0 && ring_regs[1].lost != 0, "no loss with the rings full");
    host_paused = 1'b0;
    tail_chance = 100;
    repeat (6000) @(posedge clk);
    tail_chance = 30;
    drain();
    check(overflow_records[0] != 0 && overflow_records[1] != 0, "no overflow record read");

    // A run of more than 2^16 lost records carries between the 16-bit chunks of the loss count.
    stream_chance_ppm = 1_000_000;
    result_chance_ppm = 0;
    traffic = 1'b1;
    host_paused = 1'b1;
    repeat (70_000) @(posedge clk);
    drain();
    check(longest_overflow[0] > 64'd65_536,
          $sformatf("longest stream overflow record %0d, not past 2^16", longest_overflow[0]));

    // error responses: the stream ring stops with its head where it was, the result ring goes on
    traffic = 1'b1;
    stream_chance_ppm = 100_000;
    result_chance_ppm = 20_000;
    fail_resp[0] = 2'b10;
    fail_countdown[0] = 10;
    repeat (3000) @(posedge clk);
    check(failures_sent[0] == 1, "no stream burst failed");
    check(err_pulses != 0, "no DMA_ERR pulse");
    reads_mark = read_count[1];
    repeat (3000) @(posedge clk);
    check(read_count[1] > reads_mark, "result ring stopped with the stream ring");
    configure(0, 32'h1003_0000, 12, 1'b1);
    wait_settled();
    fail_resp[1] = 2'b11;
    fail_countdown[1] = 5;
    repeat (3000) @(posedge clk);
    check(failures_sent[1] == 1, "no result burst failed");
    configure(1, 32'h2003_0000, 12, 1'b1);
    wait_settled();
    repeat (2000) @(posedge clk);

    // Error responses one or two cycles after the last beat while the stream ring has records
    // waiting and the address channel is free: the response cycle must not grant a burst. The
    // FIFOs start empty, so that the stream ring has fewer than four bursts out when the failing
    // one is answered.
    drain();
    traffic = 1'b1;
    aw_chance = 30;
    w_chance = 100;
    response_delay_max = 1;
    stream_chance_ppm = 60_000;
    result_chance_ppm = 0;
    tail_chance = 100;
    steer_errors = 1'b1;
    for (int i = 0; i < 16; i++) begin
      int guard;
      fail_resp[0] = i % 2 == 0 ? 2'b10 : 2'b11;
      fail_countdown[0] = $urandom_range(12, 3);
      guard = 0;
      while (fail_countdown[0] != 0 && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      repeat (400) @(posedge clk);
      configure(0, 32'h1004_0000 + 32'(i % 4) * 32'h0001_0000, 14, 1'b1);
      wait_settled();
    end
    steer_errors = 1'b0;
    check(failures_sent[0] == 17, $sformatf("%0d stream bursts failed, not 17", failures_sent[0]));
    $display("tb_kt_dma: %0d stream error responses met a burst ready for the grant",
             error_with_burst_ready[0]);
    check(error_with_burst_ready[0] >= 4,
          $sformatf("only %0d error responses met a stream burst ready for the grant",
                    error_with_burst_ready[0]));
    aw_chance = 50;
    w_chance = 25;
    response_delay_max = 20;
    tail_chance = 30;
    stream_chance_ppm = 100_000;
    result_chance_ppm = 20_000;
    repeat (2000) @(posedge clk);

    // ring changes with bursts in flight and slow responses
    response_delay_max = 200;
    w_chance = 50;
    for (int i = 0; i < 6; i++) begin
      int guard;
      repeat ($urandom_range(3000, 500)) @(posedge clk);
      guard = 0;
      while (outstanding[i%2] == 0 && guard < 10000) begin
        @(posedge clk);
        guard++;
      end
      check(outstanding[i%2] != 0, $sformatf("ring %0d: no burst in flight for the change", i % 2));
      configure(i % 2, (i % 2 == 0 ? 32'h1100_0000 : 32'h2100_0000) + 32'(i) * 32'h0010_0000,
                12 + i, 1'b1);
      wait_settled();
    end
    response_delay_max = 20;
    w_chance = 25;

    // an address waiting for AWREADY across an error response and across a ring change
    error_behind_address(0, 1, 2'b10, 1'b0);
    error_behind_address(0, 3, 2'b11, 1'b1);
    error_behind_address(1, 1, 2'b11, 1'b0);
    error_behind_address(1, 2, 2'b10, 1'b1);
    change_behind_address(0, 1'b0, 32'h1600_0000);
    change_behind_address(0, 1'b1, 32'h1700_0000);
    change_behind_address(1, 1'b0, 32'h2600_0000);
    change_behind_address(1, 1'b1, 32'h2700_0000);
    traffic = 1'b1;

    // a ring switched off and on again
    configure(1, 32'h2200_0000, 12, 1'b0);
    wait_settled();
    repeat (1000) @(posedge clk);
    configure(1, 32'h2300_0000, 12, 1'b1);
    wait_settled();
    repeat (2000) @(posedge clk);

    // reset in mid-burst, memory reset with the block, then traffic from the first cycle after
    repeat (200) @(posedge clk);
    begin
      int guard;
      guard = 0;
      while (outstanding[0] + outstanding[1] == 0 && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      check(outstanding[0] + outstanding[1] != 0, "no burst in flight for the reset");
    end
    #4;
    apply_reset();
    check(ring_regs == '0, "ring registers after a reset in traffic");
    global_cfg.dma_ctrl = '0;
    configure(0, 32'h1400_0000, 12, 1'b1);
    configure(1, 32'h2400_0000, 12, 1'b1);
    wait_settled();
    repeat (5000) @(posedge clk);
    drain();

    check(err_pulses == failures_sent[0] + failures_sent[1],
          $sformatf("%0d DMA_ERR pulses for %0d error responses", err_pulses,
                    failures_sent[0] + failures_sent[1]));

    // everything sent is read or accounted for
    for (int r = 0; r < RINGS; r++) begin
      check(expected[r].size() == 0, $sformatf("ring %0d: %0d records never arrived", r,
                                                expected[r].size()));
      check(skip[r] == 0, $sformatf("ring %0d: %0d records of a stop never skipped", r, skip[r]));
      check(wm_pulses[r] != 0, $sformatf("ring %0d: no watermark pulse", r));
      check(longint'(ring_regs[r].lost) == lost_since_reset[r] + stop_lost[r],
            $sformatf("ring %0d: LOST %0d, overflow records count %0d and stops %0d", r,
                      ring_regs[r].lost, lost_since_reset[r], stop_lost[r]));
    end
    $display("tb_kt_dma: stream %0d sent %0d read, %0d overflow records for %0d lost",
             sent[0], read_count[0], overflow_records[0], overflow_lost[0]);
    $display("tb_kt_dma: result %0d sent %0d read, %0d overflow records for %0d lost",
             sent[1], read_count[1], overflow_records[1], overflow_lost[1]);
    $display("tb_kt_dma: %0d and %0d bursts, %0d stalls, %0d errors skipped %0d and %0d",
             bursts_seen[0], bursts_seen[1], stalls_seen, err_pulses, error_skipped[0],
             error_skipped[1]);
    $display("tb_kt_dma: %0d cycles with a beat in the W skid register", skid_cycles);
    check(skid_cycles != 0, "the W skid register never held a beat");
    $display("RESULT kt_dma checks=%0d errors=%0d", checks, errors);
    $finish;
  end

endmodule
