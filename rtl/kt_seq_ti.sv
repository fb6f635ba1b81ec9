`include "kt_assert.svh"

// Time interval measurement of one channel A against its partner B.
// Each tick stamp of A starts a measurement with the threshold ts_A + HOLDOFF * 2^16. Every
// record of B is classed by the tick number in its tag against A's latest tick: a stamp of A's
// latest tick and epoch pairs at or past the threshold, and an early one of that tick or of a
// later tick re-arms B. The compares are made a stage ahead of the decision against every
// measurement that can be waiting then, so the decision only picks registered results. Until A's
// switch record arrives, a record of the old partner of A's loaded settings of A's latest tick
// still ends the waiting measurement, through a second set of compares that never re-arms, and
// the new partner's records only re-arm it, and only those of the epoch A has switched to.
module kt_seq_ti
  import kt_pkg::*;
#(
  parameter int unsigned CHANNEL = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // A's record entering stage 0, and the holdoff that applies to it
  input logic                a_valid_i,
  input logic [    TS_W-1:0] a_ts_i,
  input logic [COARSE_W-1:0] a_holdoff_negated_i,

  // A's record in stage 1 and in stage 2
  input logic      a_entry_valid_i,
  input kt_stamp_t a_entry_i,
  input logic      a_record_valid_i,
  input kt_stamp_t a_record_i,

  // B's record entering stage 0, and whether B's record of stage 2 is of a new partner before A's
  // switch record
  input logic      b_valid_i,
  input kt_stamp_t b_stamp_i,
  input logic      b_window_i,

  // B's channel's latest stamp before that record, whatever its class, epoch or role
  input logic               b_previous_seen_i,
  input logic [COUNT_W-1:0] b_previous_count_i,
  input logic [COUNT_W-1:0] b_previous_next_i,
  input logic               b_previous_fall_i,

  // record of A's loaded partner entering stage 0, while that is no longer the active one, and
  // that channel's latest stamp before it
  input logic                    old_valid_i,
  input kt_stamp_t               old_stamp_i,
  input logic                    old_previous_seen_i,
  input logic      [COUNT_W-1:0] old_previous_count_i,
  input logic      [COUNT_W-1:0] old_previous_next_i,
  input logic                    old_previous_fall_i,

  // A's decision in stage 2, as the state after A's record
  input logic               start_i,
  input logic               start_uncal_i,
  input logic               start_clamp_i,
  input logic               keep_i,
  input logic [EPOCH_W-1:0] epoch_i,
  input logic               mode_ti_i,
  input logic               active_ti_i,
  input logic               gate_open_i,

  // epoch of A's active settings, valid once A has switched to them
  input logic               active_switched_i,
  input logic [EPOCH_W-1:0] active_epoch_i,

  // re-arm of B
  output logic    trig_valid_o,
  output kt_tag_t trig_tag_o,
  output logic    waiting_o,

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


  // one compare of B against a measurement: the interval, and whether B is before the threshold
  typedef struct packed {
    logic [TS_W-1:0] interval;
    logic            early;
  } against_t;

  // B's epoch and tick against one of A's
  typedef struct packed {
    logic same;
    logic newer;
  } order_t;

  // the old partner's record against A's records and the waiting measurement
  typedef struct packed {
    against_t entry;
    against_t record;
    against_t waiting;
    logic     epoch_same;
    logic     tick_entry;
    logic     tick_record;
    logic     tick_latest;
    logic     ours;
  } former_t;

  // A's pipeline
  logic      [     TS_W-1:0] entry_threshold_q;
  logic      [     TS_W-1:0] record_threshold_q;
  logic                      record_tick;
  logic                      record_switch;
  logic                      record_tick_q;
  logic                      record_switch_q;
  logic                      start_q;

  // A's latest tick and loaded epoch, as they stand at the start of the cycle
  logic      [   TICK_W-1:0] latest_q;
  logic                      latest_ours_q;
  logic      [  EPOCH_W-1:0] loaded_epoch_q;

  // B's stages
  logic                      b_entry_valid_q;
  kt_stamp_t                 b_entry_q;
  logic                      b_valid_q;
  kt_stamp_t                 b_q;
  logic                      step_small_entry_q;
  logic                      step_small_q;

  // measurement waiting for B
  logic                      waiting_q;
  logic                      waiting_d;
  logic                      waiting_now;
  logic      [     TS_W-1:0] waiting_ts_q;
  logic      [     TS_W-1:0] waiting_threshold_q;
  logic                      waiting_uncal_q;
  logic                      waiting_uncal_d;
  logic                      waiting_clamp_q;
  logic                      waiting_clamp_d;

  // compares of stage 1, against A's record of stage 1 (a start in stage 2), of stage 2 and the
  // waiting measurement
  against_t                  against_entry;
  against_t                  against_record;
  against_t                  against_waiting;
  against_t                  against_entry_q;
  against_t                  against_record_q;
  against_t                  against_waiting_q;
  order_t                    epoch_entry_q;
  order_t                    epoch_record_q;
  order_t                    epoch_loaded_q;
  logic                      epoch_active_q;
  order_t                    tick_entry_q;
  order_t                    tick_record_q;
  order_t                    tick_latest_q;
  logic                      entry_ours;
  logic                      record_ours;
  logic                      ours_q;

  // B's decision
  against_t                  against;
  order_t                    epoch_order;
  order_t                    tick_order;
  logic                      taken;
  logic                      current;
  logic                      ahead;
  logic                      b_stamp;
  logic                      b_lost;
  logic                      checked;
  logic                      clean;
  logic                      resolve;
  logic                      rearm;
  logic                      b_turn;

  // the old partner's stages and decision
  logic                      old_entry_valid_q;
  kt_stamp_t                 old_entry_q;
  logic                      old_valid_q;
  kt_stamp_t                 old_q;
  logic                      old_seen;
  logic                      old_step_small_entry_q;
  logic                      old_step_small_q;
  former_t                   old_compare;
  former_t                   old_compare_q;
  against_t                  old_against;
  logic                      old_tick_same;
  logic                      old_current;
  logic                      old_resolve;
  logic                      old_clean;
  logic                      old_lost;
  logic                      resolve_any;

  // interval waiting one cycle
  logic                      pending_q;
  logic                      pending_ambiguous_q;
  logic      [     TS_W-1:0] pending_interval_q;
  logic                      pending_uncal_q;
  logic                      pending_clamp_q;
  logic                      uncal_q;
  logic                      clamp_q;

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

  // B against one measurement
  function automatic against_t compare(logic [TS_W-1:0] b_ts, logic [TS_W-1:0] a_ts,
                                       logic [TS_W-1:0] threshold);
    logic [TS_W-1:0] past;
    compare.interval = b_ts - a_ts;
    past             = b_ts - threshold;
    compare.early    = past[TS_W-1];
  endfunction

  // by the sign of the wrapped difference
  function automatic order_t epoch_order_of(logic [EPOCH_W-1:0] difference);
    epoch_order_of.same  = difference == '0;
    epoch_order_of.newer = !epoch_order_of.same && !difference[EPOCH_W-1];
  endfunction

  // While A's latest tick is of another channel's schedule, every tick of A's own is newer.
  function automatic order_t tick_order_of(logic [TICK_W-1:0] difference, logic ours);
    tick_order_of.same  = ours && difference == '0;
    tick_order_of.newer = !ours || (difference != '0 && !difference[TICK_W-1]);
  endfunction

  // A's pipeline
  assign record_tick = a_record_valid_i && a_record_i.kind != REC_TOKEN
      && a_record_i.tag.kind != TAG_TRIG;
  assign record_switch = a_record_valid_i && a_record_i.tag.epoch_switch;

  // Data registers are reset too, so that bits that only ever load constants, and copies that
  // synthesis merges, start alike in the design and its netlist.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_threshold_q  <= '0;
      record_threshold_q <= '0;
    end else begin
      if (a_valid_i) begin
        entry_threshold_q <= {a_ts_i[TS_W-1:FRAC_W] - a_holdoff_negated_i, a_ts_i[FRAC_W-1:0]};
      end
      if (a_entry_valid_i) begin
        record_threshold_q <= entry_threshold_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_tick_q   <= 1'b0;
      record_switch_q <= 1'b0;
      start_q         <= 1'b0;
      latest_q        <= '0;
      latest_ours_q   <= 1'b0;
      loaded_epoch_q  <= '0;
    end else begin
      record_tick_q   <= record_tick;
      record_switch_q <= record_switch;
      start_q         <= start_i;
      if (record_tick) begin
        latest_q      <= a_record_i.tag.tick;
        latest_ours_q <= record_ours;
      end
      loaded_epoch_q <= epoch_i;
    end
  end

  // B's stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_entry_valid_q <= 1'b0;
      b_valid_q       <= 1'b0;
    end else begin
      b_entry_valid_q <= b_valid_i;
      b_valid_q       <= b_entry_valid_q;
    end
  end

  // B's count is the previous stamp's or one above it, on the same edge, compared on entry so
  // that the decision only reads a flag. The macros' event counters are not reset, so a channel
  // without a stamp since reset has nothing to compare with, and its first checked stamp is
  // taken as one that may have skipped an edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_entry_q          <= '0;
      step_small_entry_q <= '0;
      b_q                <= '0;
      step_small_q       <= '0;
    end else begin
      if (b_valid_i) begin
        b_entry_q <= b_stamp_i;
        step_small_entry_q <= b_previous_seen_i && ((b_stamp_i.count == b_previous_count_i
            || b_stamp_i.count == b_previous_next_i)
            && b_stamp_i.tag.fall_edge == b_previous_fall_i);
      end
      if (b_entry_valid_q) begin
        b_q          <= b_entry_q;
        step_small_q <= step_small_entry_q;
      end
    end
  end

  // The old partner's records. A switch record of A in any stage drops them, because from A's
  // switch stamp on the old partner's records are not seen.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_entry_valid_q <= 1'b0;
      old_valid_q       <= 1'b0;
    end else begin
      old_entry_valid_q <= old_valid_i && !record_switch;
      old_valid_q       <= old_entry_valid_q && !record_switch;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_entry_q            <= '0;
      old_step_small_entry_q <= '0;
      old_q                  <= '0;
      old_step_small_q       <= '0;
      old_compare_q          <= '0;
    end else begin
      if (old_valid_i) begin
        old_entry_q <= old_stamp_i;
        old_step_small_entry_q <= old_previous_seen_i && ((old_stamp_i.count
            == old_previous_count_i || old_stamp_i.count == old_previous_next_i)
            && old_stamp_i.tag.fall_edge == old_previous_fall_i);
      end
      if (old_entry_valid_q) begin
        old_q            <= old_entry_q;
        old_step_small_q <= old_step_small_entry_q;
        old_compare_q    <= old_compare;
      end
    end
  end


  // stage 1 compares
  assign against_entry   = compare(b_entry_q.ts, a_entry_i.ts, entry_threshold_q);
  assign against_record  = compare(b_entry_q.ts, a_record_i.ts, record_threshold_q);
  assign against_waiting = compare(b_entry_q.ts, waiting_ts_q, waiting_threshold_q);

  assign entry_ours      = a_entry_i.tag.tick_channel == CH_W'(CHANNEL);
  assign record_ours     = a_record_i.tag.tick_channel == CH_W'(CHANNEL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      against_entry_q   <= '0;
      against_record_q  <= '0;
      against_waiting_q <= '0;
      epoch_entry_q     <= '0;
      epoch_record_q    <= '0;
      epoch_loaded_q    <= '0;
      epoch_active_q    <= '0;
      tick_entry_q      <= '0;
      tick_record_q     <= '0;
      tick_latest_q     <= '0;
      ours_q            <= '0;
    end else begin
      if (b_entry_valid_q) begin
        against_entry_q   <= against_entry;
        against_record_q  <= against_record;
        against_waiting_q <= against_waiting;
        epoch_entry_q     <= epoch_order_of(b_entry_q.tag.epoch - a_entry_i.tag.epoch);
        epoch_record_q    <= epoch_order_of(b_entry_q.tag.epoch - a_record_i.tag.epoch);
        epoch_loaded_q    <= epoch_order_of(b_entry_q.tag.epoch - loaded_epoch_q);
        epoch_active_q    <= active_switched_i && b_entry_q.tag.epoch == active_epoch_i;
        tick_entry_q      <= tick_order_of(b_entry_q.tag.tick - a_entry_i.tag.tick, entry_ours);
        tick_record_q     <= tick_order_of(b_entry_q.tag.tick - a_record_i.tag.tick, record_ours);
        tick_latest_q     <= tick_order_of(b_entry_q.tag.tick - latest_q, latest_ours_q);
        ours_q            <= b_entry_q.tag.tick_channel == CH_W'(CHANNEL);
      end
    end
  end

  // the old partner's compares
  assign old_compare = '{
          entry: compare(old_entry_q.ts, a_entry_i.ts, entry_threshold_q),
          record: compare(old_entry_q.ts, a_record_i.ts, record_threshold_q),
          waiting: compare(old_entry_q.ts, waiting_ts_q, waiting_threshold_q),
          epoch_same: old_entry_q.tag.epoch == loaded_epoch_q,
          tick_entry: entry_ours && old_entry_q.tag.tick == a_entry_i.tag.tick,
          tick_record: record_ours && old_entry_q.tag.tick == a_record_i.tag.tick,
          tick_latest: latest_ours_q && old_entry_q.tag.tick == latest_q,
          ours: old_entry_q.tag.tick_channel == CH_W'(CHANNEL)
      };

  // The old partner's stamp of the measured tick ends the measurement, as ambiguous before the
  // threshold because nothing re-arms the old partner. It goes before B's record of the cycle.
  assign old_seen = old_valid_q && !record_switch;
  assign old_current = old_seen && old_compare_q.epoch_same && old_compare_q.ours && old_tick_same;
  assign old_resolve = old_current && old_q.kind == REC_STAMP && waiting_now;
  assign old_clean = !old_against.early && (old_step_small_q
      || !(old_q.tag.kind == TAG_TRIG || old_q.tag.late));
  assign old_lost = old_current && old_q.kind == REC_EMPTY;
  assign resolve_any = resolve || old_resolve;

  // stage 2: the measurement, epoch and latest tick that A's records leave
  always_comb begin
    against = start_q ? against_record_q : against_waiting_q;
    if (start_i) begin
      against = against_entry_q;
    end

    epoch_order = record_switch_q ? epoch_record_q : epoch_loaded_q;
    if (record_switch) begin
      epoch_order = epoch_entry_q;
    end

    tick_order = record_tick_q ? tick_record_q : tick_latest_q;
    if (record_tick) begin
      tick_order = tick_entry_q;
    end

    old_against = start_q ? old_compare_q.record : old_compare_q.waiting;
    if (start_i) begin
      old_against = old_compare_q.entry;
    end

    old_tick_same = record_tick_q ? old_compare_q.tick_record : old_compare_q.tick_latest;
    if (record_tick) begin
      old_tick_same = old_compare_q.tick_entry;
    end
  end

  always_comb begin
    waiting_now     = waiting_q && keep_i && mode_ti_i;
    waiting_uncal_d = waiting_uncal_q;
    waiting_clamp_d = waiting_clamp_q;
    if (start_i) begin
      waiting_now     = 1'b1;
      waiting_uncal_d = start_uncal_i;
      waiting_clamp_d = start_clamp_i;
    end
  end

  // B's stamp against it. A newer epoch is taken only when it is the one A has switched to, so
  // B switched first. A follower that moved onto A's schedule under an older commit can carry an
  // epoch that is newer than A's loaded one and still not A's. A's loaded epoch is taken only
  // from the partner of A's loaded settings. The new partner made such a record under its own
  // old settings, and a re-arm with its tag would carry the old epoch and stream bit past the
  // new partner's switch.
  assign b_stamp   = b_valid_q && b_q.kind == REC_STAMP;
  assign taken     = (epoch_order.same && mode_ti_i && !b_window_i)
      || (epoch_order.newer && epoch_active_q && active_ti_i);
  assign current   = epoch_order.same && ours_q && tick_order.same;
  assign ahead     = taken && ours_q && tick_order.newer;

  // A stamp at or past the threshold ends the measurement, and only a current one can be used.
  // One from an arm that went out after B's previous capture must show no skipped edge. A new
  // partner's record before A's switch record only re-arms an ahead tick, because its edges say
  // nothing about the old partner's.
  assign b_turn    = waiting_now && !old_resolve && !old_lost && !b_window_i;
  assign resolve   = b_stamp && b_turn && !against.early;
  assign checked   = b_q.tag.kind == TAG_TRIG || b_q.tag.late;
  assign clean     = current && (step_small_q || !checked);
  assign rearm     = b_stamp && (ahead || (current && b_turn && against.early));

  // an empty record of the measured tick loses the measurement
  assign b_lost    = b_valid_q && b_q.kind == REC_EMPTY && current && !b_window_i;

  assign waiting_d = waiting_now && !old_resolve && !old_lost && !resolve && !b_lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q    <= 1'b0;
      trig_valid_o <= 1'b0;
      pending_q    <= 1'b0;
    end else begin
      waiting_q    <= waiting_d;
      trig_valid_o <= rearm;
      pending_q    <= resolve_any;
    end
  end

  assign waiting_o = waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_ts_q        <= '0;
      waiting_threshold_q <= '0;
      waiting_uncal_q     <= '0;
      waiting_clamp_q     <= '0;
      pending_ambiguous_q <= '0;
      pending_interval_q  <= '0;
      pending_uncal_q     <= '0;
      pending_clamp_q     <= '0;
    end else begin
      if (start_i) begin
        waiting_ts_q        <= a_record_i.ts;
        waiting_threshold_q <= record_threshold_q;
      end
      waiting_uncal_q <= waiting_uncal_d;
      waiting_clamp_q <= waiting_clamp_d;
      if (old_resolve) begin
        pending_ambiguous_q <= !old_clean;
        pending_interval_q  <= old_against.interval;
        pending_uncal_q     <= waiting_uncal_d || old_q.flags.uncal;
        pending_clamp_q     <= waiting_clamp_d || old_q.flags.clamp || old_q.flags.overrange;
      end else if (resolve) begin
        pending_ambiguous_q <= !clean;
        pending_interval_q  <= against.interval;
        pending_uncal_q     <= waiting_uncal_d || b_q.flags.uncal;
        pending_clamp_q     <= waiting_clamp_d || b_q.flags.clamp || b_q.flags.overrange;
      end
    end
  end

  // Re-arm tag, reset for the same reason as the staging register: most of its fields are
  // constants.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_tag_o <= '0;
    end else if (rearm) begin
      trig_tag_o <= '{
          kind: TAG_TRIG,
          epoch: b_q.tag.epoch,
          gate: b_q.tag.gate,
          boundary: 1'b0,
          epoch_switch: 1'b0,
          stop: 1'b0,
          fall_edge: b_q.tag.fall_edge,
          stream: b_q.tag.stream,
          tick: b_q.tag.tick,
          tick_channel: b_q.tag.tick_channel,
          late: 1'b0
      };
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      minimum_q <= '0;
      maximum_q <= '0;
      uncal_q   <= '0;
      clamp_q   <= '0;
    end else begin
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
  end

  assign add_o   = use_pending;
  assign add_t_o = pending_interval_q[LSQ_T_W-1:0];

  // A's records come whole from the sequencer's stages, and B's time is compared a stage early
  logic unused_stamp;
  assign unused_stamp = ^{
      b_q.ts,
      b_q.count,
      b_q.flags.spacing,
      b_q.flags.by_stop,
      b_q.flags.bank,
      b_q.tag.boundary,
      b_q.tag.epoch_switch,
      b_q.tag.stop,
      a_entry_i,
      a_record_i,
      old_q.ts,
      old_q.count,
      old_q.flags.spacing,
      old_q.flags.by_stop,
      old_q.flags.bank,
      old_q.tag
  };

  `KT_ASSERT(b_is_record, b_valid_q |-> b_q.kind inside {REC_STAMP, REC_EMPTY})
  `KT_ASSERT(old_is_record, old_valid_q |-> old_q.kind inside {REC_STAMP, REC_EMPTY})
  `KT_ASSERT(interval_not_negative_old, old_resolve && old_clean |-> !old_against.interval[TS_W-1])
  `KT_ASSERT(interval_not_negative, resolve && clean |-> !against.interval[TS_W-1])
  `KT_ASSERT_NEVER(two_resolves, resolve && old_resolve)
  `KT_ASSERT(first_stamp_not_small, b_valid_i && !b_previous_seen_i |=> !step_small_entry_q)
  `KT_ASSERT(first_old_stamp_not_small,
             old_valid_i && !old_previous_seen_i |=> !old_step_small_entry_q)
  `KT_ASSERT(used_no_overflow, use_pending |-> used_q != '1)
  // the epoch that A's records leave, as kt_seq_ch loads it
  `KT_ASSERT(epoch_after_switch, record_switch |-> epoch_i == a_record_i.tag.epoch)
  `KT_ASSERT(epoch_kept, !record_switch |-> epoch_i == loaded_epoch_q)
  `KT_ASSERT(start_is_tick, start_i |-> record_tick && a_record_i.kind == REC_STAMP)
  // a re-arm of B carries A's loaded epoch or the epoch A has switched to
  `KT_ASSERT(rearm_epoch,
             rearm |-> b_q.tag.epoch == epoch_i
             || ($past(active_switched_i) && b_q.tag.epoch == $past(active_epoch_i)))
  // and A's loaded epoch only for the partner of A's loaded settings
  `KT_ASSERT_NEVER(rearm_new_partner_loaded_epoch, rearm && b_window_i && b_q.tag.epoch == epoch_i)

endmodule
