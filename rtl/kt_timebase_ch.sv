`include "kt_assert.svh"

// Sample and gate scheduler of one channel, in which a running channel ticks every S cycles and
// every G-th tick is a gate boundary. A tick arms the macro when the channel is free and is
// deferred otherwise, with later ticks merging into it. Commits switch the channel at its next
// boundary, start it at once with a token, or stop it with a disarm and a stop token. Every output
// is decided one cycle ahead.
module kt_timebase_ch
  import kt_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     window_next_i,
  input  kt_ch_cfg_t               shadow_cfg_i,
  input  logic                     commit_i,
  input  logic       [EPOCH_W-1:0] commit_epoch_i,
  input  logic                     response_i,
  output logic                     switch_o,
  output logic                     arm_o,
  output logic                     fall_o,
  output logic                     cal_o,
  output logic                     disarm_o,
  output logic                     tag_valid_o,
  output kt_tag_t                  tag_o
);

  localparam int unsigned REARM_W = $clog2(REARM_MIN);
  localparam logic [REARM_W-1:0] REARM_DONE = REARM_W'(REARM_MIN - 1);
  localparam int unsigned GATE_LOW_W = GATE_IDX_W / 2;
  localparam int unsigned GATE_HIGH_W = GATE_IDX_W - GATE_LOW_W;

  // settings copy
  logic                            run_q;
  logic                            run_d;
  logic                            edge_fall_q;
  logic                            edge_fall_d;
  logic           [  SAMPLE_W-1:0] sample_q;
  logic           [  SAMPLE_W-1:0] sample_d;
  logic           [    GATE_W-1:0] gate_len_q;
  logic           [    GATE_W-1:0] gate_len_d;
  logic           [ TIMEOUT_W-1:0] timeout_q;
  logic           [ TIMEOUT_W-1:0] timeout_d;
  logic           [ HOLDOFF_W-1:0] holdoff_q;
  logic           [ HOLDOFF_W-1:0] holdoff_d;
  kt_arm_source_e                  arm_source_q;
  kt_arm_source_e                  arm_source_d;
  logic           [      CH_W-1:0] partner_q;
  logic           [      CH_W-1:0] partner_d;
  logic           [   EPOCH_W-1:0] epoch_q;
  logic           [   EPOCH_W-1:0] epoch_d;

  // commit waiting for its switch
  logic                            wait_q;
  logic                            wait_d;
  logic           [   EPOCH_W-1:0] wait_epoch_q;
  logic           [   EPOCH_W-1:0] wait_epoch_d;
  logic                            want;
  logic           [   EPOCH_W-1:0] want_epoch;
  logic                            start_now;
  logic                            stop_now;
  logic                            switch_tick;
  logic                            token_now;

  // schedule
  logic           [  SAMPLE_W-1:0] until_tick_q;
  logic           [  SAMPLE_W-1:0] until_tick_d;
  logic           [    GATE_W-1:0] ticks_left_q;
  logic           [    GATE_W-1:0] ticks_left_d;
  logic           [GATE_IDX_W-1:0] gate_idx_q;
  logic           [GATE_IDX_W-1:0] gate_idx_d;
  logic           [GATE_IDX_W-1:0] gate_idx_next;
  logic                            gate_low_full_q;
  logic                            tick_next_q;
  logic                            tick_next_d;
  logic                            boundary_next_q;
  logic                            boundary_next_d;

  // deferred tick
  logic                            defer_q;
  logic                            defer_d;
  logic                            defer_boundary_q;
  logic                            defer_boundary_d;
  logic                            defer_switch_q;
  logic                            defer_switch_d;

  // arm slot
  logic                            outstanding_q;
  logic                            outstanding;
  logic                            busy;
  logic           [   REARM_W-1:0] since_arm_q;
  logic                            slot_free;
  logic                            sched_req;
  logic                            arm_go;

  // timeout and disarm
  logic           [ TIMEOUT_W-1:0] timeout_left_q;
  logic                            timeout_due;
  logic                            disarm_req_q;
  logic                            disarmed_q;
  logic                            disarm;

  // outputs
  logic                            switch_q;
  logic                            arm_q;
  logic                            fall_q;
  logic                            tag_valid_q;
  kt_tag_t                         tag_q;
  kt_tag_t                         tag_d;

  // commit and switch decisions for the next cycle
  assign want        = wait_q || commit_i;
  assign want_epoch  = wait_q ? wait_epoch_q : commit_epoch_i;

  assign start_now   = want && !run_q;
  assign stop_now    = want && run_q && !shadow_cfg_i.enable;
  assign switch_tick = want && run_q && shadow_cfg_i.enable && tick_next_q && boundary_next_q;
  assign token_now   = start_now || stop_now;

  // settings, epoch and commit bookkeeping
  always_comb begin
    run_d        = run_q;
    edge_fall_d  = edge_fall_q;
    sample_d     = sample_q;
    gate_len_d   = gate_len_q;
    timeout_d    = timeout_q;
    holdoff_d    = holdoff_q;
    arm_source_d = arm_source_q;
    partner_d    = partner_q;
    epoch_d      = epoch_q;
    wait_d       = wait_q;
    wait_epoch_d = wait_epoch_q;

    if (start_now || stop_now || switch_tick) begin
      run_d        = shadow_cfg_i.enable;
      edge_fall_d  = shadow_cfg_i.fall_edge;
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

  // The gate index steps in two halves. Whether the lower half is all ones is registered
  // with the index, so the carry into the upper half comes from a flop and no carry chain
  // spans all 32 bits.
  assign gate_idx_next = {
    gate_idx_q[GATE_IDX_W-1:GATE_LOW_W] + GATE_HIGH_W'(gate_low_full_q),
    gate_idx_q[GATE_LOW_W-1:0] + 1'b1
  };

  // Tick and boundary flags are decided a cycle ahead from compares on registers, so the
  // counters' carry chains start at flops. The counters load S and G unchanged and the
  // flags compare against 2, which keeps a subtract off the shadow path.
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
    end else if (stop_now) begin
      tick_next_d = 1'b0;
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
        ticks_left_d    = ticks_left_q - 1'b1;
        boundary_next_d = ticks_left_q == GATE_W'(2);
      end
    end else if (run_q) begin
      until_tick_d = until_tick_q - 1'b1;
      tick_next_d  = until_tick_q == SAMPLE_W'(2);
    end
  end

  // Arm slot. A token pushed in the next cycle holds any arm back by one cycle, so the
  // tag queue takes at most one push per cycle.
  assign outstanding = outstanding_q && !response_i;
  assign busy        = arm_q || outstanding;
  assign slot_free   = !busy && since_arm_q == REARM_DONE && !window_next_i && !token_now;
  assign sched_req   = (defer_q || tick_next_q) && !stop_now;
  assign arm_go      = sched_req && slot_free;

  always_comb begin
    defer_d          = defer_q;
    defer_boundary_d = defer_boundary_q;
    defer_switch_d   = defer_switch_q;

    if (arm_go || stop_now) begin
      defer_d          = 1'b0;
      defer_boundary_d = 1'b0;
      defer_switch_d   = 1'b0;
    end else if (sched_req) begin
      defer_d          = 1'b1;
      defer_boundary_d = defer_boundary_q || (tick_next_q && boundary_next_q);
      defer_switch_d   = defer_switch_q || switch_tick;
    end
  end

  // tag of the next push
  always_comb begin
    tag_d = '0;
    if (token_now) begin
      tag_d.kind         = TAG_SWITCH;
      tag_d.epoch        = want_epoch;
      tag_d.epoch_switch = 1'b1;
      tag_d.stop         = !shadow_cfg_i.enable;
      tag_d.fall_edge    = shadow_cfg_i.fall_edge;
    end else begin
      tag_d.kind         = TAG_MEAS;
      tag_d.epoch        = epoch_d;
      tag_d.gate         = gate_idx_d;
      tag_d.boundary     = defer_boundary_q || (tick_next_q && boundary_next_q);
      tag_d.epoch_switch = defer_switch_q || switch_tick;
      tag_d.fall_edge    = edge_fall_d;
    end
  end

  // No-signal timeout and disarm. A response seen in the disarm cycle means that the macro
  // answered in the cycle before, so the disarm is withheld. Note that this puts a
  // combinational path from response_i to disarm_o.
  assign timeout_due = busy && timeout_left_q == TIMEOUT_W'(1);
  assign disarm      = disarm_req_q && outstanding && !disarmed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      edge_fall_q  <= 1'b0;
      sample_q     <= '0;
      gate_len_q   <= '0;
      timeout_q    <= '0;
      holdoff_q    <= '0;
      arm_source_q <= ARM_OWN;
      partner_q    <= '0;
      epoch_q      <= '0;
      wait_q       <= 1'b0;
      wait_epoch_q <= '0;
    end else begin
      run_q        <= run_d;
      edge_fall_q  <= edge_fall_d;
      sample_q     <= sample_d;
      gate_len_q   <= gate_len_d;
      timeout_q    <= timeout_d;
      holdoff_q    <= holdoff_d;
      arm_source_q <= arm_source_d;
      partner_q    <= partner_d;
      epoch_q      <= epoch_d;
      wait_q       <= wait_d;
      wait_epoch_q <= wait_epoch_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      until_tick_q     <= '0;
      ticks_left_q     <= '0;
      tick_next_q      <= 1'b0;
      boundary_next_q  <= 1'b0;
      gate_idx_q       <= '0;
      gate_low_full_q  <= 1'b0;
      defer_q          <= 1'b0;
      defer_boundary_q <= 1'b0;
      defer_switch_q   <= 1'b0;
    end else begin
      until_tick_q     <= until_tick_d;
      ticks_left_q     <= ticks_left_d;
      tick_next_q      <= tick_next_d;
      boundary_next_q  <= boundary_next_d;
      gate_idx_q       <= gate_idx_d;
      gate_low_full_q  <= gate_idx_d[GATE_LOW_W-1:0] == '1;
      defer_q          <= defer_d;
      defer_boundary_q <= defer_boundary_d;
      defer_switch_q   <= defer_switch_d;
    end
  end

  // A timeout of 0 never reaches the due count, so it disables the timeout.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q  <= 1'b0;
      since_arm_q    <= REARM_DONE;
      timeout_left_q <= '0;
      disarm_req_q   <= 1'b0;
      disarmed_q     <= 1'b0;
    end else begin
      outstanding_q <= busy;

      if (arm_q) begin
        since_arm_q <= REARM_W'(1);
      end else if (since_arm_q != REARM_DONE) begin
        since_arm_q <= since_arm_q + 1'b1;
      end

      if (arm_go) begin
        timeout_left_q <= timeout_d;
      end else if (timeout_left_q != '0) begin
        timeout_left_q <= timeout_left_q - 1'b1;
      end

      disarm_req_q <= stop_now || timeout_due;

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
      tag_valid_q <= 1'b0;
      tag_q       <= '0;
    end else begin
      switch_q    <= start_now || stop_now || switch_tick;
      arm_q       <= arm_go;
      fall_q      <= arm_go && edge_fall_d;
      tag_valid_q <= arm_go || token_now;
      tag_q       <= tag_d;
    end
  end

  assign switch_o    = switch_q;
  assign arm_o       = arm_q;
  assign fall_o      = fall_q;
  assign cal_o       = 1'b0;
  assign disarm_o    = disarm;
  assign tag_valid_o = tag_valid_q;
  assign tag_o       = tag_q;

  // Holdoff, arm source and partner are kept for the cross-channel arm sources.
  logic unused_settings;
  assign unused_settings = ^{
    holdoff_q,
    arm_source_q,
    partner_q,
    shadow_cfg_i.mode,
    shadow_cfg_i.stream,
    shadow_cfg_i.nominal,
    shadow_cfg_i.block,
    shadow_cfg_i.ftb
  };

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

  assign boundary_kept = (arm_q && tag_q.boundary) || defer_boundary_q;

  logic [GATE_IDX_W-1:0] gate_idx_plain;
  assign gate_idx_plain = gate_idx_q + 1'b1;
`endif

  // arming
  `KT_ASSERT(arm_not_outstanding, arm_q |-> !outstanding_q)
  `KT_ASSERT(arm_spacing, arm_q |=> !arm_q [* REARM_MIN - 1])
  `KT_ASSERT(arm_has_tag, arm_q |-> tag_valid_q && tag_q.kind == TAG_MEAS)
  `KT_ASSERT(tag_has_arm, tag_valid_q && tag_q.kind == TAG_MEAS |-> arm_q)
  `KT_ASSERT(tag_fall, arm_q |-> tag_q.fall_edge == fall_q)
  `KT_ASSERT(response_outstanding, response_i |-> outstanding_q)
  `KT_ASSERT(one_disarm_per_arm, disarm |-> !disarmed_q)

  // schedule
  `KT_ASSERT(tick_running, tick_next_q |-> run_q)
  `KT_ASSERT(boundary_kept_tick, tick_next_q && boundary_next_q && !stop_now |=> boundary_kept)
  `KT_ASSERT(boundary_kept_defer, defer_boundary_q && !stop_now |=> boundary_kept)
  `KT_ASSERT(gate_low_full_tracks, gate_low_full_q == (gate_idx_q[GATE_LOW_W-1:0] == '1))
  `KT_ASSERT(gate_idx_step, gate_idx_next == gate_idx_plain)

  // commits
  `KT_ASSERT(switch_once, switch_q |-> commit_open_q)
  `KT_ASSERT(commit_not_overlapping, commit_i |-> !commit_open_q && !defer_switch_q)

endmodule
