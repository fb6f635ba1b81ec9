`include "kt_assert.svh"

// Counter that keeps its value and the value plus one, for a step without a carry chain in the
// path that decides it. The increment is split in two halves, and the high half takes its carry
// from a flop, because synthesis merges a split that has its carry from logic back into one chain.
module kt_seq_count #(
  parameter int unsigned             WIDTH = 32,
  parameter logic        [WIDTH-1:0] START = '0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             restart_i,
  input  logic             step_i,
  output logic [WIDTH-1:0] value_o,
  output logic [WIDTH-1:0] next_o
);

  localparam int unsigned LOW_W = WIDTH / 2;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;
  localparam logic [WIDTH-1:0] START_NEXT = START + 1'b1;
  localparam logic [LOW_W-1:0] LOW_LAST = {{(LOW_W - 1) {1'b1}}, 1'b0};

  logic [ LOW_W-1:0] next_low_q;
  logic [HIGH_W-1:0] next_high_q;
  logic              low_full_q;

  assign next_o = {next_high_q, next_low_q};

  // low_full_q is set while the low half of next_o is all ones
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_o     <= START;
      next_low_q  <= START_NEXT[LOW_W-1:0];
      next_high_q <= START_NEXT[WIDTH-1:LOW_W];
      low_full_q  <= &START_NEXT[LOW_W-1:0];
    end else if (restart_i) begin
      value_o     <= START;
      next_low_q  <= START_NEXT[LOW_W-1:0];
      next_high_q <= START_NEXT[WIDTH-1:LOW_W];
      low_full_q  <= &START_NEXT[LOW_W-1:0];
    end else if (step_i) begin
      value_o     <= next_o;
      next_low_q  <= next_low_q + 1'b1;
      next_high_q <= next_high_q + HIGH_W'(low_full_q);
      low_full_q  <= next_low_q == LOW_LAST;
    end
  end

  `KT_ASSERT(next_is_successor, next_o == value_o + 1'b1)
  `KT_ASSERT(low_full_matches, low_full_q == (&next_low_q))
  `KT_ASSERT_NEVER(step_overflow, step_i && !restart_i && value_o == '1)

endmodule
