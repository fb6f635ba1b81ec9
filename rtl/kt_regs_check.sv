// Commit checks on one channel's shadow settings, four register stages deep.
// The pipeline runs freely on the shadow copy, so its flags describe the shadow of four cycles
// ago. A COMMIT write waits four cycles in its access phase and no shadow can change meanwhile,
// so the flags are current when the write completes. The 27x31-bit gate span is built from
// 16x16 partial products and two adds so that no stage holds more than one of them.
module kt_regs_check
  import kt_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  kt_ch_cfg_t shadow_i,
  output logic       mode_bad_o,
  output logic       range_bad_o,
  output logic       span_bad_o,
  output logic       stream_bad_o
);

  // Modes accepted by a commit, one bit per kt_mode_e value
  localparam logic [2**$bits(kt_mode_e)-1:0] MODES_BUILT = 1 << MODE_RECIP;

  localparam int unsigned HALF_W = 16;
  localparam int unsigned SAMPLE_HIGH_W = SAMPLE_W - HALF_W;
  localparam int unsigned GATE_HIGH_W = GATE_W - HALF_W;
  localparam int unsigned PRODUCT_W = SAMPLE_W + GATE_W;
  localparam int unsigned LOW_W = SAMPLE_W + HALF_W + 1;
  localparam int unsigned HIGH_W = SAMPLE_W + GATE_HIGH_W + 1;
  localparam int unsigned SPAN_W = TIMEOUT_W + 2;
  localparam int unsigned CAPTURES_PULSE = 3;

  typedef struct packed {
    logic enable;
    logic mode_bad;
    logic field_bad;
    logic stream_bad;
  } flags_t;

  logic unused_settings;
  assign unused_settings = ^{shadow_i.fall_edge, shadow_i.arm_source, shadow_i.partner, shadow_i.ftb};

  // stage 1: partial products, first sum, field checks
  logic   [                   HALF_W-1:0] sample_low;
  logic   [            SAMPLE_HIGH_W-1:0] sample_high;
  logic   [                   HALF_W-1:0] gate_low;
  logic   [              GATE_HIGH_W-1:0] gate_high;
  logic   [            HALF_W+HALF_W-1:0] product_ll_q;
  logic   [       HALF_W+GATE_HIGH_W-1:0] product_lh_q;
  logic   [     SAMPLE_HIGH_W+HALF_W-1:0] product_hl_q;
  logic   [SAMPLE_HIGH_W+GATE_HIGH_W-1:0] product_hh_q;
  logic   [                   SPAN_W-1:0] span_1_q;
  logic   [                HOLDOFF_W-1:0] holdoff_1_q;
  flags_t                                 flags_1_d;
  flags_t                                 flags_1_q;
  logic                                   sample_bad;
  logic                                   gate_bad;
  logic                                   timeout_bad;
  logic                                   nominal_bad;
  logic                                   block_bad;
  logic   [                 SAMPLE_W-1:0] stream_floor;

  assign sample_low = shadow_i.sample[HALF_W-1:0];
  assign sample_high = shadow_i.sample[SAMPLE_W-1:HALF_W];
  assign gate_low = shadow_i.gate[HALF_W-1:0];
  assign gate_high = shadow_i.gate[GATE_W-1:HALF_W];

  assign sample_bad = (shadow_i.sample < SAMPLE_W'(SAMPLE_MIN))
                    || (shadow_i.sample > SAMPLE_W'(SAMPLE_MAX));
  assign gate_bad = (shadow_i.gate == '0) || (shadow_i.gate > GATE_W'(GATE_MAX));
  assign timeout_bad = shadow_i.timeout < TIMEOUT_W'(TIMEOUT_MIN);
  assign nominal_bad = shadow_i.nominal == '0;
  assign block_bad = (shadow_i.block < BLOCK_W'(BLOCK_MIN)) || (shadow_i.block > BLOCK_W'(BLOCK_MAX));
  assign stream_floor = (shadow_i.mode == MODE_PULSE) ? SAMPLE_W'(CAPTURES_PULSE * STREAM_SLOT)
                                                      : SAMPLE_W'(STREAM_SLOT);

  always_comb begin
    flags_1_d.enable     = shadow_i.enable;
    flags_1_d.mode_bad   = !MODES_BUILT[shadow_i.mode];
    flags_1_d.field_bad  = sample_bad || gate_bad || timeout_bad || nominal_bad || block_bad;
    flags_1_d.stream_bad = shadow_i.stream && (shadow_i.sample < stream_floor);
  end

  always_ff @(posedge clk_i) begin
    product_ll_q <= sample_low * gate_low;
    product_lh_q <= sample_low * gate_high;
    product_hl_q <= sample_high * gate_low;
    product_hh_q <= sample_high * gate_high;
    span_1_q     <= SPAN_W'(shadow_i.sample) + SPAN_W'(shadow_i.timeout);
    holdoff_1_q  <= shadow_i.holdoff;
  end

  // stage 2: products to two halves, span sum
  logic   [ LOW_W-1:0] low_q;
  logic   [HIGH_W-1:0] high_q;
  logic   [SPAN_W-1:0] span_2_q;
  flags_t              flags_2_q;

  always_ff @(posedge clk_i) begin
    low_q    <= LOW_W'(product_ll_q) + (LOW_W'(product_hl_q) << HALF_W);
    high_q   <= HIGH_W'(product_lh_q) + (HIGH_W'(product_hh_q) << HALF_W);
    span_2_q <= span_1_q + SPAN_W'(holdoff_1_q);
  end

  // stage 3: full gate span, span limit
  logic   [PRODUCT_W-1:0] gate_span_q;
  logic                   span_bad_3_q;
  flags_t                 flags_3_q;

  always_ff @(posedge clk_i) begin
    gate_span_q <= PRODUCT_W'(low_q) + (PRODUCT_W'(high_q) << HALF_W);
  end

  // stage 4: gate span limits, flags out
  logic gate_span_bad;

  assign gate_span_bad = (gate_span_q < PRODUCT_W'(GATE_SPAN_MIN))
                       || (gate_span_q > PRODUCT_W'(GATE_SPAN_MAX));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_1_q    <= '0;
      flags_2_q    <= '0;
      flags_3_q    <= '0;
      span_bad_3_q <= 1'b0;
      mode_bad_o   <= 1'b0;
      range_bad_o  <= 1'b0;
      span_bad_o   <= 1'b0;
      stream_bad_o <= 1'b0;
    end else begin
      flags_1_q    <= flags_1_d;
      flags_2_q    <= flags_1_q;
      flags_3_q    <= flags_2_q;
      span_bad_3_q <= span_2_q > SPAN_W'(ARM_SPAN_MAX);
      mode_bad_o   <= flags_3_q.enable && flags_3_q.mode_bad;
      range_bad_o  <= flags_3_q.enable && (flags_3_q.field_bad || gate_span_bad);
      span_bad_o   <= flags_3_q.enable && span_bad_3_q;
      stream_bad_o <= flags_3_q.enable && flags_3_q.stream_bad;
    end
  end

endmodule
