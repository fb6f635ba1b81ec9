`include "kt_assert.svh"

// Pulse width measurements of one channel.
// A tick stamp starts a measurement and triggers the other edge, and the answers to that trigger
// (f) and to the one f sends (r2) complete it; only the answer to the latest trigger counts. The
// products are built from 16x16 partial products, one row per cycle, into 88-bit sums with a
// registered carry, and a closed gate takes its sums a fixed number of cycles after its record.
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
  localparam int unsigned ROWS = TS_W / LIMB_W;
  localparam int unsigned ROW_INDEX_W = $clog2(ROWS);
  localparam int unsigned HALF_PRODUCT_W = PERIOD_W + LIMB_W;
  localparam int unsigned ROW_W = HALF_PRODUCT_W + 1;
  localparam int unsigned HALF_W = PULSE_SUM_W / 2;
  localparam int unsigned PENDING_W = 2;

  // A closed gate takes its sums this many cycles after its closing record: the last write of a
  // measurement completed in the cycle before comes 9 cycles after that completion.
  localparam int unsigned SNAPSHOT_DELAY = 9;
  localparam int unsigned OPS_DEPTH = 2;

  // measurement
  phase_e                             phase_q;
  phase_e                             phase_d;
  logic          [     PENDING_W-1:0] pending_q;
  logic          [     PENDING_W-1:0] pending_d;
  logic                               is_trig;
  logic                               is_tick;
  logic                               last_answer;
  logic                               take_r1;
  logic                               take_f;
  logic                               take_r2;
  logic                               trig_d;
  kt_tag_t                            trig_tag_d;
  logic                               fall_q;
  logic          [          TS_W-1:0] ts_r1_q;
  logic          [          TS_W-1:0] ts_f_q;
  logic          [          TS_W-1:0] ts_r2_q;
  logic          [      PERIOD_W-1:0] n_r1_q;
  logic          [      PERIOD_W-1:0] n_f_q;
  logic          [      PERIOD_W-1:0] n_r2_q;

  // differences
  logic                               launch_q;
  logic          [          TS_W-1:0] width_span_q;
  logic          [          TS_W-1:0] period_span_q;
  logic          [      PERIOD_W-1:0] periods_q;
  logic          [      PERIOD_W-1:0] width_periods_q;

  // partial products, one row per cycle
  logic          [   ROW_INDEX_W-1:0] row_q;
  logic                               multiply_q;
  logic          [      2*LIMB_W-1:0] width_low_q;
  logic          [      2*LIMB_W-1:0] width_high_q;
  logic          [      2*LIMB_W-1:0] period_low_q;
  logic          [      2*LIMB_W-1:0] period_high_q;
  logic                               partial_valid_q;
  logic          [   ROW_INDEX_W-1:0] partial_row_q;
  logic          [HALF_PRODUCT_W-1:0] width_row_q;
  logic          [HALF_PRODUCT_W-1:0] period_row_q;
  logic                               product_valid_q;
  logic          [   ROW_INDEX_W-1:0] product_row_q;
  logic          [         ROW_W-1:0] row_difference_q;
  logic                               difference_valid_q;
  logic          [   ROW_INDEX_W-1:0] difference_row_q;
  logic                               first_row;
  logic          [          TS_W-1:0] period_span;
  logic          [          TS_W-1:0] period_total_q;

  // accumulators, low halves then high halves
  logic          [   PULSE_SUM_W-1:0] width_addend;
  logic          [   PULSE_SUM_W-1:0] period_addend;
  logic          [        HALF_W-1:0] width_sum_low_q;
  logic          [        HALF_W-1:0] width_sum_high_q;
  logic          [        HALF_W-1:0] period_sum_low_q;
  logic          [        HALF_W-1:0] period_sum_high_q;
  logic          [       COUNT_W-1:0] periods_sum_q;
  logic                               width_carry;
  logic                               period_carry;
  logic                               width_carry_q;
  logic                               period_carry_q;
  logic          [        HALF_W-1:0] width_high_addend_q;
  logic          [        HALF_W-1:0] period_high_addend_q;
  logic          [        HALF_W-1:0] width_low_next;
  logic          [        HALF_W-1:0] period_low_next;
  logic                               high_valid_q;

  // closed gates
  logic          [SNAPSHOT_DELAY-1:0] close_delay_q;
  logic                               snapshot;
  kt_pulse_ops_t                      snapshot_ops;

  // record decision
  assign is_trig = record_valid_i && record_i.tag.kind == TAG_TRIG;
  assign is_tick = record_valid_i && record_i.kind == REC_STAMP && record_i.tag.kind != TAG_TRIG;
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
    end else if (record_valid_i && record_i.kind != REC_STAMP) begin
      phase_d = PHASE_IDLE;
    end else if (is_tick) begin
      phase_d = PHASE_IDLE;
    end
  end

  // triggers sent and not answered; a token drops them all
  always_comb begin
    pending_d = pending_q;
    if (is_trig && pending_q != '0) begin
      pending_d = pending_d - 1'b1;
    end
    if (trig_d) begin
      pending_d = pending_d + 1'b1;
    end
    if (record_valid_i && record_i.kind == REC_TOKEN) begin
      pending_d = '0;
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
    end else begin
      phase_q      <= phase_d;
      pending_q    <= pending_d;
      trig_valid_o <= trig_d;
      launch_q     <= take_r2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (trig_d) begin
      trig_tag_o <= trig_tag_d;
    end
    if (take_r1) begin
      fall_q  <= record_i.tag.fall_edge;
      ts_r1_q <= record_i.ts;
      n_r1_q  <= record_i.count[PERIOD_W-1:0];
    end
    if (take_f) begin
      ts_f_q <= record_i.ts;
      n_f_q  <= record_i.count[PERIOD_W-1:0];
    end
    if (take_r2) begin
      ts_r2_q <= record_i.ts;
      n_r2_q  <= record_i.count[PERIOD_W-1:0];
    end
  end

  // spans and whole periods
  assign period_span = ts_r2_q - ts_r1_q;

  always_ff @(posedge clk_i) begin
    if (launch_q) begin
      width_span_q    <= ts_f_q - ts_r1_q;
      period_span_q   <= period_span;
      period_total_q  <= period_span;
      periods_q       <= n_r2_q - n_r1_q;
      width_periods_q <= n_f_q - n_r1_q - PERIOD_W'(fall_q);
    end else if (multiply_q) begin
      width_span_q  <= width_span_q >> LIMB_W;
      period_span_q <= period_span_q >> LIMB_W;
    end
  end

  // p * width span and pw * period span, one 16-bit limb of the span per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiply_q         <= 1'b0;
      row_q              <= '0;
      partial_valid_q    <= 1'b0;
      product_valid_q    <= 1'b0;
      difference_valid_q <= 1'b0;
    end else begin
      if (launch_q) begin
        multiply_q <= 1'b1;
        row_q      <= '0;
      end else if (multiply_q) begin
        row_q      <= row_q + 1'b1;
        multiply_q <= row_q != ROW_INDEX_W'(ROWS - 1);
      end
      partial_valid_q    <= multiply_q;
      product_valid_q    <= partial_valid_q;
      difference_valid_q <= product_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (multiply_q) begin
      width_low_q   <= periods_q[LIMB_W-1:0] * width_span_q[LIMB_W-1:0];
      width_high_q  <= periods_q[PERIOD_W-1:LIMB_W] * width_span_q[LIMB_W-1:0];
      period_low_q  <= width_periods_q[LIMB_W-1:0] * period_span_q[LIMB_W-1:0];
      period_high_q <= width_periods_q[PERIOD_W-1:LIMB_W] * period_span_q[LIMB_W-1:0];
      partial_row_q <= row_q;
    end
    if (partial_valid_q) begin
      width_row_q   <= HALF_PRODUCT_W'(width_low_q) + {width_high_q, LIMB_W'(0)};
      period_row_q  <= HALF_PRODUCT_W'(period_low_q) + {period_high_q, LIMB_W'(0)};
      product_row_q <= partial_row_q;
    end
    if (product_valid_q) begin
      row_difference_q <= {1'b0, width_row_q} - {1'b0, period_row_q};
      difference_row_q <= product_row_q;
    end
  end

  // The first row also brings the period span and the period count, so that every sum of a
  // measurement is written within the same five cycles.
  assign first_row = difference_valid_q && difference_row_q == '0;
  assign width_addend = difference_valid_q ?
      {{(PULSE_SUM_W - ROW_W) {row_difference_q[ROW_W-1]}}, row_difference_q}
      << (LIMB_W * difference_row_q) : '0;
  assign period_addend = first_row ? PULSE_SUM_W'(period_total_q) : '0;

  assign {width_carry, width_low_next} = {1'b0, width_sum_low_q} + {1'b0, width_addend[HALF_W-1:0]};
  assign {period_carry, period_low_next} =
      {1'b0, period_sum_low_q} + {1'b0, period_addend[HALF_W-1:0]};

  // closed gates take their sums after SNAPSHOT_DELAY cycles and start the next gate from zero
  assign snapshot = close_delay_q[SNAPSHOT_DELAY-1];
  assign snapshot_ops = '{
          sum_period: {period_sum_high_q, period_sum_low_q},
          sum_width: {width_sum_high_q, width_sum_low_q},
          n: periods_sum_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_delay_q        <= '0;
      high_valid_q         <= 1'b0;
      width_sum_low_q      <= '0;
      width_sum_high_q     <= '0;
      period_sum_low_q     <= '0;
      period_sum_high_q    <= '0;
      periods_sum_q        <= '0;
      width_carry_q        <= 1'b0;
      period_carry_q       <= 1'b0;
      width_high_addend_q  <= '0;
      period_high_addend_q <= '0;
    end else begin
      close_delay_q <= {close_delay_q[SNAPSHOT_DELAY-2:0], close_i};
      high_valid_q  <= difference_valid_q;
      if (snapshot) begin
        width_sum_low_q   <= '0;
        width_sum_high_q  <= '0;
        period_sum_low_q  <= '0;
        period_sum_high_q <= '0;
        periods_sum_q     <= '0;
      end else begin
        if (difference_valid_q) begin
          width_sum_low_q  <= width_low_next;
          period_sum_low_q <= period_low_next;
        end
        if (first_row) begin
          periods_sum_q <= periods_sum_q + COUNT_W'(periods_q);
        end
        if (high_valid_q) begin
          width_sum_high_q  <= width_sum_high_q + width_high_addend_q + HALF_W'(width_carry_q);
          period_sum_high_q <= period_sum_high_q + period_high_addend_q + HALF_W'(period_carry_q);
        end
      end
      width_carry_q        <= width_carry;
      period_carry_q       <= period_carry;
      width_high_addend_q  <= width_addend[PULSE_SUM_W-1:HALF_W];
      period_high_addend_q <= period_addend[PULSE_SUM_W-1:HALF_W];
    end
  end

  // sums of closed gates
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

  // No write of a measurement is in flight when a closed gate takes its sums, so one completed
  // after the closing record cannot reach it.
  `KT_ASSERT_NEVER(snapshot_mid_measurement, snapshot && (difference_valid_q || high_valid_q))
  `KT_ASSERT_NEVER(launch_while_multiplying, launch_q && multiply_q)
  `KT_ASSERT_NEVER(pending_overflow, trig_d && pending_q == '1 && !is_trig)

  logic unused_record;
  assign unused_record = ^{record_i.flags, record_i.count[COUNT_W-1:PERIOD_W]};

endmodule
