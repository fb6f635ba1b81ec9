// Equivalence miter for mutant M021: kt_fin_div against its copy with the fault, at the widths
// of kt_fin_unit and under the operand order that kt_fin_unit follows
// proof engine: smtbmc bitwuzla
// proof depth: 4
module equiv_M021
  import kt_fin_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  input logic              load_numer_i,
  input logic [WIDE_W-1:0] numer_i,
  input logic              load_denom_i,
  input logic [WIDE_W-1:0] denom_i,
  input logic              start_i,
  input logic [       5:0] steps_i
);

  typedef struct packed {
    logic              idle;
    logic              done;
    logic [QUOT_W-1:0] quot;
    logic              inexact;
  } div_out_t;

  div_out_t gold;
  div_out_t fault;
  logic     started = 1'b0;
  logic     numer_q = 1'b0;
  logic     numer_before_q = 1'b0;
  logic     denom_q = 1'b0;
  logic     divided_q = 1'b0;
  logic     numer_seen_q = 1'b0;
  logic     denom_seen_q = 1'b0;

// one copy of the unit, u_gold or u_fault
`define KT_DIV_COPY(MODULE, OUT) \
  MODULE #( \
    .OPERAND_W(WIDE_W), \
    .QUOT_W   (QUOT_W), \
    .STEP_W   (6) \
  ) u_``OUT ( \
    .clk_i       (clk_i), \
    .rst_ni      (rst_ni), \
    .load_numer_i(load_numer_i), \
    .numer_i     (numer_i), \
    .load_denom_i(load_denom_i), \
    .denom_i     (denom_i), \
    .start_i     (start_i), \
    .steps_i     (steps_i), \
    .idle_o      (OUT.idle), \
    .done_o      (OUT.done), \
    .quot_o      (OUT.quot), \
    .inexact_o   (OUT.inexact) \
  );

  `KT_DIV_COPY(kt_fin_div, gold)
  `KT_DIV_COPY(kt_fin_div_mutant, fault)

  // both copies start in reset, then see any input sequence that keeps the operand order
  always_ff @(posedge clk_i) begin
    started        <= 1'b1;
    numer_q        <= load_numer_i;
    numer_before_q <= numer_q;
    denom_q        <= load_denom_i;
    if (gold.done) divided_q <= 1'b1;
    if (load_numer_i) numer_seen_q <= 1'b1;
    if (load_denom_i) denom_seen_q <= 1'b1;
  end

  // Operands load only while the divider is idle and never with the start, as the divider's
  // own assertions require. kt_fin_unit also loads the numerator two cycles before every start
  // and the denominator in the cycle just before it, because its normalizer hands them over in
  // that order and QUO_NORM moves to QUO_CHOOSE on the denominator. The fault relies on that
  // idle cycle before the start.
  always_comb begin
    if (!started) assume (!rst_ni);
    if (load_numer_i || load_denom_i) assume (gold.idle && !start_i);
    if (start_i) assume (numer_before_q && denom_q);
  end

  // The quotient and its flag hold no value before the first division ends, and kt_fin_unit
  // reads them only with done.
  always_ff @(posedge clk_i) begin
    if (started) begin
      assert (gold.idle == fault.idle && gold.done == fault.done);
      if (divided_q) assert (gold.quot == fault.quot && gold.inexact == fault.inexact);
    end
  end

  // Induction also needs the copies' state to match: the control always, the operands once
  // loaded, and the quotient while a division runs. In the idle cycle after a denominator load
  // the fault has cleared its quotient, which is what the start expects.
  always_comb begin
    if (started) begin
      assert (u_gold.state_q == u_fault.state_q && u_gold.steps_left_q == u_fault.steps_left_q);
      assert (u_gold.piece_q == u_fault.piece_q && u_gold.done_q == u_fault.done_q);
      assert (u_gold.sum_carry_q == u_fault.sum_carry_q);
      assert (u_gold.shifted_carry_q == u_fault.shifted_carry_q);
      assert (u_gold.test_carry_q == u_fault.test_carry_q);
      assert (u_gold.sum_zero_q == u_fault.sum_zero_q && u_gold.test_zero_q == u_fault.test_zero_q);
      if (numer_seen_q) begin
        assert (u_gold.rem_sum_q == u_fault.rem_sum_q && u_gold.rem_carry_q == u_fault.rem_carry_q);
      end
      if (denom_seen_q) assert (u_gold.divisor_q == u_fault.divisor_q);
      if (!gold.idle) begin
        assert (numer_seen_q && denom_seen_q);
        assert (u_gold.quot_q == u_fault.quot_q && u_gold.quot_minus_q == u_fault.quot_minus_q);
      end
      if (denom_q) assert (u_fault.quot_q == '0 && u_fault.quot_minus_q == '1);
      if (divided_q) assert (u_gold.result_q == u_fault.result_q);
    end
  end

endmodule
