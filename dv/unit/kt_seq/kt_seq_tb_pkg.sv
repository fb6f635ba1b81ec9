// Stimulus and reference model for the assembly and sequencer testbench
package kt_seq_tb_pkg;
  import kt_pkg::*;

  localparam int unsigned FULL_FINE = 65536;

  // cycles from a record entering the sequencer to its sample, to an interval of its B record
  // and to a re-arm
  localparam int SAMPLE_LATENCY = 4;
  localparam int INTERVAL_LATENCY = 5;
  localparam int TRIGGER_LATENCY = 4;

  // cycles between a switch record and the record before it in the pair stimulus
  localparam int PAIR_SWITCH_SETTLE = 12;

  // cases the model has seen, each must occur in a run
  typedef enum int {
    CASE_OPEN_IDLE,
    CASE_OPEN_WAIT,
    CASE_JOIN,
    CASE_BOUNDARY_CLOSE,
    CASE_TIMEOUT_BOUNDARY,
    CASE_GAP_AFTER_TIMEOUT_BOUNDARY,
    CASE_MARK_RECIP,
    CASE_MARK_LSQ,
    CASE_MARK_RATIO,
    CASE_MARK_TI,
    CASE_MARK_PULSE,
    CASE_MARK_TOTAL,
    CASE_MARK_RAW,
    CASE_MARKED_CLOSE,
    CASE_MARKED_RATIO_B,
    CASE_TIMEOUT_IDLE,
    CASE_TIMEOUT_WAIT,
    CASE_STOP_EMPTY,
    CASE_SWITCH_SAME_EDGE,
    CASE_SWITCH_EDGE_CHANGE,
    CASE_SWITCH_JOIN_SHORT,
    CASE_SWITCH_LEAVE_SHORT,
    CASE_SWITCH_LEAVE_RUNNING,
    CASE_SWITCH_STAMP_WAIT,
    CASE_SWITCH_EMPTY_OPEN,
    CASE_SWITCH_EMPTY_NO_GATE,
    CASE_STOP_OPEN,
    CASE_STOP_ONE_STAMP,
    CASE_STOP_NO_GATE,
    CASE_START,
    CASE_STAY_STOPPED,
    CASE_BACK_TO_BACK_JOBS,
    CASE_LSQ_OPEN,
    CASE_LSQ_JOIN,
    CASE_LSQ_BOUNDARY,
    CASE_LSQ_CLOSE_ONLY,
    CASE_LSQ_EDGE_CHANGE,
    CASE_MODE_CHANGE,
    CASE_TOTAL_JOB,
    CASE_RAW_SWITCH,
    CASE_RATIO_MATCH,
    CASE_RATIO_MATCH_FLAGGED,
    CASE_RATIO_NEWER_PARTNER,
    CASE_RATIO_FORCED,
    CASE_RATIO_OLDER_DROPPED,
    CASE_RATIO_PASSED,
    CASE_RATIO_PASSED_BY_SWITCH,
    CASE_RATIO_PASSED_IN_EPOCH,
    CASE_RATIO_THIRD_TAKEN,
    CASE_RATIO_THIRD_DROPPED,
    CASE_RATIO_SOURCE_CHANGE,
    CASE_RATIO_PARTNER_BACK,
    CASE_RATIO_PARTNER_LEFT,
    CASE_RATIO_AFTER_CLOSE,
    CASE_RATIO_PASSED_BY_TICK,
    CASE_RATIO_PASSED_BY_LEFT,
    CASE_TI_PAIR_TICK,
    CASE_TI_PAIR_REARMED,
    CASE_TI_EARLY,
    CASE_TI_EARLY_BEFORE_A,
    CASE_TI_AMBIGUOUS,
    CASE_TI_SAME_CYCLE,
    CASE_TI_LOST,
    CASE_TI_GATE_RESULT,
    CASE_TI_NO_INTERVAL,
    CASE_TI_DISABLED,
    CASE_TI_AHEAD_REARM,
    CASE_TI_TRIG_AHEAD,
    CASE_TI_ENDED_NO_REARM,
    CASE_TI_ENDED_AFTER_TIMEOUT,
    CASE_TI_OLDER_TICK,
    CASE_TI_LATE_PAIR,
    CASE_TI_LATE_SKIPPED,
    CASE_TI_PAUSE_PAIR,
    CASE_TI_NOT_CURRENT_PAST,
    CASE_TI_OLD_EPOCH_PAST,
    CASE_TI_OLD_EPOCH_IGNORED,
    CASE_TI_EMPTY_OTHER,
    CASE_TI_MOVED_PAIR,
    CASE_TI_SELF_PARTNER,
    CASE_TI_EDGE_CHECK,
    CASE_TI_INTERVAL_FLAGS,
    CASE_PULSE_DONE,
    CASE_PULSE_SKIPPED,
    CASE_PULSE_NEW_TICK,
    CASE_PULSE_EMPTY,
    CASE_PULSE_STALE,
    CASE_PULSE_NO_DATA,
    CASE_PULSE_EDGE_CHANGE,
    CASE_PULSE_STOP,
    CASE_PULSE_OTHER_EPOCH,
    CASE_TOTAL_PARTNER_TRIGGER,
    CASE_TOTAL_PARTNER_GATE,
    CASE_TOTAL_PARTNER_SWITCH,
    CASE_TOTAL_PARTNER_UNANSWERED,
    CASE_TOTAL_PARTNER_MISS_CLOSE,
    CASE_TOTAL_PARTNER_MISS_EMPTY,
    CASE_TOTAL_PARTNER_OTHER_EPOCH,
    CASE_TOTAL_TRIG_EMPTY_CLOSE,
    CASE_TOTAL_TICK_EMPTY_MARK,
    CASE_TOTAL_PARTNER_AFTER_SWITCH,
    CASE_PULSE_R1_TIMEOUT,
    CASE_PULSE_F_TIMEOUT,
    CASE_PULSE_R2_TIMEOUT,
    CASE_TI_OLD_PARTNER_PAIR,
    CASE_TI_OLD_PARTNER_EARLY,
    CASE_TI_OLD_PARTNER_EMPTY,
    CASE_TI_OLD_PARTNER_IGNORED,
    CASE_GAP_AFTER_MISSED,
    CASE_MISSED_CLEAN_RECIP,
    CASE_MISSED_CLEAN_LSQ,
    CASE_STALE_TRIG_RECIP,
    CASE_STALE_TRIG_PULSE,
    CASE_STALE_TRIG_TI,
    CASE_TI_WINDOW_AHEAD,
    CASE_TI_WINDOW_OTHER,
    CASE_TI_WINDOW_BOTH,
    CASE_TI_PREVIOUS_UNNAMED,
    CASE_TI_NEWER_NOT_ACTIVE,
    CASE_TI_WINDOW_LOADED_EPOCH,
    CASE_COUNT
  } case_e;

  // A channel's latest stamp, whatever its class, epoch or role, and the channels whose active
  // partner setting named it then. A later stamp of the channel as B is checked against it.
  typedef struct {
    bit                 seen;
    logic [COUNT_W-1:0] count;
    bit                 fall;
    logic [NUM_CH-1:0]  named;
  } latest_stamp_t;

  // one record as the capture unit would hand it over
  class stimulus;
    kt_cap_t     cap;
    kt_fine_t    fine;
    kt_ch_cfg_t  cfg;
    int unsigned gap;
    int          at;
  endclass

  // modes that the sequencer builds; ratio partners are drawn at random here, so their epochs
  // never meet and their gates leave without the partner's
  function automatic kt_mode_e random_mode();
    int unsigned pick;
    pick = $urandom_range(0, 9);
    if (pick < 3) return MODE_RECIP;
    if (pick < 6) return MODE_LSQ;
    if (pick < 7) return MODE_TOTAL;
    if (pick < 8) return MODE_RAW;
    return MODE_RATIO;
  endfunction

  function automatic kt_ch_cfg_t random_cfg(bit enable, bit fall_edge);
    kt_ch_cfg_t cfg;
    cfg.enable     = enable;
    cfg.mode       = random_mode();

    // a disabled channel may hold any mode, pulse width and time interval included
    if (!enable) cfg.mode = kt_mode_e'($urandom_range(0, 6));
    cfg.fall_edge  = fall_edge;
    cfg.stream     = 1'($urandom);
    cfg.arm_source = kt_arm_source_e'(1'($urandom));

    // Totalize gated by the partner needs the partner's ticks and answers to its triggers, which
    // only the closed-loop phase drives.
    if (enable && cfg.mode == MODE_TOTAL) cfg.arm_source = ARM_OWN;
    cfg.partner    = CH_W'($urandom);
    cfg.sample     = SAMPLE_W'($urandom);
    cfg.gate       = GATE_W'($urandom);
    cfg.holdoff    = $urandom;
    cfg.timeout    = $urandom;
    cfg.nominal    = {$urandom, $urandom};
    cfg.block      = BLOCK_W'($urandom);
    cfg.ftb        = $urandom;
    return cfg;
  endfunction

  // Upstream behaviour of one channel: schedule, commits, timeouts and stops,
  // reduced to the records that reach timestamp assembly. During the lockstep
  // phase every channel follows the same fixed script, so that all four close
  // gates and stop in the same cycles and their jobs meet at the arbiter.
  class channel_source;
    static logic [EPOCH_W-1:0] epoch_counter;

    localparam int unsigned LOCKSTEP_ARMS = 6;

    bit                    running;
    bit                    first_arm;
    bit                    change_pending;
    bit                    stop_pending;
    bit                    signal_lost;
    int unsigned           stop_draws;
    int unsigned           stopped_turns;
    kt_ch_cfg_t            cfg;
    kt_ch_cfg_t            next_cfg;
    logic [EPOCH_W-1:0]    epoch;
    logic [EPOCH_W-1:0]    next_epoch;
    logic [GATE_IDX_W-1:0] gate;
    int unsigned           gate_length;
    int unsigned           ticks;
    logic [COUNT_W-1:0]    count;
    int unsigned           since_switch;
    int unsigned           lockstep_records;
    int unsigned           lockstep_arms;

    // tick count of the channel's arms, carried with the number of the channel it follows
    logic [CH_W-1:0]       channel;
    logic [TICK_W-1:0]     tick_count;

    // A sample gap above zero puts arms that far apart, and regression_only keeps every
    // commit in regression mode.
    int unsigned           sample_gap;
    bit                    regression_only;

    local function kt_ch_cfg_t draw_cfg(bit enable, bit fall_edge);
      kt_ch_cfg_t result;
      result = random_cfg(enable, fall_edge);

      // Every third stop leaves the channel in time interval, which must re-arm nobody. The turn
      // is counted rather than drawn, to keep the random sequence of the other draws.
      if (!enable) begin
        stop_draws++;
        if (stop_draws % 3 == 0) result.mode = MODE_TI;
      end
      if (regression_only) begin
        result.mode = MODE_LSQ;
      end
      return result;
    endfunction

    function new(int unsigned channel, int unsigned lockstep_records, int unsigned sample_gap = 0,
                 bit regression_only = 1'b0);
      this.channel         = CH_W'(channel);
      tick_count           = '0;
      this.sample_gap      = sample_gap;
      this.regression_only = regression_only;
      running        = 1'b0;
      first_arm      = 1'b0;
      change_pending = 1'b0;
      stop_pending   = 1'b0;
      signal_lost    = 1'b0;
      stop_draws     = 0;
      stopped_turns  = 0;
      cfg            = '0;
      epoch          = '0;
      gate           = '0;
      gate_length    = 1;
      ticks          = 0;
      since_switch   = 1000;
      lockstep_arms  = 0;
      this.lockstep_records = lockstep_records;
      count          = ($urandom_range(0, 3) == 0) ? COUNT_W'(48'hFFFF_FFFF_F000 + $urandom_range(0, 4095))
                                                   : COUNT_W'({$urandom, $urandom});
    endfunction

    static function void reset_epochs();
      epoch_counter = '0;
    endfunction

    static function logic [EPOCH_W-1:0] take_shared_epoch();
      epoch_counter = epoch_counter + 1'b1;
      return epoch_counter;
    endfunction

    local function logic [EPOCH_W-1:0] take_epoch();
      return take_shared_epoch();
    endfunction

    local function void start_schedule(int unsigned length);
      first_arm   = 1'b1;
      ticks       = 0;
      gate        = '0;
      gate_length = length;
    endfunction

    local function void fill_stamp(stimulus item);
      int unsigned pick;
      pick = $urandom_range(0, 99);
      if (pick < 3) begin
        count = count + COUNT_W'({$urandom_range(0, 1), $urandom});
      end else begin
        count = count + COUNT_W'($urandom_range(0, 2000));
      end
      item.cap.kind      = REC_STAMP;
      item.cap.count     = count;
      item.cap.code      = CODE_W'($urandom_range(0, TAPS));
      item.cap.overrange = $urandom_range(0, 29) == 0;
      item.cap.spacing   = $urandom_range(0, 29) == 0;
      pick = $urandom_range(0, 19);
      if (pick == 0) begin
        item.fine.fine = '0;
      end else if (pick == 1) begin
        item.fine.fine = FINE_W'(FULL_FINE);
      end else begin
        item.fine.fine = FINE_W'($urandom_range(0, FULL_FINE));
      end
      item.fine.uncal = $urandom_range(0, 4) == 0;
      item.fine.clamp = (item.fine.fine == FINE_W'(FULL_FINE)) || ($urandom_range(0, 19) == 0);
      item.fine.bank  = 1'($urandom);
    endfunction

    // switch token of a stopped channel or of a stop
    local function void make_token(stimulus item, kt_ch_cfg_t new_cfg,
                                   logic [EPOCH_W-1:0] new_epoch, bit stop);
      cfg      = new_cfg;
      epoch    = new_epoch;
      item.cfg = cfg;
      item.cap.kind = REC_TOKEN;
      item.cap.tag.kind = TAG_SWITCH;
      item.cap.tag.epoch = epoch;
      item.cap.tag.epoch_switch = 1'b1;
      item.cap.tag.stop = stop;
      item.cap.tag.fall_edge = cfg.fall_edge;
      running = cfg.enable;
      since_switch = 0;
    endfunction

    // arm of the schedule, carrying a pending switch on its boundary
    local function void make_arm(stimulus item, bit empty);
      tick_count = tick_count + 1'b1;
      item.cap.tag.kind = TAG_MEAS;
      item.cap.tag.tick = tick_count;
      item.cap.tag.tick_channel = (cfg.arm_source == ARM_PARTNER) ? cfg.partner : channel;
      item.cap.tag.epoch = epoch;
      item.cap.tag.fall_edge = cfg.fall_edge;
      if (first_arm || ticks >= gate_length) begin
        item.cap.tag.boundary = 1'b1;
        ticks = 1;
        if (first_arm) begin
          gate = '0;
        end else if (change_pending) begin
          change_pending = 1'b0;
          cfg = next_cfg;
          epoch = next_epoch;
          gate = '0;
          gate_length = $urandom_range(1, 6);
          item.cfg = cfg;
          item.cap.tag.epoch = epoch;
          item.cap.tag.epoch_switch = 1'b1;
          item.cap.tag.fall_edge = cfg.fall_edge;
          since_switch = 0;
        end else begin
          gate = gate + 1'b1;
        end
        first_arm = 1'b0;
      end else begin
        ticks++;
      end
      item.cap.tag.gate = gate;

      if (stop_pending) begin
        item.cap.kind = REC_EMPTY;
        item.cap.by_stop = 1'b1;
      end else if (empty || (item.cap.tag.epoch_switch && $urandom_range(0, 5) == 0)) begin
        item.cap.kind = REC_EMPTY;
      end else begin
        fill_stamp(item);
      end
    endfunction

    local function void next_lockstep(stimulus item);
      if (!running) begin
        item.gap = 8;
        make_token(item, draw_cfg(1'b1, 1'b0), take_epoch(), 1'b0);
        start_schedule(1);
        lockstep_arms = 0;
      end else if (lockstep_arms == LOCKSTEP_ARMS) begin
        item.gap = 1;
        make_token(item, draw_cfg(1'b0, 1'b0), take_epoch(), 1'b1);
      end else begin
        item.gap = REARM_MIN;
        make_arm(item, 1'b0);
        lockstep_arms++;
      end
    endfunction

    // the next record of this channel and the cycles since the previous one
    function stimulus next();
      stimulus item = new();
      item.cap   = '0;
      item.at    = -1;
      item.fine  = kt_fine_t'($urandom);
      item.cfg   = cfg;
      item.cap.count = count;

      if (lockstep_records != 0) begin
        lockstep_records--;
        next_lockstep(item);
        return item;
      end

      // stopped: the next commit switches at once with a token
      // Every fourth stop lasts long enough for another channel to follow this one and leave it
      // again.
      if (!running) begin
        item.gap = $urandom_range(8, 60);
        stopped_turns++;
        if (stopped_turns % 4 == 0) item.gap = 25 * item.gap;
        make_token(item, draw_cfg($urandom_range(0, 4) != 0, 1'($urandom)), take_epoch(), 1'b0);
        if (running) begin
          start_schedule($urandom_range(1, 6));
        end
        return item;
      end

      // stop token behind the disarmed arm
      if (stop_pending) begin
        stop_pending = 1'b0;
        item.gap = $urandom_range(1, 3);
        make_token(item, next_cfg, next_epoch, 1'b1);
        return item;
      end

      item.gap = ($urandom_range(0, 9) == 0) ? $urandom_range(15, 80) : $urandom_range(4, 12);
      if (sample_gap != 0) begin
        item.gap = sample_gap;
      end

      // A commit on a running channel, never while the last switch record may
      // still be on its way to the sequencer.
      if (!change_pending && !first_arm && since_switch >= 8 && $urandom_range(0, 29) == 0) begin
        next_epoch = take_epoch();
        if ($urandom_range(0, 2) == 0) begin
          next_cfg = draw_cfg(1'b0, cfg.fall_edge);
          if ($urandom_range(0, 1) == 0) begin
            // no arm outstanding: the token comes on its own
            item.gap = $urandom_range(1, 4);
            make_token(item, next_cfg, next_epoch, 1'b1);
            return item;
          end
          stop_pending = 1'b1;
        end else begin
          next_cfg = draw_cfg(1'b1, ($urandom_range(0, 2) == 0) ? !cfg.fall_edge : cfg.fall_edge);
          change_pending = 1'b1;
        end
      end
      since_switch += item.gap;

      // Signal loss comes and goes, more often while a switch waits so that
      // some switches find no gate open.
      if (signal_lost) begin
        signal_lost = $urandom_range(0, 2) != 0;
      end else begin
        signal_lost = $urandom_range(0, change_pending ? 4 : 24) == 0;
      end

      make_arm(item, signal_lost);
      return item;
    endfunction
  endclass


  // Records of a ratio or time interval pair, channel A = 0 and its partner B = 1, both armed on
  // A's ticks. Each tick puts A's record a few cycles after the tick and B's up to 3 cycles before
  // or 20 after A's. Commits switch both at a boundary with one epoch, stops and restarts take
  // both, and a restart picks ratio or time interval. A commit also takes a ratio pair into time
  // interval now and then. Re-arms of B are inserted as the model asks for them.
  class pair_source;
    localparam int unsigned CH_A = 0;
    localparam int unsigned CH_B = 1;

    stimulus               items[2][$];
    bit                    running;
    int                    tick_time;
    int unsigned           ticks;
    int unsigned           gate_length;
    bit                    first_arm;
    bit                    change_pending;
    bit                    stop_pending;
    logic [EPOCH_W-1:0]    epoch;
    logic [GATE_IDX_W-1:0] gate;
    kt_ch_cfg_t            cfg[2];
    logic [COUNT_W-1:0]    count[2];
    kt_mode_e              pair_mode;
    logic [COUNT_W-1:0]    driven_count;

    // A's tick count, and B's arm held over a pause of its input
    logic [TICK_W-1:0]     tick_number;
    int                    pause_left;
    stimulus               paused_item;
    bit                    pause_boundary;

    // A's new settings taking effect at its switch tick, ahead of its switch record
    int                    settings_at[$];
    kt_ch_cfg_t            settings_cfg[$];
    logic [EPOCH_W-1:0]    settings_epoch[$];
    bit                    after_early_settings;

    function new(int start);
      running        = 1'b0;
      after_early_settings = 1'b0;
      tick_time      = start;
      change_pending = 1'b0;
      stop_pending   = 1'b0;
      count[0]       = COUNT_W'({$urandom, $urandom});
      count[1]       = COUNT_W'({$urandom, $urandom});
      driven_count   = count[1];
      tick_number    = TICK_W'({$urandom, $urandom});
      pause_left     = 0;
      paused_item    = null;
      pause_boundary = 1'b0;
    endfunction

    local function kt_ch_cfg_t pair_cfg(int unsigned side, bit enable, bit fall_edge);
      kt_ch_cfg_t result;
      result            = random_cfg(enable, fall_edge);
      result.mode       = (side == 0) ? pair_mode : MODE_RECIP;
      result.holdoff    = ($urandom_range(0, 2) == 0) ? '0 : HOLDOFF_W'($urandom_range(1, 25));
      result.arm_source = (side == 0) ? ARM_OWN : ARM_PARTNER;
      result.partner    = CH_W'((side == 0) ? CH_B : CH_A);
      return result;
    endfunction

    local function stimulus blank(int at);
      stimulus item = new();
      item.cap  = '0;
      item.fine = kt_fine_t'($urandom);
      item.gap  = 0;
      item.at   = at;
      return item;
    endfunction

    // The model and the sequencer read the active settings some cycles apart, so a switch record
    // keeps the settle time behind the record before it.
    local function void push_token(int unsigned side, int at, bit stop);
      stimulus item;
      if (items[side].size() != 0 && at < items[side][$].at + PAIR_SWITCH_SETTLE) begin
        at = items[side][$].at + PAIR_SWITCH_SETTLE;
      end
      item = blank(at);
      item.cfg                  = cfg[side];
      item.cap.kind             = REC_TOKEN;
      item.cap.tag.kind         = TAG_SWITCH;
      item.cap.tag.epoch        = epoch;
      item.cap.tag.epoch_switch = 1'b1;
      item.cap.tag.stop         = stop;
      item.cap.tag.fall_edge    = cfg[side].fall_edge;
      item.cap.count            = count[side];
      items[side].push_back(item);
    endfunction

    local function stimulus push_arm(int unsigned side, int at, bit boundary, bit switch_arm,
                                     bit empty);
      stimulus item;
      bit late;
      late = 1'b0;
      if (items[side].size() != 0 && at <= items[side][$].at + 2) begin
        at = items[side][$].at + 3;
        late = items[side][$].cap.kind != REC_TOKEN;
      end
      if (switch_arm && items[side].size() != 0 && at < items[side][$].at + PAIR_SWITCH_SETTLE) begin
        at = items[side][$].at + PAIR_SWITCH_SETTLE;
      end
      item = blank(at);
      item.cfg                  = cfg[side];
      item.cap.tag.kind         = TAG_MEAS;
      item.cap.tag.epoch        = epoch;
      item.cap.tag.gate         = gate;
      item.cap.tag.boundary     = boundary;
      item.cap.tag.epoch_switch = switch_arm;
      item.cap.tag.fall_edge    = cfg[side].fall_edge;
      item.cap.tag.tick         = tick_number;
      item.cap.tag.tick_channel = CH_W'(CH_A);
      item.cap.tag.late         = late;
      if (empty) begin
        item.cap.kind  = REC_EMPTY;
        item.cap.count = count[side];
      end else begin
        count[side]          = count[side] + COUNT_W'($urandom_range(40, 160));
        item.cap.kind        = REC_STAMP;
        item.cap.count       = count[side];
        item.cap.code        = CODE_W'($urandom_range(0, TAPS));
        item.cap.overrange   = $urandom_range(0, 39) == 0;
        item.cap.spacing     = $urandom_range(0, 39) == 0;
        item.fine.fine       = FINE_W'($urandom_range(0, FULL_FINE));
        item.fine.uncal      = $urandom_range(0, 9) == 0;
        item.fine.clamp      = $urandom_range(0, 29) == 0;
      end
      items[side].push_back(item);
      return item;
    endfunction

    // The record of a re-arm of B, placed among B's queued records. Counts of the records behind
    // it move up by its own step, and a step above one is a skipped edge. Now and then the re-arm
    // goes out ahead of B's tick arms that fall while it waits, and their records come after it,
    // as for a tick arm deferred behind the re-arm.
    function void insert_triggered(kt_tag_t tag, int at, int sent);
      stimulus item = blank(at);
      int position;
      bit deferring;
      logic [COUNT_W-1:0] step;
      step = ($urandom_range(0, 3) == 0) ? COUNT_W'($urandom_range(2, 4)) : COUNT_W'(1);
      deferring = $urandom_range(0, 2) == 0;

      // A re-arm of the old epoch often answers after A's switch stamp, and B's switch arm then
      // waits behind it.
      for (int i = 0; i < items[0].size(); i++) begin
        if (items[0][i].cap.tag.epoch_switch && items[0][i].cap.kind == REC_STAMP
            && items[0][i].cap.tag.epoch != tag.epoch && $urandom_range(0, 1) == 0) begin
          at = items[0][i].at + int'($urandom_range(1, 30));
          item.at = at;
          deferring = 1'b1;
          break;
        end
      end
      position = 0;
      while (position < items[1].size() && items[1][position].at < (deferring ? sent + 6 : at))
      begin
        position++;
      end
      while (!deferring && position < items[1].size() && items[1][position].at <= at + 2) begin
        at = items[1][position].at + 3;
        position++;
      end

      // B's tick arms that wait behind the re-arm merge into one, which keeps a boundary or a
      // switch of any of them
      while (deferring && position + 1 < items[1].size() && items[1][position + 1].at < at
             && items[1][position].cap.kind != REC_TOKEN
             && items[1][position].cap.tag.kind != TAG_TRIG
             && items[1][position + 1].cap.kind != REC_TOKEN
             && items[1][position + 1].cap.tag.kind != TAG_TRIG) begin
        items[1][position + 1].cap.tag.boundary |= items[1][position].cap.tag.boundary;
        if (items[1][position].cap.tag.epoch_switch
            && !items[1][position + 1].cap.tag.epoch_switch) begin
          items[1][position + 1].cap.tag.epoch_switch = 1'b1;
          items[1][position + 1].cap.tag.epoch = items[1][position].cap.tag.epoch;
          items[1][position + 1].cap.tag.gate = items[1][position].cap.tag.gate;
          items[1][position + 1].cfg = items[1][position].cfg;
        end
        items[1].delete(position);
      end
      if (deferring && position < items[1].size() && items[1][position].cap.kind != REC_TOKEN
          && items[1][position].cap.tag.kind != TAG_TRIG) begin
        items[1][position].cap.tag.late = 1'b1;
      end
      if (position > 0 && items[1][position - 1].at >= at - 2) begin
        at = items[1][position - 1].at + 3;
      end
      item.at = at;
      item.cfg = cfg[1];
      item.cap.kind = REC_STAMP;
      item.cap.tag = tag;
      item.cap.count = (position == 0) ? driven_count : items[1][position - 1].cap.count;
      item.cap.count = item.cap.count + step;
      item.cap.code = CODE_W'($urandom_range(0, TAPS));
      item.fine.fine = FINE_W'($urandom_range(0, FULL_FINE));
      for (int i = position; i < items[1].size(); i++) begin
        int earliest;
        earliest = ((i == position) ? at : items[1][i-1].at)
                 + (items[1][i].cap.tag.epoch_switch ? PAIR_SWITCH_SETTLE : 3);
        items[1][i].cap.count = items[1][i].cap.count + step;
        if (items[1][i].at < earliest) begin
          items[1][i].at = earliest;
        end
      end
      count[1] = count[1] + step;
      items[1].insert(position, item);
    endfunction

    // the records of the next tick, or of a start or stop
    function void next_tick();
      int a_at;
      int b_at;
      bit boundary;
      bit switch_arm;
      bit into_ti;
      tick_time += $urandom_range(40, 90);
      into_ti = 1'b0;

      if (!running) begin
        epoch = channel_source::take_shared_epoch();
        pair_mode = ($urandom_range(0, 2) == 0) ? MODE_RATIO : MODE_TI;
        cfg[0] = pair_cfg(0, 1'b1, 1'($urandom));
        cfg[1] = pair_cfg(1, 1'b1, 1'($urandom));
        push_token(0, tick_time, 1'b0);
        push_token(1, tick_time + $urandom_range(0, 2), 1'b0);
        running     = 1'b1;
        first_arm   = 1'b1;
        ticks       = 0;
        gate_length = $urandom_range(2, 5);
        return;
      end

      if (stop_pending) begin
        stop_pending = 1'b0;
        epoch = channel_source::take_shared_epoch();
        cfg[0] = pair_cfg(0, 1'b0, cfg[0].fall_edge);
        cfg[1] = pair_cfg(1, 1'b0, cfg[1].fall_edge);
        push_token(0, tick_time, 1'b1);
        push_token(1, tick_time + $urandom_range(0, 3), 1'b1);
        running = 1'b0;
        return;
      end

      tick_number = tick_number + 1'b1;
      boundary   = first_arm || ticks >= gate_length;
      switch_arm = 1'b0;
      if (boundary) begin
        ticks = 1;
        if (first_arm) begin
          gate = '0;
        end else if (change_pending) begin
          change_pending = 1'b0;
          epoch = channel_source::take_shared_epoch();
          if (pair_mode == MODE_RATIO && $urandom_range(0, 1) == 0) begin
            pair_mode = MODE_TI;
            into_ti = 1'b1;
          end
          cfg[0] = pair_cfg(0, 1'b1, ($urandom_range(0, 2) == 0) ? !cfg[0].fall_edge
                                                                 : cfg[0].fall_edge);
          cfg[1] = pair_cfg(1, 1'b1, ($urandom_range(0, 2) == 0) ? !cfg[1].fall_edge
                                                                 : cfg[1].fall_edge);
          gate = '0;
          gate_length = $urandom_range(2, 5);
          switch_arm = 1'b1;
        end else begin
          gate = gate + 1'b1;
        end
        first_arm = 1'b0;
      end else begin
        ticks++;
      end

      a_at = tick_time + $urandom_range(0, 3);
      // B in A's cycle, up to 3 cycles before it, 30 ns (3 cycles) after it, later, or after A's
      // next tick
      unique case ($urandom_range(0, 19))
        0, 1, 2: b_at = a_at;
        3, 4, 5: b_at = a_at - int'($urandom_range(1, 3));
        6, 7, 8: b_at = a_at + 3;
        9, 10: b_at = a_at + int'($urandom_range(60, 120));
        default: b_at = a_at + int'($urandom_range(0, 20));
      endcase
      // B's capture of the tick after such a switch often comes ahead of A's
      if (after_early_settings && !switch_arm && $urandom_range(0, 1) == 0) begin
        b_at = a_at - int'($urandom_range(1, 3));
      end
      after_early_settings = 1'b0;
      // B's last record before a commit, a re-arm or a late tick record, often comes after A's
      // switch stamp
      if (switch_arm && items[1].size() != 0 && $urandom_range(0, 1) == 0) begin
        int late;
        late = a_at + int'($urandom_range(1, 10));
        if (items[1][$].at < late) begin
          items[1][$].at = late;
        end
      end

      // On a switch from ratio into time interval A's arm often waits for its edge, so that B's
      // switch stamp and the answer to its re-arm come in before A's switch stamp. A's active
      // settings then change at the tick, as the core changes them, when no record of either
      // channel falls within the settle time of it.
      if (into_ti && $urandom_range(0, 1) == 0) begin
        int change_at;
        bit clear;
        a_at += int'($urandom_range(40, 70));
        change_at = (b_at < a_at) ? b_at : a_at;
        clear = 1'b1;
        for (int side = 0; side < 2; side++) begin
          for (int i = 0; i < items[side].size(); i++) begin
            if (items[side][i].at >= change_at - PAIR_SWITCH_SETTLE
                && items[side][i].at <= change_at) begin
              clear = 1'b0;
            end
          end
        end
        if (clear) begin
          settings_at.push_back(change_at);
          settings_cfg.push_back(cfg[0]);
          settings_epoch.push_back(epoch);
          after_early_settings = 1'b1;
        end
      end
      // A's arm waits for its edge now and then, so that B's capture of the tick and the answer
      // to its re-arm come before A's stamp
      if (pair_mode == MODE_TI && !switch_arm && pause_left == 0 && $urandom_range(0, 9) == 0)
      begin
        b_at = a_at - int'($urandom_range(1, 3));
        a_at += int'($urandom_range(20, 35));
      end

      void'(push_arm(0, a_at, boundary, switch_arm, $urandom_range(0, 24) == 0));
      if (pause_left > 0) begin
        // B's input has paused and its arm of an earlier tick is out, so this tick merges
        pause_left--;
        pause_boundary |= boundary;
        if (pause_left == 0) begin
          resume(a_at);
        end
      end else if (pair_mode == MODE_TI && !switch_arm && !change_pending && !stop_pending
                   && $urandom_range(0, 14) == 0) begin
        paused_item = push_arm(1, b_at, boundary, 1'b0, 1'b0);
        void'(items[1].pop_back());
        pause_left = $urandom_range(1, 3);
        pause_boundary = 1'b0;
      end else begin
        void'(push_arm(1, b_at, boundary, switch_arm, $urandom_range(0, 9) == 0));
      end

      if (pause_left != 0) begin
        // no commit or stop while B pauses
      end else if (!change_pending && $urandom_range(0, 7) == 0) begin
        change_pending = 1'b1;
      end else if ($urandom_range(0, 29) == 0) begin
        stop_pending = 1'b1;
      end
    endfunction

    // B's input resumes: the held capture comes near A's record of the latest tick, and the
    // merged arm of the ticks since then follows it with the late bit, its count one edge or a
    // few above
    local function void resume(int a_at);
      stimulus merged;
      int held_at;
      held_at = ($urandom_range(0, 3) == 0) ? a_at - int'($urandom_range(1, 3))
                                            : a_at + int'($urandom_range(1, 20));
      if (items[1].size() != 0 && held_at <= items[1][$].at + 2) begin
        held_at = items[1][$].at + 3;
      end
      paused_item.at = held_at;
      count[1] = count[1] + COUNT_W'($urandom_range(40, 160));
      paused_item.cap.count = count[1];
      items[1].push_back(paused_item);
      paused_item = null;
      merged = push_arm(1, held_at + int'($urandom_range(3, 15)), pause_boundary, 1'b0, 1'b0);
      count[1] = items[1][$ - 1].cap.count
               + (($urandom_range(0, 2) == 0) ? COUNT_W'($urandom_range(2, 4)) : COUNT_W'(1));
      merged.cap.count = count[1];
      merged.cap.tag.late = 1'b1;
    endfunction
  endclass

  // Directed time interval case of a commit that moves A's partner: channel 0 runs time interval
  // against channel 1 or 2, and every few ticks a commit hands B's role to the other channel,
  // which leaves its own schedule, while the old B goes onto its own. A holdoff of 185 cycles at
  // S = 200 keeps B re-armed for most of each tick, and on the tick before a move the old B's
  // last re-arm answers only after A's active partner has changed. The new B's switch stamp
  // often comes before A's. In two moves of three A's switch stamp and the new B's come 30 to 50
  // cycles late, and the old B's re-arm answer and its own switch stamp come in between, so that
  // they still meet A's waiting measurement. One epoch in three has a holdoff of 215 cycles,
  // past A's next tick, so that some of those answers come before the threshold, and one answer
  // in four is empty. In two of three moves without that window, or where the old B answers
  // early in it, the new B's switch arm waits behind an arm of its own schedule and captures its
  // next edge late, past A's threshold, one or two edges above the stamp of its own schedule
  // before it.
  // How the records of a move fall into the window before A's late switch stamp: the old
  // partner answers early, or late behind a record of the new partner's own schedule and the new
  // partner's switch stamp, or in the cycle of the new partner's switch stamp.
  typedef enum int {
    WINDOW_EARLY,
    WINDOW_LATE,
    WINDOW_SAME_CYCLE
  } window_kind_e;

  class move_source;
    localparam int unsigned CH_A = 0;
    localparam int TICK_CYCLES = 200;
    localparam int HOLDOFF_CYCLES = 185;
    localparam int LONG_HOLDOFF_CYCLES = 215;
    localparam int TICKS_PER_MOVE = 4;

    stimulus               items[3][$];
    logic [EPOCH_W-1:0]    epoch;
    logic [TICK_W-1:0]     tick_number;
    logic [TICK_W-1:0]     own_ticks[3];
    logic [COUNT_W-1:0]    count[3];
    logic [COUNT_W-1:0]    driven_count[3];
    logic [GATE_IDX_W-1:0] gate;
    kt_ch_cfg_t            cfg[3];
    int                    tick_time;
    int unsigned           ticks;
    int unsigned           partner;
    bit                    started;
    bit                    move_next;
    bit                    leave_next;
    int unsigned           last_partner;
    int                    late_a_at;
    int                    switch_at;
    int                    a_switch_at;
    bit                    window;
    bit                    late_switch;
    window_kind_e          window_kind;
    int unsigned           holdoff_cycles;
    int                    settings_at[$];
    kt_ch_cfg_t            settings_cfg[$];
    logic [EPOCH_W-1:0]    settings_epoch[$];

    // what the run reached
    int unsigned           moves;
    int unsigned           rearms_after_move;
    int unsigned           leaves;
    int unsigned           window_moves;
    int unsigned           window_answers;
    int unsigned           window_late;
    int unsigned           window_same_cycle;
    int unsigned           late_switches;

    function new(int start);
      tick_time = start;
      epoch = channel_source::take_shared_epoch();
      tick_number = TICK_W'({$urandom, $urandom});
      partner = 1;
      started = 1'b0;
      move_next = 1'b0;
      leave_next = 1'b0;
      last_partner = 1;
      late_a_at = 0;
      leaves = 0;
      switch_at = -1000;
      a_switch_at = -1000;
      window = 1'b0;
      window_kind = WINDOW_EARLY;
      holdoff_cycles = HOLDOFF_CYCLES;
      window_moves = 0;
      window_answers = 0;
      window_late = 0;
      window_same_cycle = 0;
      late_switch = 1'b0;
      late_switches = 0;
      ticks = 0;
      gate = '0;
      moves = 0;
      rearms_after_move = 0;
      for (int ch = 0; ch < 3; ch++) begin
        own_ticks[ch] = TICK_W'($urandom);
        count[ch] = COUNT_W'({$urandom, $urandom});
        driven_count[ch] = count[ch];
      end
    endfunction

    // the next record of a channel as it is driven
    function stimulus take(int ch);
      stimulus item;
      item = items[ch].pop_front();
      driven_count[ch] = item.cap.count;
      return item;
    endfunction

    local function kt_ch_cfg_t make_cfg(int ch, int unsigned b);
      kt_ch_cfg_t result;
      result = random_cfg(1'b1, 1'b0);
      result.fall_edge = 1'b0;
      if (ch == CH_A && b == CH_A) begin
        result.mode = MODE_RECIP;
        result.arm_source = ARM_OWN;
        result.partner = CH_W'(CH_A);
      end else if (ch == CH_A) begin
        result.mode = MODE_TI;
        result.arm_source = ARM_OWN;
        result.partner = CH_W'(b);
        result.holdoff = HOLDOFF_W'(holdoff_cycles);
      end else begin
        result.mode = MODE_RECIP;
        result.arm_source = (ch == b) ? ARM_PARTNER : ARM_OWN;
        result.partner = (ch == b) ? CH_W'(CH_A) : CH_W'(ch);
      end
      return result;
    endfunction

    local function stimulus record(int ch, int at, kt_rec_kind_e kind, bit switch_arm,
                                   bit boundary, logic [TICK_W-1:0] tick,
                                   logic [CH_W-1:0] tick_channel);
      stimulus item = new();
      if (items[ch].size() != 0 && at < items[ch][$].at + PAIR_SWITCH_SETTLE) begin
        at = items[ch][$].at + PAIR_SWITCH_SETTLE;
      end
      item.cap = '0;
      item.fine = kt_fine_t'($urandom);
      item.fine.uncal = 1'b0;
      item.fine.clamp = 1'b0;
      item.fine.fine = FINE_W'($urandom_range(0, FULL_FINE));
      item.at = at;
      item.gap = 0;
      item.cfg = cfg[ch];
      item.cap.kind = kind;
      item.cap.tag.kind = (kind == REC_TOKEN) ? TAG_SWITCH : TAG_MEAS;
      item.cap.tag.epoch = epoch;
      item.cap.tag.gate = gate;
      item.cap.tag.boundary = boundary;
      item.cap.tag.epoch_switch = switch_arm;
      item.cap.tag.tick = tick;
      item.cap.tag.tick_channel = tick_channel;
      if (kind == REC_STAMP) begin
        count[ch] = count[ch] + COUNT_W'($urandom_range(40, 160));
        item.cap.code = CODE_W'($urandom_range(0, TAPS));
      end
      item.cap.count = count[ch];
      items[ch].push_back(item);
      return item;
    endfunction

    // the records of the next tick of A, and of the other channels' own schedules
    function void next_tick();
      bit boundary;
      bit switch_arm;
      int a_at;
      int old_partner;
      logic [EPOCH_W-1:0] old_epoch;
      tick_time += TICK_CYCLES;
      if (!started) begin
        cfg[0] = make_cfg(0, partner);
        cfg[1] = make_cfg(1, partner);
        cfg[2] = make_cfg(2, partner);
        for (int ch = 0; ch < 3; ch++) begin
          void'(record(ch, tick_time + ch, REC_TOKEN, 1'b1, 1'b0, '0, '0));
        end
        started = 1'b1;
        return;
      end
      tick_number = tick_number + 1'b1;
      boundary = ticks % TICKS_PER_MOVE == 0;
      switch_arm = boundary && move_next;
      if (boundary) gate = switch_arm ? '0 : gate + 1'b1;
      ticks++;
      a_at = tick_time + 2;
      old_partner = int'(partner);
      old_epoch = epoch;
      if (switch_arm) begin
        move_next = 1'b0;
        moves++;
        epoch = channel_source::take_shared_epoch();
        holdoff_cycles = ($urandom_range(0, 2) == 0) ? LONG_HOLDOFF_CYCLES : HOLDOFF_CYCLES;
        if (leave_next) begin
          // A leaves time interval with its partner setting naming itself
          partner = 0;
          leave_next = 1'b0;
          leaves++;
        end else begin
          partner = (last_partner == 1) ? 2 : 1;
          last_partner = partner;
        end
        for (int ch = 0; ch < 3; ch++) cfg[ch] = make_cfg(ch, partner);
        // A's active settings change in its switch cycle, ahead of its switch record
        switch_at = tick_time + 4 + int'($urandom_range(0, 3));
        if (items[0].size() != 0 && items[0][$].at + PAIR_SWITCH_SETTLE > switch_at) begin
          switch_at = items[0][$].at + PAIR_SWITCH_SETTLE;
        end
        settings_at.push_back(late_a_at != 0 ? late_a_at - 2 : switch_at - 6);
        settings_cfg.push_back(cfg[0]);
        settings_epoch.push_back(epoch);
        late_a_at = 0;
        a_at = switch_at;
        window = old_partner != 0 && $urandom_range(0, 2) != 0;
        window_kind = WINDOW_EARLY;
        if (window) begin
          a_at = switch_at + int'($urandom_range(30, 50));
          window_moves++;
          if (partner != 0) window_kind = window_kind_e'($urandom_range(0, 2));
        end
        a_switch_at = a_at;
        late_switch = (!window || window_kind == WINDOW_EARLY) && partner != 0
            && old_partner != 0 && holdoff_cycles == HOLDOFF_CYCLES && $urandom_range(0, 2) != 0;

        // a capture of the new partner's own schedule, late, before its switch stamp
        if (window && window_kind == WINDOW_LATE) begin
          stimulus own;
          own_ticks[partner] = own_ticks[partner] + 1'b1;
          own = record(partner, switch_at + int'($urandom_range(2, 8)), REC_STAMP, 1'b0, 1'b0,
                       own_ticks[partner], CH_W'(partner));
          own.cap.tag.epoch = old_epoch;
          own.cap.tag.gate = items[partner].size() > 1 ? items[partner][$-1].cap.tag.gate : '0;
          own.cap.tag.late = 1'b1;
        end
      end else if (move_next && partner != 0 && (moves % 3) == 2) begin
        // On the tick before A leaves, A's stamp comes late, after A's active settings have
        // changed, so that it also arrives as a record of the partner A names, itself.
        a_at = tick_time + TICK_CYCLES - 3;
        late_a_at = a_at;
        leave_next = 1'b1;
      end
      void'(record(0, a_at, REC_STAMP, switch_arm, boundary, tick_number, CH_W'(CH_A)));
      for (int ch = 1; ch < 3; ch++) begin
        if (ch == partner) begin
          // the new B's switch stamp comes before A's half of the time, and always before it
          // when the old partner answers late
          int b_at;
          logic [COUNT_W-1:0] count_before;
          stimulus b_switch;
          b_at = tick_time + int'($urandom_range(3, 10));
          if (switch_arm) begin
            b_at = a_switch_at + (($urandom_range(0, 1) == 0) ? -3 : 3);
            if (window && window_kind != WINDOW_EARLY) b_at = a_switch_at - 3;
            if (late_switch) b_at = a_switch_at + HOLDOFF_CYCLES + int'($urandom_range(2, 8));
          end
          count_before = count[ch];
          b_switch = record(ch, b_at, REC_STAMP, switch_arm, boundary, tick_number, CH_W'(CH_A));
          if (switch_arm && late_switch) begin
            // the first one shows no skipped edge, later ones skip one edge now and then
            count[ch] = count_before + 1'b1;
            if (late_switches != 0 && $urandom_range(0, 3) == 0) count[ch] = count[ch] + 1'b1;
            b_switch.cap.count = count[ch];
            b_switch.cap.tag.late = 1'b1;
            late_switches++;
          end
        end else begin
          // a channel on its own schedule, half a tick later, or the old B's switch stamp
          // before A's late one
          int own_at;
          own_at = tick_time + TICK_CYCLES / 2;
          if (switch_arm && window && ch == old_partner) begin
            own_at = switch_at + int'($urandom_range(8, 20));
            if (window_kind != WINDOW_EARLY) own_at = a_switch_at + int'($urandom_range(4, 10));
          end
          // its switch falls on A's switching boundary, so the switch stamp carries the flag
          own_ticks[ch] = own_ticks[ch] + 1'b1;
          void'(record(ch, own_at, REC_STAMP, switch_arm, switch_arm, own_ticks[ch], CH_W'(ch)));
        end
      end
      if (ticks % TICKS_PER_MOVE == TICKS_PER_MOVE - 1) begin
        move_next = 1'b1;
      end
    endfunction

    // The answer to a re-arm of B, one edge after the stamp that asked for it. A re-arm of the
    // tick before a move answers after A's switch cycle, past the old measurement's threshold.
    function void trigger(int ch, kt_tag_t tag, int due);
      stimulus item;
      int at;
      int last;
      int position;
      bit empty;
      if (ch < 1 || ch > 2) return;
      at = due + int'($urandom_range(6, 30));
      empty = 1'b0;
      if (tag.epoch != epoch && switch_at > due && switch_at - due < TICK_CYCLES) begin
        at = switch_at + int'($urandom_range(2, 20));
        rearms_after_move++;

        // between A's active settings and its late switch stamp
        if (window) begin
          at = switch_at - 3 + int'($urandom_range(0, 20));
          empty = $urandom_range(0, 3) == 0;
          window_answers++;
          if (window_kind == WINDOW_LATE) begin
            at = a_switch_at - 1;
            empty = 1'b0;
            window_late++;
          end else if (window_kind == WINDOW_SAME_CYCLE) begin
            at = a_switch_at - 3;
            empty = 1'b0;
            window_same_cycle++;
          end
        end
      end
      position = 0;
      while (position < items[ch].size() && items[ch][position].at <= at) position++;
      if (position > 0 && items[ch][position - 1].at >= at - 2) at = items[ch][position - 1].at + 3;
      item = new();
      item.cap = '0;
      item.fine = kt_fine_t'($urandom);
      item.fine.uncal = 1'b0;
      item.fine.clamp = 1'b0;
      item.fine.fine = FINE_W'($urandom_range(0, FULL_FINE));
      item.at = at;
      item.cfg = (position > 0) ? items[ch][position - 1].cfg : cfg[ch];
      item.cap.kind = empty ? REC_EMPTY : REC_STAMP;
      item.cap.tag = tag;
      item.cap.code = empty ? '0 : CODE_W'($urandom_range(0, TAPS));
      item.cap.count = ((position > 0) ? items[ch][position - 1].cap.count : driven_count[ch])
          + COUNT_W'(!empty);

      // records behind it move up by its edge, and a tick arm that waited behind it is late
      last = at;
      for (int i = position; i < items[ch].size(); i++) begin
        items[ch][i].cap.count = items[ch][i].cap.count + COUNT_W'(!empty);
        if (items[ch][i].at <= last + 2) begin
          items[ch][i].at = last + 3;
          items[ch][i].cap.tag.late = items[ch][i].cap.tag.kind != TAG_TRIG;
        end
        last = items[ch][i].at;
      end
      count[ch] = count[ch] + COUNT_W'(!empty);
      items[ch].insert(position, item);
    endfunction
  endclass

  // Closed-loop records for pulse width and totalize gated by the partner. Each channel has an
  // input signal, a schedule (its own, or its partner's ticks) and a macro that holds one arm at
  // a time, and the testbench hands it every trigger the model expects, so that triggered arms
  // are answered as the core would see them. Channel 0 and 3 run pulse width, channel 2 counts
  // in totalize gated by channel 1, and commits change edges and modes, stop and restart.
  class loop_source;
    localparam int unsigned CHANNELS = NUM_CH;
    localparam real FINE_UNITS = 65536.0;

    stimulus               items[CHANNELS][$];
    kt_ch_cfg_t            cfg[CHANNELS];
    logic [EPOCH_W-1:0]    epoch[CHANNELS];
    bit                    running[CHANNELS];
    bit                    start_pending[CHANNELS];
    bit                    stop_pending[CHANNELS];
    bit                    change_pending[CHANNELS];
    kt_ch_cfg_t            next_cfg[CHANNELS];
    logic [EPOCH_W-1:0]    next_epoch[CHANNELS];

    // schedule of a channel on its own ticks
    int                    next_tick[CHANNELS];
    int unsigned           ticks[CHANNELS];
    bit                    first_arm[CHANNELS];
    bit                    start_switch[CHANNELS];
    logic [GATE_IDX_W-1:0] gate[CHANNELS];

    // macro: the cycle from which it can be armed again, and what waits for it
    int                    free_at[CHANNELS];
    int                    last_switch[CHANNELS];
    bit                    tick_waiting[CHANNELS];
    kt_tag_t               tick_tag[CHANNELS];
    kt_tag_t               trig_tag[CHANNELS][$];
    int                    trig_from[CHANNELS][$];
    // tick count of each channel's own schedule, carried by the tick arms that follow it
    logic [TICK_W-1:0]     tick_count[CHANNELS];

    // With the hold on, a tick waits while a trigger is on its way, as in the core. With it
    // off, ticks race the triggers, which the sequencer must still survive.
    bit                    hold[CHANNELS];

    // input signal: rising edges every period from phase, falling edges width later, with a
    // jitter of up to a tenth of a cycle, and a stretch without edges now and then
    real                   period[CHANNELS];
    real                   width[CHANNELS];
    real                   phase[CHANNELS];
    real                   dead_from[CHANNELS];
    real                   dead_to[CHANNELS];
    logic [COUNT_W-1:0]    count_base[CHANNELS];
    int                    now;

    function new(int start);
      now = start;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        running[ch]        = 1'b0;
        start_pending[ch]  = 1'b1;
        stop_pending[ch]   = 1'b0;
        change_pending[ch] = 1'b0;
        free_at[ch]        = start;
        last_switch[ch]    = start;
        tick_waiting[ch]   = 1'b0;
        tick_count[ch]     = '0;
        start_switch[ch]   = 1'b0;
        dead_from[ch]      = 0.0;
        dead_to[ch]        = 0.0;
        count_base[ch]     = COUNT_W'({$urandom, $urandom});
        period[ch]         = 20.0;
        phase[ch]          = real'(start);
        new_signal(ch);
        cfg[ch] = draw_cfg(ch, 1'b1, 1'($urandom));
        epoch[ch] = '0;
      end
    endfunction

    // A new signal keeps the event count rising: its first edge counts one above the old count.
    local function void new_signal(int ch);
      count_base[ch] = count_base[ch] + COUNT_W'(longint'((real'(now) - phase[ch]) / period[ch]) + 2);
      period[ch] = real'($urandom_range(120, 600)) / 10.0;
      width[ch]  = period[ch] * real'($urandom_range(15, 85)) / 100.0;
      phase[ch]  = real'(now) + real'($urandom_range(0, 1000)) / 100.0;
    endfunction

    local function kt_ch_cfg_t draw_cfg(int ch, bit enable, bit fall_edge);
      kt_ch_cfg_t result;
      result            = random_cfg(enable, fall_edge);
      result.arm_source = ARM_OWN;
      result.partner    = CH_W'(ch);
      result.sample     = SAMPLE_W'($urandom_range(100, 260));
      result.gate       = GATE_W'($urandom_range(1, 4));
      result.timeout    = TIMEOUT_W'($urandom_range(90, 200));
      unique case (ch)
        0, 3: result.mode = ($urandom_range(0, 5) == 0) ? MODE_RECIP : MODE_PULSE;
        1: result.mode = MODE_RECIP;
        default: begin
          result.mode = MODE_TOTAL;
          if ($urandom_range(0, 5) != 0) begin
            result.arm_source = ARM_PARTNER;
            result.partner    = CH_W'(1);
          end
        end
      endcase
      return result;
    endfunction

    local function bit follows(int ch);
      return cfg[ch].arm_source == ARM_PARTNER;
    endfunction

    // edge k of a kind: rising edge k, or the falling edge after it
    local function real edge_time(int ch, longint k, bit fall);
      real jitter;
      jitter = real'($urandom_range(0, 200)) / 1000.0 - 0.1;
      return phase[ch] + real'(k) * period[ch] + (fall ? width[ch] : 0.0) + jitter;
    endfunction

    // the first edge of a kind after a time, or the second when the macro misses one
    local function bit find_edge(int ch, real after, bit fall, output real at,
                                 output logic [COUNT_W-1:0] count);
      longint k;
      int misses;
      misses = ($urandom_range(0, 9) == 0) ? 1 : 0;
      k = longint'((after - phase[ch]) / period[ch]) - 2;
      forever begin
        at = edge_time(ch, k, fall);
        if (at > after && !(at >= dead_from[ch] && at < dead_to[ch])) begin
          if (misses == 0) break;
          misses--;
        end
        k++;
      end
      count = count_base[ch] + COUNT_W'(k + 1);
      return 1'b1;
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

    // an arm in cycle a, answered by a stamp or, after the timeout, an empty record
    local function void arm(int ch, kt_tag_t tag);
      stimulus item;
      real at;
      logic [COUNT_W-1:0] count;
      int sample;
      void'(find_edge(ch, real'(now) + 1.0, tag.fall_edge, at, count));
      sample = int'($floor(at)) + 1;
      item = blank(ch, sample + FE_LATENCY_DEFAULT);
      item.cap.tag = tag;
      if (sample > now + int'(cfg[ch].timeout)) begin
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
      if (tag.epoch_switch) begin
        last_switch[ch] = item.at;
      end
    endfunction

    local function void push_token(int ch, bit stop);
      stimulus item;
      item = blank(ch, now + 1);
      item.cap.kind = REC_TOKEN;
      item.cap.tag.kind = TAG_SWITCH;
      item.cap.tag.epoch = epoch[ch];
      item.cap.tag.epoch_switch = 1'b1;
      item.cap.tag.stop = stop;
      item.cap.tag.fall_edge = cfg[ch].fall_edge;
      item.cap.tag.stream = cfg[ch].stream;
      items[ch].push_back(item);
      free_at[ch] = now + 2;
      last_switch[ch] = now + 1;
    endfunction

    // a tick of the schedule the channel follows, merged into a waiting one
    local function void tick(int ch, bit boundary, bit switch_arm, logic [GATE_IDX_W-1:0] index);
      kt_tag_t tag;
      tag = '0;
      tag.kind = TAG_MEAS;
      tag.epoch = epoch[ch];
      tag.gate = index;
      tag.boundary = boundary || (tick_waiting[ch] && tick_tag[ch].boundary);
      tag.epoch_switch = switch_arm || (tick_waiting[ch] && tick_tag[ch].epoch_switch);
      tag.fall_edge = cfg[ch].fall_edge;
      tag.stream = cfg[ch].stream;
      tick_waiting[ch] = 1'b1;
      tick_tag[ch] = tag;
    endfunction

    // Triggers are known when their record is driven, before they reach the timebase, so they
    // are kept in order with the cycle from which each may arm.
    function void trigger(int ch, kt_tag_t tag, int due);
      if (!running[ch]) return;
      trig_tag[ch].push_back(tag);
      trig_from[ch].push_back(due + 1);
    endfunction

    local function bit idle(int ch);
      return now >= free_at[ch] && trig_tag[ch].size() == 0 && !tick_waiting[ch];
    endfunction

    // one cycle of every channel; pairs 1 and 2 start, switch and stop together
    function void step(int cycle);
      bit boundary[CHANNELS];
      bit switching[CHANNELS];
      now = cycle;

      for (int ch = 0; ch < CHANNELS; ch++) begin
        boundary[ch]  = 1'b0;
        switching[ch] = 1'b0;
        if (!running[ch] || follows(ch) || now != next_tick[ch]) continue;
        next_tick[ch] = now + int'(cfg[ch].sample);
        if (first_arm[ch] || ticks[ch] >= int'(cfg[ch].gate)) begin
          boundary[ch] = 1'b1;
          ticks[ch] = 1;
          if (first_arm[ch]) begin
            gate[ch] = '0;
          end else if (change_pending[ch]) begin
            switching[ch] = 1'b1;
          end else begin
            gate[ch] = gate[ch] + 1'b1;
          end
          first_arm[ch] = 1'b0;
        end else begin
          ticks[ch]++;
        end
      end

      // commits at a boundary; a channel that follows switches with its partner
      for (int ch = 0; ch < CHANNELS; ch++) begin
        int owner;
        owner = follows(ch) ? int'(cfg[ch].partner) : ch;
        if (!running[ch] || now != next_tick[owner] - int'(cfg[owner].sample)) continue;
        if (owner != ch) begin
          boundary[ch] = boundary[owner];
          switching[ch] = switching[owner] && change_pending[ch];
          gate[ch] = gate[owner];
        end
        if (switching[ch]) begin
          cfg[ch] = next_cfg[ch];
          epoch[ch] = next_epoch[ch];
          change_pending[ch] = 1'b0;
          gate[ch] = '0;
          next_tick[ch] = now + int'(cfg[ch].sample);
        end
      end
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (running[ch] && !follows(ch) && now == next_tick[ch] - int'(cfg[ch].sample)) begin
          tick_count[ch]++;
        end
      end
      for (int ch = 0; ch < CHANNELS; ch++) begin
        int owner;
        owner = (running[ch] && follows(ch)) ? int'(cfg[ch].partner) : ch;
        if (running[ch] && now == next_tick[owner] - int'(cfg[owner].sample)) begin
          tick(ch, boundary[owner] || boundary[ch], switching[ch] || start_switch[ch],
               gate[owner]);
          tick_tag[ch].tick         = tick_count[owner];
          tick_tag[ch].tick_channel = CH_W'(owner);
          start_switch[ch] = 1'b0;
        end
      end

      // arms: a waiting trigger first, then the tick
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (!running[ch] || now < free_at[ch]) continue;
        if (trig_tag[ch].size() != 0 && now >= trig_from[ch][0]) begin
          void'(trig_from[ch].pop_front());
          arm(ch, trig_tag[ch].pop_front());
        end else if (tick_waiting[ch] && !(hold[ch] && trig_tag[ch].size() != 0)) begin
          tick_waiting[ch] = 1'b0;
          arm(ch, tick_tag[ch]);
        end
      end

      // stops, when nothing is outstanding, and restarts
      for (int ch = 0; ch < CHANNELS; ch++) begin
        int other;
        other = (ch == 1) ? 2 : (ch == 2) ? 1 : ch;
        // A commit is accepted only after the marker of the last one, so a stop never follows a
        // switch record before the sequencer has loaded its settings.
        if (running[ch] && stop_pending[ch] && idle(ch) && idle(other)
            && now >= last_switch[ch] + 12 && now >= last_switch[other] + 12) begin
          logic [EPOCH_W-1:0] stop_epoch;
          stop_epoch = channel_source::take_shared_epoch();
          for (int side = 0; side < CHANNELS; side++) begin
            if (side != ch && side != other) continue;
            stop_pending[side] = 1'b0;
            change_pending[side] = 1'b0;
            running[side] = 1'b0;
            tick_waiting[side] = 1'b0;
            epoch[side] = stop_epoch;
            cfg[side].enable = 1'b0;
            push_token(side, 1'b1);
          end
          start_pending[ch] = 1'b1;
          start_pending[other] = 1'b1;
        end else if (!running[ch] && start_pending[ch] && now >= free_at[ch] + 40
                     && (ch == other || (!running[other] && now >= free_at[other] + 40))
                     && ch <= other) begin
          logic [EPOCH_W-1:0] start_epoch;
          start_epoch = channel_source::take_shared_epoch();
          for (int side = 0; side < CHANNELS; side++) begin
            if (side != ch && side != other) continue;
            start_pending[side] = 1'b0;
            running[side] = 1'b1;
            hold[side] = 1'($urandom);
            epoch[side] = start_epoch;
            cfg[side] = draw_cfg(side, 1'b1, 1'($urandom));

            // a channel that follows its partner starts with the partner's first tick, which
            // carries its switch, and no token
            if (follows(side)) begin
              start_switch[side] = 1'b1;
            end else begin
              push_token(side, 1'b0);
            end
            first_arm[side] = 1'b1;
            ticks[side] = 0;
            next_tick[side] = now + 2;
          end
          if (ch == 1 && cfg[2].arm_source == ARM_PARTNER) begin
            next_tick[2] = now + 2;
          end
        end
      end

      // new commits, signal changes and dropouts
      for (int ch = 0; ch < CHANNELS; ch++) begin
        int other;
        other = (ch == 1) ? 2 : (ch == 2) ? 1 : ch;
        if (!running[ch] || change_pending[ch] || stop_pending[ch] || ch > other) continue;
        if ($urandom_range(0, 2999) == 0) begin
          stop_pending[ch] = 1'b1;
          stop_pending[other] = 1'b1;
        end else if ($urandom_range(0, 1499) == 0) begin
          logic [EPOCH_W-1:0] change_epoch;
          change_epoch = channel_source::take_shared_epoch();
          for (int side = 0; side < CHANNELS; side++) begin
            if (side != ch && side != other) continue;
            change_pending[side] = 1'b1;
            next_epoch[side] = change_epoch;
            next_cfg[side] = draw_cfg(side, 1'b1, ($urandom_range(0, 1) == 0) ?
                                      !cfg[side].fall_edge : cfg[side].fall_edge);
          end

          // the counted channel keeps its arm source until it restarts
          if (ch == 1) begin
            next_cfg[2].arm_source = cfg[2].arm_source;
            next_cfg[2].partner = cfg[2].partner;
          end
        end
      end
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if ($urandom_range(0, 3999) == 0) begin
          new_signal(ch);
        end else if ($urandom_range(0, 2999) == 0) begin
          dead_from[ch] = real'(now);
          dead_to[ch] = real'(now + $urandom_range(150, 600));
        end
      end
    endfunction
  endclass

  typedef enum int {
    GATE_IDLE,
    GATE_WAIT,
    GATE_OPEN
  } model_state_e;

  // a closed gate as a partner's sequencer sees it, with the tick of the partner's record before
  // the one that closed it
  typedef struct {
    bit                    none;
    bit                    several;
    logic [EPOCH_W-1:0]    epoch;
    logic [GATE_IDX_W-1:0] gate;
    kt_result_flags_t      flags;
    logic [COUNT_W-1:0]    delta_count;
    logic [TS_W-1:0]       delta_time;
    bit                    previous_known;
    bit                    previous_ours;
    logic [TICK_W-1:0]     previous_tick;
  } model_close_t;

  // a re-arm with the cycle it must appear in
  typedef struct {
    kt_tag_t     tag;
    logic [CH_W-1:0] target;
    int          due;
  } trig_expect_t;

  // a regression sample with the cycle it must appear in
  typedef struct {
    kt_lsq_sample_t sample;
    kt_job_t        meta;
    int             due;
  } lsq_expect_t;

  // One channel's expected behaviour, written from the sequencing rules. A gate
  // is kept as the list of its stamps and every job field is worked out from
  // that list when the gate closes.
  class channel_model;
    logic [CH_W-1:0]       channel;
    model_state_e          state;
    kt_stamp_t             gate_stamps[$];
    bit                    gate_gap;
    bit                    gate_marked;
    bit                    wait_after_boundary;
    kt_mode_e              mode;
    bit                    enabled;
    bit                    fall_edge;
    logic [CH_W-1:0]       partner;
    kt_arm_source_e        arm_source;
    logic [HOLDOFF_W-1:0]  holdoff;
    logic [EPOCH_W-1:0]    epoch;
    logic [FTB_W-1:0]      ftb;
    logic [NOMINAL_W-1:0]  nominal;
    logic [BLOCK_W-1:0]    block;

    kt_fin_job_t           jobs[$];
    bit                    releases[$];
    bit                    no_signals[$];
    lsq_expect_t           samples[$];
    model_close_t          closes[$];
    int unsigned           seen[CASE_COUNT];
    int                    last_job_record;
    int                    record_index;

    // ratio: the gate waiting for the partner's, and the kept partner's gates not yet used and
    // its latest position
    bit                    pending;
    kt_fin_job_t           pending_job;
    bit                    pending_several;
    logic [CH_W-1:0]       pending_partner;
    bit                    pending_ticked;
    logic [TICK_W-1:0]     pending_tick;
    bit                    closing_ticked;
    logic [TICK_W-1:0]     closing_tick;
    model_close_t          partner_gates[$];
    bit                    kept_valid;
    logic [CH_W-1:0]       kept_source;
    bit                    position_valid;
    logic [EPOCH_W-1:0]    position_epoch;
    logic [GATE_IDX_W-1:0] position_gate;
    bit                    position_left;
    bit                    position_token;
    bit                    position_ours;
    bit                    compared_pop;

    // Ticks of the partner's latest record and of its latest record that is no switch. A record of
    // the partner, or a new waiting gate, keeps the tick compare out for a cycle.
    bit                    previous_known;
    bit                    previous_ours;
    logic [TICK_W-1:0]     previous_tick;
    bit                    latest_known;
    bit                    latest_tick_ours;
    logic [TICK_W-1:0]     latest_tick;
    bit                    tick_stale;

    // this channel's own position, as its record of the cycle gives it to a ratio partner
    bit                    located;
    logic [EPOCH_W-1:0]    located_epoch;
    logic [GATE_IDX_W-1:0] located_gate;
    bit                    located_boundary;
    bit                    located_switch;
    bit                    located_ticked;
    logic [TICK_W-1:0]     located_tick;
    logic [CH_W-1:0]       located_tick_channel;

    // time interval: the measurement waiting for B and the gate's figures
    bit                    waiting;
    logic [TS_W-1:0]       waiting_ts;
    logic [TS_W-1:0]       threshold;
    logic [COUNT_W-1:0]    used;
    logic [SAMPLES_W-1:0]  ambiguous;
    logic [TS_W-1:0]       minimum;
    logic [TS_W-1:0]       maximum;
    bit                    waiting_uncal;
    bit                    waiting_clamp;
    bit                    interval_uncal;
    bit                    interval_clamp;
    bit                    a_tick_empty;
    logic [TICK_W-1:0]     latest;
    bit                    latest_ours;
    int                    b_source;
    bit                    moved;
    bit                    paused;
    bit                    total_waiting;
    int                    old_partner_cycle;
    bit                    old_partner_waiting;
    trig_expect_t          triggers[$];

    // gate-by-partner totalize: ticks of the latest own tick record and of the latest answer
    logic [TICK_W-1:0]     own_tick;
    logic [CH_W-1:0]       own_tick_channel;
    logic [TICK_W-1:0]     answered_tick;
    logic [CH_W-1:0]       answered_tick_channel;
    bit                    behind;

    // pulse width: the measurement, the triggers not yet answered and the open gate's sums
    int unsigned           pulse_phase;
    int unsigned           pulse_pending;
    kt_stamp_t             pulse_r1;
    kt_stamp_t             pulse_f;
    logic [PULSE_SUM_W-1:0] sum_width;
    logic [PULSE_SUM_W-1:0] sum_period;
    logic [COUNT_W-1:0]    pulse_n;

    function new(int unsigned channel);
      this.channel    = CH_W'(channel);
      state           = GATE_IDLE;
      gate_gap        = 1'b0;
      gate_marked     = 1'b0;
      wait_after_boundary = 1'b0;
      mode            = MODE_RECIP;
      fall_edge       = 1'b0;
      partner         = CH_W'(channel);
      arm_source      = ARM_OWN;
      epoch           = '0;
      ftb             = FTB_RESET;
      nominal         = NOMINAL_RESET;
      block           = BLOCK_RESET;
      last_job_record = -10;
      record_index    = 0;
      pending         = 1'b0;
      kept_valid      = 1'b0;
      kept_source     = '0;
      position_valid  = 1'b0;
      position_epoch  = '0;
      position_gate   = '0;
      position_left   = 1'b0;
      position_token  = 1'b0;
      position_ours   = 1'b0;
      compared_pop    = 1'b0;
      pending_ticked  = 1'b0;
      pending_tick    = '0;
      closing_ticked  = 1'b0;
      closing_tick    = '0;
      previous_known  = 1'b0;
      previous_ours   = 1'b0;
      previous_tick   = '0;
      latest_known    = 1'b0;
      latest_tick_ours = 1'b0;
      latest_tick     = '0;
      tick_stale      = 1'b1;
      located         = 1'b0;
      located_epoch   = '0;
      located_gate    = '0;
      located_boundary = 1'b0;
      located_switch  = 1'b0;
      located_ticked  = 1'b0;
      located_tick    = '0;
      located_tick_channel = '0;
      holdoff         = '0;
      waiting         = 1'b0;
      used            = '0;
      ambiguous       = '0;
      minimum         = '0;
      maximum         = '0;
      waiting_uncal   = 1'b0;
      waiting_clamp   = 1'b0;
      interval_uncal  = 1'b0;
      interval_clamp  = 1'b0;
      a_tick_empty    = 1'b0;
      latest          = '0;
      latest_ours     = 1'b0;
      b_source        = -1;
      moved           = 1'b0;
      paused          = 1'b0;
      total_waiting   = 1'b0;
      old_partner_cycle = -1;
      old_partner_waiting = 1'b0;
      own_tick        = '0;
      own_tick_channel = '0;
      answered_tick   = '0;
      answered_tick_channel = '0;
      behind          = 1'b0;
      pulse_phase     = 0;
      pulse_pending   = 0;
      sum_width       = '0;
      sum_period      = '0;
      pulse_n         = '0;
      foreach (seen[i]) seen[i] = 0;
    endfunction

    // this channel's own part of the quiet bit for background calibration
    function bit own_quiet();
      if (pulse_phase != 0) return 0;
      if (!by_partner()) return 1;
      return !total_waiting && !behind && answered_tick_channel == own_tick_channel;
    endfunction

    function bit by_partner();
      return enabled && mode == MODE_TOTAL && arm_source == ARM_PARTNER;
    endfunction

    local function void expect_trigger(kt_tag_t from, bit fall, logic [CH_W-1:0] target,
                                       int record_cycle);
      kt_tag_t tag;
      tag = from;
      tag.kind = TAG_TRIG;
      tag.boundary = 1'b0;
      tag.epoch_switch = 1'b0;
      tag.stop = 1'b0;
      tag.fall_edge = fall;
      triggers.push_back('{tag: tag, target: target, due: record_cycle + TRIGGER_LATENCY});
    endfunction

    // One record against the pulse width measurement, after the gate rules and any switch.
    // The products are written out here in full width and taken modulo 2^88.
    local function void take_pulse(kt_stamp_t stamp, int record_cycle);
      bit trig;
      bit last;
      bit pulse_on;
      // only TRIG records of the loaded epoch answer this channel's triggers
      trig = stamp.tag.kind == TAG_TRIG && stamp.tag.epoch == epoch;
      last = trig && pulse_pending == 1;
      pulse_on = enabled && mode == MODE_PULSE;
      if (stamp.tag.epoch_switch) pulse_pending = 0;
      if (stamp.kind == REC_STAMP && stamp.tag.kind == TAG_TRIG && !trig && pulse_on) begin
        seen[CASE_PULSE_OTHER_EPOCH]++;
      end
      if (trig && pulse_pending != 0) begin
        pulse_pending--;
      end
      if (stamp.kind == REC_STAMP && trig && !last && pulse_on) begin
        seen[CASE_PULSE_STALE]++;
      end

      if (stamp.kind == REC_STAMP && stamp.tag.kind != TAG_TRIG && pulse_on) begin
        if (pulse_phase != 0) begin
          seen[CASE_PULSE_NEW_TICK]++;
        end
        pulse_r1 = stamp;
        pulse_phase = 1;
        pulse_pending++;
        expect_trigger(stamp.tag, !stamp.tag.fall_edge, channel, record_cycle);
      end else if (last && stamp.kind == REC_STAMP && pulse_on && pulse_phase == 1) begin
        pulse_f = stamp;
        pulse_phase = 2;
        pulse_pending++;
        expect_trigger(stamp.tag, pulse_r1.tag.fall_edge, channel, record_cycle);
      end else if (last && stamp.kind == REC_STAMP && pulse_on && pulse_phase == 2) begin
        logic [31:0] periods;
        logic [31:0] width_periods;
        logic [TS_W-1:0] width_span;
        logic [TS_W-1:0] period_span;
        logic [127:0] product;
        periods = 32'(stamp.count - pulse_r1.count);
        width_periods = 32'(pulse_f.count - pulse_r1.count - COUNT_W'(pulse_r1.tag.fall_edge));
        width_span = pulse_f.ts - pulse_r1.ts;
        period_span = stamp.ts - pulse_r1.ts;
        product = 128'(periods) * 128'(width_span) - 128'(width_periods) * 128'(period_span);
        sum_width = sum_width + PULSE_SUM_W'(product);
        sum_period = sum_period + PULSE_SUM_W'(period_span);
        pulse_n = pulse_n + COUNT_W'(periods);
        seen[CASE_PULSE_DONE]++;
        if (periods != 1 || width_periods != 0) begin
          seen[CASE_PULSE_SKIPPED]++;
        end
        pulse_phase = 0;
      end else if (!pulse_on) begin
        pulse_phase = 0;
      end else if (stamp.kind == REC_EMPTY && stamp.tag.kind == TAG_TRIG && !trig) begin
        // an old-epoch re-arm timing out leaves the measurement alone
        if (pulse_phase != 0 && state == GATE_OPEN) seen[CASE_STALE_TRIG_PULSE]++;
      end else if (stamp.kind != REC_STAMP) begin
        if (pulse_phase != 0) begin
          seen[CASE_PULSE_EMPTY]++;
        end
        if (stamp.kind == REC_EMPTY && !stamp.flags.by_stop) begin
          if (stamp.tag.kind != TAG_TRIG) begin
            seen[CASE_PULSE_R1_TIMEOUT]++;
          end else if (last && pulse_phase == 1) begin
            seen[CASE_PULSE_F_TIMEOUT]++;
          end else if (last && pulse_phase == 2) begin
            seen[CASE_PULSE_R2_TIMEOUT]++;
          end
        end
        pulse_phase = 0;
      end
      if (stamp.kind == REC_TOKEN) begin
        pulse_pending = 0;
      end
    endfunction

    // what timestamp assembly must make of a record
    static function kt_stamp_t assemble(kt_cap_t cap, kt_fine_t fine);
      kt_stamp_t stamp;
      logic [TS_W-1:0] whole;
      whole = {cap.sample_cycle, 16'h0000};
      stamp.kind = cap.kind;
      stamp.tag = cap.tag;
      stamp.count = cap.count;
      stamp.flags.overrange = cap.overrange;
      stamp.flags.spacing = cap.spacing;
      stamp.flags.by_stop = cap.by_stop;
      if (cap.kind == REC_STAMP) begin
        stamp.ts = whole - TS_W'(fine.fine);
        stamp.flags.uncal = fine.uncal;
        stamp.flags.clamp = fine.clamp;
        stamp.flags.bank = fine.bank;
      end else begin
        stamp.ts = whole;
        stamp.flags.uncal = 1'b0;
        stamp.flags.clamp = 1'b0;
        stamp.flags.bank = 1'b0;
      end
      return stamp;
    endfunction

    local function void open_gate(kt_stamp_t stamp, bit gap);
      used      = '0;
      ambiguous = '0;
      minimum   = '0;
      maximum   = '0;
      interval_uncal = 1'b0;
      interval_clamp = 1'b0;
      gate_stamps.delete();
      gate_stamps.push_back(stamp);
      gate_gap = gap;
      if (gap && wait_after_boundary) seen[CASE_GAP_AFTER_TIMEOUT_BOUNDARY]++;
      wait_after_boundary = 1'b0;
      gate_marked = 1'b0;
      state = GATE_OPEN;
    endfunction

    local function void push_job(kt_fin_job_t job);
      jobs.push_back(job);
      if (last_job_record == record_index - 1) begin
        seen[CASE_BACK_TO_BACK_JOBS]++;
      end
      last_job_record = record_index;
    endfunction

    // the waiting ratio gate leaves without its partner's
    local function void leave_alone();
      kt_fin_job_t job;
      job = pending_job;
      job.meta.kind = JOB_PASS;
      job.meta.flags.no_data = 1'b1;
      job.meta.flags.no_signal = 1'b1;
      job.meta.delta_count = '0;
      job.meta.delta_time = '0;
      push_job(job);
      pending = 1'b0;
    endfunction

    // the closed gate's job fields; the closing stamp is the last of the list
    local function kt_job_t close_gate(kt_result_flags_t cause, bit reserved);
      kt_job_t job;
      model_close_t offered;
      kt_result_flags_t gate_flags;
      int unsigned size;
      int unsigned last;
      size = gate_stamps.size();
      last = size - 1;
      job = '0;
      job.kind = (size >= 2) ? JOB_RECIP : JOB_PASS;
      job.channel = channel;
      job.mode = mode;
      job.epoch = epoch;
      job.gate = gate_stamps[0].tag.gate;
      job.reserved = reserved;
      job.samples = SAMPLES_W'(size);
      job.delta_count = gate_stamps[last].count - gate_stamps[0].count;
      job.delta_time = gate_stamps[last].ts - gate_stamps[0].ts;
      job.open_ts = gate_stamps[0].ts;
      job.ftb = ftb;
      job.nominal = nominal;
      job.block = block;
      job.flags = cause;
      job.flags.missed = gate_marked;
      if (gate_marked && !cause.no_signal && !cause.partial) seen[CASE_MARKED_CLOSE]++;
      job.flags.gap = gate_gap;
      job.flags.no_data = (mode == MODE_PULSE) ? pulse_n == 0 : size < 2;
      job.flags.uncal = gate_stamps[0].flags.uncal || gate_stamps[last].flags.uncal;
      job.flags.clamp = gate_stamps[0].flags.clamp || gate_stamps[0].flags.overrange
                     || gate_stamps[last].flags.clamp || gate_stamps[last].flags.overrange;
      for (int i = 1; i < size; i++) begin
        if (gate_stamps[i].flags.spacing) begin
          job.flags.spacing = 1'b1;
        end
      end
      gate_flags = job.flags;

      // a missed gate that is otherwise clean keeps its exact value
      if (gate_marked && !(job.flags.partial || job.flags.no_signal || job.flags.no_data
                           || job.flags.short_gate || job.flags.gap || job.flags.spacing)) begin
        if (mode == MODE_RECIP) seen[CASE_MISSED_CLEAN_RECIP]++;
        if (mode == MODE_LSQ) seen[CASE_MISSED_CLEAN_LSQ]++;
      end

      if (mode == MODE_TI) begin
        job.kind = (used != 0) ? JOB_RECIP : JOB_PASS;
        job.flags.no_data = used == 0;
        job.flags.ambiguous = ambiguous != 0;
        if ((interval_uncal && !job.flags.uncal) || (interval_clamp && !job.flags.clamp)) begin
          seen[CASE_TI_INTERVAL_FLAGS]++;
        end
        job.flags.uncal = job.flags.uncal || interval_uncal;
        job.flags.clamp = job.flags.clamp || interval_clamp;
        job.samples = ambiguous;
        job.delta_count = used;
        job.delta_time = minimum;
        job.open_ts = maximum;
        seen[(used != 0) ? CASE_TI_GATE_RESULT : CASE_TI_NO_INTERVAL]++;
      end

      offered = '{none: 1'b0, several: size >= 2, epoch: epoch, gate: job.gate,
                  flags: gate_flags, delta_count: gate_stamps[last].count - gate_stamps[0].count,
                  delta_time: gate_stamps[last].ts - gate_stamps[0].ts, previous_known: 1'b0,
                  previous_ours: 1'b0, previous_tick: '0};
      closes.push_back(offered);

      // a gate that closes forces a waiting ratio gate out first
      if (pending) begin
        seen[CASE_RATIO_FORCED]++;
        leave_alone();
      end

      unique case (mode)
        MODE_RECIP, MODE_TOTAL: begin
          push_job('{meta: job, operands: '0});
          if (mode == MODE_TOTAL && size >= 2) begin
            seen[by_partner() ? CASE_TOTAL_PARTNER_GATE : CASE_TOTAL_JOB]++;
          end
        end
        MODE_PULSE: begin
          kt_pulse_ops_t ops;
          ops = '{sum_period: sum_period, sum_width: sum_width, n: pulse_n};
          job.kind = (pulse_n != 0) ? JOB_RECIP : JOB_PASS;
          if (pulse_n == 0) begin
            ops = '0;
            seen[CASE_PULSE_NO_DATA]++;
          end
          if (cause.partial) begin
            seen[CASE_PULSE_STOP]++;
          end
          if (cause.short_gate) begin
            seen[CASE_PULSE_EDGE_CHANGE]++;
          end
          push_job('{meta: job, operands: OPERAND_W'(ops)});
          sum_width = '0;
          sum_period = '0;
          pulse_n = '0;
        end
        MODE_RATIO: begin
          pending         = 1'b1;
          pending_job     = '{meta: job, operands: '0};
          pending_several = size >= 2;
          pending_partner = partner;
          pending_ticked  = closing_ticked;
          pending_tick    = closing_tick;
          tick_stale      = 1'b1;
        end
        MODE_RAW: begin
          if (reserved) begin
            releases.push_back(1'b1);
            seen[CASE_RAW_SWITCH]++;
          end
        end
        default: ;
      endcase
      gate_stamps.delete();
      return job;
    endfunction

    // a before b, by the sign of the wrapped difference
    local function bit tick_before(logic [TICK_W-1:0] a, logic [TICK_W-1:0] b);
      logic [TICK_W-1:0] difference;
      difference = a - b;
      return difference[TICK_W-1];
    endfunction

    // A kept gate pairs only when the partner's record before the one that closed it carries a
    // tick of this channel's schedule before the waiting gate's closing tick, or when either tick
    // is not known.
    local function bit pairs(model_close_t gate);
      if (!pending_ticked || !gate.previous_known) return 1;
      return gate.previous_ours && tick_before(gate.previous_tick, pending_tick);
    endfunction

    // B's latest record that is no switch has reached the waiting gate's closing tick
    local function bit tick_past(bit stale);
      return !stale && latest_known && latest_tick_ours && pending_ticked
          && !tick_before(latest_tick, pending_tick);
    endfunction

    // B's position is past the waiting gate: a newer epoch, a higher gate index, a record of
    // the same epoch at or after the gate's closing tick, or B has left A's schedule
    local function bit position_past(bit stale);
      logic [EPOCH_W-1:0] epoch_ahead;
      logic [GATE_IDX_W-1:0] gate_ahead;
      if (!position_valid) return 0;
      epoch_ahead = position_epoch - pending_job.meta.epoch;
      gate_ahead = position_gate - pending_job.meta.gate;
      if (epoch_ahead != 0) return !epoch_ahead[EPOCH_W-1];
      if (position_left || tick_past(stale)) return 1;
      return gate_ahead != 0 && !gate_ahead[GATE_IDX_W-1];
    endfunction

    // The waiting gate against the oldest kept partner gate, or against the partner's position
    // when none is kept. Called once per cycle ahead of the cycle's records, so that a gate that
    // closes is compared from the next cycle on.
    function void compare();
      bit stale;
      compared_pop = 1'b0;
      stale = tick_stale;
      tick_stale = 1'b0;
      if (!pending) return;
      if (partner_gates.size() != 0) begin
        model_close_t head;
        logic [EPOCH_W-1:0] epoch_ahead;
        logic [GATE_IDX_W-1:0] gate_ahead;
        head = partner_gates[0];
        epoch_ahead = head.epoch - pending_job.meta.epoch;
        gate_ahead = head.gate - pending_job.meta.gate;
        if (epoch_ahead == 0 && gate_ahead == 0 && pairs(head)) begin
          kt_fin_job_t job;
          kt_ratio_ops_t ops;
          job = pending_job;
          job.meta.flags = job.meta.flags | head.flags;
          if (pending_several && head.several) begin
            ops = '{delta_count_b: head.delta_count, delta_time_b: head.delta_time};
            job.operands = OPERAND_W'(ops);
            seen[CASE_RATIO_MATCH]++;
            if (head.flags.no_signal || head.flags.gap) begin
              seen[CASE_RATIO_MATCH_FLAGGED]++;
            end
            if (head.flags.no_signal && !head.flags.gap) begin
              seen[CASE_MARKED_RATIO_B]++;
            end
          end else begin
            job.meta.kind = JOB_PASS;
            job.meta.flags.no_data = 1'b1;
            job.meta.delta_count = '0;
            job.meta.delta_time = '0;
          end
          if (partner_gates.size() == 3) seen[CASE_RATIO_THIRD_TAKEN]++;
          push_job(job);
          pending = 1'b0;
          void'(partner_gates.pop_front());
          compared_pop = 1'b1;
        end else if ((epoch_ahead == 0 && gate_ahead[GATE_IDX_W-1])
                     || (epoch_ahead != 0 && epoch_ahead[EPOCH_W-1])) begin
          seen[CASE_RATIO_OLDER_DROPPED]++;
          void'(partner_gates.pop_front());
          compared_pop = 1'b1;
        end else begin
          if (epoch_ahead == 0 && gate_ahead == 0) seen[CASE_RATIO_AFTER_CLOSE]++;
          seen[CASE_RATIO_NEWER_PARTNER]++;
          leave_alone();
        end
      end else if (position_past(stale)) begin
        logic [GATE_IDX_W-1:0] gate_ahead;
        gate_ahead = position_gate - pending_job.meta.gate;
        seen[CASE_RATIO_PASSED]++;
        if (position_epoch != pending_job.meta.epoch) begin
          seen[CASE_RATIO_PASSED_BY_SWITCH]++;
        end else if (position_left) begin
          seen[CASE_RATIO_PASSED_BY_LEFT]++;
        end else if (gate_ahead != 0 && !gate_ahead[GATE_IDX_W-1]) begin
          seen[CASE_RATIO_PASSED_IN_EPOCH]++;
        end else begin
          seen[CASE_RATIO_PASSED_BY_TICK]++;
        end
        leave_alone();
      end
    endfunction

    // the channel whose gates are kept, after this cycle's record
    function bit source_valid();
      return pending || (enabled && mode == MODE_RATIO);
    endfunction

    function logic [CH_W-1:0] partner_source();
      return pending ? pending_partner : partner;
    endfunction

    // The kept partner's gates and position of this cycle, after the cycle's records. A third
    // gate stays for one cycle and its oldest goes unless the waiting gate took it. A kept gate
    // notes the tick of the partner's record just before the one that closed it. The partner
    // leaves A's schedule within an epoch in which it followed A with a record of another
    // channel's schedule, or with a boundary that is no switch and comes back to a passed gate
    // index, not behind a token.
    function void keep(model_close_t gates[$], bit moved, logic [EPOCH_W-1:0] moved_epoch,
                       logic [GATE_IDX_W-1:0] moved_gate, bit moved_boundary, bit moved_switch,
                       bit moved_ticked, logic [TICK_W-1:0] moved_tick,
                       logic [CH_W-1:0] moved_tick_channel);
      bit valid;
      bit same_epoch;
      bit ours;
      bit back;
      bit other;
      logic [GATE_IDX_W-1:0] step;
      logic [CH_W-1:0] source;
      valid = source_valid();
      source = partner_source();
      if (partner_gates.size() == 3 && !compared_pop) begin
        seen[CASE_RATIO_THIRD_DROPPED]++;
        void'(partner_gates.pop_front());
      end
      if (!(valid && kept_valid && source == kept_source)) begin
        if (valid && kept_valid && partner_gates.size() != 0) seen[CASE_RATIO_SOURCE_CHANGE]++;
        partner_gates.delete();
        position_valid = 1'b0;
        position_left = 1'b0;
        position_ours = 1'b0;
        previous_known = 1'b0;
        latest_known = 1'b0;
        tick_stale = 1'b1;
      end
      kept_valid = valid;
      kept_source = source;
      if (!valid) return;

      // gates of an epoch whose schedule the partner has left
      foreach (gates[i]) begin
        model_close_t gate;
        if (gates[i].none) continue;
        if (position_valid && position_left && gates[i].epoch == position_epoch) continue;
        gate = gates[i];
        gate.previous_known = previous_known;
        gate.previous_ours = previous_ours;
        gate.previous_tick = previous_tick;
        partner_gates.push_back(gate);
      end
      if (moved || gates.size() != 0) tick_stale = 1'b1;

      if (moved) begin
        ours = moved_ticked && moved_tick_channel == channel;
        same_epoch = position_valid && moved_epoch == position_epoch;
        step = moved_gate - position_gate;
        back = same_epoch && moved_boundary && !moved_switch && !position_token
            && (step == 0 || step[GATE_IDX_W-1]);
        other = !moved_switch && !ours && position_ours && same_epoch;
        if (!(position_left && same_epoch)) begin
          if (back) seen[CASE_RATIO_PARTNER_BACK]++;
          if (other) seen[CASE_RATIO_PARTNER_LEFT]++;
        end
        position_left = back || other || (position_left && same_epoch);
        position_token = moved_switch && !moved_boundary;
        position_ours = ours || (position_ours && same_epoch);
        previous_known = moved_ticked;
        previous_ours = ours;
        previous_tick = moved_tick;
        latest_known = !moved_switch && moved_ticked;
        latest_tick_ours = ours;
        latest_tick = moved_tick;
        position_valid = 1'b1;
        position_epoch = moved_epoch;
        position_gate = moved_gate;
      end
    endfunction

    // one interval of the waiting measurement into the gate's figures and its sample
    local function void add_interval(kt_stamp_t stamp, int record_cycle);
      lsq_expect_t     sample;
      logic [TS_W-1:0] interval;
      interval = stamp.ts - waiting_ts;
      if (used == 0 || $signed(interval - minimum) < 0) minimum = interval;
      if (used == 0 || $signed(maximum - interval) < 0) maximum = interval;
      used++;
      interval_uncal = interval_uncal || waiting_uncal || stamp.flags.uncal;
      interval_clamp = interval_clamp || waiting_clamp || stamp.flags.clamp
                    || stamp.flags.overrange;
      sample = '{sample: '0, meta: '0, due: record_cycle + INTERVAL_LATENCY};
      sample.sample.add = 1'b1;
      sample.sample.t = LSQ_T_W'(interval);
      samples.push_back(sample);
    endfunction

    // A record of the active partner, after this channel's own record of the same cycle.
    // active_total says that the active settings are gated totalize by that partner.
    function void take_partner(kt_stamp_t stamp, logic [CH_W-1:0] source, bit active_ti,
                               bit active_total, bit active_switched,
                               logic [EPOCH_W-1:0] active_epoch, latest_stamp_t previous,
                               int record_cycle);
      logic [EPOCH_W-1:0] epoch_ahead;
      logic [TICK_W-1:0]  tick_step;
      logic [TS_W-1:0]    past;
      bit                 ti_on;
      bit                 same;
      bit                 newer;
      bit                 older;
      bit                 taken;
      bit                 ours;
      bit                 current;
      bit                 ahead;
      bit                 after;
      bit                 was_waiting;
      bit                 window;
      epoch_ahead = stamp.tag.epoch - epoch;
      ti_on = enabled && mode == MODE_TI;
      same = epoch_ahead == 0;
      newer = epoch_ahead != 0 && !epoch_ahead[EPOCH_W-1];
      older = epoch_ahead != 0 && epoch_ahead[EPOCH_W-1];

      // Totalize gated by the partner: each tick stamp of the partner arms this channel, and a
      // tick record that arms nothing closes the open gate flagged no-signal. A record that
      // arrives after the switch in the schedule and before the switch stamp does neither,
      // because the active settings no longer name the loaded partner for totalize.
      if (stamp.kind != REC_TOKEN && stamp.tag.kind != TAG_TRIG && by_partner()
          && stamp.tag.epoch == epoch && !(stamp.kind == REC_EMPTY && stamp.flags.by_stop)) begin
        if (source != partner || !active_total) begin
          if ((stamp.kind == REC_STAMP && !total_waiting) || state == GATE_OPEN) begin
            seen[CASE_TOTAL_PARTNER_AFTER_SWITCH]++;
          end
        end else if (stamp.kind == REC_STAMP && !total_waiting) begin
          expect_trigger(stamp.tag, fall_edge, channel, record_cycle);
          total_waiting = 1'b1;
          seen[CASE_TOTAL_PARTNER_TRIGGER]++;
        end else begin
          if (stamp.kind == REC_STAMP) begin
            seen[CASE_TOTAL_PARTNER_UNANSWERED]++;
          end
          if (state == GATE_OPEN) begin
            kt_result_flags_t cause;
            cause = '0;
            cause.no_signal = 1'b1;
            void'(close_gate(cause, 1'b0));
            state = GATE_WAIT;
            seen[(stamp.kind == REC_EMPTY) ? CASE_TOTAL_PARTNER_MISS_EMPTY
                                           : CASE_TOTAL_PARTNER_MISS_CLOSE]++;
          end
        end
      end
      if (stamp.kind == REC_TOKEN) begin
        return;
      end

      // a partner setting that names A itself gives A no B
      if (source == channel) begin
        if (ti_on || active_ti) seen[CASE_TI_SELF_PARTNER]++;
        return;
      end

      if (int'(source) != b_source) begin
        moved = b_source >= 0 && ti_on;
        b_source = int'(source);
      end

      // A new partner before A's switch record leaves the waiting measurement alone, and its
      // record comes after the old partner's of the same cycle.
      window = ti_on && source != partner;
      if (window && old_partner_cycle == record_cycle && old_partner_waiting) begin
        seen[CASE_TI_WINDOW_BOTH]++;
      end

      // B's record against A's latest tick and loaded epoch. A record of A's loaded epoch is only
      // taken from the partner of A's loaded settings, because the new partner made it under its
      // own old settings.
      taken = (same && ti_on && !window)
          || (newer && active_ti && active_switched && stamp.tag.epoch == active_epoch);
      if (newer && active_ti && stamp.tag.tick_channel == channel && !taken) begin
        seen[CASE_TI_NEWER_NOT_ACTIVE]++;
      end
      tick_step = stamp.tag.tick - latest;
      ours = stamp.tag.tick_channel == channel;
      after = !latest_ours || (tick_step != 0 && !tick_step[TICK_W-1]);
      current = same && ours && latest_ours && tick_step == 0;
      ahead = taken && ours && after;
      if (window && same && ours && after) begin
        seen[CASE_TI_WINDOW_LOADED_EPOCH]++;
      end
      if (same && ours && latest_ours && $signed(tick_step) <= -2) begin
        paused = 1'b1;
        seen[CASE_TI_OLDER_TICK]++;
      end

      if (stamp.kind == REC_EMPTY) begin
        if (current && waiting && !window) begin
          seen[CASE_TI_LOST]++;
        end else if (same && waiting) begin
          seen[CASE_TI_EMPTY_OTHER]++;
        end
        if (current && !window) begin
          waiting = 1'b0;
        end
        return;
      end

      // a disabled channel left in time interval measures nothing and re-arms nobody
      if (!enabled && mode == MODE_TI && !epoch_ahead[EPOCH_W-1]) begin
        seen[CASE_TI_DISABLED]++;
      end

      // A stamp at or past the threshold ends the waiting measurement, and only one of A's
      // latest tick and epoch is used, when it cannot have skipped a B edge.
      past = stamp.ts - threshold;
      was_waiting = waiting && !window;
      if (window && waiting) begin
        seen[ahead ? CASE_TI_WINDOW_AHEAD : CASE_TI_WINDOW_OTHER]++;
      end else if (waiting && !past[TS_W-1]) begin
        bit checked;
        bit skipped;
        checked = stamp.tag.kind == TAG_TRIG || stamp.tag.late;
        skipped = checked && (!previous.seen || (stamp.count - previous.count) > 1
                              || stamp.tag.fall_edge != previous.fall);
        if (checked && previous.seen && stamp.tag.fall_edge != previous.fall) begin
          seen[CASE_TI_EDGE_CHECK]++;
        end
        if (checked && current && previous.seen && !previous.named[channel]) begin
          seen[CASE_TI_PREVIOUS_UNNAMED]++;
        end
        waiting = 1'b0;
        if (record_index == record_cycle) begin
          seen[CASE_TI_SAME_CYCLE]++;
        end
        if (current && !skipped) begin
          add_interval(stamp, record_cycle);
          if (moved) begin
            seen[CASE_TI_MOVED_PAIR]++;
            moved = 1'b0;
          end
          if (stamp.tag.kind == TAG_TRIG) begin
            seen[CASE_TI_PAIR_REARMED]++;
          end else if (stamp.tag.late) begin
            seen[CASE_TI_LATE_PAIR]++;
            if (paused) seen[CASE_TI_PAUSE_PAIR]++;
          end else begin
            seen[CASE_TI_PAIR_TICK]++;
          end
        end else begin
          ambiguous++;
          if (!current) begin
            seen[older ? CASE_TI_OLD_EPOCH_PAST : CASE_TI_NOT_CURRENT_PAST]++;
          end else if (stamp.tag.kind == TAG_TRIG) begin
            seen[CASE_TI_AMBIGUOUS]++;
          end else begin
            seen[CASE_TI_LATE_SKIPPED]++;
          end
        end
        paused = 1'b0;
      end else if (waiting && older) begin
        seen[CASE_TI_OLD_EPOCH_IGNORED]++;
      end

      // B is re-armed for the tick A measures while it waits, and for a tick whose A stamp has
      // not come yet
      if (ahead || (current && was_waiting && past[TS_W-1])) begin
        kt_tag_t tag;
        tag = stamp.tag;
        tag.kind = TAG_TRIG;
        tag.boundary = 1'b0;
        tag.epoch_switch = 1'b0;
        tag.stop = 1'b0;
        tag.late = 1'b0;
        triggers.push_back('{tag: tag, target: source, due: record_cycle + TRIGGER_LATENCY});
        if (!ahead) begin
          seen[CASE_TI_EARLY]++;
        end else if (newer) begin
          seen[CASE_TI_EARLY_BEFORE_A]++;
        end else if (stamp.tag.kind == TAG_TRIG) begin
          seen[CASE_TI_TRIG_AHEAD]++;
        end else begin
          seen[CASE_TI_AHEAD_REARM]++;
        end
      end else if (current && taken && !was_waiting) begin
        seen[CASE_TI_ENDED_NO_REARM]++;
        if (a_tick_empty) seen[CASE_TI_ENDED_AFTER_TIMEOUT]++;
      end
    endfunction

    // A record of the partner of A's loaded settings after a commit moved the pair elsewhere,
    // before A's switch stamp. Only one of A's measured tick answers the waiting measurement, and
    // nothing re-arms the old partner.
    function void take_old_partner(kt_stamp_t stamp, latest_stamp_t previous, int record_cycle);
      logic [TS_W-1:0] past;
      bit              current;
      if (stamp.kind == REC_TOKEN) return;
      old_partner_cycle = record_cycle;
      old_partner_waiting = waiting;
      current = stamp.tag.epoch == epoch && stamp.tag.tick_channel == channel && latest_ours
             && stamp.tag.tick == latest;
      if (stamp.kind == REC_STAMP) begin
        bit checked;
        bit skipped;
        checked = stamp.tag.kind == TAG_TRIG || stamp.tag.late;
        skipped = checked && (!previous.seen || (stamp.count - previous.count) > 1
                              || stamp.tag.fall_edge != previous.fall);
        if (!waiting) return;
        if (!current) begin
          seen[CASE_TI_OLD_PARTNER_IGNORED]++;
          return;
        end
        past = stamp.ts - threshold;
        waiting = 1'b0;
        if (past[TS_W-1] || skipped) begin
          ambiguous++;
          if (past[TS_W-1]) seen[CASE_TI_OLD_PARTNER_EARLY]++;
        end else begin
          add_interval(stamp, record_cycle);
          seen[CASE_TI_OLD_PARTNER_PAIR]++;
        end
      end else if (current) begin
        if (waiting) seen[CASE_TI_OLD_PARTNER_EMPTY]++;
        waiting = 1'b0;
      end else if (waiting) begin
        seen[CASE_TI_OLD_PARTNER_IGNORED]++;
      end
    endfunction

    local function void load(kt_ch_cfg_t cfg, logic [EPOCH_W-1:0] new_epoch);
      if (cfg.mode != mode) begin
        seen[CASE_MODE_CHANGE]++;
      end
      mode      = cfg.mode;
      enabled   = cfg.enable;
      fall_edge = cfg.fall_edge;
      partner   = cfg.partner;
      arm_source = cfg.arm_source;
      holdoff   = cfg.holdoff;
      ftb       = cfg.ftb;
      nominal   = cfg.nominal;
      block     = cfg.block;
      epoch     = new_epoch;
    endfunction

    // a switch that closed no gate
    local function void switch_alone(logic [EPOCH_W-1:0] new_epoch);
      releases.push_back(1'b1);
      closes.push_back('{none: 1'b1, several: 1'b0, epoch: new_epoch, gate: '0, flags: '0,
                         previous_known: 1'b0, previous_ours: 1'b0, previous_tick: '0,
                         delta_count: '0, delta_time: '0});
    endfunction

    // one record in arrival order; cfg is the active setting at that time, enables those of
    // every channel
    function void take(kt_stamp_t stamp, kt_ch_cfg_t cfg, logic [NUM_CH-1:0] enables,
                       int record_cycle);
      kt_result_flags_t cause;
      kt_mode_e         old_mode;
      kt_job_t          closed;
      bit               did_close;
      bit               did_open;
      bit               add;
      bit               was_missed;
      bit               stale_trig;
      lsq_expect_t      sample;

      record_index = record_cycle;
      if (stamp.tag.kind != TAG_TRIG) begin
        located       = 1'b1;
        located_epoch = stamp.tag.epoch;
        located_gate  = stamp.tag.gate;
        located_boundary = stamp.tag.boundary;
        located_switch = stamp.tag.epoch_switch;
        located_ticked = stamp.kind != REC_TOKEN;
        located_tick = stamp.tag.tick;
        located_tick_channel = stamp.tag.tick_channel;
      end
      closing_ticked = stamp.kind != REC_TOKEN && stamp.tag.tick_channel == channel;
      closing_tick = stamp.tag.tick;
      was_missed = state == GATE_OPEN && gate_marked;
      stale_trig = stamp.kind == REC_EMPTY && stamp.tag.kind == TAG_TRIG
                && stamp.tag.epoch != epoch && !stamp.tag.epoch_switch;
      if (stamp.kind != REC_TOKEN) begin
        // the latest answer is compared with the latest own tick as either arrives, and an own
        // tick of the same schedule keeps a lag that was there
        if (stamp.tag.kind != TAG_TRIG) begin
          logic [TICK_W-1:0] lead;
          lead = answered_tick - stamp.tag.tick;
          behind = lead[TICK_W-1] || (behind && stamp.tag.tick_channel == own_tick_channel);
          own_tick         = stamp.tag.tick;
          own_tick_channel = stamp.tag.tick_channel;
        end else if (stamp.tag.epoch == epoch) begin
          logic [TICK_W-1:0] lead;
          lead = stamp.tag.tick - own_tick;
          behind = lead[TICK_W-1];
          answered_tick         = stamp.tag.tick;
          answered_tick_channel = stamp.tag.tick_channel;
        end
      end
      cause     = '0;
      old_mode  = mode;
      did_close = 1'b0;
      did_open  = 1'b0;
      add       = 1'b0;
      sample    = '{sample: '0, meta: '0, due: record_cycle + SAMPLE_LATENCY};

      if (stamp.kind == REC_STAMP && stamp.tag.kind != TAG_TRIG && state == GATE_OPEN
          && (!stamp.tag.epoch_switch || cfg.fall_edge == fall_edge)) begin
        sample.sample.x = LSQ_X_W'(stamp.count - gate_stamps[0].count);
        sample.sample.t = LSQ_T_W'(stamp.ts - gate_stamps[0].ts);
      end

      if (stamp.kind == REC_STAMP && stamp.tag.kind == TAG_TRIG) begin
        // Records of triggered arms take no part in the gate rules, except in totalize gated by
        // the partner, where each one of the loaded epoch is a boundary.
        if (by_partner() && stamp.tag.epoch == epoch) begin
          if (state == GATE_OPEN) begin
            gate_stamps.push_back(stamp);
            closed = close_gate(cause, 1'b0);
            did_close = 1'b1;
            open_gate(stamp, 1'b0);
          end else begin
            open_gate(stamp, state == GATE_WAIT);
          end
          did_open = 1'b1;
        end
      end else if (stamp.kind == REC_STAMP && !stamp.tag.epoch_switch && by_partner()) begin
        // tick stamps of totalize gated by the partner take no part either
      end else if (stamp.kind == REC_STAMP && !stamp.tag.epoch_switch) begin
        if (state == GATE_OPEN && stamp.tag.boundary) begin
          gate_stamps.push_back(stamp);
          add = 1'b1;
          closed = close_gate(cause, 1'b0);
          did_close = 1'b1;
          open_gate(stamp, 1'b0);
          did_open = 1'b1;
          seen[CASE_BOUNDARY_CLOSE]++;
        end else if (state == GATE_OPEN) begin
          gate_stamps.push_back(stamp);
          add = 1'b1;
          seen[CASE_JOIN]++;
        end else begin
          if (state == GATE_WAIT) begin
            seen[CASE_OPEN_WAIT]++;
          end else begin
            seen[CASE_OPEN_IDLE]++;
          end
          open_gate(stamp, state == GATE_WAIT);
          did_open = 1'b1;
        end
      end else if (stamp.kind == REC_STAMP) begin
        bit old_by_partner;
        bit new_by_partner;
        bit gap;
        old_by_partner = by_partner();
        new_by_partner = cfg.enable && cfg.mode == MODE_TOTAL && cfg.arm_source == ARM_PARTNER;
        if (old_by_partner || new_by_partner) begin
          seen[CASE_TOTAL_PARTNER_SWITCH]++;
        end
        gap = state == GATE_WAIT;
        if (state == GATE_OPEN) begin
          if (!old_by_partner && cfg.fall_edge == fall_edge) begin
            bit joins;
            bit leaves;
            joins = cfg.arm_source == ARM_PARTNER &&
                (arm_source == ARM_OWN || partner != cfg.partner);
            leaves = arm_source == ARM_PARTNER && cfg.arm_source == ARM_OWN;
            cause.short_gate = joins || (leaves && !enables[partner]);
            gate_stamps.push_back(stamp);
            add = 1'b1;
            closed = close_gate(cause, 1'b1);
            gap = new_by_partner;
            seen[CASE_SWITCH_SAME_EDGE]++;
            if (joins) seen[CASE_SWITCH_JOIN_SHORT]++;
            if (leaves && !enables[partner]) seen[CASE_SWITCH_LEAVE_SHORT]++;
            if (leaves && enables[partner]) seen[CASE_SWITCH_LEAVE_RUNNING]++;
          end else begin
            cause.short_gate = 1'b1;
            closed = close_gate(cause, 1'b1);
            gap = 1'b1;
            seen[CASE_SWITCH_EDGE_CHANGE]++;
            if (old_mode == MODE_LSQ) begin
              seen[CASE_LSQ_EDGE_CHANGE]++;
            end
          end
          did_close = 1'b1;
        end else begin
          // after a timeout the switch stamp opens the new epoch's gate flagged gap
          switch_alone(stamp.tag.epoch);
          if (state == GATE_WAIT) begin
            seen[CASE_SWITCH_STAMP_WAIT]++;
          end
        end

        // a switch into totalize gated by the partner opens no gate
        if (new_by_partner) begin
          state = gap ? GATE_WAIT : GATE_IDLE;
        end else begin
          open_gate(stamp, gap);
          did_open = 1'b1;
        end
        load(cfg, stamp.tag.epoch);
      end else if (stamp.kind == REC_EMPTY) begin
        if (!stamp.flags.by_stop) begin
          no_signals.push_back(1'b1);
        end else begin
          seen[CASE_STOP_EMPTY]++;
        end
        if (stamp.tag.epoch_switch) begin
          if (state == GATE_OPEN) begin
            cause.no_signal = 1'b1;
            closed = close_gate(cause, 1'b1);
            did_close = 1'b1;
            seen[CASE_SWITCH_EMPTY_OPEN]++;
          end else begin
            switch_alone(stamp.tag.epoch);
            seen[CASE_SWITCH_EMPTY_NO_GATE]++;
          end
          state = GATE_WAIT;
          load(cfg, stamp.tag.epoch);
        end else if (stale_trig && !stamp.flags.by_stop) begin
          // An old-epoch re-arm that timed out only raises NO_SIGNAL.
          if (state == GATE_OPEN && mode == MODE_RECIP) seen[CASE_STALE_TRIG_RECIP]++;
          if (mode == MODE_TI && waiting) seen[CASE_STALE_TRIG_TI]++;
        end else if (!stamp.flags.by_stop) begin
          // Only an empty boundary closes the open gate. Any other timeout flags it missed and
          // the gate stays open. In totalize gated by the partner the TRIG records are the
          // boundaries and the tick records take no part.
          bit empty_boundary;
          empty_boundary = by_partner() ? stamp.tag.kind == TAG_TRIG && stamp.tag.epoch == epoch
                                        : stamp.tag.kind != TAG_TRIG && stamp.tag.boundary;
          if (state == GATE_OPEN && empty_boundary) begin
            cause.no_signal = 1'b1;
            closed = close_gate(cause, 1'b0);
            did_close = 1'b1;
            state = GATE_WAIT;
            wait_after_boundary = 1'b1;
            seen[by_partner() ? CASE_TOTAL_TRIG_EMPTY_CLOSE : CASE_TIMEOUT_BOUNDARY]++;
          end else if (state == GATE_OPEN) begin
            gate_marked = 1'b1;
            unique case (mode)
              MODE_RECIP: seen[CASE_MARK_RECIP]++;
              MODE_LSQ:   seen[CASE_MARK_LSQ]++;
              MODE_RATIO: seen[CASE_MARK_RATIO]++;
              MODE_TI:    seen[CASE_MARK_TI]++;
              MODE_PULSE: seen[CASE_MARK_PULSE]++;
              MODE_RAW:   seen[CASE_MARK_RAW]++;
              default: begin
                if (!by_partner()) begin
                  seen[CASE_MARK_TOTAL]++;
                end else if (stamp.tag.kind != TAG_TRIG) begin
                  seen[CASE_TOTAL_TICK_EMPTY_MARK]++;
                end
              end
            endcase
          end else begin
            if (state == GATE_IDLE) begin
              seen[CASE_TIMEOUT_IDLE]++;
            end else begin
              seen[CASE_TIMEOUT_WAIT]++;
            end
            state = GATE_WAIT;
          end
        end
      end else begin
        if (stamp.tag.stop) begin
          if (state == GATE_OPEN) begin
            if (gate_stamps.size() == 1) begin
              seen[CASE_STOP_ONE_STAMP]++;
            end else begin
              seen[CASE_STOP_OPEN]++;
            end
            cause.partial = 1'b1;
            closed = close_gate(cause, 1'b1);
            did_close = 1'b1;
          end else begin
            switch_alone(stamp.tag.epoch);
            seen[CASE_STOP_NO_GATE]++;
          end
        end else begin
          switch_alone(stamp.tag.epoch);
          if (cfg.enable) begin
            seen[CASE_START]++;
          end else begin
            seen[CASE_STAY_STOPPED]++;
          end
        end
        state = GATE_IDLE;
        load(cfg, stamp.tag.epoch);
      end

      // The gate that a missed gate's closing stamp opens is flagged gap, because that stamp may
      // have waited for its edge.
      if (was_missed && did_close && did_open) begin
        gate_gap = 1'b1;
        seen[CASE_GAP_AFTER_MISSED]++;
      end

      // a tick stamp of A starts a measurement, any other record of A but an old-epoch re-arm's
      // timeout ends it
      if (stale_trig) begin
        // kept
      end else if (stamp.kind == REC_STAMP && stamp.tag.kind != TAG_TRIG && mode == MODE_TI) begin
        waiting    = 1'b1;
        waiting_ts = stamp.ts;
        waiting_uncal = stamp.flags.uncal;
        waiting_clamp = stamp.flags.clamp || stamp.flags.overrange;
        threshold  = stamp.ts + TS_W'({holdoff, 16'h0000});
      end else if (stamp.kind != REC_STAMP || mode != MODE_TI) begin
        waiting = 1'b0;
      end

      // A's latest tick, in every mode
      if (stamp.kind != REC_TOKEN && stamp.tag.kind != TAG_TRIG) begin
        latest = stamp.tag.tick;
        latest_ours = stamp.tag.tick_channel == channel;
        a_tick_empty = stamp.kind == REC_EMPTY;
      end

      take_pulse(stamp, record_cycle);
      // only a TRIG record of the loaded epoch answers, and every switch record clears the wait
      if (stamp.tag.kind == TAG_TRIG && stamp.tag.epoch != epoch && by_partner() && total_waiting)
        begin
        seen[CASE_TOTAL_PARTNER_OTHER_EPOCH]++;
      end
      if ((stamp.tag.kind == TAG_TRIG && stamp.tag.epoch == epoch) || stamp.tag.epoch_switch) begin
        total_waiting = 1'b0;
      end

      // regression samples: the old mode adds and closes, the new one opens
      if (old_mode == MODE_LSQ) begin
        sample.sample.add = add;
        sample.sample.close = did_close;
      end
      if (old_mode == MODE_TI) begin
        sample.sample.close = did_close;
      end
      sample.sample.open = did_open && (mode == MODE_LSQ || mode == MODE_TI);
      if (!sample.sample.add) begin
        sample.sample.x = '0;
        sample.sample.t = '0;
      end
      if (sample.sample.close) begin
        sample.meta = closed;
        if (closed.kind == JOB_RECIP) begin
          sample.meta.kind = JOB_LSQ;
        end
      end
      if (sample.sample.add || sample.sample.close || sample.sample.open) begin
        samples.push_back(sample);
        if (sample.sample.add && sample.sample.close) begin
          seen[CASE_LSQ_BOUNDARY]++;
        end else if (sample.sample.add) begin
          seen[CASE_LSQ_JOIN]++;
        end else if (sample.sample.close && !sample.sample.open) begin
          seen[CASE_LSQ_CLOSE_ONLY]++;
        end else if (sample.sample.open) begin
          seen[CASE_LSQ_OPEN]++;
        end
      end
    endfunction
  endclass

  `include "kt_seq_pulse_cases.svh"
  `include "kt_seq_total_cases.svh"
  `include "kt_seq_order_cases.svh"
  `include "kt_seq_ratio_cases.svh"
  `include "kt_seq_edge_cases.svh"

endpackage
