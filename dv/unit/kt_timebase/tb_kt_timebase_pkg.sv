// Reference model, macro stand-in and environment of the kt_timebase testbench
package tb_kt_timebase_pkg;
  import kt_pkg::*;

  localparam longint REARM_CYCLES = 4;
  localparam longint NEVER = 64'sd1 <<< 60;
  localparam longint unsigned COARSE_MASK = (64'd1 << COARSE_W) - 1;
  localparam int unsigned REPORT_LIMIT = 40;
  localparam longint CAL_SLOT = 64'd1 << CAL_SLOT_W;

  // A pulse width hold started by the response seen in cycle k keeps arms out of k + 1 to
  // k + HOLD_ARMS, and kt_seq's trigger comes in k + HOLD_ARMS.
  localparam longint HOLD_ARMS = 9;
  // A triggered channel's calibration arm comes at least this many cycles after the response
  // of its latest other arm, when that record has moved kt_seq's quiet bit.
  localparam longint QUIET_AGE = 10;

  // what one channel shows in one cycle
  typedef struct packed {
    logic    arm;
    logic    fall;
    logic    cal;
    logic    disarm;
    logic    tag_valid;
    kt_tag_t tag;
    logic    switch_now;
    logic    cal_armed;
    logic    cal_abort;
  } ch_out_t;

  typedef enum int {
    SIGNAL_FAST,
    SIGNAL_SLOW,
    SIGNAL_DEAD,
    SIGNAL_MIXED
  } signal_e;

  function automatic string tag_text(kt_tag_t tag);
    return $sformatf(
        "kind=%0d epoch=%0d gate=%0d boundary=%0b switch=%0b stop=%0b fall=%0b stream=%0b",
        tag.kind, tag.epoch, tag.gate, tag.boundary, tag.epoch_switch, tag.stop, tag.fall_edge,
        tag.stream);
  endfunction

  function automatic string out_text(ch_out_t out);
    string text;
    text = $sformatf(
        "arm=%0b fall=%0b cal=%0b disarm=%0b switch=%0b cal_armed=%0b cal_abort=%0b tag_valid=%0b",
        out.arm, out.fall, out.cal, out.disarm, out.switch_now, out.cal_armed, out.cal_abort,
        out.tag_valid);
    if (out.tag_valid) text = {text, " ", tag_text(out.tag)};
    return text;
  endfunction

  function automatic kt_ch_cfg_t make_cfg(int unsigned channel, bit enable, int unsigned sample,
                                          int unsigned gate, int unsigned timeout, bit fall,
                                          bit stream = 0);
    kt_ch_cfg_t cfg;
    cfg            = '0;
    cfg.enable     = enable;
    cfg.mode       = MODE_RECIP;
    cfg.fall_edge  = fall;
    cfg.stream     = stream;
    cfg.arm_source = ARM_OWN;
    cfg.partner    = CH_W'(channel);
    cfg.sample     = SAMPLE_W'(sample);
    cfg.gate       = GATE_W'(gate);
    cfg.holdoff    = '0;
    cfg.timeout    = TIMEOUT_W'(timeout);
    cfg.nominal    = NOMINAL_RESET;
    cfg.block      = BLOCK_RESET;
    cfg.ftb        = FTB_RESET;
    return cfg;
  endfunction

  function automatic kt_ch_cfg_t reset_cfg(int unsigned channel);
    return make_cfg(channel, 1'b0, 32'(SAMPLE_RESET), 32'(GATE_RESET), 32'(TIMEOUT_RESET), 1'b0);
  endfunction

  // Settings with every field random, for channels the DUT must not read.
  function automatic kt_ch_cfg_t junk_cfg();
    kt_ch_cfg_t cfg;
    logic [$bits(kt_ch_cfg_t)-1:0] bits;
    for (int i = 0; i < $bits(kt_ch_cfg_t); i += 32) begin
      for (int j = 0; j < 32 && i + j < $bits(kt_ch_cfg_t); j++) begin
        bits[i+j] = $urandom_range(1, 0) == 1;
      end
    end
    cfg = kt_ch_cfg_t'(bits);
    return cfg;
  endfunction

  // checks, errors and how often each case was reached
  class tb_tally;
    string       name;
    int unsigned checks;
    int unsigned errors;
    int unsigned ticks;
    int unsigned boundary_ticks;
    int unsigned arms;
    int unsigned deferred_arms;
    int unsigned late_arms;
    int unsigned late_follower_arms;
    int unsigned stop_tick_counted;
    int unsigned merged_arms;
    int unsigned merged_boundaries;
    int unsigned multi_boundaries;
    int unsigned timeout_disarms;
    int unsigned stop_disarms;
    int unsigned stops_idle;
    int unsigned starts;
    int unsigned starts_off;
    int unsigned window_held;
    int unsigned boundary_switches;
    int unsigned switches_at_w2;
    int unsigned boundaries_at_w1;
    int unsigned deferred_switch_arms;
    int unsigned rearm_held;
    int unsigned response_at_timeout;
    int unsigned disarm_races;
    int unsigned resets;
    int unsigned coarse_wraps;
    int unsigned commits;
    int unsigned cal_slot_arms;
    int unsigned cal_defer_arms;
    int unsigned cal_quiet_arms;
    int unsigned cal_defer_refused;
    int unsigned late_after_cal;
    int unsigned cal_aborts;
    int unsigned trig_arms;
    int unsigned trig_ahead;
    int unsigned joins;
    int unsigned orphans;
    int unsigned chain_joins;
    int unsigned leave_joins;
    int unsigned leave_joins_on_boundary;
    int unsigned cut_switches;
    int unsigned leave_loops;
    int unsigned stop_ticks_followed;
    int unsigned moves_on_stop;
    int unsigned moves_on_join;
    int unsigned moves_to_leader;
    int unsigned moved_ticks;
    int unsigned moved_cal_arms;
    int unsigned move_old_ticks;
    int unsigned moved_old_arms;
    int unsigned trig_behind;
    int unsigned trig_behind_two;
    int unsigned ti_triggers;
    int unsigned holds;
    int unsigned hold_deferred;

    function new(string name);
      this.name = name;
    endfunction

    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= REPORT_LIMIT) $error("[%s] %s", name, what);
      end
    endfunction

    function void show();
      $display("[%s] checks %0d errors %0d", name, checks, errors);
      $display("[%s] ticks %0d boundary ticks %0d arms %0d deferred %0d merged %0d", name, ticks,
               boundary_ticks, arms, deferred_arms, merged_arms);
      $display("[%s] merged boundary %0d two or more boundaries %0d rearm held %0d", name,
               merged_boundaries, multi_boundaries, rearm_held);
      $display("[%s] timeout disarms %0d response at the timeout edge %0d races %0d", name,
               timeout_disarms, response_at_timeout, disarm_races);
      $display("[%s] commits %0d starts %0d starts staying off %0d stops with disarm %0d idle %0d",
               name, commits, starts, starts_off, stop_disarms, stops_idle);
      $display("[%s] boundary switches %0d at w+2 %0d boundary at w+1 passed %0d deferred %0d",
               name, boundary_switches, switches_at_w2, boundaries_at_w1, deferred_switch_arms);
      $display("[%s] window held %0d resets %0d coarse wraps %0d", name, window_held, resets,
               coarse_wraps);
      $display("[%s] calibration arms in slots %0d after deferred ticks %0d aborted %0d", name,
               cal_slot_arms, cal_defer_arms, cal_aborts);
      $display("[%s] calibration arms of triggered channels in quiet slots %0d, %s %0d", name,
               cal_quiet_arms, "refused ahead of a deferred tick", cal_defer_refused);
      $display("[%s] triggered arms %0d ahead of a tick %0d joins %0d switches off a stopped partner %0d",
               name, trig_arms, trig_ahead, joins, orphans);
      $display("[%s] chains %0d switches on a partner's join %0d in a loop of four %0d", name,
               chain_joins, leave_joins, leave_loops);
      $display("[%s] switches cut between the old schedule's boundaries %0d, %s %0d", name,
               cut_switches, "partner's joins on its own boundary", leave_joins_on_boundary);
      $display("[%s] pulse width holds %0d cycles a waiting tick was held %0d", name, holds,
               hold_deferred);
      $display("[%s] late tick arms %0d of followers %0d ticks counted in a stop cycle %0d", name,
               late_arms, late_follower_arms, stop_tick_counted);
      $display("[%s] partner's ticks in its stop cycle taken by a follower %0d", name,
               stop_ticks_followed);
      $display("[%s] moves on a stop %0d on a join %0d onto the new partner's leader %0d", name,
               moves_on_stop, moves_on_join, moves_to_leader);
      $display("[%s] ticks taken after a move %0d calibration arms after a move %0d", name,
               moved_ticks, moved_cal_arms);
      $display("[%s] old partner's ticks in the cycle of a move %0d, arms of them after it %0d",
               name, move_old_ticks, moved_old_arms);
      $display("[%s] time interval re-arms %0d, triggers behind one %0d, behind two %0d", name,
               ti_triggers, trig_behind, trig_behind_two);
    endfunction
  endclass

  `include "tb_kt_timebase_model.svh"
  `include "tb_kt_timebase_macro.svh"
  `include "tb_kt_timebase_env.svh"
  `include "tb_kt_timebase_program.svh"

endpackage
