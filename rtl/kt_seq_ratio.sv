`include "kt_assert.svh"

// Ratio gates of one channel A waiting for the partner's gate of the same epoch and index.
// We keep the closed gates and the latest position of one partner channel: the waiting gate's
// partner, or else the partner of the loaded ratio settings, and drop them when that channel
// changes. A closed gate of A waits in a holding register until a partner gate matches it, or
// until it leaves without one because the partner's position has passed it or A closes its next
// gate. A partner can follow A's next schedule under its old epoch with the gate indices from 0
// again, and the tick numbers of A's schedule in its records tell such a gate from A's gate of
// the same index. Gates of other modes pass through the same register only when a ratio gate is
// still ahead of them, so jobs leave in order.
module kt_seq_ratio
  import kt_pkg::*;
#(
  parameter int unsigned CHANNEL = 0
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic          [ NUM_CH-1:0] close_valid_i,
  input  kt_seq_close_t [ NUM_CH-1:0] close_i,
  input  logic                        gate_close_i,
  input  logic                        new_valid_i,
  input  logic                        new_wait_i,
  input  kt_fin_job_t                 new_job_i,
  input  logic                        new_ticked_i,
  input  logic          [ TICK_W-1:0] new_tick_i,
  input  logic                        several_i,
  input  logic          [   CH_W-1:0] partner_i,
  input  logic                        next_ratio_i,
  input  logic          [   CH_W-1:0] next_partner_i,
  output logic                        job_valid_o,
  output kt_fin_job_t                 job_o,
  output logic                        held_valid_o,
  output logic          [EPOCH_W-1:0] held_epoch_o
);

  // closed gate of this channel waiting for the partner's, or ready to leave, with the tick of
  // the record that closed it when that is a tick of this channel's schedule
  typedef struct packed {
    logic              wait_partner;
    logic [CH_W-1:0]   partner;
    logic              several;
    logic              ticked;
    logic [TICK_W-1:0] tick;
    kt_fin_job_t       job;
  } held_t;

  // a tick that a record of the partner carried, and whether it is one of this channel's schedule
  typedef struct packed {
    logic              known;
    logic              ours;
    logic [TICK_W-1:0] tick;
  } tick_note_t;

  // latest position of the partner: every partner gate before it has been offered
  typedef struct packed {
    logic [EPOCH_W-1:0]    epoch;
    logic [GATE_IDX_W-1:0] gate;
  } position_t;

  // Two partner gates are kept. A third stays for one cycle, so that a gate of A that closes in
  // the cycle it arrives is compared with the oldest before that is dropped.
  localparam int unsigned PARTNER_SLOTS = 3;

  // cycles a waiting gate can take to leave once the partner has passed it
  localparam int unsigned PASSED_CYCLES = PARTNER_SLOTS + 1;
  localparam int unsigned PASSED_W = $clog2(PASSED_CYCLES + 1);

  logic                              held_valid_q;
  held_t                             held_q;
  logic                              held_valid_d;
  held_t                             held_d;
  logic                              held_load;
  kt_seq_close_t [PARTNER_SLOTS-1:0] slot_q;
  logic          [PARTNER_SLOTS-1:0] slot_valid_q;
  kt_seq_close_t [PARTNER_SLOTS-1:0] slot_d;
  logic          [PARTNER_SLOTS-1:0] slot_valid_d;
  logic          [PARTNER_SLOTS-1:0] slot_valid_shifted;
  kt_seq_close_t [PARTNER_SLOTS-1:0] slot_shifted;
  tick_note_t    [PARTNER_SLOTS-1:0] slot_opening_q;
  tick_note_t    [PARTNER_SLOTS-1:0] slot_opening_d;
  tick_note_t    [PARTNER_SLOTS-1:0] slot_opening_shifted;
  logic          [PARTNER_SLOTS-1:0] slot_pairs_q;
  logic          [PARTNER_SLOTS-1:0] slot_pairs_d;
  logic          [PARTNER_SLOTS-1:0] slot_pairs_shifted;
  logic          [PARTNER_SLOTS-1:0] slot_pairs_now;
  logic          [PARTNER_SLOTS-1:0] slot_before_new;
  logic                              source_valid_q;
  logic          [         CH_W-1:0] source_q;
  logic                              position_valid_q;
  position_t                         position_q;
  logic                              position_valid_d;
  position_t                         position_d;
  logic                              position_left_q;
  logic                              position_left_d;
  logic                              position_token_q;
  logic                              position_token_d;
  logic                              position_ours_q;
  logic                              position_ours_d;
  tick_note_t                        opening_q;
  tick_note_t                        opening_d;
  tick_note_t                        opening_push;
  logic                              opening_before_new;
  logic                              opening_before_held;
  logic                              push_pairs;
  tick_note_t                        latest_q;
  tick_note_t                        latest_d;
  tick_note_t                        offered_note;
  logic                              offered_plain;
  logic                              latest_past_q;
  logic                              latest_past_d;
  logic                              latest_stale_q;
  logic          [       NUM_CH-1:0] same_epoch_by_channel;
  logic          [       NUM_CH-1:0] back_by_channel;
  logic          [       NUM_CH-1:0] stray_by_channel;
  logic                              position_back;
  logic                              position_same_epoch;
  logic                              stray;
  logic                              entering_wait;
  logic                              held_stays;
  logic                              source_valid;
  logic          [         CH_W-1:0] source;
  logic                              source_kept;
  kt_seq_close_t                     offered;
  logic                              offered_valid;
  logic                              slot_push;
  logic                              slot_pop;
  logic                              slot_drop;
  logic                              slot_shift;
  logic                              slot_placed;
  kt_seq_close_t                     head;
  logic                              head_valid;
  logic          [      EPOCH_W-1:0] epoch_ahead;
  logic          [   GATE_IDX_W-1:0] gate_ahead;
  logic          [      EPOCH_W-1:0] position_epoch_ahead;
  logic          [   GATE_IDX_W-1:0] position_gate_ahead;
  logic                              head_match;
  logic                              head_older;
  logic                              head_newer;
  logic                              position_past;
  logic                              held_waiting;
  logic                              held_alone;
  logic                              held_leaves;
  logic                              held_forced;
  kt_fin_job_t                       held_out;
  kt_ratio_ops_t                     ratio_ops;

  // a before b by the sign of the wrapped difference
  function automatic logic tick_before(logic [TICK_W-1:0] a, logic [TICK_W-1:0] b);
    logic [TICK_W-1:0] difference;
    difference = a - b;
    return difference[TICK_W-1];
  endfunction

  // A partner gate pairs with a waiting gate only when its span began before the waiting gate's
  // closing tick on this channel's schedule. When either tick is unknown it pairs by its index.
  function automatic logic pairs_with(logic known, logic ours, logic ticked, logic earlier);
    return !ticked || !known || (ours && earlier);
  endfunction

  // partner channel kept
  // It is taken after this cycle's record of A, so that a gate of A and one of B in the same
  // cycle are taken in that order.
  assign held_waiting  = held_valid_q && held_q.wait_partner;
  assign entering_wait = new_valid_i && new_wait_i;
  assign held_stays    = held_waiting && !held_leaves;
  assign source_valid  = entering_wait || held_stays || next_ratio_i;
  assign source        = entering_wait ? partner_i : held_stays ? held_q.partner : next_partner_i;
  assign source_kept   = source_valid && source_valid_q && source == source_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_valid_q <= 1'b0;
      source_q       <= '0;
    end else begin
      source_valid_q <= source_valid;
      source_q       <= source;
    end
  end

  // partner gates, oldest first
  assign offered       = close_i[source];
  assign offered_valid = source_valid && close_valid_i[source];
  assign slot_push     = offered_valid && !offered.none && !stray;
  assign head          = slot_q[0];
  assign head_valid    = slot_valid_q[0];

  // the third gate's oldest goes once the waiting gate has been compared with it
  assign slot_drop     = slot_valid_q[PARTNER_SLOTS-1] && !slot_pop;
  assign slot_shift    = slot_pop || slot_drop;

  // Each kept gate carries a bit that says whether it may pair with the gate that waits in the
  // next cycle. Its tick compares are made from registers a cycle ahead, against the closing tick
  // of a gate that enters the holding register or of the one that stays there.
  for (genvar slot = 0; slot < PARTNER_SLOTS; slot++) begin : g_slot_before
    assign slot_before_new[slot] = tick_before(slot_opening_q[slot].tick, new_tick_i);
    assign slot_pairs_now[slot] = held_load ? pairs_with(
        slot_opening_q[slot].known, slot_opening_q[slot].ours, new_ticked_i, slot_before_new[slot]
    ) : slot_pairs_q[slot];
  end

  assign opening_before_new  = tick_before(opening_q.tick, new_tick_i);
  assign opening_before_held = tick_before(opening_q.tick, held_q.tick);
  assign opening_push        = source_kept ? opening_q : '0;
  assign push_pairs = !source_kept || (held_load
      ? pairs_with(opening_q.known, opening_q.ours, new_ticked_i, opening_before_new)
      : pairs_with(opening_q.known, opening_q.ours, held_q.ticked, opening_before_held));

  always_comb begin
    slot_valid_shifted   = slot_valid_q;
    slot_shifted         = slot_q;
    slot_opening_shifted = slot_opening_q;
    slot_pairs_shifted   = slot_pairs_now;
    if (slot_shift) begin
      slot_valid_shifted = {1'b0, slot_valid_q[PARTNER_SLOTS-1:1]};
      for (int slot = 0; slot < PARTNER_SLOTS - 1; slot++) begin
        slot_shifted[slot]         = slot_q[slot+1];
        slot_opening_shifted[slot] = slot_opening_q[slot+1];
        slot_pairs_shifted[slot]   = slot_pairs_now[slot+1];
      end
    end
    if (!source_kept) begin
      slot_valid_shifted = '0;
    end

    slot_valid_d   = slot_valid_shifted;
    slot_d         = slot_shifted;
    slot_opening_d = slot_opening_shifted;
    slot_pairs_d   = slot_pairs_shifted;
    slot_placed    = 1'b0;
    for (int slot = 0; slot < PARTNER_SLOTS; slot++) begin
      if (slot_push && !slot_placed && !slot_valid_shifted[slot]) begin
        slot_valid_d[slot]   = 1'b1;
        slot_d[slot]         = offered;
        slot_opening_d[slot] = opening_push;
        slot_pairs_d[slot]   = push_pairs;
        slot_placed          = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
    end
  end

  // Data registers are reset too, so that bits that only ever load constants, and copies that
  // synthesis merges, start alike in the design and its netlist.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q         <= '0;
      slot_opening_q <= '0;
      slot_pairs_q   <= '0;
    end else begin
      slot_q         <= slot_d;
      slot_opening_q <= slot_opening_d;
      slot_pairs_q   <= slot_pairs_d;
    end
  end

  // partner position
  // Besides the epoch and gate index of B's latest record we note two ticks of A's schedule: that
  // of B's latest boundary or switch record, where the span of B's open gate began, and that of
  // B's latest record that is no switch. B has left A's schedule within an epoch in which it
  // followed A after a record of another channel's schedule, or after a boundary record that is
  // no switch and does not step the gate index past the position, which comes from A's new
  // schedule. Every later gate of that epoch covers a span of another schedule, so none is kept.
  // A start token is a switch without a boundary, and the first tick after it opens gate 0 again.
  // The compares run on every channel's close ahead of the partner select, which comes late.
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_compare
    logic [GATE_IDX_W-1:0] step;

    assign step = close_i[ch].position_gate - position_q.gate;
    assign same_epoch_by_channel[ch] = close_i[ch].position_epoch == position_q.epoch;
    assign back_by_channel[ch] = close_i[ch].position_boundary && !close_i[ch].position_switch
        && (step == '0 || step[GATE_IDX_W-1]);
    assign stray_by_channel[ch] = close_i[ch].epoch == position_q.epoch;
  end

  assign position_same_epoch = source_kept && position_valid_q && same_epoch_by_channel[source];
  assign position_back = offered.located && position_same_epoch && !position_token_q
      && back_by_channel[source];
  assign stray = source_kept && position_valid_q && position_left_q && stray_by_channel[source];

  assign offered_note = '{
          known: offered.position_ticked,
          ours: offered.position_ticked && offered.position_tick_channel == CH_W'(CHANNEL),
          tick: offered.position_tick
      };
  assign offered_plain = !offered.position_switch;

  always_comb begin
    position_valid_d = position_valid_q && source_kept;
    position_d       = position_q;
    position_left_d  = position_left_q && source_kept;
    position_token_d = position_token_q;
    position_ours_d  = position_ours_q && source_kept;
    opening_d        = source_kept ? opening_q : '0;
    latest_d         = source_kept ? latest_q : '0;
    if (offered_valid && offered.located) begin
      position_valid_d = 1'b1;
      position_d       = '{epoch: offered.position_epoch, gate: offered.position_gate};
      position_left_d  = position_back
          || (offered_plain && !offered_note.ours && position_ours_q && position_same_epoch)
          || (position_left_q && position_same_epoch);
      position_token_d = offered.position_switch && !offered.position_boundary;
      position_ours_d  = offered_note.ours || (position_ours_q && position_same_epoch);
      if (offered.position_boundary || offered.position_switch) begin
        opening_d = offered_note;
      end
      latest_d = offered_plain ? offered_note : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_valid_q <= 1'b0;
      position_q       <= '0;
      position_left_q  <= 1'b0;
      position_token_q <= 1'b0;
      position_ours_q  <= 1'b0;
      opening_q        <= '0;
      latest_q         <= '0;
    end else begin
      position_valid_q <= position_valid_d;
      position_q       <= position_d;
      position_left_q  <= position_left_d;
      position_token_q <= position_token_d;
      position_ours_q  <= position_ours_d;
      opening_q        <= opening_d;
      latest_q         <= latest_d;
    end
  end

  // B's latest tick against the waiting gate's closing tick, registered. The result is not used
  // in the cycle after either of them changed, which delays a leave by one cycle at most.
  assign latest_past_d = latest_q.known && latest_q.ours && held_q.ticked
      && !tick_before(latest_q.tick, held_q.tick);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_past_q  <= 1'b0;
      latest_stale_q <= 1'b1;
    end else begin
      latest_past_q  <= latest_past_d;
      latest_stale_q <= held_load || offered_valid || !source_kept;
    end
  end

  // partner gate and position against the waiting gate, by the sign of the wrapped differences
  assign epoch_ahead          = head.epoch - held_q.job.meta.epoch;
  assign gate_ahead           = head.gate - held_q.job.meta.gate;
  assign position_epoch_ahead = position_q.epoch - held_q.job.meta.epoch;
  assign position_gate_ahead  = position_q.gate - held_q.job.meta.gate;

  always_comb begin
    head_match = 1'b0;
    head_older = 1'b0;
    head_newer = 1'b0;
    if (held_waiting && head_valid) begin
      if (epoch_ahead == '0) begin
        if (gate_ahead == '0) begin
          head_match = slot_pairs_q[0];
          head_newer = !slot_pairs_q[0];
        end else if (gate_ahead[GATE_IDX_W-1]) begin
          head_older = 1'b1;
        end else begin
          head_newer = 1'b1;
        end
      end else if (epoch_ahead[EPOCH_W-1]) begin
        head_older = 1'b1;
      end else begin
        head_newer = 1'b1;
      end
    end
  end

  always_comb begin
    position_past = 1'b0;
    if (position_valid_q) begin
      if (position_epoch_ahead == '0) begin
        position_past = position_left_q || (latest_past_q && !latest_stale_q)
            || (position_gate_ahead != '0 && !position_gate_ahead[GATE_IDX_W-1]);
      end else begin
        position_past = !position_epoch_ahead[EPOCH_W-1];
      end
    end
  end

  assign slot_pop = head_match || head_older;

  // holding register
  // With no partner gate kept, a position past the waiting gate shows that its gate never comes.
  assign held_alone = held_waiting && (head_valid ? head_newer : position_past);
  assign held_forced = held_waiting && gate_close_i && !head_match;
  assign held_leaves = held_valid_q && (!held_q.wait_partner || head_match || held_alone
                                        || held_forced);

  assign ratio_ops = '{delta_count_b: head.delta_count, delta_time_b: head.delta_time};

  // a kept gate's own position went into the position register when it came
  logic unused_head;
  assign unused_head = ^{
      head.none,
      head.located,
      head.position_epoch,
      head.position_gate,
      head.position_boundary,
      head.position_switch,
      head.position_ticked,
      head.position_tick,
      head.position_tick_channel
  };

  always_comb begin
    held_out = held_q.job;
    if (held_q.wait_partner) begin
      if (head_match) begin
        held_out.meta.flags = held_q.job.meta.flags | head.flags;
        if (held_q.several && head.several) begin
          held_out.operands = OPERAND_W'(ratio_ops);
        end else begin
          held_out.meta.kind          = JOB_PASS;
          held_out.meta.flags.no_data = 1'b1;
        end
      end else begin
        held_out.meta.kind            = JOB_PASS;
        held_out.meta.flags.no_data   = 1'b1;
        held_out.meta.flags.no_signal = 1'b1;
      end
      if (held_out.meta.kind == JOB_PASS) begin
        held_out.meta.delta_count = '0;
        held_out.meta.delta_time  = '0;
      end
    end
  end

  assign held_load = new_valid_i && (new_wait_i || held_valid_q);

  always_comb begin
    held_valid_d = held_valid_q && !held_leaves;
    held_d       = held_q;
    job_valid_o  = 1'b0;
    job_o        = new_job_i;

    if (held_leaves) begin
      job_valid_o = 1'b1;
      job_o       = held_out;
    end else if (new_valid_i && !new_wait_i && !held_valid_q) begin
      job_valid_o = 1'b1;
    end

    if (held_load) begin
      held_valid_d = 1'b1;
      held_d = '{
          wait_partner: new_wait_i,
          partner: partner_i,
          several: several_i,
          ticked: new_ticked_i,
          tick: new_tick_i,
          job: new_job_i
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= held_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  assign held_valid_o = held_valid_q;
  assign held_epoch_o = held_q.job.meta.epoch;

  `KT_ASSERT(held_not_lost, (held_valid_q && new_valid_i) |-> held_leaves)
  `KT_ASSERT(slots_in_order,
             (!slot_valid_q[2] || slot_valid_q[1]) && (!slot_valid_q[1] || slot_valid_q[0]))
  `KT_ASSERT(push_placed, slot_push |-> slot_placed)

  // the list and the position are those of the waiting gate's partner
  `KT_ASSERT(held_partner_kept, held_waiting |-> source_valid_q && source_q == held_q.partner)

  `KT_ASSERT(third_slot_one_cycle, slot_valid_q[PARTNER_SLOTS-1] |-> slot_shift)

  // a waiting gate never pairs with a partner gate whose span began at or after its closing tick
  `KT_ASSERT(pairs_before_close,
             (head_match && held_q.ticked && slot_opening_q[0].known)
             |-> slot_opening_q[0].ours && tick_before(slot_opening_q[0].tick, held_q.tick))

  // the pairing bits made a cycle ahead hold for the gate that waits
  for (genvar slot = 0; slot < PARTNER_SLOTS; slot++) begin : g_pairs_check
    `KT_ASSERT(slot_pairs_exact,
               (held_waiting && slot_valid_q[slot]) |-> slot_pairs_q[slot] == pairs_with(
                   slot_opening_q[slot].known, slot_opening_q[slot].ours, held_q.ticked,
                   tick_before(slot_opening_q[slot].tick, held_q.tick)))
  end

  // once the partner has left this channel's schedule, only gates kept before can match
  `KT_ASSERT(left_gate_leaves,
             (held_waiting && position_valid_q && position_left_q && !head_valid
              && position_q.epoch == held_q.job.meta.epoch) |-> held_leaves)

`ifndef SYNTHESIS
  // A waiting gate that the partner's position has passed leaves once the older kept gates have
  // been dropped, one per cycle. The partner's tick is taken here as it stands, one cycle before
  // the registered compare sees it.
  logic                passed;
  logic [PASSED_W-1:0] passed_cycles_q;

  assign passed = position_past || (position_valid_q && position_q.epoch == held_q.job.meta.epoch
      && latest_q.known && latest_q.ours && held_q.ticked
      && !tick_before(latest_q.tick, held_q.tick));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_cycles_q <= '0;
    end else if (held_waiting && passed && !held_leaves) begin
      passed_cycles_q <= passed_cycles_q + 1'b1;
    end else begin
      passed_cycles_q <= '0;
    end
  end

  `KT_ASSERT(passed_gate_leaves,
             (held_waiting && passed) |-> passed_cycles_q < PASSED_W'(PASSED_CYCLES))
`endif

endmodule
