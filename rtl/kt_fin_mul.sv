`include "kt_assert.svh"

// Limb multiplier of a recurrence unit, producing x * y in carry-save form.
// One row per cycle multiplies every 16-bit limb of x by one limb of y, from
// the top limb of y down, as four 8x8 products per limb. The next stage folds
// the row's four vectors into the accumulator as acc * 2^16 + row with three
// levels of carry-save adders. The product must fit the accumulator, so no
// intermediate value wraps.
module kt_fin_mul #(
  parameter int unsigned X_W    = 192,
  parameter int unsigned ACC_W  = 320,
  parameter int unsigned LIMB_W = 16,
  parameter int unsigned ROWS_W = 4
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              start_i,
  input  logic [   X_W-1:0] x_i,
  input  logic [   X_W-1:0] y_i,
  input  logic [ROWS_W-1:0] rows_i,
  output logic              done_o,
  output logic [ ACC_W-1:0] sum_o,
  output logic [ ACC_W-1:0] carry_o
);

  localparam int unsigned LIMBS = X_W / LIMB_W;
  localparam int unsigned ROW_IDX_W = $clog2(LIMBS);

  if (X_W % LIMB_W != 0 || ACC_W < X_W + LIMB_W) begin : g_width_check
    $error("kt_fin_mul: x must be whole limbs and the accumulator wider than one row");
  end

  logic                 busy_q;
  logic [ROW_IDX_W-1:0] row_q;
  logic                 row_valid_q;
  logic                 row_last_q;
  logic                 done_q;

  logic [   LIMB_W-1:0] x_limb_q      [LIMBS];
  logic [   LIMB_W-1:0] y_limb_q      [LIMBS];
  logic [    ACC_W-1:0] even_q;
  logic [    ACC_W-1:0] odd_q;
  logic [    ACC_W-1:0] cross_low_q;
  logic [    ACC_W-1:0] cross_high_q;
  logic [    ACC_W-1:0] sum_q;
  logic [    ACC_W-1:0] carry_q;

  logic [   LIMB_W-1:0] y_factor;
  logic [      X_W-1:0] y_aligned;
  logic [    ACC_W-1:0] even;
  logic [    ACC_W-1:0] odd;
  logic [    ACC_W-1:0] cross_low;
  logic [    ACC_W-1:0] cross_high;
  logic [    ACC_W-1:0] shifted_sum;
  logic [    ACC_W-1:0] shifted_carry;
  logic [    ACC_W-1:0] first_sum;
  logic [    ACC_W-1:0] first_carry;
  logic [    ACC_W-1:0] second_sum;
  logic [    ACC_W-1:0] second_carry;
  logic [    ACC_W-1:0] third_sum;
  logic [    ACC_W-1:0] third_carry;

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      row_q       <= '0;
      row_valid_q <= 1'b0;
      row_last_q  <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      row_valid_q <= busy_q;
      row_last_q  <= busy_q && (row_q == '0);
      done_q      <= row_valid_q && row_last_q;
      if (start_i) begin
        busy_q <= 1'b1;
        row_q  <= ROW_IDX_W'(rows_i - 1'b1);
      end else if (busy_q) begin
        row_q <= row_q - 1'b1;
        if (row_q == '0) busy_q <= 1'b0;
      end
    end
  end

  // y is loaded with its top row in the top limb and moves up one limb per
  // row, so the multipliers always read the same limb.
  assign y_aligned = y_i << (LIMB_W * (LIMBS - 32'(rows_i)));

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int limb = 0; limb < LIMBS; limb++) begin
        x_limb_q[limb] <= x_i[limb*LIMB_W+:LIMB_W];
        y_limb_q[limb] <= y_aligned[limb*LIMB_W+:LIMB_W];
      end
    end else if (busy_q) begin
      for (int limb = LIMBS - 1; limb > 0; limb--) y_limb_q[limb] <= y_limb_q[limb-1];
      y_limb_q[0] <= '0;
    end
  end

  // one row of partial products
  // A 16x16 product in one stage missed the clock at the slow corner, so each
  // limb forms four 8x8 products and the row stays as four vectors that need
  // no adder. A limb's low and high products sit side by side at the limb,
  // which puts even and odd limbs in separate vectors, and the two cross
  // products sit half a limb up.
  localparam int unsigned HALF_W = LIMB_W / 2;

  assign y_factor = y_limb_q[LIMBS-1];

  always_comb begin
    even       = '0;
    odd        = '0;
    cross_low  = '0;
    cross_high = '0;
    for (int limb = 0; limb < LIMBS; limb++) begin
      if (limb % 2 == 0) begin
        even[limb*LIMB_W+:LIMB_W] = x_limb_q[limb][HALF_W-1:0] * y_factor[HALF_W-1:0];
        even[(limb+1)*LIMB_W+:LIMB_W] = x_limb_q[limb][LIMB_W-1:HALF_W] * y_factor[LIMB_W-1:HALF_W];
      end else begin
        odd[limb*LIMB_W+:LIMB_W]     = x_limb_q[limb][HALF_W-1:0] * y_factor[HALF_W-1:0];
        odd[(limb+1)*LIMB_W+:LIMB_W] = x_limb_q[limb][LIMB_W-1:HALF_W] * y_factor[LIMB_W-1:HALF_W];
      end
      cross_low[limb*LIMB_W+HALF_W+:LIMB_W] = x_limb_q[limb][HALF_W-1:0]
          * y_factor[LIMB_W-1:HALF_W];
      cross_high[limb*LIMB_W+HALF_W+:LIMB_W] = x_limb_q[limb][LIMB_W-1:HALF_W]
          * y_factor[HALF_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (busy_q) begin
      even_q       <= even;
      odd_q        <= odd;
      cross_low_q  <= cross_low;
      cross_high_q <= cross_high;
    end
  end

  // accumulation, acc * 2^16 + row
  function automatic logic [ACC_W-1:0] majority(logic [ACC_W-1:0] a, logic [ACC_W-1:0] b,
                                                logic [ACC_W-1:0] c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  assign shifted_sum   = sum_q << LIMB_W;
  assign shifted_carry = carry_q << LIMB_W;

  assign first_sum     = shifted_sum ^ shifted_carry ^ even_q;
  assign first_carry   = majority(shifted_sum, shifted_carry, even_q) << 1;
  assign second_sum    = odd_q ^ cross_low_q ^ cross_high_q;
  assign second_carry  = majority(odd_q, cross_low_q, cross_high_q) << 1;
  assign third_sum     = first_sum ^ first_carry ^ second_sum;
  assign third_carry   = majority(first_sum, first_carry, second_sum) << 1;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      sum_q   <= '0;
      carry_q <= '0;
    end else if (row_valid_q) begin
      sum_q   <= third_sum ^ third_carry ^ second_carry;
      carry_q <= majority(third_sum, third_carry, second_carry) << 1;
    end
  end

  assign done_o  = done_q;
  assign sum_o   = sum_q;
  assign carry_o = carry_q;

  `KT_ASSERT(start_when_idle, start_i |-> !busy_q && !row_valid_q)
  `KT_ASSERT(rows_in_range, start_i |-> (rows_i != '0 && 32'(rows_i) <= LIMBS))

endmodule
