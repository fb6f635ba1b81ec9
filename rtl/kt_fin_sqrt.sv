`include "kt_assert.svh"

// Integer square root by radix-2 SRT with a carry-save residual, two root digits per cycle.
// Each digit of {-1, 0, 1} is chosen from five leading bits of the residual, and on-the-fly
// conversion keeps the root s and s - 1, so no step waits on a carry chain. After the last
// digit the residual's sign is resolved in three 20-bit pieces, which picks s or s - 1 as the
// floor root, and carry-free zero tests tell whether the radicand was a square.
module kt_fin_sqrt #(
  parameter int unsigned RADICAND_W = 112
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    start_i,
  input  logic [  RADICAND_W-1:0] radicand_i,
  output logic                    done_o,
  output logic [RADICAND_W/2-1:0] root_o,
  output logic                    inexact_o
);

  localparam int unsigned ROOT_W = RADICAND_W / 2;
  localparam int unsigned STEPS = ROOT_W / 2;
  // The residual r = X - s^2 is kept at the weight of the root's last digit, with four bits
  // above the radicand's top for its sign and range. The radicand bits below wait in low_q and
  // enter at the bottom, one per digit.
  localparam int unsigned RESIDUAL_W = ROOT_W + 4;
  localparam int unsigned ESTIMATE_W = 5;
  localparam int unsigned GUESS_W = ESTIMATE_W + 1;
  localparam int unsigned CHUNKS = 3;
  localparam int unsigned CHUNK_W = RESIDUAL_W / CHUNKS;
  localparam int unsigned CYCLES = STEPS + CHUNKS;
  localparam int unsigned COUNT_W = $clog2(CYCLES + 1);

  if (ROOT_W % 2 != 0 || RESIDUAL_W % CHUNKS != 0) begin : g_width_check
    $error("kt_fin_sqrt: the root must be a whole number of digit pairs and of pieces");
  end

  typedef struct packed {
    logic [RESIDUAL_W-1:0] sum;
    logic [RESIDUAL_W-1:0] carry;
    logic [ROOT_W:0]       root;
    logic [ROOT_W:0]       root_minus;
    logic [ROOT_W-1:0]     unit;
  } state_t;

  logic                  busy_q;
  logic [   COUNT_W-1:0] left_q;
  logic                  done_q;
  logic                  iterating;
  logic                  resolving;
  logic                  resolve_first;
  logic                  resolve_last;
  logic                  prescale;
  logic                  prescale_q;
  logic [  RADICAND_W-1:0] scaled;
  logic [    ROOT_W-1:0] low_q;
  state_t                state_q;
  logic [ESTIMATE_W-1:0] first_estimate;
  logic                  first_plus;
  logic                  first_minus;
  state_t                first_step;
  logic [2:0][ESTIMATE_W-1:0] second_estimates;
  logic [ESTIMATE_W-1:0] second_estimate;
  state_t                second_step;

  // sign and zero tests
  logic [   CHUNK_W:0] piece;
  logic                chain_q;
  logic [RESIDUAL_W-1:0] correction;
  logic [RESIDUAL_W-1:0] corrected_sum;
  logic [RESIDUAL_W-1:0] corrected_carry;
  logic                zero;
  logic                corrected_zero;
  logic                zero_q;
  logic                corrected_zero_q;
  logic                negative;
  logic [    ROOT_W:0] floor_root;
  logic [  ROOT_W-1:0] root_q;
  logic                inexact_q;

  // five leading bits of 2r, which choose the digit: 1 from 0 up, 0 at -1/2, -1 below
  function automatic logic [ESTIMATE_W-1:0] estimate_of(logic [ESTIMATE_W-1:0] sum_top,
                                                        logic [ESTIMATE_W-1:0] carry_top);
    return sum_top + carry_top;
  endfunction

  function automatic logic plus_of(logic [ESTIMATE_W-1:0] estimate);
    return !estimate[ESTIMATE_W-1];
  endfunction

  function automatic logic minus_of(logic [ESTIMATE_W-1:0] estimate);
    return estimate[ESTIMATE_W-1] && estimate != '1;
  endfunction

  // -(2s + u) is added as its complement plus one, the one in the carry's free bottom bit,
  // and 2s - u as 2(s - 1) + 3u, which needs no carry
  function automatic logic [RESIDUAL_W-1:0] subtrahend_of(logic [ROOT_W:0] partial,
                                                          logic [ROOT_W:0] partial_minus,
                                                          logic [ROOT_W-1:0] weight, logic plus,
                                                          logic minus);
    if (plus) begin
      return ~(RESIDUAL_W'({partial, 1'b0}) | RESIDUAL_W'(weight));
    end else if (minus) begin
      return RESIDUAL_W'({partial_minus, 1'b0}) | RESIDUAL_W'({weight, 1'b0})
          | RESIDUAL_W'(weight);
    end
    return '0;
  endfunction

  // one digit: r' = 2r + b - d (2s + d) at the new digit's weight, s' = 2s + d
  function automatic state_t iterate(state_t current, logic incoming, logic plus, logic minus);
    state_t                next;
    logic [RESIDUAL_W-1:0] doubled_sum;
    logic [RESIDUAL_W-1:0] doubled_carry;
    logic [RESIDUAL_W-1:0] subtrahend;
    logic [RESIDUAL_W-2:0] majority;

    doubled_sum = {current.sum[RESIDUAL_W-2:0], incoming};
    doubled_carry = {current.carry[RESIDUAL_W-2:0], 1'b0};
    subtrahend = subtrahend_of(current.root, current.root_minus, current.unit, plus, minus);
    majority = (doubled_sum[RESIDUAL_W-2:0] & doubled_carry[RESIDUAL_W-2:0])
        | (doubled_sum[RESIDUAL_W-2:0] & subtrahend[RESIDUAL_W-2:0])
        | (doubled_carry[RESIDUAL_W-2:0] & subtrahend[RESIDUAL_W-2:0]);
    next.sum = doubled_sum ^ doubled_carry ^ subtrahend;
    next.carry = {majority, plus};

    // on-the-fly conversion
    if (plus) begin
      next.root       = current.root | (ROOT_W + 1)'(current.unit);
      next.root_minus = current.root;
    end else if (minus) begin
      next.root       = current.root_minus | (ROOT_W + 1)'(current.unit);
      next.root_minus = current.root_minus;
    end else begin
      next.root       = current.root;
      next.root_minus = current.root_minus | (ROOT_W + 1)'(current.unit);
    end
    next.unit = current.unit >> 1;
    return next;
  endfunction

  // Radicands below 2^(RADICAND_W - 2) are taken times four, so that the digit choice sees a
  // root of at least one half, and the root is halved at the end. Both keep the floor root
  // and its exactness.
  assign prescale = radicand_i[RADICAND_W-1-:2] == '0;
  assign scaled   = prescale ? radicand_i << 2 : radicand_i;

  assign iterating     = busy_q && left_q > COUNT_W'(CHUNKS);
  assign resolving     = busy_q && left_q <= COUNT_W'(CHUNKS);
  assign resolve_first = busy_q && left_q == COUNT_W'(CHUNKS);
  assign resolve_last  = busy_q && left_q == COUNT_W'(1);

  // Two digits a cycle. The second digit's estimate is formed for each choice of the first and
  // picked by it, so that the first digit's fanout to the whole residual stays off its path.
  assign first_estimate = estimate_of(state_q.sum[RESIDUAL_W-2-:ESTIMATE_W],
                                      state_q.carry[RESIDUAL_W-2-:ESTIMATE_W]);
  assign first_plus = plus_of(first_estimate);
  assign first_minus = minus_of(first_estimate);
  assign first_step = iterate(state_q, low_q[ROOT_W-1], first_plus, first_minus);

  // the leading bits of the first digit's sum and carry for d = 1, 0 and -1
  for (genvar choice = 0; choice < 3; choice++) begin : g_speculate
    logic [RESIDUAL_W-1:0] subtrahend;
    logic [ GUESS_W-1:0] doubled_sum;
    logic [ GUESS_W-1:0] doubled_carry;
    logic [ GUESS_W-1:0] guess_sum;
    logic [ GUESS_W-1:0] guess_majority;
    logic                unused_bits;

    assign subtrahend = subtrahend_of(state_q.root, state_q.root_minus, state_q.unit, choice == 0,
                                      choice == 2);
    assign doubled_sum = state_q.sum[RESIDUAL_W-3-:GUESS_W];
    assign doubled_carry = state_q.carry[RESIDUAL_W-3-:GUESS_W];
    assign guess_sum = doubled_sum ^ doubled_carry ^ subtrahend[RESIDUAL_W-2-:GUESS_W];
    assign guess_majority = (doubled_sum & doubled_carry)
        | (doubled_sum & subtrahend[RESIDUAL_W-2-:GUESS_W])
        | (doubled_carry & subtrahend[RESIDUAL_W-2-:GUESS_W]);
    assign second_estimates[choice] = estimate_of(guess_sum[GUESS_W-1:1],
                                                  guess_majority[GUESS_W-2:0]);
    assign unused_bits = ^{subtrahend[RESIDUAL_W-1], subtrahend[RESIDUAL_W-GUESS_W-2:0],
                           guess_sum[0], guess_majority[GUESS_W-1]};
  end

  assign second_estimate = first_plus ? second_estimates[0]
      : first_minus ? second_estimates[2] : second_estimates[1];
  assign second_step = iterate(first_step, low_q[ROOT_W-2], plus_of(second_estimate),
                               minus_of(second_estimate));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      left_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= resolve_last;
      if (start_i) begin
        busy_q <= 1'b1;
        left_q <= COUNT_W'(CYCLES);
      end else if (busy_q) begin
        left_q <= left_q - 1'b1;
        if (resolve_last) busy_q <= 1'b0;
      end
    end
  end

  // r starts as X - 4^ROOT_W, which is s = 1 before the first digit
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      prescale_q         <= prescale;
      low_q              <= scaled[ROOT_W-1:0];
      state_q.sum        <= {4'b1111, scaled[RADICAND_W-1:ROOT_W]};
      state_q.carry      <= '0;
      state_q.root       <= {1'b1, ROOT_W'(0)};
      state_q.root_minus <= '0;
      state_q.unit       <= {1'b1, (ROOT_W - 1)'(0)};
    end else if (iterating) begin
      low_q   <= low_q << 2;
      state_q <= second_step;
    end else if (resolving) begin
      state_q.sum   <= state_q.sum >> CHUNK_W;
      state_q.carry <= state_q.carry >> CHUNK_W;
    end
  end

  // r == 0 and r + 2s - 1 == 0, each from a + b == 0, which holds exactly when
  // a ^ b == (a | b) << 1 for a residual that fits its width. 2s - 1 is 2(s - 1) + 1.
  assign correction = RESIDUAL_W'({state_q.root_minus, 1'b1});
  assign corrected_sum = state_q.sum ^ state_q.carry ^ correction;
  assign corrected_carry = ((state_q.sum & state_q.carry) | (state_q.sum & correction)
      | (state_q.carry & correction)) << 1;
  assign zero = (state_q.sum ^ state_q.carry) == ((state_q.sum | state_q.carry) << 1);
  assign corrected_zero = (corrected_sum ^ corrected_carry)
      == ((corrected_sum | corrected_carry) << 1);

  // Sign in pieces, each with its carry from a flop. The residual shifts down a piece per
  // cycle, after the zero tests have read it.
  assign piece = {1'b0, state_q.sum[CHUNK_W-1:0]} + {1'b0, state_q.carry[CHUNK_W-1:0]}
      + (CHUNK_W + 1)'(chain_q);
  assign negative = piece[CHUNK_W-1];
  assign floor_root = negative ? state_q.root_minus : state_q.root;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      chain_q <= 1'b0;
    end else if (resolving) begin
      chain_q <= piece[CHUNK_W];
    end
    if (resolve_first) begin
      zero_q           <= zero;
      corrected_zero_q <= corrected_zero;
    end
    if (resolve_last) begin
      root_q    <= prescale_q ? floor_root[ROOT_W:1] : floor_root[ROOT_W-1:0];
      inexact_q <= negative ? !corrected_zero_q : !zero_q;
    end
  end

  assign done_o    = done_q;
  assign root_o    = root_q;
  assign inexact_o = inexact_q;

  `KT_ASSERT(start_when_idle, start_i |-> !busy_q)
  `KT_ASSERT(second_estimate_picked,
             iterating |-> second_estimate == estimate_of(
                 first_step.sum[RESIDUAL_W-2-:ESTIMATE_W], first_step.carry[RESIDUAL_W-2-:ESTIMATE_W]))
  // The divider hands over quotients of at least 2^(RADICAND_W - 3), so one prescale suffices.
  `KT_ASSERT(radicand_in_range, start_i |-> radicand_i[RADICAND_W-1-:3] != '0)
  `KT_ASSERT(root_minus_tracks_root,
             iterating |-> state_q.root_minus == state_q.root - (ROOT_W + 1)'({state_q.unit, 1'b0}))
  `KT_ASSERT(root_minus_at_end, resolving |-> state_q.root_minus == state_q.root - 1'b1)
  `KT_ASSERT(root_fits, resolve_last |-> !floor_root[ROOT_W])

endmodule
