`include "kt_assert.svh"

// Rounding of one quotient to nearest, ties to even, in three stages.
// The quotient q is the floor of the exact value with 56 bits below the binary
// point for a binary64 and 66 for the deviation, and it stands for q * 2^scale.
// It is packed either as a binary64, or as a signed 48-bit fraction less one
// (the deviation), which saturates at the top of the 64-bit range.
module kt_fin_round #(
  parameter int unsigned QUOT_W  = 66,
  parameter int unsigned SCALE_W = 10,
  parameter int unsigned SLOT_W  = 2
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      valid_i,
  input  logic                      fixed_i,
  input  logic        [ SLOT_W-1:0] slot_i,
  input  logic signed [SCALE_W-1:0] scale_i,
  input  logic        [ QUOT_W-1:0] quot_i,
  input  logic                      inexact_i,
  output logic                      valid_o,
  output logic        [ SLOT_W-1:0] slot_o,
  output logic        [       63:0] value_o,
  output logic                      saturated_o
);

  localparam int unsigned BINARY64_BITS = 56;
  localparam int unsigned FRAC_BITS = 52;
  localparam int unsigned EXP_BITS = 11;
  localparam int unsigned EXP_BIAS = 1023;
  localparam int unsigned SHIFT_W = $clog2(QUOT_W + 1);
  localparam int unsigned DEV_FRAC = 48;
  localparam int unsigned DEV_TOP_W = QUOT_W - DEV_FRAC;
  localparam int unsigned BIASED_W = EXP_BITS + 2;
  localparam logic signed [SCALE_W-1:0] FIXED_TOP = SCALE_W'(QUOT_W);
  localparam int unsigned GROUPS = 6;
  localparam int unsigned GROUP_W = QUOT_W / GROUPS;

  if (QUOT_W != 66 || SCALE_W > BIASED_W) begin : g_width_check
    $error("kt_fin_round: laid out for 66 quotient bits and scales of at most 13 bits");
  end

  // terms of the scale, one cycle ahead
  // The unit sets scale_i and fixed_i when the division starts, many cycles before valid_i, so
  // these registers have settled when the quotient comes, and the shift and its mask stay off
  // the quotient's path.
  logic [EXP_BITS-1:0] biased_top_q;
  logic [EXP_BITS-1:0] biased_low_q;
  logic                overflow_q;
  logic [ SHIFT_W-1:0] half_shift_q;
  logic [  QUOT_W-1:0] below_mask_q;
  logic                fixed_overflow;
  logic [ SHIFT_W-1:0] fixed_shift;

  always_comb begin
    fixed_overflow = (scale_i >= FIXED_TOP);
    fixed_shift    = '0;
    // In range the shift is 1 to QUOT_W. Below the range (a quotient under 1/2) it stays 0, so
    // shift - 1 wraps and every bit goes out, which gives 0 with no round bit. Above it the
    // value saturates in stage 3.
    if (!fixed_overflow && !scale_i[SCALE_W-1]) begin
      fixed_shift = SHIFT_W'(QUOT_W) - SHIFT_W'(scale_i);
    end
  end

  always_ff @(posedge clk_i) begin
    // value = (significand / 2^52) * 2^(scale - 1 - !top)
    biased_top_q <= EXP_BITS'(scale_i) + EXP_BITS'(EXP_BIAS - 1);
    biased_low_q <= EXP_BITS'(scale_i) + EXP_BITS'(EXP_BIAS - 2);
    overflow_q   <= fixed_overflow;
    half_shift_q <= fixed_shift - 1'b1;
    below_mask_q <= ~({QUOT_W{1'b1}} << (fixed_shift - 1'b1));
  end

  // stage 1, alignment with round and sticky bits
  logic                 top;
  logic [FRAC_BITS-1:0] fraction;
  logic                 round_bit;
  logic                 sticky;
  logic [ EXP_BITS-1:0] biased;
  logic                 overflow;
  logic [   QUOT_W-1:0] half_shifted;
  logic [   QUOT_W-1:0] packed_value;
  logic                 round_up;

  always_comb begin
    top          = quot_i[BINARY64_BITS-1];
    overflow     = 1'b0;
    half_shifted = '0;
    biased       = '0;
    fraction     = '0;
    if (!fixed_i) begin
      fraction     = top ? quot_i[BINARY64_BITS-2-:FRAC_BITS] : quot_i[BINARY64_BITS-3-:FRAC_BITS];
      round_bit    = top ? quot_i[BINARY64_BITS-FRAC_BITS-2] : quot_i[BINARY64_BITS-FRAC_BITS-3];
      sticky       = inexact_i || (top ? |quot_i[BINARY64_BITS-FRAC_BITS-3:0] : quot_i[0]);
      biased       = top ? biased_top_q : biased_low_q;
      packed_value = QUOT_W'({biased, fraction});
      round_up     = round_bit && (sticky || fraction[0]);
    end else begin
      overflow     = overflow_q;
      half_shifted = quot_i >> half_shift_q;
      round_bit    = half_shifted[0];
      sticky       = inexact_i || |(quot_i & below_mask_q);
      packed_value = half_shifted >> 1;
      round_up     = round_bit && (sticky || packed_value[0]);
    end
  end

  logic              stage1_valid_q;
  logic              stage1_fixed_q;
  logic [SLOT_W-1:0] stage1_slot_q;
  logic [QUOT_W-1:0] stage1_value_q;
  logic [GROUPS-1:0] stage1_ones_q;
  logic              stage1_up_q;
  logic              stage1_overflow_q;

  // stage 2, increment
  logic              stage2_valid_q;
  logic              stage2_fixed_q;
  logic [SLOT_W-1:0] stage2_slot_q;
  logic [QUOT_W-1:0] stage2_value_q;
  logic              stage2_overflow_q;

  // The increment is split into groups that each add the carry of the groups
  // below. Stage 1 registers which groups are all ones, so the carry into a
  // group needs no adder and no carry ripples through all 66 bits.
  logic [GROUPS-1:0] value_ones;
  logic [QUOT_W-1:0] incremented;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      value_ones[group] = &packed_value[group*GROUP_W+:GROUP_W];
    end
  end

  always_comb begin
    logic group_carry;
    group_carry = stage1_up_q;
    for (int group = 0; group < GROUPS; group++) begin
      incremented[group*GROUP_W+:GROUP_W] = stage1_value_q[group*GROUP_W+:GROUP_W]
                                          + GROUP_W'(group_carry);
      group_carry = group_carry && stage1_ones_q[group];
    end
  end

  // stage 3, deviation offset and saturation
  logic                 stage3_valid_q;
  logic [   SLOT_W-1:0] stage3_slot_q;
  logic [         63:0] stage3_value_q;
  logic                 stage3_saturated_q;

  logic [DEV_TOP_W-1:0] deviation_top;
  logic [   QUOT_W-1:0] deviation;
  logic                 saturate;

  // The deviation is the rounded quotient less 2^48, so only bits 65:48 move.
  assign deviation_top = stage2_value_q[QUOT_W-1:DEV_FRAC] - 1'b1;
  assign deviation = {deviation_top, stage2_value_q[DEV_FRAC-1:0]};
  assign saturate = stage2_overflow_q || (!deviation[QUOT_W-1] && (deviation[QUOT_W-2:63] != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage3_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= valid_i;
      stage2_valid_q <= stage1_valid_q;
      stage3_valid_q <= stage2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      stage1_fixed_q    <= fixed_i;
      stage1_slot_q     <= slot_i;
      stage1_value_q    <= packed_value;
      stage1_ones_q     <= value_ones;
      stage1_up_q       <= round_up;
      stage1_overflow_q <= overflow;
    end
    if (stage1_valid_q) begin
      stage2_fixed_q    <= stage1_fixed_q;
      stage2_slot_q     <= stage1_slot_q;
      stage2_value_q    <= incremented;
      stage2_overflow_q <= stage1_overflow_q;
    end
    if (stage2_valid_q) begin
      stage3_slot_q <= stage2_slot_q;
      if (!stage2_fixed_q) begin
        stage3_value_q     <= stage2_value_q[63:0];
        stage3_saturated_q <= 1'b0;
      end else begin
        stage3_value_q     <= saturate ? {1'b0, {63{1'b1}}} : deviation[63:0];
        stage3_saturated_q <= saturate;
      end
    end
  end

  assign valid_o     = stage3_valid_q;
  assign slot_o      = stage3_slot_q;
  assign value_o     = stage3_value_q;
  assign saturated_o = stage3_saturated_q;

`ifndef SYNTHESIS
  // Operand ranges keep every binary64 result normal.
  logic signed [BIASED_W-1:0] biased_check;
  assign biased_check = BIASED_W'(scale_i) + BIASED_W'(EXP_BIAS - 1) - BIASED_W'(!top);

  logic quotient_top_set;
  assign quotient_top_set = fixed_i ? quot_i[QUOT_W-1:QUOT_W-2] != '0
                                    : quot_i[BINARY64_BITS-1:BINARY64_BITS-2] != '0;
`endif

  `KT_ASSERT(
      exponent_normal,
      (valid_i && !fixed_i) |-> (biased_check > 0 && biased_check < BIASED_W'((1 << EXP_BITS) - 1)))
  `KT_ASSERT(increment_exact,
             stage1_valid_q |-> incremented == stage1_value_q + QUOT_W'(stage1_up_q))
  `KT_ASSERT(scale_settled, valid_i |-> $stable({scale_i, fixed_i}))
  `KT_ASSERT(quotient_normalized, valid_i |-> quotient_top_set)

endmodule
