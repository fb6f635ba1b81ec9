// Record stream in merge order, and the contents of both rings as software reads them

  localparam bit [1:0] SREC_STAMP = 2'd0;
  localparam bit [1:0] SREC_MARKER = 2'd1;
  localparam bit [1:0] SREC_STATUS = 2'd2;
  localparam bit [1:0] SREC_OVERFLOW = 2'd3;

  // stamp flags sit in header bits 7:4 in this order
  localparam int SFLAG_UNCAL = 0;
  localparam int SFLAG_CLAMP = 1;
  localparam int SFLAG_BOUNDARY = 2;
  localparam int SFLAG_SPACING = 3;
  localparam int SFLAG_EMPTY = 0;
  localparam int SFLAG_NO_SIGNAL = 1;
  localparam int SFLAG_STOP = 0;

  typedef struct {
    bit [63:0] time_stamp;
    bit [47:0] count;
    bit [1:0] kind;
    bit [1:0] channel;
    bit [3:0] flags;
    bit [7:0] epoch;
    longint unsigned position;
    longint unsigned cycle;
  } srec_t;

  function automatic bit [127:0] srec_pack(srec_t rec);
    return {rec.epoch, rec.flags, rec.channel, rec.kind, rec.count, rec.time_stamp};
  endfunction

  function automatic srec_t srec_unpack(bit [127:0] bits);
    srec_t rec;
    rec.time_stamp = bits[63:0];
    rec.count = bits[111:64];
    rec.kind = bits[113:112];
    rec.channel = bits[115:114];
    rec.flags = bits[119:116];
    rec.epoch = bits[127:120];
    rec.position = 0;
    rec.cycle = 0;
    return rec;
  endfunction

  function automatic string srec_describe(srec_t rec);
    string kinds[4] = '{"stamp", "marker", "status", "overflow"};
    return $sformatf("%s ch%0d time 0x%016h count 0x%012h flags %b epoch %0d", kinds[rec.kind],
                     rec.channel, rec.time_stamp, rec.count, rec.flags, rec.epoch);
  endfunction

  // every record of a channel as the sequencer takes it, for the paired modes
  localparam int REC_KIND_STAMP = 0;
  localparam int REC_KIND_EMPTY = 1;
  localparam int REC_KIND_TOKEN = 2;

  typedef struct {
    int kind;
    bit trig;
    bit boundary;
    bit fall;
    bit [31:0] epoch;
    bit [31:0] gate;
    bit [63:0] ts;
    bit [47:0] count;
    bit uncal;
    bit clamp;
    longint unsigned cycle;
    bit [TICK_W-1:0] tick;
    int tick_channel;
    bit late;
  } hist_t;

  // Merge key (timestamp, channel, position). Timestamps compare by the sign
  // of their wrapped difference, so the order holds across the 2^64 wrap.
  function automatic bit srec_before(srec_t a, srec_t b);
    longint signed diff = longint'(a.time_stamp - b.time_stamp);
    if (diff != 0) return diff < 0;
    if (a.channel != b.channel) return a.channel < b.channel;
    return a.position < b.position;
  endfunction

  // Expected stream. Each channel's records arrive here in channel order as the
  // model sees the responses, and leave in merge order as the ring shows them.
  class kt_ref_stream;
    srec_t pending[NUM_CH][$];
    longint unsigned positions[NUM_CH];
    longint unsigned produced;
    longint unsigned consumed;
    longint unsigned lost;

    // Records that an error stop takes: those of the bursts outstanding at
    // the error response, which LOST counts and no overflow record stands
    // for. The next record read may skip up to this many expected records.
    int unsigned skip_allowed;
    longint unsigned skipped;
    longint unsigned dropped;

    // the ring writer exists in the design and its registers are checked by
    // the ring checker instead of being expected to read 0
    bit live;

    // the model's self-test feeds faulty rings on purpose
    bit faults_expected;

    // records of every channel, kept only while a test asks for them
    bit keep_history;
    hist_t history[NUM_CH][$];

    // stamp records per channel, made by the model and read from the ring
    longint unsigned stamps_made[NUM_CH];
    longint unsigned stamps_read[NUM_CH];

    // what the checker holds against a ring record
    int unsigned checks;
    int unsigned errors;

    function new();
      live = 1'b0;
      faults_expected = 1'b0;
      keep_history = 1'b0;
      clear();
    endfunction

    function void clear();
      for (int ch = 0; ch < NUM_CH; ch++) begin
        pending[ch].delete();
        history[ch].delete();
        positions[ch] = 0;
        stamps_made[ch] = 0;
        stamps_read[ch] = 0;
      end
      produced = 0;
      consumed = 0;
      lost = 0;
      skip_allowed = 0;
      skipped = 0;
      dropped = 0;
    endfunction

    function void remember(int ch, int kind, bit trig, bit boundary, bit fall, bit [31:0] epoch, bit [31:0] gate,
                           bit [63:0] ts, bit [47:0] count, bit uncal, bit clamp, longint unsigned cycle,
                           bit [TICK_W-1:0] tick = '0, int tick_channel = 0, bit late = 1'b0);
      hist_t entry;
      if (!keep_history) return;
      entry.tick = tick;
      entry.tick_channel = tick_channel;
      entry.late = late;
      entry.kind = kind;
      entry.trig = trig;
      entry.boundary = boundary;
      entry.fall = fall;
      entry.epoch = epoch;
      entry.gate = gate;
      entry.ts = ts;
      entry.count = count;
      entry.uncal = uncal;
      entry.clamp = clamp;
      entry.cycle = cycle;
      history[ch].push_back(entry);
    endfunction

    function void add(srec_t rec);
      int ch = int'(rec.channel);
      rec.position = positions[ch]++;
      pending[ch].push_back(rec);
      produced++;
    endfunction

    // records of the capture path; the stamp time and flags come from the model
    function void stamp(int ch, bit [63:0] ts, bit [47:0] count, bit uncal, bit clamp, bit boundary,
                        bit spacing, bit [31:0] epoch, longint unsigned cycle);
      srec_t rec;
      rec.time_stamp = ts;
      rec.count = count;
      rec.kind = SREC_STAMP;
      rec.channel = 2'(ch);
      rec.flags = '0;
      rec.flags[SFLAG_UNCAL] = uncal;
      rec.flags[SFLAG_CLAMP] = clamp;
      rec.flags[SFLAG_BOUNDARY] = boundary;
      rec.flags[SFLAG_SPACING] = spacing;
      rec.epoch = epoch[7:0];
      rec.cycle = cycle;
      stamps_made[ch]++;
      add(rec);
    endfunction

    function void status(int ch, bit [63:0] ts, bit [47:0] count, bit no_signal, bit [31:0] epoch,
                         longint unsigned cycle);
      srec_t rec;
      rec.time_stamp = ts;
      rec.count = count;
      rec.kind = SREC_STATUS;
      rec.channel = 2'(ch);
      rec.flags = '0;
      rec.flags[SFLAG_EMPTY] = 1'b1;
      rec.flags[SFLAG_NO_SIGNAL] = no_signal;
      rec.epoch = epoch[7:0];
      rec.cycle = cycle;
      add(rec);
    endfunction

    function void marker(int ch, bit [63:0] ts, bit [31:0] epoch, bit stop, longint unsigned cycle);
      srec_t rec;
      rec.time_stamp = ts;
      rec.count = 48'(epoch);
      rec.kind = SREC_MARKER;
      rec.channel = 2'(ch);
      rec.flags = '0;
      rec.flags[SFLAG_STOP] = stop;
      rec.epoch = epoch[7:0];
      rec.cycle = cycle;
      add(rec);
    endfunction

    function int unsigned waiting();
      int unsigned total = 0;
      for (int ch = 0; ch < NUM_CH; ch++) total += pending[ch].size();
      return total;
    endfunction

    // the channel whose head comes first, -1 when nothing waits
    function int first_channel();
      int best = -1;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (pending[ch].size() == 0) continue;
        if (best < 0 || srec_before(pending[ch][0], pending[best][0])) best = ch;
      end
      return best;
    endfunction

    function srec_t pop_first();
      int ch = first_channel();
      srec_t rec;
      rec = pending[ch].pop_front();
      consumed++;
      return rec;
    endfunction

    function void fail(string what);
      errors++;
      if (faults_expected) $display("kt_ref_stream: caught as intended: %s", what);
      else if (errors <= 20) $error("kt_ref_stream: %s", what);
    endfunction

    // One record read from the stream ring. An overflow record stands for
    // exactly as many expected records as it counts, and carries the time
    // and epoch of the last of them.
    function void check_record(bit [127:0] bits, longint unsigned ring_index);
      srec_t seen = srec_unpack(bits);
      srec_t expected;
      srec_t last_lost;
      longint unsigned count;
      checks++;
      if (seen.kind == SREC_STAMP) stamps_read[seen.channel]++;
      if (seen.kind == SREC_OVERFLOW) begin
        count = longint'(seen.count);
        if (count == 0) begin
          fail($sformatf("ring record %0d: overflow record counts no lost record", ring_index));
          return;
        end
        if (count > longint'(waiting())) begin
          fail($sformatf("ring record %0d: overflow of %0d records, only %0d expected records wait",
                         ring_index, count, waiting()));
          return;
        end
        for (longint unsigned i = 0; i < count; i++) last_lost = pop_first();
        lost += count;
        if (seen.time_stamp != last_lost.time_stamp || seen.epoch != last_lost.epoch
            || seen.channel != last_lost.channel || seen.flags != 0)
          fail($sformatf("ring record %0d: %s, the last lost record was %s", ring_index,
                         srec_describe(seen), srec_describe(last_lost)));
        return;
      end
      if (waiting() == 0) begin
        fail($sformatf("ring record %0d: %s, no record expected", ring_index, srec_describe(seen)));
        return;
      end
      if (skip_allowed != 0) skip_to(seen);
      expected = pop_first();
      if (srec_pack(seen) != srec_pack(expected))
        fail($sformatf("ring record %0d: %s, expected %s (response cycle %0d)", ring_index,
                       srec_describe(seen), srec_describe(expected), expected.cycle));
    endfunction

    // drop expected records up to the first one equal to `seen`, within the allowance
    function void skip_to(srec_t seen);
      srec_t ahead[$];
      int unsigned found = 0;
      bit match = 1'b0;
      while (ahead.size() <= int'(skip_allowed) && waiting() != 0) begin
        ahead.push_back(pop_first());
        if (srec_pack(ahead[$]) == srec_pack(seen)) begin
          match = 1'b1;
          break;
        end
      end
      if (match) found = ahead.size() - 1;
      // put everything back from the match on, in order
      for (int i = ahead.size() - 1; i >= int'(found); i--) begin
        int ch = int'(ahead[i].channel);
        pending[ch].push_front(ahead[i]);
        consumed--;
      end
      skipped += longint'(found);
      skip_allowed = 0;
    endfunction

    // A record that an error stop took, known by its content. It leaves the
    // expected records wherever it waits; returns 0 when no expected record
    // has that content.
    function bit drop(bit [127:0] bits);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        for (int i = 0; i < pending[ch].size(); i++) begin
          if (srec_pack(pending[ch][i]) != bits) continue;
          pending[ch].delete(i);
          dropped++;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // after the channels stopped and the ring drained, nothing may be left over
    function void check_drained(string what);
      checks++;
      if (waiting() != 0)
        fail($sformatf("%s: %0d expected records never reached the ring (%0d read, %0d stood for by overflow records, %0d skipped), first %s",
                       what, waiting(), consumed - lost - skipped, lost, skipped + dropped, srec_describe(pending[first_channel()][0])));
    endfunction
  endclass

  // STATUS bits of the ring writer, from the stream watermark to the error bit
  localparam int ST_STREAM_WM = 16;
  localparam int ST_DMA_ERR = 20;
