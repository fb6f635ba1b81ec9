`include "kt_assert.svh"

// Commit validation, epoch, pending commits and kt_fin reservations.
// A COMMIT write is held for COMMIT_WAIT wait states while kt_regs_check settles on the shadows.
// In the completing cycle the live rules (overlap, the moved-channel term of stream, pairing, F_tb,
// room) are evaluated against the state of that cycle, and the first failing rule in protocol
// order gives the refusal code.
// An accepted commit takes a free entry of the pending table and stays pending on all of its
// channels until the last of them has had its marker.
module kt_regs_commit
  import kt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // COMMIT write in its access phase
  input  logic              access_i,
  input  logic [NUM_CH-1:0] mask_i,
  input  logic              globals_i,
  output logic              ready_o,
  output logic              accept_o,

  // settings
  input kt_ch_cfg_t     [NUM_CH-1:0] shadow_cfg_i,
  input kt_ch_cfg_t     [NUM_CH-1:0] active_cfg_i,
  input kt_global_cfg_t              global_shadow_i,
  input logic           [ FTB_W-1:0] active_ftb_i,

  // progress of accepted commits
  input logic [    NUM_CH-1:0] marker_i,
  input logic [FIN_FREE_W-1:0] fin_unreserved_i,
  input logic                  fin_reserved_retire_i,
  input logic [      CH_W-1:0] fin_retire_channel_i,
  input logic [    NUM_CH-1:0] seq_release_i,
  input logic [    NUM_CH-1:0] stats_release_i,

  // state and events
  output logic           [    NUM_CH-1:0] pending_o,
  output logic           [   EPOCH_W-1:0] epoch_o,
  output kt_commit_err_e                  error_o,
  output logic           [FIN_FREE_W-1:0] reserved_o,
  output logic                            done_o,
  output logic                            commit_valid_o,
  output kt_commit_t                      commit_o
);

  // kt_regs_check is one stage deeper than the wait states, so its flags in the completing
  // cycle come from the shadows of the setup phase.
  localparam int unsigned COMMIT_WAIT = 4;
  localparam int unsigned WAIT_W = $clog2(COMMIT_WAIT + 1);
  localparam int unsigned RESERVE_LIMIT = FIN_RESERVE_PER_CH * NUM_CH;
  localparam int unsigned RESERVE_W = FIN_FREE_W;
  localparam int unsigned SUM_W = RESERVE_W + 1;
  localparam int unsigned RING_SIZE_MIN = 12;
  localparam int unsigned RING_SIZE_MAX = 24;
  localparam int unsigned RING_SIZE_W = 5;
  localparam int unsigned EPOCH_HALF_W = EPOCH_W / 2;

  // shadow checks
  logic [NUM_CH-1:0]               mode_bad;
  logic [NUM_CH-1:0]               range_bad;
  logic [NUM_CH-1:0]               span_bad;
  logic [NUM_CH-1:0]               stream_bad;

  // the schedule each channel follows, and the B channels of time interval pairs
  logic [NUM_CH-1:0][SAMPLE_W-1:0] follow_sample;
  logic [NUM_CH-1:0]               interval_partner;

  always_comb begin
    interval_partner = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      follow_sample[ch] = (shadow_cfg_i[ch].arm_source == ARM_PARTNER)
          ? shadow_cfg_i[shadow_cfg_i[ch].partner].sample : shadow_cfg_i[ch].sample;
      if (shadow_cfg_i[ch].enable && shadow_cfg_i[ch].mode == MODE_TI) begin
        interval_partner[shadow_cfg_i[ch].partner] = 1'b1;
      end
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check
    kt_regs_check u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .shadow_i          (shadow_cfg_i[ch]),
      .follow_sample_i   (follow_sample[ch]),
      .interval_partner_i(interval_partner[ch]),
      .mode_bad_o        (mode_bad[ch]),
      .range_bad_o       (range_bad[ch]),
      .span_bad_o        (span_bad[ch]),
      .stream_bad_o      (stream_bad[ch])
    );
  end

  // global shadow checks, one stage
  function automatic logic ring_bad(logic [AXI_ADDR_W-1:0] base, logic [RING_SIZE_W-1:0] size);
    logic misaligned;
    misaligned = 1'b0;
    for (int bit_index = 0; bit_index < RING_SIZE_MAX; bit_index++) begin
      if (bit_index < int'(size) && base[bit_index]) begin
        misaligned = 1'b1;
      end
    end
    return (size < RING_SIZE_W'(RING_SIZE_MIN)) || (size > RING_SIZE_W'(RING_SIZE_MAX))
        || misaligned;
  endfunction

  logic global_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_bad_q <= 1'b0;
    end else begin
      global_bad_q <= (global_shadow_i.ftb == '0) ||
          ring_bad(global_shadow_i.stream_base, global_shadow_i.stream_size) ||
          ring_bad(global_shadow_i.result_base, global_shadow_i.result_size);
    end
  end

  // wait states
  logic [WAIT_W-1:0] wait_q;
  logic [WAIT_W-1:0] wait_d;

  // PREADY comes from a flop, set in the last wait state.
  logic              ready_q;

  assign ready_o = ready_q;
  assign wait_d  = (access_i && !ready_o) ? wait_q + 1'b1 : '0;

  // pairing closure over active and shadow settings
  function automatic logic is_paired(kt_mode_e mode, kt_arm_source_e arm_source);
    return (mode == MODE_RATIO) || (mode == MODE_TI) || (arm_source == ARM_PARTNER);
  endfunction

  logic [NUM_CH-1:0]             paired_active;
  logic [NUM_CH-1:0]             paired_shadow;
  logic [NUM_CH-1:0]             own_schedule;
  logic [NUM_CH-1:0]             self_triggered;
  logic [NUM_CH-1:0][NUM_CH-1:0] armed_by;
  logic                          pairing_bad;

  // A channel armed from its partner never switches unless the partner ticks, so the partner
  // must be enabled on its own schedule in the same commit.
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      own_schedule[ch] = shadow_cfg_i[ch].enable && (shadow_cfg_i[ch].arm_source == ARM_OWN);
      self_triggered[ch] = shadow_cfg_i[ch].enable && ((shadow_cfg_i[ch].mode == MODE_PULSE)
          || (shadow_cfg_i[ch].mode == MODE_TOTAL && shadow_cfg_i[ch].arm_source == ARM_PARTNER));
      // armed_by[b][a]: b is disabled, or armed on the ticks of a
      for (int other = 0; other < NUM_CH; other++) begin
        armed_by[ch][other] = !shadow_cfg_i[ch].enable
            || (shadow_cfg_i[ch].arm_source == ARM_PARTNER
                && shadow_cfg_i[ch].partner == CH_W'(other));
      end
    end
  end

  always_comb begin
    pairing_bad = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      paired_active[ch] = is_paired(active_cfg_i[ch].mode, active_cfg_i[ch].arm_source);
      paired_shadow[ch] = is_paired(shadow_cfg_i[ch].mode, shadow_cfg_i[ch].arm_source);
      if (mask_i[ch] && shadow_cfg_i[ch].enable && (shadow_cfg_i[ch].arm_source == ARM_PARTNER)
          && !own_schedule[shadow_cfg_i[ch].partner]) begin
        pairing_bad = 1'b1;
      end
      // A channel that triggers its own arms cannot also be re-armed by a partner's sequencer, and
      // gates counted on a partner's ticks must last the 10 us that kt_fin's budget assumes.
      if (mask_i[ch] && shadow_cfg_i[ch].enable
          && (shadow_cfg_i[ch].mode == MODE_TI || shadow_cfg_i[ch].mode == MODE_RATIO)
          && self_triggered[shadow_cfg_i[ch].partner]) begin
        pairing_bad = 1'b1;
      end
      // B of a time interval or ratio pair must capture on A's ticks, so it cannot be A itself and
      // an enabled B must be armed from A.
      if (mask_i[ch] && shadow_cfg_i[ch].enable
          && (shadow_cfg_i[ch].mode == MODE_TI || shadow_cfg_i[ch].mode == MODE_RATIO)
          && ((shadow_cfg_i[ch].partner == CH_W'(ch)) || !armed_by[shadow_cfg_i[ch].partner][ch]))
          begin
        pairing_bad = 1'b1;
      end
      // A ratio job waits for B's gate of the same index, which a disabled B never closes.
      if (mask_i[ch] && shadow_cfg_i[ch].enable && shadow_cfg_i[ch].mode == MODE_RATIO
          && !shadow_cfg_i[shadow_cfg_i[ch].partner].enable) begin
        pairing_bad = 1'b1;
      end
      if (mask_i[ch] && shadow_cfg_i[ch].enable && shadow_cfg_i[ch].mode == MODE_TOTAL
          && shadow_cfg_i[ch].arm_source == ARM_PARTNER
          && shadow_cfg_i[shadow_cfg_i[ch].partner].sample < SAMPLE_W'(GATE_SPAN_MIN)) begin
        pairing_bad = 1'b1;
      end
      if (paired_active[ch] && (mask_i[ch] != mask_i[active_cfg_i[ch].partner])) begin
        pairing_bad = 1'b1;
      end
      if (paired_shadow[ch] && (mask_i[ch] != mask_i[shadow_cfg_i[ch].partner])) begin
        pairing_bad = 1'b1;
      end
    end
  end

  // Channels that the commit moves to another partner
  // Until its join such a channel is armed under its active settings on the schedules of the
  // channels linked to it by pairings, in either copy. Only pulse width makes more than one
  // record per tick there, so a streaming pulse width channel is held against the smallest own S
  // among them. The shadow halves are registered, because the shadows hold still from the setup
  // phase on. The active halves stay combinational, because a switch can load an active copy in
  // the cycle before the completing one.
  localparam int unsigned RECORDS_PULSE = 3;
  localparam logic [SAMPLE_W-1:0] PULSE_FLOOR = SAMPLE_W'(RECORDS_PULSE * STREAM_SLOT);

  if (NUM_CH > 5) begin : g_closure_check
    $error("kt_regs_commit: two squarings of the pairing links cover paths among five channels");
  end

  // shadow halves, one stage
  logic [NUM_CH-1:0][NUM_CH-1:0] shadow_link_d;
  logic [NUM_CH-1:0][NUM_CH-1:0] shadow_link_q;
  logic [NUM_CH-1:0][NUM_CH-1:0] shadow_follow_d;
  logic [NUM_CH-1:0][NUM_CH-1:0] shadow_follow_q;
  logic [NUM_CH-1:0]             shadow_below_d;
  logic [NUM_CH-1:0]             shadow_below_q;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int other = 0; other < NUM_CH; other++) begin
        shadow_link_d[ch][other] = paired_shadow[ch] && shadow_cfg_i[ch].partner == CH_W'(other);
        shadow_follow_d[ch][other] = shadow_cfg_i[ch].enable
            && shadow_cfg_i[ch].arm_source == ARM_PARTNER
            && shadow_cfg_i[ch].partner == CH_W'(other);
      end
      shadow_below_d[ch] = own_schedule[ch] && shadow_cfg_i[ch].sample < PULSE_FLOOR;
    end
  end

  always_ff @(posedge clk_i) begin
    shadow_link_q   <= shadow_link_d;
    shadow_follow_q <= shadow_follow_d;
    shadow_below_q  <= shadow_below_d;
  end

  // active halves and the links of both copies
  logic [NUM_CH-1:0][NUM_CH-1:0] active_link;
  logic [NUM_CH-1:0]             schedule_below;
  logic [NUM_CH-1:0][NUM_CH-1:0] adjacent;
  logic [NUM_CH-1:0][NUM_CH-1:0] near;
  logic [NUM_CH-1:0][NUM_CH-1:0] linked;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int other = 0; other < NUM_CH; other++) begin
        active_link[ch][other] = paired_active[ch] && active_cfg_i[ch].partner == CH_W'(other);
      end
      schedule_below[ch] = shadow_below_q[ch]
          || (active_cfg_i[ch].enable && active_cfg_i[ch].arm_source == ARM_OWN
              && active_cfg_i[ch].sample < PULSE_FLOOR);
    end
    // A link joins both ends whichever names the other, so the matrix is symmetric and a
    // column equals its row.
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int other = 0; other < NUM_CH; other++) begin
        adjacent[ch][other] = (ch == other) || active_link[ch][other] || active_link[other][ch]
            || shadow_link_q[ch][other] || shadow_link_q[other][ch];
      end
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int other = 0; other < NUM_CH; other++) begin
        near[ch][other] = (adjacent[ch] & adjacent[other]) != '0;
      end
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int other = 0; other < NUM_CH; other++) begin
        linked[ch][other] = (near[ch] & near[other]) != '0;
      end
    end
  end

  // streaming pulse width against the linked schedules
  logic [NUM_CH-1:0] moved;
  logic              moved_stream_bad;

  always_comb begin
    moved_stream_bad = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      moved[ch] = active_cfg_i[ch].enable && active_cfg_i[ch].arm_source == ARM_PARTNER
          && (shadow_follow_q[ch] != '0) && !shadow_follow_q[ch][active_cfg_i[ch].partner];
      if (mask_i[ch] && moved[ch] && active_cfg_i[ch].mode == MODE_PULSE
          && active_cfg_i[ch].stream && ((linked[ch] & schedule_below) != '0)) begin
        moved_stream_bad = 1'b1;
      end
    end
  end

  // pending table, one entry per commit: its channels and those still waiting for a marker
  logic [NUM_CH-1:0][NUM_CH-1:0] entry_mask_q;
  logic [NUM_CH-1:0][NUM_CH-1:0] entry_mask_d;
  logic [NUM_CH-1:0][NUM_CH-1:0] entry_left_q;
  logic [NUM_CH-1:0][NUM_CH-1:0] entry_left_d;
  logic [NUM_CH-1:0]             entry_done;
  logic [NUM_CH-1:0]             entry_take;
  logic [NUM_CH-1:0]             pending;

  always_comb begin
    pending = '0;
    for (int entry = 0; entry < NUM_CH; entry++) begin
      pending |= entry_mask_q[entry];
    end
  end

  // live rules
  logic [RESERVE_W-1:0] reserved_q;
  logic [    SUM_W-1:0] request;
  logic [   NUM_CH-1:0] running;
  logic                 ftb_bad;
  logic                 room_bad;
  logic [   NUM_CH-1:0] gate_out_q;

  always_comb begin
    request = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      request += mask_i[ch] ? SUM_W'(FIN_RESERVE_PER_CH) : '0;
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_running
    assign running[ch] = active_cfg_i[ch].enable;
  end

  assign ftb_bad = globals_i && (global_shadow_i.ftb != active_ftb_i)
                && ((running & ~mask_i) != '0);
  // A reservation is held until its job's result leaves kt_fin, hundreds of cycles after the
  // marker for a regression gate. Each queue entry is counted once, as an unreserved entry in
  // use or as a reservation. The reservations are capped at RESERVE_LIMIT, because ordinary jobs
  // may take the other 24 entries when every channel's closes bunch. A channel is not committed
  // again until the gate reservation of its last commit is back, so stops on one channel cannot
  // add jobs faster than the units finish them and push the ordinary jobs past their 24.
  assign room_bad = (SUM_W'(fin_unreserved_i) + SUM_W'(reserved_q) + request
                     > SUM_W'(FIN_QUEUE_DEPTH))
                 || (SUM_W'(reserved_q) + request > SUM_W'(RESERVE_LIMIT))
                 || ((mask_i & gate_out_q) != '0);

  // first failing rule
  kt_commit_err_e verdict;

  always_comb begin
    if (mask_i == '0 && !globals_i) begin
      verdict = COMMIT_ERR_EMPTY;
    end else if ((mask_i & pending) != '0) begin
      verdict = COMMIT_ERR_OVERLAP;
    end else if ((mask_i & mode_bad) != '0) begin
      verdict = COMMIT_ERR_MODE;
    end else if (((mask_i & range_bad) != '0) || (globals_i && global_bad_q)) begin
      verdict = COMMIT_ERR_RANGE;
    end else if ((mask_i & span_bad) != '0) begin
      verdict = COMMIT_ERR_SPAN;
    end else if (((mask_i & stream_bad) != '0) || moved_stream_bad) begin
      verdict = COMMIT_ERR_STREAM;
    end else if (pairing_bad) begin
      verdict = COMMIT_ERR_PAIRING;
    end else if (ftb_bad) begin
      verdict = COMMIT_ERR_FTB;
    end else if (room_bad) begin
      verdict = COMMIT_ERR_ROOM;
    end else begin
      verdict = COMMIT_OK;
    end
  end

  assign accept_o = ready_o && (verdict == COMMIT_OK);

  logic unused_settings;
  assign unused_settings = ^{global_shadow_i.cal_ctrl, global_shadow_i.cal_interval,
                             global_shadow_i.cal_timeout, global_shadow_i.cal_maxbin,
                             global_shadow_i.stream_wm, global_shadow_i.result_wm,
                             global_shadow_i.dma_ctrl};

  // entry updates
  always_comb begin
    entry_take = '0;
    for (int entry = NUM_CH - 1; entry >= 0; entry--) begin
      if (entry_mask_q[entry] == '0) begin
        entry_take        = '0;
        entry_take[entry] = accept_o && (mask_i != '0);
      end
    end
    for (int entry = 0; entry < NUM_CH; entry++) begin
      entry_done[entry] = (entry_left_q[entry] != '0) && ((entry_left_q[entry] & ~marker_i) == '0);
      entry_left_d[entry] = entry_left_q[entry] & ~marker_i;
      entry_mask_d[entry] = entry_done[entry] ? '0 : entry_mask_q[entry];
      if (entry_take[entry]) begin
        entry_left_d[entry] = mask_i;
        entry_mask_d[entry] = mask_i;
      end
    end
  end

  assign done_o = (entry_done != '0) || (accept_o && (mask_i == '0));

  // reservations for kt_fin jobs
  logic [    SUM_W-1:0] released;
  logic [    SUM_W-1:0] reserved_sum;
  logic [RESERVE_W-1:0] reserved_d;

  always_comb begin
    released = SUM_W'(fin_reserved_retire_i);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      released += SUM_W'(seq_release_i[ch]) + SUM_W'(stats_release_i[ch]);
    end
    reserved_sum = SUM_W'(reserved_q) + (accept_o ? request : '0);
    // Clamp rather than wrap, so a stray release cannot lock out every later commit.
    reserved_d   = (reserved_sum > released) ? RESERVE_W'(reserved_sum - released) : '0;
  end

  // gate reservation of each channel's last commit
  logic [NUM_CH-1:0] gate_back;
  logic [NUM_CH-1:0] gate_out_d;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      gate_back[ch] = seq_release_i[ch]
          || (fin_reserved_retire_i && fin_retire_channel_i == CH_W'(ch));
      gate_out_d[ch] = (accept_o && mask_i[ch]) || (gate_out_q[ch] && !gate_back[ch]);
    end
  end

  // state
  logic           [EPOCH_W-1:0] epoch_q;
  logic           [EPOCH_W-1:0] epoch_next;
  logic                         epoch_low_ones_q;
  kt_commit_err_e               error_q;
  logic                         commit_valid_q;
  kt_commit_t                   commit_q;

  // The increment is split at the half word, and the carry between the halves is registered
  // one cycle ahead, so no carry ripples through all 32 bits. That holds because an accepting
  // COMMIT write has waited four cycles, and epoch_q cannot change meanwhile.
  assign epoch_next = {
    epoch_q[EPOCH_W-1:EPOCH_HALF_W] + (EPOCH_W - EPOCH_HALF_W)'(epoch_low_ones_q),
    epoch_q[EPOCH_HALF_W-1:0] + 1'b1
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q           <= '0;
      ready_q          <= 1'b0;
      entry_mask_q     <= '0;
      entry_left_q     <= '0;
      reserved_q       <= '0;
      gate_out_q       <= '0;
      epoch_q          <= '0;
      epoch_low_ones_q <= 1'b0;
      error_q          <= COMMIT_OK;
      commit_valid_q   <= 1'b0;
      commit_q         <= '0;
    end else begin
      wait_q           <= wait_d;
      ready_q          <= access_i && !ready_o && (wait_q == WAIT_W'(COMMIT_WAIT - 1));
      entry_mask_q     <= entry_mask_d;
      entry_left_q     <= entry_left_d;
      reserved_q       <= reserved_d;
      gate_out_q       <= gate_out_d;
      commit_valid_q   <= accept_o;
      epoch_low_ones_q <= &epoch_q[EPOCH_HALF_W-1:0];
      if (ready_o && !accept_o) begin
        error_q <= verdict;
      end
      if (accept_o) begin
        epoch_q  <= epoch_next;
        commit_q <= '{mask: mask_i, globals: globals_i, epoch: epoch_next};
      end
    end
  end

  assign pending_o      = pending;
  assign epoch_o        = epoch_q;
  assign error_o        = error_q;
  assign reserved_o     = reserved_q;
  assign commit_valid_o = commit_valid_q;
  assign commit_o       = commit_q;

`ifndef SYNTHESIS
  // a marker belongs to a channel of a pending commit that has not had its marker yet
  logic [NUM_CH-1:0] waiting;

  always_comb begin
    waiting = '0;
    for (int entry = 0; entry < NUM_CH; entry++) begin
      waiting |= entry_left_q[entry];
    end
  end
`endif

  // COMMIT access
  `KT_ASSERT(mask_held, access_i && !ready_o |=> access_i && $stable(mask_i) && $stable(globals_i))
  `KT_ASSERT(ready_in_access, ready_o |-> access_i && $past(access_i, COMMIT_WAIT))
  `KT_ASSERT(shadow_still_from_setup, access_i && !$past(access_i) |-> $stable(shadow_cfg_i))
  `KT_ASSERT(entry_found, accept_o && mask_i != '0 |-> entry_take != '0)

  // the registered shadow halves of the moved-channel rules
  `KT_ASSERT(shadow_halves_current, access_i |-> shadow_link_q == shadow_link_d
             && shadow_follow_q == shadow_follow_d && shadow_below_q == shadow_below_d)

  // reservations
  `KT_ASSERT(reserve_underflow, reserved_sum >= released)
  `KT_ASSERT(reserve_limit, reserved_q <= RESERVE_W'(RESERVE_LIMIT))
  `KT_ASSERT(queue_room_kept, 32'(reserved_q) + 32'(fin_unreserved_i) <= FIN_QUEUE_DEPTH)
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_assert_gate
    `KT_ASSERT(gate_returned_once, gate_back[ch] |-> gate_out_q[ch])
  end

  // epoch
  // verilog_format: off
  `KT_ASSERT(epoch_step,
             epoch_q != $past(epoch_q) |-> $past(accept_o) && epoch_q == $past(epoch_q) + 1'b1)
  // verilog_format: on
  `KT_ASSERT(epoch_settled, accept_o |-> $stable(epoch_q))
  `KT_ASSERT(epoch_next_exact, accept_o |-> epoch_next == epoch_q + 1'b1)
  `KT_ASSERT(epoch_accept, accept_o |=> epoch_q == $past(epoch_q) + 1'b1)

  // pending table
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_assert_ch
    `KT_ASSERT(pending_cleared_by_marker, $fell(pending[ch]) |-> $past(marker_i != '0))
  end

  for (genvar entry = 0; entry < NUM_CH; entry++) begin : g_assert_entry
    `KT_ASSERT(left_in_mask, (entry_left_q[entry] & ~entry_mask_q[entry]) == '0)
    `KT_ASSERT(mask_has_left, (entry_mask_q[entry] != '0) == (entry_left_q[entry] != '0))
    for (genvar other = entry + 1; other < NUM_CH; other++) begin : g_other
      `KT_ASSERT(entries_disjoint, (entry_mask_q[entry] & entry_mask_q[other]) == '0)
    end
  end

  `KT_ASSERT(marker_expected, (marker_i & ~waiting) == '0)

endmodule
