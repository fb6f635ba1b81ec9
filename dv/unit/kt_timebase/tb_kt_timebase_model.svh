// Reference of one channel, stepped once per cycle from the written rules in four phases: the
// channel's own schedule, the ticks it takes from its partner, joins, then its arm
class tb_model_ch;
  int unsigned channel;
  longint      latency;
  tb_tally     tally;

  // settings in force
  bit             running;
  bit             fall;
  bit             stream;
  kt_mode_e       mode;
  kt_arm_source_e source;
  int unsigned    partner;
  longint         sample;
  longint         gate_len;
  longint         timeout;
  int unsigned    epoch;

  // commit waiting for its switch
  bit          pending;
  bit          pending_before;
  longint      commit_seen;
  int unsigned pending_epoch;

  // own schedule, with ticks counted from the one that opened gate 0, and the tick number,
  // counted from reset
  longint      next_tick;
  longint      tick_index;
  logic [TICK_W-1:0] tick_count;
  int unsigned gate_now;
  bit          first_pending;
  // own schedule as it stood at the end of the cycle before
  bit          own_before;

  // A follower moved to another partner: the cycle of the move, when its old partner stopped or
  // joined a third channel, and the channel whose own schedule it follows from then until its
  // join
  bit          moved;
  longint      moved_at;
  int unsigned move_leader;

  // what the own schedule did in this cycle, for followers
  bit          sched_tick;
  bit          sched_boundary;
  bit          sched_new;
  bit          sched_stop;
  bit          joined;

  // tick waiting for its arm
  bit          held;
  bit          held_boundary;
  bit          held_switch;
  bit          held_cut;
  int unsigned held_gate;
  logic [TICK_W-1:0] held_tick;
  int unsigned held_tick_channel;
  int unsigned held_ticks;
  int unsigned held_boundaries;
  longint      held_since;
  bit          held_by_window;

  // triggers waiting for their arms, oldest first; trig_wait while there is one
  bit          trig_wait;
  kt_tag_t     trig_queue[$];

  // arm in flight
  bit          in_flight;
  bit          was_in_flight;
  bit          outstanding;
  longint      arm_cycle;
  longint      arm_timeout;
  bit          disarmed;
  longint      last_arm;
  bit          last_cal;
  // response cycle of the latest arm other than a calibration arm
  longint      last_response;

  // pulse width hold: a stamp answering the arm in flight holds, the last measurement arm's
  // mode and edge
  bit          arm_holds;
  bit          meas_pulse;
  bit          meas_fall;
  longint      hold_until;

  // this cycle
  ch_out_t     out;
  bit          token;
  bit          stop_disarm;
  bit          ticked;

  function new(int unsigned channel, longint latency, tb_tally tally);
    this.channel = channel;
    this.latency = latency;
    this.tally   = tally;
    reset();
  endfunction

  function void reset();
    running         = 0;
    fall            = 0;
    stream          = 0;
    mode            = MODE_RECIP;
    source          = ARM_OWN;
    partner         = 0;
    sample          = 0;
    gate_len        = 0;
    timeout         = 0;
    epoch           = 0;
    pending         = 0;
    pending_before  = 0;
    commit_seen     = 0;
    pending_epoch   = 0;
    next_tick       = NEVER;
    tick_index      = 0;
    tick_count      = '0;
    gate_now        = 0;
    first_pending   = 0;
    own_before      = 0;
    moved           = 0;
    moved_at        = 0;
    move_leader     = 0;
    sched_tick      = 0;
    sched_boundary  = 0;
    sched_new       = 0;
    sched_stop      = 0;
    joined          = 0;
    held            = 0;
    held_boundary   = 0;
    held_switch     = 0;
    held_cut        = 0;
    held_gate       = 0;
    held_tick       = '0;
    held_tick_channel = 0;
    held_ticks      = 0;
    held_boundaries = 0;
    held_since      = 0;
    held_by_window  = 0;
    trig_wait       = 0;
    trig_queue.delete();
    in_flight       = 0;
    was_in_flight   = 0;
    outstanding     = 0;
    arm_cycle       = 0;
    arm_timeout     = 0;
    disarmed        = 0;
    last_arm        = -NEVER;
    last_cal        = 0;
    last_response   = -NEVER;
    arm_holds       = 0;
    meas_pulse      = 0;
    meas_fall       = 0;
    hold_until      = -NEVER;
  endfunction

  function void load(kt_ch_cfg_t cfg);
    fall     = cfg.fall_edge;
    stream   = cfg.stream || cfg.mode == MODE_RAW;
    mode     = cfg.mode;
    source   = cfg.arm_source;
    partner  = int'(cfg.partner);
    sample   = longint'(cfg.sample);
    gate_len = longint'(cfg.gate);
    timeout  = longint'(cfg.timeout);
  endfunction

  function bit following();
    return running && source == ARM_PARTNER;
  endfunction

  function void drop_held();
    held            = 0;
    held_boundary   = 0;
    held_switch     = 0;
    held_cut        = 0;
    held_ticks      = 0;
    held_boundaries = 0;
    held_by_window  = 0;
  endfunction

  // A tick of the followed schedule in cycle k. The arm carries the fields of the latest tick
  // merged into it.
  function void take_tick(longint k, bit boundary, bit switch_here, int unsigned gate,
                          logic [TICK_W-1:0] tick, int unsigned tick_channel);
    tally.ticks++;
    ticked = 1;
    if (boundary) tally.boundary_ticks++;
    if (!held) held_since = k;
    held          = 1;
    held_boundary = held_boundary || boundary;
    held_switch   = held_switch || switch_here;
    held_gate     = gate;
    held_tick     = tick;
    held_tick_channel = tick_channel;
    held_ticks++;
    if (boundary) held_boundaries++;
  endfunction

  // switch in cycle k onto the own schedule, as a boundary tick that opens gate 0; when the
  // channel leaves its partner's schedule, that tick is counted here, and a leave between that
  // schedule's boundaries (cut) clears the arm's boundary flag
  function void switch_own(longint k, kt_ch_cfg_t shadow, bit announce, bit leave = 0,
                           bit cut = 0);
    if (leave) tick_count = tick_count + 1'b1;
    out.switch_now = 1;
    epoch          = pending_epoch;
    pending        = 0;
    running        = 1;
    load(shadow);
    tick_index     = 1;
    gate_now       = 0;
    next_tick      = k + sample;
    sched_new      = announce;
    tally.boundary_switches++;
    if (k == commit_seen + 1) tally.switches_at_w2++;
    if (cut) tally.cut_switches++;
    held_cut = held_cut || cut;
    moved    = 0;
    take_tick(k, 1, 1, 0, tick_count, channel);
  endfunction

  // phase 1: response, commit, tokens and the own schedule
  function void step_own(longint k, bit response, bit response_empty, bit commit,
                         int unsigned commit_epoch, kt_ch_cfg_t shadow);
    bit boundary;
    bit new_follow;
    bit own_tick_due;
    out            = '0;
    token          = 0;
    stop_disarm    = 0;
    ticked         = 0;
    sched_tick     = 0;
    sched_boundary = 0;
    sched_new      = 0;
    sched_stop     = 0;
    joined         = 0;
    pending_before = pending;
    own_before     = running && source == ARM_OWN;
    new_follow     = shadow.enable && shadow.arm_source == ARM_PARTNER;

    // response to the arm in flight
    was_in_flight = in_flight;
    if (response) begin
      tally.check(in_flight, $sformatf("channel %0d: response with no arm in flight", channel));
      if (in_flight && k == arm_cycle + arm_timeout) tally.response_at_timeout++;
      if (in_flight && arm_holds && !response_empty) begin
        hold_until = k + HOLD_ARMS;
        tally.holds++;
      end
      in_flight = 0;
      if (!last_cal) last_response = k;
    end
    outstanding = was_in_flight && !response;
    own_tick_due = running && source == ARM_OWN && k == next_tick;

    if (commit) begin
      tally.check(!pending, $sformatf("channel %0d: testbench sent an overlapping commit",
                                      channel));
      pending       = 1;
      commit_seen   = k;
      pending_epoch = commit_epoch;
    end

    // start or stop in cycle w + 2; a channel that will follow a partner waits for it
    if (pending && k > commit_seen) begin
      if (!running && !new_follow) begin
        token          = 1;
        out.switch_now = 1;
        epoch          = pending_epoch;
        pending        = 0;
        load(shadow);
        if (shadow.enable) begin
          running       = 1;
          next_tick     = k + 1;
          tick_index    = 0;
          first_pending = 1;
          tally.starts++;
        end else begin
          tally.starts_off++;
        end
      end else if (running && !shadow.enable) begin
        // A tick of the own schedule in the stop's cycle is counted, though it arms nothing. A
        // channel that still follows this one takes it, with its boundary and gate index.
        if (own_tick_due) begin
          tick_count     = tick_count + 1'b1;
          sched_tick     = 1;
          sched_boundary = (tick_index % gate_len) == 0;
          gate_now       = int'(tick_index / gate_len);
          tick_index++;
          tally.stop_tick_counted++;
        end
        token          = 1;
        out.switch_now = 1;
        epoch          = pending_epoch;
        pending        = 0;
        running        = 0;
        next_tick      = NEVER;
        first_pending  = 0;
        moved          = 0;
        sched_stop     = 1;
        load(shadow);
        drop_held();
        trig_wait   = 0;
        trig_queue.delete();
        stop_disarm = outstanding;
        if (outstanding) tally.stop_disarms++;
        else tally.stops_idle++;
      end
    end
    if (token) begin
      out.tag_valid        = 1;
      out.tag.kind         = TAG_SWITCH;
      out.tag.epoch        = epoch;
      out.tag.epoch_switch = 1;
      out.tag.stop         = !shadow.enable;
      out.tag.fall_edge    = shadow.fall_edge;
      out.tag.stream       = shadow.stream || shadow.mode == MODE_RAW;
    end

    // own tick, and the switch of a channel on its own schedule at its boundary
    if (running && source == ARM_OWN && k == next_tick) begin
      tick_count     = tick_count + 1'b1;
      boundary       = (tick_index % gate_len) == 0;
      sched_tick     = 1;
      sched_boundary = boundary;
      sched_new      = first_pending;
      first_pending  = 0;
      if (boundary && pending && k == commit_seen) tally.boundaries_at_w1++;
      if (boundary && pending && k > commit_seen && !new_follow && shadow.enable) begin
        switch_own(k, shadow, 1);
        return;
      end
      next_tick = k + sample;
      gate_now  = int'(tick_index / gate_len);
      take_tick(k, boundary, 0, gate_now, tick_count, channel);
      tick_index++;
    end
  endfunction

  // phase 2: ticks taken from the partner's schedule, joins and switches away from it
  // phase 3: joining, on the new partner's first tick under the new settings
  function void step_join(longint k, kt_ch_cfg_t shadow, tb_model_ch models[NUM_CH]);
    tb_model_ch source_model;
    bit new_follow;
    new_follow = shadow.enable && shadow.arm_source == ARM_PARTNER;
    if (!(pending && k > commit_seen && new_follow && models[shadow.partner].sched_new)) return;
    source_model   = models[shadow.partner];
    out.switch_now = 1;
    epoch          = pending_epoch;
    pending        = 0;
    running        = 1;
    next_tick      = NEVER;
    first_pending  = 0;
    load(shadow);
    joined = 1;
    moved  = 0;
    tally.joins++;
    take_tick(k, 1, 1, source_model.gate_now, source_model.tick_count, int'(shadow.partner));
  endfunction

  // the channel's part in the commits now waiting, from the decisions of this cycle on
  function bit leaving(longint k, kt_ch_cfg_t shadow);
    return pending && k > commit_seen && following() && shadow.enable &&
           shadow.arm_source != ARM_PARTNER;
  endfunction

  function bit joining(longint k, kt_ch_cfg_t shadow);
    return pending && k > commit_seen && shadow.enable && shadow.arm_source == ARM_PARTNER;
  endfunction

  // phase 2: switching away from the partner's schedule. A follower that goes onto its own
  // schedule switches when its partner stops, at the partner's boundary, or, when the partner
  // joins a third channel (wait_join), on that join.
  function void step_leave(longint k, kt_ch_cfg_t shadow, tb_model_ch models[NUM_CH],
                           bit leave_plan, bit wait_join, bit at_join);
    tb_model_ch source_model;
    bit         on_boundary;
    if (!leave_plan || !pending || !following()) return;
    source_model = models[partner];
    on_boundary  = source_model.sched_tick && source_model.sched_boundary;
    if (!at_join) begin
      if (source_model.sched_stop) begin
        tally.orphans++;
        switch_own(k, shadow, 1, 1, !on_boundary);
      end else if (!wait_join && on_boundary) begin
        switch_own(k, shadow, 1, 1);
      end
    end else if (wait_join && source_model.joined) begin
      tally.leave_joins++;
      if (on_boundary) tally.leave_joins_on_boundary++;
      switch_own(k, shadow, 1, 1, !on_boundary);
    end
  endfunction

  // Phase 4: ticks taken from the partner's schedule by a channel that did not switch. A follower
  // that waits to join another partner moves when its old partner stops or joins a third
  // channel, onto the schedule that the new partner follows then. In the cycle of the move it
  // takes the ticks of both schedules, and the old partner's tick gives the arm its fields.
  function void step_follow(longint k, kt_ch_cfg_t shadow, tb_model_ch models[NUM_CH]);
    tb_model_ch source_model;
    tb_model_ch leader_model;
    bit         move_now;
    if (!following() || out.switch_now) return;
    source_model = models[partner];
    move_now     = 0;
    if (!moved && joining(k, shadow) && (source_model.sched_stop || source_model.joined)) begin
      moved       = 1;
      moved_at    = k;
      move_now    = 1;
      move_leader = models[shadow.partner].following() ? models[shadow.partner].partner :
                                                         int'(shadow.partner);
      if (source_model.sched_stop) tally.moves_on_stop++;
      else tally.moves_on_join++;
      if (move_leader != int'(shadow.partner)) tally.moves_to_leader++;
    end
    if (moved) begin
      leader_model = models[move_leader];
      if (leader_model.sched_tick) begin
        tally.moved_ticks++;
        take_tick(k, leader_model.sched_boundary, 0, leader_model.gate_now,
                  leader_model.tick_count, move_leader);
      end
    end
    if ((!moved || move_now) && source_model.sched_tick) begin
      if (source_model.sched_stop) tally.stop_ticks_followed++;
      if (move_now) tally.move_old_ticks++;
      take_tick(k, source_model.sched_boundary, 0, source_model.gate_now, source_model.tick_count,
                partner);
    end
  endfunction

  // A moved follower takes calibration arms from the cycle after its move, while the schedule it
  // follows is the own schedule of a running channel.
  function bit move_cal(longint k, tb_model_ch models[NUM_CH]);
    return moved && moved_at < k && models[move_leader].own_before;
  endfunction

  function bit span_clear(longint k, tb_model_ch models[NUM_CH]);
    tb_model_ch source_model;
    if (!running) return 1;
    source_model = !following() ? this : moved ? models[move_leader] : models[partner];
    if (!source_model.running || source_model.source != ARM_OWN) return 1;
    return source_model.next_tick >= k + latency + 4;
  endfunction

  // Channels that kt_seq triggers while they run: pulse width, the counted channel of
  // gate-by-partner totalize, and the partner of a channel that ran in time interval mode in
  // the cycle before. They take calibration arms only in slots that kt_seq marks quiet, once
  // their latest record has reached kt_seq.
  function bit triggered(bit ti_partner);
    if (!running) return 0;
    if (mode == MODE_PULSE || ti_partner) return 1;
    return source == ARM_PARTNER && mode == MODE_TOTAL;
  endfunction

  function bit takes_cal(longint k, bit ti_partner, bit quiet_before);
    if (!triggered(ti_partner)) return 1;
    return quiet_before && k - last_response >= QUIET_AGE;
  endfunction

  // phase 4: disarms and the arm of this cycle
  function ch_out_t step_arm(longint k, bit window, bit slot, bit cal_want_before,
                             bit quiet_before, bit trig_valid, kt_tag_t trig_tag_in,
                             kt_ch_cfg_t shadow, bit ti_partner, bit leave_waiting,
                             tb_model_ch models[NUM_CH]);
    bit timeout_disarm;
    bit cal_disarm;
    bit free;
    bit tick_here;
    bit cal_common;
    bit new_follow;
    new_follow = shadow.enable && shadow.arm_source == ARM_PARTNER;
    tick_here  = ticked;

    // disarms: timeout, stop, and the calibration arm's own in the cycle after it
    timeout_disarm = outstanding && arm_timeout != 0 && k == arm_cycle + arm_timeout;
    cal_disarm     = outstanding && last_cal && k == arm_cycle + 1;
    if ((stop_disarm || timeout_disarm || cal_disarm) && !disarmed) begin
      out.disarm = 1;
      disarmed   = 1;
      if (timeout_disarm) tally.timeout_disarms++;
    end
    if (token && out.tag.stop && outstanding && last_cal) begin
      out.cal_abort = 1;
      tally.cal_aborts++;
    end

    free = !window && !was_in_flight && !token && k - last_arm >= REARM_CYCLES;
    if (held && free && k <= hold_until) tally.hold_deferred++;
    if (held && !window && !was_in_flight && !token && k - last_arm < REARM_CYCLES) begin
      tally.rearm_held++;
    end
    if (held && window) held_by_window = 1;

    cal_common = free && k > hold_until && cal_want_before &&
                 takes_cal(k, ti_partner, quiet_before) && !trig_wait && !tick_here &&
                 span_clear(k, models) && !leave_waiting &&
                 !(pending_before && new_follow && !move_cal(k, models));

    if (cal_common && held && !held_boundary && !held_switch && !last_cal &&
        triggered(ti_partner) && !trig_wait) begin
      tally.cal_defer_refused++;
    end

    if (free && trig_wait) begin
      kt_tag_t trig_tag;
      trig_tag             = trig_queue.pop_front();
      out.arm              = 1;
      out.fall             = trig_tag.fall_edge;
      out.tag_valid        = 1;
      out.tag              = trig_tag;
      out.tag.late         = 0;
      arm(k, timeout, 0);
      arm_holds = meas_pulse && trig_tag.fall_edge != meas_fall;
      trig_wait = trig_queue.size() != 0;
      tally.trig_arms++;
      if (held) tally.trig_ahead++;
    end else if (cal_common && ((slot && !held) ||
                                (held && !held_boundary && !held_switch && !last_cal &&
                                 !triggered(ti_partner)))) begin
      out.arm       = 1;
      out.cal       = 1;
      out.cal_armed = 1;
      out.tag_valid = 1;
      out.tag.kind  = TAG_CAL;
      out.tag.epoch = epoch;
      arm(k, 0, 1);
      if (triggered(ti_partner)) tally.cal_quiet_arms++;
      if (moved) tally.moved_cal_arms++;
      if (held) begin
        tally.cal_defer_arms++;
        held_since = -NEVER;
      end else begin
        tally.cal_slot_arms++;
      end
    end else if (held && free && k > hold_until) begin
      out.arm              = 1;
      out.fall             = fall;
      out.tag_valid        = 1;
      out.tag.kind         = TAG_MEAS;
      out.tag.epoch        = epoch;
      out.tag.gate         = held_gate;
      out.tag.boundary     = held_boundary && !held_cut;
      out.tag.epoch_switch = held_switch;
      out.tag.stop         = 0;
      out.tag.fall_edge    = fall;
      out.tag.stream       = stream;
      out.tag.tick         = held_tick;
      out.tag.tick_channel = CH_W'(held_tick_channel);
      out.tag.late         = !tick_here;
      arm(k, timeout, 0);
      arm_holds  = mode == MODE_PULSE;
      meas_pulse = mode == MODE_PULSE;
      meas_fall  = fall;
      tally.arms++;
      if (!tick_here) tally.late_arms++;
      if (!tick_here && following()) tally.late_follower_arms++;
      if (k != held_since) tally.deferred_arms++;
      if (held_since == -NEVER) tally.late_after_cal++;
      if (held_ticks > 1) tally.merged_arms++;
      if (held_boundary && held_ticks > 1) tally.merged_boundaries++;
      if (held_boundaries > 1) tally.multi_boundaries++;
      if (held_switch && k != held_since) tally.deferred_switch_arms++;
      if (held_by_window) tally.window_held++;
      if (moved && k > moved_at && held_tick_channel == partner) tally.moved_old_arms++;
      drop_held();
    end

    // a trigger in this cycle arms from the next cycle on
    if (trig_valid) begin
      tally.check(trig_queue.size() < trig_depth(),
                  $sformatf("channel %0d: trigger with %0d waiting", channel, trig_queue.size()));
      if (running) begin
        if (trig_wait) tally.trig_behind++;
        if (trig_queue.size() > 1) tally.trig_behind_two++;
        trig_queue.push_back(trig_tag_in);
        trig_wait = 1;
      end
    end
    return out;
  endfunction

  // Triggers kt_timebase holds for a channel: two, or three when responses can come four
  // cycles apart
  function int trig_depth();
    return latency < 2 ? 3 : 2;
  endfunction

  function void arm(longint k, longint arm_timeout_in, bit cal);
    in_flight   = 1;
    arm_cycle   = k;
    arm_timeout = arm_timeout_in;
    disarmed    = 0;
    last_arm    = k;
    last_cal    = cal;
    arm_holds   = 0;
  endfunction
endclass
