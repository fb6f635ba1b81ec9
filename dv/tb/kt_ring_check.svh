// Software side of both rings: reads records up to the head, checks them and writes the tail

localparam int SREC_BYTES = 16;
localparam int RESULT_BYTES = 64;

class kt_ring_state;
  int        ring;
  bit        enabled;
  bit [31:0] base;
  bit [31:0] size;
  bit [31:0] watermark;
  bit [31:0] tail;
  bit [31:0] head;
  bit [31:0] read_to;
  bit [31:0] lost;
  int unsigned record_bytes;
  longint unsigned records;
  longint unsigned overflow_records;
  longint unsigned overflow_lost;
  int unsigned fill_max;

  // head read right after the watermark bit was cleared
  bit [31:0] head_after_clear;
  bit        clear_valid;

  function new(int ring);
    this.ring = ring;
    record_bytes = ring == 0 ? SREC_BYTES : RESULT_BYTES;
  endfunction

  function bit [31:0] fill_of(bit [31:0] at_head);
    return (at_head - tail) & (size - 1);
  endfunction
endclass

class kt_ring_check;

  kt_env          env;
  kt_ring_state   rings[2];

  // software polls the heads this often, and may hold the tail back
  int unsigned    poll_cycles = 400;
  bit             hold_tail[2];
  bit             running;
  bit             busy;
  int unsigned    result_index[NUM_CH];
  int unsigned    stats_records;
  int unsigned    stats_index[NUM_CH];
  longint unsigned result_lost;
  longint unsigned result_skipped;
  longint unsigned result_skip_allowed;

  // gate results as the result ring held them, per channel
  kt_result_t     ring_results[NUM_CH][$];

  // stream records as the ring held them, kept on request
  bit             keep_stream;
  srec_t          stream_seen[$];

  function new(kt_env env);
    this.env = env;
    for (int r = 0; r < 2; r++) rings[r] = new(r);
  endfunction

  function bit [11:0] reg_of(int ring, bit [11:0] stream_offset);
    return stream_offset + (ring == 0 ? 12'h000 : 12'h010);
  endfunction

  // the ring settings as the test commits them; head and tail start at 0
  function void configure(int ring, bit [31:0] base, int unsigned log2_size, bit [31:0] watermark, bit enabled,
                          bit restart = 1'b0);
    rings[ring].base = base;
    rings[ring].size = 32'd1 << log2_size;
    rings[ring].watermark = watermark;
    rings[ring].enabled = enabled;
    rings[ring].tail = 0;
    rings[ring].head = 0;
    rings[ring].read_to = 0;
    rings[ring].clear_valid = 1'b0;
    if (ring == 1 && !restart) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        result_index[ch] = env.model.channels[ch].results.size();
        stats_index[ch] = env.model.stats[ch].closed.size();
      end
    end
    env.memory.add_region(ring, base, rings[ring].size);
    env.memory.set_unread(ring, base, base);
  endfunction

  // a reset clears the heads, tails and counts of both rings
  function void after_reset();
    for (int r = 0; r < 2; r++) begin
      rings[r].tail = 0;
      rings[r].head = 0;
      rings[r].read_to = 0;
      rings[r].lost = 0;
      rings[r].enabled = 1'b0;
      rings[r].clear_valid = 1'b0;
      env.memory.set_unread(r, rings[r].base, rings[r].base);
    end
    for (int ch = 0; ch < NUM_CH; ch++) result_index[ch] = env.model.channels[ch].results.size();
  endfunction

  task start();
    running = 1'b1;
    fork
      forever begin
        env.wait_cycles(uint64_t'(poll_cycles));
        if (!running || env.sys.in_reset) continue;
        service_all();
      end
    join_none
  endtask

  task service_all();
    if (busy) return;
    busy = 1'b1;
    for (int r = 0; r < 2; r++) if (rings[r].enabled) service(r);
    busy = 1'b0;
  endtask

  // records from the last one read up to `head`; a head moves only over bytes
  // whose write response was OKAY
  function void consume_to(int r, bit [31:0] head);
    kt_ring_state state = rings[r];
    bit [31:0] offset;
    offset = state.read_to;
    while (offset != head) begin
      bit [127:0] rec16;
      bit [511:0] rec64;
      bit [31:0] addr = state.base + offset;
      env.check(env.memory.all_acked(addr, state.record_bytes),
                $sformatf("ring %0d head passed 0x%08h before an OKAY response for it", r, addr));
      if (r == 0) begin
        for (int b = 0; b < SREC_BYTES; b++) rec16[8*b +: 8] = env.memory.byte_at(addr + b);
        env.model.stream.check_record(rec16, state.records);
        if (keep_stream) stream_seen.push_back(srec_unpack(rec16));
        if (srec_unpack(rec16).kind == SREC_OVERFLOW) begin
          state.overflow_records++;
          state.overflow_lost += longint'(srec_unpack(rec16).count);
        end
      end else begin
        for (int b = 0; b < RESULT_BYTES; b++) rec64[8*b +: 8] = env.memory.byte_at(addr + b);
        check_result_record(rec64, state.records);
      end
      env.memory.consume(addr, state.record_bytes);
      state.records++;
      offset = (offset + state.record_bytes) & (state.size - 1);
    end
    state.read_to = head;
  endfunction

  // the last records of a ring that a commit replaced, up to its OLD_HEAD
  function void service_old(bit [31:0] old_head);
    consume_to(0, old_head);
    rings[0].head = old_head;
    rings[0].tail = old_head;
    rings[0].read_to = old_head;
  endfunction

  // one pass: head, the new records, lost count, watermark, then the tail
  task service(int r);
    kt_ring_state state = rings[r];
    bit [31:0] head;
    bit [31:0] lost;
    bit [31:0] status;
    bit [31:0] fill;
    bit err;
    int unsigned reset_before = env.sys.reset_count;

    env.read_reg(reg_of(r, REG_STREAM_HEAD), head, err);
    if (err || env.sys.reset_count != reset_before) return;
    env.check(head % state.record_bytes == 0 && head < state.size,
              $sformatf("ring %0d head 0x%08h: a whole record inside a ring of %0d bytes", r, head, state.size));
    fill = state.fill_of(head);
    env.check(fill <= state.size - state.record_bytes,
              $sformatf("ring %0d head 0x%08h reached the tail 0x%08h from behind", r, head, state.tail));
    env.check(fill >= state.fill_of(state.head),
              $sformatf("ring %0d head went back from 0x%08h to 0x%08h", r, state.head, head));
    if (fill > state.fill_max) state.fill_max = fill;

    consume_to(r, head);
    state.head = head;

    env.read_reg(reg_of(r, REG_STREAM_LOST), lost, err);
    if (!err) begin
      env.check(lost >= state.lost, $sformatf("ring %0d LOST fell from %0d to %0d", r, state.lost, lost));
      env.check(r != 0 || uint64_t'(lost) >= state.overflow_lost,
                $sformatf("stream LOST %0d, overflow records so far count %0d", lost, state.overflow_lost));
      state.lost = lost;
    end

    // HEAD moved since the watermark bit was cleared, and the move brought the
    // fill to the watermark, so the bit must be set
    if (state.clear_valid && head != state.head_after_clear && fill >= state.watermark) begin
      env.read_reg(REG_STATUS, status, err);
      if (!err) begin
        env.check(status[r == 0 ? ST_STREAM_WM : ST_RESULT_WM],
                  $sformatf("ring %0d fill %0d at watermark %0d without its STATUS bit", r, fill, state.watermark));
      end
    end

    if (!hold_tail[r] && head != state.tail) begin
      env.memory.set_unread(r, state.base + head, state.base + head);
      env.write_reg(reg_of(r, REG_STREAM_TAIL), head, err);
      env.check(!err, $sformatf("ring %0d TAIL write accepted", r));
      state.tail = head;
    end else begin
      env.memory.set_unread(r, state.base + state.tail, state.base + head);
    end

    env.write_reg(REG_STATUS, 32'd1 << (r == 0 ? ST_STREAM_WM : ST_RESULT_WM), err);
    env.read_reg(reg_of(r, REG_STREAM_HEAD), state.head_after_clear, err);
    state.clear_valid = !err && env.sys.reset_count == reset_before;
  endtask

  // A result ring record must be the channel's next result, word for word.
  // Results of different channels interleave in kt_fin's job order, which the
  // specification does not fix, so only each channel's own order is checked.
  function void check_result_record(bit [511:0] bits, longint unsigned ring_index);
    kt_result_t record = bits;
    int ch = int'(record.header.channel);
    kt_ref_result expected;
    bit [31:0] words[RESULT_WORDS];
    for (int w = 0; w < RESULT_WORDS; w++) words[w] = bits[32*w +: 32];
    if (words[0][3:0] == 4'd3) begin
      result_lost += {words[11], words[10]};
      env.check(words[0][31:6] == 0 && words[0][3:0] == 4'd3 && {words[9], words[8]} == 0
                && {words[15], words[14]} == 0 && {words[13], words[12]} == 0,
                $sformatf("result ring record %0d: overflow record words 0x%08h ..", ring_index, words[0]));
      return;
    end
    if (record.header.kind == RESULT_STATS) begin
      stats_records++;
      check_stats_record(record, ring_index);
      return;
    end
    ring_results[ch].push_back(record);
    if (result_index[ch] >= env.model.channels[ch].results.size()) begin
      env.fail($sformatf("result ring record %0d: channel %0d result that the model does not expect (%s)",
                         ring_index, ch, env.describe_result(record)));
      return;
    end
    // after an overflow record, a channel's next results may be among the lost ones
    while (result_lost + result_skip_allowed > result_skipped && result_index[ch] + 1 < env.model.channels[ch].results.size()
           && !same_result(env.model.channels[ch].results[result_index[ch]], words)) begin
      result_index[ch]++;
      result_skipped++;
    end
    expected = env.model.channels[ch].results[result_index[ch]++];
    for (int w = 0; w < RESULT_WORDS; w++) begin
      env.check(bits[32*w +: 32] == expected.words[w] || !expected.known[w],
                $sformatf("result ring record %0d word %0d: 0x%08h, expected 0x%08h (%s)", ring_index, w,
                          bits[32*w +: 32], expected.words[w], expected.describe()));
    end
  endfunction

  // a statistics record must be its channel's next closed block
  function void check_stats_record(kt_result_t record, longint unsigned ring_index);
    int ch = int'(record.header.channel);
    kt_ref_block block;
    string where;
    if (stats_index[ch] >= env.model.stats[ch].closed.size()) begin
      env.fail($sformatf("result ring record %0d: channel %0d statistics that the model does not expect", ring_index,
                         ch));
      return;
    end
    block = env.model.stats[ch].closed[stats_index[ch]++];
    where = $sformatf("result ring record %0d, %s", ring_index, block.describe());
    env.check(record.header.spare_low == 0 && record.header.spare_high == 0
              && record.header.flags == block.flags() && record.epoch == block.epoch
              && record.gate == block.first_gate && record.samples == block.gates && record.open_ts == block.open_ts,
              $sformatf("%s: header 0x%08h epoch %0d gate %0d k %0d open 0x%016h", where, record.header,
                        record.epoch, record.gate, record.samples, record.open_ts));
    if (block.no_data) begin
      env.check(record.value0 == 0 && record.value1 == 0 && record.deviation == 0 && record.delta_count == 0
                && record.delta_time == 0,
                $sformatf("%s: no-data record with mean 0x%016h, deviations 0x%016h 0x%016h, min %0d max %0d", where,
                          record.value0, record.value1, record.deviation, $signed(record.delta_count),
                          $signed(record.delta_time)));
    end else if (block.values_known) begin
      env.check(record.value0 == kt_ref_stats::mean_bits(block.values)
                && $signed(record.delta_count) == block.low && $signed(record.delta_time) == block.high,
                $sformatf("%s: mean 0x%016h min %0d max %0d", where, record.value0, $signed(record.delta_count),
                          $signed(record.delta_time)));
    end
  endfunction

  function bit same_result(kt_ref_result expected, bit [31:0] words[RESULT_WORDS]);
    for (int w = 0; w < RESULT_WORDS; w++) if (expected.known[w] && expected.words[w] != words[w]) return 1'b0;
    return 1'b1;
  endfunction

  // every stream record the model expects has been read
  task drain(int unsigned max_cycles, string what);
    longint unsigned start_cycle = env.sys.cycle;
    hold_tail = '{1'b0, 1'b0};
    while (env.model.stream.waiting() != 0 && env.sys.cycle - start_cycle < uint64_t'(max_cycles)) begin
      env.wait_cycles(uint64_t'(poll_cycles));
      service_all();
    end
    env.model.stream.check_drained(what);
    if (rings[1].enabled) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        env.check(result_index[ch] == env.model.channels[ch].results.size(),
                  $sformatf("%s: result ring holds %0d of channel %0d's %0d results", what, result_index[ch], ch,
                            env.model.channels[ch].results.size()));
      end
    end
  endtask

  function string summary();
    return $sformatf("%0d bursts, %0d beats; ring %0d (stream): %0d records, %0d overflow records for %0d lost, LOST %0d, highest fill %0d of %0d bytes; ring %0d (result): %0d records (%0d statistics), highest fill %0d of %0d bytes",
                     env.memory.burst_count, env.memory.beat_count, rings[0].ring, rings[0].records,
                     rings[0].overflow_records, rings[0].overflow_lost, rings[0].lost,
                     rings[0].fill_max, rings[0].size, rings[1].ring, rings[1].records, stats_records, rings[1].fill_max,
                     rings[1].size);
  endfunction

endclass
