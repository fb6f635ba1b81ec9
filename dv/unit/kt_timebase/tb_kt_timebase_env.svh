// One DUT with its stand-ins, reference model and event log
class tb_env;
  virtual tb_kt_timebase_if vif;
  longint      latency;
  longint unsigned preset;
  tb_tally     tally;
  tb_model_ch  model[NUM_CH];
  tb_macro     macro[NUM_CH];

  // cycle of the period now running; first cycle after the last reset
  longint      cycle;
  longint      release_cycle;
  bit          in_reset;
  longint      release_at;
  bit          reset_request;
  longint      reset_length;

  // kt_regs stand-in
  kt_ch_cfg_t  shadow[NUM_CH];
  kt_ch_cfg_t  active[NUM_CH];
  int unsigned epoch;
  bit          locked[NUM_CH];
  bit          pending[NUM_CH];
  longint      complete_at[NUM_CH];
  longint      plan_w[$];
  logic [NUM_CH-1:0] plan_mask[$];
  bit          junk;

  // followers in a loop of four switches, as seen in the cycle before
  bit          loop_before[NUM_CH];

  // inputs of the next cycle that depend on this one
  bit          response_next[NUM_CH];
  bit          response_empty[NUM_CH];

  // calibration requests and triggers, as the tests set them
  bit          cal_want[NUM_CH];
  bit          cal_want_before[NUM_CH];
  // kt_seq's quiet bit, driven in the next cycle like a trigger
  bit          cal_quiet[NUM_CH];
  bit          cal_quiet_before[NUM_CH];
  longint      quiet_low_since[NUM_CH];
  bit          trig_plan[NUM_CH];
  kt_tag_t     trig_plan_tag[NUM_CH];

  // what the DUT did, for the directed checks
  longint      arm_log[NUM_CH][$];
  kt_tag_t     arm_tag_log[NUM_CH][$];
  bit          arm_fall_log[NUM_CH][$];
  longint      disarm_log[NUM_CH][$];
  longint      switch_log[NUM_CH][$];
  longint      token_log[NUM_CH][$];
  kt_tag_t     token_tag_log[NUM_CH][$];
  longint      cal_log[NUM_CH][$];
  longint      abort_log[NUM_CH][$];
  longint      tick_log[NUM_CH][$];

  // records as kt_seq sees them: response cycle, tag, and whether the response was empty
  longint      record_log[NUM_CH][$];
  kt_tag_t     record_tag_log[NUM_CH][$];
  bit          record_empty_log[NUM_CH][$];

  function new(string name, virtual tb_kt_timebase_if vif, longint latency,
               longint unsigned preset);
    this.vif     = vif;
    this.latency = latency;
    this.preset  = preset;
    tally        = new(name);
    for (int c = 0; c < NUM_CH; c++) begin
      model[c] = new(c, latency, tally);
      macro[c] = new(c, latency, tally);
    end
    cycle         = -1;
    release_cycle = -NEVER;
    in_reset      = 1;
    release_at    = 4;
    reset_request = 0;
    junk          = 0;
    regs_reset();
  endfunction

  function void regs_reset();
    epoch = 0;
    plan_w.delete();
    plan_mask.delete();
    for (int c = 0; c < NUM_CH; c++) begin
      shadow[c]        = reset_cfg(c);
      active[c]        = reset_cfg(c);
      locked[c]        = 0;
      pending[c]       = 0;
      complete_at[c]   = NEVER;
      response_next[c] = 0;
      response_empty[c] = 0;
      cal_want[c]      = 0;
      cal_want_before[c] = 0;
      cal_quiet[c]       = 0;
      cal_quiet_before[c] = 0;
      quiet_low_since[c] = -NEVER;
      trig_plan[c]     = 0;
      macro[c].queue.delete();
    end
  endfunction

  // test-side controls, called after the cycle's step
  function longint now();
    return cycle;
  endfunction

  task wait_cycles(int unsigned count);
    repeat (count) @(posedge vif.clk);
    #9;
  endtask

  task wait_until(longint target);
    while (cycle < target) wait_cycles(1);
  endtask

  task wait_release();
    while (in_reset) wait_cycles(1);
  endtask

  function void set_shadow(int unsigned channel, kt_ch_cfg_t cfg);
    shadow[channel] = cfg;
    locked[channel] = 1;
  endfunction

  // A channel that was quiet can still have a calibration arm out for its span after the bit
  // falls, and kt_seq sends it no trigger then.
  function bit quiet_settled(int unsigned channel);
    return !cal_quiet[channel] && !vif.cal_quiet[channel] &&
           cycle >= quiet_low_since[channel] + latency + 6;
  endfunction

  // kt_seq's trigger, driven in the next cycle
  function void trigger(int unsigned channel, kt_tag_t tag);
    trig_plan[channel]     = 1;
    trig_plan_tag[channel] = tag;
  endfunction

  function void set_signal(int unsigned channel, signal_e signal, longint hint);
    macro[channel].signal = signal;
    macro[channel].hint   = hint;
  endfunction

  // The COMMIT write completes in cycle w; kt_timebase sees it in cycle w + 1.
  function void commit_at(longint w, logic [NUM_CH-1:0] mask);
    tally.check(w + 1 > cycle, $sformatf("commit for cycle %0d planned too late", w));
    for (int c = 0; c < NUM_CH; c++) begin
      if (mask[c]) begin
        tally.check(!pending[c], $sformatf("commit names pending channel %0d", c));
        locked[c] = 1;
      end
    end
    plan_w.push_back(w);
    plan_mask.push_back(mask);
  endfunction

  function void request_reset(longint length);
    reset_request = 1;
    reset_length  = length;
  endfunction

  function bit busy();
    bit any;
    any = plan_w.size() != 0;
    for (int c = 0; c < NUM_CH; c++) any |= pending[c];
    return any;
  endfunction

  // index of the first logged cycle at or after a given cycle, -1 when there is none
  function int index_at(longint log[$], longint from);
    foreach (log[i]) if (log[i] >= from) return i;
    return -1;
  endfunction

  function longint first_arm(int unsigned channel, longint from);
    int i;
    i = index_at(arm_log[channel], from);
    return i < 0 ? NEVER : arm_log[channel][i];
  endfunction

  function kt_tag_t arm_tag(int unsigned channel, longint at);
    int i;
    i = index_at(arm_log[channel], at);
    return (i < 0 || arm_log[channel][i] != at) ? kt_tag_t'('0) : arm_tag_log[channel][i];
  endfunction

  function bit arm_fall(int unsigned channel, longint at);
    int i;
    i = index_at(arm_log[channel], at);
    return (i < 0 || arm_log[channel][i] != at) ? 1'b0 : arm_fall_log[channel][i];
  endfunction

  function longint first_disarm(int unsigned channel, longint from);
    int i;
    i = index_at(disarm_log[channel], from);
    return i < 0 ? NEVER : disarm_log[channel][i];
  endfunction

  function longint first_switch(int unsigned channel, longint from);
    int i;
    i = index_at(switch_log[channel], from);
    return i < 0 ? NEVER : switch_log[channel][i];
  endfunction

  function longint first_cal(int unsigned channel, longint from);
    int i;
    i = index_at(cal_log[channel], from);
    return i < 0 ? NEVER : cal_log[channel][i];
  endfunction

  function longint first_abort(int unsigned channel, longint from);
    int i;
    i = index_at(abort_log[channel], from);
    return i < 0 ? NEVER : abort_log[channel][i];
  endfunction

  function kt_tag_t token_tag(int unsigned channel, longint at);
    int i;
    i = index_at(token_log[channel], at);
    return (i < 0 || token_log[channel][i] != at) ? kt_tag_t'('0) : token_tag_log[channel][i];
  endfunction

  // drive the inputs of the cycle that has just begun
  function void apply_inputs();
    logic [NUM_CH-1:0] mask;
    bit commit;
    commit = 0;
    mask   = '0;
    for (int i = plan_w.size() - 1; i >= 0; i--) begin
      if (plan_w[i] + 1 == cycle) begin
        tally.check(!commit, $sformatf("two commits planned for cycle %0d", plan_w[i]));
        commit = 1;
        mask   = plan_mask[i];
        plan_w.delete(i);
        plan_mask.delete(i);
      end
    end

    if (junk && $urandom_range(15, 0) == 0) begin
      int unsigned c;
      c = $urandom_range(NUM_CH - 1, 0);
      if (!locked[c]) shadow[c] = junk_cfg();
    end

    vif.commit_valid = commit && !in_reset;
    vif.commit       = '0;
    if (commit && !in_reset) begin
      epoch++;
      tally.commits++;
      vif.commit.mask  = mask;
      vif.commit.epoch = epoch;
      for (int c = 0; c < NUM_CH; c++) if (mask[c]) pending[c] = 1;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      vif.shadow_cfg[c] = shadow[c];
      vif.active_cfg[c] = active[c];
      vif.response[c]   = response_next[c] && !in_reset;
      vif.cal_want[c]   = cal_want[c];
      if (vif.cal_quiet[c] && !(cal_quiet[c] && !in_reset)) quiet_low_since[c] = cycle;
      vif.cal_quiet[c]  = cal_quiet[c] && !in_reset;
      vif.trig_valid[c] = trig_plan[c] && !in_reset;
      vif.trig_tag[c]   = trig_plan[c] ? trig_plan_tag[c] : kt_tag_t'('0);
      trig_plan[c]      = 0;
      if (pending[c] && complete_at[c] == cycle) begin
        pending[c]     = 0;
        locked[c]      = 0;
        complete_at[c] = NEVER;
      end
    end
  endfunction

  function void check_async_reset();
    tally.check(vif.fe_disarm == '1 && vif.fe_arm == '0 && vif.tag_valid == '0 &&
                vif.switch_now == '0 && vif.fe_cal == '0 && vif.cal_armed == '0 &&
                vif.cal_abort == '0,
                $sformatf("cycle %0d: outputs not in reset right after rst_ni fell", cycle));
  endfunction

  // compare one cycle, then let the stand-ins react to what the DUT did
  function void sample_and_step();
    ch_out_t seen;
    ch_out_t expected;
    ch_out_t outs[NUM_CH];
    bit slot;
    bit ti_partner[NUM_CH];
    bit leave_waiting[NUM_CH];
    bit window;
    bit commit;
    bit drop;
    bit valid;
    bit ok;
    longint unsigned coarse_expected;
    kt_tag_t head;

    commit = vif.commit_valid;
    window = !in_reset && cycle <= release_cycle + latency;
    drop   = in_reset || window;

    if (in_reset) coarse_expected = preset;
    else coarse_expected = (preset + longint'(cycle - release_cycle)) & COARSE_MASK;
    tally.check(vif.coarse == COARSE_W'(coarse_expected),
                $sformatf("cycle %0d: coarse count %h, expected %h", cycle, vif.coarse,
                          coarse_expected));
    if (!in_reset && cycle != release_cycle && vif.coarse == '0) tally.coarse_wraps++;

    // the reference, in phases over all channels
    slot = ((coarse_expected & 64'(CAL_SLOT - 1)) == 0);
    ti_partner = '{default: 0};
    for (int c = 0; c < NUM_CH; c++) begin
      if (model[c].running && model[c].mode == MODE_TI) ti_partner[model[c].partner] = 1;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (in_reset) begin
        model[c].reset();
      end else begin
        model[c].step_own(cycle, vif.response[c], response_empty[c],
                          commit && vif.commit.mask[c], vif.commit.epoch, vif.shadow_cfg[c]);
      end
    end
    leave_waiting = '{default: 0};
    if (in_reset) loop_before = '{default: 0};
    if (!in_reset) begin
      bit leave_plan[NUM_CH];
      bit join_plan[NUM_CH];
      bit wait_join[NUM_CH];
      for (int c = 0; c < NUM_CH; c++) begin
        leave_plan[c] = model[c].leaving(cycle, vif.shadow_cfg[c]);
        join_plan[c]  = model[c].joining(cycle, vif.shadow_cfg[c]);
      end
      // A follower waits for its partner's join of a third channel, except the lower-numbered
      // of two followers whose partners join each other's follower, from the cycle after the
      // one in which that loop is first seen.
      for (int c = 0; c < NUM_CH; c++) begin
        int unsigned p;
        int unsigned x;
        int unsigned y;
        bit          loop_now;
        p = model[c].partner;
        x = int'(vif.shadow_cfg[p].partner);
        y = model[x].partner;
        loop_now = leave_plan[c] && leave_plan[x] && join_plan[y] &&
                   int'(vif.shadow_cfg[y].partner) == c && c < x;
        wait_join[c] = join_plan[p] && x != c && !loop_before[c];
        loop_before[c] = loop_now;
        if (leave_plan[c] && join_plan[p] && x != c && !wait_join[c]) tally.leave_loops++;
        leave_waiting[c] = leave_plan[c] && wait_join[c];
      end
      for (int c = 0; c < NUM_CH; c++) begin
        model[c].step_leave(cycle, vif.shadow_cfg[c], model, leave_plan[c], wait_join[c], 0);
      end
      for (int c = 0; c < NUM_CH; c++) model[c].step_join(cycle, vif.shadow_cfg[c], model);
      for (int c = 0; c < NUM_CH; c++) begin
        model[c].step_leave(cycle, vif.shadow_cfg[c], model, leave_plan[c], wait_join[c], 1);
      end
      for (int c = 0; c < NUM_CH; c++) model[c].step_join(cycle, vif.shadow_cfg[c], model);
      for (int c = 0; c < NUM_CH; c++) model[c].step_follow(cycle, vif.shadow_cfg[c], model);
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (in_reset) begin
        outs[c]        = '0;
        outs[c].disarm = 1;
      end else begin
        outs[c] = model[c].step_arm(cycle, window, slot, cal_want_before[c],
                                    cal_quiet_before[c], vif.trig_valid[c], vif.trig_tag[c],
                                    vif.shadow_cfg[c], ti_partner[c], leave_waiting[c], model);
        if (cycle == release_cycle) outs[c].disarm = 1;
        if (model[c].ticked) tick_log[c].push_back(cycle);
      end
      cal_want_before[c] = !in_reset && vif.cal_want[c];
      cal_quiet_before[c] = !in_reset && vif.cal_quiet[c];
    end

    for (int c = 0; c < NUM_CH; c++) begin
      seen            = '0;
      seen.arm        = vif.fe_arm[c];
      seen.fall       = vif.fe_fall[c];
      seen.cal        = vif.fe_cal[c];
      seen.disarm     = vif.fe_disarm[c];
      seen.tag_valid  = vif.tag_valid[c];
      seen.tag        = vif.tag[c];
      seen.switch_now = vif.switch_now[c];
      seen.cal_armed  = vif.cal_armed[c];
      seen.cal_abort  = vif.cal_abort[c];
      expected        = outs[c];

      ok = seen.arm === expected.arm && seen.cal === expected.cal &&
           seen.disarm === expected.disarm && seen.tag_valid === expected.tag_valid &&
           seen.switch_now === expected.switch_now && seen.cal_armed === expected.cal_armed &&
           seen.cal_abort === expected.cal_abort;
      // the edge select is low in every cycle without an arm
      ok &= seen.fall === (expected.arm ? expected.fall : 1'b0);
      if (expected.tag_valid) ok &= seen.tag === expected.tag;
      tally.check(ok, $sformatf("cycle %0d channel %0d\n  expected %s\n  seen     %s", cycle,
                                c, out_text(expected), out_text(seen)));

      // event log
      if (seen.cal) cal_log[c].push_back(cycle);
      if (seen.cal_abort) abort_log[c].push_back(cycle);
      if (seen.arm) begin
        arm_log[c].push_back(cycle);
        arm_tag_log[c].push_back(seen.tag);
        arm_fall_log[c].push_back(seen.fall);
      end
      if (seen.disarm && !in_reset && cycle != release_cycle) disarm_log[c].push_back(cycle);
      if (seen.switch_now) switch_log[c].push_back(cycle);
      if (seen.tag_valid && seen.tag.kind == TAG_SWITCH) begin
        token_log[c].push_back(cycle);
        token_tag_log[c].push_back(seen.tag);
      end

      // macro and capture stand-in
      // The macro's empty flag comes with its response, a cycle ahead of kt_capture's.
      valid             = macro[c].step(cycle, seen.arm, seen.cal, seen.disarm);
      response_next[c]  = valid && !drop;
      response_empty[c] = valid && macro[c].cancelled;
      vif.fe_empty[c]   = valid ? macro[c].cancelled : 1'($urandom_range(1, 0));
      if (in_reset) macro[c].queue.delete();
      if (valid && !drop) begin
        if (macro[c].queue.size() == 0) begin
          tally.check(0, $sformatf("cycle %0d channel %0d: response with no tag", cycle, c));
        end else begin
          head = macro[c].queue.pop_front();
          record_log[c].push_back(cycle + 1);
          record_tag_log[c].push_back(head);
          record_empty_log[c].push_back(macro[c].cancelled);
          if (head.epoch_switch) complete_at[c] = cycle + longint'($urandom_range(8, 2));
        end
      end
      if (seen.tag_valid && !in_reset) macro[c].queue.push_back(seen.tag);
      while (macro[c].queue.size() != 0 && macro[c].queue[0].kind == TAG_SWITCH) begin
        void'(macro[c].queue.pop_front());
        complete_at[c] = cycle + longint'($urandom_range(8, 2));
      end

      // active copy follows the switch
      if (seen.switch_now) active[c] = shadow[c];
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      #1;
      if (in_reset && cycle == release_at) begin
        vif.rst_n     = 1'b1;
        in_reset      = 0;
        release_cycle = cycle;
      end
      apply_inputs();
      if (reset_request) begin
        #4;
        vif.rst_n     = 1'b0;
        in_reset      = 1;
        reset_request = 0;
        release_at    = cycle + reset_length;
        tally.resets++;
        regs_reset();
        #1;
        check_async_reset();
        #2;
      end else begin
        #7;
      end
      sample_and_step();
    end
  endtask
endclass
