// Wrapped difference a - b over two register stages: the lower half and its borrow in the
// first, the upper half in the second, so that no carry chain is longer than half the width.
module kt_seq_sub #(
  parameter int unsigned WIDTH = 64
) (
  input  logic             clk_i,
  input  logic             valid_i,
  input  logic [WIDTH-1:0] a_i,
  input  logic [WIDTH-1:0] b_i,
  output logic [WIDTH-1:0] diff_o
);

  localparam int unsigned LOW_W = WIDTH / 2;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic              valid_q;
  logic              borrow;
  logic [ LOW_W-1:0] low;
  logic              borrow_q;
  logic [ LOW_W-1:0] low_q;
  logic [HIGH_W-1:0] a_high_q;
  logic [HIGH_W-1:0] b_high_q;

  assign {borrow, low} = {1'b0, a_i[LOW_W-1:0]} - {1'b0, b_i[LOW_W-1:0]};

  // The valid only gates the data registers, so it needs no reset.
  always_ff @(posedge clk_i) begin
    valid_q <= valid_i;
    if (valid_i) begin
      borrow_q <= borrow;
      low_q    <= low;
      a_high_q <= a_i[WIDTH-1:LOW_W];
      b_high_q <= b_i[WIDTH-1:LOW_W];
    end
    if (valid_q) begin
      diff_o <= {a_high_q - b_high_q - HIGH_W'(borrow_q), low_q};
    end
  end

endmodule
