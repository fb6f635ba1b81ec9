// Directed cases of tick numbers far apart and of a partner's first stamp after reset. Channel 0
// is a time interval A with channel 1 as its B on A's ticks, and channel 3 runs reciprocal mode
// on its own schedule with channel 2 counting in totalize gated by it. Both pairs start right
// after a reset, so B has no stamp before the case.
//
// Pair 0/1, one tick every TICK_CYCLES:
//   tick n      B's arm times out, its empty record ends A's measurement
//   tick n + 1  B's first stamp since reset, late and past the threshold: ambiguous
//   tick n + 2  B's late stamp one count above the first: paired
//   tick n + 3  B early, re-armed. A's next tick record is FAR_REARM ticks on, and the re-arm's
//               answer then carries a tick that far behind A's latest: older, so no re-arm, and
//               ambiguous
//   two more ticks with B's tick stamps on time: paired
// Pair 3/2: channel 3's tick stamp is answered by channel 2, then channel 3 falls silent while
// channel 2's own tick records go on and jump FAR_SILENCE ticks ahead of the latest answer.
// Moved follower, after both pairs stop: channel 0 restarts in time interval with channel 3 as
// its B, and channel 1 restarts under a later commit as a follower of channel 2. A third commit
// gives channel 0 partner 1 and stops channels 2 and 3, so channel 1 moves onto channel 0's
// schedule under its old epoch. After channel 0's switch in the timebase, channel 1's stamp of
// the tick after L carries an epoch newer than channel 0's loaded one and not its active one. It
// is class other, so it re-arms nothing (and, before channel 0's switch stamp, ends nothing).
// New partner's old records, after the moved follower stops: channel 0 restarts in time interval
// with channel 3 as its B, and channels 1 (streaming) and 3 follow it under the same epoch. A
// commit keeps channel 0 in time interval with partner 1, clears channel 1's stream bit and stops
// channel 3. Channel 0's stamp of tick k + 1 is late, so in the window before its switch stamp
// channel 1's stamp of that tick carries channel 0's loaded epoch and the old stream bit. It is of
// class other and re-arms nothing. Channel 1's switch stamp carries channel 0's active epoch and
// re-arms it, channel 3's late stamp of tick k pairs as the old partner, and the answer to the
// re-arm pairs with channel 0's switch stamp.
class edge_case_source;
  localparam int unsigned TICK_CYCLES = 200;
  localparam int unsigned CH_A = 0;
  localparam int unsigned CH_B = 1;
  localparam int unsigned CH_C = 2;
  localparam int unsigned CH_P = 3;
  localparam int unsigned HOLDOFF = 5;

  // A re-arm's tick FAR_REARM behind A's latest reads as ahead in 26 bits and as older in the
  // design's. Own ticks FAR_SILENCE ahead of the latest answer read as not behind in 26 bits
  // and in the design's, wherever the stored ticks are compared.
  localparam logic [TICK_W-1:0] FAR_REARM = TICK_W'((1 << 25) + 1000);
  localparam logic [TICK_W-1:0] FAR_SILENCE = TICK_W'((1 << 27) + (1 << 25) + 1000);

  stimulus                   items [NUM_CH][$];
  kt_ch_cfg_t                cfg   [NUM_CH];
  logic      [  EPOCH_W-1:0] epoch;
  logic      [  EPOCH_W-1:0] stop_epoch;
  logic      [  COUNT_W-1:0] count [NUM_CH];

  // the answers to triggers, and when the re-arm of B may answer
  int                        rearm_at;
  int                        answer_delay;
  int unsigned               rearms;
  int unsigned               answers;

  // what the outputs showed
  int unsigned               intervals;
  int unsigned               b_triggers;
  int                        quiet_from;
  int                        quiet_to;
  int unsigned               quiet_cycles;
  int unsigned               quiet_high;

  // A's switches in the timebase, each ahead of the records it is for
  int                        switch_at    [$];
  logic      [  EPOCH_W-1:0] switch_epoch [$];
  kt_ch_cfg_t                switch_cfg   [$];

  // the new partner's case: re-arms of B expected and seen from its start, intervals, and re-arms
  // of B that carry A's old epoch
  int                        window_from;
  logic      [  EPOCH_W-1:0] window_old_epoch;
  int unsigned               window_rearms;
  int unsigned               window_b_triggers;
  int unsigned               window_intervals;
  int unsigned               window_old_rearms;
  logic      [  COUNT_W-1:0] window_b_count;

  function new(int start);
    logic [TICK_W-1:0] n;
    logic [TICK_W-1:0] m;
    logic [GATE_IDX_W-1:0] gate;
    logic [EPOCH_W-1:0] moved_epoch;
    logic [EPOCH_W-1:0] restart_epoch;
    logic [EPOCH_W-1:0] switch_to;
    kt_ch_cfg_t next_cfg;
    stimulus item;
    int t;
    int b;

    epoch      = channel_source::take_shared_epoch();
    stop_epoch = channel_source::take_shared_epoch();
    foreach (count[ch]) count[ch] = COUNT_W'({$urandom, $urandom});
    rearms       = 0;
    answers      = 0;
    intervals    = 0;
    b_triggers   = 0;
    quiet_cycles = 0;
    quiet_high   = 0;
    answer_delay = 30;
    window_rearms     = 0;
    window_b_triggers = 0;
    window_intervals  = 0;
    window_old_rearms = 0;

    for (int ch = 0; ch < NUM_CH; ch++) begin
      cfg[ch]            = random_cfg(1'b1, 1'b0);
      cfg[ch].mode       = MODE_RECIP;
      cfg[ch].arm_source = ARM_OWN;
      cfg[ch].partner    = CH_W'(ch);
      cfg[ch].holdoff    = '0;
    end
    cfg[CH_A].mode       = MODE_TI;
    cfg[CH_A].partner    = CH_W'(CH_B);
    cfg[CH_A].holdoff    = HOLDOFF_W'(HOLDOFF);
    cfg[CH_B].arm_source = ARM_PARTNER;
    cfg[CH_B].partner    = CH_W'(CH_A);
    cfg[CH_C].mode       = MODE_TOTAL;
    cfg[CH_C].arm_source = ARM_PARTNER;
    cfg[CH_C].partner    = CH_W'(CH_P);

    for (int ch = 0; ch < NUM_CH; ch++) begin
      token(ch, start + ch);
    end

    // pair 0/1
    n = TICK_W'({$urandom, $urandom});
    t = start + 20;
    gate = '0;
    void'(arm(CH_A, t, REC_STAMP, 1'b1, gate, n, CH_A, 1'b0, 1));
    void'(arm(CH_B, t + 60, REC_EMPTY, 1'b1, gate, n, CH_A, 1'b0, 0));

    t += TICK_CYCLES;
    void'(arm(CH_A, t, REC_STAMP, 1'b0, gate, n + 1, CH_A, 1'b0, 1));
    void'(arm(CH_B, t + 20, REC_STAMP, 1'b0, gate, n + 1, CH_A, 1'b1, 57));

    t += TICK_CYCLES;
    gate++;
    void'(arm(CH_A, t, REC_STAMP, 1'b1, gate, n + 2, CH_A, 1'b0, 1));
    void'(arm(CH_B, t + 20, REC_STAMP, 1'b1, gate, n + 2, CH_A, 1'b1, 1));

    // B's capture two cycles after A's, before the threshold
    t += TICK_CYCLES;
    gate++;
    void'(arm(CH_A, t, REC_STAMP, 1'b1, gate, n + 3, CH_A, 1'b0, 1));
    void'(arm(CH_B, t + 2, REC_STAMP, 1'b1, gate, n + 3, CH_A, 1'b0, 1));

    t += TICK_CYCLES;
    gate++;
    void'(arm(CH_A, t, REC_STAMP, 1'b1, gate, n + 3 + FAR_REARM, CH_A, 1'b0, 1));
    rearm_at = t + 40;

    t += TICK_CYCLES;
    gate++;
    void'(arm(CH_A, t, REC_STAMP, 1'b1, gate, n + 4 + FAR_REARM, CH_A, 1'b0, 1));
    void'(arm(CH_B, t + 20, REC_STAMP, 1'b1, gate, n + 4 + FAR_REARM, CH_A, 1'b0, 1));

    t += TICK_CYCLES;
    gate++;
    void'(arm(CH_A, t, REC_STAMP, 1'b1, gate, n + 5 + FAR_REARM, CH_A, 1'b0, 1));
    void'(arm(CH_B, t + 20, REC_STAMP, 1'b1, gate, n + 5 + FAR_REARM, CH_A, 1'b0, 1));
    stop(CH_A, t + TICK_CYCLES);
    stop(CH_B, t + TICK_CYCLES + 2);

    // pair 3/2: an answered tick, then channel 3 silent
    m = TICK_W'({$urandom, $urandom});
    t = start + 40;
    gate = '0;
    void'(arm(CH_P, t, REC_STAMP, 1'b1, gate, m, CH_P, 1'b0, 1));
    void'(arm(CH_C, t + 5, REC_STAMP, 1'b1, gate, m, CH_P, 1'b0, 1));

    t += TICK_CYCLES;
    gate++;
    void'(arm(CH_P, t, REC_EMPTY, 1'b1, gate, m + 1, CH_P, 1'b0, 0));
    void'(arm(CH_C, t + 5, REC_STAMP, 1'b1, gate, m + 1, CH_P, 1'b0, 1));

    t += TICK_CYCLES;
    gate++;
    void'(arm(CH_P, t, REC_EMPTY, 1'b1, gate, m + FAR_SILENCE, CH_P, 1'b0, 0));
    void'(arm(CH_C, t + 5, REC_STAMP, 1'b1, gate, m + FAR_SILENCE, CH_P, 1'b0, 1));
    quiet_from = t + 5 + 20;

    t += TICK_CYCLES;
    gate++;
    void'(arm(CH_P, t, REC_EMPTY, 1'b1, gate, m + FAR_SILENCE + 1, CH_P, 1'b0, 0));
    void'(arm(CH_C, t + 5, REC_STAMP, 1'b1, gate, m + FAR_SILENCE + 1, CH_P, 1'b0, 1));
    quiet_to = t + TICK_CYCLES;

    // channel 3 comes back
    t += TICK_CYCLES;
    gate++;
    void'(arm(CH_C, t - 5, REC_STAMP, 1'b1, gate, m + FAR_SILENCE + 2, CH_P, 1'b0, 1));
    void'(arm(CH_P, t, REC_STAMP, 1'b1, gate, m + FAR_SILENCE + 2, CH_P, 1'b0, 1));
    stop(CH_P, t + TICK_CYCLES);
    stop(CH_C, t + TICK_CYCLES + 2);

    // moved follower
    t = start + 9 * TICK_CYCLES;
    restart_epoch = channel_source::take_shared_epoch();
    epoch = restart_epoch;
    cfg[CH_A].partner    = CH_W'(CH_P);
    cfg[CH_P].mode       = MODE_RECIP;
    cfg[CH_P].arm_source = ARM_PARTNER;
    cfg[CH_P].partner    = CH_W'(CH_A);
    token(CH_A, t);
    token(CH_P, t);
    moved_epoch = channel_source::take_shared_epoch();
    epoch = moved_epoch;
    cfg[CH_C].mode       = MODE_RECIP;
    cfg[CH_C].arm_source = ARM_OWN;
    cfg[CH_C].partner    = CH_W'(CH_C);
    cfg[CH_B].partner    = CH_W'(CH_C);
    token(CH_C, t + 1);
    token(CH_B, t + 1);
    epoch = restart_epoch;
    m = TICK_W'({$urandom, $urandom});
    void'(arm(CH_A, t + 50, REC_STAMP, 1'b1, '0, m, CH_A, 1'b0, 1));
    switch_to = channel_source::take_shared_epoch();
    next_cfg = cfg[CH_A];
    next_cfg.partner = CH_W'(CH_B);
    switch_at.push_back(t + 70);
    switch_epoch.push_back(switch_to);
    switch_cfg.push_back(next_cfg);
    epoch = moved_epoch;
    void'(arm(CH_B, t + 90, REC_STAMP, 1'b0, '0, m + 1, CH_A, 1'b0, 1));
    stop_epoch = channel_source::take_shared_epoch();
    cfg[CH_A] = next_cfg;
    stop(CH_A, t + TICK_CYCLES);
    stop(CH_B, t + TICK_CYCLES + 1);
    stop(CH_C, t + TICK_CYCLES + 2);
    stop(CH_P, t + TICK_CYCLES + 3);

    // new partner's old records: start under one epoch, channel 1 streaming
    t = start + 11 * TICK_CYCLES;
    window_from = t;
    epoch = channel_source::take_shared_epoch();
    window_old_epoch = epoch;
    cfg[CH_A].enable     = 1'b1;
    cfg[CH_A].mode       = MODE_TI;
    cfg[CH_A].arm_source = ARM_OWN;
    cfg[CH_A].partner    = CH_W'(CH_P);
    cfg[CH_A].holdoff    = HOLDOFF_W'(HOLDOFF);
    for (int ch = CH_B; ch < NUM_CH; ch += 2) begin
      cfg[ch].enable     = 1'b1;
      cfg[ch].mode       = MODE_RECIP;
      cfg[ch].arm_source = ARM_PARTNER;
      cfg[ch].partner    = CH_W'(CH_A);
    end
    cfg[CH_B].stream = 1'b1;
    token(CH_A, t);
    token(CH_B, t);
    token(CH_P, t);

    // tick k: A waits for channel 3, whose stamp comes late, after the commit's switch
    m = TICK_W'({$urandom, $urandom});
    void'(arm(CH_A, t + 50, REC_STAMP, 1'b1, '0, m, CH_A, 1'b0, 1));
    item = arm(CH_B, t + 60, REC_STAMP, 1'b1, '0, m, CH_A, 1'b0, 1);
    item.cap.tag.stream = 1'b1;

    // A switches to partner 1 on tick k + 2, while its arm of tick k + 1 still waits for an edge
    b = t + 50 + 2 * TICK_CYCLES;
    switch_to = channel_source::take_shared_epoch();
    next_cfg = cfg[CH_A];
    next_cfg.partner = CH_W'(CH_B);
    switch_at.push_back(b);
    switch_epoch.push_back(switch_to);
    switch_cfg.push_back(next_cfg);

    // channel 1's stamp of tick k + 1 under the old epoch and stream bit, then its switch stamp
    item = arm(CH_B, b + 5, REC_STAMP, 1'b1, 1, m + 1, CH_A, 1'b0, 1);
    item.cap.tag.stream = 1'b1;
    epoch = switch_to;
    cfg[CH_B].stream = 1'b0;
    item = arm(CH_B, b + 8, REC_STAMP, 1'b1, '0, m + 2, CH_A, 1'b0, 1);
    item.cap.tag.epoch_switch = 1'b1;
    window_b_count = count[CH_B];

    // the old partner's late stamp of tick k, then its stop
    epoch = window_old_epoch;
    void'(arm(CH_P, b + 12, REC_STAMP, 1'b1, '0, m, CH_A, 1'b0, 1));
    stop_epoch = switch_to;
    stop(CH_P, b + 14);

    // A's late stamp of tick k + 1 and its deferred switch stamp
    void'(arm(CH_A, b + 20, REC_STAMP, 1'b1, 1, m + 1, CH_A, 1'b0, 1));
    epoch = switch_to;
    cfg[CH_A] = next_cfg;
    item = arm(CH_A, b + 30, REC_STAMP, 1'b1, '0, m + 2, CH_A, 1'b1, 1);
    item.cap.tag.epoch_switch = 1'b1;

    stop_epoch = channel_source::take_shared_epoch();
    stop(CH_A, b + TICK_CYCLES);
    stop(CH_B, b + TICK_CYCLES + 1);
  endfunction

  local function stimulus blank(int at);
    stimulus item = new();
    item.cap  = '0;
    item.fine = '0;
    item.fine.fine = FINE_W'($urandom_range(0, FULL_FINE));
    item.gap  = 0;
    item.at   = at;
    return item;
  endfunction

  local function void place(int ch, stimulus item);
    int position;
    position = items[ch].size();
    while (position > 0 && items[ch][position - 1].at > item.at) position--;
    items[ch].insert(position, item);
  endfunction

  local function void token(int ch, int at);
    stimulus item = blank(at);
    item.cfg                  = cfg[ch];
    item.cap.kind             = REC_TOKEN;
    item.cap.tag.kind         = TAG_SWITCH;
    item.cap.tag.epoch        = epoch;
    item.cap.tag.epoch_switch = 1'b1;
    item.cap.tag.fall_edge    = cfg[ch].fall_edge;
    item.cap.count            = count[ch];
    place(ch, item);
  endfunction

  local function void stop(int ch, int at);
    stimulus item = blank(at);
    item.cfg                  = cfg[ch];
    item.cfg.enable           = 1'b0;
    item.cap.kind             = REC_TOKEN;
    item.cap.tag.kind         = TAG_SWITCH;
    item.cap.tag.epoch        = stop_epoch;
    item.cap.tag.epoch_switch = 1'b1;
    item.cap.tag.stop         = 1'b1;
    item.cap.tag.fall_edge    = cfg[ch].fall_edge;
    item.cap.count            = count[ch];
    place(ch, item);
  endfunction

  // a record of a tick arm, its count the given steps above the channel's previous one
  local function stimulus arm(int ch, int at, kt_rec_kind_e kind, bit boundary,
                              logic [GATE_IDX_W-1:0] gate, logic [TICK_W-1:0] tick,
                              int tick_channel, bit late, int unsigned step);
    stimulus item = blank(at);
    count[ch]                 = count[ch] + COUNT_W'(step);
    item.cfg                  = cfg[ch];
    item.cap.kind             = kind;
    item.cap.tag.kind         = TAG_MEAS;
    item.cap.tag.epoch        = epoch;
    item.cap.tag.gate         = gate;
    item.cap.tag.boundary     = boundary;
    item.cap.tag.fall_edge    = cfg[ch].fall_edge;
    item.cap.tag.tick         = tick;
    item.cap.tag.tick_channel = CH_W'(tick_channel);
    item.cap.tag.late         = late;
    item.cap.count            = count[ch];
    if (kind == REC_STAMP) begin
      item.cap.code = CODE_W'($urandom_range(0, TAPS));
    end
    place(ch, item);
    return item;
  endfunction

  // The re-arm of B answers after A's tick records have moved FAR_REARM on, and channel 2's triggers
  // answer a few cycles after they go out. In the new partner's case B's answer counts one edge
  // on from B's switch stamp, whatever the earlier answers added.
  function void trigger(int target, kt_tag_t tag, int due);
    stimulus item;
    if (target == CH_B && due < window_from) begin
      rearms++;
      item = blank(rearm_at);
    end else begin
      if (target == CH_B) begin
        window_rearms++;
        count[target] = window_b_count;
      end
      item = blank(due + answer_delay);
    end
    count[target]  = count[target] + 1'b1;
    if (target == CH_B && due >= window_from) window_b_count = count[target];
    item.cfg       = cfg[target];
    item.cap.kind  = REC_STAMP;
    item.cap.tag   = tag;
    item.cap.count = count[target];
    item.cap.code  = CODE_W'($urandom_range(0, TAPS));
    place(target, item);
    answers++;
  endfunction

  // outputs of one cycle
  function void observe(int now, logic [NUM_CH-1:0] trig_valid, kt_tag_t b_tag,
                        logic [NUM_CH-1:0] quiet, logic lsq_add);
    if (now < window_from) begin
      if (trig_valid[CH_B] === 1'b1) b_triggers++;
      if (lsq_add === 1'b1) intervals++;
    end else begin
      if (trig_valid[CH_B] === 1'b1) window_b_triggers++;
      if (trig_valid[CH_B] === 1'b1 && b_tag.epoch === window_old_epoch) window_old_rearms++;
      if (lsq_add === 1'b1) window_intervals++;
    end
    if (now >= quiet_from && now < quiet_to) begin
      quiet_cycles++;
      if (quiet[CH_C] !== 1'b0) quiet_high++;
    end
  endfunction
endclass
