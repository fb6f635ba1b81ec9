`include "kt_assert.svh"

// Limb-serial multiplier of the regression and statistics sums. It starts one 16x16 partial
// product per cycle, in column order, and forms each from four registered 8x8 quarters. Each
// column sum is kept as a 16-bit low half and a high half whose carries between them come from
// flops, so no carry chain is longer than the high half. The operands are read from the cycle
// after start_i until busy_o falls and must hold still meanwhile, and the top digit is written
// one cycle after busy_o falls, which settled_o shows.
module kt_lsq_mul
  import kt_pkg::*;
#(
  parameter int unsigned A_LIMBS = 3,
  parameter int unsigned B_LIMBS = 4
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  logic                                    start_i,
  input  logic [          A_LIMBS*LSQ_LIMB_W-1:0] a_i,
  input  logic [          B_LIMBS*LSQ_LIMB_W-1:0] b_i,
  input  logic [                  LSQ_LIMB_W-1:0] a_low_i,
  input  logic [                  LSQ_LIMB_W-1:0] b_low_i,
  output logic                                    busy_o,
  output logic                                    settled_o,
  output logic [(A_LIMBS+B_LIMBS)*LSQ_LIMB_W-1:0] product_o
);

  localparam int unsigned LIMB_W = LSQ_LIMB_W;
  localparam int unsigned INDEX_W = 4;
  localparam int unsigned SELECT_W = (1 << INDEX_W) * LIMB_W;
  localparam int unsigned COLUMNS = A_LIMBS + B_LIMBS - 1;
  localparam int unsigned PRODUCT_W = (A_LIMBS + B_LIMBS) * LIMB_W;
  // A column holds at most min(A, B) partial products plus the carry of the one below. With at
  // most 16 columns that is at most 8 products, so the high half needs 4 bits above a limb.
  localparam int unsigned HIGH_W = LIMB_W + 4;

  localparam logic [INDEX_W-1:0] A_LAST = INDEX_W'(A_LIMBS - 1);
  localparam logic [INDEX_W-1:0] B_LAST = INDEX_W'(B_LIMBS - 1);
  localparam logic [INDEX_W-1:0] COLUMN_LAST = INDEX_W'(COLUMNS - 1);

  if (COLUMNS > (1 << INDEX_W)) begin : g_size_check
    $error("kt_lsq_mul: at most 16 columns");
  end

  logic                 issue_q;
  logic [  INDEX_W-1:0] column_q;
  logic [  INDEX_W-1:0] column_d;
  logic [  INDEX_W-1:0] a_index_q;
  logic [  INDEX_W-1:0] a_index_d;
  logic [  INDEX_W-1:0] b_index;
  logic [  INDEX_W-1:0] b_index_d;
  logic [  INDEX_W-1:0] a_first_next;
  logic [  INDEX_W-1:0] a_last;
  logic                 column_end;
  logic                 product_end;
  logic [   LIMB_W-1:0] a_limb_q;
  logic [   LIMB_W-1:0] b_limb_q;

  logic                 partial_valid_q;
  logic                 partial_column_end_q;
  logic                 partial_end_q;
  logic [  INDEX_W-1:0] partial_column_q;
  logic [ 2*LIMB_W-1:0] partial_q;

  logic [   LIMB_W-1:0] low_q;
  logic                 carry_in_q;
  logic [   HIGH_W-1:0] high_q;
  logic                 carry_up_q;
  logic [     LIMB_W:0] low_sum;
  logic [   HIGH_W-1:0] high_sum;
  logic                 top_pending_q;
  logic [PRODUCT_W-1:0] product_q;

  // partial product order
  assign a_last       = (column_q < A_LAST) ? column_q : A_LAST;
  assign a_first_next = (column_q + 1'b1 > B_LAST) ? column_q + 1'b1 - B_LAST : '0;
  assign column_end   = a_index_q == a_last;
  assign product_end  = column_end && column_q == COLUMN_LAST;

  always_comb begin
    column_d  = column_q;
    a_index_d = a_index_q;
    if (start_i) begin
      column_d  = '0;
      a_index_d = '0;
    end else if (issue_q && !product_end) begin
      if (column_end) begin
        column_d  = column_q + 1'b1;
        a_index_d = a_first_next;
      end else begin
        a_index_d = a_index_q + 1'b1;
      end
    end
  end

  assign b_index   = column_q - a_index_q;
  assign b_index_d = column_d - a_index_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q   <= 1'b0;
      column_q  <= '0;
      a_index_q <= '0;
    end else begin
      issue_q   <= start_i || (issue_q && !product_end);
      column_q  <= column_d;
      a_index_q <= a_index_d;
    end
  end

  // limb selects
  // The first partial product takes the low limbs given with start_i, because the operands
  // themselves are only valid from the next cycle.
  logic [SELECT_W-1:0] a_padded;
  logic [SELECT_W-1:0] b_padded;

  assign a_padded = SELECT_W'(a_i);
  assign b_padded = SELECT_W'(b_i);

  always_ff @(posedge clk_i) begin
    a_limb_q <= start_i ? a_low_i : a_padded[a_index_d*LIMB_W+:LIMB_W];
    b_limb_q <= start_i ? b_low_i : b_padded[b_index_d*LIMB_W+:LIMB_W];
  end

  // 16x16 multiply in four 8x8 quarters
  // A 16x16 multiply between flops, and also a 16x8 one, came out slower than the clock at the
  // slow corner in synthesis. The four 8x8 quarters are therefore registered and added in the
  // next cycle, at the cost of one cycle per product.
  localparam int unsigned HALF_W = LIMB_W / 2;

  logic               quarter_valid_q;
  logic               quarter_column_end_q;
  logic               quarter_end_q;
  logic [INDEX_W-1:0] quarter_column_q;
  logic [ LIMB_W-1:0] low_low_q;
  logic [ LIMB_W-1:0] low_high_q;
  logic [ LIMB_W-1:0] high_low_q;
  logic [ LIMB_W-1:0] high_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quarter_valid_q <= 1'b0;
      partial_valid_q <= 1'b0;
      top_pending_q   <= 1'b0;
    end else begin
      quarter_valid_q <= issue_q;
      partial_valid_q <= quarter_valid_q;
      top_pending_q   <= partial_valid_q && partial_end_q;
    end
  end

  // qualified by the valid flags, so no reset
  always_ff @(posedge clk_i) begin
    low_low_q            <= a_limb_q[HALF_W-1:0] * b_limb_q[HALF_W-1:0];
    low_high_q           <= a_limb_q[HALF_W-1:0] * b_limb_q[LIMB_W-1:HALF_W];
    high_low_q           <= a_limb_q[LIMB_W-1:HALF_W] * b_limb_q[HALF_W-1:0];
    high_high_q          <= a_limb_q[LIMB_W-1:HALF_W] * b_limb_q[LIMB_W-1:HALF_W];
    quarter_column_end_q <= column_end;
    quarter_end_q        <= product_end;
    quarter_column_q     <= column_q;
  end

  // sum of the quarters
  always_ff @(posedge clk_i) begin
    partial_q <= {high_high_q, low_low_q} + {HALF_W'(0), low_high_q, HALF_W'(0)}
        + {HALF_W'(0), high_low_q, HALF_W'(0)};
    partial_column_end_q <= quarter_column_end_q;
    partial_end_q <= quarter_end_q;
    partial_column_q <= quarter_column_q;
  end

  // split column sums
  // One 36-bit column sum with the partial product added in a cycle was the slowest path of
  // both units in synthesis. The low half therefore takes the carry of the previous column as its
  // carry in, and the high half takes the low half's carry a cycle late.
  assign low_sum  = {1'b0, low_q} + {1'b0, partial_q[LIMB_W-1:0]} + (LIMB_W + 1)'(carry_in_q);
  assign high_sum = high_q + HIGH_W'(partial_q[2*LIMB_W-1:LIMB_W]) + HIGH_W'(carry_up_q);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      low_q      <= '0;
      carry_in_q <= 1'b0;
      high_q     <= '0;
      carry_up_q <= 1'b0;
    end else if (partial_valid_q && partial_column_end_q) begin
      low_q      <= high_sum[LIMB_W-1:0];
      carry_in_q <= low_sum[LIMB_W];
      high_q     <= high_sum >> LIMB_W;
      carry_up_q <= 1'b0;
    end else if (partial_valid_q) begin
      low_q      <= low_sum[LIMB_W-1:0];
      carry_in_q <= 1'b0;
      high_q     <= high_sum;
      carry_up_q <= low_sum[LIMB_W];
    end
  end

  // digits
  // After the last column the next column's start value is the top digit. A new product can
  // start in the cycle that writes it, because the write reads the halves before start_i clears
  // them and the new product's first digit comes three cycles later.
  always_ff @(posedge clk_i) begin
    if (partial_valid_q && partial_column_end_q) begin
      product_q[partial_column_q*LIMB_W+:LIMB_W] <= low_sum[LIMB_W-1:0];
    end
    if (top_pending_q) begin
      product_q[PRODUCT_W-LIMB_W+:LIMB_W] <= low_q + LIMB_W'(carry_in_q);
    end
  end

  assign busy_o    = issue_q || quarter_valid_q || partial_valid_q;
  assign settled_o = !busy_o && !top_pending_q;
  assign product_o = product_q;

  `KT_ASSERT(start_when_idle, start_i |-> !busy_o)
  `KT_ASSERT(a_limb_selected, issue_q |-> a_limb_q == a_padded[a_index_q*LIMB_W+:LIMB_W])
  `KT_ASSERT(b_limb_selected, issue_q |-> b_limb_q == b_padded[b_index*LIMB_W+:LIMB_W])
  `KT_ASSERT(top_digit_fits, top_pending_q |-> (high_q == '0 && !(&low_q && carry_in_q)))
  `KT_ASSERT_KNOWN(busy_known, busy_o)

endmodule
