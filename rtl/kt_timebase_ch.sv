`include "kt_assert.svh"

// Sample and gate scheduler of one channel. A running channel ticks every S cycles on its own
// schedule, or on its partner's ticks when its arm source is the partner, and every G-th tick is
// a gate boundary. A tick arms the macro when the channel is free and is deferred otherwise, with
// later ticks merging into it; triggers from kt_seq and calibration arms share the same arm slot.
// Commits switch the channel at a boundary, start it with a token, or stop it with a disarm and a
// stop token. Every output is decided one cycle ahead.
module kt_timebase_ch
  import kt_pkg::*;
#(
  parameter int unsigned            FE_LATENCY = FE_LATENCY_DEFAULT,
  parameter logic        [CH_W-1:0] CHANNEL    = '0
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic                                        window_next_i,
  input  logic                                        slot_next_i,
  input  kt_ch_cfg_t                                  shadow_cfg_i,
  input  logic                                        commit_i,
  input  logic       [   EPOCH_W-1:0]                 commit_epoch_i,
  input  logic                                        response_i,
  input  logic                                        response_empty_i,
  input  logic                                        cal_want_i,
  input  logic                                        cal_quiet_i,
  input  logic                                        trig_valid_i,
  input  kt_tag_t                                     trig_tag_i,
  // every channel's own schedule, for channels that follow a partner
  input  logic       [    NUM_CH-1:0]                 sched_tick_i,
  input  logic       [    NUM_CH-1:0]                 sched_boundary_i,
  input  logic       [    NUM_CH-1:0][GATE_IDX_W-1:0] sched_gate_i,
  input  logic       [    NUM_CH-1:0][    TICK_W-1:0] sched_tick_count_i,
  input  logic       [    NUM_CH-1:0]                 sched_span_i,
  input  logic       [    NUM_CH-1:0]                 sched_root_i,
  input  logic       [    NUM_CH-1:0]                 sched_join_i,
  input  logic       [    NUM_CH-1:0]                 sched_new_i,
  input  logic       [    NUM_CH-1:0]                 sched_stop_i,
  input  logic       [    NUM_CH-1:0]                 sched_own_i,
  input  logic       [    NUM_CH-1:0]                 sched_follow_i,
  // every channel's part in the commits now waiting
  input  logic       [    NUM_CH-1:0]                 sched_leaving_i,
  input  logic       [    NUM_CH-1:0]                 sched_joining_i,
  input  logic       [    NUM_CH-1:0][      CH_W-1:0] sched_target_i,
  input  logic       [    NUM_CH-1:0][      CH_W-1:0] sched_partner_i,
  input  logic                                        ti_partner_i,
  output logic                                        sched_tick_o,
  output logic                                        sched_boundary_o,
  output logic       [GATE_IDX_W-1:0]                 sched_gate_o,
  output logic       [    TICK_W-1:0]                 sched_tick_count_o,
  output logic                                        sched_span_o,
  output logic                                        sched_root_o,
  output logic                                        sched_join_o,
  output logic                                        sched_new_o,
  output logic                                        sched_stop_o,
  output logic                                        sched_own_o,
  output logic                                        sched_follow_o,
  output logic                                        sched_leaving_o,
  output logic                                        sched_joining_o,
  output logic       [      CH_W-1:0]                 sched_target_o,
  output logic                                        ti_primary_o,
  output logic       [      CH_W-1:0]                 partner_o,
  output logic                                        switch_o,
  output logic                                        arm_o,
  output logic                                        fall_o,
  output logic                                        cal_o,
  output logic                                        disarm_o,
  output logic                                        cal_armed_o,
  output logic                                        cal_abort_o,
  output logic                                        tag_valid_o,
  output kt_tag_t                                     tag_o
);

  localparam int unsigned REARM_W = $clog2(REARM_MIN);
  localparam logic [REARM_W-1:0] REARM_DONE = REARM_W'(REARM_MIN - 1);
  localparam int unsigned GATE_LOW_W = GATE_IDX_W / 2;
  localparam int unsigned GATE_HIGH_W = GATE_IDX_W - GATE_LOW_W;
  localparam int unsigned TIMEOUT_LOW_W = TIMEOUT_W / 2;
  localparam int unsigned TIMEOUT_HIGH_W = TIMEOUT_W - TIMEOUT_LOW_W;
  // A calibration arm in cycle a leaves the channel free from a + FE_LATENCY + 4, so the next
  // tick, seen from the cycle before the arm, must be at least FE_LATENCY + 5 cycles away.
  localparam logic [SAMPLE_W-1:0] SPAN_TICKS = SAMPLE_W'(FE_LATENCY + 5);
  // kt_seq's pulse width trigger comes 9 cycles after response_i: 2 more in capture, 3 in
  // timestamp assembly and 4 in the sequencer. The hold covers the decisions in between.
  localparam int unsigned HOLD_CYCLES = 9;
  // A record reaches kt_seq and moves its quiet bit 9 cycles after response_i, which comes a
  // cycle after the macro's response.
  localparam int unsigned QUIET_AGE = 8;
  localparam int unsigned QUIET_AGE_W = $clog2(QUIET_AGE + 1);
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES);
  localparam int unsigned TICKS_LOW_W = 16;
  // Triggers held, oldest first. A record's trigger comes 9 cycles after its response, and a
  // tick arm goes out only when no trigger waits, so at most two records that can trigger are
  // on their way then, or three when responses can come 4 cycles apart (FE_LATENCY below 2).
  localparam int unsigned TRIG_DEPTH = FE_LATENCY < 2 ? 3 : 2;
  localparam int unsigned TRIG_FILL_W = $clog2(TRIG_DEPTH + 1);
  // the channels numbered above this one, shifted in one bit more than it has
  localparam logic [NUM_CH:0] HIGHER_WIDE = {(NUM_CH + 1) {1'b1}} << (int'(CHANNEL) + 1);
  localparam logic [NUM_CH-1:0] HIGHER = HIGHER_WIDE[NUM_CH-1:0];

  // settings copy
  logic                             run_q;
  logic                             run_d;
  kt_mode_e                         mode_q;
  kt_mode_e                         mode_d;
  logic                             edge_fall_q;
  logic                             edge_fall_d;
  logic                             stream_q;
  logic                             stream_d;
  logic           [   SAMPLE_W-1:0] sample_q;
  logic           [   SAMPLE_W-1:0] sample_d;
  logic           [     GATE_W-1:0] gate_len_q;
  logic           [     GATE_W-1:0] gate_len_d;
  logic           [  TIMEOUT_W-1:0] timeout_q;
  logic           [  TIMEOUT_W-1:0] timeout_d;
  logic           [  HOLDOFF_W-1:0] holdoff_q;
  logic           [  HOLDOFF_W-1:0] holdoff_d;
  kt_arm_source_e                   arm_source_q;
  kt_arm_source_e                   arm_source_d;
  logic           [       CH_W-1:0] partner_q;
  logic           [       CH_W-1:0] partner_d;
  logic           [    EPOCH_W-1:0] epoch_q;
  logic           [    EPOCH_W-1:0] epoch_d;

  // commit waiting for its switch
  logic                             wait_q;
  logic                             wait_d;
  logic           [    EPOCH_W-1:0] wait_epoch_q;
  logic           [    EPOCH_W-1:0] wait_epoch_d;
  logic                             want;
  logic           [    EPOCH_W-1:0] want_epoch;
  logic                             new_follow;
  logic                             follow;
  logic                             follow_d;
  logic                             own_run;
  logic                             start_now;
  logic                             stop_now;
  logic                             join_now;
  logic                             join_root;
  logic                             joining;
  logic                             leaving;
  logic                             orphan_now;
  logic                             own_switch;
  logic                             leave_root;
  logic                             leave_join;
  logic                             leave_now;
  logic                             leave_cut;
  logic           [       CH_W-1:0] partner_target;
  logic           [       CH_W-1:0] loop_target;
  logic                             partner_loop;
  logic                             partner_loop_q;
  logic                             wait_join;
  logic                             switch_tick;
  logic                             token_now;
  logic                             load_now;
  logic                             first_q;

  // follower moved to another partner, waiting to join it
  logic           [       CH_W-1:0] move_leader;
  logic                             moving;
  logic                             moved;
  logic                             moved_q;
  logic           [       CH_W-1:0] span_leader;
  logic           [     TICK_W-1:0] old_count_q;

  // ticks of the schedule the channel follows
  logic                             tick_next;
  logic                             boundary_next;
  logic                             old_tick;
  logic                             new_tick;
  logic                             fields_new;
  logic           [       CH_W-1:0] field_leader;
  logic                             old_fields;
  logic           [     TICK_W-1:0] leader_count;
  logic                             tick_now;
  logic                             tick_boundary;
  logic                             span_clear;

  // own schedule
  logic           [   SAMPLE_W-1:0] until_tick_q;
  logic           [   SAMPLE_W-1:0] until_tick_d;
  logic           [     GATE_W-1:0] ticks_left_q;
  logic           [     GATE_W-1:0] ticks_left_d;
  logic           [     GATE_W-1:0] ticks_left_less;
  logic                             ticks_low_zero_q;
  logic           [ GATE_IDX_W-1:0] gate_idx_q;
  logic           [ GATE_IDX_W-1:0] gate_idx_d;
  logic           [ GATE_IDX_W-1:0] gate_idx_next;
  logic                             gate_low_full_q;
  logic                             tick_next_q;
  logic                             tick_next_d;
  logic                             boundary_next_q;
  logic                             boundary_next_d;
  logic           [     TICK_W-1:0] tick_count_q;
  logic           [     TICK_W-1:0] tick_count_next;
  logic           [     TICK_W-1:0] tick_own;

  // deferred tick
  logic                             defer_q;
  logic                             defer_d;
  logic                             defer_boundary_q;
  logic                             defer_boundary_d;
  logic                             defer_switch_q;
  logic                             defer_switch_d;
  logic                             defer_cut_q;
  logic                             defer_cut_d;
  logic                             defer_old_q;
  logic                             defer_old_d;

  // waiting trigger
  kt_tag_t        [ TRIG_DEPTH-1:0] trig_queue_q;
  kt_tag_t        [ TRIG_DEPTH-1:0] trig_queue_d;
  logic           [TRIG_FILL_W-1:0] trig_count_q;
  logic           [TRIG_FILL_W-1:0] trig_count_d;
  logic                             trig_wait;
  logic                             trig_push;
  logic                             trig_req;
  kt_tag_t                          trig_tag;

  // pulse width hold
  logic                             meas_pulse_q;
  logic                             meas_fall_q;
  logic                             arm_holds_q;
  logic                             arm_holds_d;
  logic           [     HOLD_W-1:0] hold_left_q;
  logic                             hold_start;
  logic                             hold;

  // arm slot
  logic                             outstanding_q;
  logic                             outstanding;
  logic                             busy;
  logic           [    REARM_W-1:0] since_arm_q;
  logic                             slot_free;
  logic                             sched_req;
  logic                             trig_go;
  logic                             arm_go;
  logic                             cal_ok;
  logic                             triggered;
  logic                             settled;
  logic           [QUIET_AGE_W-1:0] quiet_age_q;
  logic                             waiting;
  logic           [       CH_W-1:0] wait_leader;
  logic           [       CH_W-1:0] wait_leader_q;
  logic                             waited_q;
  logic                             wait_cal;
  logic                             cal_free;
  logic                             cal_slot_go;
  logic                             cal_defer_go;
  logic                             cal_go;
  logic                             last_cal_q;

  // timeout and disarm
  logic                             setting_low_zero_q;
  logic                             setting_high_zero_q;
  logic           [  TIMEOUT_W-1:0] timeout_left_q;
  logic           [  TIMEOUT_W-1:0] timeout_left_d;
  logic           [  TIMEOUT_W-1:0] timeout_left;
  logic                             timeout_low_zero_q;
  logic                             timeout_low_zero_d;
  logic                             timeout_low_zero;
  logic                             timeout_high_zero_q;
  logic                             timeout_high_zero_d;
  logic                             timeout_high_zero;
  logic                             timeout_running;
  logic                             timeout_due;
  logic                             disarm_req_q;
  logic                             disarmed_q;
  logic                             disarm;

  // outputs
  logic                             switch_q;
  logic                             arm_q;
  logic                             fall_q;
  logic                             cal_q;
  logic                             tag_valid_q;
  kt_tag_t                          tag_q;
  kt_tag_t                          tag_d;
  logic           [ GATE_IDX_W-1:0] gate_loaded;
  logic           [ GATE_IDX_W-1:0] gate_kept;
  logic           [     TICK_W-1:0] tick_loaded;
  logic           [     TICK_W-1:0] tick_kept;
  logic           [       CH_W-1:0] tick_channel_loaded;
  logic           [       CH_W-1:0] tick_channel_kept;

  // commit and switch decisions for the next cycle
  assign want = wait_q || commit_i;
  assign want_epoch = wait_q ? wait_epoch_q : commit_epoch_i;
  assign new_follow = shadow_cfg_i.enable && shadow_cfg_i.arm_source == ARM_PARTNER;
  assign follow = run_q && arm_source_q == ARM_PARTNER;
  assign own_run = run_q && arm_source_q == ARM_OWN;

  // A follower that the commit moves to another partner follows its old partner until it joins
  // the new one. When the old partner stops or joins a third channel first, the follower moves
  // in that cycle onto the schedule that its new partner follows then, the new partner's own or
  // that of the partner it is leaving, and keeps its old settings and epoch until its join.
  assign move_leader = sched_follow_i[shadow_cfg_i.partner] ?
                       sched_partner_i[shadow_cfg_i.partner] : shadow_cfg_i.partner;
  assign moving = joining && follow && !moved_q &&
                  (sched_stop_i[partner_q] || sched_join_i[partner_q]);
  assign moved = moved_q || moving;
  assign span_leader = moved_q ? move_leader : partner_q;

  // The old partner's tick in the cycle of its stop or join is still taken.
  assign old_tick = follow && !moved_q && sched_tick_i[partner_q];
  assign new_tick = moved && sched_tick_i[move_leader];
  assign tick_next = follow ? old_tick || new_tick : tick_next_q;
  assign boundary_next = follow ?
                         (old_tick && sched_boundary_i[partner_q]) ||
                         (new_tick && sched_boundary_i[move_leader]) : boundary_next_q;

  // A follower joins on its new partner's first tick under the new settings. A follower that
  // goes onto its own schedule switches when its partner switches: at the partner's boundary,
  // in the partner's stop cycle, or when the partner joins a third channel.
  assign start_now = want && !run_q && !new_follow;
  assign stop_now = want && run_q && !shadow_cfg_i.enable;
  assign joining = want && new_follow;
  assign leaving = want && follow && shadow_cfg_i.enable && !new_follow;
  assign own_switch = want && own_run && shadow_cfg_i.enable && !new_follow && tick_next_q &&
                      boundary_next_q;

  // When two followers each leave a partner that joins the other follower, the four switches
  // would wait on one another. The lower-numbered follower then switches at its partner's
  // boundary, and the other three switch on it in the same cycle. The loop is registered to keep
  // its three selects off the switch decision, so it counts from the cycle after the commit.
  assign partner_target = sched_target_i[partner_q];
  assign loop_target = sched_partner_i[partner_target];
  assign partner_loop = leaving && sched_leaving_i[partner_target] &&
                        sched_joining_i[loop_target] && sched_target_i[loop_target] == CHANNEL &&
                        HIGHER[partner_target];
  assign wait_join = sched_joining_i[partner_q] && partner_target != CHANNEL && !partner_loop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partner_loop_q <= 1'b0;
    end else begin
      partner_loop_q <= partner_loop;
    end
  end

  // The switches are decided in three steps, so that no loop runs through the channels: those
  // that depend on no other channel's switch, the joins of those, and the followers that leave
  // a partner on its join. Four channels never make a longer chain.
  assign orphan_now = leaving && sched_stop_i[partner_q];
  assign leave_root = orphan_now ||
                      (leaving && !wait_join && sched_tick_i[partner_q] && sched_boundary_i[partner_q]);
  assign join_root = joining && sched_root_i[shadow_cfg_i.partner];
  assign leave_join = leaving && wait_join && sched_join_i[partner_q];
  assign leave_now = leave_root || leave_join;

  // A follower that leaves its partner's schedule between that schedule's boundaries (on the
  // partner's stop or join) clears the boundary flag of its switch arm, and kt_seq flags the old
  // gate short. The flag keeps this value while the switch arm is deferred.
  assign leave_cut = leave_now && !(tick_next && boundary_next);
  assign join_now = joining && sched_new_i[shadow_cfg_i.partner];
  assign switch_tick = own_switch || leave_now;
  assign token_now = start_now || stop_now;
  assign load_now = start_now || stop_now || switch_tick || join_now;

  assign tick_now = tick_next || join_now || leave_now;
  assign tick_boundary = (tick_next && boundary_next) || join_now || leave_now;

  // settings, epoch and commit bookkeeping
  always_comb begin
    run_d        = run_q;
    mode_d       = mode_q;
    edge_fall_d  = edge_fall_q;
    stream_d     = stream_q;
    sample_d     = sample_q;
    gate_len_d   = gate_len_q;
    timeout_d    = timeout_q;
    holdoff_d    = holdoff_q;
    arm_source_d = arm_source_q;
    partner_d    = partner_q;
    epoch_d      = epoch_q;
    wait_d       = wait_q;
    wait_epoch_d = wait_epoch_q;

    if (load_now) begin
      run_d        = shadow_cfg_i.enable;
      mode_d       = shadow_cfg_i.mode;
      edge_fall_d  = shadow_cfg_i.fall_edge;
      stream_d     = shadow_cfg_i.stream || shadow_cfg_i.mode == MODE_RAW;
      sample_d     = shadow_cfg_i.sample;
      gate_len_d   = shadow_cfg_i.gate;
      timeout_d    = shadow_cfg_i.timeout;
      holdoff_d    = shadow_cfg_i.holdoff;
      arm_source_d = shadow_cfg_i.arm_source;
      partner_d    = shadow_cfg_i.partner;
      epoch_d      = want_epoch;
      wait_d       = 1'b0;
    end else if (commit_i) begin
      wait_d       = 1'b1;
      wait_epoch_d = commit_epoch_i;
    end
  end

  assign follow_d = run_d && arm_source_d == ARM_PARTNER;

  // The gate index steps in two halves. Whether the lower half is all ones is registered
  // with the index, so the carry into the upper half comes from a flop and no carry chain
  // spans all 32 bits.
  assign gate_idx_next = {
    gate_idx_q[GATE_IDX_W-1:GATE_LOW_W] + GATE_HIGH_W'(gate_low_full_q),
    gate_idx_q[GATE_LOW_W-1:0] + 1'b1
  };

  // The gate counter decrements in two halves, with the low half's zero kept in a flop, because
  // one 31-bit decrement behind the load select missed the clock in synthesis.
  assign ticks_left_less = {
    ticks_left_q[GATE_W-1:TICKS_LOW_W] - (GATE_W - TICKS_LOW_W)'(ticks_low_zero_q),
    ticks_left_q[TICKS_LOW_W-1:0] - 1'b1
  };

  // Tick and boundary flags are decided a cycle ahead from compares on registers, so the
  // counters' carry chains start at flops. The counters load S and G unchanged and the
  // flags compare against 2, which keeps a subtract off the shadow path. A follower's own
  // counters stand still.
  always_comb begin
    until_tick_d    = until_tick_q;
    ticks_left_d    = ticks_left_q;
    gate_idx_d      = gate_idx_q;
    tick_next_d     = tick_next_q;
    boundary_next_d = boundary_next_q;

    if (start_now) begin
      // first tick in the cycle after the switch, a boundary opening gate 0
      until_tick_d    = '0;
      ticks_left_d    = '0;
      gate_idx_d      = '1;
      tick_next_d     = shadow_cfg_i.enable;
      boundary_next_d = 1'b1;
    end else if (stop_now || join_now) begin
      // A follower still takes a tick of this cycle, so its gate index steps as usual.
      tick_next_d = 1'b0;
      if (tick_next_q && boundary_next_q) begin
        gate_idx_d = gate_idx_next;
      end
    end else if (switch_tick) begin
      until_tick_d    = shadow_cfg_i.sample;
      ticks_left_d    = shadow_cfg_i.gate;
      gate_idx_d      = '0;
      tick_next_d     = shadow_cfg_i.sample == SAMPLE_W'(1);
      boundary_next_d = shadow_cfg_i.gate == GATE_W'(1);
    end else if (tick_next_q) begin
      until_tick_d = sample_q;
      tick_next_d  = sample_q == SAMPLE_W'(1);
      if (boundary_next_q) begin
        ticks_left_d    = gate_len_q;
        gate_idx_d      = gate_idx_next;
        boundary_next_d = gate_len_q == GATE_W'(1);
      end else begin
        ticks_left_d    = ticks_left_less;
        boundary_next_d = ticks_left_q == GATE_W'(2);
      end
    end else if (own_run) begin
      until_tick_d = until_tick_q - 1'b1;
      tick_next_d  = until_tick_q == SAMPLE_W'(2);
    end
  end

  // own schedule, for followers
  assign sched_tick_o       = tick_next_q;
  assign sched_boundary_o   = boundary_next_q;
  assign sched_gate_o       = gate_idx_d;
  assign sched_tick_count_o = tick_own;
  assign sched_span_o       = !own_run || (!tick_next_q && until_tick_q >= SPAN_TICKS);
  assign sched_root_o       = own_switch || leave_root || (first_q && tick_next_q);
  assign sched_join_o       = join_root;
  assign sched_new_o        = sched_root_o || leave_join;
  assign sched_stop_o       = stop_now;
  assign sched_own_o        = own_run;
  assign sched_follow_o     = follow;
  assign sched_leaving_o    = leaving;
  assign sched_joining_o    = joining;
  assign sched_target_o     = shadow_cfg_i.partner;
  assign ti_primary_o       = run_q && mode_q == MODE_TI;
  assign partner_o          = partner_q;

  assign span_clear         = follow ? sched_span_i[span_leader] : sched_span_o;

  // triggers
  assign trig_wait          = trig_count_q != '0;
  assign trig_push          = trig_valid_i && run_q;
  assign trig_req           = trig_wait || trig_push;
  assign trig_tag           = trig_wait ? trig_queue_q[0] : trig_tag_i;

  // A trigger that arrives while others wait goes behind them. The head leaves with its arm, and
  // a stop drops them all.
  always_comb begin
    trig_queue_d = trig_queue_q;
    trig_count_d = trig_count_q;
    if (stop_now) begin
      trig_count_d = '0;
    end else if (trig_go) begin
      for (int slot = 0; slot < TRIG_DEPTH - 1; slot++) begin
        trig_queue_d[slot] = trig_queue_q[slot+1];
      end
      if (trig_wait && trig_push) begin
        trig_queue_d[trig_count_q-1'b1] = trig_tag_i;
      end else begin
        trig_count_d = trig_count_q - TRIG_FILL_W'(trig_wait);
      end
    end else if (trig_push) begin
      trig_queue_d[trig_count_q] = trig_tag_i;
      trig_count_d               = trig_count_q + 1'b1;
    end
  end

  // Arm slot. A token pushed in the next cycle holds any arm back by one cycle, so the
  // tag queue takes at most one push per cycle. A waiting trigger goes ahead of a tick.
  assign outstanding = outstanding_q && !response_i;
  assign busy = arm_q || outstanding;
  assign slot_free = !busy && since_arm_q == REARM_DONE && !window_next_i && !token_now;
  assign sched_req = (defer_q || tick_now) && !stop_now;
  assign trig_go = trig_req && slot_free && !stop_now;

  // Calibration arms. A channel that kt_seq can trigger while it runs takes them only in slots
  // where kt_seq marks it quiet and after its latest record has reached kt_seq, because a
  // calibration arm in front of a trigger delays it by a whole span. That is a pulse width
  // channel, the counted channel of gate-by-partner totalize, and the B of a time interval
  // pair, which only its A knows about.
  assign triggered = run_q && (mode_q == MODE_PULSE || ti_partner_i ||
                               (mode_q == MODE_TOTAL && arm_source_q == ARM_PARTNER));
  assign settled = quiet_age_q == '0 && !(response_i && !last_cal_q);
  assign cal_ok = !triggered || (cal_quiet_i && settled);

  // A channel waiting to join a partner, or to leave one that joins a third channel, switches on
  // a tick of the schedule that the new partner follows. It calibrates only while that schedule
  // is a running channel's own with no tick in the span, on top of the span rule on the schedule
  // it follows now. The leader is registered to keep its selects off the arm decision, so the
  // first cycle of the wait takes no arm. It changes only with the switch, whose arm takes the
  // slot.
  assign waiting = joining || (leaving && wait_join);
  assign wait_leader = joining ? move_leader :
                       sched_follow_i[partner_target] ? sched_partner_i[partner_target] :
                                                        partner_target;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q      <= 1'b0;
      wait_leader_q <= '0;
    end else begin
      waited_q      <= waiting;
      wait_leader_q <= wait_leader;
    end
  end

  assign wait_cal = waited_q && sched_own_i[wait_leader_q] && sched_span_i[wait_leader_q];
  assign cal_free = cal_want_i && cal_ok && slot_free && !hold && !trig_req && !tick_now &&
                    span_clear && !(waiting && !wait_cal);
  assign cal_slot_go = cal_free && slot_next_i && !defer_q;
  assign cal_defer_go = cal_free && defer_q && !defer_boundary_q && !defer_switch_q &&
                        !last_cal_q && !triggered;
  assign cal_go = cal_slot_go || cal_defer_go;
  assign arm_go = sched_req && slot_free && !hold && !trig_req && !cal_defer_go;

  // Pulse width hold. A stamp answering a pulse width tick arm (r1) or the arm of the other
  // edge that follows it (f) makes kt_seq trigger the next arm, and no tick or calibration arm
  // may go out before that trigger. A switching arm is judged by its new mode. Triggers are not
  // held, because a trigger that waited through the hold would meet kt_seq's own.
  assign hold_start = response_i && !response_empty_i && arm_holds_q;
  assign hold = hold_start || hold_left_q != '0;

  always_comb begin
    arm_holds_d = arm_holds_q;
    if (arm_go) begin
      arm_holds_d = mode_d == MODE_PULSE;
    end else if (trig_go) begin
      arm_holds_d = meas_pulse_q && trig_tag.fall_edge != meas_fall_q;
    end else if (cal_go) begin
      arm_holds_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_age_q <= '0;
    end else if (response_i && !last_cal_q) begin
      quiet_age_q <= QUIET_AGE_W'(QUIET_AGE);
    end else if (quiet_age_q != '0) begin
      quiet_age_q <= quiet_age_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_pulse_q <= 1'b0;
      meas_fall_q  <= 1'b0;
      arm_holds_q  <= 1'b0;
      hold_left_q  <= '0;
    end else begin
      if (arm_go) begin
        meas_pulse_q <= mode_d == MODE_PULSE;
        meas_fall_q  <= edge_fall_d;
      end
      arm_holds_q <= arm_holds_d;
      if (hold_start) begin
        hold_left_q <= HOLD_W'(HOLD_CYCLES - 1);
      end else if (hold_left_q != '0) begin
        hold_left_q <= hold_left_q - 1'b1;
      end
    end
  end

  always_comb begin
    defer_d          = defer_q;
    defer_boundary_d = defer_boundary_q;
    defer_switch_d   = defer_switch_q;
    defer_cut_d      = defer_cut_q;
    defer_old_d      = defer_old_q;

    if (arm_go || stop_now) begin
      defer_d          = 1'b0;
      defer_boundary_d = 1'b0;
      defer_switch_d   = 1'b0;
      defer_cut_d      = 1'b0;
      defer_old_d      = 1'b0;
    end else if (sched_req) begin
      defer_d          = 1'b1;
      defer_boundary_d = defer_boundary_q || tick_boundary;
      defer_switch_d   = defer_switch_q || switch_tick || join_now;
      defer_cut_d      = defer_cut_q || leave_cut;
      defer_old_d      = !load_now && (old_tick || (defer_old_q && !new_tick));
    end
  end

  // An arm takes the fields of the latest tick merged into it. When the old partner and the new
  // schedule tick in the cycle of the move, the old partner's tick gives them. A tick of the old
  // partner deferred across the move keeps them until a tick of the new schedule merges, and its
  // count is held from the move because the old partner's count output moves on if it joins.
  assign fields_new          = moved && !old_tick && (new_tick || !defer_old_q);
  assign field_leader        = fields_new ? move_leader : partner_q;
  assign old_fields          = moved_q && !fields_new;
  assign leader_count        = old_fields ? old_count_q : sched_tick_count_i[field_leader];

  // A follower's gate index comes from its partner's schedule in the same cycle. Both choices
  // are made before the switch decision, which comes late from the partner, and it only picks
  // between them at the end.
  assign gate_loaded         = new_follow ? sched_gate_i[shadow_cfg_i.partner] : gate_idx_d;
  assign gate_kept           = follow ? sched_gate_i[field_leader] : gate_idx_d;

  // Tick number, the same way. A follower's own count is used only when it leaves its partner,
  // and that switch is the first tick of its own schedule, so the count is taken one ahead.
  assign tick_count_next     = tick_count_q + 1'b1;
  assign tick_own            = follow ? tick_count_next : tick_count_q;
  assign tick_loaded         = new_follow ? sched_tick_count_i[shadow_cfg_i.partner] : tick_own;
  assign tick_kept           = follow ? leader_count : tick_count_q;
  assign tick_channel_loaded = new_follow ? shadow_cfg_i.partner : CHANNEL;
  assign tick_channel_kept   = follow ? field_leader : CHANNEL;

  // tag of the next push
  always_comb begin
    tag_d = '0;
    if (token_now) begin
      tag_d.kind         = TAG_SWITCH;
      tag_d.epoch        = want_epoch;
      tag_d.epoch_switch = 1'b1;
      tag_d.stop         = !shadow_cfg_i.enable;
      tag_d.fall_edge    = shadow_cfg_i.fall_edge;
      tag_d.stream       = shadow_cfg_i.stream || shadow_cfg_i.mode == MODE_RAW;
    end else if (trig_go) begin
      tag_d      = trig_tag;
      tag_d.late = 1'b0;
    end else if (cal_go) begin
      tag_d.kind  = TAG_CAL;
      tag_d.epoch = epoch_q;
    end else begin
      tag_d.kind         = TAG_MEAS;
      tag_d.epoch        = epoch_d;
      tag_d.gate         = load_now ? gate_loaded : gate_kept;
      tag_d.boundary     = (defer_boundary_q || tick_boundary) && !(defer_cut_q || leave_cut);
      tag_d.epoch_switch = defer_switch_q || switch_tick || join_now;
      tag_d.fall_edge    = edge_fall_d;
      tag_d.stream       = stream_d;
      tag_d.tick         = load_now ? tick_loaded : tick_kept;
      tag_d.tick_channel = load_now ? tick_channel_loaded : tick_channel_kept;
      tag_d.late         = !tick_now;
    end
  end

  // No-signal timeout and disarm. A response seen in the disarm cycle means that the macro
  // answered in the cycle before, so the disarm is withheld. Note that this puts a
  // combinational path from response_i to disarm_o. A calibration arm is disarmed in the
  // cycle after it and never times out.
  assign timeout_due = busy && timeout_high_zero &&
                       timeout_left[TIMEOUT_LOW_W-1:0] == TIMEOUT_LOW_W'(1);
  assign disarm = disarm_req_q && outstanding && !disarmed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      mode_q       <= MODE_RECIP;
      edge_fall_q  <= 1'b0;
      stream_q     <= 1'b0;
      sample_q     <= '0;
      gate_len_q   <= '0;
      timeout_q    <= '0;
      holdoff_q    <= '0;
      arm_source_q <= ARM_OWN;
      partner_q    <= '0;
      epoch_q      <= '0;
      wait_q       <= 1'b0;
      wait_epoch_q <= '0;
      first_q      <= 1'b0;
      moved_q      <= 1'b0;
      old_count_q  <= '0;
    end else begin
      run_q        <= run_d;
      mode_q       <= mode_d;
      edge_fall_q  <= edge_fall_d;
      stream_q     <= stream_d;
      sample_q     <= sample_d;
      gate_len_q   <= gate_len_d;
      timeout_q    <= timeout_d;
      holdoff_q    <= holdoff_d;
      arm_source_q <= arm_source_d;
      partner_q    <= partner_d;
      epoch_q      <= epoch_d;
      wait_q       <= wait_d;
      wait_epoch_q <= wait_epoch_d;
      moved_q      <= moved && !load_now;
      if (moving) begin
        old_count_q <= sched_tick_count_i[partner_q];
      end
      if (start_now) begin
        first_q <= shadow_cfg_i.enable;
      end else if (tick_next_q || stop_now) begin
        first_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      until_tick_q     <= '0;
      ticks_left_q     <= '0;
      ticks_low_zero_q <= 1'b1;
      tick_next_q      <= 1'b0;
      boundary_next_q  <= 1'b0;
      gate_idx_q       <= '0;
      gate_low_full_q  <= 1'b0;
      tick_count_q     <= '0;
      defer_q          <= 1'b0;
      defer_boundary_q <= 1'b0;
      defer_switch_q   <= 1'b0;
      defer_cut_q      <= 1'b0;
      defer_old_q      <= 1'b0;
      trig_queue_q     <= '0;
      trig_count_q     <= '0;
    end else begin
      until_tick_q     <= until_tick_d;
      ticks_left_q     <= ticks_left_d;
      ticks_low_zero_q <= ticks_left_d[TICKS_LOW_W-1:0] == '0;
      tick_next_q      <= tick_next_d;
      boundary_next_q  <= boundary_next_d;
      gate_idx_q       <= gate_idx_d;
      gate_low_full_q  <= gate_idx_d[GATE_LOW_W-1:0] == '1;
      if (tick_next_d || leave_now) begin
        tick_count_q <= tick_count_next;
      end
      defer_q          <= defer_d;
      defer_boundary_q <= defer_boundary_d;
      defer_switch_q   <= defer_switch_d;
      defer_cut_q      <= defer_cut_d;
      defer_old_q      <= defer_old_d;
      trig_queue_q     <= trig_queue_d;
      trig_count_q     <= trig_count_d;
    end
  end

  // The timeout counter steps in two halves, with a flop for each half being zero, so the
  // borrow into the upper half and the stop at zero come from flops. Synthesis merges a split
  // chain back into one unless its carry comes from a flop.
  //
  // The count is loaded a cycle late, because a load select behind the arm decision missed the
  // clock. In the cycle after an arm it is taken from the settings (zero after a calibration
  // arm), whose zero flags are kept in flops, and the register holds it from the cycle after.
  // No arm can go out in that cycle, so no load is lost.
  assign timeout_left      = arm_q ? (cal_q ? '0 : timeout_q) : timeout_left_q;
  assign timeout_low_zero  = arm_q ? cal_q || setting_low_zero_q : timeout_low_zero_q;
  assign timeout_high_zero = arm_q ? cal_q || setting_high_zero_q : timeout_high_zero_q;
  assign timeout_running   = !(timeout_low_zero && timeout_high_zero);

  always_comb begin
    timeout_left_d      = timeout_left;
    timeout_low_zero_d  = timeout_low_zero;
    timeout_high_zero_d = timeout_high_zero;

    if (timeout_running) begin
      timeout_left_d = {
        timeout_left[TIMEOUT_W-1:TIMEOUT_LOW_W] - TIMEOUT_HIGH_W'(timeout_low_zero),
        timeout_left[TIMEOUT_LOW_W-1:0] - 1'b1
      };
      timeout_low_zero_d = timeout_left[TIMEOUT_LOW_W-1:0] == TIMEOUT_LOW_W'(1);
      timeout_high_zero_d = timeout_high_zero
          || (timeout_low_zero && timeout_left[TIMEOUT_W-1:TIMEOUT_LOW_W] == TIMEOUT_HIGH_W'(1));
    end
  end

  // A timeout of 0 never reaches the due count, so it disables the timeout.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q       <= 1'b0;
      since_arm_q         <= REARM_DONE;
      setting_low_zero_q  <= 1'b1;
      setting_high_zero_q <= 1'b1;
      timeout_left_q      <= '0;
      timeout_low_zero_q  <= 1'b1;
      timeout_high_zero_q <= 1'b1;
      disarm_req_q        <= 1'b0;
      disarmed_q          <= 1'b0;
      last_cal_q          <= 1'b0;
    end else begin
      outstanding_q <= busy;

      if (arm_q) begin
        since_arm_q <= REARM_W'(1);
        last_cal_q  <= cal_q;
      end else if (since_arm_q != REARM_DONE) begin
        since_arm_q <= since_arm_q + 1'b1;
      end

      if (load_now) begin
        setting_low_zero_q  <= shadow_cfg_i.timeout[TIMEOUT_LOW_W-1:0] == '0;
        setting_high_zero_q <= shadow_cfg_i.timeout[TIMEOUT_W-1:TIMEOUT_LOW_W] == '0;
      end

      timeout_left_q      <= timeout_left_d;
      timeout_low_zero_q  <= timeout_low_zero_d;
      timeout_high_zero_q <= timeout_high_zero_d;

      disarm_req_q        <= stop_now || timeout_due || (arm_q && cal_q);

      if (arm_q) begin
        disarmed_q <= 1'b0;
      end else if (disarm) begin
        disarmed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_q    <= 1'b0;
      arm_q       <= 1'b0;
      fall_q      <= 1'b0;
      cal_q       <= 1'b0;
      tag_valid_q <= 1'b0;
      tag_q       <= '0;
    end else begin
      switch_q    <= load_now;
      arm_q       <= arm_go || trig_go || cal_go;
      fall_q      <= (arm_go && edge_fall_d) || (trig_go && trig_tag.fall_edge);
      cal_q       <= cal_go;
      tag_valid_q <= arm_go || trig_go || cal_go || token_now;
      tag_q       <= tag_d;
    end
  end

  assign switch_o = switch_q;
  assign arm_o = arm_q;
  assign fall_o = fall_q;
  assign cal_o = cal_q;
  assign disarm_o = disarm;
  assign cal_armed_o = cal_q;
  // a stop token pushed while a calibration arm is outstanding abandons its run
  assign cal_abort_o = tag_valid_q && tag_q.kind == TAG_SWITCH && tag_q.stop && outstanding &&
                       last_cal_q;
  assign tag_valid_o = tag_valid_q;
  assign tag_o = tag_q;

  // Holdoff is applied by kt_seq before it triggers an arm.
  logic unused_settings;
  assign unused_settings = ^{holdoff_q, shadow_cfg_i.nominal, shadow_cfg_i.block, shadow_cfg_i.ftb};

`ifndef SYNTHESIS
  logic commit_open_q;
  logic boundary_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_open_q <= 1'b0;
    end else if (commit_i) begin
      commit_open_q <= 1'b1;
    end else if (switch_q) begin
      commit_open_q <= 1'b0;
    end
  end

  assign boundary_kept = (arm_q && (tag_q.boundary || tag_q.epoch_switch)) || defer_boundary_q;

  logic cut_kept;
  assign cut_kept = (arm_q && tag_q.epoch_switch && !tag_q.boundary) || defer_cut_q;

  logic [GATE_IDX_W-1:0] gate_idx_plain;
  assign gate_idx_plain = gate_idx_q + 1'b1;

  logic [GATE_IDX_W-1:0] old_gate;
  assign old_gate = sched_gate_i[partner_q];

  // a tick of the schedule that the new partner follows now
  logic [CH_W-1:0] partner_next;
  logic            partner_next_tick;
  assign partner_next = shadow_cfg_i.partner;
  assign partner_next_tick = sched_tick_i[partner_next] ||
                             (sched_follow_i[partner_next] && sched_tick_i[sched_partner_i[partner_next]]);

  logic moved_gate_free;
  assign moved_gate_free = trig_go || (moved && !load_now);

  // the timeout counter as one register loaded in the arm cycle
  logic [TIMEOUT_W-1:0] timeout_plain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_plain_q <= '0;
    end else if (arm_go || trig_go) begin
      timeout_plain_q <= timeout_d;
    end else if (cal_go) begin
      timeout_plain_q <= '0;
    end else if (timeout_plain_q != '0) begin
      timeout_plain_q <= timeout_plain_q - 1'b1;
    end
  end
`endif

  // arming
  `KT_ASSERT(ticks_low_zero_kept, ticks_low_zero_q == (ticks_left_q[TICKS_LOW_W-1:0] == '0))
  `KT_ASSERT(arm_not_outstanding, arm_q |-> !outstanding_q)
  `KT_ASSERT(arm_spacing, arm_q |=> !arm_q [* REARM_MIN - 1])
  `KT_ASSERT(
      gate_pick,
      tag_d.kind != TAG_MEAS || moved_gate_free || tag_d.gate == (follow_d ? sched_gate_i[partner_d] : gate_idx_d))
  `KT_ASSERT(gate_of_tick_channel,
             tag_d.kind == TAG_MEAS |-> tag_d.gate == sched_gate_i[tag_d.tick_channel])
  `KT_ASSERT(arm_has_tag, arm_q |-> tag_valid_q && tag_q.kind != TAG_SWITCH)
  `KT_ASSERT(tag_has_arm, tag_valid_q && tag_q.kind != TAG_SWITCH |-> arm_q)
  `KT_ASSERT(cal_tag, arm_q |-> cal_q == (tag_q.kind == TAG_CAL))
  `KT_ASSERT(cal_rising, cal_q |-> !fall_q)
  `KT_ASSERT(tag_fall, arm_q |-> tag_q.fall_edge == fall_q || cal_q)
  `KT_ASSERT(response_outstanding, response_i |-> outstanding_q)
  `KT_ASSERT(one_disarm_per_arm, disarm |-> !disarmed_q)
  `KT_ASSERT(cal_disarm_next, arm_q && cal_q |=> disarm)

  // trigger tags as kt_seq builds them
  `KT_ASSERT(trig_kind, trig_valid_i |-> trig_tag_i.kind == TAG_TRIG)
  `KT_ASSERT(trig_plain,
             trig_valid_i |-> !trig_tag_i.stop && !trig_tag_i.epoch_switch && !trig_tag_i.boundary)
  `KT_ASSERT(one_arm_source, $onehot0({arm_go, trig_go, cal_go}))

  // triggers
  `KT_ASSERT(trigger_room, trig_push |-> trig_count_q < TRIG_FILL_W'(TRIG_DEPTH))
  `KT_ASSERT(no_tick_in_hold, hold |=> !arm_q || tag_q.kind == TAG_TRIG)

  // schedule
  `KT_ASSERT(tick_running, tick_next_q |-> own_run)
  `KT_ASSERT(boundary_kept_tick, tick_next && boundary_next && !stop_now |=> boundary_kept)
  `KT_ASSERT(boundary_kept_defer, defer_boundary_q && !stop_now |=> boundary_kept)
  `KT_ASSERT(gate_low_full_tracks, gate_low_full_q == (gate_idx_q[GATE_LOW_W-1:0] == '1))
  `KT_ASSERT(gate_idx_step, gate_idx_next == gate_idx_plain)
  `KT_ASSERT(
      gate_idx_on_boundary,
      tick_next_q && boundary_next_q && !start_now && !switch_tick |-> gate_idx_d == gate_idx_plain)
  `KT_ASSERT(timeout_low_zero_tracks,
             timeout_low_zero == (timeout_left[TIMEOUT_LOW_W-1:0] == '0))
  `KT_ASSERT(timeout_high_zero_tracks,
             timeout_high_zero == (timeout_left[TIMEOUT_W-1:TIMEOUT_LOW_W] == '0))
  `KT_ASSERT(setting_low_zero_tracks,
             setting_low_zero_q == (timeout_q[TIMEOUT_LOW_W-1:0] == '0))
  `KT_ASSERT(setting_high_zero_tracks,
             setting_high_zero_q == (timeout_q[TIMEOUT_W-1:TIMEOUT_LOW_W] == '0))
  `KT_ASSERT(timeout_step, timeout_running |-> timeout_left_d == timeout_left - 1'b1)
  `KT_ASSERT(timeout_stop, !timeout_running |-> timeout_left_d == '0)
  `KT_ASSERT(timeout_matches_plain, timeout_left == timeout_plain_q)
  `KT_ASSERT_NEVER(no_trigger_in_cal_arm,
                   trig_valid_i && triggered && (cal_q || (last_cal_q && outstanding_q)))
  `KT_ASSERT(no_tick_in_cal_span,
             cal_q && run_q |-> !(tick_next && !first_q && !moved) [* FE_LATENCY + 3])
  `KT_ASSERT(no_tick_in_moved_cal_span, cal_q && moved_q |-> !tick_next [* FE_LATENCY + 3])
  `KT_ASSERT(no_tick_in_wait_cal_span, cal_q && waited_q |-> !tick_next [* FE_LATENCY + 3])
  `KT_ASSERT(no_leader_tick_in_wait_cal_span,
             cal_q && waited_q |-> !sched_tick_i[wait_leader_q] [* FE_LATENCY + 3])
  `KT_ASSERT(no_join_in_wait_cal_span,
             cal_q && waited_q |-> !(join_now || leave_now) [* FE_LATENCY + 3])

  // commits
  `KT_ASSERT(one_switch_kind, $onehot0({start_now, stop_now, switch_tick, join_now}))
  `KT_ASSERT(loop_held, leaving && partner_loop_q |-> partner_loop)
  `KT_ASSERT(leave_on_first_step_join,
             leaving && wait_join && sched_new_i[partner_target] |-> sched_root_i[partner_target])
  `KT_ASSERT(switch_once, switch_q |-> commit_open_q)
  `KT_ASSERT(leave_on_boundary_kept, leave_root && !orphan_now |-> !leave_cut)
  `KT_ASSERT(leave_cut_kept, leave_cut && !stop_now |=> cut_kept)
  `KT_ASSERT(cut_with_switch, defer_cut_q |-> defer_switch_q)
  `KT_ASSERT(cut_only_on_leave,
             arm_q && tag_q.kind == TAG_MEAS && tag_q.epoch_switch && !tag_q.boundary |->
             tag_q.tick_channel == CHANNEL && !follow)
  `KT_ASSERT(commit_not_overlapping, commit_i |-> !commit_open_q && !defer_switch_q)

  // moves
  `KT_ASSERT(move_seen, joining && follow && !sched_own_i[partner_q] |-> moved_q)
  `KT_ASSERT(moved_takes_new_ticks,
             joining && follow && !sched_own_i[partner_q] && partner_next_tick |-> tick_now)
  `KT_ASSERT(moved_arm_on_new_schedule,
             moved_q && tick_now && !load_now |-> tick_channel_kept == move_leader)
  `KT_ASSERT(moved_old_fields_held, moved_q && defer_old_q |-> $stable(old_gate))
  // The leader of a moved channel's schedule can join only the new partner, which then leaves it
  // on one of its boundary ticks. A join of a third channel would fall outside that schedule's
  // ticks and so outside the span rule.
  `KT_ASSERT(
      moved_leader_joins_partner,
      moved_q && sched_joining_i[move_leader] |-> sched_target_i[move_leader] == partner_next)

endmodule
