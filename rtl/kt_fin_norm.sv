`include "kt_assert.svh"

// Operand normalization by leading-zero count, two register stages.
// The first stage finds the highest nonzero chunk of CHUNK_W bits and the
// leading zeros inside every chunk. The second combines them into the count,
// shifts the operand left so that its highest set bit lands at the top, and
// reports that bit's index.
module kt_fin_norm #(
  parameter int unsigned WIDTH   = 128,
  parameter int unsigned SEL_W   = 2,
  parameter int unsigned CHUNK_W = 32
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
  localparam int unsigned CHUNKS = WIDTH / CHUNK_W;
  localparam int unsigned FINE_W = $clog2(CHUNK_W);

  if (WIDTH % CHUNK_W != 0 || (1 << FINE_W) != CHUNK_W) begin : g_width_check
    $error("kt_fin_norm: WIDTH must be a multiple of CHUNK_W, a power of two");
  end

  logic                           count_valid_q;
  logic [  SEL_W-1:0]             count_sel_q;
  logic [  WIDTH-1:0]             count_value_q;
  logic [ CHUNKS-1:0]             top_chunk_q;
  logic [ CHUNKS-1:0][FINE_W-1:0] chunk_zeros_q;
  logic                           count_zero_q;

  logic                           out_valid_q;
  logic [  SEL_W-1:0]             out_sel_q;
  logic [  WIDTH-1:0]             out_value_q;
  logic [INDEX_W-1:0]             out_msb_q;
  logic                           out_zero_q;

  // chunk flags and zeros inside each chunk
  logic [ CHUNKS-1:0]             chunk_set;
  logic [ CHUNKS-1:0]             top_chunk;
  logic [ CHUNKS-1:0][FINE_W-1:0] chunk_zeros;

  always_comb begin
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      chunk_set[chunk]   = (value_i[chunk*CHUNK_W+:CHUNK_W] != '0);
      chunk_zeros[chunk] = '0;
      for (int bit_index = 0; bit_index < CHUNK_W; bit_index++) begin
        if (value_i[chunk*CHUNK_W+bit_index]) begin
          chunk_zeros[chunk] = FINE_W'(CHUNK_W - 1 - bit_index);
        end
      end
    end
    top_chunk = '0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      if (chunk_set[chunk]) top_chunk = CHUNKS'(1) << chunk;
    end
  end

  // count and shift
  logic [INDEX_W-1:0] count;
  logic [  WIDTH-1:0] coarse_value;
  logic [ FINE_W-1:0] fine_zeros;

  always_comb begin
    count        = '0;
    coarse_value = '0;
    fine_zeros   = '0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      if (top_chunk_q[chunk]) begin
        count        = INDEX_W'((CHUNKS - 1 - chunk) * CHUNK_W) | INDEX_W'(chunk_zeros_q[chunk]);
        coarse_value = count_value_q << ((CHUNKS - 1 - chunk) * CHUNK_W);
        fine_zeros   = chunk_zeros_q[chunk];
      end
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
      top_chunk_q   <= top_chunk;
      chunk_zeros_q <= chunk_zeros;
      count_zero_q  <= (chunk_set == '0);
    end
    if (count_valid_q) begin
      out_sel_q   <= count_sel_q;
      out_value_q <= coarse_value << fine_zeros;
      out_msb_q   <= INDEX_W'(WIDTH - 1) - count;
      out_zero_q  <= count_zero_q;
    end
  end

  assign valid_o = out_valid_q;
  assign sel_o   = out_sel_q;
  assign value_o = out_value_q;
  assign msb_o   = out_msb_q;
  assign zero_o  = out_zero_q;

  `KT_ASSERT(top_chunk_one_hot, count_valid_q |-> $onehot0(top_chunk_q))
  `KT_ASSERT(top_chunk_zero, count_valid_q |-> ((top_chunk_q == '0) == count_zero_q))

endmodule
