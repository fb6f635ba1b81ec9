// Directed case of design review R5-3, armed as the core arms it. Channel 1 (P) and channel 2 (C)
// alternate between a time interval pair (A = P, B = C, C armed on P's ticks) and mode 0 on P with
// totalize gated by P on C. Both switch on the same tick of P under one epoch. At every switch into
// totalize, a re-arm of C from the old epoch goes out right after C's switch arm, as A's sequencer
// would have sent it just before its switch, and it answers after both switch stamps. One in four
// of them times out. A's own re-arms of B in the time interval epochs are answered as usual.
// C's input is about as fast as P's ticks while C counts, so that P often ticks while C's trigger
// is unanswered. In the pair P's ticks are further apart than the slowest of C's edges, so that
// B's switch arm, which can wait behind the last slow arm of C, still comes before A's next tick.
//
// Every other commit out of totalize names C alone. It moves C to another mode that still follows
// P's ticks, or to totalize gated by channel 0 (Q), which runs reciprocal mode on its own schedule
// and joins every commit into totalize, so that its stamps carry C's loaded epoch. In these cases,
// and in two of three commits into the pair, a tick stamp of P or Q that carries C's loaded epoch
// reaches the sequencer after C's switch in the schedule and before C's switch stamp (design
// review R8-8). C's switch arm finds no edge for a while, and before a commit into the pair P's
// last tick of totalize also waits past the switch tick for its edge. A commit of C alone at a
// tick of Q takes C back to reciprocal mode on P's ticks.
class total_case_source;
  localparam int unsigned CHANNELS = NUM_CH;
  localparam real FINE_UNITS = 65536.0;
  localparam int P = 1;
  localparam int C = 2;
  localparam int Q = 0;

  stimulus                      items             [CHANNELS] [$];
  kt_ch_cfg_t                   cfg               [CHANNELS];
  logic        [   EPOCH_W-1:0] epoch             [CHANNELS];
  int                           start_at;
  int                           now;

  // P's schedule, which both channels follow
  int                           next_tick;
  int unsigned                  ticks;
  logic        [GATE_IDX_W-1:0] gate;
  bit                           change_pending;
  int                           next_change;
  bit                           next_alone;

  // Q's schedule, and its switch still to come after a commit into totalize
  int                           q_next_tick;
  bit                           q_first;
  logic        [GATE_IDX_W-1:0] q_gate;
  bit                           q_pending;
  logic        [   EPOCH_W-1:0] q_epoch;

  // arming
  int                           free_at           [CHANNELS];
  bit                           tick_waiting      [CHANNELS];
  kt_tag_t                      tick_tag          [CHANNELS];
  kt_tag_t                      trig_tag          [CHANNELS] [$];
  int                           trig_from         [CHANNELS] [$];
  bit                           trig_foreign      [CHANNELS] [$];
  bit                           rearm_due;
  logic        [   EPOCH_W-1:0] rearm_epoch;
  logic        [GATE_IDX_W-1:0] rearm_gate;
  bit                           p_switched;
  int                           p_switch_record;

  // active copies, which change at the switch tick as in the core
  int                           settings_at       [       $];
  int                           settings_ch       [       $];
  logic [EPOCH_W-1:0]           settings_epoch    [       $];
  kt_ch_cfg_t                   settings_cfg      [       $];

  // square-wave inputs
  real                          period            [CHANNELS];
  real                          width             [CHANNELS];
  real                          phase             [CHANNELS];
  real                          dead_from         [CHANNELS];
  real                          dead_to           [CHANNELS];
  logic        [   COUNT_W-1:0] count_base        [CHANNELS];

  // what the run reached
  int unsigned                  switches_to_total;
  int unsigned                  foreign_arms;
  int unsigned                  foreign_empty;
  int unsigned                  foreign_taken;
  int unsigned                  pair_switches;
  int unsigned                  alone_switches;
  int unsigned                  late_ticks;
  int unsigned                  window_pair;
  int unsigned                  window_alone;
  int unsigned                  partner_switches;
  int unsigned                  window_partner;

  function new(int start);
    now               = start;
    start_at          = start;
    change_pending    = 1'b0;
    next_change       = start + int'($urandom_range(1500, 2500));
    next_alone        = 1'b0;
    rearm_due         = 1'b0;
    p_switched        = 1'b0;
    switches_to_total = 0;
    foreign_arms      = 0;
    foreign_empty     = 0;
    foreign_taken     = 0;
    pair_switches     = 0;
    alone_switches    = 0;
    late_ticks        = 0;
    window_pair       = 0;
    window_alone      = 0;
    partner_switches  = 0;
    window_partner    = 0;
    q_first           = 1'b1;
    q_pending         = 1'b0;
    q_gate            = '0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      free_at[ch]        = start;
      tick_waiting[ch]   = 1'b0;
      count_base[ch]     = COUNT_W'({$urandom, $urandom});
      phase[ch]          = real'(start) + real'($urandom_range(0, 5000)) / 100.0;
      dead_from[ch]      = 0.0;
      dead_to[ch]        = 0.0;
      cfg[ch]            = random_cfg(1'b0, 1'b0);
      cfg[ch].partner    = CH_W'(ch);
      cfg[ch].arm_source = ARM_OWN;
    end

    // P's edges and C's edges come in either order after a tick
    period[P]      = 110.0;
    width[P]       = 40.0;
    period[C]      = 130.0;
    width[C]       = 70.0;
    count_base[C]  = COUNT_W'({$urandom, 16'h0000});
    period[Q]      = 150.0;
    width[Q]       = 60.0;
    cfg[Q].enable  = 1'b1;
    cfg[Q].mode    = MODE_RECIP;
    cfg[Q].sample  = SAMPLE_W'(960);
    cfg[Q].gate    = GATE_W'(1);
    cfg[Q].timeout = TIMEOUT_W'(2000);
    cfg[P].sample  = SAMPLE_W'(960);
    cfg[P].gate    = GATE_W'(1);
    cfg[P].timeout = TIMEOUT_W'(2000);
    cfg[C].sample  = SAMPLE_W'(960);
    cfg[C].gate    = GATE_W'(1);
    cfg[C].timeout = TIMEOUT_W'(4000);
    set_pair();
  endfunction

  local function void set_pair();
    cfg[P].sample     = SAMPLE_W'(3000);
    cfg[P].enable     = 1'b1;
    cfg[P].mode       = MODE_TI;
    cfg[P].partner    = CH_W'(C);
    cfg[P].holdoff    = HOLDOFF_W'(60);
    cfg[C].enable     = 1'b1;
    cfg[C].mode       = MODE_RECIP;
    cfg[C].arm_source = ARM_PARTNER;
    cfg[C].partner    = CH_W'(P);
  endfunction

  local function void set_total();
    cfg[P].sample     = SAMPLE_W'(960);
    cfg[P].mode       = MODE_RECIP;
    cfg[C].mode       = MODE_TOTAL;
    cfg[C].arm_source = ARM_PARTNER;
    cfg[C].partner    = CH_W'(P);
  endfunction

  // C alone leaves totalize and keeps following P's ticks
  local function void set_alone();
    int unsigned pick;
    pick              = $urandom_range(0, 2);
    cfg[C].mode       = (pick == 0) ? MODE_RECIP : (pick == 1) ? MODE_LSQ : MODE_RAW;
    cfg[C].arm_source = ARM_PARTNER;
    cfg[C].partner    = CH_W'(P);
  endfunction

  // a tick record that reached the sequencer between C's switch and its switch stamp
  function void window_record(int source);
    if (source == Q) begin
      window_partner++;
    end else if (cfg[P].mode == MODE_TI) begin
      window_pair++;
    end else begin
      window_alone++;
    end
  endfunction

  // A new input keeps C's event count rising past the edges that arms already outstanding can
  // still capture.
  local function void new_signal(real new_period);
    count_base[C] = count_base[C] + COUNT_W'(longint'((real'(now) - phase[C]) / period[C]) + 50);
    period[C]     = new_period;
    width[C]      = new_period * 0.4;
    phase[C]      = real'(now) + real'($urandom_range(0, 10000)) / 100.0;
  endfunction

  // the first edge of a kind after a time and outside the dead stretch, with a jitter of up to a
  // tenth of a cycle
  local function void find_edge(int ch, real after, bit fall, output real at,
                                output logic [COUNT_W-1:0] count);
    longint k;
    k = longint'((after - phase[ch]) / period[ch]) - 2;
    forever begin
      at = phase[ch] + real'(k) * period[ch] + (fall ? width[ch] : 0.0) +
          real'($urandom_range(0, 200)) / 1000.0 - 0.1;
      if (at > after && !(at >= dead_from[ch] && at < dead_to[ch])) break;
      k++;
    end
    count = count_base[ch] + COUNT_W'(k + 1);
  endfunction

  local function stimulus blank(int ch, int at);
    stimulus item = new();
    item.cap       = '0;
    item.fine      = '0;
    item.gap       = 0;
    item.at        = at;
    item.cfg       = cfg[ch];
    item.cap.count = (items[ch].size() != 0) ? items[ch][$].cap.count : count_base[ch];
    return item;
  endfunction

  // an arm in this cycle, answered by a stamp, or by an empty record when it must time out
  local function void arm(int ch, kt_tag_t tag, bit empty);
    stimulus               item;
    real                   at;
    logic    [COUNT_W-1:0] count;
    int                    sample;
    find_edge(ch, real'(now) + 1.0, tag.fall_edge, at, count);
    sample       = int'($floor(at)) + 1;
    item         = blank(ch, sample + FE_LATENCY_DEFAULT);
    item.cap.tag = tag;
    if (empty || sample > now + int'(cfg[ch].timeout)) begin
      item.at       = now + int'(cfg[ch].timeout) + 1 + FE_LATENCY_DEFAULT;
      item.cap.kind = REC_EMPTY;
    end else begin
      item.cap.kind   = REC_STAMP;
      item.cap.count  = count;
      item.cap.code   = CODE_W'($urandom_range(0, 200));
      item.fine.fine  = FINE_W'(int'((real'(sample) - at) * FINE_UNITS));
      item.fine.uncal = $urandom_range(0, 9) == 0;
    end
    items[ch].push_back(item);
    free_at[ch] = item.at + 2;
  endfunction

  local function void push_token(int ch);
    stimulus item;
    item                      = blank(ch, now + 1);
    item.cap.kind             = REC_TOKEN;
    item.cap.tag.kind         = TAG_SWITCH;
    item.cap.tag.epoch        = epoch[ch];
    item.cap.tag.epoch_switch = 1'b1;
    item.cap.tag.fall_edge    = cfg[ch].fall_edge;
    item.cap.tag.stream       = cfg[ch].stream;
    items[ch].push_back(item);
    free_at[ch] = now + 2;
  endfunction

  // a tick of P for one of the two channels, merged into a tick still waiting
  local function void tick(int ch, bit boundary, bit switch_arm, logic [GATE_IDX_W-1:0] index);
    kt_tag_t tag;
    tag              = '0;
    tag.kind         = TAG_MEAS;
    tag.epoch        = epoch[ch];
    tag.gate         = index;
    tag.boundary     = boundary || (tick_waiting[ch] && tick_tag[ch].boundary);
    tag.epoch_switch = switch_arm || (tick_waiting[ch] && tick_tag[ch].epoch_switch);
    tag.fall_edge    = cfg[ch].fall_edge;
    tag.stream       = cfg[ch].stream;
    tick_waiting[ch] = 1'b1;
    tick_tag[ch]     = tag;
  endfunction

  function void trigger(int ch, kt_tag_t tag, int due);
    if (ch != P && ch != C) return;
    trig_tag[ch].push_back(tag);
    trig_from[ch].push_back(due + 1);
    trig_foreign[ch].push_back(1'b0);
  endfunction

  local function void foreign_rearm(kt_tag_t switch_tag);
    kt_tag_t tag;
    tag           = '0;
    tag.kind      = TAG_TRIG;
    tag.epoch     = rearm_epoch;
    tag.gate      = rearm_gate;
    tag.fall_edge = 1'($urandom);
    tag.stream    = switch_tag.stream;
    trig_tag[C].push_back(tag);
    trig_from[C].push_back(now + 3);
    trig_foreign[C].push_back(1'b1);
    foreign_arms++;
  endfunction

  function void step(int cycle);
    bit boundary;
    bit switching;
    bit c_on_p;
    bit c_on_q;
    now    = cycle;
    c_on_p = cfg[C].partner == CH_W'(P);
    c_on_q = cfg[C].partner == CH_W'(Q);

    // start: a token on each channel, then P's first tick opens gate 0
    if (now == start_at) begin
      epoch[P] = channel_source::take_shared_epoch();
      epoch[C] = epoch[P];
      epoch[Q] = epoch[P];
      push_token(P);
      push_token(C);
      push_token(Q);
      next_tick   = now + 2;
      q_next_tick = now + 2 + int'($urandom_range(200, 700));
      ticks       = 0;
      gate        = '0;
      return;
    end

    // Commits alternate between the pair and totalize gated by P, which lasts several ticks.
    if (!change_pending && now >= next_change) begin
      change_pending = 1'b1;
    end

    if (now == next_tick) begin
      boundary  = ticks == 0 || ticks >= int'(cfg[P].gate);
      switching = boundary && change_pending && c_on_p;
      if (boundary) begin
        if (ticks != 0) gate = gate + 1'b1;
        ticks = 1;
      end else begin
        ticks++;
      end
      if (switching && next_alone && cfg[C].mode == MODE_TOTAL) begin
        // C alone switches, and its switch arm waits past the next tick stamp of P or Q
        dead_from[C] = real'(now);
        if (alone_switches % 2 == 1) begin
          partner_switches++;
          cfg[C].partner = CH_W'(Q);
          dead_to[C]     = real'(q_next_tick + 160 + int'($urandom_range(20, 300)));
        end else begin
          set_alone();
          dead_to[C] = real'(now + 130 + int'($urandom_range(20, 300)));
        end
        alone_switches++;
        new_signal(real'($urandom_range(110, 400)));
        next_change = now + int'($urandom_range(1500, 3000));
        settings_at.push_back(now);
        settings_ch.push_back(C);
        settings_cfg.push_back(cfg[C]);
        epoch[C]       = channel_source::take_shared_epoch();
        settings_epoch.push_back(epoch[C]);
        change_pending = 1'b0;
        tick(P, boundary, 1'b0, gate);
        tick(C, 1'b1, 1'b1, gate);
      end else if (switching) begin
        bit to_total;
        to_total = cfg[C].mode != MODE_TOTAL;
        if (to_total) begin
          // only a time interval A re-arms C with the old epoch after the switch
          rearm_due   = cfg[P].mode == MODE_TI;
          rearm_epoch = epoch[C];
          rearm_gate  = gate - 1'b1;
          p_switched  = 1'b0;
          switches_to_total++;
          next_alone = switches_to_total % 2 == 0;
          set_total();
          new_signal(real'($urandom_range(700, 1200)));
          next_change = now + int'($urandom_range(5000, 8000));
        end else begin
          pair_switches++;
          set_pair();
          new_signal(real'($urandom_range(110, 150)));
          next_change = now + int'($urandom_range(1500, 3000));

          // C's switch stamp comes behind P's late tick stamp
          if (items[P].size() != 0 && items[P][$].at > now) begin
            dead_from[C] = real'(now);
            dead_to[C]   = real'(items[P][$].at + int'($urandom_range(10, 200)));
          end
        end
        foreach (settings_ch[i]) begin
          if (settings_at[i] < now) settings_at[i] = now;
        end
        settings_at.push_back(now);
        settings_ch.push_back(P);
        settings_cfg.push_back(cfg[P]);
        settings_at.push_back(now);
        settings_ch.push_back(C);
        settings_cfg.push_back(cfg[C]);
        epoch[P]       = channel_source::take_shared_epoch();
        epoch[C]       = epoch[P];
        settings_epoch.push_back(epoch[P]);
        settings_epoch.push_back(epoch[C]);
        change_pending = 1'b0;
        if (to_total) begin
          q_pending = 1'b1;
          q_epoch   = epoch[P];
        end
        gate = '0;
        tick(P, 1'b1, 1'b1, gate);
        tick(C, 1'b1, 1'b1, gate);
      end else begin
        // The last tick of P before a commit into the pair finds its edge only after the
        // switch tick.
        if (cfg[C].mode == MODE_TOTAL && !next_alone && !change_pending
            && next_change <= now + int'(cfg[P].sample)) begin
          if ($urandom_range(0, 2) != 0) begin
            late_ticks++;
            dead_from[P] = real'(now);
            dead_to[P]   = real'(now + int'(cfg[P].sample) + int'($urandom_range(20, 300)));
          end
        end
        tick(P, boundary, 1'b0, gate);
        if (c_on_p) tick(C, boundary, 1'b0, gate);
      end
      next_tick = now + int'(cfg[P].sample);
    end

    // Q's ticks, each a boundary. C on Q's ticks goes back to reciprocal mode on P's.
    if (now == q_next_tick) begin
      bit q_switch;
      bit c_switch;
      q_switch = q_pending;
      c_switch = c_on_q && change_pending;
      q_gate   = (q_first || q_switch) ? '0 : q_gate + 1'b1;
      q_first  = 1'b0;
      if (q_switch) begin
        epoch[Q]  = q_epoch;
        q_pending = 1'b0;
        settings_at.push_back(now);
        settings_ch.push_back(Q);
        settings_cfg.push_back(cfg[Q]);
        settings_epoch.push_back(epoch[Q]);
      end
      tick(Q, 1'b1, q_switch, q_gate);
      if (c_switch) begin
        cfg[C].mode    = MODE_RECIP;
        cfg[C].partner = CH_W'(P);
        new_signal(real'($urandom_range(110, 400)));
        next_change    = now + int'($urandom_range(1500, 3000));
        change_pending = 1'b0;
        epoch[C]       = channel_source::take_shared_epoch();
        settings_at.push_back(now);
        settings_ch.push_back(C);
        settings_cfg.push_back(cfg[C]);
        settings_epoch.push_back(epoch[C]);
      end
      if (c_on_q) tick(C, 1'b1, c_switch, q_gate);
      q_next_tick = now + int'(cfg[Q].sample);
    end

    // arms: a waiting trigger first, then the tick. The old-epoch re-arm waits until P's switch
    // record has been driven, so that A's sequencer has left time interval when it arrives.
    foreach (free_at[ch]) begin
      if (ch != P && ch != C && ch != Q) continue;
      if (now < free_at[ch]) continue;
      if (trig_tag[ch].size() != 0 && now >= trig_from[ch][0]
          && (!trig_foreign[ch][0] || (p_switched && now > p_switch_record))) begin
        kt_tag_t tag;
        bit      empty;
        void'(trig_from[ch].pop_front());
        tag   = trig_tag[ch].pop_front();
        empty = 1'b0;
        if (trig_foreign[ch].pop_front()) begin
          empty = foreign_taken % 4 == 1;
          foreign_taken++;
          if (empty) foreign_empty++;
        end
        arm(ch, tag, empty);
      end else if (tick_waiting[ch]) begin
        tick_waiting[ch] = 1'b0;
        arm(ch, tick_tag[ch], 1'b0);
        if (ch == P && tick_tag[ch].epoch_switch) begin
          p_switched      = 1'b1;
          p_switch_record = items[P][$].at;
        end
        if (ch == C && rearm_due && tick_tag[ch].epoch_switch) begin
          foreign_rearm(tick_tag[ch]);
          rearm_due = 1'b0;
        end
      end
    end
  endfunction
endclass
