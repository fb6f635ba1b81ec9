// Reference of one channel, stepped once per cycle from the written rules
class tb_model_ch;
  int unsigned channel;
  tb_tally     tally;

  // settings in force
  bit          running;
  bit          fall;
  longint      sample;
  longint      gate_len;
  longint      timeout;
  int unsigned epoch;

  // commit waiting for its switch
  bit          pending;
  longint      commit_seen;
  int unsigned pending_epoch;

  // schedule, with ticks counted from the one that opened gate 0
  longint      next_tick;
  longint      tick_index;

  // tick waiting for its arm
  bit          held;
  bit          held_boundary;
  bit          held_switch;
  int unsigned held_gate;
  int unsigned held_ticks;
  int unsigned held_boundaries;
  longint      held_since;
  bit          held_by_window;

  // arm in flight
  bit          in_flight;
  longint      arm_cycle;
  longint      arm_timeout;
  bit          disarmed;
  longint      last_arm;

  function new(int unsigned channel, tb_tally tally);
    this.channel = channel;
    this.tally   = tally;
    reset();
  endfunction

  function void reset();
    running         = 0;
    fall            = 0;
    sample          = 0;
    gate_len        = 0;
    timeout         = 0;
    epoch           = 0;
    pending         = 0;
    commit_seen     = 0;
    pending_epoch   = 0;
    next_tick       = NEVER;
    tick_index      = 0;
    held            = 0;
    held_boundary   = 0;
    held_switch     = 0;
    held_gate       = 0;
    held_ticks      = 0;
    held_boundaries = 0;
    held_since      = 0;
    held_by_window  = 0;
    in_flight       = 0;
    arm_cycle       = 0;
    arm_timeout     = 0;
    disarmed        = 0;
    last_arm        = -NEVER;
  endfunction

  function void load(kt_ch_cfg_t cfg);
    fall     = cfg.fall_edge;
    sample   = longint'(cfg.sample);
    gate_len = longint'(cfg.gate);
    timeout  = longint'(cfg.timeout);
  endfunction

  function void drop_held();
    held            = 0;
    held_boundary   = 0;
    held_switch     = 0;
    held_ticks      = 0;
    held_boundaries = 0;
    held_by_window  = 0;
  endfunction

  function ch_out_t step(longint k, bit window, bit response, bit commit,
                         int unsigned commit_epoch, kt_ch_cfg_t shadow);
    ch_out_t out;
    bit      was_in_flight;
    bit      outstanding;
    bit      token;
    bit      stop_disarm;
    bit      timeout_disarm;
    bit      boundary;
    bit      switch_here;
    out = '0;

    // response to the arm in flight
    was_in_flight = in_flight;
    if (response) begin
      tally.check(in_flight, $sformatf("channel %0d: response with no arm in flight", channel));
      if (in_flight && k == arm_cycle + arm_timeout) tally.response_at_timeout++;
      in_flight = 0;
    end
    outstanding = was_in_flight && !response;

    if (commit) begin
      tally.check(!pending, $sformatf("channel %0d: testbench sent an overlapping commit",
                                      channel));
      pending       = 1;
      commit_seen   = k;
      pending_epoch = commit_epoch;
    end

    // start or stop in cycle w + 2
    token       = 0;
    stop_disarm = 0;
    if (pending && k > commit_seen) begin
      if (!running) begin
        token          = 1;
        out.switch_now = 1;
        out.tag.stop   = !shadow.enable;
        epoch          = pending_epoch;
        pending        = 0;
        load(shadow);
        if (shadow.enable) begin
          running    = 1;
          next_tick  = k + 1;
          tick_index = 0;
          tally.starts++;
        end else begin
          tally.starts_off++;
        end
      end else if (!shadow.enable) begin
        token          = 1;
        out.switch_now = 1;
        out.tag.stop   = 1;
        epoch          = pending_epoch;
        pending        = 0;
        running        = 0;
        next_tick      = NEVER;
        load(shadow);
        drop_held();
        stop_disarm = outstanding;
        if (outstanding) tally.stop_disarms++;
        else tally.stops_idle++;
      end
    end
    if (token) begin
      out.tag_valid        = 1;
      out.tag.kind         = TAG_SWITCH;
      out.tag.epoch        = epoch;
      out.tag.gate         = '0;
      out.tag.boundary     = 0;
      out.tag.epoch_switch = 1;
      out.tag.fall_edge    = shadow.fall_edge;
    end

    // tick, and the switch of a running channel at its boundary
    if (running && k == next_tick) begin
      boundary    = (tick_index % gate_len) == 0;
      switch_here = 0;
      tally.ticks++;
      if (boundary) tally.boundary_ticks++;
      if (boundary && pending && k == commit_seen) tally.boundaries_at_w1++;
      if (boundary && pending && k > commit_seen) begin
        switch_here    = 1;
        out.switch_now = 1;
        if (k == commit_seen + 1) tally.switches_at_w2++;
        tally.boundary_switches++;
        epoch      = pending_epoch;
        pending    = 0;
        load(shadow);
        tick_index = 0;
      end
      next_tick = k + sample;
      if (!held) held_since = k;
      held          = 1;
      held_boundary = held_boundary || boundary;
      held_switch   = held_switch || switch_here;
      held_gate     = int'(tick_index / gate_len);
      held_ticks++;
      if (boundary) held_boundaries++;
      tick_index++;
    end

    // no-signal timeout
    timeout_disarm = outstanding && arm_timeout != 0 && k == arm_cycle + arm_timeout;
    if ((stop_disarm || timeout_disarm) && !disarmed) begin
      out.disarm = 1;
      disarmed   = 1;
      if (timeout_disarm) tally.timeout_disarms++;
    end

    // arm when the channel is free
    if (held) begin
      if (window) held_by_window = 1;
      if (!window && !was_in_flight && !token && k - last_arm < REARM_CYCLES) tally.rearm_held++;
      if (!window && !was_in_flight && !token && k - last_arm >= REARM_CYCLES) begin
        out.arm              = 1;
        out.fall             = fall;
        out.tag_valid        = 1;
        out.tag.kind         = TAG_MEAS;
        out.tag.epoch        = epoch;
        out.tag.gate         = held_gate;
        out.tag.boundary     = held_boundary;
        out.tag.epoch_switch = held_switch;
        out.tag.stop         = 0;
        out.tag.fall_edge    = fall;
        in_flight            = 1;
        arm_cycle            = k;
        arm_timeout          = timeout;
        disarmed             = 0;
        last_arm             = k;
        tally.arms++;
        if (k != held_since) tally.deferred_arms++;
        if (held_ticks > 1) tally.merged_arms++;
        if (held_boundary && held_ticks > 1) tally.merged_boundaries++;
        if (held_boundaries > 1) tally.multi_boundaries++;
        if (held_switch && k != held_since) tally.deferred_switch_arms++;
        if (held_by_window) tally.window_held++;
        drop_held();
      end
    end
    return out;
  endfunction
endclass
