// Operand normalization by leading-zero count, two register stages.
// The first stage counts leading zeros, the second shifts the operand left
// so that its highest set bit lands at the top, and reports that bit's index.
module kt_fin_norm #(
  parameter int unsigned WIDTH = 128,
  parameter int unsigned SEL_W = 2
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     valid_i,
  input  logic [        SEL_W-1:0] sel_i,
  input  logic [        WIDTH-1:0] value_i,
  output logic                     valid_o,
  output logic [        SEL_W-1:0] sel_o,
  output logic [        WIDTH-1:0] value_o,
  output logic [$clog2(WIDTH)-1:0] msb_o,
  output logic                     zero_o
);

  localparam int unsigned INDEX_W = $clog2(WIDTH);

  logic               count_valid_q;
  logic [  SEL_W-1:0] count_sel_q;
  logic [  WIDTH-1:0] count_value_q;
  logic [INDEX_W-1:0] count_q;
  logic               count_zero_q;

  logic               out_valid_q;
  logic [  SEL_W-1:0] out_sel_q;
  logic [  WIDTH-1:0] out_value_q;
  logic [INDEX_W-1:0] out_msb_q;
  logic               out_zero_q;

  logic [INDEX_W-1:0] leading_zeros;

  // leading zeros
  always_comb begin
    leading_zeros = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (value_i[bit_index]) leading_zeros = INDEX_W'(WIDTH - 1 - bit_index);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      count_valid_q <= valid_i;
      out_valid_q   <= count_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      count_sel_q   <= sel_i;
      count_value_q <= value_i;
      count_q       <= leading_zeros;
      count_zero_q  <= (value_i == '0);
    end
    if (count_valid_q) begin
      out_sel_q   <= count_sel_q;
      out_value_q <= count_value_q << count_q;
      out_msb_q   <= INDEX_W'(WIDTH - 1) - count_q;
      out_zero_q  <= count_zero_q;
    end
  end

  assign valid_o = out_valid_q;
  assign sel_o   = out_sel_q;
  assign value_o = out_value_q;
  assign msb_o   = out_msb_q;
  assign zero_o  = out_zero_q;

endmodule
