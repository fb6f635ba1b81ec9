// Directed pulse width cases, armed as the core arms them: a response to a pulse width tick arm
// or to the arm of the other edge holds the channel's ticks until the trigger it causes has
// armed. Channel 0 runs S = 96 on a 100 kHz square wave and channel 1 a pulse 40 cycles shorter
// than S, so ticks fall between f and r2. Channel 2 changes its edge now and then, and its
// switch tick waits behind the old epoch's triggered arms. Channel 3 goes round reciprocal, pulse
// width and time interval, and at each switch an old-epoch re-arm is still to come, which answers
// or times out right after the switch stamp. In time interval its B is channel 2, whose stamps are
// all of class other, and a holdoff past the timeout keeps the measurement waiting meanwhile.
// Channel 1 is also stopped now and then with its stop token right behind r2, the latest a
// closing record can follow a measurement. The first r1 of channel 2's first two epochs, one on
// each edge, lands on an event count whose low 16 bits are all ones.
class pulse_case_source;
  localparam int unsigned CHANNELS = NUM_CH;
  localparam real FINE_UNITS = 65536.0;

  // A record is driven here in its response cycle and its trigger arms 8 cycles later, so the
  // hold keeps ticks out of the 6 cycles before that.
  localparam int HOLD_END = 7;

  // time interval on channel 3, longer than its arms' timeout
  localparam int TI_HOLDOFF = 6000;

  stimulus               items[CHANNELS][$];
  kt_ch_cfg_t            cfg[CHANNELS];
  logic [EPOCH_W-1:0]    epoch[CHANNELS];
  bit                    running[CHANNELS];
  int                    start_at;

  // schedule and commits
  int                    next_tick[CHANNELS];
  int unsigned           ticks[CHANNELS];
  logic [GATE_IDX_W-1:0] gate[CHANNELS];
  bit                    change_pending[CHANNELS];
  bit                    rearm_due;
  logic [EPOCH_W-1:0]    rearm_epoch;
  logic [GATE_IDX_W-1:0] rearm_gate;
  kt_ch_cfg_t            next_cfg[CHANNELS];
  int                    next_change[CHANNELS];
  int                    next_stop;
  int                    restart_at;

  // arming
  int                    free_at[CHANNELS];
  int                    hold_until[CHANNELS];
  bit                    meas_pulse[CHANNELS];
  bit                    meas_fall[CHANNELS];
  bit                    tick_waiting[CHANNELS];
  int                    tick_since[CHANNELS];
  kt_tag_t               tick_tag[CHANNELS];
  kt_tag_t               trig_tag[CHANNELS][$];
  int                    trig_from[CHANNELS][$];
  bit                    trig_foreign[CHANNELS][$];

  // square-wave inputs
  real                   period[CHANNELS];
  real                   width[CHANNELS];
  real                   phase[CHANNELS];
  logic [COUNT_W-1:0]    count_base[CHANNELS];
  int                    now;

  // what the run reached
  int unsigned           held_ticks[CHANNELS];
  int unsigned           deferred_switches;
  int unsigned           foreign_arms;
  int unsigned           foreign_empty;
  int unsigned           foreign_taken;
  int unsigned           stops_after_r2;

  // r1 on a count ending in 16'hFFFF, and how far its measurement got
  bit                    wrap_due[CHANNELS];
  int                    wrap_stage[CHANNELS];
  int unsigned           wrap_epochs[CHANNELS];
  int unsigned           wrap_done[2];

  function new(int start);
    now = start;
    start_at = start;
    deferred_switches = 0;
    foreign_arms = 0;
    foreign_empty = 0;
    foreign_taken = 0;
    stops_after_r2 = 0;
    wrap_done = '{0, 0};
    rearm_due = 1'b0;
    next_stop = start + int'($urandom_range(3000, 5000));
    restart_at = 0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      running[ch]        = 1'b0;
      change_pending[ch] = 1'b0;
      free_at[ch]        = start;
      hold_until[ch]     = start;
      meas_pulse[ch]     = 1'b0;
      meas_fall[ch]      = 1'b0;
      tick_waiting[ch]   = 1'b0;
      held_ticks[ch]     = 0;
      wrap_due[ch]       = 1'b0;
      wrap_stage[ch]     = 0;
      wrap_epochs[ch]    = 0;
      count_base[ch]     = COUNT_W'({$urandom, $urandom});
      phase[ch]          = real'(start) + real'($urandom_range(0, 5000)) / 100.0;
      next_change[ch]    = start + int'($urandom_range(2500, 3500));
      cfg[ch]            = random_cfg(1'b1, 1'b0);
      cfg[ch].mode       = MODE_PULSE;
      cfg[ch].arm_source = ARM_OWN;
      cfg[ch].partner    = CH_W'(ch);
      cfg[ch].timeout    = TIMEOUT_W'(4000);
    end

    // 100 kHz square wave at S = 96
    period[0] = 960.0;
    width[0] = 480.0;
    cfg[0].sample = SAMPLE_W'(96);
    cfg[0].gate = GATE_W'(20);

    // a 200-cycle pulse every 960 cycles at S = 240
    period[1] = 960.0;
    width[1] = 200.0;
    cfg[1].sample = SAMPLE_W'(240);
    cfg[1].gate = GATE_W'(8);

    // measurements of up to two periods against boundaries every 900 cycles
    period[2] = 700.0;
    width[2] = 250.0;
    cfg[2].sample = SAMPLE_W'(300);
    cfg[2].gate = GATE_W'(3);

    // reciprocal first, the time interval partner's mode
    period[3] = 530.0;
    width[3] = 170.0;
    cfg[3].sample = SAMPLE_W'(400);
    cfg[3].gate = GATE_W'(2);
    cfg[3].mode = MODE_RECIP;
  endfunction

  // the first edge of a kind after a time, with a jitter of up to a tenth of a cycle
  local function void find_edge(int ch, real after, bit fall, output real at,
                                output logic [COUNT_W-1:0] count);
    longint k;
    k = longint'((after - phase[ch]) / period[ch]) - 2;
    forever begin
      at = phase[ch] + real'(k) * period[ch] + (fall ? width[ch] : 0.0)
          + real'($urandom_range(0, 200)) / 1000.0 - 0.1;
      if (at > after) break;
      k++;
    end
    count = count_base[ch] + COUNT_W'(k + 1);
  endfunction

  local function stimulus blank(int ch, int at);
    stimulus item = new();
    item.cap  = '0;
    item.fine = '0;
    item.gap  = 0;
    item.at   = at;
    item.cfg  = cfg[ch];
    item.cap.count = (items[ch].size() != 0) ? items[ch][$].cap.count : count_base[ch];
    return item;
  endfunction

  // An arm in this cycle, answered by a stamp, or by an empty record when it must time out.
  // A stamp answering a pulse width tick arm, or an arm of the other edge after one, holds the
  // ticks.
  local function void arm(int ch, kt_tag_t tag, bit empty);
    stimulus item;
    real at;
    logic [COUNT_W-1:0] count;
    int sample;
    bit holds;
    find_edge(ch, real'(now) + 1.0, tag.fall_edge, at, count);
    sample = int'($floor(at)) + 1;
    item = blank(ch, sample + FE_LATENCY_DEFAULT);
    item.cap.tag = tag;

    // Move the count base forward so that this r1 lands on a count ending in 16'hFFFF. The jump
    // is seen by the model as by the design, and the counts stay rising.
    if (tag.kind == TAG_MEAS && wrap_due[ch] && !empty) begin
      logic [COUNT_W-1:0] shift;
      shift = COUNT_W'(16'hFFFF - count[15:0]);
      count_base[ch] += shift;
      count += shift;
      wrap_due[ch] = 1'b0;
      wrap_stage[ch] = 1;
    end else if (tag.kind == TAG_MEAS) begin
      wrap_stage[ch] = 0;
    end

    if (empty || sample > now + int'(cfg[ch].timeout)) begin
      item.at = now + int'(cfg[ch].timeout) + 1 + FE_LATENCY_DEFAULT;
      item.cap.kind = REC_EMPTY;
    end else begin
      item.cap.kind  = REC_STAMP;
      item.cap.count = count;
      item.cap.code  = CODE_W'($urandom_range(0, 200));
      item.fine.fine = FINE_W'(int'((real'(sample) - at) * FINE_UNITS));
      item.fine.uncal = $urandom_range(0, 9) == 0;
    end
    items[ch].push_back(item);
    free_at[ch] = item.at + 2;

    if (tag.kind == TAG_MEAS) begin
      holds = cfg[ch].mode == MODE_PULSE;
      meas_pulse[ch] = holds;
      meas_fall[ch] = tag.fall_edge;
    end else begin
      holds = meas_pulse[ch] && tag.fall_edge != meas_fall[ch];
    end
    if (holds && item.cap.kind == REC_STAMP) begin
      hold_until[ch] = item.at + HOLD_END;
    end

    // the wrapped r1's f, then its r2
    if (tag.kind == TAG_TRIG && item.cap.kind == REC_STAMP && tag.epoch == epoch[ch]) begin
      if (wrap_stage[ch] == 1 && tag.fall_edge != meas_fall[ch]) begin
        wrap_stage[ch] = 2;
      end else if (wrap_stage[ch] == 2 && tag.fall_edge == meas_fall[ch]) begin
        wrap_done[meas_fall[ch]]++;
        wrap_stage[ch] = 0;
      end else begin
        wrap_stage[ch] = 0;
      end
    end else if (tag.kind == TAG_TRIG) begin
      wrap_stage[ch] = 0;
    end

    // stop token in the cycle after r2
    if (ch == 1 && tag.kind == TAG_TRIG && tag.fall_edge == meas_fall[ch] && now >= next_stop) begin
      stop_behind(ch, item.at + 1);
    end
  endfunction

  local function void stop_behind(int ch, int at);
    stimulus item;
    epoch[ch] = channel_source::take_shared_epoch();
    cfg[ch].enable = 1'b0;
    item = blank(ch, at);
    item.cap.kind = REC_TOKEN;
    item.cap.tag.kind = TAG_SWITCH;
    item.cap.tag.epoch = epoch[ch];
    item.cap.tag.epoch_switch = 1'b1;
    item.cap.tag.stop = 1'b1;
    item.cap.tag.fall_edge = cfg[ch].fall_edge;
    item.cap.tag.stream = cfg[ch].stream;
    items[ch].push_back(item);
    free_at[ch] = at + 1;
    running[ch] = 1'b0;
    tick_waiting[ch] = 1'b0;
    trig_tag[ch].delete();
    trig_from[ch].delete();
    trig_foreign[ch].delete();
    restart_at = at + int'($urandom_range(100, 300));
    next_stop = at + int'($urandom_range(3000, 5000));
    stops_after_r2++;
  endfunction

  local function void push_token(int ch);
    stimulus item;
    item = blank(ch, now + 1);
    item.cap.kind = REC_TOKEN;
    item.cap.tag.kind = TAG_SWITCH;
    item.cap.tag.epoch = epoch[ch];
    item.cap.tag.epoch_switch = 1'b1;
    item.cap.tag.fall_edge = cfg[ch].fall_edge;
    item.cap.tag.stream = cfg[ch].stream;
    items[ch].push_back(item);
    free_at[ch] = now + 2;
  endfunction

  local function void tick(int ch, bit boundary, bit switch_arm);
    kt_tag_t tag;
    tag = '0;
    tag.kind = TAG_MEAS;
    tag.epoch = epoch[ch];
    tag.gate = gate[ch];
    tag.boundary = boundary || (tick_waiting[ch] && tick_tag[ch].boundary);
    tag.epoch_switch = switch_arm || (tick_waiting[ch] && tick_tag[ch].epoch_switch);
    tag.fall_edge = cfg[ch].fall_edge;
    tag.stream = cfg[ch].stream;
    if (!tick_waiting[ch]) tick_since[ch] = now;
    tick_waiting[ch] = 1'b1;
    tick_tag[ch] = tag;
  endfunction

  function void trigger(int ch, kt_tag_t tag, int due);
    if (!running[ch]) return;
    trig_tag[ch].push_back(tag);
    trig_from[ch].push_back(due + 1);
    trig_foreign[ch].push_back(1'b0);
  endfunction

  // The commit of channel 3 into pulse width comes while an early B stamp of its time interval
  // partner is being handled, so the re-arm reaches the timebase just after the switch arm and
  // goes out right after the switch stamp's response. A commit back to reciprocal leaves such a
  // re-arm behind as well. Three of every four time out, so a short run has some after each kind
  // of switch.
  local function void foreign_rearm(kt_tag_t switch_tag, logic [EPOCH_W-1:0] old_epoch,
                                    logic [GATE_IDX_W-1:0] old_gate);
    kt_tag_t tag;
    tag = '0;
    tag.kind = TAG_TRIG;
    tag.epoch = old_epoch;
    tag.gate = old_gate;
    tag.fall_edge = 1'($urandom);
    tag.stream = switch_tag.stream;
    trig_tag[3].push_back(tag);
    trig_from[3].push_back(now + 3);
    trig_foreign[3].push_back(1'b1);
    foreign_arms++;
  endfunction

  function void step(int cycle);
    now = cycle;

    for (int ch = 0; ch < CHANNELS; ch++) begin
      bit boundary;
      bit switching;

      // start: a token, then the first tick opens gate 0
      if (now == start_at || (ch == 1 && !running[ch] && now == restart_at)) begin
        running[ch] = 1'b1;
        cfg[ch].enable = 1'b1;
        epoch[ch] = channel_source::take_shared_epoch();
        if (ch == 2 && wrap_epochs[ch] < 2) begin
          wrap_due[ch] = 1'b1;
          wrap_epochs[ch]++;
        end
        push_token(ch);
        next_tick[ch] = now + 2;
        ticks[ch] = 0;
        gate[ch] = '0;
        continue;
      end
      if (!running[ch]) continue;

      // commits: channel 2 flips its edge, channel 3 goes round reciprocal, pulse width and time
      // interval against channel 2, each switching at the next boundary
      if (ch >= 2 && !change_pending[ch] && now >= next_change[ch]) begin
        change_pending[ch] = 1'b1;
        next_cfg[ch] = cfg[ch];
        if (ch == 2) begin
          next_cfg[ch].fall_edge = !cfg[ch].fall_edge;
        end else begin
          unique case (cfg[ch].mode)
            MODE_RECIP: next_cfg[ch].mode = MODE_PULSE;
            MODE_PULSE: next_cfg[ch].mode = MODE_TI;
            default:    next_cfg[ch].mode = MODE_RECIP;
          endcase
          next_cfg[ch].partner = CH_W'((next_cfg[ch].mode == MODE_TI) ? 2 : 3);
          next_cfg[ch].holdoff = HOLDOFF_W'(TI_HOLDOFF);
        end
        next_change[ch] = now + int'($urandom_range(2500, 4000));
      end

      if (now == next_tick[ch]) begin
        boundary = ticks[ch] == 0 || ticks[ch] >= int'(cfg[ch].gate);
        switching = boundary && change_pending[ch];
        if (boundary) begin
          if (ticks[ch] != 0) gate[ch] = gate[ch] + 1'b1;
          ticks[ch] = 1;
        end else begin
          ticks[ch]++;
        end
        if (switching) begin
          logic [EPOCH_W-1:0] old_epoch;
          logic [GATE_IDX_W-1:0] old_gate;
          old_epoch = epoch[ch];
          old_gate = gate[ch] - 1'b1;
          cfg[ch] = next_cfg[ch];
          epoch[ch] = channel_source::take_shared_epoch();
          change_pending[ch] = 1'b0;
          gate[ch] = '0;
          if (ch == 2 && wrap_epochs[ch] < 2) begin
            wrap_due[ch] = 1'b1;
            wrap_epochs[ch]++;
          end
          tick(ch, 1'b1, 1'b1);
          if (ch == 3) begin
            rearm_due = 1'b1;
            rearm_epoch = old_epoch;
            rearm_gate = old_gate;
          end
        end else begin
          tick(ch, boundary, 1'b0);
        end
        next_tick[ch] = now + int'(cfg[ch].sample);
      end

      // arms: a waiting trigger first, then the tick unless a hold keeps it back
      if (now < free_at[ch]) continue;
      if (trig_tag[ch].size() != 0 && now >= trig_from[ch][0]) begin
        kt_tag_t tag;
        bit empty;
        void'(trig_from[ch].pop_front());
        tag = trig_tag[ch].pop_front();
        empty = 1'b0;
        if (trig_foreign[ch].pop_front()) begin
          empty = foreign_taken % 4 != 0;
          foreign_taken++;
        end
        if (empty) foreign_empty++;
        arm(ch, tag, empty);
      end else if (tick_waiting[ch]) begin
        if (now <= hold_until[ch]) begin
          held_ticks[ch]++;
        end else begin
          if (tick_tag[ch].epoch_switch && now != tick_since[ch]) deferred_switches++;
          tick_waiting[ch] = 1'b0;
          arm(ch, tick_tag[ch], 1'b0);
          if (ch == 3 && rearm_due && tick_tag[ch].epoch_switch) begin
            foreign_rearm(tick_tag[ch], rearm_epoch, rearm_gate);
            rearm_due = 1'b0;
          end
        end
      end
    end
  endfunction
endclass
