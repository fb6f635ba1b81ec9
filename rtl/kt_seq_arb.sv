`include "kt_assert.svh"

// Round-robin choice among the channels' job queues. The chosen job waits in
// the output register, which is the staging register towards the final
// arithmetic, until it is taken. Only the operand bits that the sequencer fills are held, and
// the rest of the job leaves as zeros.
module kt_seq_arb
  import kt_pkg::*;
#(
  parameter int unsigned STAGED_OPERAND_W = OPERAND_W
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic        [NUM_CH-1:0] request_i,
  input  kt_fin_job_t [NUM_CH-1:0] job_i,
  output logic        [NUM_CH-1:0] grant_o,
  output logic                     job_valid_o,
  output kt_fin_job_t              job_o,
  input  logic                     job_taken_i
);

  logic    [            CH_W-1:0] first_q;
  logic    [            CH_W-1:0] chosen;
  logic                           any_request;
  logic                           stage_free;
  logic                           pass;

  kt_job_t                        staged_meta_q;
  logic    [STAGED_OPERAND_W-1:0] staged_operands_q;

  assign stage_free = !job_valid_o || job_taken_i;
  assign pass       = any_request && stage_free;

  // first requester at or after the pointer
  always_comb begin
    chosen      = first_q;
    any_request = 1'b0;
    for (int offset = NUM_CH - 1; offset >= 0; offset--) begin
      if (request_i[CH_W'(first_q+CH_W'(offset))]) begin
        chosen      = CH_W'(first_q + CH_W'(offset));
        any_request = 1'b1;
      end
    end
  end

  always_comb begin
    grant_o = '0;
    if (pass) begin
      grant_o[chosen] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q     <= '0;
      job_valid_o <= 1'b0;
    end else begin
      if (pass) begin
        job_valid_o <= 1'b1;
        first_q     <= chosen + 1'b1;
      end else if (job_taken_i) begin
        job_valid_o <= 1'b0;
      end
    end
  end

  // Staging register. It holds data only but is reset, because fields that every job leaves at a
  // constant would otherwise keep a power-up value that the synthesized netlist does not have.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_meta_q     <= '0;
      staged_operands_q <= '0;
    end else if (pass) begin
      staged_meta_q     <= job_i[chosen].meta;
      staged_operands_q <= job_i[chosen].operands[STAGED_OPERAND_W-1:0];
    end
  end

  assign job_o = '{meta: staged_meta_q, operands: OPERAND_W'(staged_operands_q)};

`ifndef SYNTHESIS
  localparam int unsigned WAITED_W = CH_W + 1;

  logic [NUM_CH-1:0][WAITED_W-1:0] waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!request_i[ch] || grant_o[ch]) begin
          waited_q[ch] <= '0;
        end else if (pass) begin
          waited_q[ch] <= waited_q[ch] + 1'b1;
        end
      end
    end
  end

  // a waiting channel is served within NUM_CH jobs
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_fair
    `KT_ASSERT(served_in_time, waited_q[ch] < WAITED_W'(NUM_CH))
  end
`endif

  // one grant, to a requester, and a staged job is never replaced before it is taken
  `KT_ASSERT(grant_to_requester, $onehot0(grant_o) && ((grant_o & ~request_i) == '0))
  `KT_ASSERT(grant_to_free_stage, (grant_o != '0) |-> stage_free)
  `KT_ASSERT(taken_when_staged, job_taken_i |-> job_valid_o)
  `KT_ASSERT(operands_staged, pass |-> (job_i[chosen].operands >> STAGED_OPERAND_W) == '0)

endmodule
