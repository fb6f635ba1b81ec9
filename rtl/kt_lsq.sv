`include "kt_assert.svh"

// Exact regression sums of the four channels. Each channel's samples wait in a small queue, and
// a round-robin arbiter hands one at a time to three limb-serial multipliers (x^2, x*t, t^2) and
// then to accumulators that add 32 bits per cycle while the multipliers start the next sample.
// A closing sample leaves the gate's sums as one job in the staging register, together with the
// job fields that waited in one of its channel's four slots, and an opening one restarts them. The
// arbiter passes over a channel whose next close must wait for an older kt_seq job, so only that
// channel stops.
module kt_lsq
  import kt_pkg::*;
#(
  // Test hook: the sums that an opening sample loads. A product keeps the default (N = 1,
  // every other sum 0); a testbench can start a gate near the top of every width.
  parameter kt_lsq_sums_t OPEN_SUMS = kt_lsq_sums_t'(LSQ_N_W'(1))
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  logic           [NUM_CH-1:0]              lsq_valid_i,
  input  kt_lsq_sample_t [NUM_CH-1:0]              lsq_sample_i,
  input  kt_job_t        [NUM_CH-1:0]              lsq_meta_i,
  input  logic           [NUM_CH-1:0]              seq_pending_i,
  input  logic           [NUM_CH-1:0][EPOCH_W-1:0] seq_pending_epoch_i,
  output logic                                     job_valid_o,
  output kt_fin_job_t                              job_o,
  input  logic                                     job_taken_i
);

  // A channel sends at most 4 + W/80 samples in any W cycles and is served at least once in
  // every 76 cycles, so four entries would do. A hold of up to 200 cycles behind kt_seq leaves up
  // to seven of the channel's samples waiting, so we keep eight.
  localparam int unsigned QUEUE_DEPTH = 8;
  // Three bunched closes and a stop. A close leaves within 759 cycles, and outside commits a
  // channel closes at most three gates in any 960.
  localparam int unsigned META_SLOTS = 4;
  localparam int unsigned META_INDEX_W = $clog2(META_SLOTS);
  // longest hold that kt_seq promises, checked by an assertion
  localparam int unsigned HOLD_MAX = 200;
  localparam int unsigned HOLD_COUNT_W = $clog2(HOLD_MAX + 2);
  localparam int unsigned LIMB_W = LSQ_LIMB_W;
  localparam int unsigned X_LIMBS = (LSQ_X_W + LIMB_W - 1) / LIMB_W;
  localparam int unsigned T_LIMBS = (LSQ_T_W + LIMB_W - 1) / LIMB_W;
  localparam int unsigned XX_W = 2 * X_LIMBS * LIMB_W;
  localparam int unsigned XT_W = (X_LIMBS + T_LIMBS) * LIMB_W;
  localparam int unsigned TT_W = 2 * T_LIMBS * LIMB_W;
  // chunk selects stay in range for every index
  localparam int unsigned WIDE_W = (1 << LSQ_CHUNK_INDEX_W) * LSQ_CHUNK_W;
  localparam logic [LSQ_CHUNK_INDEX_W-1:0] CHUNK_FINISH = LSQ_CHUNK_INDEX_W'(LSQ_CHUNKS);

  // the top digits are copied again after the handoff and must not lie in the first two chunks
  if (XX_W - LIMB_W < 2 * LSQ_CHUNK_W) begin : g_top_digit_check
    $error("kt_lsq: a top digit of the products lies in the first two chunks");
  end

  // queues
  logic           [           NUM_CH-1:0]                   push;
  logic           [           NUM_CH-1:0]                   queued;
  kt_lsq_sample_t [           NUM_CH-1:0]                   queued_entry;
  logic           [           NUM_CH-1:0]                   grant;

  // job fields of the closes, per channel
  kt_job_t        [           NUM_CH-1:0][  META_SLOTS-1:0] meta_q;
  logic           [           NUM_CH-1:0][META_INDEX_W-1:0] meta_write_q;
  logic           [           NUM_CH-1:0][META_INDEX_W-1:0] meta_read_q;
  logic           [           NUM_CH-1:0][META_INDEX_W-1:0] meta_issue_q;
  kt_job_t        [           NUM_CH-1:0]                   meta_next;
  logic           [           NUM_CH-1:0][     EPOCH_W-1:0] head_epoch;
  logic           [           NUM_CH-1:0][     EPOCH_W-1:0] epoch_ahead;
  logic           [           NUM_CH-1:0]                   held;
  logic           [           NUM_CH-1:0]                   ready;
  logic                                                     stage_load;

  // arbiter and multiplier stage
  logic                                                     issue_free;
  logic                                                     load;
  logic           [             CH_W-1:0]                   pick;
  logic           [             CH_W-1:0]                   last_q;
  logic                                                     item_valid_q;
  logic           [             CH_W-1:0]                   item_channel_q;
  kt_lsq_sample_t                                           item_q;
  logic           [                  2:0]                   mul_busy;
  logic           [                  2:0]                   mul_settled;
  logic                                                     item_done;
  logic                                                     handoff;

  logic           [           LIMB_W-1:0]                   next_x_low;
  logic           [           LIMB_W-1:0]                   next_t_low;
  logic           [   X_LIMBS*LIMB_W-1:0]                   x_limbs;
  logic           [   T_LIMBS*LIMB_W-1:0]                   t_limbs;
  logic           [             XX_W-1:0]                   xx;
  logic           [             XT_W-1:0]                   xt;
  logic           [             TT_W-1:0]                   tt;

  // accumulator stage
  logic                                                     acc_valid_q;
  logic           [             CH_W-1:0]                   acc_channel_q;
  logic                                                     acc_close_q;
  logic                                                     acc_open_q;
  logic                                                     acc_top_load_q;
  logic           [          LSQ_X_W-1:0]                   acc_x_q;
  logic           [          LSQ_T_W-1:0]                   acc_t_q;
  logic           [             XX_W-1:0]                   acc_xx_q;
  logic           [             XT_W-1:0]                   acc_xt_q;
  logic           [             TT_W-1:0]                   acc_tt_q;
  logic           [LSQ_CHUNK_INDEX_W-1:0]                   acc_chunk_q;
  logic                                                     acc_adding;
  logic                                                     acc_finish;
  logic                                                     acc_at_finish;
  logic                                                     stage_free;
  logic                                                     acc_free;
  logic                                                     acc_open;

  logic           [           WIDE_W-1:0]                   wide_x;
  logic           [           WIDE_W-1:0]                   wide_t;
  logic           [           WIDE_W-1:0]                   wide_xx;
  logic           [           WIDE_W-1:0]                   wide_xt;
  logic           [           WIDE_W-1:0]                   wide_tt;
  logic           [      LSQ_CHUNK_W-1:0]                   addend_n;
  logic           [      LSQ_CHUNK_W-1:0]                   addend_x;
  logic           [      LSQ_CHUNK_W-1:0]                   addend_t;
  logic           [      LSQ_CHUNK_W-1:0]                   addend_xx;
  logic           [      LSQ_CHUNK_W-1:0]                   addend_xt;
  logic           [      LSQ_CHUNK_W-1:0]                   addend_tt;

  logic           [           NUM_CH-1:0][     LSQ_N_W-1:0] sum_n;
  logic           [           NUM_CH-1:0][    LSQ_SX_W-1:0] sum_x;
  logic           [           NUM_CH-1:0][    LSQ_ST_W-1:0] sum_t;
  logic           [           NUM_CH-1:0][   LSQ_SXX_W-1:0] sum_xx;
  logic           [           NUM_CH-1:0][   LSQ_SXT_W-1:0] sum_xt;
  logic           [           NUM_CH-1:0][   LSQ_STT_W-1:0] sum_tt;
  kt_lsq_sums_t                                             sums;

  logic                                                     job_valid_q;
  kt_fin_job_t                                              job_q;

  // per-channel queues
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_queue
    assign push[ch] = lsq_valid_i[ch]
        && (lsq_sample_i[ch].add || lsq_sample_i[ch].close || lsq_sample_i[ch].open);

    kt_lsq_queue #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(kt_lsq_sample_t))
    ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push[ch]),
      .entry_i(lsq_sample_i[ch]),
      .pop_i  (grant[ch]),
      .valid_o(queued[ch]),
      .entry_o(queued_entry[ch])
    );
  end

  // Closes of one channel leave in order, so the slots are a ring of their own.
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_meta
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_write_q[ch] <= '0;
        meta_issue_q[ch] <= '0;
        meta_read_q[ch]  <= '0;
      end else begin
        if (push[ch] && lsq_sample_i[ch].close) begin
          meta_write_q[ch] <= meta_write_q[ch] + 1'b1;
        end
        if (grant[ch] && queued_entry[ch].close) begin
          meta_issue_q[ch] <= meta_issue_q[ch] + 1'b1;
        end
        if (stage_load && acc_channel_q == CH_W'(ch)) begin
          meta_read_q[ch] <= meta_read_q[ch] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push[ch] && lsq_sample_i[ch].close) begin
        meta_q[ch][meta_write_q[ch]] <= lsq_meta_i[ch];
      end
    end

    assign meta_next[ch] = meta_q[ch][meta_read_q[ch]];
    assign head_epoch[ch] = meta_q[ch][meta_issue_q[ch]].epoch;

    // A close at the head waits while kt_seq still owes a job of an older epoch. The other
    // channels go on, and this channel's later samples wait behind it.
    assign epoch_ahead[ch] = head_epoch[ch] - seq_pending_epoch_i[ch];
    assign held[ch] = queued_entry[ch].close && seq_pending_i[ch] && !epoch_ahead[ch][EPOCH_W-1]
        && epoch_ahead[ch] != '0;
    assign ready[ch] = queued[ch] && !held[ch];
  end

  // round robin, starting after the last channel served
  always_comb begin
    logic [CH_W-1:0] candidate;
    logic            found;

    pick  = last_q;
    found = 1'b0;
    for (int offset = 1; offset <= NUM_CH; offset++) begin
      candidate = last_q + CH_W'(offset);
      if (!found && ready[candidate]) begin
        pick  = candidate;
        found = 1'b1;
      end
    end
  end

  assign issue_free = !item_valid_q || handoff;
  assign load       = issue_free && (ready != '0);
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
  assign next_x_low = queued_entry[pick].x[LIMB_W-1:0];
  assign next_t_low = queued_entry[pick].t[LIMB_W-1:0];
  assign x_limbs    = (X_LIMBS * LIMB_W)'(item_q.x);
  assign t_limbs    = (T_LIMBS * LIMB_W)'(item_q.t);

  kt_lsq_mul #(
    .A_LIMBS(X_LIMBS),
    .B_LIMBS(X_LIMBS)
  ) u_mul_xx (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (load && queued_entry[pick].add),
    .a_i      (x_limbs),
    .b_i      (x_limbs),
    .a_low_i  (next_x_low),
    .b_low_i  (next_x_low),
    .busy_o   (mul_busy[0]),
    .settled_o(mul_settled[0]),
    .product_o(xx)
  );

  kt_lsq_mul #(
    .A_LIMBS(X_LIMBS),
    .B_LIMBS(T_LIMBS)
  ) u_mul_xt (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (load && queued_entry[pick].add),
    .a_i      (x_limbs),
    .b_i      (t_limbs),
    .a_low_i  (next_x_low),
    .b_low_i  (next_t_low),
    .busy_o   (mul_busy[1]),
    .settled_o(mul_settled[1]),
    .product_o(xt)
  );

  kt_lsq_mul #(
    .A_LIMBS(T_LIMBS),
    .B_LIMBS(T_LIMBS)
  ) u_mul_tt (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (load && queued_entry[pick].add),
    .a_i      (t_limbs),
    .b_i      (t_limbs),
    .a_low_i  (next_t_low),
    .b_low_i  (next_t_low),
    .busy_o   (mul_busy[2]),
    .settled_o(mul_settled[2]),
    .product_o(tt)
  );

  assign item_done     = item_valid_q && (!item_q.add || mul_busy == '0);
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
      acc_chunk_q <= item_q.add ? '0 : CHUNK_FINISH;
    end else if (acc_finish) begin
      acc_valid_q <= 1'b0;
    end else if (acc_adding) begin
      acc_chunk_q <= acc_chunk_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (handoff) begin
      acc_channel_q <= item_channel_q;
      acc_close_q   <= item_q.close;
      acc_open_q    <= item_q.open;
      acc_x_q       <= item_q.x;
      acc_t_q       <= item_q.t;
      acc_xx_q      <= xx;
      acc_xt_q      <= xt;
      acc_tt_q      <= tt;
    end else if (acc_top_load_q) begin
      acc_xx_q[XX_W-LIMB_W+:LIMB_W] <= xx[XX_W-LIMB_W+:LIMB_W];
      acc_xt_q[XT_W-LIMB_W+:LIMB_W] <= xt[XT_W-LIMB_W+:LIMB_W];
      acc_tt_q[TT_W-LIMB_W+:LIMB_W] <= tt[TT_W-LIMB_W+:LIMB_W];
    end
  end

  // top digits
  // A multiplier writes its top digit in the cycle after it drops busy, which can be the handoff
  // cycle, so the handoff may take a stale top digit. We copy the three top digits again in the
  // next cycle, before the accumulators reach their chunks, to keep the 19-cycle sample slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_top_load_q <= 1'b0;
    end else begin
      acc_top_load_q <= handoff && item_q.add;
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

  assign stage_load = acc_finish && acc_close_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
    end else begin
      if (stage_load) begin
        job_valid_q <= 1'b1;
      end else if (job_taken_i) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_load) begin
      job_q.meta     <= meta_next[acc_channel_q];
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
  `KT_ASSERT(stage_loaded_when_free, stage_load |-> stage_free)

  // slot bookkeeping
  logic [NUM_CH-1:0][META_INDEX_W:0] meta_fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_fill_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        meta_fill_q[ch] <= meta_fill_q[ch] + (META_INDEX_W + 1)'(push[ch] && lsq_sample_i[ch].close)
            - (META_INDEX_W + 1)'(stage_load && acc_channel_q == CH_W'(ch));
      end
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_meta_checks
    `KT_ASSERT(
        meta_slot_free,
        (push[ch] && lsq_sample_i[ch].close) |-> meta_fill_q[ch] != (META_INDEX_W + 1)'(META_SLOTS))
    `KT_ASSERT(staged_job_has_meta,
               (stage_load && acc_channel_q == CH_W'(ch)) |-> meta_fill_q[ch] != '0)
  end

  // A close waits only for an older kt_seq job of its own channel, and only as long as kt_seq
  // allows.
  logic        [EPOCH_W-1:0]                   job_epoch;
  logic        [EPOCH_W-1:0]                   pending_epoch;
  logic signed [EPOCH_W-1:0]                   pending_age;
  logic        [ NUM_CH-1:0][HOLD_COUNT_W-1:0] hold_cycles_q;

  assign job_epoch     = meta_next[acc_channel_q].epoch;
  assign pending_epoch = seq_pending_epoch_i[acc_channel_q];
  assign pending_age   = $signed(job_epoch - pending_epoch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_cycles_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!(queued[ch] && held[ch])) begin
          hold_cycles_q[ch] <= '0;
        end else if (hold_cycles_q[ch] != '1) begin
          hold_cycles_q[ch] <= hold_cycles_q[ch] + 1'b1;
        end
      end
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_hold_checks
    `KT_ASSERT(hold_within_bound, hold_cycles_q[ch] <= HOLD_COUNT_W'(HOLD_MAX))
  end

  `KT_ASSERT(staged_not_behind_older,
             stage_load |-> !(seq_pending_i[acc_channel_q] && pending_age > 0))
  `KT_ASSERT_KNOWN(pending_known, seq_pending_i)
  // a multiplier that is neither settled nor restarted has not written its top digit yet
  `KT_ASSERT(top_digits_written, acc_top_load_q |-> (mul_settled | mul_busy) == '1)
  `KT_ASSERT(top_digits_ahead_of_chunks, acc_top_load_q |-> (!handoff && acc_chunk_q == '0))

endmodule
