`include "kt_assert.svh"

// Integer square root by digit recurrence, one root bit per cycle.
// Each step brings down two radicand bits and subtracts the trial 4s + 1
// from the partial remainder, which keeps every step to one narrow subtract.
// The root is the floor of the exact root, and a nonzero final remainder
// tells that the radicand was not a square.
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
  localparam int unsigned REM_W = ROOT_W + 4;
  localparam int unsigned COUNT_W = $clog2(ROOT_W + 1);

  logic                  busy_q;
  logic [   COUNT_W-1:0] left_q;
  logic                  done_q;
  logic [RADICAND_W-1:0] radicand_q;
  logic [    ROOT_W-1:0] root_q;
  logic [     REM_W-1:0] rem_q;

  logic [     REM_W-1:0] brought;
  logic [     REM_W-1:0] trial;
  logic [       REM_W:0] difference;
  logic                  fits;

  // one step
  assign brought    = {rem_q[REM_W-3:0], radicand_q[RADICAND_W-1-:2]};
  assign trial      = {{(REM_W - ROOT_W - 2) {1'b0}}, root_q, 2'b01};
  assign difference = {1'b0, brought} - {1'b0, trial};
  assign fits       = !difference[REM_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      left_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= busy_q && (left_q == COUNT_W'(1));
      if (start_i) begin
        busy_q <= 1'b1;
        left_q <= COUNT_W'(ROOT_W);
      end else if (busy_q) begin
        left_q <= left_q - 1'b1;
        if (left_q == COUNT_W'(1)) busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      radicand_q <= radicand_i;
      root_q     <= '0;
      rem_q      <= '0;
    end else if (busy_q) begin
      radicand_q <= radicand_q << 2;
      root_q     <= {root_q[ROOT_W-2:0], fits};
      rem_q      <= fits ? difference[REM_W-1:0] : brought;
    end
  end

  assign done_o    = done_q;
  assign root_o    = root_q;
  assign inexact_o = (rem_q != '0);

  `KT_ASSERT(start_when_idle, start_i |-> !busy_q)
  // The remainder stays at most 2 * root, so its top bits never carry anything.
  `KT_ASSERT(remainder_bounded, busy_q |-> rem_q[REM_W-1:REM_W-2] == '0)

endmodule
