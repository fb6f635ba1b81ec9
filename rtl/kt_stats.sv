`include "kt_assert.svh"

// Block statistics of the four channels. Every gate result waits in one queue, and a single
// engine takes them in turn: it closes the channel's block early where the result is flagged
// or from a new epoch, and adds a clean gate's value v, v^2 and the square of its step from
// the previous gate to the channel's exact sums. A block that reaches its length, or is closed
// early, leaves as one job for the final arithmetic and waits in the output register until it
// is taken.
module kt_stats
  import kt_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      result_valid_i,
  input  kt_result_t                result_i,
  input  logic        [BLOCK_W-1:0] result_block_i,
  input  logic        [ NUM_CH-1:0] marker_i,
  output logic                      job_valid_o,
  output kt_fin_job_t               job_o,
  input  logic                      job_taken_i,
  output logic        [ NUM_CH-1:0] release_o
);

  // Results come from kt_fin one a cycle at most. A result that enters no block takes one
  // cycle here and a clean one 31, far below kt_fin's sustained rate of gate jobs.
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned LIMBS = DEV_W / LSQ_LIMB_W;
  localparam int unsigned LIMB_INDEX_W = $clog2(LIMBS);
  localparam logic [LIMB_INDEX_W-1:0] LIMB_LAST = LIMB_INDEX_W'(LIMBS - 1);
  localparam int unsigned SQUARE_W = 2 * DEV_W;
  // chunk selects stay in range for every index
  localparam int unsigned WIDE_W = (1 << LSQ_CHUNK_INDEX_W) * LSQ_CHUNK_W;
  localparam logic [LSQ_CHUNK_INDEX_W-1:0] CHUNK_LAST = LSQ_CHUNK_INDEX_W'(LSQ_CHUNKS - 1);

  // the fields of a gate result that the engine reads, with its flags reduced at the push
  typedef struct packed {
    logic [CH_W-1:0]       channel;
    kt_mode_e              mode;
    logic [EPOCH_W-1:0]    epoch;
    logic [GATE_IDX_W-1:0] gate;
    logic                  enter;
    logic                  uncal;
    logic                  clamp;
    logic                  saturated;
    logic [DEV_W-1:0]      value;
    logic [TS_W-1:0]       open_ts;
    logic [BLOCK_W-1:0]    block;
  } entry_t;

  // what a block keeps besides its sums
  typedef struct packed {
    kt_mode_e              mode;
    logic [EPOCH_W-1:0]    epoch;
    logic [GATE_IDX_W-1:0] gate;
    logic [TS_W-1:0]       open_ts;
    logic [BLOCK_W-1:0]    block;
    logic                  uncal;
    logic                  clamp;
    logic                  saturated;
  } block_info_t;

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_DECIDE,
    STEP_LIMBS,
    STEP_ABS,
    STEP_MUL,
    STEP_ACC,
    STEP_DONE
  } step_e;

  logic                                                   push;
  entry_t                                                 result_entry;
  logic                                                   queued;
  entry_t                                                 queued_entry;
  logic                                                   pop;

  step_e                                                  step_q;
  entry_t                                                 work_q;
  logic          [     LIMB_INDEX_W-1:0]                  limb_q;
  logic                                                   first_gate_q;
  logic          [            DEV_W-1:0]                  value_rest_q;
  logic          [            DEV_W-1:0]                  previous_rest_q;
  logic          [       LSQ_LIMB_W-1:0]                  value_limb;
  logic          [       LSQ_LIMB_W-1:0]                  previous_limb;
  logic                                                   value_sign;
  logic                                                   previous_sign;
  logic                                                   negate_carry;
  logic                                                   rise_borrow;
  logic                                                   fall_borrow;
  logic          [         LSQ_LIMB_W:0]                  negate_limb;
  logic          [         LSQ_LIMB_W:0]                  rise_limb;
  logic          [         LSQ_LIMB_W:0]                  fall_limb;
  logic                                                   negate_carry_q;
  logic                                                   rise_borrow_q;
  logic                                                   fall_borrow_q;
  logic          [            DEV_W-1:0]                  negated_q;
  logic          [            DEV_W-1:0]                  rise_q;
  logic          [            DEV_W-1:0]                  fall_q;
  logic                                                   falling_q;
  logic          [            DEV_W-1:0]                  abs_value;
  logic          [            DEV_W-1:0]                  abs_step;
  logic          [LSQ_CHUNK_INDEX_W-1:0]                  chunk_q;
  logic          [                  1:0]                  mul_busy;
  logic          [                  1:0]                  mul_settled;
  logic          [         SQUARE_W-1:0]                  value_square;
  logic          [         SQUARE_W-1:0]                  step_square;

  logic          [           NUM_CH-1:0]                  block_open_q;
  block_info_t   [           NUM_CH-1:0]                  info_q;
  logic          [           NUM_CH-1:0][    BLOCK_W-1:0] count_q;
  logic          [           NUM_CH-1:0][      DEV_W-1:0] min_q;
  logic          [           NUM_CH-1:0][      DEV_W-1:0] max_q;
  logic          [           NUM_CH-1:0][      DEV_W-1:0] previous_q;

  logic          [           NUM_CH-1:0][ STATS_SV_W-1:0] sum_v;
  logic          [           NUM_CH-1:0][STATS_SVV_W-1:0] sum_vv;
  logic          [           NUM_CH-1:0][STATS_SDD_W-1:0] sum_dd;

  logic                                                   has_stats;
  logic                                                   clean;
  logic                                                   close_early;
  logic                                                   enter;
  logic                                                   start_block;
  logic                                                   adding;
  logic                                                   close_full;
  logic                                                   emit;
  logic                                                   close_early_due;
  logic                                                   close_full_due;
  logic                                                   stage_free;
  logic                                                   hold;
  logic                                                   limb_step;
  logic                                                   single_gate;
  logic          [             CH_W-1:0]                  channel;
  logic          [           WIDE_W-1:0]                  wide_value;
  logic          [           WIDE_W-1:0]                  wide_value_square;
  logic          [           WIDE_W-1:0]                  wide_step_square;
  logic          [      LSQ_CHUNK_W-1:0]                  addend_v;
  logic          [      LSQ_CHUNK_W-1:0]                  addend_vv;
  logic          [      LSQ_CHUNK_W-1:0]                  addend_dd;

  logic                                                   job_valid_q;
  kt_fin_job_t                                            job_q;
  kt_stats_ops_t                                          ops;
  kt_job_t                                                meta;
  logic          [           NUM_CH-1:0]                  release_q;

  // which gates enter a block
  assign has_stats = result_i.header.mode == MODE_RECIP || result_i.header.mode == MODE_LSQ
      || result_i.header.mode == MODE_RATIO || result_i.header.mode == MODE_TOTAL;
  assign clean = !(result_i.header.flags.partial || result_i.header.flags.no_signal
      || result_i.header.flags.no_data || result_i.header.flags.short_gate
      || result_i.header.flags.gap || result_i.header.flags.spacing);

  // the value of each mode; time interval, pulse width and raw streaming have none
  always_comb begin
    result_entry = '{
        channel: result_i.header.channel,
        mode: result_i.header.mode,
        epoch: result_i.epoch,
        gate: result_i.gate,
        enter: has_stats && clean,
        uncal: result_i.header.flags.uncal,
        clamp: result_i.header.flags.clamp,
        saturated: result_i.header.flags.saturated,
        value: result_i.deviation,
        open_ts: result_i.open_ts,
        block: result_block_i
    };
    if (result_i.header.mode == MODE_TOTAL) begin
      result_entry.value = result_i.delta_count;
    end
  end

  assign push = result_valid_i && result_i.header.kind == RESULT_GATE;

  logic unused_result;
  assign unused_result = ^{
    result_i.delta_time,
    result_i.value1,
    result_i.value0,
    result_i.samples,
    result_i.header.flags.spare,
    result_i.header.flags.ambiguous
  };

  kt_lsq_queue #(
    .DEPTH(QUEUE_DEPTH),
    .WIDTH($bits(entry_t))
  ) u_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push),
    .entry_i(result_entry),
    .pop_i  (pop),
    .valid_o(queued),
    .entry_o(queued_entry)
  );

  // a result that enters no block leaves the engine in one cycle
  assign pop = queued && (step_q == STEP_IDLE || (step_q == STEP_DECIDE && !enter && !hold));
  assign channel = work_q.channel;

  // which gates close a block
  assign enter = work_q.enter;
  assign close_early_due = step_q == STEP_DECIDE && block_open_q[channel]
      && (!enter || work_q.epoch != info_q[channel].epoch);
  assign close_full_due = step_q == STEP_DONE && count_q[channel] == info_q[channel].block;

  // A block job waits here while the previous one is still in the staging register.
  assign hold = (close_early_due || close_full_due) && !stage_free;
  assign close_early = close_early_due && !hold;
  assign close_full = close_full_due && !hold;
  assign start_block = step_q == STEP_DECIDE && !hold && enter
      && (!block_open_q[channel] || close_early);
  assign adding = step_q == STEP_ACC;
  assign limb_step = step_q == STEP_LIMBS || (step_q == STEP_DECIDE && enter && !hold);
  assign emit = close_early || close_full;
  assign single_gate = count_q[channel] == BLOCK_W'(1);

  // engine steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q  <= STEP_IDLE;
      chunk_q <= '0;
    end else begin
      unique case (step_q)
        STEP_IDLE: begin
          if (queued) step_q <= STEP_DECIDE;
        end
        STEP_DECIDE: begin
          if (hold) step_q <= STEP_DECIDE;
          else if (enter) step_q <= STEP_LIMBS;
          else if (!queued) step_q <= STEP_IDLE;
        end
        STEP_LIMBS: begin
          if (limb_q == LIMB_LAST) step_q <= STEP_ABS;
        end
        STEP_ABS: step_q <= STEP_MUL;
        STEP_MUL: begin
          chunk_q <= '0;
          if (mul_busy == '0) step_q <= STEP_ACC;
        end
        STEP_ACC: begin
          chunk_q <= chunk_q + 1'b1;
          if (chunk_q == CHUNK_LAST) step_q <= STEP_DONE;
        end
        STEP_DONE: begin
          if (!hold) step_q <= STEP_IDLE;
        end
        default:  step_q <= STEP_IDLE;
      endcase
    end
  end

  // v and v_prev are taken into shift registers with the result, so that no channel or limb
  // select sits in front of the limb arithmetic. previous_q is current at every pop, because
  // it is written in STEP_DONE and no pop comes in that step.
  always_ff @(posedge clk_i) begin
    if (pop) begin
      work_q          <= queued_entry;
      value_rest_q    <= queued_entry.value;
      previous_rest_q <= previous_q[queued_entry.channel];
    end else if (limb_step) begin
      value_rest_q    <= value_rest_q >> LSQ_LIMB_W;
      previous_rest_q <= previous_rest_q >> LSQ_LIMB_W;
    end
  end

  // -v, v - v_prev and v_prev - v, one 16-bit limb per cycle
  // Each limb takes its carry or borrow from a flop, from STEP_DECIDE through STEP_LIMBS,
  // because a 64-bit negation or subtraction in one cycle came within a few tenths of the
  // clock in synthesis. The top limb of v - v_prev is sign-extended, so its top bit is the
  // sign of the step.
  assign value_limb = value_rest_q[LSQ_LIMB_W-1:0];
  assign previous_limb = previous_rest_q[LSQ_LIMB_W-1:0];
  assign value_sign = limb_q == LIMB_LAST && value_limb[LSQ_LIMB_W-1];
  assign previous_sign = limb_q == LIMB_LAST && previous_limb[LSQ_LIMB_W-1];
  assign negate_carry = limb_q == '0 || negate_carry_q;
  assign rise_borrow = limb_q != '0 && rise_borrow_q;
  assign fall_borrow = limb_q != '0 && fall_borrow_q;
  assign negate_limb = {1'b0, ~value_limb} + (LSQ_LIMB_W + 1)'(negate_carry);
  assign rise_limb = {value_sign, value_limb} - {previous_sign, previous_limb}
      - (LSQ_LIMB_W + 1)'(rise_borrow);
  assign fall_limb = {1'b0, previous_limb} - {1'b0, value_limb} - (LSQ_LIMB_W + 1)'(fall_borrow);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limb_q <= '0;
    end else if (limb_step) begin
      limb_q <= limb_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (limb_step) begin
      negated_q      <= {negate_limb[LSQ_LIMB_W-1:0], negated_q[DEV_W-1:LSQ_LIMB_W]};
      rise_q         <= {rise_limb[LSQ_LIMB_W-1:0], rise_q[DEV_W-1:LSQ_LIMB_W]};
      fall_q         <= {fall_limb[LSQ_LIMB_W-1:0], fall_q[DEV_W-1:LSQ_LIMB_W]};
      negate_carry_q <= negate_limb[LSQ_LIMB_W];
      rise_borrow_q  <= rise_limb[LSQ_LIMB_W];
      fall_borrow_q  <= fall_limb[LSQ_LIMB_W];
      falling_q      <= rise_limb[LSQ_LIMB_W];
    end
    // the first gate of a block has no step
    if (step_q == STEP_DECIDE) begin
      first_gate_q <= start_block;
    end
  end

  // |v| and |v - v_prev|, which fit 64 bits, from flops from STEP_ABS on
  assign abs_value = work_q.value[DEV_W-1] ? negated_q : work_q.value;

  always_comb begin
    if (first_gate_q) begin
      abs_step = '0;
    end else if (falling_q) begin
      abs_step = fall_q;
    end else begin
      abs_step = rise_q;
    end
  end

  kt_lsq_mul #(
    .A_LIMBS(LIMBS),
    .B_LIMBS(LIMBS)
  ) u_mul_value (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (step_q == STEP_ABS),
    .a_i      (abs_value),
    .b_i      (abs_value),
    .a_low_i  (abs_value[LSQ_LIMB_W-1:0]),
    .b_low_i  (abs_value[LSQ_LIMB_W-1:0]),
    .busy_o   (mul_busy[0]),
    .settled_o(mul_settled[0]),
    .product_o(value_square)
  );

  kt_lsq_mul #(
    .A_LIMBS(LIMBS),
    .B_LIMBS(LIMBS)
  ) u_mul_step (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (step_q == STEP_ABS),
    .a_i      (abs_step),
    .b_i      (abs_step),
    .a_low_i  (abs_step[LSQ_LIMB_W-1:0]),
    .b_low_i  (abs_step[LSQ_LIMB_W-1:0]),
    .busy_o   (mul_busy[1]),
    .settled_o(mul_settled[1]),
    .product_o(step_square)
  );

  // chunked sums
  assign wide_value        = WIDE_W'($signed(work_q.value));
  assign wide_value_square = WIDE_W'(value_square);
  assign wide_step_square  = WIDE_W'(step_square);

  always_comb begin
    addend_v  = '0;
    addend_vv = '0;
    addend_dd = '0;
    if (adding) begin
      addend_v  = wide_value[chunk_q*LSQ_CHUNK_W+:LSQ_CHUNK_W];
      addend_vv = wide_value_square[chunk_q*LSQ_CHUNK_W+:LSQ_CHUNK_W];
      addend_dd = wide_step_square[chunk_q*LSQ_CHUNK_W+:LSQ_CHUNK_W];
    end
  end

  kt_lsq_acc #(
    .WIDTH (STATS_SV_W),
    .SIGNED(1'b1)
  ) u_acc_v (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .channel_i(channel),
    .add_i    (adding),
    .chunk_i  (chunk_q),
    .addend_i (addend_v),
    .open_i   (start_block),
    .sum_o    (sum_v)
  );

  kt_lsq_acc #(
    .WIDTH(STATS_SVV_W)
  ) u_acc_vv (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .channel_i(channel),
    .add_i    (adding),
    .chunk_i  (chunk_q),
    .addend_i (addend_vv),
    .open_i   (start_block),
    .sum_o    (sum_vv)
  );

  kt_lsq_acc #(
    .WIDTH(STATS_SDD_W)
  ) u_acc_dd (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .channel_i(channel),
    .add_i    (adding),
    .chunk_i  (chunk_q),
    .addend_i (addend_dd),
    .open_i   (start_block),
    .sum_o    (sum_dd)
  );

  // block state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_open_q <= '0;
    end else begin
      if (close_early || close_full) begin
        block_open_q[channel] <= 1'b0;
      end
      if (start_block) begin
        block_open_q[channel] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_block) begin
      info_q[channel] <= '{
          mode: work_q.mode,
          epoch: work_q.epoch,
          gate: work_q.gate,
          open_ts: work_q.open_ts,
          block: work_q.block,
          uncal: 1'b0,
          clamp: 1'b0,
          saturated: 1'b0
      };
      count_q[channel] <= '0;
      min_q[channel] <= work_q.value;
      max_q[channel] <= work_q.value;
    end
    if (adding && chunk_q == '0) begin
      count_q[channel]          <= count_q[channel] + 1'b1;
      info_q[channel].uncal     <= info_q[channel].uncal || work_q.uncal;
      info_q[channel].clamp     <= info_q[channel].clamp || work_q.clamp;
      info_q[channel].saturated <= info_q[channel].saturated || work_q.saturated;
      if ($signed(work_q.value) < $signed(min_q[channel])) min_q[channel] <= work_q.value;
      if ($signed(work_q.value) > $signed(max_q[channel])) max_q[channel] <= work_q.value;
    end
    if (step_q == STEP_DONE) begin
      previous_q[channel] <= work_q.value;
    end
  end

  // job of a closing block
  // One gate gives no spread, so that block goes to kt_fin flagged no-data with zero operands.
  always_comb begin
    ops = '{
        max: max_q[channel],
        min: min_q[channel],
        sdd: sum_dd[channel],
        svv: sum_vv[channel],
        sv: sum_v[channel],
        k: count_q[channel]
    };
    if (single_gate) ops = '0;
    meta                 = '0;
    meta.kind            = JOB_STATS;
    meta.channel         = channel;
    meta.mode            = info_q[channel].mode;
    meta.epoch           = info_q[channel].epoch;
    meta.gate            = info_q[channel].gate;
    meta.flags.partial   = close_early;
    meta.flags.no_data   = single_gate;
    meta.flags.uncal     = info_q[channel].uncal;
    meta.flags.clamp     = info_q[channel].clamp;
    meta.flags.saturated = info_q[channel].saturated;
    meta.samples         = SAMPLES_W'(count_q[channel]);
    meta.open_ts         = info_q[channel].open_ts;
    meta.block           = info_q[channel].block;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
    end else begin
      if (emit) begin
        job_valid_q <= 1'b1;
      end else if (job_taken_i) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      job_q.meta     <= meta;
      job_q.operands <= OPERAND_W'(ops);
    end
  end

  assign stage_free  = !job_valid_q || job_taken_i;
  assign job_valid_o = job_valid_q;
  assign job_o       = job_q;

  // The block that a commit closes waits for a gate result that comes after the commit has
  // completed, so the reservation goes back with the channel's marker and the job is sent
  // unreserved.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      release_q <= marker_i;
    end
  end

  assign release_o = release_q;

  `KT_ASSERT_NEVER(two_closes, close_early && close_full)
  `KT_ASSERT(no_empty_block, emit |-> count_q[channel] != '0)
  `KT_ASSERT(taken_when_staged, job_taken_i |-> job_valid_q)
  `KT_ASSERT(stage_loaded_when_free, emit |-> stage_free)
  `KT_ASSERT(limbs_from_zero, step_q == STEP_DECIDE |-> limb_q == '0)
  `KT_ASSERT(value_taken, step_q == STEP_DECIDE |-> value_rest_q == work_q.value)
  `KT_ASSERT(
      previous_taken,
      (step_q == STEP_DECIDE && enter && !start_block) |-> previous_rest_q == previous_q[channel])
  `KT_ASSERT(block_length_kept, step_q == STEP_DONE |-> count_q[channel] <= info_q[channel].block)
  `KT_ASSERT(
      block_setting_in_range,
      start_block |-> (work_q.block >= BLOCK_W'(BLOCK_MIN) && work_q.block <= BLOCK_W'(BLOCK_MAX)))
  `KT_ASSERT(squares_settled, adding |-> mul_settled == '1)
  `KT_ASSERT_KNOWN(job_valid_known, job_valid_o)

endmodule
