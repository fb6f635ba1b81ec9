`include "kt_assert.svh"

// Exact regression sums of the four channels. Each channel's samples wait in a small queue,
// and a round-robin arbiter hands one sample at a time to three limb-serial multipliers that
// form x^2, x*t and t^2. The products then move on to the accumulators, which add 32 bits per
// cycle while the multipliers already work on the next sample. A closing sample leaves the
// gate's sums as one job for the final arithmetic, and an opening one restarts them. The job
// waits in the output register, the staging register towards the final arithmetic, until it
// is taken, and a closing sample that finishes before then waits in the accumulator stage.
module kt_lsq
  import kt_pkg::*;
#(
  // Test hook: the sums that an opening sample loads. A product keeps the default (N = 1,
  // every other sum 0); a testbench can start a gate near the top of every width.
  parameter kt_lsq_sums_t OPEN_SUMS = kt_lsq_sums_t'(LSQ_N_W'(1))
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic           [NUM_CH-1:0] lsq_valid_i,
  input  kt_lsq_sample_t [NUM_CH-1:0] lsq_sample_i,
  input  kt_job_t        [NUM_CH-1:0] lsq_meta_i,
  output logic                        job_valid_o,
  output kt_fin_job_t                 job_o,
  input  logic                        job_taken_i
);

  // A channel sends at most 4 + W/80 samples in any W cycles, and the arbiter serves it at
  // least once in every 76 cycles, so four entries never overflow.
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned LIMB_W = LSQ_LIMB_W;
  localparam int unsigned X_LIMBS = (LSQ_X_W + LIMB_W - 1) / LIMB_W;
  localparam int unsigned T_LIMBS = (LSQ_T_W + LIMB_W - 1) / LIMB_W;
  localparam int unsigned XX_W = 2 * X_LIMBS * LIMB_W;
  localparam int unsigned XT_W = (X_LIMBS + T_LIMBS) * LIMB_W;
  localparam int unsigned TT_W = 2 * T_LIMBS * LIMB_W;
  // chunk selects stay in range for every index
  localparam int unsigned WIDE_W = (1 << LSQ_CHUNK_INDEX_W) * LSQ_CHUNK_W;
  localparam logic [LSQ_CHUNK_INDEX_W-1:0] CHUNK_FINISH = LSQ_CHUNK_INDEX_W'(LSQ_CHUNKS);

  typedef struct packed {
    kt_job_t                meta;
    kt_lsq_sample_t sample;
  } entry_t;

  // queues
  logic         [           NUM_CH-1:0]                push;
  logic         [           NUM_CH-1:0]                queued;
  entry_t       [           NUM_CH-1:0]                queued_entry;
  logic         [           NUM_CH-1:0]                grant;

  // arbiter and multiplier stage
  logic                                                issue_free;
  logic                                                load;
  logic         [             CH_W-1:0]                pick;
  logic         [             CH_W-1:0]                last_q;
  logic                                                item_valid_q;
  logic         [             CH_W-1:0]                item_channel_q;
  entry_t                                              item_q;
  logic         [                  2:0]                mul_busy;
  logic                                                item_done;
  logic                                                handoff;

  logic         [           LIMB_W-1:0]                next_x_low;
  logic         [           LIMB_W-1:0]                next_t_low;
  logic         [   X_LIMBS*LIMB_W-1:0]                x_limbs;
  logic         [   T_LIMBS*LIMB_W-1:0]                t_limbs;
  logic         [             XX_W-1:0]                xx;
  logic         [             XT_W-1:0]                xt;
  logic         [             TT_W-1:0]                tt;

  // accumulator stage
  logic                                                acc_valid_q;
  logic         [             CH_W-1:0]                acc_channel_q;
  kt_job_t                                             acc_meta_q;
  logic                                                acc_close_q;
  logic                                                acc_open_q;
  logic         [          LSQ_X_W-1:0]                acc_x_q;
  logic         [          LSQ_T_W-1:0]                acc_t_q;
  logic         [             XX_W-1:0]                acc_xx_q;
  logic         [             XT_W-1:0]                acc_xt_q;
  logic         [             TT_W-1:0]                acc_tt_q;
  logic         [LSQ_CHUNK_INDEX_W-1:0]                acc_chunk_q;
  logic                                                acc_adding;
  logic                                                acc_finish;
  logic                                                acc_at_finish;
  logic                                                stage_free;
  logic                                                acc_free;
  logic                                                acc_open;

  logic         [           WIDE_W-1:0]                wide_x;
  logic         [           WIDE_W-1:0]                wide_t;
  logic         [           WIDE_W-1:0]                wide_xx;
  logic         [           WIDE_W-1:0]                wide_xt;
  logic         [           WIDE_W-1:0]                wide_tt;
  logic         [      LSQ_CHUNK_W-1:0]                addend_n;
  logic         [      LSQ_CHUNK_W-1:0]                addend_x;
  logic         [      LSQ_CHUNK_W-1:0]                addend_t;
  logic         [      LSQ_CHUNK_W-1:0]                addend_xx;
  logic         [      LSQ_CHUNK_W-1:0]                addend_xt;
  logic         [      LSQ_CHUNK_W-1:0]                addend_tt;

  logic         [           NUM_CH-1:0][  LSQ_N_W-1:0] sum_n;
  logic         [           NUM_CH-1:0][ LSQ_SX_W-1:0] sum_x;
  logic         [           NUM_CH-1:0][ LSQ_ST_W-1:0] sum_t;
  logic         [           NUM_CH-1:0][LSQ_SXX_W-1:0] sum_xx;
  logic         [           NUM_CH-1:0][LSQ_SXT_W-1:0] sum_xt;
  logic         [           NUM_CH-1:0][LSQ_STT_W-1:0] sum_tt;
  kt_lsq_sums_t                                        sums;

  logic                                                job_valid_q;
  kt_fin_job_t                                         job_q;

  // per-channel queues
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_queue
    assign push[ch] = lsq_valid_i[ch]
        && (lsq_sample_i[ch].add || lsq_sample_i[ch].close || lsq_sample_i[ch].open);

    kt_lsq_queue #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(entry_t))
    ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push[ch]),
      .entry_i({lsq_meta_i[ch], lsq_sample_i[ch]}),
      .pop_i  (grant[ch]),
      .valid_o(queued[ch]),
      .entry_o(queued_entry[ch])
    );
  end

  // round robin, starting after the last channel served
  always_comb begin
    logic [CH_W-1:0] candidate;
    logic            found;

    pick  = last_q;
    found = 1'b0;
    for (int offset = 1; offset <= NUM_CH; offset++) begin
      candidate = last_q + CH_W'(offset);
      if (!found && queued[candidate]) begin
        pick  = candidate;
        found = 1'b1;
      end
    end
  end

  assign issue_free = !item_valid_q || handoff;
  assign load       = issue_free && (queued != '0);
  assign grant      = load ? NUM_CH'(1) << pick : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q   <= 1'b0;
      item_channel_q <= '0;
      last_q         <= CH_W'(NUM_CH - 1);
    end else if (load) begin
      item_valid_q   <= 1'b1;
      item_channel_q <= pick;
      last_q         <= pick;
    end else if (handoff) begin
      item_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      item_q <= queued_entry[pick];
    end
  end

  // products
  assign next_x_low = queued_entry[pick].sample.x[LIMB_W-1:0];
  assign next_t_low = queued_entry[pick].sample.t[LIMB_W-1:0];
  assign x_limbs    = (X_LIMBS * LIMB_W)'(item_q.sample.x);
  assign t_limbs    = (T_LIMBS * LIMB_W)'(item_q.sample.t);

  kt_lsq_mul #(
    .A_LIMBS(X_LIMBS),
    .B_LIMBS(X_LIMBS)
  ) u_mul_xx (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (load && queued_entry[pick].sample.add),
    .a_i      (x_limbs),
    .b_i      (x_limbs),
    .a_low_i  (next_x_low),
    .b_low_i  (next_x_low),
    .busy_o   (mul_busy[0]),
    .product_o(xx)
  );

  kt_lsq_mul #(
    .A_LIMBS(X_LIMBS),
    .B_LIMBS(T_LIMBS)
  ) u_mul_xt (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (load && queued_entry[pick].sample.add),
    .a_i      (x_limbs),
    .b_i      (t_limbs),
    .a_low_i  (next_x_low),
    .b_low_i  (next_t_low),
    .busy_o   (mul_busy[1]),
    .product_o(xt)
  );

  kt_lsq_mul #(
    .A_LIMBS(T_LIMBS),
    .B_LIMBS(T_LIMBS)
  ) u_mul_tt (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (load && queued_entry[pick].sample.add),
    .a_i      (t_limbs),
    .b_i      (t_limbs),
    .a_low_i  (next_t_low),
    .b_low_i  (next_t_low),
    .busy_o   (mul_busy[2]),
    .product_o(tt)
  );

  assign item_done     = item_valid_q && (!item_q.sample.add || mul_busy == '0);
  assign handoff       = item_done && acc_free;

  // accumulator stage
  assign acc_adding    = acc_valid_q && acc_chunk_q != CHUNK_FINISH;
  assign acc_at_finish = acc_valid_q && acc_chunk_q == CHUNK_FINISH;
  assign acc_finish    = acc_at_finish && (!acc_close_q || stage_free);
  assign acc_free      = !acc_valid_q || acc_finish;
  assign acc_open      = acc_finish && acc_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
      acc_chunk_q <= '0;
    end else if (handoff) begin
      acc_valid_q <= 1'b1;
      acc_chunk_q <= item_q.sample.add ? '0 : CHUNK_FINISH;
    end else if (acc_finish) begin
      acc_valid_q <= 1'b0;
    end else if (acc_adding) begin
      acc_chunk_q <= acc_chunk_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (handoff) begin
      acc_channel_q <= item_channel_q;
      acc_meta_q    <= item_q.meta;
      acc_close_q   <= item_q.sample.close;
      acc_open_q    <= item_q.sample.open;
      acc_x_q       <= item_q.sample.x;
      acc_t_q       <= item_q.sample.t;
      acc_xx_q      <= xx;
      acc_xt_q      <= xt;
      acc_tt_q      <= tt;
    end
  end

  // 32-bit chunks of the addends
  assign wide_x  = WIDE_W'(acc_x_q);
  assign wide_t  = WIDE_W'(acc_t_q);
  assign wide_xx = WIDE_W'(acc_xx_q);
  assign wide_xt = WIDE_W'(acc_xt_q);
  assign wide_tt = WIDE_W'(acc_tt_q);

  always_comb begin
    addend_n  = '0;
    addend_x  = '0;
    addend_t  = '0;
    addend_xx = '0;
    addend_xt = '0;
    addend_tt = '0;
    if (acc_adding) begin
      addend_n  = LSQ_CHUNK_W'(acc_chunk_q == '0);
      addend_x  = wide_x[acc_chunk_q*LSQ_CHUNK_W+:LSQ_CHUNK_W];
      addend_t  = wide_t[acc_chunk_q*LSQ_CHUNK_W+:LSQ_CHUNK_W];
      addend_xx = wide_xx[acc_chunk_q*LSQ_CHUNK_W+:LSQ_CHUNK_W];
      addend_xt = wide_xt[acc_chunk_q*LSQ_CHUNK_W+:LSQ_CHUNK_W];
      addend_tt = wide_tt[acc_chunk_q*LSQ_CHUNK_W+:LSQ_CHUNK_W];
    end
  end

  kt_lsq_acc #(
    .WIDTH     (LSQ_N_W),
    .OPEN_VALUE(OPEN_SUMS.n)
  ) u_acc_n (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .channel_i(acc_channel_q),
    .add_i    (acc_adding),
    .chunk_i  (acc_chunk_q),
    .addend_i (addend_n),
    .open_i   (acc_open),
    .sum_o    (sum_n)
  );

  kt_lsq_acc #(
    .WIDTH     (LSQ_SX_W),
    .OPEN_VALUE(OPEN_SUMS.sx)
  ) u_acc_x (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .channel_i(acc_channel_q),
    .add_i    (acc_adding),
    .chunk_i  (acc_chunk_q),
    .addend_i (addend_x),
    .open_i   (acc_open),
    .sum_o    (sum_x)
  );

  kt_lsq_acc #(
    .WIDTH     (LSQ_ST_W),
    .OPEN_VALUE(OPEN_SUMS.st)
  ) u_acc_t (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .channel_i(acc_channel_q),
    .add_i    (acc_adding),
    .chunk_i  (acc_chunk_q),
    .addend_i (addend_t),
    .open_i   (acc_open),
    .sum_o    (sum_t)
  );

  kt_lsq_acc #(
    .WIDTH     (LSQ_SXX_W),
    .OPEN_VALUE(OPEN_SUMS.sxx)
  ) u_acc_xx (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .channel_i(acc_channel_q),
    .add_i    (acc_adding),
    .chunk_i  (acc_chunk_q),
    .addend_i (addend_xx),
    .open_i   (acc_open),
    .sum_o    (sum_xx)
  );

  kt_lsq_acc #(
    .WIDTH     (LSQ_SXT_W),
    .OPEN_VALUE(OPEN_SUMS.sxt)
  ) u_acc_xt (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .channel_i(acc_channel_q),
    .add_i    (acc_adding),
    .chunk_i  (acc_chunk_q),
    .addend_i (addend_xt),
    .open_i   (acc_open),
    .sum_o    (sum_xt)
  );

  kt_lsq_acc #(
    .WIDTH     (LSQ_STT_W),
    .OPEN_VALUE(OPEN_SUMS.stt)
  ) u_acc_tt (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .channel_i(acc_channel_q),
    .add_i    (acc_adding),
    .chunk_i  (acc_chunk_q),
    .addend_i (addend_tt),
    .open_i   (acc_open),
    .sum_o    (sum_tt)
  );

  // job of a closing sample, after its add and before its open
  assign sums = '{
          stt: sum_tt[acc_channel_q],
          sxt: sum_xt[acc_channel_q],
          sxx: sum_xx[acc_channel_q],
          st: sum_t[acc_channel_q],
          sx: sum_x[acc_channel_q],
          n: sum_n[acc_channel_q]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
    end else begin
      if (acc_finish && acc_close_q) begin
        job_valid_q <= 1'b1;
      end else if (job_taken_i) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_finish && acc_close_q) begin
      job_q.meta     <= acc_meta_q;
      job_q.operands <= OPERAND_W'(sums);
    end
  end

  assign stage_free  = !job_valid_q || job_taken_i;
  assign job_valid_o = job_valid_q;
  assign job_o       = job_q;

  // A channel adds to or closes only a gate that it has opened.
  logic [NUM_CH-1:0] input_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_open_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (lsq_valid_i[ch] && lsq_sample_i[ch].open) begin
          input_open_q[ch] <= 1'b1;
        end else if (lsq_valid_i[ch] && lsq_sample_i[ch].close) begin
          input_open_q[ch] <= 1'b0;
        end
      end
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_input_checks
    `KT_ASSERT(sample_has_action, lsq_valid_i[ch] |-> push[ch])
    `KT_ASSERT(
        gate_open_for_add,
        (lsq_valid_i[ch] && (lsq_sample_i[ch].add || lsq_sample_i[ch].close)) |-> input_open_q[ch])
    `KT_ASSERT_KNOWN(meta_known_at_close,
                     (lsq_valid_i[ch] && lsq_sample_i[ch].close) ? lsq_meta_i[ch] : '0)
  end

  `KT_ASSERT_KNOWN(job_valid_known, job_valid_o)
  `KT_ASSERT(taken_when_staged, job_taken_i |-> job_valid_q)
  `KT_ASSERT(stage_loaded_when_free, (acc_finish && acc_close_q) |-> stage_free)

endmodule
