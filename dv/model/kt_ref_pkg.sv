// Transaction-level reference model of the Korat-TIC core
package kt_ref_pkg;
  import kt_ref_arith_pkg::*;

  localparam int NUM_CH = 4;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam longint unsigned COARSE_MOD = 64'd1 << 48;

  // The specification bounds few internal latencies, mainly the result
  // window's 1,000 cycles and kt_lsq's job times. These bounds only widen
  // the windows in which the model accepts a status change, a commit
  // completion or a window write.
  localparam longint unsigned RECORD_LATENCY_MAX = 128;
  localparam longint unsigned JOB_CYCLES_MAX = 400;
  localparam longint unsigned COMMIT_WAIT_MAX = 5;

  // A record reaches the sequencer 6 cycles after its response or token pop,
  // and the sequencer drives a trigger 4 cycles after the triggering record.
  localparam longint unsigned RECORD_TO_SEQ = 6;
  localparam longint unsigned SEQ_TO_TRIGGER = 4;

  // The 1,000 cycles of the result window do not cover a regression job of
  // a channel that met a hold in kt_lsq. That job enters kt_fin up to 763
  // cycles after its closing record reaches kt_seq and takes 357 cycles
  // there, and the window reads as written one cycle after the result, so
  // the bound is the larger of the two.
  localparam longint unsigned HELD_JOB_TO_FIN = 763;
  localparam longint unsigned REGRESSION_JOB_CYCLES = 357;
  localparam longint unsigned HELD_RESULT_LATENCY = RECORD_TO_SEQ + HELD_JOB_TO_FIN + REGRESSION_JOB_CYCLES + 1;
  localparam longint unsigned RESULT_LATENCY_MAX = 1000 + RECORD_LATENCY_MAX > HELD_RESULT_LATENCY ?
                                                   1000 + RECORD_LATENCY_MAX : HELD_RESULT_LATENCY;

  // A commit written in cycle w switches a channel in w + 2 at the earliest,
  // and its active copy reads new from w + 3, so it reaches a record in kt_seq
  // when w is at most 3 cycles after the record.
  localparam longint unsigned COMMIT_TO_SEQ = 3;
  localparam int TICK_W = 28;

  // macro and fine values
  localparam longint unsigned REARM_MIN = 4;
  localparam int unsigned NOMINAL_STEP = 283;
  localparam int unsigned FULL_PERIOD = 65536;

  // global registers
  localparam bit [11:0] A_ID = 12'h000;
  localparam bit [11:0] A_VERSION = 12'h004;
  localparam bit [11:0] A_TIME_LO = 12'h008;
  localparam bit [11:0] A_TIME_HI = 12'h00C;
  localparam bit [11:0] A_COMMIT = 12'h010;
  localparam bit [11:0] A_PENDING = 12'h014;
  localparam bit [11:0] A_EPOCH = 12'h018;
  localparam bit [11:0] A_COMMIT_ERR = 12'h01C;
  localparam bit [11:0] A_STATUS = 12'h020;
  localparam bit [11:0] A_IRQ_EN = 12'h024;
  localparam bit [11:0] A_FIN_ROOM = 12'h028;
  localparam bit [11:0] A_GLOBAL_SHADOW = 12'h040;
  localparam bit [11:0] A_GLOBAL_ACTIVE = 12'h080;
  localparam bit [11:0] A_STREAM_TAIL = 12'h0C4;
  localparam bit [11:0] A_RESULT_TAIL = 12'h0D4;
  localparam bit [11:0] A_CAL_STATUS = 12'h0E0;

  localparam bit [31:0] ID_VALUE = 32'h4B54_4943;
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;

  // global settings, in register order from 0x040
  localparam int GLOBAL_COUNT = 12;
  localparam int G_FTB = 0;
  localparam int G_STREAM_BASE = 5;
  localparam int G_STREAM_SIZE = 6;
  localparam int G_RESULT_BASE = 8;
  localparam int G_RESULT_SIZE = 9;
  localparam bit [31:0] GLOBAL_RESET[GLOBAL_COUNT] = '{
    32'd96_000_000, 32'h0000_1400, 32'd96_000_000, 32'd960_000_000, 32'h0000_1000,
    32'd0, 32'd12, 32'd2048, 32'd0, 32'd12, 32'd2048, 32'd0
  };
  localparam bit [31:0] GLOBAL_MASK[GLOBAL_COUNT] = '{
    32'hFFFF_FFFF, 32'h0000_1F01, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
    32'hFFFF_FFFF, 32'h0000_001F, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_001F,
    32'hFFFF_FFFF, 32'h0000_0003
  };

  // channel settings, in register order from the channel base
  localparam int CH_SETTINGS = 8;
  localparam int S_CFG = 0;
  localparam int S_SAMPLE = 1;
  localparam int S_GATE = 2;
  localparam int S_HOLDOFF = 3;
  localparam int S_TIMEOUT = 4;
  localparam int S_NOMINAL_LO = 5;
  localparam int S_NOMINAL_HI = 6;
  localparam int S_BLOCK = 7;
  localparam bit [31:0] CH_RESET[CH_SETTINGS] = '{
    32'h0, 32'd96_000, 32'd1000, 32'd0, 32'd96_000_000, 32'h9680_0000, 32'h0000_0098, 32'd100
  };
  localparam bit [31:0] CH_MASK[CH_SETTINGS] = '{
    32'h0000_037F, 32'h07FF_FFFF, 32'h7FFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
    32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0001_FFFF
  };
  localparam bit [7:0] CH_ACTIVE_OFFSET = 8'h40;
  localparam bit [7:0] CH_FTB_ACTIVE = 8'h60;
  localparam bit [7:0] CH_STATE = 8'h64;
  localparam bit [7:0] CH_RESULT = 8'h80;
  localparam bit [7:0] CH_STATS = 8'hC0;

  // STATUS bits
  localparam int ST_COMMIT_DONE = 0;
  localparam int ST_RESULT = 4;
  localparam int ST_NO_SIGNAL = 8;
  localparam bit [31:0] STATUS_MASK = 32'h0F1F_3FF1;

  // commit refusal codes
  localparam int ERR_EMPTY = 1;
  localparam int ERR_OVERLAP = 2;
  localparam int ERR_MODE = 3;
  localparam int ERR_RANGE = 4;
  localparam int ERR_SPAN = 5;
  localparam int ERR_STREAM = 6;
  localparam int ERR_PAIRING = 7;
  localparam int ERR_FTB = 8;
  localparam int ERR_ROOM = 9;

  // modes
  localparam int MODE_LSQ = 1;
  localparam int MODE_RATIO = 2;
  localparam int MODE_TI = 3;
  localparam int MODE_PULSE = 4;

  // result flag bits
  localparam int F_PARTIAL = 0;
  localparam int F_NO_SIGNAL = 1;
  localparam int F_NO_DATA = 2;
  localparam int F_SHORT = 3;
  localparam int F_GAP = 4;
  localparam int F_UNCAL = 5;
  localparam int F_CLAMP = 6;
  localparam int F_SPACING = 7;
  localparam int F_MISSED = 10;
  localparam int F_SATURATED = 9;

  typedef bit [31:0] ch_regs_t[CH_SETTINGS];

  function automatic bit cfg_enable(ch_regs_t regs);
    return regs[S_CFG][0];
  endfunction

  function automatic int cfg_mode(ch_regs_t regs);
    return int'(regs[S_CFG][3:1]);
  endfunction

  function automatic bit cfg_fall(ch_regs_t regs);
    return regs[S_CFG][4];
  endfunction

  // CFG bit 5, or raw streaming (mode 6)
  function automatic bit cfg_stream(ch_regs_t regs);
    return regs[S_CFG][5] || regs[S_CFG][3:1] == 3'd6;
  endfunction

  function automatic int cfg_partner(ch_regs_t regs);
    return int'(regs[S_CFG][9:8]);
  endfunction

  function automatic bit cfg_paired(ch_regs_t regs);
    return cfg_mode(regs) == MODE_RATIO || cfg_mode(regs) == MODE_TI || regs[S_CFG][6];
  endfunction

  function automatic bit [63:0] cfg_nominal(ch_regs_t regs);
    return {regs[S_NOMINAL_HI], regs[S_NOMINAL_LO]};
  endfunction

  // cycle arithmetic, on unwrapped cycle numbers
  function automatic longint unsigned min_cycle(longint unsigned a, longint unsigned b);
    return a < b ? a : b;
  endfunction

  function automatic longint unsigned max_cycle(longint unsigned a, longint unsigned b);
    return a > b ? a : b;
  endfunction

  // a change that happens in one cycle of [lo, hi]; hi = NEVER while unbounded
  class kt_ref_event;
    longint unsigned lo;
    longint unsigned hi;
    string what;

    function new(longint unsigned lo, longint unsigned hi, string what);
      this.lo   = lo;
      this.hi   = hi;
      this.what = what;
    endfunction

    function string describe();
      if (hi == NEVER) return $sformatf("%s from cycle %0d on", what, lo);
      return $sformatf("%s in cycles %0d to %0d", what, lo, hi);
    endfunction

    // surely in a cycle of [from, to]
    function bit surely_within(longint unsigned from, longint unsigned to);
      return lo >= from && hi <= to;
    endfunction

    // possibly in a cycle of [from, to]
    function bit maybe_within(longint unsigned from, longint unsigned to);
      return hi >= from && lo <= to;
    endfunction

    // narrow to [from, to]; 0 when the window would become empty
    function bit pin(longint unsigned from, longint unsigned to);
      longint unsigned new_lo = max_cycle(lo, from);
      longint unsigned new_hi = min_cycle(hi, to);
      if (new_lo > new_hi) return 1'b0;
      lo = new_lo;
      hi = new_hi;
      return 1'b1;
    endfunction
  endclass

  // a commit as accepted, with the shadow settings it carries
  class kt_ref_commit;
    longint unsigned write_cycle;
    bit [3:0] mask;
    bit [31:0] epoch;
    ch_regs_t settings[NUM_CH];
    kt_ref_event marker[NUM_CH];
    kt_ref_event done;

    function new(longint unsigned write_cycle, bit [3:0] mask, bit [31:0] epoch);
      this.write_cycle = write_cycle;
      this.mask = mask;
      this.epoch = epoch;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        marker[ch] = new(write_cycle + 2, NEVER, $sformatf("ch%0d marker of epoch %0d", ch, epoch));
      end
      if (mask == 0) done = new(write_cycle, write_cycle + 3, $sformatf("commit %0d done", epoch));
      else done = new(write_cycle + 2, NEVER, $sformatf("commit %0d done", epoch));
    endfunction

    // a channel's switch record left timestamp assembly somewhere in [lo, hi]
    function void marker_known(int ch, longint unsigned lo, longint unsigned hi);
      longint unsigned done_lo = write_cycle + 2;
      longint unsigned done_hi = 0;
      void'(marker[ch].pin(lo, hi));
      for (int c = 0; c < NUM_CH; c++) begin
        if (!mask[c]) continue;
        done_lo = max_cycle(done_lo, marker[c].lo);
        done_hi = max_cycle(done_hi, marker[c].hi);
      end
      void'(done.pin(done_lo, done_hi));
    endfunction
  endclass

  // the tag of an arm, or a switch token
  class kt_ref_tag;
    bit token;
    bit boundary;
    bit epoch_switch;
    bit stop;
    bit fall;
    bit [31:0] epoch;
    bit [31:0] gate;
    longint unsigned arm_cycle;
    longint unsigned timeout;
    kt_ref_commit commit;
    bit stop_follows;
    bit cal;
    bit stream;
    bit trig;
    bit switch_short;
    longint unsigned trig_valid;
    bit holds;
    bit [TICK_W-1:0] tick;
    int tick_channel;
    bit late;
    bit behind_trigger;

    function string describe();
      if (token) return $sformatf("%s token of epoch %0d", stop ? "stop" : "switch", epoch);
      if (cal) return $sformatf("calibration arm in cycle %0d", arm_cycle);
      if (trig)
        return $sformatf("triggered arm after cycle %0d (%s edge, epoch %0d, gate %0d)", trig_valid,
                         fall ? "falling" : "rising", epoch, gate);
      return $sformatf("arm in cycle %0d (%s%s%s edge, epoch %0d, gate %0d)", arm_cycle,
                       boundary ? "boundary, " : "", epoch_switch ? "switch, " : "",
                       fall ? "falling" : "rising", epoch, gate);
    endfunction
  endclass

  // one timestamp as the sequencer sees it
  typedef struct {
    bit [63:0] ts;
    bit [47:0] count;
    bit uncal;
    bit clamp;
    bit spacing;
    bit [31:0] gate;
    longint unsigned cycle;
  } stamp_t;

  typedef bit [31:0] words_t[16];

  // what a channel's sequencer holds against calibration arms of a triggered role
  typedef struct {
    longint unsigned cycle;
    bit pulse_busy;
    bit total_busy;
    bit interval_waiting;
  } quiet_t;

  // a job as it entered kt_fin, or a gate result as it left
  typedef struct {
    longint unsigned cycle;
    bit [31:0] epoch;
    bit [31:0] gate;
  } fin_out_t;

  // a ratio job that still waited when its channel's next close went to kt_lsq
  typedef struct {
    longint unsigned cycle;
    bit [31:0] ratio_epoch;
    bit [31:0] ratio_gate;
    bit [31:0] close_epoch;
    bit [31:0] close_gate;
  } ratio_behind_t;

  // a record that another channel's sequencer decides on
  class kt_ref_crossing;
    int channel;
    kt_ref_tag tag;
    bit stamp;
    bit [63:0] ts;
    bit [47:0] count;
    bit uncal;
    bit clamp;
    bit have_previous;
    bit [47:0] previous_count;
    bit previous_fall;
    longint unsigned cycle;
    bit [NUM_CH-1:0] taken;
    bit [NUM_CH-1:0] loaded;
  endclass

  // a predicted gate result
  class kt_ref_result;
    int channel;
    int index;
    bit [31:0] words[16];
    bit [15:0] known = 16'hFFFF;
    kt_ref_event written;
    longint unsigned closed;
    bit read_seen;
    string origin;

    function string describe();
      return $sformatf("ch%0d result %0d (%s, closed in cycle %0d): epoch %0d gate %0d samples %0d flags %h dn %0d dt %0d",
                       channel, index, origin, closed, words[1], words[2], words[3], words[0][31:16],
                       {words[11], words[10]}, {words[13], words[12]});
    endfunction
  endclass

  // a closed gate as its channel offers it to a ratio partner
  class kt_ref_offer;
    bit [31:0] epoch;
    bit [31:0] gate;
    bit [15:0] flags;
    bit [47:0] delta_count;
    bit [63:0] delta_time;
    bit enough;

    // as A keeps it: the tick of B's latest boundary or switch record
    // before the one that closed the gate, where the gate began
    bit open_known;
    bit [TICK_W-1:0] open_tick;
    int open_channel;

    function kt_ref_offer noted(bit known, bit [TICK_W-1:0] tick, int tick_channel);
      kt_ref_offer kept = new();
      kept.epoch = epoch;
      kept.gate = gate;
      kept.flags = flags;
      kept.delta_count = delta_count;
      kept.delta_time = delta_time;
      kept.enough = enough;
      kept.open_known = known;
      kept.open_tick = tick;
      kept.open_channel = tick_channel;
      return kept;
    endfunction
  endclass

  // a gate result on its way into the statistics; a ratio waits for B's gate
  class kt_ref_stats_entry;
    kt_ref_result result;
    bit [31:0] epoch;
    bit [31:0] gate;
    bit [15:0] flags;
    longint signed value;
    int unsigned block_length;
    bit has_stats;
    bit value_known;
    bit [63:0] open_ts;
    longint unsigned cycle;
    longint unsigned seq_key;
    bit waiting;
    int partner;
    bit [47:0] delta_count;
    bit [63:0] delta_time;
    bit [63:0] nominal;
    bit enough;

    // tick of the record that closed a ratio gate, when it is a tick of A's own schedule
    bit close_tick_known;
    bit [TICK_W-1:0] close_tick;
  endclass

  // A ratio event of one sequencer cycle. The records of one cycle are
  // taken A's side first: the closes and loads of every channel, then what
  // each channel offers as a B (its closed gate and its position).
  class kt_ref_ratio_event;
    longint unsigned key;
    int side;
    int channel;
    bit close;
    int close_mode;
    bit [31:0] close_epoch;
    bit [31:0] close_gate;
    kt_ref_stats_entry entry;
    bit load;
    int load_partner;
    kt_ref_offer offer;
    bit position;
    bit [31:0] position_epoch;
    bit [31:0] position_gate;
    bit position_boundary;
    bit position_switch;
    bit position_token;
    bit [TICK_W-1:0] position_tick;
    int position_tick_channel;
  endclass

  typedef class kt_ref_model;

  `include "kt_ref_lsq.svh"
  `include "kt_ref_calib.svh"
  `include "kt_ref_stream.svh"
  `include "kt_ref_modes.svh"
  `include "kt_ref_stats.svh"

  // Per-channel schedule, capture and gate sequencer. The schedule is stepped
  // only through the cycles in which something can happen, and each step
  // predicts the arms and disarms that the core must drive in that cycle.
  class kt_ref_channel;
    int index;
    kt_ref_model model;

    // schedule
    bit running;
    ch_regs_t active;
    bit [31:0] epoch;
    longint unsigned next_tick;
    bit first_tick;
    int unsigned since_boundary;
    bit [31:0] gate_index;
    bit deferred;
    bit deferred_boundary;
    bit deferred_switch;
    bit deferred_short;
    bit [31:0] deferred_gate;
    bit [TICK_W-1:0] deferred_number;
    int deferred_channel;
    longint unsigned deferred_latest;
    bit [TICK_W-1:0] own_ticks;
    kt_ref_commit deferred_commit;
    kt_ref_commit pending;
    bit pending_acted;
    longint unsigned stepped;
    // the cycle of the latest tick of the own schedule
    longint unsigned own_tick_cycle;

    // a tick of the partner's schedule, handed over by the partner's own step
    bit follow_due;
    longint unsigned follow_cycle;
    bit follow_boundary;
    bit follow_switch;
    bit follow_short;
    bit [31:0] follow_gate;
    bit [TICK_W-1:0] follow_number;
    int follow_channel;

    // a tick of the schedule a moving channel is to take, kept until its own step decides
    bit move_due;
    longint unsigned move_cycle;
    bit move_boundary;
    bit [31:0] move_gate;
    bit [TICK_W-1:0] move_number;
    int move_channel;

    // arm and response
    bit armed_ever;
    bit triggered_arm_cycles[longint unsigned];
    longint unsigned last_arm;
    bit response_seen;
    longint unsigned last_response;
    longint unsigned last_record_response;
    bit record_seen;
    kt_ref_tag outstanding;

    // sequencer state behind cal_quiet, each snapshot from its record's r + 10
    quiet_t quiet_log[$];
    bit [TICK_W-1:0] answer_tick;
    bit [1:0] answer_tick_channel;
    bit [TICK_W-1:0] own_tick;
    bit [1:0] own_tick_channel;
    bit behind;
    bit timeout_done;
    bit last_arm_cal;
    longint unsigned deferred_tick;
    longint unsigned last_tick;
    longint unsigned token_cycle;
    bit spacing_carry;

    // pulse width hold: the last measurement arm and the cycle a hold ends
    bit last_measure_pulse;
    bit last_measure_fall;
    longint unsigned hold_end;

    // expected outputs
    bit arm_expected;
    longint unsigned arm_cycle;
    kt_ref_tag arm_tag;
    bit arm_seen;
    longint unsigned disarm_cycles[$];
    bit disarm_maybe[$];
    bit disarm_seen[$];

    // capture
    kt_ref_tag tags[$];
    bit have_count;
    bit [47:0] last_count;
    longint unsigned last_nonempty;

    // sequencer
    bit [63:0] switch_ts;
    ch_regs_t seq_regs;
    bit [31:0] seq_epoch;
    bit [31:0] seq_ftb;
    bit gate_open;
    stamp_t open_stamp;
    stamp_t last_stamp;
    stamp_t gate_stamps[$];
    int unsigned samples;
    bit gate_spacing;
    bit gate_gap;
    bit gate_missed;
    bit gap_pending;
    // the response cycle (or token pop) of the record being sequenced, and
    // its tick when it is a tick record (neither a token nor TRIG)
    longint unsigned seq_key;
    bit seq_tick_record;
    bit [TICK_W-1:0] seq_tick;
    int seq_tick_channel;

    // triggers asked for this channel, oldest first, until their arms go out
    kt_ref_tag triggers[$];

    // pulse width measurement and the triggers it has not had answered
    int pulse_state;
    int unsigned pulse_unanswered;

    // gate-by-partner totalize sends no trigger while one is unanswered
    bit total_unanswered;

    // time interval as A's sequencer runs it
    kt_ref_interval interval_seq;
    kt_ref_replay interval_gates;

    // results and status
    kt_ref_result results[$];
    kt_ref_event no_signal_sets[$];

    function new(int index, kt_ref_model model);
      this.index = index;
      this.model = model;
      clear(0);
    endfunction

    function void clear(longint unsigned cycle);
      running = 1'b0;
      for (int i = 0; i < CH_SETTINGS; i++) active[i] = CH_RESET[i];
      active[S_CFG][9:8] = 2'(index);
      epoch = 0;
      next_tick = NEVER;
      own_ticks = '0;
      first_tick = 1'b0;
      since_boundary = 0;
      gate_index = 0;
      deferred = 1'b0;
      deferred_commit = null;
      follow_due = 1'b0;
      move_due = 1'b0;
      own_tick_cycle = NEVER;
      pending = null;
      pending_acted = 1'b0;
      stepped = cycle;
      armed_ever = 1'b0;
      response_seen = 1'b1;
      outstanding = null;
      timeout_done = 1'b0;
      last_arm_cal = 1'b0;
      record_seen = 1'b0;
      quiet_log.delete();
      answer_tick = '0;
      answer_tick_channel = '0;
      own_tick = '0;
      own_tick_channel = '0;
      behind = 1'b0;
      token_cycle = NEVER;
      last_tick = NEVER;
      last_measure_pulse = 1'b0;
      last_measure_fall = 1'b0;
      hold_end = 0;
      spacing_carry = 1'b0;
      arm_expected = 1'b0;
      arm_tag = null;
      disarm_cycles.delete();
      disarm_maybe.delete();
      disarm_seen.delete();
      tags.delete();
      have_count = 1'b0;
      seq_regs = active;
      seq_epoch = 0;
      seq_ftb = GLOBAL_RESET[G_FTB];
      gate_open = 1'b0;
      gate_missed = 1'b0;
      gap_pending = 1'b0;
      seq_tick_record = 1'b0;
      triggers.delete();
      pulse_state = 0;
      pulse_unanswered = 0;
      total_unanswered = 1'b0;
      if (interval_seq == null) interval_seq = new(index);
      interval_gates = new();
      interval_seq.clear();
      results.delete();
      no_signal_sets.delete();
    endfunction

    // the macro may be armed in this cycle
    function bit free_at(longint unsigned cycle);
      if (cycle <= model.window_end) return 1'b0;
      if (!armed_ever) return 1'b1;
      if (!response_seen) return 1'b0;
      return cycle >= last_arm + REARM_MIN && cycle >= last_response + 2;
    endfunction

    // tick and calibration arms also wait for the end of a pulse width hold
    function bit tick_free_at(longint unsigned cycle);
      return free_at(cycle) && cycle > hold_end;
    endfunction

    function longint unsigned next_free(longint unsigned after);
      longint unsigned cycle = max_cycle(after, model.window_end + 1);
      if (armed_ever) begin
        if (!response_seen) return NEVER;
        cycle = max_cycle(cycle, last_arm + REARM_MIN);
        cycle = max_cycle(cycle, last_response + 2);
      end
      return cycle;
    endfunction

    // the channel ticks on its partner's schedule now
    function bit follows_partner();
      return running && active[S_CFG][6];
    endfunction

    // A commit that makes the channel follow a partner, or leave a partner
    // that joins a third channel, has reached it and waits for its switch.
    // The lower-numbered follower of a crosswise swap leaves on a boundary
    // tick of the schedule it follows, so it does not count.
    function bit waiting(longint unsigned cycle);
      int partner;
      if (pending == null || pending_acted || cycle < pending.write_cycle + 2 || !cfg_enable(pending.settings[index]))
        return 1'b0;
      if (pending.settings[index][S_CFG][6]) return 1'b1;
      if (!follows_partner()) return 1'b0;
      partner = cfg_partner(active);
      return pending.mask[partner] && cfg_enable(pending.settings[partner]) && pending.settings[partner][S_CFG][6] &&
             cfg_partner(pending.settings[partner]) != index && !crosswise_low();
    endfunction

    // this channel leaves a partner that swaps crosswise, and it is the lower-numbered follower
    function bit crosswise_low();
      kt_ref_channel partner = model.channels[cfg_partner(active)];
      kt_ref_channel joined;
      if (!partner.swap_join()) return 1'b0;
      joined = model.channels[cfg_partner(pending.settings[partner.index])];
      if (joined.index == index) return 1'b0;
      return cfg_partner(pending.settings[cfg_partner(joined.active)]) == index;
    endfunction

    // The channel whose own schedule carries the switch of a waiting
    // channel: the one that the new partner follows, or on a leave the one
    // that the third channel follows. -1 while that is no running channel
    // on its own schedule.
    function int switch_leader();
      kt_ref_channel target;
      kt_ref_channel leader;
      if (pending.settings[index][S_CFG][6]) target = model.channels[cfg_partner(pending.settings[index])];
      else target = model.channels[cfg_partner(pending.settings[cfg_partner(active)])];
      if (!target.running) return -1;
      leader = target.follows_partner() ? model.channels[cfg_partner(target.active)] : target;
      return leader.running && !leader.follows_partner() ? leader.index : -1;
    endfunction

    // A waiting channel takes no calibration arm in w + 2, and from w + 3
    // only with no tick of the switch schedule in the span.
    function bit wait_clear(longint unsigned cycle);
      int leader;
      kt_ref_channel schedule;
      if (!waiting(cycle)) return 1'b1;
      if (cycle < pending.write_cycle + 3) return 1'b0;
      leader = switch_leader();
      if (leader < 0) return 1'b0;
      schedule = model.channels[leader];
      return schedule.own_tick_cycle != cycle && schedule.next_tick > cycle + 3 + longint'(model.fe_latency);
    endfunction

    // The first cycle in which the boundary of a swap can fall: w + 2 when
    // two channels swap roles, w + 3 when two pairs swap crosswise.
    function longint unsigned swap_from();
      kt_ref_channel follower = model.channels[cfg_partner(pending.settings[index])];
      return pending.write_cycle + (cfg_partner(follower.active) == index ? 2 : 3);
    endfunction

    // A channel that the commit moves from partner P to partner Q has moved
    // once P has stopped or joined a third channel and it has not switched
    // yet. From then on it takes the ticks of the schedule that Q follows.
    // The old partner steps ahead of the channel in every cycle
    // (step_rank), so its stop or join is seen in its own cycle.
    function bit moving();
      if (pending == null || pending_acted || !follows_partner() || !cfg_enable(pending.settings[index]) ||
          !pending.settings[index][S_CFG][6])
        return 1'b0;
      return cfg_partner(pending.settings[index]) != cfg_partner(active);
    endfunction

    function bit moved();
      kt_ref_channel old_partner;
      if (!moving()) return 1'b0;
      old_partner = model.channels[cfg_partner(active)];
      return !old_partner.running || old_partner.follows_partner();
    endfunction

    // the schedule a moving channel is to take: Q's own, or Q's partner's while Q still follows it
    function int move_plan();
      kt_ref_channel new_partner;
      if (!moving()) return -1;
      new_partner = model.channels[cfg_partner(pending.settings[index])];
      if (!new_partner.running) return -1;
      return new_partner.follows_partner() ? cfg_partner(new_partner.active) : new_partner.index;
    endfunction

    function int move_source();
      return moved() ? move_plan() : -1;
    endfunction

    // the channel whose ticks this one takes in the cycles ahead, -1 for its own
    function int tick_source();
      if (pending != null && !pending_acted && cfg_enable(pending.settings[index]) &&
          pending.settings[index][S_CFG][6] && !swap_join())
        return cfg_partner(pending.settings[index]);
      if (follows_partner()) return cfg_partner(active);
      return -1;
    endfunction

    // Ticks handed over from another channel must be taken in the same
    // cycle, so such a channel steps after the channel it takes them from,
    // also when that one takes them from a third. A channel that has stepped
    // in this cycle already has handed its tick over.
    function int step_rank(longint unsigned cycle);
      int rank = 0;
      int source = tick_source();
      while (source >= 0 && rank < NUM_CH) begin
        rank++;
        if (model.channels[source].stepped >= cycle) break;
        source = model.channels[source].tick_source();
      end

      // a moving channel also steps after its old partner, whose stop or join starts the move
      if (moving() && model.channels[cfg_partner(active)].stepped < cycle) begin
        int after_old = model.channels[cfg_partner(active)].step_rank(cycle) + 1;
        if (after_old > rank) rank = after_old;
      end
      return rank;
    endfunction

    // a channel that follows its partner now and goes onto its own schedule under this commit
    function bit leaves(kt_ref_commit commit);
      return follows_partner() && pending == commit && commit != null && !pending_acted &&
             cfg_enable(commit.settings[index]) && !commit.settings[index][S_CFG][6];
    endfunction

    // A channel on its own schedule that is to follow a channel L, which
    // leaves its own leader in the same commit, where the commit closes a
    // ring back to this channel: L follows this channel (two channels swap
    // roles), or L's leader joins a channel that follows this one and
    // leaves it too (two pairs swap crosswise). The whole ring switches in
    // one cycle. With two leavers, that is the first boundary tick in w + 3
    // or later of the lower-numbered leaver's partner, and this channel is
    // that partner.
    function bit swap_join();
      kt_ref_channel follower;
      kt_ref_channel leader;
      kt_ref_channel other;
      if (pending == null || pending_acted || !running || follows_partner()) return 1'b0;
      if (!cfg_enable(pending.settings[index]) || !pending.settings[index][S_CFG][6]) return 1'b0;
      follower = model.channels[cfg_partner(pending.settings[index])];
      if (!follower.leaves(pending)) return 1'b0;
      leader = model.channels[cfg_partner(follower.active)];
      if (leader.index == index) return 1'b1;
      if (leader.pending != pending || !leader.running || leader.follows_partner() ||
          !cfg_enable(pending.settings[leader.index]) || !pending.settings[leader.index][S_CFG][6])
        return 1'b0;
      other = model.channels[cfg_partner(pending.settings[leader.index])];
      return other.leaves(pending) && cfg_partner(other.active) == index && other.index < follower.index;
    endfunction

    // the next tick of the schedule the channel follows
    function longint unsigned schedule_next();
      kt_ref_channel partner;
      int source;
      if (!running) return NEVER;
      if (!follows_partner()) return next_tick;
      if (moved()) begin
        source = move_source();
        if (source < 0 || !model.channels[source].running) return NEVER;
        return model.channels[source].next_tick;
      end
      partner = model.channels[cfg_partner(active)];
      return partner.running ? partner.next_tick : NEVER;
    endfunction

    // A tick of channel `from` in this cycle, called from its step after its
    // own switch. A channel on that schedule takes it as its own tick. The
    // partner's first tick under a commit is also the switch of a channel
    // that the same commit moves onto that schedule or off it.
    function void partner_ticked(int from, longint unsigned cycle, bit boundary, bit [31:0] gate, bit [31:0] epoch,
                                 bit [TICK_W-1:0] number, bit leave_short = 1'b0);
      bit on_schedule = follows_partner() && cfg_partner(active) == from;
      bit switching = pending != null && !pending_acted && cycle >= pending.write_cycle + 2 &&
                      epoch == pending.epoch && cfg_enable(pending.settings[index]) &&
                      (pending.settings[index][S_CFG][6] ? cfg_partner(pending.settings[index]) == from : on_schedule);
      if (!on_schedule && !switching) begin
        if (move_plan() == from) begin
          move_due = 1'b1;
          move_cycle = cycle;
          move_boundary = boundary;
          move_gate = gate;
          move_number = number;
          move_channel = from;
        end
        return;
      end

      // A channel that moves to another partner switches on the new
      // partner's tick. The old partner can tick in the same cycle, and then
      // the switch wins that cycle.
      if (follow_due && follow_cycle == cycle && follow_switch && !switching) return;
      follow_due = 1'b1;
      follow_cycle = cycle;
      follow_boundary = boundary || switching;
      follow_switch = switching;
      follow_short = switching && running && (!on_schedule || leave_short);
      follow_gate = switching ? 32'h0 : gate;
      follow_number = number;
      follow_channel = from;
    endfunction

    // The switch of a channel that goes onto its own schedule is its first
    // tick under the new settings, so a channel that the same commit makes
    // follow it switches on it.
    function void announce_to_joiners(longint unsigned cycle, string reach);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        kt_ref_channel other = model.channels[ch];
        if (ch == index || other.pending != deferred_commit || !cfg_enable(deferred_commit.settings[ch]) ||
            !deferred_commit.settings[ch][S_CFG][6] || cfg_partner(deferred_commit.settings[ch]) != index)
          continue;
        model.count_reach(reach);
        if (total_by_partner(deferred_commit.settings[ch])) model.count_reach("join_leaver_counted");
        other.partner_ticked(index, cycle, 1'b1, 32'h0, epoch, own_ticks);
      end
    endfunction

    // the next cycle after the last stepped one in which something can happen
    function longint unsigned next_step();
      longint unsigned cycle = NEVER;
      if (follow_due) cycle = min_cycle(cycle, follow_cycle);
      if (move_due) cycle = min_cycle(cycle, move_cycle);
      if (pending != null && !pending_acted && pending.write_cycle + 2 > stepped)
        cycle = min_cycle(cycle, pending.write_cycle + 2);
      if (running) cycle = min_cycle(cycle, next_tick);
      if (outstanding != null && !response_seen && !timeout_done)
        cycle = min_cycle(cycle, last_arm + outstanding.timeout);
      if (deferred) cycle = min_cycle(cycle, next_free(max_cycle(stepped + 1, hold_end + 1)));
      if (triggers.size() > 0) begin
        if (running) cycle = min_cycle(cycle, next_free(max_cycle(stepped + 1, triggers[0].trig_valid + 1)));
        else cycle = min_cycle(cycle, max_cycle(stepped + 1, triggers[0].trig_valid + 1));
      end
      if (model.calib.collecting(index)) cycle = min_cycle(cycle, (stepped + 8) & ~64'd7);
      return cycle;
    endfunction

    // A calibration arm in cycle a needs cal_want in a - 1, a free channel, no
    // token pushed in a and no tick in the span a to a + 3 + FE_LATENCY. In a
    // triggered role it also needs cal_quiet in a - 1 and no record response
    // after a - 11. Outside a deferred tick, a must be a slot.
    function bit cal_slot(longint unsigned cycle);
      return (cycle % COARSE_MOD) % 8 == 0 && cal_ready(cycle);
    endfunction

    function bit cal_ready(longint unsigned cycle);
      if (!cal_ready_any_role(cycle)) return 1'b0;
      if (model.triggered_role(index, cycle)) begin
        if ((cycle % COARSE_MOD) % 8 != 0 || !model.cal_quiet(index, cycle - 1)) return 1'b0;
        if (record_seen && last_record_response + 11 > cycle) return 1'b0;
      end
      return 1'b1;
    endfunction

    // the conditions that hold for a channel in any role
    function bit cal_ready_any_role(longint unsigned cycle);
      if (!model.calib.want(index, cycle - 1)) return 1'b0;
      if (!tick_free_at(cycle) || token_cycle == cycle) return 1'b0;
      if (trigger_waiting(cycle)) return 1'b0;
      if (!wait_clear(cycle)) return 1'b0;
      if (schedule_next() <= cycle + 3 + longint'(model.fe_latency)) return 1'b0;
      return 1'b1;
    endfunction

    // a calibration arm in cycle a, disarmed in a + 1
    function void cal_arm(longint unsigned cycle);
      kt_ref_tag tag = new();
      tag.cal = 1'b1;
      tag.arm_cycle = cycle;
      tag.epoch = epoch;
      tag.gate = gate_index;
      tag.timeout = NEVER >> 8;
      armed_ever = 1'b1;
      last_arm = cycle;
      last_arm_cal = 1'b1;
      response_seen = 1'b0;
      timeout_done = 1'b1;
      outstanding = tag;
      tags.push_back(tag);
      arm_expected = 1'b1;
      arm_cycle = cycle;
      arm_tag = tag;
      arm_seen = 1'b0;
      expect_disarm(cycle + 1, 1'b0);
      model.calib.note_arm(index);
      if (model.triggered_role(index, cycle)) begin
        ch_regs_t regs = model.active_read(index, cycle);
        if (cfg_mode(regs) == MODE_PULSE) model.count_reach("cal_arm_pulse");
        else if (total_by_partner(regs)) model.count_reach("cal_arm_total_partner");
        else model.count_reach("cal_arm_interval_b");
        if (model.partner_window(index, cycle)) model.count_reach("cal_arm_partner_window");
      end
    endfunction

    function void expect_disarm(longint unsigned cycle, bit maybe);
      if (disarm_cycles.size() > 0 && disarm_cycles[$] == cycle) begin
        disarm_maybe[$] = disarm_maybe[$] && maybe;
        return;
      end
      disarm_cycles.push_back(cycle);
      disarm_maybe.push_back(maybe);
      disarm_seen.push_back(1'b0);
    endfunction

    // The earliest cycle in which the switch of a commit written in cycle w
    // can leave timestamp assembly. A running channel that stays enabled
    // switches on a boundary arm, whose response comes at least
    // FE_LATENCY + 1 cycles after the boundary tick.
    function longint unsigned earliest_marker(longint unsigned w, ch_regs_t settings);
      longint unsigned boundary_tick;
      longint unsigned gate_span;
      if (!running || !cfg_enable(settings)) return w + 2;
      if (settings[S_CFG][6] || follows_partner()) return w + 2;
      gate_span = longint'(active[S_GATE]) * longint'(active[S_SAMPLE]);
      if (first_tick) boundary_tick = next_tick;
      else boundary_tick = next_tick + (longint'(active[S_GATE]) - longint'(since_boundary) - 1) *
                                        longint'(active[S_SAMPLE]);
      while (boundary_tick < w + 2) boundary_tick += gate_span;
      return boundary_tick + 1 + longint'(model.fe_latency);
    endfunction

    // The active settings in a cycle that the schedule may not have reached
    // yet. A pending commit of a running channel that stays on its own
    // schedule switches at its first boundary tick in w + 2 or later, any
    // other in w + 2.
    function ch_regs_t active_at(longint unsigned cycle);
      return pending_switched(cycle) ? pending.settings[index] : model.active_read(index, cycle);
    endfunction

    // epoch of that copy, the epoch of the commit that switched the channel
    function bit [31:0] active_epoch_at(longint unsigned cycle);
      return pending_switched(cycle) ? pending.epoch : model.active_epoch_read(index, cycle);
    endfunction

    // the pending commit will have switched the channel by this cycle
    function bit pending_switched(longint unsigned cycle);
      longint unsigned switch_cycle;
      longint unsigned gate_span = longint'(active[S_GATE]) * longint'(active[S_SAMPLE]);
      if (pending == null || pending_acted || (running && pending.settings[index][S_CFG][6])) return 1'b0;
      switch_cycle = pending.write_cycle + 2;
      if (running && cfg_enable(pending.settings[index]) && !follows_partner()) begin
        if (first_tick) switch_cycle = next_tick;
        else switch_cycle = next_tick + (longint'(active[S_GATE]) - longint'(since_boundary) - 1) *
                                       longint'(active[S_SAMPLE]);
        while (switch_cycle < pending.write_cycle + 2) switch_cycle += gate_span;
      end
      return cycle > switch_cycle;
    endfunction

    // copy a commit's settings into the schedule
    function void load_switch(kt_ref_commit commit, longint unsigned cycle);
      ch_regs_t next = commit.settings[index];
      if (cfg_enable(active) && cfg_mode(active) == MODE_TI && cfg_enable(next) && cfg_mode(next) == MODE_TI &&
          cfg_partner(next) != cfg_partner(active) && model.channels[cfg_partner(active)].rearm_out())
        model.count_reach("ti_partner_moved_rearm_out");
      active = commit.settings[index];
      epoch  = commit.epoch;
      model.set_active(index, active, cycle + 1, epoch);
    endfunction

    function void push_token(kt_ref_commit commit, bit stop, longint unsigned cycle);
      kt_ref_tag tag = new();
      tag.token = 1'b1;
      tag.stop = stop;
      tag.epoch_switch = 1'b1;
      tag.epoch = commit.epoch;
      tag.commit = commit;
      tag.arm_cycle = cycle;
      tag.stream = cfg_stream(commit.settings[index]);
      token_cycle = cycle;
      if (stop && outstanding != null && !response_seen) outstanding.stop_follows = 1'b1;
      tags.push_back(tag);
      if (tags.size() == 1) pop_tokens(cycle);
    endfunction

    // a tick defers until the channel is free and merges into a deferred one
    function void take_tick(longint unsigned cycle, bit boundary, bit switching, bit short_close,
                            bit [TICK_W-1:0] number, int owner);
      last_tick = cycle;
      if (!deferred) begin
        deferred_tick = cycle;
        deferred = 1'b1;
        deferred_boundary = 1'b0;
        deferred_switch = 1'b0;
        deferred_short = 1'b0;
      end
      deferred_boundary |= boundary;
      deferred_switch |= switching;
      deferred_short |= short_close;
      deferred_gate = gate_index;
      deferred_number = number;
      deferred_channel = owner;
      deferred_latest = cycle;
    endfunction

    // everything that happens in one cycle, in the order the schedule acts
    function void step(longint unsigned cycle);
      bit boundary;
      bit switching;
      bit ticked = 1'b0;
      bit deferred_first;

      // commit actions two cycles after the write
      if (pending != null && !pending_acted && cycle == pending.write_cycle + 2) begin
        if (!cfg_enable(pending.settings[index])) begin
          bit was_running = running;
          pending_acted = 1'b1;
          model.calib.channel_stopped(index, cycle, outstanding != null && outstanding.cal && !response_seen);
          if (outstanding != null && outstanding.cal) begin
            // disarmed in a + 1 already
          end else if (running && outstanding != null && !response_seen) begin
            // the stop's disarm ends the arm, so its timeout disarms nothing
            expect_disarm(cycle, 1'b0);
            timeout_done = 1'b1;
          end else if (running && outstanding != null && last_response + 1 == cycle)
            expect_disarm(cycle, 1'b1);
          // A tick of the own schedule in the stop cycle is counted, though it
          // arms nothing here. A channel that follows this one is armed on it,
          // with the gate index stepped at a boundary.
          if (running && !follows_partner() && next_tick == cycle) begin
            if (first_tick) begin
              boundary = 1'b1;
              gate_index = 0;
            end else begin
              since_boundary++;
              boundary = since_boundary >= active[S_GATE];
              if (boundary) gate_index++;
            end
            own_ticks++;
            own_tick_cycle = cycle;
            for (int ch = 0; ch < NUM_CH; ch++)
              if (ch != index) model.channels[ch].partner_ticked(index, cycle, boundary, gate_index, epoch, own_ticks);
            if (boundary) model.count_reach("stop_tick_boundary_follower");
          end
          running = 1'b0;
          deferred = 1'b0;
          foreach (triggers[i]) begin
            if (triggers[i].trig_valid == cycle - 1) model.count_reach("stop_trigger_w1");
            if (triggers[i].trig_valid < cycle) model.count_reach("stop_trigger_dropped");
          end
          triggers.delete();
          follow_due = 1'b0;
          next_tick = NEVER;
          load_switch(pending, cycle);
          push_token(pending, was_running, cycle);
          pending = null;
        end else if (pending.settings[index][S_CFG][6]) begin
          // switches on the partner's first tick under the new settings
        end else if (follows_partner() && !cfg_enable(pending.settings[cfg_partner(active)])) begin
          // The partner stops now, so the channel switches in this cycle
          // onto its own schedule, which counts from here.
          pending_acted = 1'b1;
          deferred_commit = pending;
          load_switch(pending, cycle);
          pending = null;
          follow_due = 1'b0;
          first_tick = 1'b0;
          since_boundary = 0;
          gate_index = 0;
          next_tick = cycle + longint'(active[S_SAMPLE]);
          own_ticks++;
          own_tick_cycle = cycle;
          take_tick(cycle, 1'b1, 1'b1, 1'b1, own_ticks, index);
          ticked = 1'b1;
          announce_to_joiners(cycle, "join_on_partner_stop_switch");
        end else if (!running) begin
          pending_acted = 1'b1;
          load_switch(pending, cycle);
          push_token(pending, 1'b0, cycle);
          pending = null;
          running = 1'b1;
          first_tick = 1'b1;
          next_tick = cycle + 1;
        end
      end

      // no-signal timeout
      if (outstanding != null && !response_seen && !timeout_done &&
          cycle == last_arm + outstanding.timeout) begin
        timeout_done = 1'b1;
        expect_disarm(cycle, 1'b0);
      end

      // A tick of the new partner's schedule counts once the channel has
      // moved. A switch keeps its cycle against it, and the old partner's
      // tick in the move cycle makes one arm with it, with the old
      // partner's fields and either boundary.
      if (move_due && move_cycle <= cycle) begin
        move_due = 1'b0;
        if (move_cycle == cycle && move_source() == move_channel) begin
          if (follow_due && follow_cycle == cycle && follow_switch) begin
            model.count_reach("move_tick_meets_switch");
          end else if (follow_due && follow_cycle == cycle) begin
            model.count_reach("move_tick_meets_old_tick");
            follow_boundary |= move_boundary;
          end else begin
            model.count_reach("move_tick");
            follow_due = 1'b1;
            follow_cycle = cycle;
            follow_boundary = move_boundary;
            follow_switch = 1'b0;
            follow_short = 1'b0;
            follow_gate = move_gate;
            follow_number = move_number;
            follow_channel = move_channel;
          end
        end
      end

      // tick of the partner's schedule
      if (follow_due && follow_cycle == cycle) begin
        bit own_boundary = running && !follows_partner() && next_tick == cycle &&
                           (first_tick || since_boundary + 1 >= active[S_GATE]);
        follow_due = 1'b0;

        // A tick of the own schedule in the cycle of a join is counted,
        // and a channel that the commit moves off this one takes it.
        if (follow_switch && pending.settings[index][S_CFG][6] && running && !follows_partner()) begin
          if (next_tick == cycle) begin
            bit [31:0] own_gate = first_tick ? 32'h0 : gate_index + (own_boundary ? 32'h1 : 32'h0);
            own_ticks++;
            own_tick_cycle = cycle;
            for (int ch = 0; ch < NUM_CH; ch++) begin
              kt_ref_channel other = model.channels[ch];
              if (ch == index || !other.moving() || cfg_partner(other.active) != index) continue;
              model.count_reach("move_join_cycle_tick");
              other.partner_ticked(index, cycle, own_boundary, own_gate, epoch, own_ticks);
            end
          end
        end

        if (follow_switch) begin
          pending_acted = 1'b1;
          deferred_commit = pending;
          load_switch(pending, cycle);
          pending = null;
          running = 1'b1;
          gate_index = 0;
          since_boundary = 0;
          first_tick = 1'b0;
          next_tick = active[S_CFG][6] ? NEVER : cycle + longint'(active[S_SAMPLE]);
        end else begin
          gate_index = follow_gate;
        end
        // a channel that leaves its partner's schedule here takes its own count
        if (follow_switch && !active[S_CFG][6]) begin
          own_ticks++;
          own_tick_cycle = cycle;
          take_tick(cycle, follow_boundary, follow_switch, follow_short, own_ticks, index);
          announce_to_joiners(cycle, "join_on_leaver_switch");
        end else begin
          take_tick(cycle, follow_boundary, follow_switch, follow_short, follow_number, follow_channel);
        end
        ticked = 1'b1;

        // A channel that joins another stops its own schedule here, so a
        // channel that followed it and goes on its own schedule switches in
        // this cycle. Its old gate is cut short unless the schedule it
        // leaves has a boundary tick in this very cycle.
        if (follow_switch && active[S_CFG][6]) begin
          for (int ch = 0; ch < NUM_CH; ch++) begin
            kt_ref_channel other = model.channels[ch];
            if (ch == index || other.pending != deferred_commit || !cfg_enable(deferred_commit.settings[ch]) ||
                deferred_commit.settings[ch][S_CFG][6])
              continue;
            model.count_reach("leave_on_partner_join");
            other.partner_ticked(index, cycle, 1'b1, 32'h0, epoch, follow_number, !own_boundary);
          end
        end
      end else if (follow_due && follow_cycle < cycle) begin
        model.fail($sformatf("ch%0d: partner's tick of cycle %0d taken late", index, follow_cycle));
        follow_due = 1'b0;
      end

      // tick of the own schedule
      if (running && cycle == next_tick && !ticked) begin
        switching = 1'b0;
        if (first_tick) begin
          boundary = 1'b1;
          first_tick = 1'b0;
          since_boundary = 0;
          gate_index = 0;
        end else begin
          since_boundary++;
          boundary = since_boundary >= active[S_GATE];
          if (boundary) begin
            since_boundary = 0;
            gate_index++;
          end
        end
        if (boundary && swap_join() && cycle >= swap_from()) begin
          // The channel that followed this one takes its first own tick here
          // and this channel joins it on that tick, so the arm carries that
          // channel's count.
          kt_ref_channel other = model.channels[cfg_partner(pending.settings[index])];
          bit [TICK_W-1:0] number = other.own_ticks + 1'b1;
          own_ticks++;
          own_tick_cycle = cycle;
          model.count_reach(cfg_partner(other.active) == index ? "switch_swap" : "switch_swap_crosswise");

          // a follower that the commit moves off this channel is armed on this tick, as on a join
          for (int ch = 0; ch < NUM_CH; ch++) begin
            kt_ref_channel moving_follower = model.channels[ch];
            if (ch == index || !moving_follower.moving() || cfg_partner(moving_follower.active) != index) continue;
            model.count_reach("move_swap_cycle_tick");
            moving_follower.partner_ticked(index, cycle, 1'b1, gate_index, epoch, own_ticks);
          end

          pending_acted = 1'b1;
          deferred_commit = pending;
          load_switch(pending, cycle);
          pending = null;
          gate_index = 0;
          since_boundary = 0;
          next_tick = NEVER;
          take_tick(cycle, 1'b1, 1'b1, 1'b1, number, other.index);
          for (int ch = 0; ch < NUM_CH; ch++)
            if (ch != index && model.channels[ch].leaves(deferred_commit) &&
                cfg_partner(model.channels[ch].active) == index)
              model.channels[ch].partner_ticked(index, cycle, 1'b1, 32'h0, epoch, number);
        end else begin
          if (boundary && pending != null && !pending_acted && cycle >= pending.write_cycle + 2 &&
              !pending.settings[index][S_CFG][6]) begin
            switching = 1'b1;
            pending_acted = 1'b1;
            deferred_commit = pending;
            load_switch(pending, cycle);
            pending = null;
            gate_index = 0;
            since_boundary = 0;
          end
          next_tick = cycle + longint'(active[S_SAMPLE]);
          own_ticks++;
          own_tick_cycle = cycle;
          take_tick(cycle, boundary, switching, 1'b0, own_ticks, index);
          for (int ch = 0; ch < NUM_CH; ch++)
            if (ch != index) model.channels[ch].partner_ticked(index, cycle, boundary, gate_index, epoch, own_ticks);
        end
      end

      // A calibration arm goes first in the first cycle a deferred tick could
      // arm, when that tick opens no gate and the previous arm measured. That
      // cycle is timed by the response and need not be a slot, but no new
      // tick may fall in it.
      deferred_first = deferred && tick_free_at(cycle) && cycle > deferred_tick && !deferred_boundary &&
                       !deferred_switch && last_tick != cycle && !last_arm_cal &&
                       cycle == next_free(max_cycle(deferred_tick + 1, hold_end + 1));
      if (deferred_first && !model.triggered_role(index, cycle) && cal_ready(cycle)) begin
        cal_arm(cycle);
      end else if (!deferred && cal_slot(cycle)) begin
        cal_arm(cycle);
      end

      // A triggered channel never calibrates ahead of a deferred tick. Count
      // the cycles in which only its role keeps the arm out, and those in
      // which its quiet bit and response age would have let it go as well.
      if (deferred_first && model.triggered_role(index, cycle) && cal_ready_any_role(cycle)) begin
        ch_regs_t regs = model.active_read(index, cycle);
        if (cfg_mode(regs) == MODE_PULSE) model.count_reach("cal_withheld_deferred_pulse");
        else if (total_by_partner(regs)) model.count_reach("cal_withheld_deferred_total_partner");
        else model.count_reach("cal_withheld_deferred_interval_b");
        if (model.cal_quiet(index, cycle - 1) && !(record_seen && last_record_response + 11 > cycle))
          model.count_reach("cal_withheld_deferred_quiet");
      end

      // A deferred tick that could arm in the very cycle a trigger is driven,
      // the case in which two triggers of one channel could meet.
      if (running && deferred && tick_free_at(cycle))
        foreach (triggers[i]) if (triggers[i].trig_valid == cycle) model.count_reach("tick_free_in_trigger_cycle");

      // a trigger for a channel that is not running is ignored
      while (triggers.size() > 0 && !running && triggers[0].trig_valid < cycle) void'(triggers.pop_front());

      // a waiting trigger arms ahead of a deferred tick, which keeps merging
      if (trigger_waiting(cycle) && free_at(cycle) && !(arm_expected && arm_cycle == cycle)) begin
        triggered_arm(cycle);
      end else if (deferred && tick_free_at(cycle) && !(arm_expected && arm_cycle == cycle)) begin
        kt_ref_tag tag = new();
        tag.boundary = deferred_boundary;
        tag.epoch_switch = deferred_switch;
        tag.switch_short = deferred_short;
        tag.commit = deferred_switch ? deferred_commit : null;
        tag.fall = cfg_fall(active);
        tag.epoch = epoch;
        tag.gate = deferred_gate;
        tag.tick = deferred_number;
        tag.tick_channel = deferred_channel;
        tag.late = cycle != deferred_latest;
        tag.behind_trigger = tag.late && outstanding != null && outstanding.trig;
        tag.arm_cycle = cycle;
        tag.timeout = longint'(active[S_TIMEOUT]);
        tag.stream = cfg_stream(active);
        tag.holds = cfg_mode(active) == MODE_PULSE;
        last_measure_pulse = tag.holds;
        last_measure_fall = tag.fall;
        deferred = 1'b0;
        armed_ever = 1'b1;
        last_arm = cycle;
        last_arm_cal = 1'b0;
        response_seen = 1'b0;
        timeout_done = 1'b0;
        outstanding = tag;
        tags.push_back(tag);
        arm_expected = 1'b1;
        arm_cycle = cycle;
        arm_tag = tag;
        arm_seen = 1'b0;
      end
      stepped = cycle;
    endfunction

    function void check_missing(longint unsigned cycle);
      if (arm_expected && !arm_seen && arm_cycle < cycle) begin
        model.fail($sformatf("ch%0d: expected %s, no arm seen", index, arm_tag.describe()));
        arm_seen = 1'b1;
      end
      while (disarm_cycles.size() > 0 && disarm_cycles[0] < cycle) begin
        if (!disarm_seen[0] && !disarm_maybe[0])
          model.fail($sformatf("ch%0d: expected a disarm in cycle %0d, none seen", index,
                               disarm_cycles[0]));
        void'(disarm_cycles.pop_front());
        void'(disarm_maybe.pop_front());
        void'(disarm_seen.pop_front());
      end
    endfunction

    function void observe_arm(longint unsigned cycle, bit fall, bit cal);
      model.count_check();
      if (!arm_expected || arm_seen || arm_cycle != cycle) begin
        string why = "no arm due";
        if (triggers.size() > 0)
          why = $sformatf("%s waiting, last arm %0d, response %s", triggers[0].describe(), last_arm,
                          response_seen ? $sformatf("%0d", last_response) : "none");
        else if (deferred) why = $sformatf("a deferred tick, channel not free (last arm %0d, response %s)",
                                      last_arm, response_seen ? $sformatf("%0d", last_response) : "none");
        else if (running) why = $sformatf("next tick in cycle %0d", schedule_next());
        else why = "channel stopped";
        model.fail($sformatf("ch%0d: arm in cycle %0d not expected: %s", index, cycle, why));
        return;
      end
      arm_seen = 1'b1;
      model.count_check();
      if (fall !== arm_tag.fall || cal !== arm_tag.cal)
        model.fail($sformatf("ch%0d: %s: expected fall %0d cal %0d, seen fall %0d cal %0d", index,
                             arm_tag.describe(), arm_tag.fall, arm_tag.cal, fall, cal));
    endfunction

    // a triggered arm out or a trigger waiting
    function bit rearm_out();
      return triggers.size() > 0 || (outstanding != null && outstanding.trig && !response_seen);
    endfunction

    // a trigger driven before this cycle whose arm has not gone out
    function bit trigger_waiting(longint unsigned cycle);
      return running && triggers.size() > 0 && triggers[0].trig_valid < cycle;
    endfunction

    function bit triggered_arm_at(longint unsigned cycle);
      return triggered_arm_cycles.exists(cycle);
    endfunction

    // A trigger for this channel from the sequencer that took a record in
    // cycle record_cycle (response or token pop). Its tag is the triggering
    // record's, with kind TRIG, the flags cleared and the edge to capture.
    function void request_trigger(kt_ref_tag cause, bit fall, longint unsigned record_cycle);
      kt_ref_tag tag = new();
      tag.trig = 1'b1;
      tag.fall = fall;
      tag.epoch = cause.epoch;
      tag.gate = cause.gate;
      tag.stream = cause.stream;
      tag.tick = cause.tick;
      tag.tick_channel = cause.tick_channel;
      tag.trig_valid = record_cycle + RECORD_TO_SEQ + SEQ_TO_TRIGGER;
      if (model.trace) $display("kt_ref_model: ch%0d %s", index, tag.describe());
      triggers.push_back(tag);
    endfunction

    // the oldest waiting trigger arms in this cycle
    function void triggered_arm(longint unsigned cycle);
      kt_ref_tag tag = triggers.pop_front();
      // another trigger was driven while this one still waited
      if (triggers.size() > 0 && triggers[0].trig_valid < cycle) model.count_reach("trigger_met_waiting_trigger");
      tag.arm_cycle = cycle;
      tag.timeout = longint'(active[S_TIMEOUT]);
      tag.holds = last_measure_pulse && tag.fall != last_measure_fall;
      armed_ever = 1'b1;
      last_arm = cycle;
      last_arm_cal = 1'b0;
      response_seen = 1'b0;
      timeout_done = 1'b0;
      outstanding = tag;
      tags.push_back(tag);
      arm_expected = 1'b1;
      arm_cycle = cycle;
      arm_tag = tag;
      arm_seen = 1'b0;
      triggered_arm_cycles[cycle] = 1'b1;
      model.triggered_arms_seen++;
    endfunction

    function void observe_disarm(longint unsigned cycle);
      model.count_check();

      // a registered disarm still shows its reset value in the first cycle
      if (cycle == model.coarse_preset && !armed_ever) return;
      foreach (disarm_cycles[i]) begin
        if (disarm_cycles[i] == cycle && !disarm_seen[i]) begin
          disarm_seen[i] = 1'b1;
          return;
        end
      end
      model.fail($sformatf("ch%0d: disarm in cycle %0d not expected (%s)", index, cycle,
                           outstanding == null ? "no arm yet" :
                           $sformatf("last %s, timeout in cycle %0d", outstanding.describe(),
                                     last_arm + outstanding.timeout)));
    endfunction

    // a macro response in cycle r
    function void observe_response(longint unsigned cycle, bit empty, bit [255:0] taps, bit [31:0] gray);
      kt_ref_tag tag;
      stamp_t stamp;
      int code;
      bit [31:0] binary;
      bit [47:0] count;

      if (cycle <= model.window_end) return;
      if (tags.size() == 0 || tags[0].token || outstanding == null || response_seen) begin
        model.fail($sformatf("ch%0d: response in cycle %0d with no arm outstanding", index, cycle));
        return;
      end
      tag = tags.pop_front();
      response_seen = 1'b1;
      last_response = cycle;

      // A pulse width stamp keeps tick arms away until the trigger it causes can arm.
      if (tag.holds && !empty) hold_end = cycle + RECORD_TO_SEQ + SEQ_TO_TRIGGER;

      if (tag.cal) begin
        if (cycle != tag.arm_cycle + 2 + longint'(model.fe_latency))
          model.fail($sformatf("ch%0d: response to the %s in cycle %0d, expected in cycle %0d", index,
                               tag.describe(), cycle, tag.arm_cycle + 2 + longint'(model.fe_latency)));
        model.calib.response(index, cycle, empty, taps);
        if (!empty) begin
          binary = gray_to_binary32(gray);
          if (!have_count) count = {model.count_top_preset[15:0], binary};
          else count = last_count + {16'h0, binary - last_count[31:0]};
          spacing_carry |= have_count && cycle - last_nonempty > model.spacing_cycles;
          have_count = 1'b1;
          last_count = count;
          last_nonempty = cycle;
        end
      end else if (empty) begin
        note_record(tag, cycle);
        empty_record(tag, cycle);
      end else begin
        bit [16:0] fine;
        code = popcount256(taps);
        binary = gray_to_binary32(gray);
        if (!have_count) count = {model.count_top_preset[15:0], binary};
        else begin
          bit [31:0] advance_by = binary - last_count[31:0];
          count = last_count + {16'h0, advance_by};
        end
        stamp.spacing = (have_count && cycle - last_nonempty > model.spacing_cycles) || spacing_carry;
        spacing_carry = 1'b0;
        have_count = 1'b1;
        last_count = count;
        last_nonempty = cycle;
        stamp.count = count;
        model.calib.lookup(index, code, cycle, fine, stamp.uncal, stamp.clamp);
        stamp.ts = (((cycle - longint'(model.fe_latency)) % COARSE_MOD) << 16) - 64'(fine);
        model.calib.note_stamp(index, cycle, code, stamp.ts, stamp.uncal, stamp.clamp);
        stamp.gate = tag.gate;
        stamp.cycle = cycle;
        note_record(tag, cycle);
        stamp_record(tag, stamp);
      end
      if (!tag.cal) model.quiet_snapshot(index, cycle);
      pop_tokens(cycle);
    endfunction

    // the registers of the tick rule of gate-by-partner totalize, and the
    // response that the age rule of cal_quiet counts from
    function void note_record(kt_ref_tag tag, longint unsigned cycle);
      record_seen = 1'b1;
      last_record_response = cycle;
      if (tag.trig && tag.epoch == seq_epoch) begin
        answer_tick = tag.tick;
        answer_tick_channel = 2'(tag.tick_channel);
        behind = tick_before(tag.tick, own_tick);
      end else if (!tag.trig) begin
        behind = tick_before(answer_tick, tag.tick) || (behind && 2'(tag.tick_channel) == own_tick_channel);
        own_tick = tag.tick;
        own_tick_channel = 2'(tag.tick_channel);
      end
    endfunction

    // The two ticks are compared only as a record arrives, while both are
    // recent. A silent partner keeps the channel behind however far its own
    // ticks run, where a compare of the stored ticks would flip its sign.
    function bit tick_before(bit [TICK_W-1:0] first, bit [TICK_W-1:0] second);
      bit [TICK_W-1:0] difference = first - second;
      return difference[TICK_W-1];
    endfunction

    function quiet_t quiet_now(longint unsigned cycle);
      quiet_t state;
      state.cycle = cycle + RECORD_TO_SEQ + SEQ_TO_TRIGGER;
      state.pulse_busy = cfg_enable(seq_regs) && cfg_mode(seq_regs) == MODE_PULSE && pulse_state != 0;
      state.total_busy = cfg_enable(seq_regs) && total_by_partner(seq_regs) &&
                         (total_unanswered || behind || answer_tick_channel != own_tick_channel);
      state.interval_waiting = interval_loaded() && interval_seq.waiting;
      return state;
    endfunction

    // the latest snapshot in force in a cycle, all clear when there is none
    function quiet_t quiet_at(longint unsigned cycle);
      quiet_t state = '{default: 0};
      foreach (quiet_log[i]) if (quiet_log[i].cycle <= cycle) state = quiet_log[i];
      return state;
    endfunction

    function void quiet_push(quiet_t state);
      int at = quiet_log.size();
      while (at > 0 && quiet_log[at - 1].cycle > state.cycle) at--;
      quiet_log.insert(at, state);
      while (quiet_log.size() > 2 && quiet_log[1].cycle + 4096 < state.cycle) void'(quiet_log.pop_front());
    endfunction

    function void pop_tokens(longint unsigned cycle);
      while (tags.size() > 0 && tags[0].token) begin
        kt_ref_tag tag = tags.pop_front();
        token_record(tag, max_cycle(cycle, tag.arm_cycle));
        model.quiet_snapshot(index, max_cycle(cycle, tag.arm_cycle));
      end
    endfunction

    // sequencer
    function void open_gate(stamp_t stamp, bit gap);
      gate_open = 1'b1;
      open_stamp = stamp;
      last_stamp = stamp;
      gate_stamps.delete();
      gate_stamps.push_back(stamp);
      samples = 1;
      gate_spacing = 1'b0;
      gate_gap = gap;
      gate_missed = 1'b0;
    endfunction

    function void join_gate(stamp_t stamp);
      last_stamp = stamp;
      gate_stamps.push_back(stamp);
      samples++;
      gate_spacing |= stamp.spacing;
    endfunction

    function void close_gate(int flag_bit, longint unsigned cycle, string origin);
      bit [15:0] flags = '0;
      if (!gate_open) return;
      if (flag_bit >= 0) flags[flag_bit] = 1'b1;
      flags[F_MISSED] = gate_missed;
      flags[F_GAP] = gate_gap;
      flags[F_UNCAL] = open_stamp.uncal || last_stamp.uncal;
      flags[F_CLAMP] = open_stamp.clamp || last_stamp.clamp;
      flags[F_SPACING] = gate_spacing;
      model.gate_closed(index, seq_epoch, gate_stamps, flags);
      model.predict_result(index, seq_regs, seq_epoch, seq_ftb, gate_stamps, flags, cycle, origin);
      gate_open = 1'b0;

      // The boundary that closes a gate with a timeout in it may have waited
      // for its edge, so the next gate is flagged gap.
      if (gate_missed) gap_pending = 1'b1;
    endfunction

    function void seq_load(kt_ref_commit commit);
      seq_regs = commit.settings[index];
      seq_epoch = commit.epoch;
      seq_ftb = model.ftb_at_switch(index);
      model.ratio_loaded(index, seq_key, cfg_enable(seq_regs) && cfg_mode(seq_regs) == MODE_RATIO ?
                                         cfg_partner(seq_regs) : -1);
    endfunction

    // A tick stamp starts a time interval measurement of A, and a pulse
    // width measurement with a trigger of the other edge.
    function void tick_measurements(kt_ref_tag tag, stamp_t stamp);
      interval_seq.a_tick(1'b1, tag.epoch_switch, seq_epoch, tag.gate, stamp.ts, interval_loaded(),
                          seq_regs[S_HOLDOFF], tag.tick, tag.tick_channel, stamp.uncal, stamp.clamp);
      interval_report($sformatf("A stamp gate %0d", tag.gate), stamp.cycle);
      if (cfg_mode(seq_regs) != MODE_PULSE) begin
        pulse_state = 0;
        return;
      end
      pulse_state = 1;
      request_trigger(tag, !cfg_fall(seq_regs), stamp.cycle);
      pulse_unanswered++;
    endfunction

    function void interval_report(string record, longint unsigned cycle);
      if (model.interval_trace && (interval_seq.loaded || cfg_mode(active) == MODE_TI))
        $display("kt_ref_interval: %0d ch%0d %s: epoch %0d L %0d waiting %0d class %0d past %0d paired %0d ambiguous %0d rearm %0d",
                 cycle, index, record, interval_seq.epoch, interval_seq.latest, interval_seq.waiting,
                 interval_seq.position, interval_seq.past, interval_seq.paired, interval_seq.ambiguous,
                 interval_seq.rearm);
    endfunction

    function bit interval_loaded();
      return cfg_enable(seq_regs) && cfg_mode(seq_regs) == MODE_TI;
    endfunction

    // A record of kind TRIG answers this channel's oldest trigger; only the
    // answer to the latest one moves a pulse width measurement, and only a
    // record of the loaded epoch answers a pulse width trigger.
    function bit trigger_answered(kt_ref_tag tag);
      if (tag.epoch == seq_epoch) total_unanswered = 1'b0;
      if (pulse_unanswered == 0 || tag.epoch != seq_epoch) return 1'b0;
      pulse_unanswered--;
      return pulse_unanswered == 0;
    endfunction

    function void pulse_answer(kt_ref_tag tag, stamp_t stamp, bit latest);
      if (cfg_mode(seq_regs) != MODE_PULSE || !latest) return;
      if (pulse_state == 1) begin
        pulse_state = 2;
        request_trigger(tag, cfg_fall(seq_regs), stamp.cycle);
        pulse_unanswered++;
      end else if (pulse_state == 2) begin
        pulse_state = 0;
      end
    endfunction

    // gate-by-partner totalize: a partner tick that sent no trigger
    function void total_tick_missed(longint unsigned cycle);
      if (!gate_open) return;
      close_gate(F_NO_SIGNAL, cycle, "partner tick without a trigger");
      gap_pending = 1'b1;
    endfunction

    // gate-by-partner totalize: a TRIG stamp of the loaded epoch is a boundary
    function void total_stamp(kt_ref_tag tag, stamp_t stamp);
      if (tag.epoch != seq_epoch) return;
      if (gate_open) begin
        join_gate(stamp);
        close_gate(-1, stamp.cycle, "partner tick");
        open_gate(stamp, gap_pending);
        gap_pending = 1'b0;
      end else begin
        open_gate(stamp, gap_pending);
        gap_pending = 1'b0;
      end
    endfunction

    function void stamp_record(kt_ref_tag tag, stamp_t stamp);
      seq_key = stamp.cycle;
      seq_tick_record = !tag.trig;
      seq_tick = tag.tick;
      seq_tick_channel = tag.tick_channel;
      stamp_sequence(tag, stamp);
      if (!tag.trig)
        model.ratio_position(index, seq_key, tag.epoch_switch ? tag.commit.epoch : seq_epoch, tag.gate, tag.boundary,
                             tag.epoch_switch, 1'b0, tag.tick, tag.tick_channel);
    endfunction

    function void stamp_sequence(kt_ref_tag tag, stamp_t stamp);
      bit edge_change;
      bit was_open;
      bit was_total;
      model.settle_crossings(stamp.cycle);
      switch_ts = stamp.ts;
      if (tag.stream)
        model.stream.stamp(index, stamp.ts, stamp.count, stamp.uncal, stamp.clamp, tag.boundary, stamp.spacing,
                           tag.epoch, stamp.cycle);
      model.stream.remember(index, REC_KIND_STAMP, tag.trig, tag.boundary, tag.fall, tag.epoch, tag.gate,
                            stamp.ts, stamp.count, stamp.uncal, stamp.clamp, stamp.cycle, tag.tick, tag.tick_channel,
                            tag.late);
      model.cross_record(index, tag, 1'b1, stamp.ts, stamp.count, stamp.cycle, stamp.uncal, stamp.clamp);
      if (tag.trig) begin
        bit latest = trigger_answered(tag);
        if (total_by_partner(seq_regs)) total_stamp(tag, stamp);
        else pulse_answer(tag, stamp, latest);
        return;
      end

      if (tag.epoch_switch) begin
        was_open = gate_open;
        was_total = total_by_partner(seq_regs);
        edge_change = cfg_fall(tag.commit.settings[index]) != cfg_fall(seq_regs);
        if (was_total) begin
          close_gate(F_SHORT, stamp.cycle, "switch of gated totalize");
        end else if (gate_open && edge_change) begin
          close_gate(F_SHORT, stamp.cycle, "edge change");
          gap_pending = 1'b1;
        end else if (gate_open && tag.switch_short) begin
          join_gate(stamp);
          close_gate(F_SHORT, stamp.cycle, "switch onto another schedule");
        end else if (gate_open) begin
          join_gate(stamp);
          close_gate(-1, stamp.cycle, "switch boundary");
        end
        seq_load(tag.commit);
        marker(tag, stamp.cycle);
        pulse_unanswered = 0;
        total_unanswered = 1'b0;

        // Into or out of gate-by-partner totalize, the events between the
        // old gate's last stamp and the new gate's first are in neither.
        if (was_total || total_by_partner(seq_regs)) gap_pending |= was_open;
        if (!total_by_partner(seq_regs)) begin
          open_gate(stamp, gap_pending);
          gap_pending = 1'b0;
        end
        tick_measurements(tag, stamp);
        return;
      end

      // tick stamps of gate-by-partner totalize take no part in its gates
      if (total_by_partner(seq_regs)) begin
        interval_seq.latest = tag.tick;
        interval_seq.latest_channel = tag.tick_channel;
        return;
      end
      if (!gate_open) begin
        open_gate(stamp, gap_pending);
        gap_pending = 1'b0;
      end else if (tag.boundary) begin
        join_gate(stamp);
        close_gate(-1, stamp.cycle, "boundary");
        model.boundary_closed(index, cfg_mode(seq_regs), longint'(seq_regs[S_SAMPLE]), stamp.cycle);
        open_gate(stamp, gap_pending);
        gap_pending = 1'b0;
      end else begin
        join_gate(stamp);
      end
      tick_measurements(tag, stamp);
    endfunction

    // An empty record that stands for a boundary closes the open gate, and
    // any other one only flags it missed. In gate-by-partner totalize the boundaries
    // are the TRIG records of the loaded epoch, and tick records take no part.
    function bit empty_closes(kt_ref_tag tag);
      if (tag.epoch_switch) return 1'b1;
      if (total_by_partner(seq_regs)) return tag.trig && tag.epoch == seq_epoch;
      return tag.boundary && !tag.trig;
    endfunction

    function void empty_record(kt_ref_tag tag, longint unsigned cycle);
      seq_key = cycle;
      seq_tick_record = !tag.trig;
      seq_tick = tag.tick;
      seq_tick_channel = tag.tick_channel;
      empty_sequence(tag, cycle);
      if (!tag.trig)
        model.ratio_position(index, seq_key, tag.epoch_switch ? tag.commit.epoch : seq_epoch, tag.gate, tag.boundary,
                             tag.epoch_switch, 1'b0, tag.tick, tag.tick_channel);
    endfunction

    function void empty_sequence(kt_ref_tag tag, longint unsigned cycle);
      kt_ref_event no_signal;
      model.settle_crossings(cycle);
      switch_ts = ((cycle - longint'(model.fe_latency)) % COARSE_MOD) << 16;
      if (tag.stream)
        model.stream.status(index, switch_ts, have_count ? last_count : {model.count_top_preset[15:0], 32'h0},
                            !(tag.stop_follows && !tag.epoch_switch), tag.epoch, cycle);
      model.stream.remember(index, REC_KIND_EMPTY, tag.trig, tag.boundary, tag.fall, tag.epoch, tag.gate, switch_ts,
                            last_count, 1'b0, 1'b0, cycle, tag.tick, tag.tick_channel, tag.late);
      model.cross_record(index, tag, 1'b0, switch_ts, last_count, cycle);
      if (tag.trig) void'(trigger_answered(tag));
      if (tag.epoch_switch) begin
        pulse_unanswered = 0;
        total_unanswered = 1'b0;
      end

      // An old-epoch re-arm that timed out after the switch only sets
      // NO_SIGNAL, and one that a stop disarmed does nothing.
      if (tag.trig && tag.epoch != seq_epoch) begin
        if (!tag.stop_follows) begin
          no_signal = new(cycle, cycle + RECORD_LATENCY_MAX, $sformatf("ch%0d no-signal", index));
          no_signal_sets.push_back(no_signal);
          model.add_check_window(cycle, cycle + RECORD_LATENCY_MAX);
          model.count_reach("no_signal_old_epoch_trig");
        end
        return;
      end
      pulse_state = 0;
      if (!(tag.stop_follows && !tag.epoch_switch)) begin
        // The case names are chosen with if and else, because a conditional
        // of two strings pads the shorter one in Verilator.
        if (gate_open && !empty_closes(tag)) begin
          gate_missed = 1'b1;
          if (total_by_partner(seq_regs)) model.count_reach("missed_mode5_partner");
          else model.count_reach($sformatf("missed_mode%0d", cfg_mode(seq_regs)));
        end else begin
          if (!gate_open) model.count_reach("no_signal_no_gate");
          else if (tag.epoch_switch) model.count_reach("no_signal_close_switch");
          else model.count_reach("no_signal_close_boundary");
          close_gate(F_NO_SIGNAL, cycle, tag.epoch_switch ? "timed-out switch" : "timed-out boundary");
          gap_pending = 1'b1;
        end
        no_signal = new(cycle, cycle + RECORD_LATENCY_MAX, $sformatf("ch%0d no-signal", index));
        no_signal_sets.push_back(no_signal);
        model.add_check_window(cycle, cycle + RECORD_LATENCY_MAX);
        if (tag.epoch_switch) begin
          seq_load(tag.commit);
          marker(tag, cycle);
        end
      end
      if (!tag.trig) begin
        interval_seq.a_tick(1'b0, tag.epoch_switch, seq_epoch, tag.gate, switch_ts, interval_loaded(),
                            seq_regs[S_HOLDOFF], tag.tick, tag.tick_channel);
        interval_report($sformatf("A empty gate %0d", tag.gate), cycle);
      end
    endfunction

    // A token leaves kt_capture one cycle after the cycle it is given, so its
    // record reaches the sequencer with the responses of that next cycle.
    function void token_record(kt_ref_tag tag, longint unsigned cycle);
      seq_key = cycle + 1;
      seq_tick_record = 1'b0;
      token_sequence(tag, cycle);
      model.ratio_position(index, seq_key, tag.commit.epoch, tag.gate, 1'b0, 1'b1, 1'b1, tag.tick, tag.tick_channel);
    endfunction

    function void token_sequence(kt_ref_tag tag, longint unsigned cycle);
      model.settle_crossings(cycle);
      switch_ts = ((cycle + 1 - longint'(model.fe_latency)) % COARSE_MOD) << 16;
      model.stream.remember(index, REC_KIND_TOKEN, 1'b0, 1'b0, 1'b0, tag.epoch, 32'h0, switch_ts, last_count, 1'b0,
                            1'b0, cycle + 1);
      pulse_state = 0;
      pulse_unanswered = 0;
      total_unanswered = 1'b0;
      if (tag.stop) close_gate(F_PARTIAL, cycle, "stop");
      gap_pending = 1'b0;
      seq_load(tag.commit);
      marker(tag, cycle);
      interval_seq.a_token(seq_epoch, interval_loaded());
      interval_report("A token", cycle);
    endfunction

    function void marker(kt_ref_tag tag, longint unsigned cycle);
      model.stream.marker(index, switch_ts, tag.commit.epoch, !cfg_enable(tag.commit.settings[index]), cycle);
      tag.commit.marker_known(index, cycle, cycle + RECORD_LATENCY_MAX);
      model.add_check_window(tag.commit.done.lo, tag.commit.done.hi);
    endfunction
  endclass

  // The model follows the core event by event and predicts arms, disarms,
  // register values and result contents exactly. Where the specification
  // fixes no cycle (a window write, a marker, a status bit set), it keeps the
  // window of cycles in which the change may happen, accepts either value
  // inside that window, and narrows the window with every read that shows it.
  // A count that ROOM reads one cycle late: a write completing in cycle c
  // sees the events of cycles up to c - 1. Events arrive in cycle order.
  class kt_ref_late_count;
    int total;
    longint unsigned last_cycle;
    int last_count;

    function void add(longint unsigned cycle, int amount = 1);
      if (cycle != last_cycle) begin
        last_cycle = cycle;
        last_count = 0;
      end
      total += amount;
      last_count += amount;
    endfunction

    function int seen_at(longint unsigned cycle);
      return last_cycle >= cycle ? total - last_count : total;
    endfunction
  endclass

  // kt_fin's queue and the reservations as ROOM counts them, from the job
  // entries, results and releases seen at kt_fin and the commits accepted
  class kt_ref_room;
    kt_ref_late_count unreserved_in = new();
    kt_ref_late_count unreserved_out = new();
    kt_ref_late_count taken = new();
    kt_ref_late_count returned = new();
    kt_ref_late_count gate_taken[NUM_CH];
    kt_ref_late_count gate_returned[NUM_CH];
    bit reserved_jobs[string];

    function new();
      foreach (gate_taken[ch]) begin
        gate_taken[ch] = new();
        gate_returned[ch] = new();
      end
    endfunction

    static function string key(int ch, bit [31:0] epoch, bit [31:0] gate);
      return $sformatf("%0d/%0d/%0d", ch, epoch, gate);
    endfunction

    function void job(longint unsigned cycle, bit reserved, int ch, bit [31:0] epoch, bit [31:0] gate);
      if (reserved) reserved_jobs[key(ch, epoch, gate)] = 1'b1;
      else unreserved_in.add(cycle);
    endfunction

    // a result presented in cycle r; the return of a reserved job's reservation
    function void result(longint unsigned cycle, int ch, bit gate_result, bit [31:0] epoch, bit [31:0] gate);
      string name = key(ch, epoch, gate);
      if (gate_result && reserved_jobs.exists(name)) begin
        reserved_jobs.delete(name);
        returned.add(cycle);
        gate_returned[ch].add(cycle);
      end else begin
        unreserved_out.add(cycle);
      end
    endfunction

    function void release_seen(longint unsigned cycle, int ch, bit gate);
      returned.add(cycle);
      if (gate) gate_returned[ch].add(cycle);
    endfunction

    function void accepted(longint unsigned cycle, bit [3:0] mask);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!mask[ch]) continue;
        taken.add(cycle, 2);
        gate_taken[ch].add(cycle);
      end
    endfunction

    function int in_use(longint unsigned cycle);
      return unreserved_in.seen_at(cycle) - unreserved_out.seen_at(cycle);
    endfunction

    function int reservations(longint unsigned cycle);
      return taken.seen_at(cycle) - returned.seen_at(cycle);
    endfunction

    function bit gate_out(int ch, longint unsigned cycle);
      return gate_taken[ch].seen_at(cycle) > gate_returned[ch].seen_at(cycle);
    endfunction
  endclass

  class kt_ref_model;
    int unsigned checks;
    int unsigned errors;

    int unsigned fe_latency;
    longint unsigned coarse_preset;
    int unsigned count_top_preset;
    longint unsigned spacing_cycles;

    int unsigned errors_printed;

    // The model's own self-test sets this to feed it faulty events on
    // purpose; mismatches are then printed as notes, not raised as $error.
    bit faults_expected;

    // +kt_ref_trace prints every event the model is given
    bit trace;
    bit interval_trace;

    bit in_reset;
    longint unsigned now;
    longint unsigned window_end;

    kt_ref_channel channels[NUM_CH];
    kt_ref_calib calib;
    kt_ref_stream stream;
    kt_ref_stats stats[NUM_CH];

    int unsigned triggered_arms_seen;

    // cases of the paired modes that the tests must reach
    int unsigned reach[string];
    kt_ref_crossing newer_epoch_stamps[$];
    longint unsigned boundary_closes[NUM_CH][$];
    longint unsigned burst_end[NUM_CH];

    // ROOM is predicted exactly once kt_fin's events are reported
    kt_ref_room room;
    bit room_observed;
    fin_out_t fin_in[NUM_CH][$];
    fin_out_t fin_out[NUM_CH][$];
    ratio_behind_t ratio_behind[NUM_CH][$];

    // gate results out of kt_fin since the last reset, matched in order
    // against the model's closes
    fin_out_t fin_unmatched[NUM_CH][$];
    int unsigned fin_matched[NUM_CH];
    bit fin_order_seen[NUM_CH];
    fin_out_t fin_order_last[NUM_CH];

    // each channel's latest stamp record, for the skipped-edge check
    bit stamp_seen[NUM_CH];
    bit [47:0] stamp_count[NUM_CH];
    bit stamp_fall[NUM_CH];
    bit b_tick_seen[NUM_CH];
    bit [TICK_W-1:0] b_tick[NUM_CH];

    // records whose triggers depend on another channel's sequencer
    kt_ref_crossing crossing[$];
    kt_ref_crossing early_crossings[$];

    // STATS[c] sets, one per closed block
    kt_ref_event stats_sets[NUM_CH][$];

    // gate results in order on their way into the blocks
    kt_ref_stats_entry stats_queue[NUM_CH][$];

    // Each ratio A's holding register, the channel whose gates and position
    // it keeps (-1 for none), those gates and that position, and the cycle
    // in which a third kept gate drops the oldest. With the position goes
    // whether it came from a token, the tick of B's latest record of that
    // epoch other than a switch or stop, whether B's records of that epoch
    // were on A's schedule and B has since left it, and the tick of B's
    // latest boundary or switch record, which each kept gate notes.
    kt_ref_stats_entry ratio_holding[NUM_CH];
    int ratio_loaded_partner[NUM_CH];
    int ratio_kept_channel[NUM_CH];
    kt_ref_offer ratio_kept[NUM_CH][$];
    bit ratio_position_known[NUM_CH];
    bit [31:0] ratio_position_epoch[NUM_CH];
    bit [31:0] ratio_position_gate[NUM_CH];
    bit ratio_position_tick_known[NUM_CH];
    bit [TICK_W-1:0] ratio_position_tick[NUM_CH];
    int ratio_position_tick_channel[NUM_CH];
    bit ratio_position_token[NUM_CH];
    bit ratio_position_on_a[NUM_CH];
    bit ratio_position_left[NUM_CH];
    bit ratio_note_known[NUM_CH];
    bit [TICK_W-1:0] ratio_note_tick[NUM_CH];
    int ratio_note_channel[NUM_CH];
    longint unsigned ratio_position_key[NUM_CH];

    longint unsigned ratio_third_drop[NUM_CH];
    kt_ref_ratio_event ratio_events[$];
    kt_ref_ratio_event ratio_close_event[NUM_CH];

    // The cycle in which each ratio job left the holding register (the key
    // of the record that let it leave), and the kt_fin arrivals of kt_seq's
    // and kt_lsq's jobs, to bound the ratio job's arrival.
    longint unsigned ratio_left[string][$];
    longint unsigned ratio_left_key[string];
    longint unsigned ratio_arrival[string][$];
    longint unsigned seq_arrivals[$];
    longint unsigned lsq_arrivals[NUM_CH][$];

    // registers
    bit [31:0] global_shadow[GLOBAL_COUNT];
    bit [31:0] global_active[GLOBAL_COUNT];
    bit [31:0] global_active_old[GLOBAL_COUNT];
    longint unsigned global_active_from;
    ch_regs_t shadow[NUM_CH];
    ch_regs_t active_now[NUM_CH];
    ch_regs_t active_old[NUM_CH];
    bit [31:0] active_epoch_now[NUM_CH];
    bit [31:0] active_epoch_old[NUM_CH];
    longint unsigned active_from[NUM_CH];
    bit [31:0] ftb_active_now[NUM_CH];
    bit [31:0] ftb_active_old[NUM_CH];
    bit [31:0] epoch_count;
    int commit_err_choices[$];
    bit [15:0] time_hi;
    kt_ref_commit commits[$];
    kt_ref_commit owner[NUM_CH];

    // status, interrupt enables and the interrupt line
    kt_ref_event commit_done_sets[$];
    longint unsigned status_clears[32][$];
    longint unsigned irq_en_from[$];
    bit [31:0] irq_en_value[$];
    longint unsigned irq_change_cycle[$];
    bit irq_change_level[$];
    longint unsigned irq_checks[$];

    // result windows
    longint unsigned job_hi;
    int window_choices[NUM_CH][$];
    longint unsigned window_read_cycle[NUM_CH];
    bit window_buffered[NUM_CH];
    bit window_lost[NUM_CH];
    bit [15:0] window_words[NUM_CH];
    bit expect_all[NUM_CH];

    function new(int unsigned fe_latency, longint unsigned coarse_preset, int unsigned count_top_preset,
                 longint unsigned spacing_cycles);
      this.fe_latency = fe_latency;
      this.coarse_preset = coarse_preset;
      this.count_top_preset = count_top_preset;
      this.spacing_cycles = spacing_cycles;
      checks = 0;
      errors = 0;
      errors_printed = 0;
      faults_expected = 1'b0;
      trace = $test$plusargs("kt_ref_trace");
      interval_trace = $test$plusargs("kt_ref_interval_trace");
      calib = new(this);
      stream = new();
      for (int ch = 0; ch < NUM_CH; ch++) begin
        channels[ch] = new(ch, this);
        stats[ch] = new(ch);
        expect_all[ch] = 1'b0;
      end
      in_reset = 1'b1;
      clear_state(coarse_preset);
    endfunction

    function void fail(string message);
      errors++;
      if (faults_expected) begin
        $display("kt_ref_model: cycle %0d: caught as intended: %s", now, message);
      end else if (errors_printed < 200) begin
        errors_printed++;
        $error("kt_ref_model: cycle %0d: %s", now, message);
      end
    endfunction

    function void count_check();
      checks++;
    endfunction

    function void compare32(string what, bit [31:0] seen, bit [31:0] expected);
      checks++;
      if (seen !== expected) fail($sformatf("%s: expected %h, seen %h", what, expected, seen));
    endfunction

    function void clear_state(longint unsigned cycle);
      now = cycle;
      window_end = cycle + longint'(fe_latency);
      for (int i = 0; i < GLOBAL_COUNT; i++) begin
        global_shadow[i] = GLOBAL_RESET[i];
        global_active[i] = GLOBAL_RESET[i];
        global_active_old[i] = GLOBAL_RESET[i];
      end
      global_active_from = 0;
      stream.clear();
      for (int ch = 0; ch < NUM_CH; ch++) begin
        stats[ch].clear();
        stats_sets[ch].delete();
        stats_queue[ch].delete();
        ratio_holding[ch] = null;
        ratio_loaded_partner[ch] = -1;
        ratio_kept_channel[ch] = -1;
        ratio_kept[ch].delete();
        ratio_position_known[ch] = 1'b0;
        ratio_position_tick_known[ch] = 1'b0;
        ratio_position_token[ch] = 1'b0;
        ratio_position_on_a[ch] = 1'b0;
        ratio_position_left[ch] = 1'b0;
        ratio_note_known[ch] = 1'b0;
        ratio_third_drop[ch] = NEVER;
        ratio_close_event[ch] = null;
        lsq_arrivals[ch].delete();
        channels[ch].clear(cycle);
        stamp_seen[ch] = 1'b0;
        b_tick_seen[ch] = 1'b0;
        boundary_closes[ch].delete();
        burst_end[ch] = 0;
        shadow[ch] = channels[ch].active;
        active_now[ch] = channels[ch].active;
        active_old[ch] = channels[ch].active;
        active_epoch_now[ch] = channels[ch].epoch;
        active_epoch_old[ch] = channels[ch].epoch;
        active_from[ch] = 0;
        ftb_active_now[ch] = GLOBAL_RESET[G_FTB];
        ftb_active_old[ch] = GLOBAL_RESET[G_FTB];
        owner[ch] = null;
        window_choices[ch].delete();
        window_buffered[ch] = 1'b0;
        window_lost[ch] = 1'b0;
        window_words[ch] = '0;
      end
      ratio_events.delete();
      ratio_left.delete();
      ratio_left_key.delete();
      ratio_arrival.delete();
      seq_arrivals.delete();
      epoch_count = 0;
      commit_err_choices.delete();
      commit_err_choices.push_back(0);
      time_hi = 0;
      commits.delete();
      commit_done_sets.delete();
      for (int b = 0; b < 32; b++) status_clears[b].delete();
      irq_en_from.delete();
      irq_en_value.delete();
      irq_en_from.push_back(0);
      irq_en_value.push_back(0);
      irq_change_cycle.delete();
      irq_change_level.delete();
      irq_change_cycle.push_back(0);
      irq_change_level.push_back(1'b0);
      irq_checks.delete();
      job_hi = 0;
      crossing.delete();
      early_crossings.delete();
      if (calib != null) calib.clear(cycle);
    endfunction

    // reset
    // kt_fin's events can be reported in the cycle the reset ends before
    // reset_end is called, so the counts restart when the reset begins.
    function void reset_begin();
      in_reset = 1'b1;
      room = new();
      for (int ch = 0; ch < NUM_CH; ch++) begin
        fin_unmatched[ch].delete();
        fin_matched[ch] = 0;
        fin_order_seen[ch] = 1'b0;
      end
    endfunction

    function void reset_end(longint unsigned cycle);
      if (cycle != coarse_preset)
        fail($sformatf("reset ended in cycle %0d, expected COARSE_PRESET %0d", cycle, coarse_preset));
      in_reset = 1'b0;
      clear_state(cycle);
    endfunction

    // kt_fin's side of ROOM, as seen at its ports in each cycle
    function void fin_job(longint unsigned cycle, bit reserved, int ch, bit [31:0] epoch, bit [31:0] gate,
                          int source = 0);
      fin_out_t job = '{cycle: cycle, epoch: epoch, gate: gate};
      string name = kt_ref_room::key(ch, epoch, gate);
      if (room == null) room = new();
      room_observed = 1'b1;
      fin_in[ch].push_back(job);
      room.job(cycle, reserved, ch, epoch, gate);
      if (source == 1) lsq_arrivals[ch].push_back(cycle);
      if (source != 0) return;
      seq_arrivals.push_back(cycle);
      ratio_arrival[name].push_back(cycle);
      ratio_arrival_check(ch, name);
    endfunction

    function void fin_result(longint unsigned cycle, int ch, bit gate_result, bit [31:0] epoch, bit [31:0] gate);
      if (room == null) room = new();
      room_observed = 1'b1;
      if (gate_result) begin
        fin_out_t out = '{cycle: cycle, epoch: epoch, gate: gate};
        fin_out[ch].push_back(out);
        gate_order(ch, out);
      end
      room.result(cycle, ch, gate_result, epoch, gate);
    endfunction

    // A channel's gate results leave kt_fin by epoch, and exactly in the
    // order the model closed the gates. Gate indices need not rise within an
    // epoch, because a follower whose partner switches first takes the
    // partner's new indices from 0 until its own switch.
    function void gate_order(int ch, fin_out_t out);
      checks++;
      if (fin_order_seen[ch]) begin
        int epoch_order = $signed(out.epoch - fin_order_last[ch].epoch);
        if (epoch_order < 0)
          fail($sformatf("ch%0d: result of epoch %0d gate %0d left kt_fin in cycle %0d after epoch %0d gate %0d",
                         ch, out.epoch, out.gate, out.cycle, fin_order_last[ch].epoch, fin_order_last[ch].gate));
      end
      fin_order_seen[ch] = 1'b1;
      fin_order_last[ch] = out;
      fin_unmatched[ch].push_back(out);
      match_fin_order(ch);
    endfunction

    function void match_fin_order(int ch);
      while (fin_unmatched[ch].size() > 0 && fin_matched[ch] < channels[ch].results.size()) begin
        fin_out_t out = fin_unmatched[ch].pop_front();
        kt_ref_result expected = channels[ch].results[fin_matched[ch]];
        checks++;
        if (out.epoch == expected.words[1] && out.gate == expected.words[2]) begin
          fin_matched[ch]++;
          continue;
        end
        fail($sformatf("ch%0d: result %0d out of kt_fin in cycle %0d is epoch %0d gate %0d, the model closed %s next",
                       ch, fin_matched[ch], out.cycle, out.epoch, out.gate, expected.describe()));

        // Take up the order again at the gate it names, so that one
        // mismatch is reported once. A result the model never closed
        // leaves the position where it is.
        for (int i = int'(fin_matched[ch]) + 1; i < channels[ch].results.size(); i++) begin
          if (channels[ch].results[i].words[1] == out.epoch && channels[ch].results[i].words[2] == out.gate) begin
            fin_matched[ch] = i + 1;
            break;
          end
        end
      end
    endfunction

    function void fin_release(longint unsigned cycle, int ch, bit gate);
      if (room == null) room = new();
      room_observed = 1'b1;
      room.release_seen(cycle, ch, gate);
    endfunction

    // Everything the core must have done before this cycle is predicted and
    // its absence reported; outputs of this cycle are predicted too.
    function void advance(longint unsigned cycle);
      if (cycle < now) fail($sformatf("event of cycle %0d reported after cycle %0d", cycle, now));
      now = cycle;
      settle_ratio(cycle);
      settle_crossings(cycle > COMMIT_TO_SEQ ? cycle - COMMIT_TO_SEQ : 0);
      predict_through(cycle);
      run_irq_checks(cycle);
    endfunction

    // Predict every cycle up to and including this one, the channels and the
    // calibration engine in cycle order, and report the expected arms and
    // disarms of earlier cycles that never came. In one cycle the engine acts
    // first, because it reads only what earlier cycles set, and a channel on
    // its partner's schedule acts after the partner has ticked.
    function void predict_through(longint unsigned cycle);
      for (int ch = 0; ch < NUM_CH; ch++) channels[ch].check_missing(cycle);
      forever begin
        longint unsigned next = NEVER;
        longint unsigned engine;
        int who = -1;
        int who_rank = 0;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          longint unsigned step_at = channels[ch].next_step();
          int rank = channels[ch].step_rank(step_at);
          if (step_at != NEVER && step_at <= channels[ch].stepped) step_at = channels[ch].stepped + 1;
          if (step_at < next || (step_at == next && step_at != NEVER && rank < who_rank)) begin
            next = step_at;
            who = ch;
            who_rank = rank;
          end
        end
        engine = calib.next_event(next);
        if (engine != NEVER && engine <= next && engine <= cycle) begin
          calib.step(engine, next);
          continue;
        end
        if (next == NEVER || next > cycle) break;
        channels[who].step(next);
        channels[who].check_missing(cycle);
      end
    endfunction

    // A record of one channel that may trigger another: a B record that A's
    // time interval sequencer looks at, or a tick record of the partner of a
    // gate-by-partner totalize channel. The sequencer takes records of one
    // cycle in a fixed order (A before B, the counted channel's own record
    // before the partner's tick), so they are decided once the cycle is over.
    function void cross_record(int ch, kt_ref_tag tag, bit stamp, bit [63:0] ts, bit [47:0] count,
                               longint unsigned cycle, bit uncal = 1'b0, bit clamp = 1'b0);
      kt_ref_crossing record = new();
      record.uncal = uncal;
      record.clamp = clamp;
      record.have_previous = stamp_seen[ch];
      record.previous_count = stamp_count[ch];
      record.previous_fall = stamp_fall[ch];
      if (stamp) begin
        stamp_seen[ch] = 1'b1;
        stamp_count[ch] = count;
        stamp_fall[ch] = tag.fall;
      end
      record.channel = ch;
      record.tag = tag;
      record.stamp = stamp;
      record.ts = ts;
      record.count = count;
      record.cycle = cycle;
      crossing.push_back(record);
    endfunction

    // Crossings of cycles before the given one are decided. A's active
    // partner and mode are those of the cycle the record reaches kt_seq, and
    // a commit written up to COMMIT_TO_SEQ cycles after the record can still
    // change them, so advance() waits that long. A record of a later cycle
    // forces the decision earlier, because the sequencer takes records in
    // cycle order, and such a record is kept until no commit can reach it.
    function void settle_crossings(longint unsigned cycle);
      while (early_crossings.size() > 0 && early_crossings[0].cycle + COMMIT_TO_SEQ < now)
        void'(early_crossings.pop_front());
      while (crossing.size() > 0 && crossing[0].cycle < cycle) begin
        kt_ref_crossing record = crossing.pop_front();
        interval_b_record(record);
        if (!record.tag.trig) partner_tick_record(record);
        if (record.cycle + COMMIT_TO_SEQ >= now) early_crossings.push_back(record);
      end
    endfunction

    // A commit written after a B record was decided must not change whether
    // A's sequencer takes it, as the model cannot take the decision back.
    function void check_early_crossings(longint unsigned cycle);
      foreach (early_crossings[i]) begin
        kt_ref_crossing record = early_crossings[i];
        if (record.cycle + COMMIT_TO_SEQ < cycle) continue;
        for (int a = 0; a < NUM_CH; a++)
          if (interval_takes(a, record) != record.taken[a])
            fail($sformatf("ch%0d: B record of ch%0d in cycle %0d was decided before the commit of cycle %0d, which changes whether A takes it",
                           a, record.channel, record.cycle, cycle));
      end
    endfunction

    // whether A's sequencer takes the record as one of its B
    function bit interval_takes(int a, kt_ref_crossing record);
      ch_regs_t settings = channels[a].active_at(record.cycle + RECORD_TO_SEQ);
      bit named = cfg_partner(settings) == record.channel;
      if (a == record.channel || !named) return 1'b0;
      return record.loaded[a] || (cfg_enable(settings) && cfg_mode(settings) == MODE_TI);
    endfunction

    // Time interval, B's record as A's sequencer takes it. B is the channel
    // that A's active partner setting names in the cycle the record reaches
    // the sequencer, and A looks at it while its loaded or its active mode
    // is time interval, a disabled A counting as in neither.
    function void interval_b_record(kt_ref_crossing record);
      int b = record.channel;
      for (int a = 0; a < NUM_CH; a++) begin
        kt_ref_channel sequencer = channels[a];
        kt_ref_interval rule = sequencer.interval_seq;
        ch_regs_t settings = sequencer.active_at(record.cycle + RECORD_TO_SEQ);
        bit named = cfg_partner(settings) == b;
        bit loaded = named && sequencer.interval_loaded();
        bit active = named && cfg_enable(settings) && cfg_mode(settings) == MODE_TI;
        bit old_partner = !named && sequencer.interval_loaded() && cfg_partner(sequencer.seq_regs) == b;
        bit switch_waits;
        bit moved;
        bit newer_not_active;
        record.taken[a] = a != b && (loaded || active);
        record.loaded[a] = sequencer.interval_loaded();
        if (a != b && old_partner) begin
          bit waited = rule.waiting;
          rule.old_partner_record(record.stamp, record.tag.trig, record.tag.late, record.tag.epoch,
                                  record.tag.tick_channel, record.tag.tick, record.tag.fall, record.ts, record.count,
                                  record.have_previous, record.previous_count, record.previous_fall);
          if (rule.paired || rule.ended) sequencer.interval_gates.interval_taken(rule, record.uncal, record.clamp);
          quiet_snapshot(a, record.cycle);
          old_partner_reach(rule, record, waited);
          sequencer.interval_report($sformatf("old partner ch%0d %s %s epoch %0d gate %0d tick %0d", b,
                                              record.stamp ? "stamp" : "empty", record.tag.trig ? "trig" : "tick",
                                              record.tag.epoch, record.tag.gate, record.tag.tick), record.cycle);
          continue;
        end
        if (a == b || !(loaded || active)) continue;
        switch_waits = rule.loaded && rule.waiting && rule.switch_start;

        // The old partner's record of a cycle is taken before the new
        // partner's. The model keeps record order within a cycle, which gives
        // the same result, because in the window neither record changes what
        // the other one does.
        moved = sequencer.interval_loaded() && cfg_partner(sequencer.seq_regs) != b;
        newer_not_active = active && record.stamp && record.tag.tick_channel == a &&
                           $signed(record.tag.epoch - rule.epoch) > 0 &&
                           record.tag.epoch != sequencer.active_epoch_at(record.cycle + RECORD_TO_SEQ);
        if (newer_not_active) count_reach("ti_newer_epoch_not_active");
        rule.b_record(record.stamp, record.tag.trig, record.tag.late, record.tag.epoch, record.tag.tick_channel,
                      record.tag.tick, record.tag.fall, record.ts, record.count, record.have_previous,
                      record.previous_count, record.previous_fall, active,
                      sequencer.active_epoch_at(record.cycle + RECORD_TO_SEQ), moved);
        if (newer_not_active) newer_epoch_record(sequencer, rule, record);
        if (moved && rule.waiting && rule.rearm) count_reach("ti_new_partner_ahead");
        else if (moved && rule.waiting) count_reach("ti_new_partner_ignored");
        if (rule.rearm) channels[b].request_trigger(record.tag, record.tag.fall, record.cycle);
        if (rule.paired || rule.ended) sequencer.interval_gates.interval_taken(rule, record.uncal, record.clamp);
        quiet_snapshot(a, record.cycle);
        interval_reach(rule, record, switch_waits);
        sequencer.interval_report($sformatf("B ch%0d %s %s%s epoch %0d gate %0d tick %0d", b,
                                            record.stamp ? "stamp" : "empty", record.tag.trig ? "trig" : "tick",
                                            record.tag.late ? " late" : "", record.tag.epoch, record.tag.gate,
                                            record.tag.tick), record.cycle);
      end
    endfunction

    // Three boundary stamps of a channel that close gates within one tick
    // of its schedule, as after a boundary arm that waited for its edge
    // across the next boundary, and such bursts on all four channels at once.
    function void boundary_closed(int ch, int mode, longint unsigned sample, longint unsigned cycle);
      boundary_closes[ch].push_back(cycle);
      if (boundary_closes[ch].size() > 3) void'(boundary_closes[ch].pop_front());
      if (boundary_closes[ch].size() < 3 || cycle - boundary_closes[ch][0] > sample) return;
      if (mode == 0) count_reach("close_burst_recip");
      else if (mode == MODE_LSQ) count_reach("close_burst_regression");
      else count_reach("close_burst_other");
      burst_end[ch] = cycle;
      for (int other = 0; other < NUM_CH; other++)
        if (burst_end[other] == 0 || burst_end[other] + sample < cycle) return;
      count_reach("close_burst_four");
    endfunction

    function void count_reach(string name);
      if (reach.exists(name)) reach[name]++;
      else reach[name] = 1;
    endfunction

    function int unsigned reached(string name);
      return reach.exists(name) ? reach[name] : 0;
    endfunction

    // R11-5: what a stamp of B did whose epoch is newer than A's loaded one
    // but is not A's active epoch. The stamp is kept so that a test can look
    // in the stream for the stamp of any re-arm it sent.
    function void newer_epoch_record(kt_ref_channel sequencer, kt_ref_interval rule, kt_ref_crossing record);
      kt_ref_gate_sums sums;
      newer_epoch_stamps.push_back(record);
      if (rule.position == TICK_AHEAD) count_reach("ti_newer_epoch_not_active_ahead");
      if (rule.rearm) count_reach("ti_newer_epoch_not_active_rearm");
      if (!rule.ended) return;
      count_reach("ti_newer_epoch_not_active_ended");
      sums = sequencer.interval_gates.gate_of(rule.start_epoch, rule.start_gate);
      sums.newer_epoch_ended++;
    endfunction

    // R7-3: a current record of the old partner that met a waiting measurement
    function void old_partner_reach(kt_ref_interval rule, kt_ref_crossing record, bit waited);
      if (!waited) return;
      if (rule.position != TICK_CURRENT) count_reach("ti_old_partner_unseen");
      else if (!record.stamp) count_reach("ti_old_partner_empty");
      else if (rule.paired) count_reach("ti_old_partner_paired");
      else count_reach("ti_old_partner_before");
    endfunction

    // the cases of B's ticks that the tests steer towards
    function void interval_reach(kt_ref_interval rule, kt_ref_crossing record, bit switch_waits);
      bit older_epoch = $signed(record.tag.epoch - rule.epoch) < 0;
      bit [TICK_W-1:0] distance = record.tag.tick - rule.latest;
      if (!record.stamp) begin
        if (rule.position != TICK_CURRENT && rule.empty_other && rule.waiting) count_reach("ti_empty_other_waiting");
        return;
      end
      if (rule.paired && rule.empty_other) begin
        count_reach("ti_empty_other_paired");
        if (!record.tag.trig && record.tag.late)
          count_reach(rule.ambiguous ? "ti_empty_other_late_tick_skipped" : "ti_empty_other_late_tick");
      end
      if (rule.position == TICK_AHEAD) count_reach(record.tag.trig ? "ti_ahead_trig" : "ti_ahead_tick");
      if (rule.position == TICK_AHEAD && rule.past) count_reach("ti_ahead_past");
      if (rule.position == TICK_OTHER && rule.past) count_reach("ti_other_past");
      if (rule.paired && record.tag.late) count_reach(rule.ambiguous ? "ti_late_skipped" : "ti_late_paired");
      if (rule.paired && record.tag.late && rule.ambiguous)
        count_reach(record.tag.behind_trigger ? "ti_late_skipped_behind_rearm" : "ti_late_skipped_behind_tick");
      if (rule.paired && record.tag.trig && rule.ambiguous) count_reach("ti_trig_skipped");
      if (switch_waits && older_epoch && record.tag.trig) begin
        count_reach("ti_old_epoch_after_switch");
        if (rule.past) count_reach("ti_old_epoch_past");
      end
      if (!record.tag.trig && record.tag.tick_channel == rule.a_index && b_tick_seen[record.channel] &&
          record.tag.tick - b_tick[record.channel] >= 2 && record.tag.tick - b_tick[record.channel] < 1000)
        count_reach("ti_b_merged");
      if (!record.tag.trig) begin
        b_tick_seen[record.channel] = 1'b1;
        b_tick[record.channel] = record.tag.tick;
      end
      if (rule.position == TICK_OTHER && record.tag.tick_channel == rule.a_index && !older_epoch &&
          distance[TICK_W-1])
        count_reach("ti_older_tick");
    endfunction

    // A tick record of P triggers an arm of every gate-by-partner totalize
    // channel on P whose loaded epoch it carries and whose last trigger has
    // its answer. A tick record that sends no trigger (a stamp while the
    // trigger is unanswered, or an empty record that no stop caused) closes
    // the counted channel's open gate flagged no-signal. Both need the
    // counted channel's active settings, in the cycle the record reaches
    // kt_seq, to be gated totalize by P as well, so a record that comes after
    // the channel's switch in the schedule and before its switch stamp does
    // nothing. A follower that has not switched yet keeps its settings until a
    // partner's tick, which active_at() does not predict, so a commit that
    // keeps it running is taken as not switched.
    function void partner_tick_record(kt_ref_crossing record);
      for (int c = 0; c < NUM_CH; c++) begin
        kt_ref_channel counted = channels[c];
        ch_regs_t active;
        if (c == record.channel || !total_by_partner(counted.seq_regs) ||
            cfg_partner(counted.seq_regs) != record.channel || record.tag.epoch != counted.seq_epoch)
          continue;
        if (counted.pending != null && !counted.pending_acted && counted.follows_partner() &&
            cfg_enable(counted.pending.settings[c]))
          active = active_read(c, record.cycle + RECORD_TO_SEQ);
        else
          active = counted.active_at(record.cycle + RECORD_TO_SEQ);
        if (!total_by_partner(active) || cfg_partner(active) != record.channel) begin
          count_reach("total_partner_after_switch");
          if (record.stamp && !counted.total_unanswered && cfg_enable(active) && cfg_partner(active) == record.channel)
            count_reach("total_partner_kept_after_switch");
          continue;
        end
        if (record.stamp && !counted.total_unanswered) begin
          counted.request_trigger(record.tag, cfg_fall(counted.seq_regs), record.cycle);
          counted.total_unanswered = 1'b1;
        end else if (record.stamp || !record.tag.stop_follows || record.tag.epoch_switch) begin
          counted.total_tick_missed(record.cycle);
        end
      end
    endfunction

    // settings the schedule switched to, readable from the given cycle
    function void set_active(int ch, ch_regs_t regs, longint unsigned from, bit [31:0] epoch);
      active_epoch_old[ch] = active_epoch_read(ch, from - 1);
      active_epoch_now[ch] = epoch;
      active_old[ch] = active_read(ch, from - 1);
      ftb_active_old[ch] = ftb_active_read(ch, from - 1);
      active_now[ch] = regs;
      ftb_active_now[ch] = global_read_active(G_FTB, from - 1);
      active_from[ch] = from;
    endfunction

    function ch_regs_t active_read(int ch, longint unsigned cycle);
      return cycle >= active_from[ch] ? active_now[ch] : active_old[ch];
    endfunction

    function bit [31:0] active_epoch_read(int ch, longint unsigned cycle);
      return cycle >= active_from[ch] ? active_epoch_now[ch] : active_epoch_old[ch];
    endfunction

    function bit [31:0] ftb_active_read(int ch, longint unsigned cycle);
      return cycle >= active_from[ch] ? ftb_active_now[ch] : ftb_active_old[ch];
    endfunction

    function bit [31:0] global_read_active(int index, longint unsigned cycle);
      return cycle >= global_active_from ? global_active[index] : global_active_old[index];
    endfunction

    function bit [31:0] ftb_at_switch(int ch);
      return ftb_active_now[ch];
    endfunction

    function bit running_at(int ch, longint unsigned cycle);
      return cfg_enable(active_read(ch, cycle));
    endfunction

    // a record that reached kt_seq moves cal_quiet from its r + 10
    function void quiet_snapshot(int ch, longint unsigned record_cycle);
      channels[ch].quiet_push(channels[ch].quiet_now(record_cycle));
    endfunction

    // Triggered role in cycle a, by the active settings as they stand after
    // a - 1, a switch in a - 1 included: pulse width, gate-by-partner
    // totalize, or B of a running time interval channel.
    function bit triggered_role(int ch, longint unsigned cycle);
      ch_regs_t regs = active_read(ch, cycle);
      if (!cfg_enable(regs)) return 1'b0;
      if (cfg_mode(regs) == MODE_PULSE || total_by_partner(regs)) return 1'b1;
      for (int a = 0; a < NUM_CH; a++) begin
        ch_regs_t other = active_read(a, cycle);
        if (a != ch && cfg_enable(other) && cfg_mode(other) == MODE_TI && cfg_partner(other) == ch) return 1'b1;
      end
      return 1'b0;
    endfunction

    // channel ch is the new partner of an A whose switch record has not
    // reached the sequencer, so A's loaded settings still name another B
    function bit partner_window(int ch, longint unsigned cycle);
      for (int a = 0; a < NUM_CH; a++)
        if (a != ch && cfg_partner(active_read(a, cycle - 1)) == ch && channels[a].interval_loaded() &&
            cfg_partner(channels[a].seq_regs) != ch)
          return 1'b1;
      return 1'b0;
    endfunction

    // cal_quiet[c] in a cycle: the AND of the three role terms
    function bit cal_quiet(int ch, longint unsigned cycle);
      quiet_t own = channels[ch].quiet_at(cycle);
      if (own.pulse_busy || own.total_busy) return 1'b0;
      for (int a = 0; a < NUM_CH; a++) begin
        if (a == ch || cfg_partner(active_read(a, cycle - 1)) != ch) continue;
        if (channels[a].quiet_at(cycle).interval_waiting) return 1'b0;
      end
      return 1'b1;
    endfunction

    // every running channel takes calibration runs
    function bit eligible_at(int ch, longint unsigned cycle);
      return cfg_enable(active_read(ch, cycle));
    endfunction

    // interrupt enables in force during a cycle
    function bit [31:0] irq_en_at(longint unsigned cycle);
      bit [31:0] value = 0;
      foreach (irq_en_from[i]) if (irq_en_from[i] <= cycle) value = irq_en_value[i];
      return value;
    endfunction

    // the latest W1C of a status bit that acts in this cycle, 0 for none
    function longint unsigned last_clear(int b, longint unsigned cycle);
      longint unsigned clear_cycle = 0;
      longint unsigned clears[$] = status_clears[b];
      foreach (clears[i]) if (clears[i] + 1 <= cycle) clear_cycle = clears[i];
      return clear_cycle;
    endfunction

    // Status bit b as read in a cycle: 1, 0, or 2 where the model cannot tell
    // because a set it predicts has no exact cycle.
    function int status_bit(int b, longint unsigned cycle);
      longint unsigned from = last_clear(b, cycle);
      bit maybe = 1'b0;
      kt_ref_event sets[$];
      status_sets(b, sets);
      foreach (sets[i]) begin
        if (sets[i].surely_within(from, cycle - 1)) return 1;
        if (sets[i].maybe_within(from, cycle - 1)) maybe = 1'b1;
      end
      return maybe ? 2 : 0;
    endfunction

    function void status_sets(int b, ref kt_ref_event sets[$]);
      sets.delete();
      if (b == ST_COMMIT_DONE) sets = commit_done_sets;
      else if (b >= ST_RESULT && b < ST_RESULT + NUM_CH) begin
        kt_ref_result list[$] = channels[b-ST_RESULT].results;
        foreach (list[i]) sets.push_back(list[i].written);
      end else if (b >= ST_NO_SIGNAL && b < ST_NO_SIGNAL + NUM_CH) begin
        sets = channels[b-ST_NO_SIGNAL].no_signal_sets;
      end else if (b >= ST_STATS && b < ST_STATS + NUM_CH) begin
        sets = stats_sets[b-ST_STATS];
      end else if (b == ST_CAL_DONE) sets = calib.done_sets;
      else if (b == ST_CAL_FAIL) sets = calib.fail_sets;
    endfunction

    // the interrupt line in a cycle: 1, 0, or 2 for either
    function int irq_expected(longint unsigned cycle);
      bit [31:0] enables;
      bit maybe = 1'b0;
      int value;
      if (cycle < coarse_preset + 2) return 0;
      enables = irq_en_at(cycle - 1);
      for (int b = 0; b < 32; b++) begin
        if (!enables[b]) continue;
        value = status_bit(b, cycle - 1);
        if (value == 1) return 1;
        if (value == 2) maybe = 1'b1;
      end
      return maybe ? 2 : 0;
    endfunction

    function bit irq_level_at(longint unsigned cycle);
      bit level = 1'b0;
      foreach (irq_change_cycle[i]) if (irq_change_cycle[i] <= cycle) level = irq_change_level[i];
      return level;
    endfunction

    // check the line wherever the status or enables may have changed it
    function void add_check(longint unsigned cycle);
      if (cycle == NEVER) return;
      foreach (irq_checks[i]) if (irq_checks[i] == cycle) return;
      irq_checks.push_back(cycle);
    endfunction

    function void add_check_window(longint unsigned lo, longint unsigned hi);
      add_check(lo + 2);
      if (hi != NEVER) add_check(hi + 2);
    endfunction

    function void run_irq_checks(longint unsigned cycle);
      int expected;
      irq_checks.sort();
      while (irq_checks.size() > 0 && irq_checks[0] < cycle) begin
        longint unsigned check_cycle = irq_checks.pop_front();
        expected = irq_expected(check_cycle);
        if (expected == 2) continue;
        checks++;
        if (irq_level_at(check_cycle) != expected[0])
          fail($sformatf("irq_o in cycle %0d: expected %0d, seen %0d (STATUS & IRQ_EN of cycle %0d)",
                         check_cycle, expected, irq_level_at(check_cycle), check_cycle - 1));
      end
    endfunction

    function void irq(longint unsigned cycle, bit level);
      int expected_before;
      int expected_now;
      if (in_reset) begin
        checks++;
        if (level) fail("irq_o rose during reset");
        irq_change_cycle.push_back(cycle);
        irq_change_level.push_back(level);
        return;
      end
      advance(cycle);
      irq_change_cycle.push_back(cycle);
      irq_change_level.push_back(level);
      expected_now = irq_expected(cycle);
      expected_before = irq_expected(cycle - 1);
      checks++;
      if (expected_now != 2 && expected_now != int'(level))
        fail($sformatf("irq_o changed to %0d in cycle %0d, expected %0d", level, cycle, expected_now));
      else if (expected_before != 2 && expected_before == int'(level))
        fail($sformatf("irq_o changed to %0d in cycle %0d, expected that level from cycle %0d already",
                       level, cycle, cycle - 1));
    endfunction

    // macro interface
    function void fe_arm(int ch, longint unsigned cycle, bit fall, bit cal);
      if (trace) $display("kt_ref_model: %0d ch%0d arm fall %0d cal %0d", cycle, ch, fall, cal);
      advance(cycle);
      channels[ch].observe_arm(cycle, fall, cal);
    endfunction

    function void fe_disarm(int ch, longint unsigned cycle);
      if (trace) $display("kt_ref_model: %0d ch%0d disarm", cycle, ch);
      advance(cycle);
      channels[ch].observe_disarm(cycle);
    endfunction

    function void fe_response(int ch, longint unsigned cycle, bit empty, bit [255:0] taps, bit [31:0] gray);
      if (in_reset) return;
      if (trace) $display("kt_ref_model: %0d ch%0d response empty %0d code %0d count %h", cycle, ch, empty,
                          popcount256(taps), gray_to_binary32(gray));
      advance(cycle);
      channels[ch].observe_response(cycle, empty, taps, gray);
    endfunction

    // results
    // Every closed block reaches the STATS window after the gate result that
    // closed it, a block of one gate as a no-data record.
    function void stats_block_closed(int ch, int index, longint unsigned cycle);
      kt_ref_block block = stats[ch].closed[index];
      kt_ref_event written;
      written = new(cycle + 1, cycle + 2 * RESULT_LATENCY_MAX,
                    $sformatf("ch%0d STATS of epoch %0d gate %0d", ch, block.epoch, block.first_gate));
      stats_sets[ch].push_back(written);
      add_check_window(written.lo, written.hi);
    endfunction

    // gate results enter the blocks in order once no ratio waits at the head
    function void stats_drain(int ch);
      while (stats_queue[ch].size() > 0 && !stats_queue[ch][0].waiting) begin
        kt_ref_stats_entry entry = stats_queue[ch].pop_front();
        int unsigned closed_before = stats[ch].closed.size();
        stats[ch].gate(entry.epoch, entry.gate, entry.flags, entry.value, entry.block_length, entry.has_stats,
                       entry.value_known, entry.open_ts);
        for (int i = int'(closed_before); i < stats[ch].closed.size(); i++) stats_block_closed(ch, i, entry.cycle);
      end
    endfunction

    // A ratio job leaves with B's gate, ORing B's flags into its own, or
    // without B, flagged no-signal and no-data. Its words are known from
    // then on, and its result can be written from the cycle it left.
    function void ratio_leave(kt_ref_stats_entry entry, kt_ref_offer offer, longint unsigned cycle);
      kt_ref_result result = entry.result;
      bit recip = offer != null && entry.enough && offer.enough;
      mode_values_t values = '{default: '0};
      string name = kt_ref_room::key(result.channel, entry.epoch, entry.gate);
      entry.waiting = 1'b0;
      entry.flags[F_SATURATED] = 1'b0;
      entry.cycle = max_cycle(entry.cycle, cycle);
      entry.value_known = 1'b1;
      entry.value = 0;
      if (offer == null) begin
        entry.flags[F_NO_SIGNAL] = 1'b1;
        entry.flags[F_NO_DATA] = 1'b1;
      end else begin
        entry.flags |= offer.flags;
        if (recip) begin
          values = kt_ref_modes::ratio_values(entry.delta_count, entry.delta_time, offer.delta_count,
                                              offer.delta_time, entry.nominal);
          entry.value = longint'(values.deviation);
          entry.flags[F_SATURATED] = values.saturated;
        end else begin
          entry.flags[F_NO_DATA] = 1'b1;
        end
      end
      result.words[0][31:16] = entry.flags;
      result.known[0] = 1'b1;

      // A PASS job carries zero values and zero dn and dt.
      {result.words[11], result.words[10]} = recip ? 64'(entry.delta_count) : 64'h0;
      {result.words[13], result.words[12]} = recip ? entry.delta_time : 64'h0;
      result.known[13:10] = 4'hF;
      if (!recip || (values.value1_known && values.deviation_known)) begin
        {result.words[5], result.words[4]} = values.value0;
        {result.words[7], result.words[6]} = values.value1;
        {result.words[9], result.words[8]} = values.deviation;
        result.known[9:4] = 6'h3F;
      end

      // The job leaves within four cycles of that record, waits for kt_seq's
      // staging register, and its result follows the job time.
      result.written.lo = max_cycle(result.written.lo, cycle + 1);
      result.written.hi = max_cycle(result.written.lo,
                                    max_cycle(job_hi, cycle + 4 + RESULT_LATENCY_MAX) + JOB_CYCLES_MAX);
      job_hi = max_cycle(job_hi, result.written.hi);
      add_check_window(result.written.lo, result.written.hi);
      order_results(result.channel);
      ratio_left[name].push_back(cycle);
      ratio_left_key[name] = cycle;
      ratio_arrival_check(result.channel, name);
    endfunction

    // A ratio job enters kt_fin after the record that let it leave has
    // reached kt_seq, and at most 4 + 12 cycles later, 10 more for each
    // kt_seq job that arrived ahead of it, or two cycles after a kt_lsq job of
    // its channel that it was held behind.
    function void ratio_arrival_check(int ch, string name);
      while (ratio_left.exists(name) && ratio_arrival.exists(name) && ratio_left[name].size() > 0 &&
             ratio_arrival[name].size() > 0) begin
        longint unsigned left = ratio_left[name].pop_front();
        longint unsigned arrival = ratio_arrival[name].pop_front();
        longint unsigned at_seq = left + RECORD_TO_SEQ;
        longint unsigned bound = ratio_arrival_bound(ch, left, arrival);
        checks++;
        if (arrival <= at_seq || arrival > bound)
          fail($sformatf("ratio job %s entered kt_fin in cycle %0d; the record that let it leave reached kt_seq in %0d, so it was due in cycles %0d to %0d",
                         name, arrival, at_seq, at_seq + 1, bound));
      end
    endfunction

    function longint unsigned ratio_arrival_bound(int ch, longint unsigned left, longint unsigned upto);
      longint unsigned at_seq = left + RECORD_TO_SEQ;
      longint unsigned bound = at_seq + 4 + 12;
      foreach (seq_arrivals[i]) if (seq_arrivals[i] >= at_seq && seq_arrivals[i] < upto) bound += 10;
      for (int i = 0; i < lsq_arrivals[ch].size(); i++)
        if (lsq_arrivals[ch][i] >= at_seq && lsq_arrivals[ch][i] < upto)
          bound = max_cycle(bound, lsq_arrivals[ch][i] + 2 + bound - at_seq);
      return bound;
    endfunction

    function bit ratio_tick_before(bit [TICK_W-1:0] first, bit [TICK_W-1:0] second);
      bit [TICK_W-1:0] difference = first - second;
      return difference[TICK_W-1];
    endfunction

    // A B gate of the job's epoch and index lies in A's gate when it began on
    // a tick of A's schedule before the job's closing tick. A job closed by a
    // token or off A's own schedule has no closing tick, and a gate whose
    // beginning A did not see takes no part in the test.
    function bit ratio_gate_inside(int a, kt_ref_stats_entry entry, kt_ref_offer offer);
      if (!entry.close_tick_known || !offer.open_known) return 1'b1;
      return offer.open_channel == a && ratio_tick_before(offer.open_tick, entry.close_tick);
    endfunction

    // B's position is past the job's gate in a newer epoch, at a higher gate
    // index, once B has left A's schedule within the job's epoch, or when
    // B's latest record of that epoch (switch and stop aside) carries the
    // job's closing tick or a later one.
    function bit ratio_position_past(int a, kt_ref_stats_entry entry);
      int epoch_order;
      if (!ratio_position_known[a]) return 1'b0;
      epoch_order = $signed(ratio_position_epoch[a] - entry.epoch);
      if (epoch_order != 0) return epoch_order > 0;
      if ($signed(ratio_position_gate[a] - entry.gate) > 0 || ratio_position_left[a]) return 1'b1;
      if (!ratio_position_tick_known[a] || ratio_position_tick_channel[a] != a || !entry.close_tick_known) return 1'b0;
      return !ratio_tick_before(ratio_position_tick[a], entry.close_tick);
    endfunction

    // The waiting job of A against the gates and position it keeps: older
    // gates are dropped, the same epoch and index pairs when it lies in A's
    // gate, and a newer gate, or no gate and a position past the job's gate,
    // send it away without B.
    function void ratio_match(int a, longint unsigned cycle);
      kt_ref_stats_entry entry = ratio_holding[a];
      while (entry != null) begin
        if (ratio_kept[a].size() > 0) begin
          kt_ref_offer offer = ratio_kept[a][0];
          int epoch_order = $signed(offer.epoch - entry.epoch);
          int index_order = $signed(offer.gate - entry.gate);
          if (epoch_order < 0 || (epoch_order == 0 && index_order < 0)) begin
            void'(ratio_kept[a].pop_front());
            continue;
          end
          if (epoch_order == 0 && index_order == 0 && ratio_gate_inside(a, entry, offer)) begin
            void'(ratio_kept[a].pop_front());
            ratio_leave(entry, offer, cycle);
          end else begin
            if (epoch_order == 0 && index_order == 0) count_reach("ratio_gate_outside_job");
            ratio_leave(entry, null, cycle);
          end
        end else if (ratio_position_past(a, entry)) begin
          count_reach("ratio_left_by_position");
          if (ratio_position_key[a] < entry.seq_key) count_reach("ratio_left_by_position_before_close");
          ratio_leave(entry, null, cycle);
        end else begin
          break;
        end
        ratio_holding[a] = null;
        entry = null;
        stats_drain(a);
      end
      if (ratio_kept[a].size() <= 2) ratio_third_drop[a] = NEVER;
    endfunction

    function void ratio_add(kt_ref_ratio_event event_in);
      int at = ratio_events.size();
      while (at > 0 && (ratio_events[at - 1].key > event_in.key ||
                        (ratio_events[at - 1].key == event_in.key && ratio_events[at - 1].side > event_in.side)))
        at--;
      ratio_events.insert(at, event_in);
    endfunction

    // Every record of a channel that is not a TRIG record gives its position.
    function void ratio_position(int ch, longint unsigned key, bit [31:0] epoch, bit [31:0] gate, bit boundary,
                                 bit switching, bit token, bit [TICK_W-1:0] tick, int tick_channel);
      kt_ref_ratio_event position = new();
      position.position_boundary = boundary;
      position.position_tick = tick;
      position.position_tick_channel = tick_channel;
      position.key = key;
      position.side = 1;
      position.channel = ch;
      position.position = 1'b1;
      position.position_epoch = epoch;
      position.position_gate = gate;
      position.position_switch = switching;
      position.position_token = token;
      ratio_add(position);
    endfunction

    function void ratio_loaded(int ch, longint unsigned key, int partner);
      kt_ref_ratio_event load = new();
      load.key = key;
      load.side = 0;
      load.channel = ch;
      load.load = 1'b1;
      load.load_partner = partner;
      ratio_add(load);
    endfunction

    // The channel whose gates A keeps, as it stands after A's records of the
    // cycle; a change drops what was kept.
    function void ratio_keep(int a);
      int keep = ratio_holding[a] != null ? ratio_holding[a].partner : ratio_loaded_partner[a];
      if (keep == ratio_kept_channel[a]) return;
      ratio_kept_channel[a] = keep;
      ratio_kept[a].delete();
      ratio_position_known[a] = 1'b0;
      ratio_position_tick_known[a] = 1'b0;
      ratio_position_token[a] = 1'b0;
      ratio_position_on_a[a] = 1'b0;
      ratio_position_left[a] = 1'b0;
      ratio_note_known[a] = 1'b0;
      ratio_third_drop[a] = NEVER;
    endfunction

    function void ratio_close(kt_ref_ratio_event close);
      int ch = close.channel;
      kt_ref_stats_entry waiting = ratio_holding[ch];
      if (waiting != null) begin
        if (waiting.epoch != close.close_epoch && (close.close_mode == MODE_LSQ || close.close_mode == MODE_TI)) begin
          ratio_behind_t behind = '{cycle: close.key, ratio_epoch: waiting.epoch, ratio_gate: waiting.gate,
                                    close_epoch: close.close_epoch, close_gate: close.close_gate};
          count_reach($sformatf("ratio_waits_at_mode%0d_close", close.close_mode));
          ratio_behind[ch].push_back(behind);
        end
        count_reach("ratio_left_by_close");
        ratio_leave(waiting, null, close.key);
        ratio_holding[ch] = null;
        stats_drain(ch);
      end
      if (close.entry != null) ratio_holding[ch] = close.entry;
    endfunction

    function void ratio_offered(kt_ref_ratio_event record);
      for (int a = 0; a < NUM_CH; a++) begin
        if (ratio_kept_channel[a] != record.channel) continue;

        // Once B has left A's schedule within an epoch, or passed A's
        // switching tick, its later gates of that epoch are not kept.
        if (record.offer != null && ratio_position_known[a] && ratio_position_left[a] &&
            record.offer.epoch == ratio_position_epoch[a]) begin
          count_reach("ratio_later_gate_dropped");
        end else if (record.offer != null) begin
          ratio_kept[a].push_back(record.offer.noted(ratio_note_known[a], ratio_note_tick[a], ratio_note_channel[a]));
          ratio_match(a, record.key);
          if (ratio_kept[a].size() > 2 && ratio_third_drop[a] == NEVER) ratio_third_drop[a] = record.key + 1;
        end

        // A kept gate notes the tick of B's record just before the one that
        // closed it, not where its span began, so that gates of 2^27 ticks
        // and more still compare. A token carries no tick, so it leaves the
        // note unknown and says nothing of the schedule B follows.
        if (record.position) begin
          bit same_epoch = ratio_position_known[a] && record.position_epoch == ratio_position_epoch[a];
          if (!same_epoch) begin
            ratio_position_on_a[a] = 1'b0;
            ratio_position_left[a] = 1'b0;
          end
          if (record.position_token) begin
            ratio_note_known[a] = 1'b0;
          end else begin
            ratio_note_known[a] = 1'b1;
            ratio_note_tick[a] = record.position_tick;
            ratio_note_channel[a] = record.position_tick_channel;
          end

          if (record.position_switch || record.position_token) begin
            ratio_position_tick_known[a] = 1'b0;
            if (!record.position_token && record.position_tick_channel == a) ratio_position_on_a[a] = 1'b1;
          end else begin
            // B's first boundary record of an epoch that does not step past
            // B's position is its record of A's switching tick, unless that
            // position came from a token.
            if (same_epoch && !ratio_position_left[a] && !ratio_position_token[a] && record.position_boundary &&
                $signed(record.position_gate - ratio_position_gate[a]) <= 0) begin
              count_reach("ratio_switch_tick_of_b");
              ratio_position_left[a] = 1'b1;
            end
            ratio_position_tick_known[a] = 1'b1;
            ratio_position_tick[a] = record.position_tick;
            ratio_position_tick_channel[a] = record.position_tick_channel;
            if (record.position_tick_channel == a) begin
              ratio_position_on_a[a] = 1'b1;
            end else if (ratio_position_on_a[a] && !ratio_position_left[a]) begin
              count_reach("ratio_b_off_schedule");
              ratio_position_left[a] = 1'b1;
            end
          end
          ratio_position_known[a] = 1'b1;
          ratio_position_epoch[a] = record.position_epoch;
          ratio_position_gate[a] = record.position_gate;
          ratio_position_token[a] = record.position_token;
          ratio_position_key[a] = record.key;
          ratio_match(a, record.key);
        end
      end
    endfunction

    // Ratio events of every cycle before `limit`, cycle by cycle. A third
    // kept gate drops the oldest in the cycle after it arrived, before that
    // cycle's closes.
    function void settle_ratio(longint unsigned limit);
      while (ratio_events.size() > 0 && ratio_events[0].key < limit) begin
        longint unsigned key = ratio_events[0].key;
        for (int a = 0; a < NUM_CH; a++) begin
          if (ratio_third_drop[a] > key || ratio_kept[a].size() <= 2) continue;
          void'(ratio_kept[a].pop_front());
          ratio_third_drop[a] = NEVER;
          count_reach("ratio_third_gate_dropped");
        end
        while (ratio_events.size() > 0 && ratio_events[0].key == key && ratio_events[0].side == 0) begin
          kt_ref_ratio_event record = ratio_events.pop_front();
          if (record.close) ratio_close(record);
          if (record.load) ratio_loaded_partner[record.channel] = record.load_partner;
        end
        for (int a = 0; a < NUM_CH; a++) ratio_keep(a);
        for (int a = 0; a < NUM_CH; a++) ratio_match(a, key);
        while (ratio_events.size() > 0 && ratio_events[0].key == key) begin
          kt_ref_ratio_event record = ratio_events.pop_front();
          ratio_offered(record);
        end
      end
    endfunction

    // A gate closed by the sequencer, in any mode: on A's side it sends A's
    // waiting job away, and on B's side it is offered to the A that keeps
    // this channel. predict_result adds the ratio job of the gate.
    function void gate_closed(int ch, bit [31:0] epoch, stamp_t stamps[$], bit [15:0] flags);
      kt_ref_ratio_event close = new();
      kt_ref_ratio_event offered = new();
      kt_ref_offer gate_offer = new();
      close.key = channels[ch].seq_key;
      close.side = 0;
      close.channel = ch;
      close.close = 1'b1;
      close.close_mode = cfg_mode(channels[ch].seq_regs);
      close.close_epoch = epoch;
      close.close_gate = stamps[0].gate;
      ratio_add(close);
      ratio_close_event[ch] = close;
      gate_offer.epoch = epoch;
      gate_offer.gate = stamps[0].gate;
      gate_offer.flags = flags;
      gate_offer.enough = stamps.size() >= 2;
      gate_offer.flags[F_NO_DATA] = !gate_offer.enough;
      if (gate_offer.enough) begin
        gate_offer.delta_count = stamps[$].count - stamps[0].count;
        gate_offer.delta_time = stamps[$].ts - stamps[0].ts;
      end
      offered.key = close.key;
      offered.side = 1;
      offered.channel = ch;
      offered.offer = gate_offer;
      ratio_add(offered);
    endfunction

    function void predict_result(int ch, ch_regs_t regs, bit [31:0] epoch, bit [31:0] ftb, stamp_t stamps[$],
                                 bit [15:0] flags, longint unsigned cycle, string origin);
      kt_ref_result result = new();

      // raw streaming keeps no gate
      if (cfg_mode(regs) == MODE_RAW) return;

      result.channel = ch;
      result.index = channels[ch].results.size();
      result.origin = origin;
      result.closed = cycle;
      gate_words(ch, regs, epoch, ftb, stamps, flags, result.words);
      result.known = kt_ref_modes::known_words(cfg_mode(regs));
      begin
        kt_ref_stats_entry entry = new();
        entry.result = result;
        entry.epoch = epoch;
        entry.gate = stamps[0].gate;
        entry.flags = result.words[0][31:16];
        entry.value = cfg_mode(regs) == MODE_TOTAL ? longint'({result.words[11], result.words[10]})
                                                   : longint'({result.words[9], result.words[8]});
        entry.block_length = int'(regs[S_BLOCK]);
        entry.has_stats = kt_ref_modes::has_stats(cfg_mode(regs));
        entry.value_known = result.known == 16'hFFFF;
        entry.open_ts = {result.words[15], result.words[14]};
        entry.cycle = cycle;
        entry.seq_key = channels[ch].seq_key;
        if (cfg_mode(regs) == MODE_RATIO) begin
          entry.waiting = 1'b1;
          entry.partner = cfg_partner(regs);
          entry.delta_count = stamps[$].count - stamps[0].count;
          entry.delta_time = stamps[$].ts - stamps[0].ts;
          entry.nominal = cfg_nominal(regs);
          entry.enough = stamps.size() >= 2;
          entry.close_tick_known = channels[ch].seq_tick_record && channels[ch].seq_tick_channel == ch;
          entry.close_tick = channels[ch].seq_tick;
        end
        stats_queue[ch].push_back(entry);
        if (entry.waiting) begin
          kt_ref_ratio_event close = ratio_close_event[ch];
          close.entry = entry;
        end
        stats_drain(ch);
      end

      // one job ahead of another in the arithmetic queue delays it
      job_hi = max_cycle(cycle + RESULT_LATENCY_MAX, job_hi + JOB_CYCLES_MAX);
      result.written = new(cycle + 1, job_hi, $sformatf("ch%0d result %0d written", ch, result.index));

      // A ratio job waits in kt_seq until B's gate pairs or can no longer
      // come, and its window is set when it leaves.
      if (cfg_mode(regs) == MODE_RATIO) result.written.hi = NEVER;
      if (result.index > 0)
        result.written.lo = max_cycle(result.written.lo, channels[ch].results[$].written.lo + 1);
      channels[ch].results.push_back(result);
      add_check_window(result.written.lo, result.written.hi);
    endfunction

    // the 16 words of a gate result from its stamps, first to last
    function void gate_words(int ch, ch_regs_t regs, bit [31:0] epoch, bit [31:0] ftb, stamp_t stamps[$],
                             bit [15:0] flags, output words_t words);
      stamp_t open_stamp = stamps[0];
      stamp_t close_stamp = stamps[$];
      int unsigned samples = stamps.size();
      bit [63:0] value0 = 0;
      bit [63:0] value1 = 0;
      bit [63:0] deviation = 0;
      bit [47:0] delta_count = 0;
      bit [63:0] delta_time = 0;
      bit saturated;
      wide_t p;
      wide_t nominal_dt;
      wide_t magnitude;
      bit negative;

      flags[F_UNCAL] = open_stamp.uncal || close_stamp.uncal;
      flags[F_CLAMP] = open_stamp.clamp || close_stamp.clamp;
      if (samples < 2) begin
        flags[F_NO_DATA] = 1'b1;
      end else if (cfg_mode(regs) == MODE_LSQ) begin
        kt_ref_lsq sums = new();
        lsq_result_t fit;
        sums.open(open_stamp.count, open_stamp.ts);
        for (int i = 1; i < stamps.size(); i++) sums.add(stamps[i].count, stamps[i].ts);
        fit = sums.result(ftb, cfg_nominal(regs));
        if (fit.degenerate)
          fail($sformatf("ch%0d: regression gate of %0d stamps with a negative Dxt", ch, samples));
        delta_count = close_stamp.count - open_stamp.count;
        value0 = fit.value0;
        value1 = fit.value1;
        deviation = fit.deviation;
        delta_time = fit.residual;
        flags[F_SATURATED] = fit.saturated;
      end else begin
        delta_count = close_stamp.count - open_stamp.count;
        delta_time = close_stamp.ts - open_stamp.ts;
        p = wide_t'(delta_count) * wide_t'(ftb) * (wide_t'(1) << 16);
        if (delta_count == 0) begin
          value0 = 64'h0;
          value1 = BINARY64_INF;
        end else begin
          value0 = rational_to_binary64(p, wide_t'(delta_time));
          value1 = rational_to_binary64(wide_t'(delta_time), p);
        end
        nominal_dt = wide_t'(cfg_nominal(regs)) * wide_t'(delta_time);
        signed_difference(p << 16, nominal_dt, negative, magnitude);
        deviation = fixed_round_saturate(negative, magnitude << 48, nominal_dt, saturated);
        flags[F_SATURATED] = saturated;
        if (cfg_mode(regs) == MODE_TOTAL) begin
          mode_values_t total = kt_ref_modes::total_values(delta_count, delta_time, ftb);
          value0 = total.value0;
          value1 = total.value1;
          deviation = 64'h0;
          flags[F_SATURATED] = 1'b0;
        end
      end

      words[0] = {flags, 5'b0, 3'(cfg_mode(regs)), 2'b0, 2'(ch), 4'h1};
      words[1] = epoch;
      words[2] = open_stamp.gate;
      words[3] = samples;
      {words[5], words[4]} = value0;
      {words[7], words[6]} = value1;
      {words[9], words[8]} = deviation;
      {words[11], words[10]} = 64'(delta_count);
      {words[13], words[12]} = delta_time;
      {words[15], words[14]} = open_stamp.ts;
    endfunction

    // Keep the window writes of a channel in order after one of them was pinned.
    function void order_results(int ch);
      kt_ref_result list[$] = channels[ch].results;
      for (int i = 1; i < list.size(); i++)
        list[i].written.lo = max_cycle(list[i].written.lo, list[i-1].written.lo + 1);
      for (int i = list.size() - 2; i >= 0; i--)
        list[i].written.hi = min_cycle(list[i].written.hi, list[i+1].written.hi - 1);
    endfunction

    // the window content that a read of word 0 in this cycle can capture
    function bit window_choice_possible(int ch, int j, longint unsigned cycle);
      kt_ref_result list[$] = channels[ch].results;
      if (j >= 0 && list[j].written.lo > cycle - 1) return 1'b0;
      if (j + 1 < list.size() && list[j+1].written.hi < cycle) return 1'b0;
      return 1'b1;
    endfunction

    function bit [31:0] window_word(int ch, int j, int word);
      if (j < 0) return 32'h0;
      return channels[ch].results[j].words[word];
    endfunction

    function bit window_known(int ch, int j, int word);
      if (j < 0) return 1'b1;
      return channels[ch].results[j].known[word];
    endfunction

    function void read_window(int ch, int word, longint unsigned cycle, bit [31:0] data);
      int kept[$];
      int choices_now[$];
      kt_ref_result list[$] = channels[ch].results;
      checks++;
      if (word == 0) begin
        window_choices[ch].delete();
        for (int j = -1; j < list.size(); j++)
          if (window_choice_possible(ch, j, cycle)) window_choices[ch].push_back(j);
        window_read_cycle[ch] = cycle;
        window_buffered[ch] = 1'b1;
        window_lost[ch] = 1'b0;
        window_words[ch] = '0;
      end else if (window_lost[ch]) begin
        // the buffer did not match any prediction, so its words are unknown
        return;
      end else if (!window_buffered[ch]) begin
        if (data !== 32'h0) fail($sformatf("ch%0d result word %0d before any read of word 0: expected 0, seen %h",
                                           ch, word, data));
        return;
      end
      choices_now = window_choices[ch];
      foreach (choices_now[i])
        if (window_word(ch, choices_now[i], word) === data || !window_known(ch, choices_now[i], word))
          kept.push_back(choices_now[i]);
      if (kept.size() == 0) begin
        string choices = "";
        foreach (choices_now[i]) begin
          int j = choices_now[i];
          choices = {choices, $sformatf("\n    %h from %s", window_word(ch, j, word),
                                        j < 0 ? "the empty window" : list[j].describe())};
        end
        fail($sformatf("ch%0d result word %0d read in cycle %0d: seen %h, expected one of:%s", ch, word, cycle,
                       data, choices));
        window_choices[ch].delete();
        window_lost[ch] = 1'b1;
        return;
      end
      window_choices[ch] = kept;
      window_words[ch][word] = 1'b1;
      if (kept.size() == 1) begin
        int j = kept[0];
        if (j >= 0) begin
          void'(list[j].written.pin(0, window_read_cycle[ch] - 1));
          if (window_words[ch] == 16'hFFFF) list[j].read_seen = 1'b1;
        end
        if (j + 1 < list.size()) void'(list[j+1].written.pin(window_read_cycle[ch], NEVER));
        order_results(ch);
      end
    endfunction

    // commit validation, every rule in order; maybe-rules keep their code as a choice
    function void commit_outcomes(longint unsigned cycle, bit [3:0] mask, bit globals, ref int codes[$]);
      int named = 0;
      bit room_maybe;
      bit done;
      codes.delete();
      for (int ch = 0; ch < NUM_CH; ch++) named += int'(mask[ch]);

      if (mask == 0 && !globals) begin
        codes.push_back(ERR_EMPTY);
        return;
      end

      // overlap, with completions that may fall inside the wait states
      done = 1'b0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!mask[ch] || owner[ch] == null) continue;
        if (owner[ch].done.lo > cycle) done = 1'b1;
        else if (owner[ch].done.hi == NEVER || owner[ch].done.hi + COMMIT_WAIT_MAX >= cycle)
          codes.push_back(ERR_OVERLAP);
      end
      if (done) begin
        codes.delete();
        codes.push_back(ERR_OVERLAP);
        return;
      end

      begin
        int code = static_refusal(cycle, mask, globals);
        if (code != 0) begin
          codes.push_back(code);
          return;
        end
      end

      if (room_observed) begin
        bit refuse = room.in_use(cycle) + room.reservations(cycle) + 2 * named > 32 ||
                     room.reservations(cycle) + 2 * named > 8;
        bit gate_out = 1'b0;
        for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch] && room.gate_out(ch, cycle)) gate_out = 1'b1;
        if (gate_out) count_reach("room_gate_out");
        else if (refuse) count_reach("room_queue_full");
        for (int ch = 0; ch < NUM_CH; ch++)
          if (mask[ch] && !gate_out && !refuse && room.gate_out(ch, cycle - 1)) count_reach("room_first_cycle");
        codes.push_back(refuse || gate_out ? ERR_ROOM : 0);
        return;
      end

      // Without kt_fin's events jobs and reservations are upper bounds, and
      // a reserved job is counted in both, so ROOM is only allowed here.
      room_maybe = int'(jobs_possible(cycle)) + int'(reserved_possible(cycle)) + 2 * named > 32 ||
                   int'(reserved_possible(cycle)) + 2 * named > 8;
      for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch] && gate_reserved_possible(ch, cycle)) room_maybe = 1'b1;
      if (room_maybe) codes.push_back(ERR_ROOM);
      codes.push_back(0);
    endfunction

    // MODE to FTB, which depend only on settings the model knows exactly
    function int static_refusal(longint unsigned cycle, bit [3:0] mask, bit globals);
      ch_regs_t regs;
      longint unsigned span;
      longint unsigned s;
      longint unsigned g;

      for (int ch = 0; ch < NUM_CH; ch++)
        if (mask[ch] && cfg_enable(shadow[ch]) && cfg_mode(shadow[ch]) == 7) return ERR_MODE;

      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!mask[ch] || !cfg_enable(shadow[ch])) continue;
        regs = shadow[ch];
        s = longint'(regs[S_SAMPLE]);
        g = longint'(regs[S_GATE]);
        if (s < 96 || s > 96_000_000) return ERR_RANGE;
        if (g < 1 || g > (64'd1 << 30)) return ERR_RANGE;
        if (s * g < 960 || s * g > 64'd96_000_000_000) return ERR_RANGE;
        if (regs[S_TIMEOUT] < 16) return ERR_RANGE;
        if (cfg_nominal(regs) == 0) return ERR_RANGE;
        if (regs[S_BLOCK] < 4 || regs[S_BLOCK] > 65536) return ERR_RANGE;
      end
      if (globals) begin
        if (global_shadow[G_FTB] == 0) return ERR_RANGE;
        if (!ring_ok(global_shadow[G_STREAM_BASE], global_shadow[G_STREAM_SIZE])) return ERR_RANGE;
        if (!ring_ok(global_shadow[G_RESULT_BASE], global_shadow[G_RESULT_SIZE])) return ERR_RANGE;
      end

      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!mask[ch] || !cfg_enable(shadow[ch])) continue;
        span = 64'(shadow[ch][S_SAMPLE]) + 64'(shadow[ch][S_TIMEOUT]) + 64'(shadow[ch][S_HOLDOFF]);
        if (span > 960_000_000) return ERR_SPAN;
        if (cfg_mode(shadow[ch]) == MODE_TI &&
            64'(shadow[ch][S_HOLDOFF]) > followed_sample(ch) + 64'(shadow[ch][S_TIMEOUT]))
          return ERR_SPAN;
      end

      // one stream record per 96 cycles, and never a stream from B of a time interval pair
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!mask[ch] || !cfg_enable(shadow[ch]) || !cfg_stream(shadow[ch])) continue;
        if (followed_sample(ch) < records_per_tick(shadow[ch]) * 96) return ERR_STREAM;
        for (int a = 0; a < NUM_CH; a++)
          if (a != ch && cfg_enable(shadow[a]) && cfg_mode(shadow[a]) == MODE_TI && cfg_partner(shadow[a]) == ch)
            return ERR_STREAM;
      end

      // A moved channel streams by its active settings until its join. Only
      // pulse width makes more than one record per tick there, because the
      // triggered capture of gated totalize needs the old partner's records
      // of the channel's active epoch.
      for (int ch = 0; ch < NUM_CH; ch++) begin
        ch_regs_t active = active_read(ch, cycle);
        if (!mask[ch] || !moves_partner(ch, cycle)) continue;
        if (cfg_mode(active) != MODE_PULSE || !cfg_stream(active)) continue;
        if (moved_sample(ch, cycle) < 288) return ERR_STREAM;
      end

      for (int ch = 0; ch < NUM_CH; ch++) begin
        ch_regs_t copies[2];
        copies[0] = active_read(ch, cycle);
        copies[1] = shadow[ch];
        foreach (copies[k]) begin
          if (!cfg_paired(copies[k])) continue;
          if (mask[ch] && !mask[cfg_partner(copies[k])]) return ERR_PAIRING;
          if (!mask[ch] && mask[cfg_partner(copies[k])]) return ERR_PAIRING;
        end
      end

      for (int ch = 0; ch < NUM_CH; ch++) begin
        ch_regs_t partner;
        if (!mask[ch] || !cfg_enable(shadow[ch]) || !shadow[ch][S_CFG][6]) continue;
        partner = shadow[cfg_partner(shadow[ch])];
        if (!cfg_enable(partner) || partner[S_CFG][6]) return ERR_PAIRING;
      end

      // A of a time interval or ratio pair naming itself, or with an enabled B that is not armed
      // from A or triggers itself, ratio with a disabled B, and totalize gates on a partner's
      // ticks shorter than 960 cycles
      for (int ch = 0; ch < NUM_CH; ch++) begin
        ch_regs_t partner;
        if (!mask[ch] || !cfg_enable(shadow[ch])) continue;
        partner = shadow[cfg_partner(shadow[ch])];
        if ((cfg_mode(shadow[ch]) == MODE_TI || cfg_mode(shadow[ch]) == MODE_RATIO) &&
            (cfg_partner(shadow[ch]) == ch ||
             (cfg_enable(partner) && (!partner[S_CFG][6] || cfg_partner(partner) != ch ||
                                      cfg_mode(partner) == MODE_PULSE || total_by_partner(partner)))))
          return ERR_PAIRING;
        if (cfg_mode(shadow[ch]) == MODE_RATIO && !cfg_enable(partner)) return ERR_PAIRING;
        if (cfg_mode(shadow[ch]) == 5 && shadow[ch][S_CFG][6] && partner[S_SAMPLE] < 960) return ERR_PAIRING;
      end

      if (globals && global_shadow[G_FTB] != global_read_active(G_FTB, cycle)) begin
        for (int ch = 0; ch < NUM_CH; ch++)
          if (running_at(ch, cycle) && !mask[ch]) return ERR_FTB;
      end
      return 0;
    endfunction

    // S of the schedule a channel follows, from the shadows
    function longint unsigned followed_sample(int ch);
      if (shadow[ch][S_CFG][6]) return longint'(shadow[cfg_partner(shadow[ch])][S_SAMPLE]);
      return longint'(shadow[ch][S_SAMPLE]);
    endfunction

    // stream records per tick of the followed schedule
    function longint unsigned records_per_tick(ch_regs_t regs);
      if (cfg_mode(regs) == MODE_PULSE) return 3;
      if (total_by_partner(regs)) return 2;
      return 1;
    endfunction

    // enabled with arm source partner in both copies, naming different partners
    function bit moves_partner(int ch, longint unsigned cycle);
      ch_regs_t active = active_read(ch, cycle);
      return cfg_enable(active) && active[S_CFG][6] && cfg_enable(shadow[ch]) && shadow[ch][S_CFG][6] &&
             cfg_partner(active) != cfg_partner(shadow[ch]);
    endfunction

    // S_m: the smallest own S, active or shadow, of the channels linked to ch
    // by pairings in either copy. NEVER when none of them runs on its own.
    function longint unsigned moved_sample(int ch, longint unsigned cycle);
      bit [NUM_CH-1:0] linked = '0;
      longint unsigned smallest = NEVER;
      linked[ch] = 1'b1;
      for (int pass = 0; pass < NUM_CH; pass++)
        for (int c = 0; c < NUM_CH; c++) begin
          ch_regs_t copies[2];
          copies[0] = active_read(c, cycle);
          copies[1] = shadow[c];
          foreach (copies[k]) begin
            if (!cfg_paired(copies[k])) continue;
            if (linked[c]) linked[cfg_partner(copies[k])] = 1'b1;
            if (linked[cfg_partner(copies[k])]) linked[c] = 1'b1;
          end
        end
      for (int c = 0; c < NUM_CH; c++) begin
        ch_regs_t active = active_read(c, cycle);
        if (!linked[c]) continue;
        if (cfg_enable(active) && !active[S_CFG][6]) smallest = min_cycle(smallest, longint'(active[S_SAMPLE]));
        if (cfg_enable(shadow[c]) && !shadow[c][S_CFG][6])
          smallest = min_cycle(smallest, longint'(shadow[c][S_SAMPLE]));
      end
      return smallest;
    endfunction

    function bit ring_ok(bit [31:0] base, bit [31:0] size);
      if (size < 12 || size > 24) return 1'b0;
      return (base & ((32'd1 << size) - 1)) == 0;
    endfunction

    // jobs that may still sit in the arithmetic queue
    function int unsigned jobs_possible(longint unsigned cycle);
      int unsigned count = 0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        kt_ref_result list[$] = channels[ch].results;
        foreach (list[i]) if (list[i].written.hi >= cycle) count++;
        for (int i = 0; i < stats_sets[ch].size(); i++) if (stats_sets[ch][i].hi >= cycle) count++;
      end
      return count;
    endfunction

    // Reservations that may still be out. The statistics entry comes back
    // one cycle after the marker, the gate entry when the result of the gate
    // that the switch closed leaves kt_fin, or soon after the marker when no
    // gate closed.
    function int unsigned reserved_possible(longint unsigned cycle);
      int unsigned count = 0;
      foreach (commits[i])
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (!commits[i].mask[ch]) continue;
          if (commits[i].marker[ch].hi == NEVER || commits[i].marker[ch].hi + RECORD_LATENCY_MAX >= cycle) count += 2;
          else if (closed_gate_possible(commits[i], ch, cycle)) count++;
        end
      return count;
    endfunction

    // A result of an older epoch not surely written yet may be the job that
    // carries this commit's gate reservation. The model creates the result of
    // the gate a switch closes before it learns of the marker, so once the
    // marker is known no such result is still to come.
    function bit closed_gate_possible(kt_ref_commit commit, int ch, longint unsigned cycle);
      kt_ref_result list[$] = channels[ch].results;
      foreach (list[i]) if (list[i].words[1] < commit.epoch && list[i].written.hi >= cycle) return 1'b1;
      return 1'b0;
    endfunction

    // the gate reservation of the channel's last commit may still be out
    function bit gate_reserved_possible(int ch, longint unsigned cycle);
      for (int i = commits.size() - 1; i >= 0; i--) begin
        if (!commits[i].mask[ch]) continue;
        if (commits[i].marker[ch].hi == NEVER || commits[i].marker[ch].hi + RECORD_LATENCY_MAX >= cycle) return 1'b1;
        return closed_gate_possible(commits[i], ch, cycle);
      end
      return 1'b0;
    endfunction

    function void accept_commit(longint unsigned cycle, bit [3:0] mask, bit globals);
      kt_ref_commit commit;
      epoch_count++;
      commit = new(cycle, mask, epoch_count);
      for (int ch = 0; ch < NUM_CH; ch++) commit.settings[ch] = shadow[ch];
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!mask[ch]) continue;
        void'(commit.marker[ch].pin(channels[ch].earliest_marker(cycle, shadow[ch]), NEVER));
        void'(commit.done.pin(commit.marker[ch].lo, NEVER));
        owner[ch] = commit;
        channels[ch].pending = commit;
        channels[ch].pending_acted = 1'b0;
      end
      if (globals) begin
        global_active_old = global_active;
        global_active = global_shadow;
        global_active_from = cycle + 1;
        calib.globals_committed(cycle);
      end
      commits.push_back(commit);
      check_early_crossings(cycle);
      if (room != null) room.accepted(cycle, mask);
      commit_done_sets.push_back(commit.done);
      add_check_window(commit.done.lo, commit.done.hi);
    endfunction

    // APB
    function bit decode_channel(bit [11:0] addr, output int ch, output bit [7:0] offset);
      ch = int'(addr[11:8]) - 1;
      offset = addr[7:0];
      return addr >= 12'h100 && addr < 12'h500;
    endfunction

    function bit is_global_setting(bit [11:0] addr, bit [11:0] base, output int index);
      index = int'(addr[11:2]) - int'(base[11:2]);
      return addr >= base && addr < base + 12'(4 * GLOBAL_COUNT);
    endfunction

    function bit [31:0] strobe_merge(bit [31:0] old_value, bit [31:0] data, bit [3:0] strb, bit [31:0] mask);
      bit [31:0] value = old_value;
      for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
      return value & mask;
    endfunction

    function void apb_write(longint unsigned cycle, bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit err);
      int ch;
      bit [7:0] offset;
      int index;
      bit expected_err;
      if (trace) $display("kt_ref_model: %0d write %h = %h strb %h err %0d", cycle, addr, data, strb, err);
      advance(cycle);
      addr[1:0] = 2'b00;

      if (addr == A_COMMIT) begin
        write_commit(cycle, data, err);
        return;
      end

      expected_err = 1'b1;
      if (addr == A_STATUS) begin
        expected_err = 1'b0;
        if (!err) begin
          bit [31:0] clear = strobe_merge(32'h0, data, strb, STATUS_MASK);
          for (int b = 0; b < 32; b++) if (clear[b]) status_clears[b].push_back(cycle);
          add_check(cycle + 2);
        end
      end else if (addr == A_IRQ_EN) begin
        expected_err = 1'b0;
        if (!err) begin
          irq_en_from.push_back(cycle + 1);
          irq_en_value.push_back(strobe_merge(irq_en_at(cycle + 1), data, strb, STATUS_MASK));
          add_check(cycle + 2);
        end
      end else if (is_global_setting(addr, A_GLOBAL_SHADOW, index)) begin
        expected_err = 1'b0;
        if (!err) global_shadow[index] = strobe_merge(global_shadow[index], data, strb, GLOBAL_MASK[index]);
      end else if (addr == A_STREAM_TAIL || addr == A_RESULT_TAIL) begin
        expected_err = 1'b0;
      end else if (decode_channel(addr, ch, offset) && offset < 8'h20) begin
        index = int'(offset[7:2]);
        expected_err = owner[ch] != null && owner[ch].done.lo > cycle;
        if (owner[ch] != null && owner[ch].done.lo <= cycle && owner[ch].done.hi >= cycle) begin
          // the commit may have completed in this very cycle
          checks++;
          if (err) void'(owner[ch].done.pin(cycle, NEVER));
          else void'(owner[ch].done.pin(0, cycle - 1));
          expected_err = err;
        end
        if (!err && !expected_err) shadow[ch][index] = strobe_merge(shadow[ch][index], data, strb, CH_MASK[index]);
      end

      checks++;
      if (err !== expected_err)
        fail($sformatf("write of %h to %h: expected PSLVERR %0d, seen %0d", data, addr, expected_err, err));
    endfunction

    function void write_commit(longint unsigned cycle, bit [31:0] data, bit err);
      int codes[$];
      bit accept_possible = 1'b0;
      bit refuse_possible = 1'b0;
      string choice_text = "";
      commit_outcomes(cycle, data[3:0], data[4], codes);
      foreach (codes[i]) begin
        if (codes[i] == 0) accept_possible = 1'b1;
        else refuse_possible = 1'b1;
        choice_text = {choice_text, $sformatf(" %0d", codes[i])};
      end
      checks++;
      if (err && !refuse_possible) begin
        fail($sformatf("COMMIT %h refused, expected it accepted", data));
        return;
      end
      if (!err && !accept_possible) begin
        fail($sformatf("COMMIT %h accepted, expected refusal code%s", data, choice_text));
        commit_err_choices.delete();
        foreach (codes[i]) commit_err_choices.push_back(codes[i]);
        return;
      end
      if (err) begin
        commit_err_choices.delete();
        foreach (codes[i]) if (codes[i] != 0) commit_err_choices.push_back(codes[i]);
        return;
      end

      // accepted: anything that may have overlapped had completed
      for (int ch = 0; ch < NUM_CH; ch++)
        if (data[ch] && owner[ch] != null) void'(owner[ch].done.pin(0, cycle));
      accept_commit(cycle, data[3:0], data[4]);
    endfunction

    function void apb_read(longint unsigned cycle, bit [11:0] addr, bit [31:0] data, bit err);
      int ch;
      bit [7:0] offset;
      int index;
      bit expected_err = 1'b0;
      if (trace) $display("kt_ref_model: %0d read %h = %h err %0d", cycle, addr, data, err);
      advance(cycle);
      addr[1:0] = 2'b00;

      if (addr == A_ID) compare32("ID", data, ID_VALUE);
      else if (addr == A_VERSION) compare32("VERSION", data, VERSION_VALUE);
      else if (addr == A_TIME_LO) begin
        compare32("TIME_LO", data, 32'(cycle % COARSE_MOD));
        time_hi = 16'((cycle % COARSE_MOD) >> 32);
      end else if (addr == A_TIME_HI) compare32("TIME_HI", data, 32'(time_hi));
      else if (addr == A_COMMIT) begin
        expected_err = 1'b1;
        compare32("COMMIT read data", data, 0);
      end else if (addr == A_PENDING) read_pending("PENDING", cycle, data, 4'hF, 0);
      else if (addr == A_EPOCH) compare32("EPOCH", data, epoch_count);
      else if (addr == A_COMMIT_ERR) read_commit_err(data);
      else if (addr == A_STATUS) read_status(cycle, data);
      else if (addr == A_IRQ_EN) compare32("IRQ_EN", data, irq_en_at(cycle));
      else if (addr == A_FIN_ROOM) read_fin_room(cycle, data);
      else if (is_global_setting(addr, A_GLOBAL_SHADOW, index))
        compare32($sformatf("global shadow %h", addr), data, global_shadow[index]);
      else if (is_global_setting(addr, A_GLOBAL_ACTIVE, index))
        compare32($sformatf("global active %h", addr), data, global_read_active(index, cycle));
      else if (addr == A_CAL_STATUS) calib.read_status(cycle, data);
      else if (addr >= 12'h0C0 && addr < A_CAL_STATUS && stream.live) begin
        count_check();
      end else if (addr >= 12'h0C0 && addr < A_CAL_STATUS) begin
        compare32($sformatf("ring or calibration register %h", addr), data, 0);
      end else if (decode_channel(addr, ch, offset)) begin
        if (offset < 8'h20)
          compare32($sformatf("ch%0d shadow %h", ch, offset), data, shadow[ch][offset[4:2]]);
        else if (offset >= CH_ACTIVE_OFFSET && offset < CH_ACTIVE_OFFSET + 8'h20) begin
          ch_regs_t regs = active_read(ch, cycle);
          compare32($sformatf("ch%0d active %h", ch, offset), data, regs[offset[4:2]]);
        end
        else if (offset == CH_FTB_ACTIVE)
          compare32($sformatf("ch%0d FTB_ACTIVE", ch), data, ftb_active_read(ch, cycle));
        else if (offset == CH_STATE) read_state(ch, cycle, data);
        else if (offset >= CH_RESULT && offset < CH_STATS) read_window(ch, int'(offset[5:2]), cycle, data);
        else if (offset >= CH_STATS) count_check();
        else if (offset >= CH_STATS) compare32($sformatf("ch%0d STATS", ch), data, 0);
        else begin
          expected_err = 1'b1;
          compare32($sformatf("unmapped %h read data", addr), data, 0);
        end
      end else begin
        expected_err = 1'b1;
        compare32($sformatf("unmapped %h read data", addr), data, 0);
      end

      checks++;
      if (err !== expected_err)
        fail($sformatf("read of %h: expected PSLVERR %0d, seen %0d", addr, expected_err, err));
    endfunction

    // pending bits; a read that settles an uncertain completion pins it
    function void read_pending(string what, longint unsigned cycle, bit [31:0] data, bit [3:0] which, int lsb);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        bit seen;
        if (!which[ch]) continue;
        seen = data[lsb + (which == 4'hF ? ch : 0)];
        checks++;
        if (owner[ch] == null || owner[ch].write_cycle >= cycle) begin
          if (seen) fail($sformatf("%s ch%0d: expected 0, seen 1", what, ch));
        end else if (!owner[ch].done.maybe_within(cycle, NEVER)) begin
          if (seen) fail($sformatf("%s ch%0d: expected 0 (commit of epoch %0d done by cycle %0d), seen 1",
                                   what, ch, owner[ch].epoch, owner[ch].done.hi));
        end else if (owner[ch].done.lo >= cycle) begin
          if (!seen) fail($sformatf("%s ch%0d: expected 1 (commit of epoch %0d pending), seen 0",
                                    what, ch, owner[ch].epoch));
        end else if (seen) begin
          void'(owner[ch].done.pin(cycle, NEVER));
        end else begin
          void'(owner[ch].done.pin(0, cycle - 1));
        end
      end
      if (which == 4'hF) begin
        checks++;
        if (data[31:4] != 0) fail($sformatf("%s: bits 31:4 expected 0, seen %h", what, data));
      end
    endfunction

    function void read_state(int ch, longint unsigned cycle, bit [31:0] data);
      compare32($sformatf("ch%0d STATE bits 31:2, 0", ch), data & 32'hFFFF_FFFD, 32'(running_at(ch, cycle)));
      read_pending($sformatf("ch%0d STATE", ch), cycle, data, 4'(1 << ch), 1);
    endfunction

    function void read_commit_err(bit [31:0] data);
      bit ok = 1'b0;
      string text = "";
      checks++;
      foreach (commit_err_choices[i]) begin
        text = {text, $sformatf(" %0d", commit_err_choices[i])};
        if (data == commit_err_choices[i]) ok = 1'b1;
      end
      if (!ok) fail($sformatf("COMMIT_ERR: expected one of%s, seen %0d", text, data));
      else begin
        commit_err_choices.delete();
        commit_err_choices.push_back(data);
      end
    endfunction

    function void read_status(longint unsigned cycle, bit [31:0] data);
      for (int b = 0; b < 32; b++) begin
        int expected = STATUS_MASK[b] ? status_bit(b, cycle) : 0;
        checks++;
        if (stream.live && b >= ST_STREAM_WM && b <= ST_DMA_ERR) continue;
        if (expected == 2) begin
          pin_status(b, cycle, data[b]);
        end else if (data[b] != expected[0]) begin
          kt_ref_event sets[$];
          string text = "";
          status_sets(b, sets);
          foreach (sets[i]) text = {text, "\n    set by ", sets[i].describe()};
          fail($sformatf("STATUS bit %0d in cycle %0d: expected %0d, seen %0d (last W1C in cycle %0d)%s", b, cycle,
                         expected, data[b], last_clear(b, cycle), text));
        end
      end
    endfunction

    // A status bit read as 0 puts every set after the last clear beyond this
    // read; read as 1 with one possible set, that set is placed before it.
    function void pin_status(int b, longint unsigned cycle, bit seen);
      longint unsigned from = last_clear(b, cycle);
      kt_ref_event sets[$];
      kt_ref_event candidates[$];
      status_sets(b, sets);
      foreach (sets[i]) begin
        if (!sets[i].maybe_within(from, cycle - 1)) continue;
        candidates.push_back(sets[i]);
        if (!seen && sets[i].lo >= from) void'(sets[i].pin(cycle, NEVER));
      end
      if (seen && candidates.size() == 1) void'(candidates[0].pin(from, cycle - 1));
      if (b >= ST_RESULT && b < ST_RESULT + NUM_CH) order_results(b - ST_RESULT);
    endfunction

    function void read_fin_room(longint unsigned cycle, bit [31:0] data);
      int free_entries = int'(data[5:0]);
      int reserved = int'(data[12:8]);
      int free_min = 32 - int'(jobs_possible(cycle));
      int reserved_max = int'(reserved_possible(cycle)) < 8 ? int'(reserved_possible(cycle)) : 8;
      checks++;
      // A reservation may be returned as soon as the design knows its job
      // will not come, which the specification does not time, so only the
      // upper bound of the reserved entries is checked.
      if ((data & ~32'h0000_1F3F) != 0 || free_entries > 32 ||
          free_entries < free_min || reserved > reserved_max)
        fail($sformatf("FIN_ROOM %h: expected free %0d..32 and reserved 0..%0d", data, free_min, reserved_max));
    endfunction

    // queries for the testbench

    // results of a channel predicted so far but not yet read whole
    function int unsigned expected_results_pending(int ch);
      int unsigned count = 0;
      kt_ref_result list[$] = channels[ch].results;
      foreach (list[i]) if (!list[i].read_seen) count++;
      return count;
    endfunction

    function int unsigned predicted_results(int ch);
      return channels[ch].results.size();
    endfunction

    // The test reads every result of this channel (for example on each
    // RESULT interrupt). final_check then reports each result that surely
    // reached the window but was never read whole, that is word 0 and then
    // words 1 to 15 from the same buffer.
    function void expect_all_results(int ch);
      expect_all[ch] = 1'b1;
    endfunction

    // the epoch the next accepted commit will own
    function bit [31:0] next_epoch();
      return epoch_count + 1;
    endfunction

    // Lets the model predict and check everything due before this cycle
    // when no other event is reported, for example at the end of a test.
    function void time_passes(longint unsigned cycle);
      if (!in_reset) advance(cycle);
    endfunction

    function void final_check();
      settle_ratio(NEVER);
      foreach (ratio_left[name])
        for (int i = 0; i < ratio_left[name].size(); i++)
          if (ratio_arrival_bound(name.atoi(), ratio_left[name][i], now) < now) begin
            checks++;
            fail($sformatf("ratio job %s left kt_seq's holding register with the record of cycle %0d and never entered kt_fin",
                           name, ratio_left[name][i]));
          end
      run_irq_checks(now + 1);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        kt_ref_result list[$] = channels[ch].results;
        channels[ch].check_missing(now);
        match_fin_order(ch);
        checks++;
        if (fin_unmatched[ch].size() > 0)
          fail($sformatf("ch%0d: %0d results left kt_fin beyond the %0d gates the model closed", ch,
                         fin_unmatched[ch].size(), list.size()));
        if (!expect_all[ch]) continue;
        foreach (list[i]) begin
          kt_ref_result result = list[i];
          checks++;
          if (!result.read_seen && result.written.hi < now)
            fail($sformatf("%s was never read", result.describe()));
        end
      end
    endfunction

    function void report(string test);
      $display("RESULT %s checks=%0d errors=%0d", test, checks, errors);
    endfunction
  endclass

endpackage
