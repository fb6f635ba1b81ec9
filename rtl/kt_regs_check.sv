`include "kt_assert.svh"

// Commit checks on one channel's shadow settings, five register stages deep.
// The pipeline runs freely on the shadow copy, so its flags describe the shadow of five cycles
// ago. A COMMIT write waits four cycles in its access phase, and the shadows already hold still
// in its setup phase because the transfer before it has completed, so the flags are current
// when the write completes. The followed S and the time interval partner flag come from the
// other channels' shadows, which hold still in the same way. The 27x31-bit gate span is built
// from 8x4 partial products, 8x8 and 16x16 products and 16-bit column sums, and the last stage
// resolves the column carries and compares, so no stage holds more than a short multiply or one
// carry chain.
module kt_regs_check
  import kt_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  kt_ch_cfg_t                shadow_i,
  // S of the schedule the channel follows, and whether an enabled time interval channel names
  // it as partner
  input  logic       [SAMPLE_W-1:0] follow_sample_i,
  input  logic                      interval_partner_i,
  output logic                      mode_bad_o,
  output logic                      range_bad_o,
  output logic                      span_bad_o,
  output logic                      stream_bad_o
);

  // Modes a commit accepts, one bit per kt_mode_e value, and those it accepts with the partner
  // as arm source. Only mode 7 is refused.
  localparam int unsigned MODE_COUNT = 2 ** $bits(kt_mode_e);
  localparam logic [MODE_COUNT-1:0] MODES_BUILT = (1 << MODE_RECIP) | (1 << MODE_LSQ)
      | (1 << MODE_RATIO) | (1 << MODE_TI) | (1 << MODE_PULSE) | (1 << MODE_TOTAL)
      | (1 << MODE_RAW);
  localparam logic [MODE_COUNT-1:0] PARTNER_BUILT = MODES_BUILT;

  localparam int unsigned HALF_W = 16;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned HALVES = 2;
  localparam int unsigned BYTES = 4;
  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned NIBBLES = 2 * BYTES;
  localparam int unsigned NIBBLE_PRODUCT_W = BYTE_W + NIBBLE_W;
  localparam int unsigned PARTIAL_W = 2 * BYTE_W;
  localparam int unsigned COLUMN_W = HALF_W + 2;
  localparam int unsigned SPAN_PRODUCT_W = SAMPLE_W + GATE_W;
  localparam int unsigned TOP_W = SPAN_PRODUCT_W - 3 * HALF_W;
  localparam int unsigned SPAN_W = TIMEOUT_W + 2;
  localparam int unsigned SPAN_HIGH_W = SPAN_W - HALF_W;
  localparam int unsigned SAMPLE_HIGH_W = SAMPLE_W - HALF_W;
  localparam int unsigned RECORDS_PULSE = 3;
  localparam int unsigned RECORDS_PARTNER_TOTAL = 2;
  localparam int unsigned LIMIT_W = TIMEOUT_W + 1;

  if (SAMPLE_W > HALVES * HALF_W || GATE_W > BYTES * BYTE_W || TOP_W > HALF_W
      || TIMEOUT_W != 2 * HALF_W || HOLDOFF_W != 2 * HALF_W) begin : g_width_check
    $error("kt_regs_check: laid out for 32-bit timeouts and holdoffs and narrower S and G");
  end

  typedef struct packed {
    logic enable;
    logic mode_bad;
    logic field_bad;
    logic interval;
    logic stream_bad;
  } flags_t;

  logic unused_settings;
  assign unused_settings = ^{shadow_i.fall_edge, shadow_i.partner, shadow_i.ftb};

  // stage 1: 8x4 partial products, low span sum, field checks
  logic   [ BYTES*BYTE_W-1:0]                                    sample_wide;
  logic   [ BYTES*BYTE_W-1:0]                                    gate_wide;
  logic   [        BYTES-1:0][NIBBLES-1:0][NIBBLE_PRODUCT_W-1:0] nibble_q;
  logic   [     COLUMN_W-1:0]                                    span_low_q;
  logic   [SAMPLE_HIGH_W-1:0]                                    sample_high_q;
  logic   [       HALF_W-1:0]                                    timeout_high_q;
  logic   [       HALF_W-1:0]                                    holdoff_high_q;
  flags_t                                                        flags_1_d;
  flags_t                                                        flags_1_q;
  logic                                                          sample_bad;
  logic                                                          gate_bad;
  logic                                                          timeout_bad;
  logic                                                          nominal_bad;
  logic                                                          block_bad;
  logic   [     SAMPLE_W-1:0]                                    stream_floor;

  assign sample_bad = (shadow_i.sample < SAMPLE_W'(SAMPLE_MIN))
                    || (shadow_i.sample > SAMPLE_W'(SAMPLE_MAX));
  assign gate_bad = (shadow_i.gate == '0) || (shadow_i.gate > GATE_W'(GATE_MAX));
  assign timeout_bad = shadow_i.timeout < TIMEOUT_W'(TIMEOUT_MIN);
  assign nominal_bad = shadow_i.nominal == '0;
  assign block_bad = (shadow_i.block < BLOCK_W'(BLOCK_MIN))
                   || (shadow_i.block > BLOCK_W'(BLOCK_MAX));
  logic                 streams;
  logic [ SAMPLE_W-1:0] follow_sample_q;
  logic [TIMEOUT_W-1:0] timeout_q;
  logic [HOLDOFF_W-1:0] holdoff_q;

  always_comb begin
    if (shadow_i.mode == MODE_PULSE) begin
      stream_floor = SAMPLE_W'(RECORDS_PULSE * STREAM_SLOT);
    end else if (shadow_i.mode == MODE_TOTAL && shadow_i.arm_source == ARM_PARTNER) begin
      stream_floor = SAMPLE_W'(RECORDS_PARTNER_TOTAL * STREAM_SLOT);
    end else begin
      stream_floor = SAMPLE_W'(STREAM_SLOT);
    end
  end

  assign streams = shadow_i.stream || shadow_i.mode == MODE_RAW;

  always_comb begin
    flags_1_d.enable = shadow_i.enable;
    flags_1_d.mode_bad   = !MODES_BUILT[shadow_i.mode]
                       || (shadow_i.arm_source == ARM_PARTNER && !PARTNER_BUILT[shadow_i.mode]);
    flags_1_d.field_bad = sample_bad || gate_bad || timeout_bad || nominal_bad || block_bad;
    flags_1_d.interval = shadow_i.mode == MODE_TI;
    // The early captures of B of a time interval pair are bounded by no setting.
    flags_1_d.stream_bad = streams && ((follow_sample_i < stream_floor) || interval_partner_i);
  end

  // A holdoff above the followed S plus TIMEOUT can never pair, because A's next record ends
  // the measurement first. The followed S comes through a mux over the other channels' shadows,
  // so it is registered before the sum, which is compared one stage later.
  always_ff @(posedge clk_i) begin
    follow_sample_q <= follow_sample_i;
    timeout_q       <= shadow_i.timeout;
    holdoff_q       <= shadow_i.holdoff;
  end

  // The first stage multiplies by 4-bit digits of G only, because full 8x8 products straight
  // from the shadow registers and their fan-out came close to the clock.
  assign sample_wide = (BYTES * BYTE_W)'(shadow_i.sample);
  assign gate_wide   = (BYTES * BYTE_W)'(shadow_i.gate);

  always_ff @(posedge clk_i) begin
    for (int sample_index = 0; sample_index < BYTES; sample_index++) begin
      for (int nibble_index = 0; nibble_index < NIBBLES; nibble_index++) begin
        nibble_q[sample_index][nibble_index] <= sample_wide[sample_index*BYTE_W+:BYTE_W]
                                              * gate_wide[nibble_index*NIBBLE_W+:NIBBLE_W];
      end
    end
    span_low_q <= COLUMN_W'(shadow_i.sample[HALF_W-1:0]) + COLUMN_W'(shadow_i.timeout[HALF_W-1:0])
                + COLUMN_W'(shadow_i.holdoff[HALF_W-1:0]);
    sample_high_q <= shadow_i.sample[SAMPLE_W-1:HALF_W];
    timeout_high_q <= shadow_i.timeout[TIMEOUT_W-1:HALF_W];
    holdoff_high_q <= shadow_i.holdoff[HOLDOFF_W-1:HALF_W];
  end

  // stage 2: 8x8 partial products, full span sum, halves of the holdoff limit
  logic   [         BYTES-1:0][BYTES-1:0][PARTIAL_W-1:0] partial_q;
  logic   [        SPAN_W-1:0]                           span_q;
  flags_t                                                flags_2_q;
  logic   [      COLUMN_W-1:0]                           limit_low_q;
  logic   [LIMIT_W-HALF_W-1:0]                           limit_high_q;
  logic   [     HOLDOFF_W-1:0]                           holdoff_2_q;

  // The limit and its compare are built from 16-bit halves with the carries taken from flops,
  // because synthesis built the 33-bit sum as one slow chain.
  always_ff @(posedge clk_i) begin
    limit_low_q <= COLUMN_W'(follow_sample_q[HALF_W-1:0]) + COLUMN_W'(timeout_q[HALF_W-1:0]);
    limit_high_q <= (LIMIT_W - HALF_W)'(follow_sample_q[SAMPLE_W-1:HALF_W])
                  + (LIMIT_W - HALF_W)'(timeout_q[TIMEOUT_W-1:HALF_W]);
    holdoff_2_q <= holdoff_q;
  end

  // stage 3: carry into the high half of the limit
  logic [  LIMIT_W-1:0] holdoff_limit_q;
  logic [HOLDOFF_W-1:0] holdoff_3_q;

  always_ff @(posedge clk_i) begin
    holdoff_limit_q <= {
      limit_high_q + (LIMIT_W - HALF_W)'(limit_low_q[HALF_W]), limit_low_q[HALF_W-1:0]
    };
    holdoff_3_q <= holdoff_2_q;
  end

  // stage 4: compares of the halves
  logic above_high_4_q;
  logic equal_high_4_q;
  logic above_low_4_q;

  always_ff @(posedge clk_i) begin
    above_high_4_q <= (LIMIT_W - HALF_W)'(holdoff_3_q[HOLDOFF_W-1:HALF_W])
                    > holdoff_limit_q[LIMIT_W-1:HALF_W];
    equal_high_4_q <= (LIMIT_W - HALF_W)'(holdoff_3_q[HOLDOFF_W-1:HALF_W])
                   == holdoff_limit_q[LIMIT_W-1:HALF_W];
    above_low_4_q <= holdoff_3_q[HALF_W-1:0] > holdoff_limit_q[HALF_W-1:0];
  end

  always_ff @(posedge clk_i) begin
    for (int sample_index = 0; sample_index < BYTES; sample_index++) begin
      for (int gate_index = 0; gate_index < BYTES; gate_index++) begin
        partial_q[sample_index][gate_index] <= PARTIAL_W'(nibble_q[sample_index][2*gate_index])
            + (PARTIAL_W'(nibble_q[sample_index][2*gate_index+1]) << NIBBLE_W);
      end
    end
    span_q <= {
      SPAN_HIGH_W'(sample_high_q) + SPAN_HIGH_W'(timeout_high_q) + SPAN_HIGH_W'(holdoff_high_q)
          + SPAN_HIGH_W'(span_low_q[COLUMN_W-1:HALF_W]),
      span_low_q[HALF_W-1:0]
    };
  end

  // stage 3: 16x16 products in halves, span limit
  // Each product of sample half h and gate half g is kept as a low and a high half, and the
  // low half's carry is added in the column sums, so no sum here is wider than 18 bits.
  localparam int unsigned CARRY_W = COLUMN_W - HALF_W;

  logic   [HALVES-1:0][HALVES-1:0][COLUMN_W-1:0] product_low_q;
  logic   [HALVES-1:0][HALVES-1:0][COLUMN_W-1:0] product_high_q;
  logic                                          span_bad_3_q;
  flags_t                                        flags_3_q;

  always_ff @(posedge clk_i) begin
    for (int half = 0; half < HALVES; half++) begin
      for (int gate_half = 0; gate_half < HALVES; gate_half++) begin
        product_low_q[half][gate_half] <= COLUMN_W'(partial_q[2*half][2*gate_half])
            + (COLUMN_W'(partial_q[2*half][2*gate_half+1][BYTE_W-1:0]) << BYTE_W)
            + (COLUMN_W'(partial_q[2*half+1][2*gate_half][BYTE_W-1:0]) << BYTE_W);
        product_high_q[half][gate_half] <= COLUMN_W'(partial_q[2*half+1][2*gate_half+1])
            + COLUMN_W'(partial_q[2*half][2*gate_half+1][PARTIAL_W-1:BYTE_W])
            + COLUMN_W'(partial_q[2*half+1][2*gate_half][PARTIAL_W-1:BYTE_W]);
      end
    end
  end

  // stage 4: 16-bit column sums of the gate span
  logic   [  HALF_W-1:0] column_0_q;
  logic   [COLUMN_W-1:0] column_1_q;
  logic   [COLUMN_W-1:0] column_2_q;
  logic   [   TOP_W-1:0] column_3_q;
  logic                  span_bad_4_q;
  flags_t                flags_4_q;

  always_ff @(posedge clk_i) begin
    column_0_q <= product_low_q[0][0][HALF_W-1:0];
    column_1_q <= product_high_q[0][0] + COLUMN_W'(product_low_q[0][0][HALF_W+:CARRY_W])
                + COLUMN_W'(product_low_q[0][1][HALF_W-1:0])
                + COLUMN_W'(product_low_q[1][0][HALF_W-1:0]);
    column_2_q <= product_high_q[0][1] + COLUMN_W'(product_low_q[0][1][HALF_W+:CARRY_W])
                + product_high_q[1][0] + COLUMN_W'(product_low_q[1][0][HALF_W+:CARRY_W])
                + COLUMN_W'(product_low_q[1][1][HALF_W-1:0]);
    column_3_q <= TOP_W'(product_high_q[1][1]) + TOP_W'(product_low_q[1][1][HALF_W+:CARRY_W]);
  end

  // stage 5: carries between the columns, gate span limits, flags out
  logic [SPAN_PRODUCT_W-1:0] gate_span;
  logic [      COLUMN_W-1:0] column_2_carried;
  logic [         TOP_W-1:0] column_3_carried;
  logic                      gate_span_bad;

  assign column_2_carried = column_2_q + COLUMN_W'(column_1_q[COLUMN_W-1:HALF_W]);
  assign column_3_carried = column_3_q + TOP_W'(column_2_carried[COLUMN_W-1:HALF_W]);
  assign gate_span = {
    column_3_carried, column_2_carried[HALF_W-1:0], column_1_q[HALF_W-1:0], column_0_q
  };

  assign gate_span_bad = (gate_span < SPAN_PRODUCT_W'(GATE_SPAN_MIN))
                       || (gate_span > SPAN_PRODUCT_W'(GATE_SPAN_MAX));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_1_q    <= '0;
      flags_2_q    <= '0;
      flags_3_q    <= '0;
      flags_4_q    <= '0;
      span_bad_3_q <= 1'b0;
      span_bad_4_q <= 1'b0;
      mode_bad_o   <= 1'b0;
      range_bad_o  <= 1'b0;
      span_bad_o   <= 1'b0;
      stream_bad_o <= 1'b0;
    end else begin
      flags_1_q <= flags_1_d;
      flags_2_q <= flags_1_q;
      flags_3_q <= flags_2_q;
      flags_4_q <= flags_3_q;
      span_bad_3_q <= span_q > SPAN_W'(ARM_SPAN_MAX);
      span_bad_4_q <= span_bad_3_q;
      mode_bad_o <= flags_4_q.enable && flags_4_q.mode_bad;
      range_bad_o <= flags_4_q.enable && (flags_4_q.field_bad || gate_span_bad);
      span_bad_o <= flags_4_q.enable && (span_bad_4_q || (flags_4_q.interval
          && (above_high_4_q || (equal_high_4_q && above_low_4_q))));
      stream_bad_o <= flags_4_q.enable && flags_4_q.stream_bad;
    end
  end

`ifndef SYNTHESIS
  // the staged gate span against a plain product of the same shadow
  localparam int unsigned SPAN_STAGES = 4;

  logic [SPAN_PRODUCT_W-1:0] plain_span_q[SPAN_STAGES];
  logic [               2:0] filled_q;

  logic                      plain_over_q[SPAN_STAGES];

  always_ff @(posedge clk_i) begin
    plain_span_q[0] <= SPAN_PRODUCT_W'(shadow_i.sample) * SPAN_PRODUCT_W'(shadow_i.gate);
    plain_over_q[0] <= LIMIT_W'(shadow_i.holdoff)
                     > LIMIT_W'(follow_sample_i) + LIMIT_W'(shadow_i.timeout);
    for (int stage = 1; stage < SPAN_STAGES; stage++) begin
      plain_span_q[stage] <= plain_span_q[stage-1];
      plain_over_q[stage] <= plain_over_q[stage-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else if (filled_q != 3'(SPAN_STAGES)) begin
      filled_q <= filled_q + 1'b1;
    end
  end
`endif

  `KT_ASSERT(gate_span_exact,
             filled_q == 3'(SPAN_STAGES) |-> gate_span == plain_span_q[SPAN_STAGES-1])
  `KT_ASSERT(
      holdoff_over_exact,
      filled_q == 3'(SPAN_STAGES) |-> plain_over_q[SPAN_STAGES-1] == (above_high_4_q || (equal_high_4_q && above_low_4_q)))

endmodule
