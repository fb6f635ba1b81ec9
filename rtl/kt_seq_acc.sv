`include "kt_assert.svh"

// Wide accumulator that adds one chunk per stage, each with its carry from a flop. An addend is
// taken every cycle if need be, and its upper chunks follow it one stage at a time.
module kt_seq_acc #(
  parameter int unsigned WIDTH  = 88,
  parameter int unsigned CHUNKS = 4
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             valid_i,
  input  logic [WIDTH-1:0] addend_i,
  input  logic             clear_i,
  output logic [WIDTH-1:0] sum_o,
  output logic             busy_o
);

  localparam int unsigned CHUNK_W = WIDTH / CHUNKS;

  logic [ WIDTH-1:0]            sum_q;
  logic [CHUNKS-2:0][WIDTH-1:0] addend_q;
  logic [CHUNKS-2:0]            valid_q;
  logic [CHUNKS-1:0]            carry_q;
  logic [CHUNKS-1:0][WIDTH-1:0] addend;
  logic [CHUNKS-1:0]            valid;
  logic [CHUNKS-1:0]            carry_in;

  // Busy while a chunk of an addend is still to be added. The last chunk adds in the cycle its
  // valid reaches it, so nothing is pending after it.
  assign sum_o  = sum_q;
  assign busy_o = |valid_q;

  // stage k adds chunk k of the addend that entered k cycles ago
  always_comb begin
    addend[0]   = addend_i;
    valid[0]    = valid_i;
    carry_in[0] = 1'b0;
    for (int chunk = 1; chunk < CHUNKS; chunk++) begin
      addend[chunk]   = addend_q[chunk-1];
      valid[chunk]    = valid_q[chunk-1];
      carry_in[chunk] = carry_q[chunk-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q    <= '0;
      valid_q  <= '0;
      carry_q  <= '0;
      addend_q <= '0;
    end else begin
      for (int chunk = 0; chunk < CHUNKS - 1; chunk++) begin
        addend_q[chunk] <= addend[chunk];
        valid_q[chunk]  <= valid[chunk];
      end
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        carry_q[chunk] <= 1'b0;
        if (clear_i) begin
          sum_q[chunk*CHUNK_W+:CHUNK_W] <= '0;
        end else if (valid[chunk]) begin
          {carry_q[chunk], sum_q[chunk*CHUNK_W+:CHUNK_W]} <= {1'b0, sum_q[chunk*CHUNK_W+:CHUNK_W]}
              + {1'b0, addend[chunk][chunk*CHUNK_W+:CHUNK_W]} + (CHUNK_W + 1)'(carry_in[chunk]);
        end
      end
    end
  end

  // the chunks below each stage's own and the last carry are not needed
  logic unused_bits;
  assign unused_bits = ^{addend_q, carry_q[CHUNKS-1]};

  `KT_ASSERT_NEVER(clear_mid_addend, clear_i && (valid_i || busy_o))

endmodule
