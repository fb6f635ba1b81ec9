// Stimulus and reference model for the assembly and sequencer testbench
package kt_seq_tb_pkg;
  import kt_pkg::*;

  localparam int unsigned FULL_FINE = 65536;

  // cases the model has seen, each must occur in a run
  typedef enum int {
    CASE_OPEN_IDLE,
    CASE_OPEN_WAIT,
    CASE_JOIN,
    CASE_BOUNDARY_CLOSE,
    CASE_TIMEOUT_OPEN,
    CASE_TIMEOUT_IDLE,
    CASE_TIMEOUT_WAIT,
    CASE_STOP_EMPTY,
    CASE_SWITCH_SAME_EDGE,
    CASE_SWITCH_EDGE_CHANGE,
    CASE_SWITCH_STAMP_WAIT,
    CASE_SWITCH_EMPTY_OPEN,
    CASE_SWITCH_EMPTY_NO_GATE,
    CASE_STOP_OPEN,
    CASE_STOP_ONE_STAMP,
    CASE_STOP_NO_GATE,
    CASE_START,
    CASE_STAY_STOPPED,
    CASE_BACK_TO_BACK_JOBS,
    CASE_COUNT
  } case_e;

  // one record as the capture unit would hand it over
  class stimulus;
    kt_cap_t     cap;
    kt_fine_t    fine;
    kt_ch_cfg_t  cfg;
    int unsigned gap;
  endclass

  function automatic kt_ch_cfg_t random_cfg(bit enable, bit fall_edge);
    kt_ch_cfg_t cfg;
    cfg.enable     = enable;
    cfg.mode       = MODE_RECIP;
    cfg.fall_edge  = fall_edge;
    cfg.stream     = 1'($urandom);
    cfg.arm_source = kt_arm_source_e'(1'($urandom));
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

    function new(int unsigned lockstep_records);
      running        = 1'b0;
      first_arm      = 1'b0;
      change_pending = 1'b0;
      stop_pending   = 1'b0;
      signal_lost    = 1'b0;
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

    local function logic [EPOCH_W-1:0] take_epoch();
      epoch_counter = epoch_counter + 1'b1;
      return epoch_counter;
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
      item.cap.tag.kind = TAG_MEAS;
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
        make_token(item, random_cfg(1'b1, 1'b0), take_epoch(), 1'b0);
        start_schedule(1);
        lockstep_arms = 0;
      end else if (lockstep_arms == LOCKSTEP_ARMS) begin
        item.gap = 1;
        make_token(item, random_cfg(1'b0, 1'b0), take_epoch(), 1'b1);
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
      item.fine  = kt_fine_t'($urandom);
      item.cfg   = cfg;
      item.cap.count = count;

      if (lockstep_records != 0) begin
        lockstep_records--;
        next_lockstep(item);
        return item;
      end

      // stopped: the next commit switches at once with a token
      if (!running) begin
        item.gap = $urandom_range(8, 60);
        make_token(item, random_cfg($urandom_range(0, 4) != 0, 1'($urandom)), take_epoch(), 1'b0);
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

      // A commit on a running channel, never while the last switch record may
      // still be on its way to the sequencer.
      if (!change_pending && !first_arm && since_switch >= 8 && $urandom_range(0, 29) == 0) begin
        next_epoch = take_epoch();
        if ($urandom_range(0, 2) == 0) begin
          next_cfg = random_cfg(1'b0, cfg.fall_edge);
          if ($urandom_range(0, 1) == 0) begin
            // no arm outstanding: the token comes on its own
            item.gap = $urandom_range(1, 4);
            make_token(item, next_cfg, next_epoch, 1'b1);
            return item;
          end
          stop_pending = 1'b1;
        end else begin
          next_cfg = random_cfg(1'b1, ($urandom_range(0, 2) == 0) ? !cfg.fall_edge : cfg.fall_edge);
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

  typedef enum int {
    GATE_IDLE,
    GATE_WAIT,
    GATE_OPEN
  } model_state_e;

  // One channel's expected behaviour, written from the sequencing rules. A gate
  // is kept as the list of its stamps and every job field is worked out from
  // that list when the gate closes.
  class channel_model;
    logic [CH_W-1:0]       channel;
    model_state_e          state;
    kt_stamp_t             gate_stamps[$];
    bit                    gate_gap;
    kt_mode_e              mode;
    bit                    fall_edge;
    logic [EPOCH_W-1:0]    epoch;
    logic [FTB_W-1:0]      ftb;
    logic [NOMINAL_W-1:0]  nominal;
    logic [BLOCK_W-1:0]    block;

    kt_job_t               jobs[$];
    bit                    releases[$];
    bit                    no_signals[$];
    int unsigned           seen[CASE_COUNT];
    int                    last_job_record;
    int                    record_index;

    function new(int unsigned channel);
      this.channel    = CH_W'(channel);
      state           = GATE_IDLE;
      gate_gap        = 1'b0;
      mode            = MODE_RECIP;
      fall_edge       = 1'b0;
      epoch           = '0;
      ftb             = FTB_RESET;
      nominal         = NOMINAL_RESET;
      block           = BLOCK_RESET;
      last_job_record = -10;
      record_index    = 0;
      foreach (seen[i]) seen[i] = 0;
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
      gate_stamps.delete();
      gate_stamps.push_back(stamp);
      gate_gap = gap;
      state = GATE_OPEN;
    endfunction

    local function void close_gate(kt_result_flags_t cause, bit reserved);
      kt_job_t job;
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
      job.flags.gap = gate_gap;
      job.flags.no_data = size < 2;
      job.flags.uncal = gate_stamps[0].flags.uncal || gate_stamps[last].flags.uncal;
      job.flags.clamp = gate_stamps[0].flags.clamp || gate_stamps[0].flags.overrange
                     || gate_stamps[last].flags.clamp || gate_stamps[last].flags.overrange;
      for (int i = 1; i < size; i++) begin
        if (gate_stamps[i].flags.spacing) begin
          job.flags.spacing = 1'b1;
        end
      end
      jobs.push_back(job);
      if (last_job_record == record_index - 1) begin
        seen[CASE_BACK_TO_BACK_JOBS]++;
      end
      last_job_record = record_index;
      gate_stamps.delete();
    endfunction

    local function void load(kt_ch_cfg_t cfg, logic [EPOCH_W-1:0] new_epoch);
      mode      = cfg.mode;
      fall_edge = cfg.fall_edge;
      ftb       = cfg.ftb;
      nominal   = cfg.nominal;
      block     = cfg.block;
      epoch     = new_epoch;
    endfunction

    // one record in arrival order; cfg is the active setting at that time
    function void take(kt_stamp_t stamp, kt_ch_cfg_t cfg, int record_cycle);
      kt_result_flags_t cause;
      record_index = record_cycle;
      cause = '0;

      if (stamp.kind == REC_STAMP && !stamp.tag.epoch_switch) begin
        if (state == GATE_OPEN && stamp.tag.boundary) begin
          gate_stamps.push_back(stamp);
          close_gate(cause, 1'b0);
          open_gate(stamp, 1'b0);
          seen[CASE_BOUNDARY_CLOSE]++;
        end else if (state == GATE_OPEN) begin
          gate_stamps.push_back(stamp);
          seen[CASE_JOIN]++;
        end else begin
          if (state == GATE_WAIT) begin
            seen[CASE_OPEN_WAIT]++;
          end else begin
            seen[CASE_OPEN_IDLE]++;
          end
          open_gate(stamp, state == GATE_WAIT);
        end
      end else if (stamp.kind == REC_STAMP) begin
        if (state == GATE_OPEN) begin
          if (cfg.fall_edge == fall_edge) begin
            gate_stamps.push_back(stamp);
            close_gate(cause, 1'b1);
            open_gate(stamp, 1'b0);
            seen[CASE_SWITCH_SAME_EDGE]++;
          end else begin
            cause.short_gate = 1'b1;
            close_gate(cause, 1'b1);
            open_gate(stamp, 1'b1);
            seen[CASE_SWITCH_EDGE_CHANGE]++;
          end
        end else begin
          // after a timeout the switch stamp opens the new epoch's gate flagged gap
          releases.push_back(1'b1);
          if (state == GATE_WAIT) begin
            seen[CASE_SWITCH_STAMP_WAIT]++;
          end
          open_gate(stamp, state == GATE_WAIT);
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
            close_gate(cause, 1'b1);
            seen[CASE_SWITCH_EMPTY_OPEN]++;
          end else begin
            releases.push_back(1'b1);
            seen[CASE_SWITCH_EMPTY_NO_GATE]++;
          end
          state = GATE_WAIT;
          load(cfg, stamp.tag.epoch);
        end else if (!stamp.flags.by_stop) begin
          if (state == GATE_OPEN) begin
            cause.no_signal = 1'b1;
            close_gate(cause, 1'b0);
            seen[CASE_TIMEOUT_OPEN]++;
          end else if (state == GATE_IDLE) begin
            seen[CASE_TIMEOUT_IDLE]++;
          end else begin
            seen[CASE_TIMEOUT_WAIT]++;
          end
          state = GATE_WAIT;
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
            close_gate(cause, 1'b1);
          end else begin
            releases.push_back(1'b1);
            seen[CASE_STOP_NO_GATE]++;
          end
        end else begin
          releases.push_back(1'b1);
          if (cfg.enable) begin
            seen[CASE_START]++;
          end else begin
            seen[CASE_STAY_STOPPED]++;
          end
        end
        state = GATE_IDLE;
        load(cfg, stamp.tag.epoch);
      end
    endfunction
  endclass

endpackage
