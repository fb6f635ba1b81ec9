`include "kt_assert.svh"

// Pulse width measurements of one channel.
// A tick stamp starts a measurement and triggers the other edge, and the answers to that trigger
// (f) and to the one f sends (r2) complete it. Only the answer to the latest trigger counts. The
// products are built from 16x16 partial products, one pair per cycle and each from eight 8x4
// terms, into 88-bit sums added in chunks, and a closed gate takes its sums a fixed number of
// cycles after its closing record.
module kt_seq_pulse
  import kt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // the channel's record in its decision cycle
  input logic      record_valid_i,
  input kt_stamp_t record_i,
  input logic      pulse_mode_i,
  input logic      close_i,

  output logic    trig_valid_o,
  output kt_tag_t trig_tag_o,
  output logic    idle_o,

  // sums of closed gates, in the order the gates closed
  output logic          ops_valid_o,
  output kt_pulse_ops_t ops_o,
  input  logic          ops_pop_i
);

  typedef enum logic [1:0] {
    PHASE_IDLE   = 2'd0,
    PHASE_WAIT_F = 2'd1,
    PHASE_WAIT_R = 2'd2
  } phase_e;

  localparam int unsigned PERIOD_W = 32;
  localparam int unsigned LIMB_W = 16;
  localparam int unsigned HALF_W = LIMB_W / 2;
  localparam int unsigned PRODUCT_W = 2 * LIMB_W;
  localparam int unsigned DIFFERENCE_W = PRODUCT_W + 1;
  localparam int unsigned STEPS = (PERIOD_W / LIMB_W) * (TS_W / LIMB_W);
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned OFFSET_W = $clog2(PERIOD_W / LIMB_W + TS_W / LIMB_W);
  localparam int unsigned PENDING_W = 2;
  // The sums add 11 bits per stage, because a 22-bit chunk came within 0.2 ns of the clock in
  // synthesis of the whole block.
  localparam int unsigned SUM_CHUNKS = 8;
  localparam int unsigned COUNT_CHUNKS = 3;

  // A closed gate takes its sums this many cycles after its closing record, when every write of
  // a measurement completed before that record is done. The last write comes 21 cycles after
  // r2, and a stop token can close the gate in the cycle after r2.
  localparam int unsigned SNAPSHOT_DELAY = 21;

  // A measurement completed within this many cycles after a close could reach the closed gate's
  // sums before they are taken. The trigger loop keeps r2 at least 24 cycles behind the close.
  localparam int unsigned LAUNCH_GUARD = 14;

  // Sums of four gates can wait here: three closes that bunch after a wait for an edge across a
  // boundary, and the partial gate of a stop right behind them.
  localparam int unsigned OPS_DEPTH = 4;

  // a byte of one operand by a nibble of the other, at weight 8 * byte + 4 * nibble
  localparam int unsigned NIBBLE_W = HALF_W / 2;
  localparam int unsigned NIBBLES = LIMB_W / NIBBLE_W;
  localparam int unsigned TERMS = 2 * NIBBLES;
  localparam int unsigned TERM_W = HALF_W + NIBBLE_W;
  localparam int unsigned LOW_SUM_W = LIMB_W + $clog2(TERMS);
  typedef logic [TERMS-1:0][TERM_W-1:0] terms_t;

  // measurement
  phase_e                             phase_q;
  phase_e                             phase_d;
  logic          [     PENDING_W-1:0] pending_q;
  logic          [     PENDING_W-1:0] pending_d;
  logic          [       EPOCH_W-1:0] epoch_q;
  logic                               own_trig;
  logic                               stale_empty;
  logic                               is_trig;
  logic                               is_tick;
  logic                               restart;
  logic                               last_answer;
  logic                               take_r1;
  logic                               take_f;
  logic                               take_r2;
  logic                               trig_d;
  kt_tag_t                            trig_tag_d;
  logic                               fall_q;
  logic          [          TS_W-1:0] ts_r1_q;
  logic          [      PERIOD_W-1:0] n_r1_q;
  logic          [      PERIOD_W-1:0] n_r1_fall_q;

  // The record and the decisions on it, registered, so that r1 and f are taken from flops. The
  // differences to r2 are formed every cycle and used only after an r2.
  logic                               take_r1_q;
  logic                               take_f_q;
  logic          [          TS_W-1:0] stage_ts_q;
  logic          [      PERIOD_W-1:0] stage_count_q;
  logic                               stage_fall_q;
  logic                               fall_carry_q;

  // spans and whole periods, each in two stages
  logic          [          TS_W-1:0] width_span;
  logic          [          TS_W-1:0] period_span;
  logic          [      PERIOD_W-1:0] periods;
  logic          [      PERIOD_W-1:0] width_periods;
  logic                               launch_q;
  logic                               spans_ready_q;

  // partial products, one limb of p and pw against one limb of the spans per step
  logic                               multiply_q;
  logic          [        STEP_W-1:0] step_q;
  logic          [          TS_W-1:0] width_span_q;
  logic          [          TS_W-1:0] period_span_q;
  logic          [          TS_W-1:0] period_total_q;
  logic          [      PERIOD_W-1:0] periods_q;
  logic          [      PERIOD_W-1:0] periods_turn_q;
  logic          [      PERIOD_W-1:0] width_periods_turn_q;
  logic                               term_valid_q;
  logic                               term_first_q;
  logic          [      OFFSET_W-1:0] term_offset_q;
  terms_t                             width_terms_q;
  terms_t                             period_terms_q;
  logic                               product_valid_q;
  logic                               product_first_q;
  logic          [      OFFSET_W-1:0] product_offset_q;
  terms_t                             width_upper_q;
  terms_t                             period_upper_q;
  logic          [     LOW_SUM_W-1:0] width_low_sum_q;
  logic          [     LOW_SUM_W-1:0] period_low_sum_q;

  // difference of the two products, low half first
  logic                               low_valid_q;
  logic                               low_first_q;
  logic          [      OFFSET_W-1:0] low_offset_q;
  logic                               low_borrow;
  logic          [        LIMB_W-1:0] low_difference;
  logic                               low_borrow_q;
  logic          [        LIMB_W-1:0] low_difference_q;
  logic          [        LIMB_W-1:0] width_high_q;
  logic          [        LIMB_W-1:0] period_high_q;
  logic                               difference_valid_q;
  logic                               difference_first_q;
  logic          [      OFFSET_W-1:0] difference_offset_q;
  logic          [  DIFFERENCE_W-1:0] difference_q;

  // sums
  logic          [   PULSE_SUM_W-1:0] width_addend;
  logic          [   PULSE_SUM_W-1:0] sum_width;
  logic          [   PULSE_SUM_W-1:0] sum_period;
  logic          [       COUNT_W-1:0] sum_periods;
  logic                               width_busy;
  logic                               period_busy;
  logic                               periods_busy;

  // closed gates
  logic          [SNAPSHOT_DELAY-1:0] close_delay_q;
  logic                               snapshot;
  kt_pulse_ops_t                      snapshot_ops;

  function automatic terms_t terms(logic [LIMB_W-1:0] a, logic [LIMB_W-1:0] b);
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned nibble = 0; nibble < NIBBLES; nibble++) begin
        terms[half*NIBBLES+nibble] = TERM_W'(a[half*HALF_W+:HALF_W])
            * TERM_W'(b[nibble*NIBBLE_W+:NIBBLE_W]);
      end
    end
  endfunction

  // the terms at their weights
  function automatic logic [TERMS-1:0][PRODUCT_W-1:0] placed(terms_t all);
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned nibble = 0; nibble < NIBBLES; nibble++) begin
        placed[half*NIBBLES+nibble] = PRODUCT_W'(all[half*NIBBLES+nibble])
            << (half * HALF_W + nibble * NIBBLE_W);
      end
    end
  endfunction

  // bits 15:0 of the product, with their carry into bit 16
  function automatic logic [LOW_SUM_W-1:0] low_sum(terms_t all);
    logic [TERMS-1:0][PRODUCT_W-1:0] at_weight;
    at_weight = placed(all);
    low_sum   = '0;
    for (int unsigned index = 0; index < TERMS; index++) begin
      low_sum = low_sum + LOW_SUM_W'(at_weight[index][LIMB_W-1:0]);
    end
  endfunction

  // bits 31:16 of the product
  function automatic logic [LIMB_W-1:0] high_sum(terms_t all, logic [LOW_SUM_W-LIMB_W-1:0] carry);
    logic [TERMS-1:0][PRODUCT_W-1:0] at_weight;
    at_weight = placed(all);
    high_sum  = LIMB_W'(carry);
    for (int unsigned index = 0; index < TERMS; index++) begin
      high_sum = high_sum + at_weight[index][PRODUCT_W-1:LIMB_W];
    end
  endfunction

  // Record decision. Records other than TRIG carry the loaded epoch, and only TRIG records of
  // that epoch answer this channel's triggers. Another epoch's TRIG record can be a re-arm that
  // a time interval channel sent before a commit made this channel pulse width.
  assign own_trig = record_i.tag.kind == TAG_TRIG && record_i.tag.epoch == epoch_q;

  // such a re-arm timing out leaves the measurement alone
  assign stale_empty = record_i.kind == REC_EMPTY && record_i.tag.kind == TAG_TRIG && !own_trig;
  assign is_trig = record_valid_i && own_trig;
  assign is_tick = record_valid_i && record_i.kind == REC_STAMP && record_i.tag.kind != TAG_TRIG;
  assign restart = record_valid_i && (record_i.kind == REC_TOKEN || record_i.tag.epoch_switch);
  assign last_answer = is_trig && pending_q == PENDING_W'(1);

  assign take_r1 = is_tick && pulse_mode_i;
  assign take_f = last_answer && record_i.kind == REC_STAMP && pulse_mode_i
      && phase_q == PHASE_WAIT_F;
  assign take_r2 = last_answer && record_i.kind == REC_STAMP && pulse_mode_i
      && phase_q == PHASE_WAIT_R;
  assign trig_d = take_r1 || take_f;

  always_comb begin
    phase_d = phase_q;
    if (take_r1) begin
      phase_d = PHASE_WAIT_F;
    end else if (take_f) begin
      phase_d = PHASE_WAIT_R;
    end else if (take_r2 || !pulse_mode_i) begin
      phase_d = PHASE_IDLE;
    end else if (record_valid_i && record_i.kind != REC_STAMP && !stale_empty) begin
      phase_d = PHASE_IDLE;
    end else if (is_tick) begin
      phase_d = PHASE_IDLE;
    end
  end

  // triggers sent and not answered; a token or a switch record drops them all
  always_comb begin
    pending_d = pending_q;
    if (restart) begin
      pending_d = '0;
    end else if (is_trig && pending_q != '0) begin
      pending_d = pending_d - 1'b1;
    end
    if (trig_d) begin
      pending_d = pending_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (record_valid_i && record_i.tag.kind != TAG_TRIG) begin
      epoch_q <= record_i.tag.epoch;
    end
  end

  always_comb begin
    trig_tag_d              = record_i.tag;
    trig_tag_d.kind         = TAG_TRIG;
    trig_tag_d.boundary     = 1'b0;
    trig_tag_d.epoch_switch = 1'b0;
    trig_tag_d.stop         = 1'b0;
    trig_tag_d.fall_edge    = take_r1 ? !record_i.tag.fall_edge : fall_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= PHASE_IDLE;
      pending_q    <= '0;
      trig_valid_o <= 1'b0;
      launch_q     <= 1'b0;
      take_r1_q    <= 1'b0;
      take_f_q     <= 1'b0;
      fall_carry_q <= 1'b0;
    end else begin
      phase_q      <= phase_d;
      pending_q    <= pending_d;
      trig_valid_o <= trig_d;
      launch_q     <= take_r2;
      take_r1_q    <= take_r1;
      take_f_q     <= take_f;
      fall_carry_q <= take_r1_q && stage_fall_q && stage_count_q[LIMB_W-1:0] == '1;
    end
  end

  assign idle_o = phase_q == PHASE_IDLE;

  // Data registers are reset too, so that bits that only ever load constants, and copies that
  // synthesis merges, start alike in the design and its netlist.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_ts_q    <= '0;
      stage_count_q <= '0;
      stage_fall_q  <= '0;
    end else begin
      stage_ts_q    <= record_i.ts;
      stage_count_q <= record_i.count[PERIOD_W-1:0];
      stage_fall_q  <= record_i.tag.fall_edge;
    end
  end

  // r1 is taken a cycle after its decision, at least two records before f needs it
  // trigger tag, reset because most of its fields are constants
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_tag_o <= '0;
    end else if (trig_d) begin
      trig_tag_o <= trig_tag_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fall_q  <= '0;
      ts_r1_q <= '0;
      n_r1_q  <= '0;
    end else begin
      if (take_r1_q) begin
        fall_q  <= stage_fall_q;
        ts_r1_q <= stage_ts_q;
        n_r1_q  <= stage_count_q;
      end
    end
  end

  // The falling-edge correction of pw is taken into n_r1 here, so that no subtraction sits in
  // front of the turning register. Synthesis built the 32-bit increment as one slow chain, so
  // the upper half takes its carry from a flop a cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_r1_fall_q <= '0;
    end else begin
      if (take_r1_q) begin
        n_r1_fall_q <= {
          stage_count_q[PERIOD_W-1:LIMB_W], stage_count_q[LIMB_W-1:0] + LIMB_W'(stage_fall_q)
        };
      end else if (fall_carry_q) begin
        n_r1_fall_q[PERIOD_W-1:LIMB_W] <= n_r1_fall_q[PERIOD_W-1:LIMB_W] + 1'b1;
      end
    end
  end

  // spans and whole periods
  kt_seq_sub #(
    .WIDTH(TS_W)
  ) u_width_span (
    .clk_i  (clk_i),
    .valid_i(take_f_q),
    .a_i    (stage_ts_q),
    .b_i    (ts_r1_q),
    .diff_o (width_span)
  );

  kt_seq_sub #(
    .WIDTH(PERIOD_W)
  ) u_width_periods (
    .clk_i  (clk_i),
    .valid_i(take_f_q),
    .a_i    (stage_count_q),
    .b_i    (n_r1_fall_q),
    .diff_o (width_periods)
  );

  // These run in every cycle, which keeps the r2 decision off their enables. Their results are
  // read two cycles after an r2 only.
  kt_seq_sub #(
    .WIDTH(TS_W)
  ) u_period_span (
    .clk_i  (clk_i),
    .valid_i(1'b1),
    .a_i    (record_i.ts),
    .b_i    (ts_r1_q),
    .diff_o (period_span)
  );

  kt_seq_sub #(
    .WIDTH(PERIOD_W)
  ) u_periods (
    .clk_i  (clk_i),
    .valid_i(1'b1),
    .a_i    (record_i.count[PERIOD_W-1:0]),
    .b_i    (n_r1_q),
    .diff_o (periods)
  );

  // Eight steps: limb i of p and pw against limb j of the spans, i changing fastest. p and pw
  // turn by a limb each step and the spans shift by one every second step, so that no select
  // sits in front of the multipliers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spans_ready_q      <= 1'b0;
      multiply_q         <= 1'b0;
      step_q             <= '0;
      term_valid_q       <= 1'b0;
      product_valid_q    <= 1'b0;
      low_valid_q        <= 1'b0;
      difference_valid_q <= 1'b0;
    end else begin
      spans_ready_q <= launch_q;
      if (spans_ready_q) begin
        multiply_q <= 1'b1;
        step_q     <= '0;
      end else if (multiply_q) begin
        step_q     <= step_q + 1'b1;
        multiply_q <= step_q != STEP_W'(STEPS - 1);
      end
      term_valid_q       <= multiply_q;
      product_valid_q    <= term_valid_q;
      low_valid_q        <= product_valid_q;
      difference_valid_q <= low_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_span_q         <= '0;
      period_span_q        <= '0;
      period_total_q       <= '0;
      periods_q            <= '0;
      periods_turn_q       <= '0;
      width_periods_turn_q <= '0;
    end else begin
      if (spans_ready_q) begin
        width_span_q         <= width_span;
        period_span_q        <= period_span;
        period_total_q       <= period_span;
        periods_q            <= periods;
        periods_turn_q       <= periods;
        width_periods_turn_q <= width_periods;
      end else if (multiply_q) begin
        periods_turn_q <= {periods_turn_q[LIMB_W-1:0], periods_turn_q[PERIOD_W-1:LIMB_W]};
        width_periods_turn_q <= {
          width_periods_turn_q[LIMB_W-1:0], width_periods_turn_q[PERIOD_W-1:LIMB_W]
        };
        if (step_q[0]) begin
          width_span_q  <= width_span_q >> LIMB_W;
          period_span_q <= period_span_q >> LIMB_W;
        end
      end
    end
  end

  // Products, without an enable in front of their flops. Each 16x16 product is formed from eight
  // registered 8x4 terms. The next cycle sums their low half with its carry, and the cycle after
  // their high half, beside the low difference. A registered 8x8 quarter took most of a
  // period in synthesis of the whole block, and so did the sum of four quarters in one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_terms_q    <= '0;
      period_terms_q   <= '0;
      term_offset_q    <= '0;
      term_first_q     <= '0;
      width_low_sum_q  <= '0;
      period_low_sum_q <= '0;
      width_upper_q    <= '0;
      period_upper_q   <= '0;
      product_offset_q <= '0;
      product_first_q  <= '0;
    end else begin
      width_terms_q    <= terms(periods_turn_q[LIMB_W-1:0], width_span_q[LIMB_W-1:0]);
      period_terms_q   <= terms(width_periods_turn_q[LIMB_W-1:0], period_span_q[LIMB_W-1:0]);
      term_offset_q    <= OFFSET_W'(step_q[0]) + OFFSET_W'(step_q[STEP_W-1:1]);
      term_first_q     <= step_q == '0;

      width_low_sum_q  <= low_sum(width_terms_q);
      period_low_sum_q <= low_sum(period_terms_q);
      width_upper_q    <= width_terms_q;
      period_upper_q   <= period_terms_q;
      product_offset_q <= term_offset_q;
      product_first_q  <= term_first_q;
    end
  end

  // p * width span - pw * period span, one step at a time
  assign {low_borrow, low_difference} = {1'b0, width_low_sum_q[LIMB_W-1:0]}
      - {1'b0, period_low_sum_q[LIMB_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_borrow_q        <= '0;
      low_difference_q    <= '0;
      width_high_q        <= '0;
      period_high_q       <= '0;
      low_offset_q        <= '0;
      low_first_q         <= '0;
      difference_q        <= '0;
      difference_offset_q <= '0;
      difference_first_q  <= '0;
    end else begin
      if (product_valid_q) begin
        low_borrow_q     <= low_borrow;
        low_difference_q <= low_difference;
        width_high_q     <= high_sum(width_upper_q, width_low_sum_q[LOW_SUM_W-1:LIMB_W]);
        period_high_q    <= high_sum(period_upper_q, period_low_sum_q[LOW_SUM_W-1:LIMB_W]);
        low_offset_q     <= product_offset_q;
        low_first_q      <= product_first_q;
      end
      if (low_valid_q) begin
        difference_q <= {
          {1'b0, width_high_q} - {1'b0, period_high_q} - (LIMB_W + 1)'(low_borrow_q),
          low_difference_q
        };
        difference_offset_q <= low_offset_q;
        difference_first_q <= low_first_q;
      end
    end
  end

  assign width_addend = {{(PULSE_SUM_W - DIFFERENCE_W) {difference_q[DIFFERENCE_W-1]}}, difference_q}
      << (LIMB_W * difference_offset_q);

  // the sums; the first step also brings the period span and the period count
  kt_seq_acc #(
    .WIDTH (PULSE_SUM_W),
    .CHUNKS(SUM_CHUNKS)
  ) u_sum_width (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (difference_valid_q),
    .addend_i(width_addend),
    .clear_i (snapshot),
    .sum_o   (sum_width),
    .busy_o  (width_busy)
  );

  kt_seq_acc #(
    .WIDTH (PULSE_SUM_W),
    .CHUNKS(SUM_CHUNKS)
  ) u_sum_period (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (difference_valid_q && difference_first_q),
    .addend_i(PULSE_SUM_W'(period_total_q)),
    .clear_i (snapshot),
    .sum_o   (sum_period),
    .busy_o  (period_busy)
  );

  kt_seq_acc #(
    .WIDTH (COUNT_W),
    .CHUNKS(COUNT_CHUNKS)
  ) u_sum_periods (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (difference_valid_q && difference_first_q),
    .addend_i(COUNT_W'(periods_q)),
    .clear_i (snapshot),
    .sum_o   (sum_periods),
    .busy_o  (periods_busy)
  );

  // closed gates take their sums after SNAPSHOT_DELAY cycles and start the next gate from zero
  assign snapshot     = close_delay_q[SNAPSHOT_DELAY-1];
  assign snapshot_ops = '{sum_period: sum_period, sum_width: sum_width, n: sum_periods};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_delay_q <= '0;
    end else begin
      close_delay_q <= {close_delay_q[SNAPSHOT_DELAY-2:0], close_i};
    end
  end

  kt_lsq_queue #(
    .DEPTH(OPS_DEPTH),
    .WIDTH($bits(kt_pulse_ops_t))
  ) u_ops (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (snapshot),
    .entry_i(snapshot_ops),
    .pop_i  (ops_pop_i),
    .valid_o(ops_valid_o),
    .entry_o(ops_o)
  );

  logic unused_record;
  assign unused_record = ^{record_i.flags, record_i.count[COUNT_W-1:PERIOD_W]};

  // Every write of a measurement completed before a close is done when the closed gate takes its
  // sums, and none completed after the close has started.
  `KT_ASSERT_NEVER(snapshot_mid_measurement,
                   snapshot && (width_busy || period_busy || periods_busy || difference_valid_q))
  `KT_ASSERT_NEVER(launch_before_snapshot, take_r2 && (|close_delay_q[LAUNCH_GUARD-1:0]))
  `KT_ASSERT_NEVER(launch_while_multiplying, launch_q && (multiply_q || spans_ready_q))
  `KT_ASSERT(fall_count_ready, take_f_q |-> n_r1_fall_q == n_r1_q + PERIOD_W'(fall_q))
  `KT_ASSERT_NEVER(pending_overflow, trig_d && pending_q == '1 && !is_trig && !restart)

endmodule
