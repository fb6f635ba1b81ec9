`include "kt_assert.svh"

// One exact sum for every channel, added 32 bits per cycle with a registered carry
module kt_lsq_acc
  import kt_pkg::*;
#(
  parameter int unsigned             WIDTH      = 69,
  parameter logic        [WIDTH-1:0] OPEN_VALUE = '0,
  // two's complement sum, whose addends are sign-extended over every chunk
  parameter bit                      SIGNED     = 1'b0
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  logic [             CH_W-1:0]            channel_i,
  input  logic                                    add_i,
  input  logic [LSQ_CHUNK_INDEX_W-1:0]            chunk_i,
  input  logic [      LSQ_CHUNK_W-1:0]            addend_i,
  input  logic                                    open_i,
  output logic [           NUM_CH-1:0][WIDTH-1:0] sum_o
);

  localparam int unsigned CHUNKS = (WIDTH + LSQ_CHUNK_W - 1) / LSQ_CHUNK_W;
  localparam int unsigned PADDED_W = CHUNKS * LSQ_CHUNK_W;
  // every chunk index selects inside this width
  localparam int unsigned SELECT_W = (1 << LSQ_CHUNK_INDEX_W) * LSQ_CHUNK_W;
  localparam logic [LSQ_CHUNK_INDEX_W-1:0] TOP_CHUNK = LSQ_CHUNK_INDEX_W'(CHUNKS - 1);

  logic [     NUM_CH-1:0][WIDTH-1:0] sum_q;
  logic                              carry_q;
  logic                              carry_in;
  logic [   SELECT_W-1:0]            padded;
  logic [LSQ_CHUNK_W-1:0]            chunk_old;
  logic [  LSQ_CHUNK_W:0]            chunk_sum;
  logic [   SELECT_W-1:0]            padded_new;
  logic                              in_range;

  assign in_range  = chunk_i <= TOP_CHUNK;
  assign carry_in  = (chunk_i != '0) && carry_q;
  assign padded    = SIGNED ? SELECT_W'($signed(sum_q[channel_i])) : SELECT_W'(sum_q[channel_i]);
  assign chunk_old = in_range ? padded[chunk_i*LSQ_CHUNK_W+:LSQ_CHUNK_W] : '0;
  assign chunk_sum = {1'b0, chunk_old} + {1'b0, addend_i} + (LSQ_CHUNK_W + 1)'(carry_in);

  always_comb begin
    padded_new = padded;
    if (in_range) begin
      padded_new[chunk_i*LSQ_CHUNK_W+:LSQ_CHUNK_W] = chunk_sum[LSQ_CHUNK_W-1:0];
    end
  end

  // Chunk 0 ignores the carry, so it needs no reset.
  always_ff @(posedge clk_i) begin
    if (add_i) begin
      carry_q <= chunk_sum[LSQ_CHUNK_W];
    end
  end

  // Sums are data: a gate always starts with open_i, so they need no reset.
  always_ff @(posedge clk_i) begin
    if (open_i) begin
      sum_q[channel_i] <= OPEN_VALUE;
    end else if (add_i && in_range) begin
      sum_q[channel_i] <= padded_new[WIDTH-1:0];
    end
  end

  assign sum_o = sum_q;

  logic unused_padding;
  assign unused_padding = ^padded_new[SELECT_W-1:PADDED_W];

  // Sums never leave their width. A signed sum drops the carry out of its top chunk, and its
  // bits above the width must repeat its sign.
  logic [PADDED_W-WIDTH:0] spill;
  assign spill = SIGNED ? {padded_new[PADDED_W-1:WIDTH-1]}
                        : {chunk_sum[LSQ_CHUNK_W], padded_new[PADDED_W-1:WIDTH]};

  `KT_ASSERT(sum_fits, (add_i && chunk_i == TOP_CHUNK) |-> (spill == '0 || (SIGNED && spill == '1)))
  `KT_ASSERT(nothing_above_top, (add_i && !in_range && !SIGNED) |-> (addend_i == '0 && !carry_in))
  `KT_ASSERT_NEVER(open_during_add, open_i && add_i)

endmodule
