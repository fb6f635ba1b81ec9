`include "kt_assert.svh"

// Time interval measurement of one channel A against its partner B.
// Each tick stamp of A starts a measurement with its threshold ts_A + HOLDOFF * 2^16, and B's
// records are compared in the same cycle as A's decision, so that an A and a B record of one cycle
// are taken in that order. A B stamp at or past the threshold pairs, and an early one re-arms B
// only for the tick A measures, which a count of B's tick records against A's and the tick kept
// with each re-arm tell. Intervals wait one cycle in a register, where they join the gate's
// count, minimum, maximum and flags and go to kt_lsq.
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
  input logic               a_record_i,
  input logic               a_tick_i,
  input logic               a_token_i,
  input logic               start_i,
  input logic               start_switch_i,
  input logic               start_uncal_i,
  input logic               start_clamp_i,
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
  output logic [     TS_W-1:0] maximum_o,
  output logic                 uncal_o,
  output logic                 clamp_o
);

  // tick records of B still due for A's ticks, plus one
  localparam int unsigned DUE_W = 2;
  localparam logic [DUE_W-1:0] DUE_AHEAD = 2'd0;
  localparam logic [DUE_W-1:0] DUE_NONE = 2'd1;
  localparam logic [DUE_W-1:0] DUE_ONE = 2'd2;
  localparam logic [DUE_W-1:0] DUE_TWO = 2'd3;

  // tick of an outstanding re-arm against A's current one
  localparam int unsigned AGE_W = 2;
  localparam logic [AGE_W-1:0] AGE_NEXT = 2'd0;
  localparam logic [AGE_W-1:0] AGE_CURRENT = 2'd1;
  localparam logic [AGE_W-1:0] AGE_OLDER = 2'd2;

  // B holds one arm and kt_timebase one waiting trigger, and at most two B records are between
  // a response and this decision.
  localparam int unsigned REARM_DEPTH = 4;
  localparam int unsigned REARM_COUNT_W = $clog2(REARM_DEPTH + 1);

  // stage 0 registers
  logic      [         TS_W-1:0] a_threshold;
  logic                          b_valid_q;
  kt_stamp_t                     b_q;
  logic      [      COUNT_W-1:0] b_previous_count_q;
  logic      [     COARSE_W-1:0] a_threshold_whole;
  logic      [       FRAC_W-1:0] a_fraction_q;
  logic      [       FRAC_W-1:0] a_fraction_late_q;
  logic                          b_entry_valid_q;
  kt_stamp_t                     b_entry_q;
  logic      [      COUNT_W-1:0] b_previous_next_q;
  logic      [      COUNT_W-1:0] b_next_q;
  logic                          step_small_entry_q;
  logic                          step_small_q;

  // measurement waiting for B
  logic                          waiting_q;
  logic                          waiting_d;
  logic      [         TS_W-1:0] waiting_ts_q;
  logic      [         TS_W-1:0] waiting_ts_d;
  logic      [         TS_W-1:0] threshold_q;
  logic      [         TS_W-1:0] threshold_d;
  logic                          waiting_now;
  logic                          waiting_switch_q;
  logic                          waiting_switch_d;
  logic                          waiting_uncal_q;
  logic                          waiting_uncal_d;
  logic                          waiting_clamp_q;
  logic                          waiting_clamp_d;

  // B's ticks against A's, and the ticks of the outstanding re-arms
  logic      [        DUE_W-1:0] due_q;
  logic      [        DUE_W-1:0] due_after_a;
  logic      [        DUE_W-1:0] due_d;
  logic      [        AGE_W-1:0] rearm_age_q         [REARM_DEPTH];
  logic      [        AGE_W-1:0] rearm_age_a         [REARM_DEPTH];
  logic      [        AGE_W-1:0] rearm_age_d         [REARM_DEPTH];
  logic      [REARM_COUNT_W-1:0] rearm_count_q;
  logic      [REARM_COUNT_W-1:0] rearm_count_d;
  logic      [REARM_COUNT_W-1:0] rearm_count_a;
  logic      [REARM_COUNT_W-1:0] rearm_count_popped;
  logic                          forget;
  logic                          b_tick;
  logic                          b_trig;
  logic                          b_current;
  logic                          b_ahead;
  logic                          rearm;
  logic                          rearm_allowed;
  logic                          doubt_q;
  logic                          doubt_d;
  logic                          ignored;

  // B's decision
  logic      [      EPOCH_W-1:0] epoch_ahead;
  logic                          epoch_same;
  logic                          epoch_newer;
  logic                          carried_over;
  logic      [         TS_W-1:0] past_threshold;
  logic      [         TS_W-1:0] past_waiting;
  logic      [         TS_W-1:0] past_started;
  logic      [         TS_W-1:0] interval_waiting;
  logic      [         TS_W-1:0] interval_started;
  logic      [         TS_W-1:0] interval;
  logic                          pair;
  logic                          early;
  logic                          skipped;
  logic                          b_stamp;
  logic                          b_lost;

  // interval waiting one cycle
  logic                          pending_q;
  logic                          pending_ambiguous_q;
  logic      [         TS_W-1:0] pending_interval_q;
  logic                          pending_uncal_q;
  logic                          pending_clamp_q;
  logic                          uncal_q;
  logic                          clamp_q;

  // gate figures
  logic      [      COUNT_W-1:0] used_q;
  logic      [      COUNT_W-1:0] used_plus;
  logic      [    SAMPLES_W-1:0] ambiguous_plus;
  logic      [    SAMPLES_W-1:0] ambiguous_q;
  logic      [         TS_W-1:0] minimum_q;
  logic      [         TS_W-1:0] maximum_q;
  logic      [         TS_W-1:0] below_minimum;
  logic      [         TS_W-1:0] above_maximum;
  logic                          use_pending;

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
      b_q      <= b_entry_q;
      b_next_q <= b_entry_q.count + 1'b1;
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
    waiting_uncal_d  = waiting_uncal_q;
    waiting_clamp_d  = waiting_clamp_q;
    if (start_i) begin
      waiting_now      = 1'b1;
      waiting_ts_d     = start_ts_i;
      threshold_d      = a_threshold;
      waiting_switch_d = start_switch_i;
      waiting_uncal_d  = start_uncal_i;
      waiting_clamp_d  = start_clamp_i;
    end
  end

  // B against it
  assign epoch_ahead = b_q.tag.epoch - epoch_i;
  assign epoch_same = epoch_ahead == '0;
  assign epoch_newer = !epoch_same && !epoch_ahead[EPOCH_W-1];
  assign b_tick = b_valid_q && b_q.tag.kind != TAG_TRIG;
  assign b_trig = b_valid_q && b_q.tag.kind == TAG_TRIG;

  // B's re-arm from before a commit that kept B's edge, sampled after A's switch stamp
  assign carried_over     = b_q.kind == REC_STAMP && b_q.tag.kind == TAG_TRIG && !epoch_same
      && epoch_ahead[EPOCH_W-1]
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

  // A's record of this cycle comes first: a tick record adds a due B tick record and ages the
  // re-arms, and a token or a record that leaves time interval starts the count afresh
  assign forget = a_token_i || (a_record_i && !mode_ti_i);
  assign rearm_count_a = forget ? '0 : rearm_count_q;

  always_comb begin
    due_after_a = due_q;
    if (forget) begin
      due_after_a = DUE_NONE;
    end else if (a_tick_i) begin
      due_after_a = (due_q == DUE_TWO) ? DUE_TWO : due_q + 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < REARM_DEPTH; i++) begin
      rearm_age_a[i] = rearm_age_q[i];
      if (a_tick_i && rearm_age_q[i] != AGE_OLDER) begin
        rearm_age_a[i] = rearm_age_q[i] + 1'b1;
      end
    end
  end

  // B's record against A's ticks: a tick record by the count, a TRIG record by its re-arm
  always_comb begin
    b_current = 1'b0;
    b_ahead   = 1'b0;
    if (b_tick) begin
      b_current = due_after_a == DUE_ONE;
      b_ahead   = due_after_a inside {DUE_AHEAD, DUE_NONE};
    end else if (b_trig && rearm_count_a != '0) begin
      b_current = rearm_age_a[0] == AGE_CURRENT;
      b_ahead   = rearm_age_a[0] == AGE_NEXT;
    end
  end

  // Before A's switch stamp arrives, B's newer records are counted as well. The re-arm of an
  // ahead switch stamp of B can be answered in that window, and resetting the count on it would
  // take B's next tick record for one of the current tick.
  always_comb begin
    due_d = due_after_a;
    if (b_valid_q && (mode_ti_i || epoch_newer)) begin
      if (b_tick) begin
        due_d = (due_after_a == DUE_AHEAD) ? DUE_AHEAD : due_after_a - 1'b1;
      end else if (due_after_a == DUE_TWO) begin
        due_d = DUE_ONE;
      end
    end else if (b_valid_q) begin
      due_d = DUE_NONE;
    end
  end

  // An older-epoch record of B that is not carried over is ignored. Ignored while the switch
  // measurement waits, it may have held back B's switch arm past the threshold.
  assign ignored = b_valid_q && !epoch_same && epoch_ahead[EPOCH_W-1] && !carried_over;

  always_comb begin
    doubt_d = doubt_q;
    if (ignored && waiting_now && waiting_switch_d && mode_ti_i) begin
      doubt_d = 1'b1;
    end else if (pair || early) begin
      doubt_d = 1'b0;
    end
  end

  assign skipped = (b_q.tag.kind == TAG_TRIG || b_ahead) && !step_small_q;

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

  assign rearm_allowed = b_ahead || (b_current && waiting_now);
  assign rearm         = early && rearm_allowed;

  // re-arm list: a TRIG record of B answers the oldest, and a new re-arm goes behind
  always_comb begin
    rearm_count_popped = rearm_count_a;
    for (int i = 0; i < REARM_DEPTH; i++) begin
      rearm_age_d[i] = rearm_age_a[i];
    end
    if (b_trig && rearm_count_a != '0) begin
      rearm_count_popped = rearm_count_a - 1'b1;
      for (int i = 0; i < REARM_DEPTH - 1; i++) begin
        rearm_age_d[i] = rearm_age_a[i+1];
      end
    end
    rearm_count_d = rearm_count_popped;
    if (rearm) begin
      rearm_age_d[rearm_count_popped[$clog2(REARM_DEPTH)-1:0]] = b_ahead ? AGE_NEXT : AGE_CURRENT;
      rearm_count_d                                            = rearm_count_popped + 1'b1;
    end
  end

  assign waiting_d = waiting_now && !pair && !b_lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q     <= 1'b0;
      trig_valid_o  <= 1'b0;
      pending_q     <= 1'b0;
      due_q         <= DUE_NONE;
      rearm_count_q <= '0;
      doubt_q       <= 1'b0;
    end else begin
      waiting_q     <= waiting_d;
      trig_valid_o  <= rearm;
      pending_q     <= pair;
      due_q         <= due_d;
      rearm_count_q <= rearm_count_d;
      doubt_q       <= doubt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    waiting_ts_q     <= waiting_ts_d;
    threshold_q      <= threshold_d;
    waiting_switch_q <= waiting_switch_d;
    waiting_uncal_q  <= waiting_uncal_d;
    waiting_clamp_q  <= waiting_clamp_d;
    rearm_age_q      <= rearm_age_d;
    if (b_stamp) begin
      b_previous_count_q <= b_q.count;
      b_previous_next_q  <= b_next_q;
    end
    if (rearm) begin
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
      pending_ambiguous_q <= skipped || doubt_q;
      pending_interval_q  <= interval;
      pending_uncal_q     <= waiting_uncal_d || b_q.flags.uncal;
      pending_clamp_q     <= waiting_clamp_d || b_q.flags.clamp || b_q.flags.overrange;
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
    uncal_o     = uncal_q;
    clamp_o     = clamp_q;
    if (use_pending) begin
      used_o  = used_plus;
      uncal_o = uncal_q || pending_uncal_q;
      clamp_o = clamp_q || pending_clamp_q;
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
      uncal_q   <= 1'b0;
      clamp_q   <= 1'b0;
    end else begin
      minimum_q <= minimum_o;
      maximum_q <= maximum_o;
      uncal_q   <= uncal_o;
      clamp_q   <= clamp_o;
    end
  end

  assign add_o   = use_pending;
  assign add_t_o = pending_interval_q[LSQ_T_W-1:0];

  logic unused_stamp;
  assign unused_stamp = ^{
      b_q.flags.spacing,
      b_q.flags.by_stop,
      b_q.flags.bank,
      b_q.tag.boundary,
      b_q.tag.epoch_switch,
      b_q.tag.stop
  };

  `KT_ASSERT(b_is_record, b_valid_q |-> b_q.kind inside {REC_STAMP, REC_EMPTY})
  `KT_ASSERT_NEVER(pair_and_early, pair && early)
  `KT_ASSERT(interval_not_negative, pair |-> !interval[TS_W-1])
  `KT_ASSERT(used_no_overflow, use_pending |-> used_q != '1)
  `KT_ASSERT_NEVER(rearm_list_overflow, rearm && rearm_count_popped == REARM_COUNT_W'(REARM_DEPTH))
  `KT_ASSERT(rearm_list_bound, rearm_count_q <= REARM_COUNT_W'(REARM_DEPTH))

endmodule
