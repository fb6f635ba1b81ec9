`include "kt_assert.svh"

// Time interval measurement of one channel A against its partner B.
// Each tick stamp of A starts a measurement with its threshold ts_A + HOLDOFF * 2^16, worked out
// while the stamp is registered. B's stamps are registered next to A's and compared in the same
// cycle as A's decision, so that an A stamp and a B stamp of one cycle are taken in that order. A
// B stamp at or past the threshold pairs, an earlier one re-arms B, and a pairing that follows a
// skip in B's event count is ambiguous. Intervals wait one cycle in a register, where they join
// the gate's count, minimum and maximum and go to kt_lsq.
module kt_seq_ti
  import kt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // A's record entering stage 0, and the holdoff that applies to it
  input logic                a_valid_i,
  input logic [    TS_W-1:0] a_ts_i,
  input logic [COARSE_W-1:0] a_holdoff_negated_i,

  // B's record entering stage 0
  input logic      b_valid_i,
  input kt_stamp_t b_stamp_i,
  input logic      b_active_fall_i,

  // A's decision in stage 1, as the state after A's record
  input logic               start_i,
  input logic               start_switch_i,
  input logic               keep_i,
  input logic [   TS_W-1:0] start_ts_i,
  input logic [EPOCH_W-1:0] epoch_i,
  input logic               mode_ti_i,
  input logic               active_ti_i,
  input logic               gate_open_i,

  // re-arm of B
  output logic    trig_valid_o,
  output kt_tag_t trig_tag_o,

  // interval into the open gate's sums, and the gate's figures up to this cycle
  output logic                 add_o,
  output logic [  LSQ_T_W-1:0] add_t_o,
  output logic [  COUNT_W-1:0] used_o,
  output logic                 any_used_o,
  output logic [SAMPLES_W-1:0] ambiguous_o,
  output logic [     TS_W-1:0] minimum_o,
  output logic [     TS_W-1:0] maximum_o
);

  // stage 0 registers
  logic      [     TS_W-1:0] a_threshold;
  logic                      b_valid_q;
  kt_stamp_t                 b_q;
  logic      [  COUNT_W-1:0] b_previous_count_q;
  logic      [ COARSE_W-1:0] a_threshold_whole;
  logic      [   FRAC_W-1:0] a_fraction_q;
  logic      [   FRAC_W-1:0] a_fraction_late_q;
  logic                      b_entry_valid_q;
  kt_stamp_t                 b_entry_q;
  logic      [  COUNT_W-1:0] b_previous_next_q;
  logic                      step_small_entry_q;
  logic                      step_small_q;

  // measurement waiting for B
  logic                      waiting_q;
  logic                      waiting_d;
  logic      [     TS_W-1:0] waiting_ts_q;
  logic      [     TS_W-1:0] waiting_ts_d;
  logic      [     TS_W-1:0] threshold_q;
  logic      [     TS_W-1:0] threshold_d;
  logic                      waiting_now;
  logic                      waiting_switch_q;
  logic                      waiting_switch_d;

  // B's decision
  logic      [  EPOCH_W-1:0] epoch_ahead;
  logic                      epoch_same;
  logic                      epoch_newer;
  logic                      carried_over;
  logic      [     TS_W-1:0] past_threshold;
  logic      [     TS_W-1:0] past_waiting;
  logic      [     TS_W-1:0] past_started;
  logic      [     TS_W-1:0] interval_waiting;
  logic      [     TS_W-1:0] interval_started;
  logic      [     TS_W-1:0] interval;
  logic                      pair;
  logic                      early;
  logic                      skipped;
  logic                      b_stamp;
  logic                      b_lost;

  // interval waiting one cycle
  logic                      pending_q;
  logic                      pending_ambiguous_q;
  logic      [     TS_W-1:0] pending_interval_q;

  // gate figures
  logic      [  COUNT_W-1:0] used_q;
  logic      [  COUNT_W-1:0] used_plus;
  logic      [SAMPLES_W-1:0] ambiguous_plus;
  logic      [SAMPLES_W-1:0] ambiguous_q;
  logic      [     TS_W-1:0] minimum_q;
  logic      [     TS_W-1:0] maximum_q;
  logic      [     TS_W-1:0] below_minimum;
  logic      [     TS_W-1:0] above_maximum;
  logic                      use_pending;

  // stage 0
  // The holdoff only reaches the whole-cycle bits, so the sum is taken on those, as a difference
  // with the negated holdoff, which comes negated from a flop. It takes two stages, as A's and
  // B's records do.
  kt_seq_sub #(
    .WIDTH(COARSE_W)
  ) u_threshold (
    .clk_i  (clk_i),
    .valid_i(a_valid_i),
    .a_i    (a_ts_i[TS_W-1:FRAC_W]),
    .b_i    (a_holdoff_negated_i),
    .diff_o (a_threshold_whole)
  );

  always_ff @(posedge clk_i) begin
    if (a_valid_i) begin
      a_fraction_q <= a_ts_i[FRAC_W-1:0];
    end
    a_fraction_late_q <= a_fraction_q;
    if (b_valid_i) begin
      b_entry_q <= b_stamp_i;
    end
    if (b_entry_valid_q) begin
      b_q <= b_entry_q;
    end

    // B's count is the previous stamp's or one above it, compared on entry so that the decision
    // stage only reads a flag
    if (b_valid_i) begin
      step_small_entry_q <= b_stamp_i.count == b_previous_count_q
          || b_stamp_i.count == b_previous_next_q;
    end
    if (b_entry_valid_q) begin
      step_small_q <= step_small_entry_q;
    end
  end

  assign a_threshold = {a_threshold_whole, a_fraction_late_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_entry_valid_q <= 1'b0;
      b_valid_q       <= 1'b0;
    end else begin
      b_entry_valid_q <= b_valid_i;
      b_valid_q       <= b_entry_valid_q;
    end
  end

  // the measurement as A's record of this cycle leaves it
  always_comb begin
    waiting_now      = waiting_q && keep_i && mode_ti_i;
    waiting_ts_d     = waiting_ts_q;
    threshold_d      = threshold_q;
    waiting_switch_d = waiting_switch_q;
    if (start_i) begin
      waiting_now      = 1'b1;
      waiting_ts_d     = start_ts_i;
      threshold_d      = a_threshold;
      waiting_switch_d = start_switch_i;
    end
  end

  // B against it
  assign epoch_ahead = b_q.tag.epoch - epoch_i;
  assign epoch_same = epoch_ahead == '0;
  assign epoch_newer = !epoch_same && !epoch_ahead[EPOCH_W-1];
  assign skipped = b_q.tag.kind == TAG_TRIG && !step_small_q;

  // B's re-arm from before a commit that kept B's edge, sampled after A's switch stamp
  assign carried_over     = b_q.tag.kind == TAG_TRIG && !epoch_same && epoch_ahead[EPOCH_W-1]
      && waiting_now && waiting_switch_d && b_q.tag.fall_edge == b_active_fall_i;

  // Both candidates are subtracted, and A's decision only picks one, so that it does not run
  // ahead of the carry chains.
  assign past_waiting = b_q.ts - threshold_q;

  assign past_started = b_q.ts - a_threshold;

  assign interval_waiting = b_q.ts - waiting_ts_q;

  assign interval_started = b_q.ts - start_ts_i;

  assign past_threshold = start_i ? past_started : past_waiting;
  assign interval = start_i ? interval_started : interval_waiting;
  assign b_stamp = b_valid_q && b_q.kind == REC_STAMP;

  // an empty record of B loses the measurement of its own epoch
  assign b_lost = b_valid_q && b_q.kind == REC_EMPTY && epoch_same;

  always_comb begin
    pair  = 1'b0;
    early = 1'b0;
    if (b_stamp) begin
      if ((epoch_same || carried_over) && mode_ti_i) begin
        if (waiting_now && !past_threshold[TS_W-1]) begin
          pair = 1'b1;
        end else begin
          early = 1'b1;
        end
      end else if (epoch_newer && active_ti_i) begin
        early = 1'b1;
      end
    end
  end

  assign waiting_d = waiting_now && !pair && !b_lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q    <= 1'b0;
      trig_valid_o <= 1'b0;
      pending_q    <= 1'b0;
    end else begin
      waiting_q    <= waiting_d;
      trig_valid_o <= early;
      pending_q    <= pair;
    end
  end

  always_ff @(posedge clk_i) begin
    waiting_ts_q     <= waiting_ts_d;
    threshold_q      <= threshold_d;
    waiting_switch_q <= waiting_switch_d;
    if (b_stamp) begin
      b_previous_count_q <= b_q.count;
      b_previous_next_q  <= b_q.count + 1'b1;
    end
    if (early) begin
      trig_tag_o <= '{
          kind: TAG_TRIG,
          epoch: b_q.tag.epoch,
          gate: b_q.tag.gate,
          boundary: 1'b0,
          epoch_switch: 1'b0,
          stop: 1'b0,
          fall_edge: b_q.tag.fall_edge,
          stream: b_q.tag.stream
      };
    end
    if (pair) begin
      pending_ambiguous_q <= skipped;
      pending_interval_q  <= interval;
    end
  end

  // the gate's figures with the waiting interval in them
  assign use_pending   = pending_q && !pending_ambiguous_q;
  assign below_minimum = pending_interval_q - minimum_q;

  assign above_maximum = maximum_q - pending_interval_q;

  assign any_used_o    = used_q != '0 || use_pending;

  always_comb begin
    used_o      = used_q;
    ambiguous_o = ambiguous_q;
    minimum_o   = minimum_q;
    maximum_o   = maximum_q;
    if (use_pending) begin
      used_o = used_plus;
      if (used_q == '0 || below_minimum[TS_W-1]) begin
        minimum_o = pending_interval_q;
      end
      if (used_q == '0 || above_maximum[TS_W-1]) begin
        maximum_o = pending_interval_q;
      end
    end else if (pending_q) begin
      ambiguous_o = ambiguous_plus;
    end
  end

  // A gate opening in this cycle starts from nothing, because an interval that waits here
  // belongs to the gate that closes in the same cycle.
  kt_seq_count #(
    .WIDTH(COUNT_W)
  ) u_used (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .restart_i(gate_open_i),
    .step_i   (use_pending),
    .value_o  (used_q),
    .next_o   (used_plus)
  );

  kt_seq_count #(
    .WIDTH(SAMPLES_W)
  ) u_ambiguous (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .restart_i(gate_open_i),
    .step_i   (pending_q && !use_pending),
    .value_o  (ambiguous_q),
    .next_o   (ambiguous_plus)
  );

  always_ff @(posedge clk_i) begin
    if (gate_open_i) begin
      minimum_q <= '0;
      maximum_q <= '0;
    end else begin
      minimum_q <= minimum_o;
      maximum_q <= maximum_o;
    end
  end

  assign add_o   = use_pending;
  assign add_t_o = pending_interval_q[LSQ_T_W-1:0];

  logic unused_stamp;
  assign unused_stamp = ^{b_q.flags, b_q.tag.boundary, b_q.tag.epoch_switch, b_q.tag.stop};

  `KT_ASSERT(b_is_record, b_valid_q |-> b_q.kind inside {REC_STAMP, REC_EMPTY})
  `KT_ASSERT_NEVER(pair_and_early, pair && early)
  `KT_ASSERT(interval_not_negative, pair |-> !interval[TS_W-1])
  `KT_ASSERT(used_no_overflow, use_pending |-> used_q != '1)

endmodule
