`include "kt_assert.svh"

// Digit-recurrence divider with a carry-save partial remainder.
// Both operands are loaded normalized (top bit set) while the divider is idle,
// each in a cycle of its own, and after the start two cascaded radix-2 SRT
// stages per cycle retire two quotient digits of {-1, 0, 1}, each chosen from
// four leading bits of the remainder. On-the-fly conversion keeps the quotient
// and the quotient minus one. Afterwards the remainder's sign and zero tests
// are resolved in 64-bit pieces, which picks the floor quotient and tells
// whether the division was exact.
module kt_fin_div #(
  parameter int unsigned OPERAND_W = 128,
  parameter int unsigned QUOT_W    = 66,
  parameter int unsigned STEP_W    = 6
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 load_numer_i,
  input  logic [OPERAND_W-1:0] numer_i,
  input  logic                 load_denom_i,
  input  logic [OPERAND_W-1:0] denom_i,
  input  logic                 start_i,
  input  logic [   STEP_W-1:0] steps_i,
  output logic                 idle_o,
  output logic                 done_o,
  output logic [   QUOT_W-1:0] quot_o,
  output logic                 inexact_o
);

  // The remainder has three integer bits (sign, 2, 1) above OPERAND_W + 1
  // fraction bits. The numerator enters halved, so |w| <= d holds at once.
  localparam int unsigned REM_W = OPERAND_W + 4;
  localparam int unsigned STAGES = 2;
  localparam int unsigned PIECE_W = 64;
  localparam int unsigned PIECES = (REM_W + PIECE_W - 1) / PIECE_W;
  localparam int unsigned LAST_W = REM_W - PIECE_W * (PIECES - 1);
  localparam int unsigned PIECE_IDX_W = (PIECES > 1) ? $clog2(PIECES) : 1;
  localparam int unsigned ESTIMATE_W = 4;
  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUPS = PIECE_W / GROUP_W;

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_ITERATE,
    DIV_RESOLVE
  } div_state_e;

  typedef struct packed {
    logic [REM_W-1:0]  rem_sum;
    logic [REM_W-1:0]  rem_carry;
    logic [QUOT_W-1:0] quot;
    logic [QUOT_W-1:0] quot_minus;
  } step_t;

  // One radix-2 step. The digit is +1 when the estimate of 2w is at least 0,
  // 0 when it is -1/2 and -1 below it. Subtracting d adds ~d with a carry-in.
  function automatic step_t srt_step(step_t step_in, logic [REM_W-1:0] divisor);
    step_t                  step_out;
    logic  [     REM_W-1:0] sum_doubled;
    logic  [     REM_W-1:0] carry_doubled;
    logic  [     REM_W-1:0] addend;
    logic  [     REM_W-2:0] major;
    logic  [ESTIMATE_W-1:0] estimate;
    logic                   digit_pos;
    logic                   digit_neg;

    sum_doubled = {step_in.rem_sum[REM_W-2:0], 1'b0};
    carry_doubled = {step_in.rem_carry[REM_W-2:0], 1'b0};
    estimate = sum_doubled[REM_W-1-:ESTIMATE_W] + carry_doubled[REM_W-1-:ESTIMATE_W];
    digit_pos = !estimate[ESTIMATE_W-1];
    digit_neg = estimate[ESTIMATE_W-1] && (estimate != '1);

    addend = digit_pos ? ~divisor : (digit_neg ? divisor : '0);
    major  = (sum_doubled[REM_W-2:0] & carry_doubled[REM_W-2:0]) |
             (sum_doubled[REM_W-2:0] & addend[REM_W-2:0]) |
             (carry_doubled[REM_W-2:0] & addend[REM_W-2:0]);
    step_out.rem_sum = sum_doubled ^ carry_doubled ^ addend;
    step_out.rem_carry = {major, digit_pos};

    // on-the-fly conversion
    step_out.quot       = digit_neg ? {step_in.quot_minus[QUOT_W-2:0], 1'b1}
                                : {step_in.quot[QUOT_W-2:0], digit_pos};
    step_out.quot_minus = digit_pos ? {step_in.quot[QUOT_W-2:0], 1'b0}
                                : {step_in.quot_minus[QUOT_W-2:0], !digit_neg};
    return step_out;
  endfunction

  // Carry out of a + b + carry_in. Each 16-bit group tells whether it makes a carry or passes
  // one on, so no carry ripples through the whole piece.
  function automatic logic carry_out(logic [PIECE_W-1:0] a, logic [PIECE_W-1:0] b, logic carry_in);
    logic               carry;
    logic [GROUP_W : 0] group_sum;
    carry = carry_in;
    for (int group = 0; group < GROUPS; group++) begin
      group_sum = {1'b0, a[group*GROUP_W+:GROUP_W]} + {1'b0, b[group*GROUP_W+:GROUP_W]};
      carry     = group_sum[GROUP_W] || ((&group_sum[GROUP_W-1:0]) && carry);
    end
    return carry;
  endfunction

  div_state_e                   state_q;
  logic       [     STEP_W-1:0] steps_left_q;
  logic       [PIECE_IDX_W-1:0] piece_q;
  logic                         sum_carry_q;
  logic                         shifted_carry_q;
  logic                         test_carry_q;
  logic                         sum_zero_q;
  logic                         test_zero_q;
  logic                         done_q;

  logic       [      REM_W-1:0] rem_sum_q;
  logic       [      REM_W-1:0] rem_carry_q;
  logic       [      REM_W-1:0] divisor_q;
  logic       [     QUOT_W-1:0] quot_q;
  logic       [     QUOT_W-1:0] quot_minus_q;
  logic       [     QUOT_W-1:0] result_q;
  logic                         inexact_q;

  step_t                        stepped;

  logic       [    PIECE_W-1:0] piece_a;
  logic       [    PIECE_W-1:0] piece_b;
  logic       [    PIECE_W-1:0] piece_d;
  logic       [    PIECE_W-1:0] piece_xor;
  logic       [    PIECE_W-1:0] piece_major;
  logic       [    PIECE_W-1:0] piece_shift;
  logic       [    PIECE_W-2:0] piece_either;
  logic       [    PIECE_W-2:0] test_either;
  logic                         sum_carry;
  logic                         test_carry;
  logic       [     LAST_W-1:0] last_sum;
  logic       [    PIECE_W-1:0] piece_mask;
  logic                         last_piece;
  logic                         sum_zero;
  logic                         test_zero;
  logic                         negative;

  // recurrence stages
  always_comb begin
    stepped = '{
        rem_sum: rem_sum_q,
        rem_carry: rem_carry_q,
        quot: quot_q,
        quot_minus: quot_minus_q
    };
    for (int stage = 0; stage < STAGES; stage++) begin
      stepped = srt_step(stepped, divisor_q);
    end
  end

  // remainder resolution
  // The sum w and the test value w + d are resolved piece by piece from the
  // bottom. A negative w means the quotient is one too large, and then the
  // division is exact when w + d is zero. A piece of a + b + c is zero exactly
  // when a ^ b equals (a | b) shifted up with c below, which needs no carry
  // chain, so only the carry into the next piece goes through an adder.
  assign piece_a = PIECE_W'(rem_sum_q);
  assign piece_b = PIECE_W'(rem_carry_q);
  assign piece_d = PIECE_W'(divisor_q);
  assign piece_xor = piece_a ^ piece_b ^ piece_d;
  assign piece_major = (piece_a & piece_b) | (piece_a & piece_d) | (piece_b & piece_d);
  assign piece_shift = {piece_major[PIECE_W-2:0], shifted_carry_q};
  assign piece_either = piece_a[PIECE_W-2:0] | piece_b[PIECE_W-2:0];
  assign test_either = piece_xor[PIECE_W-2:0] | piece_shift[PIECE_W-2:0];
  assign sum_carry = carry_out(piece_a, piece_b, sum_carry_q);
  assign test_carry = carry_out(piece_xor, piece_shift, test_carry_q);
  assign last_sum = piece_a[LAST_W-1:0] + piece_b[LAST_W-1:0] + LAST_W'(sum_carry_q);

  assign last_piece = (piece_q == PIECE_IDX_W'(PIECES - 1));
  assign piece_mask = last_piece ? PIECE_W'({LAST_W{1'b1}}) : '1;
  assign sum_zero   = sum_zero_q &&
                      (((piece_a ^ piece_b) ^ {piece_either, sum_carry_q}) & piece_mask) == '0;
  assign test_zero  = test_zero_q &&
                      (((piece_xor ^ piece_shift) ^ {test_either, test_carry_q}) &
                       piece_mask) == '0;
  assign negative = last_sum[LAST_W-1];

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= DIV_IDLE;
      steps_left_q    <= '0;
      piece_q         <= '0;
      sum_carry_q     <= 1'b0;
      shifted_carry_q <= 1'b0;
      test_carry_q    <= 1'b0;
      sum_zero_q      <= 1'b0;
      test_zero_q     <= 1'b0;
      done_q          <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        DIV_IDLE: begin
          if (start_i) begin
            state_q      <= DIV_ITERATE;
            steps_left_q <= steps_i - 1'b1;
          end
        end
        DIV_ITERATE: begin
          steps_left_q <= steps_left_q - 1'b1;
          if (steps_left_q == '0) begin
            state_q         <= DIV_RESOLVE;
            piece_q         <= '0;
            sum_carry_q     <= 1'b0;
            shifted_carry_q <= 1'b0;
            test_carry_q    <= 1'b0;
            sum_zero_q      <= 1'b1;
            test_zero_q     <= 1'b1;
          end
        end
        DIV_RESOLVE: begin
          piece_q         <= piece_q + 1'b1;
          sum_carry_q     <= sum_carry;
          shifted_carry_q <= piece_major[PIECE_W-1];
          test_carry_q    <= test_carry;
          sum_zero_q      <= sum_zero;
          test_zero_q     <= test_zero;
          if (last_piece) begin
            state_q <= DIV_IDLE;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= DIV_IDLE;
      endcase
    end
  end

  // datapath
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      DIV_IDLE: begin
        if (load_numer_i) begin
          rem_sum_q   <= REM_W'(numer_i);
          rem_carry_q <= '0;
        end
        if (load_denom_i) divisor_q <= {3'b000, denom_i, 1'b0};
        if (start_i) begin
          quot_q       <= '0;
          quot_minus_q <= '1;
        end
      end
      DIV_ITERATE: begin
        rem_sum_q    <= stepped.rem_sum;
        rem_carry_q  <= stepped.rem_carry;
        quot_q       <= stepped.quot;
        quot_minus_q <= stepped.quot_minus;
      end
      DIV_RESOLVE: begin
        rem_sum_q   <= rem_sum_q >> PIECE_W;
        rem_carry_q <= rem_carry_q >> PIECE_W;
        divisor_q   <= divisor_q >> PIECE_W;
        if (last_piece) begin
          result_q  <= negative ? quot_minus_q : quot_q;
          inexact_q <= negative ? !test_zero : !sum_zero;
        end
      end
      default: ;
    endcase
  end

  assign idle_o    = (state_q == DIV_IDLE);
  assign done_o    = done_q;
  assign quot_o    = result_q;
  assign inexact_o = inexact_q;

`ifndef SYNTHESIS
  // the group carries against plain sums
  logic [PIECE_W:0] plain_sum;
  logic [PIECE_W:0] plain_test;
  assign plain_sum  = {1'b0, piece_a} + {1'b0, piece_b} + (PIECE_W + 1)'(sum_carry_q);
  assign plain_test = {1'b0, piece_xor} + {1'b0, piece_shift} + (PIECE_W + 1)'(test_carry_q);

  logic carries_match;
  assign carries_match = sum_carry == plain_sum[PIECE_W] && test_carry == plain_test[PIECE_W]
                       && negative == plain_sum[LAST_W-1];
`endif

  `KT_ASSERT(start_when_idle, start_i |-> (state_q == DIV_IDLE))
  `KT_ASSERT(load_when_idle, (load_numer_i || load_denom_i) |-> (state_q == DIV_IDLE))
  `KT_ASSERT(normalized_divisor, start_i |-> divisor_q[OPERAND_W])
  `KT_ASSERT(operands_before_start, start_i |-> !(load_numer_i || load_denom_i))
  `KT_ASSERT(carries_exact, state_q == DIV_RESOLVE |-> carries_match)
  `KT_ASSERT(steps_in_range, start_i |-> (steps_i != '0 && 32'(steps_i) * STAGES <= QUOT_W))

endmodule
