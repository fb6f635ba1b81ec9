`include "kt_assert.svh"

// Limb multiplier of a recurrence unit, producing x * y in carry-save form.
// One row per cycle multiplies every 16-bit limb of x by one limb of y, from
// the top limb of y down, and the next stage folds the row into the
// accumulator as acc * 2^16 + row with two levels of carry-save adders. The
// product must fit the accumulator, so no intermediate value wraps.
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
  logic [    ACC_W-1:0] low_q;
  logic [    ACC_W-1:0] high_q;
  logic [    ACC_W-1:0] sum_q;
  logic [    ACC_W-1:0] carry_q;

  logic [   LIMB_W-1:0] y_factor;
  logic [      X_W-1:0] y_aligned;
  logic [ 2*LIMB_W-1:0] product       [LIMBS];
  logic [    ACC_W-1:0] low;
  logic [    ACC_W-1:0] high;
  logic [    ACC_W-1:0] level_sum;
  logic [    ACC_W-1:0] level_carry;
  logic [    ACC_W-1:0] shifted_sum;
  logic [    ACC_W-1:0] shifted_carry;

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
  // The low halves of the products sit at their limbs and the high halves one
  // limb up, so a row is two vectors that need no adder.
  assign y_factor = y_limb_q[LIMBS-1];

  always_comb begin
    low  = '0;
    high = '0;
    for (int limb = 0; limb < LIMBS; limb++) begin
      product[limb]                 = x_limb_q[limb] * y_factor;
      low[limb*LIMB_W+:LIMB_W]      = product[limb][LIMB_W-1:0];
      high[(limb+1)*LIMB_W+:LIMB_W] = product[limb][2*LIMB_W-1:LIMB_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (busy_q) begin
      low_q  <= low;
      high_q <= high;
    end
  end

  // accumulation, acc * 2^16 + low + high
  assign shifted_sum = sum_q << LIMB_W;
  assign shifted_carry = carry_q << LIMB_W;
  assign level_sum = shifted_sum ^ shifted_carry ^ low_q;
  assign level_carry   = ((shifted_sum & shifted_carry) | (shifted_sum & low_q) |
                          (shifted_carry & low_q)) << 1;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      sum_q   <= '0;
      carry_q <= '0;
    end else if (row_valid_q) begin
      sum_q   <= level_sum ^ level_carry ^ high_q;
      carry_q <= ((level_sum & level_carry) | (level_sum & high_q) | (level_carry & high_q)) << 1;
    end
  end

  assign done_o  = done_q;
  assign sum_o   = sum_q;
  assign carry_o = carry_q;

  `KT_ASSERT(start_when_idle, start_i |-> !busy_q && !row_valid_q)
  `KT_ASSERT(rows_in_range, start_i |-> (rows_i != '0 && 32'(rows_i) <= LIMBS))

endmodule
