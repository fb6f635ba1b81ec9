`include "kt_assert.svh"

// Integer square root by digit recurrence, two root bits per cycle.
// Each step brings down four radicand bits and picks the largest radix-4
// digit d whose trial d * (8s + d) fits the partial remainder, with the three
// trials subtracted side by side. The root is the floor of the exact root, and
// a nonzero final remainder tells that the radicand was not a square.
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
  localparam int unsigned REM_W = ROOT_W + 6;
  localparam int unsigned COUNT_W = $clog2(STEPS + 1);

  if (ROOT_W % 2 != 0) begin : g_width_check
    $error("kt_fin_sqrt: the radicand must be a whole number of radix-4 digit pairs");
  end

  logic                  busy_q;
  logic [   COUNT_W-1:0] left_q;
  logic                  done_q;
  logic [RADICAND_W-1:0] radicand_q;
  logic [    ROOT_W-1:0] root_q;
  logic [     REM_W-1:0] rem_q;
  // three times the root plus one, so that 24s + 9 is 8 * (3s + 1) + 1, and its neighbours
  logic [     REM_W-1:0] thrice_q;
  logic [     REM_W-1:0] thrice_plus_q;
  logic [     REM_W-1:0] thrice_minus_q;

  logic [     REM_W-1:0] brought;
  logic [     REM_W-1:0] trial          [4];
  logic [       REM_W:0] difference     [4];
  logic [           1:0] digit;

  // one step: s' = 4s + d and r' = 16r + b - d * (8s + d)
  assign brought  = {rem_q[REM_W-5:0], radicand_q[RADICAND_W-1-:4]};
  assign trial[0] = '0;
  assign trial[1] = REM_W'({root_q, 3'b001});
  assign trial[2] = REM_W'({root_q, 4'b0100});
  assign trial[3] = {thrice_q[REM_W-4:0], 3'b001};

  always_comb begin
    digit = '0;
    for (int candidate = 0; candidate < 4; candidate++) begin
      difference[candidate] = {1'b0, brought} - {1'b0, trial[candidate]};
      if (!difference[candidate][REM_W]) digit = 2'(candidate);
    end
  end

  // next 3s + 1 and its neighbours
  // The new value is 4t + 3d - 3 for t = 3s + 1. Since 4t + j is 4(t - 1), 4t or 4(t + 1) plus
  // j mod 4 for every j from -4 to 7, we keep t - 1 and t + 1 in registers too and update all
  // three by selection. An increment of t here became a 60-bit ripple chain in synthesis.
  logic [REM_W-1:0] thrice_next;
  logic [REM_W-1:0] thrice_plus_next;
  logic [REM_W-1:0] thrice_minus_next;
  logic [REM_W-3:0] below;
  logic [REM_W-3:0] same;
  logic [REM_W-3:0] above;

  assign below = thrice_minus_q[REM_W-3:0];
  assign same  = thrice_q[REM_W-3:0];
  assign above = thrice_plus_q[REM_W-3:0];

  always_comb begin
    unique case (digit)
      2'd0: begin
        thrice_next       = {below, 2'd1};
        thrice_plus_next  = {below, 2'd2};
        thrice_minus_next = {below, 2'd0};
      end
      2'd1: begin
        thrice_next       = {same, 2'd0};
        thrice_plus_next  = {same, 2'd1};
        thrice_minus_next = {below, 2'd3};
      end
      2'd2: begin
        thrice_next       = {same, 2'd3};
        thrice_plus_next  = {above, 2'd0};
        thrice_minus_next = {same, 2'd2};
      end
      default: begin
        thrice_next       = {above, 2'd2};
        thrice_plus_next  = {above, 2'd3};
        thrice_minus_next = {above, 2'd1};
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      left_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= busy_q && (left_q == COUNT_W'(1));
      if (start_i) begin
        busy_q <= 1'b1;
        left_q <= COUNT_W'(STEPS);
      end else if (busy_q) begin
        left_q <= left_q - 1'b1;
        if (left_q == COUNT_W'(1)) busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      radicand_q     <= radicand_i;
      root_q         <= '0;
      rem_q          <= '0;
      thrice_q       <= REM_W'(1);
      thrice_plus_q  <= REM_W'(2);
      thrice_minus_q <= '0;
    end else if (busy_q) begin
      radicand_q     <= radicand_q << 4;
      root_q         <= {root_q[ROOT_W-3:0], digit};
      rem_q          <= difference[digit][REM_W-1:0];
      thrice_q       <= thrice_next;
      thrice_plus_q  <= thrice_plus_next;
      thrice_minus_q <= thrice_minus_next;
    end
  end

  assign done_o    = done_q;
  assign root_o    = root_q;
  assign inexact_o = (rem_q != '0);

  `KT_ASSERT(start_when_idle, start_i |-> !busy_q)
  // The remainder stays at most 2s, so its top bits never carry anything.
  `KT_ASSERT(remainder_bounded, busy_q |-> rem_q <= REM_W'({root_q, 1'b0}))
  `KT_ASSERT(thrice_tracks_root, busy_q |-> thrice_q == REM_W'(3) * REM_W'(root_q) + REM_W'(1))
  `KT_ASSERT(thrice_neighbours,
             busy_q |-> thrice_plus_q == thrice_q + 1'b1 && thrice_minus_q == thrice_q - 1'b1)

endmodule
