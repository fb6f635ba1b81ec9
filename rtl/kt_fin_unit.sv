`include "kt_assert.svh"

// One recurrence unit of the final arithmetic, working on a whole job.
// A small program per job kind forms the exact operands in ten wide
// registers with the limb multiplier and a 64-bit piece adder, then runs each
// quotient (or quotient and square root) through normalization, the divider
// and one rounding. A finished job waits in the output registers until it is
// retired, so the unit can already run its next job.
module kt_fin_unit
  import kt_pkg::*;
  import kt_fin_pkg::*;
#(
  parameter int unsigned TAG_W = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // job
  input  logic                    load_i,
  output logic                    ready_o,
  input  logic        [TAG_W-1:0] tag_i,
  input  kt_fin_job_t             job_i,

  // finished job
  output logic                     out_valid_o,
  input  logic                     out_take_i,
  output logic       [  TAG_W-1:0] out_tag_o,
  output kt_result_t               out_result_o,
  output logic       [BLOCK_W-1:0] out_block_o
);

  localparam int unsigned INDEX_W = $clog2(WIDE_W);
  localparam int unsigned SCALE_W = 12;
  localparam int unsigned PIECE_IDX_W = $clog2(WIDE_PIECES);
  localparam int unsigned ROOT_FIRST = QUOT_W;
  localparam int unsigned BINARY64_TOP = 56;

  localparam logic [63:0] BINARY64_INF = 64'h7FF0_0000_0000_0000;
  localparam logic [63:0] DEVIATION_OF_ZERO = 64'hFFFF_0000_0000_0000;
  localparam logic [63:0] DEVIATION_HIGH = 64'h7FFF_FFFF_FFFF_FFFF;

  // the job fields that the result copies
  typedef struct packed {
    logic [CH_W-1:0]       channel;
    kt_mode_e              mode;
    logic [EPOCH_W-1:0]    epoch;
    logic [GATE_IDX_W-1:0] gate;
    kt_result_flags_t      flags;
    logic [TS_W-1:0]       open_ts;
    logic [BLOCK_W-1:0]    block;
  } label_t;

  typedef enum logic [3:0] {
    UNIT_IDLE,
    UNIT_FETCH,
    UNIT_EXEC,
    UNIT_MUL,
    UNIT_ADD,
    UNIT_DONE
  } unit_state_e;

  // The quotient engine runs one quotient while the program goes on with its
  // products and differences. It reads both operands in its first two cycles.
  typedef enum logic [2:0] {
    QUO_IDLE,
    QUO_NORM,
    QUO_CHOOSE,
    QUO_DIVIDE,
    QUO_ROOT,
    QUO_ROUND
  } quo_state_e;

  unit_state_e                     state_q;
  quo_state_e                      quo_state_q;
  slot_e                           quo_slot_q;
  fmt_e                            quo_fmt_q;
  logic signed   [    EXTRA_W-1:0] quo_extra_q;
  logic                            quo_negative_q;
  prog_e                           prog_q;
  logic          [       PC_W-1:0] pc_q;
  instr_t                          instr_q;
  logic          [      TAG_W-1:0] tag_q;
  label_t                          label_q;
  logic          [     WIDE_W-1:0] regs_q          [REGS];

  // result fields
  logic          [           63:0] value0_q;
  logic          [           63:0] value1_q;
  logic          [           63:0] deviation_q;
  logic          [           63:0] field_count_q;
  logic          [           63:0] field_time_q;
  logic          [  SAMPLES_W-1:0] samples_q;
  logic                            saturated_q;
  logic                            sign_q;
  logic                            stats_q;

  // piece adder
  logic                            add_from_mul_q;
  logic          [PIECE_IDX_W-1:0] piece_q;
  logic                            piece_carry_q;

  // quotient
  logic          [    INDEX_W-1:0] numer_msb_q;
  logic                            numer_zero_q;
  logic          [    INDEX_W-1:0] denom_msb_q;
  logic                            denom_zero_q;
  logic signed   [    SCALE_W-1:0] scale_q;
  logic signed   [    SCALE_W-1:0] root_exponent_q;
  logic                            fixed_q;
  logic                            root_sticky_q;

  logic          [     WIDE_W-1:0] source_a;
  logic          [     WIDE_W-1:0] source_b;

  // load
  kt_lsq_sums_t                    sums;
  kt_ratio_ops_t                   ratio_ops;
  kt_pulse_ops_t                   pulse_ops;
  kt_stats_ops_t                   stats_ops;
  prog_e                           load_prog;
  logic          [     WIDE_W-1:0] load_regs       [REGS];

  // Bits above a register's width are never read, so synthesis drops their flops.
  function automatic logic [WIDE_W-1:0] reg_mask(logic [REG_IDX_W-1:0] register);
    logic [WIDE_W-1:0] mask;
    mask = '0;
    for (int index = 0; index < REGS; index++) begin
      if (register == REG_IDX_W'(index)) begin
        mask = (REG_BITS[index] >= WIDE_W) ? '1 : ~({WIDE_W{1'b1}} << REG_BITS[index]);
      end
    end
    return mask;
  endfunction

  function automatic logic [WIDE_W-1:0] read_reg(logic [WIDE_W-1:0] regs[REGS], reg_e index);
    logic [WIDE_W-1:0] value;
    value = (index == RONE) ? WIDE_W'(1) : '0;
    for (int register = 0; register < REGS; register++) begin
      if (index == reg_e'(register)) value = regs[register] & reg_mask(REG_IDX_W'(register));
    end
    return value;
  endfunction

  function automatic logic [WIDE_PIECE_W-1:0] piece_of(logic [WIDE_W-1:0] value,
                                                       logic [PIECE_IDX_W-1:0] index);
    logic [WIDE_PIECE_W-1:0] piece;
    piece = '0;
    for (int slice = 0; slice < WIDE_PIECES; slice++) begin
      if (index == PIECE_IDX_W'(slice)) piece = value[slice*WIDE_PIECE_W+:WIDE_PIECE_W];
    end
    return piece;
  endfunction

  assign sums      = kt_lsq_sums_t'(job_i.operands[$bits(kt_lsq_sums_t)-1:0]);
  assign ratio_ops = kt_ratio_ops_t'(job_i.operands[$bits(kt_ratio_ops_t)-1:0]);
  assign pulse_ops = kt_pulse_ops_t'(job_i.operands[$bits(kt_pulse_ops_t)-1:0]);
  assign stats_ops = kt_stats_ops_t'(job_i.operands[$bits(kt_stats_ops_t)-1:0]);

  // program and registers of a new job
  always_comb begin
    for (int index = 0; index < REGS; index++) load_regs[index] = '0;
    load_prog = PROG_PASS;
    unique case (job_i.meta.kind)
      JOB_RECIP: begin
        load_regs[R0] = WIDE_W'(job_i.meta.delta_count);
        load_regs[R1] = WIDE_W'(job_i.meta.delta_time);
        load_regs[R6] = WIDE_W'(job_i.meta.ftb);
        load_regs[R7] = WIDE_W'(job_i.meta.nominal);
        unique case (job_i.meta.mode)
          MODE_RATIO: begin
            load_prog     = PROG_RATIO;
            load_regs[R2] = WIDE_W'(ratio_ops.delta_count_b);
            load_regs[R3] = WIDE_W'(ratio_ops.delta_time_b);
          end
          MODE_PULSE: begin
            load_prog     = PROG_PULSE;
            load_regs[R1] = WIDE_W'($signed(pulse_ops.sum_width));
            load_regs[R2] = WIDE_W'(pulse_ops.n);
            load_regs[R4] = WIDE_W'(pulse_ops.sum_period);
          end
          MODE_TOTAL: load_prog = PROG_TOTAL;
          default:    load_prog = PROG_RECIP;
        endcase
      end
      JOB_LSQ: begin
        load_prog     = (job_i.meta.mode == MODE_TI) ? PROG_INTERVAL : PROG_REGRESSION;
        load_regs[R0] = WIDE_W'(sums.n);
        load_regs[R1] = WIDE_W'(sums.sx);
        load_regs[R2] = WIDE_W'(sums.st);
        load_regs[R3] = WIDE_W'(sums.sxx);
        load_regs[R4] = WIDE_W'(sums.sxt);
        load_regs[R5] = WIDE_W'(sums.stt);
        load_regs[R6] = WIDE_W'(job_i.meta.ftb);
        load_regs[R7] = WIDE_W'(job_i.meta.nominal);
      end
      JOB_STATS: begin
        load_prog     = PROG_STATS;
        load_regs[R0] = WIDE_W'(stats_ops.k);
        load_regs[R1] = WIDE_W'($signed(stats_ops.sv));
        load_regs[R2] = WIDE_W'(stats_ops.svv);
        load_regs[R3] = WIDE_W'(stats_ops.sdd);
      end
      default: ;
    endcase
    if (job_i.meta.flags.no_data) load_prog = PROG_PASS;
  end

  // operands of the current instruction
  assign source_a = read_reg(regs_q, instr_q.src_a);
  assign source_b = read_reg(regs_q, instr_q.src_b);


  // multiplier
  logic              mul_start;
  logic              mul_done;
  logic [WIDE_W-1:0] mul_sum;
  logic [WIDE_W-1:0] mul_carry;

  assign mul_start = (state_q == UNIT_EXEC) && (instr_q.op == OP_MUL);

  kt_fin_mul #(
    .X_W   (MUL_X_W),
    .ACC_W (WIDE_W),
    .LIMB_W(MUL_LIMB_W),
    .ROWS_W(ROWS_W)
  ) u_mul (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .start_i(mul_start),
    .x_i    (source_a[MUL_X_W-1:0]),
    .y_i    (source_b[MUL_X_W-1:0]),
    .rows_i (instr_q.rows),
    .done_o (mul_done),
    .sum_o  (mul_sum),
    .carry_o(mul_carry)
  );

  // piece adder
  // It resolves a product (sum + carry), a difference (a + ~b + 1) or a
  // magnitude (0 + ~a + 1 when a is negative), one 64-bit piece per cycle,
  // and writes each piece into the destination as it goes.
  logic [WIDE_PIECE_W-1:0] piece_a;
  logic [WIDE_PIECE_W-1:0] piece_b;
  logic [WIDE_PIECE_W-1:0] piece_x;
  logic [WIDE_PIECE_W-1:0] piece_y;
  logic [  WIDE_PIECE_W:0] piece_sum;
  logic                    negate_a;

  assign piece_a  = piece_of(source_a, piece_q);
  assign piece_b  = piece_of(source_b, piece_q);
  assign negate_a = (instr_q.op == OP_ABS) && source_a[WIDE_W-1];

  always_comb begin
    if (add_from_mul_q) begin
      piece_x = piece_of(mul_sum, piece_q);
      piece_y = piece_of(mul_carry, piece_q);
    end else if (instr_q.op == OP_SUB) begin
      piece_x = piece_a;
      piece_y = ~piece_b;
    end else if (negate_a) begin
      piece_x = '0;
      piece_y = ~piece_a;
    end else begin
      piece_x = piece_a;
      piece_y = '0;
    end
  end

  assign piece_sum = {1'b0, piece_x} + {1'b0, piece_y} + (WIDE_PIECE_W + 1)'(piece_carry_q);

  // quotient engine start
  // The program moves on after a quotient starts. The denominator is read one
  // cycle after the numerator, while the program fetches its next
  // instruction, so nothing overwrites either operand before it is read.
  logic               quo_start;
  logic               denom_valid_q;
  logic               norm_in_valid;
  logic               norm_in_sel;
  logic [ WIDE_W-1:0] norm_in_value;
  logic               norm_out_valid;
  logic               norm_out_sel;
  logic [ WIDE_W-1:0] norm_out_value;
  logic [INDEX_W-1:0] norm_out_msb;
  logic               norm_out_zero;

  assign quo_start = (state_q == UNIT_EXEC) && (instr_q.op == OP_QUO) && (quo_state_q == QUO_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) denom_valid_q <= 1'b0;
    else denom_valid_q <= quo_start;
  end

  assign norm_in_valid = quo_start || denom_valid_q;
  assign norm_in_sel   = denom_valid_q;
  assign norm_in_value = denom_valid_q ? source_b : source_a;

  kt_fin_norm #(
    .WIDTH(WIDE_W),
    .SEL_W(1)
  ) u_norm (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(norm_in_valid),
    .sel_i  (norm_in_sel),
    .value_i(norm_in_value),
    .valid_o(norm_out_valid),
    .sel_o  (norm_out_sel),
    .value_o(norm_out_value),
    .msb_o  (norm_out_msb),
    .zero_o (norm_out_zero)
  );

  // divider
  logic                      div_start;
  logic        [        5:0] div_steps;
  logic                      div_idle;
  logic                      div_done;
  logic        [ QUOT_W-1:0] div_quot;
  logic                      div_inexact;
  logic                      special;
  logic signed [SCALE_W-1:0] quotient_scale;

  assign special = numer_zero_q || denom_zero_q;
  assign div_start = (quo_state_q == QUO_CHOOSE) && !special;
  assign div_steps = (quo_fmt_q == FMT_ROOT) ? STEPS_ROOT :
                     (quo_fmt_q == FMT_FIXED) ? STEPS_FIXED : STEPS_BINARY64;

  // value = quotient * 2^(scale - 56), or 2^(scale - 66) for the deviation
  assign quotient_scale = SCALE_W'($signed(
      {1'b0, numer_msb_q}
  )) - SCALE_W'($signed(
      {1'b0, denom_msb_q}
  )) + SCALE_W'(1) + SCALE_W'(quo_extra_q);

  kt_fin_div #(
    .OPERAND_W(WIDE_W),
    .QUOT_W   (QUOT_W),
    .STEP_W   (6)
  ) u_div (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .load_numer_i(norm_out_valid && !norm_out_sel),
    .numer_i     (norm_out_value),
    .load_denom_i(norm_out_valid && norm_out_sel),
    .denom_i     (norm_out_value),
    .start_i     (div_start),
    .steps_i     (div_steps),
    .idle_o      (div_idle),
    .done_o      (div_done),
    .quot_o      (div_quot),
    .inexact_o   (div_inexact)
  );

  // square root
  // The root needs an even power of two: an odd exponent drops the quotient's
  // lowest bit into the sticky bit, because floor(floor(x) / 2) = floor(x / 2).
  logic                      root_start;
  logic                      root_odd;
  logic signed [SCALE_W-1:0] root_exponent_even;
  logic        [ QUOT_W-1:0] radicand;
  logic                      root_done;
  logic        [ ROOT_W-1:0] root;
  logic                      root_inexact;

  assign root_start         = (quo_state_q == QUO_DIVIDE) && div_done && (quo_fmt_q == FMT_ROOT);
  assign root_odd           = root_exponent_q[0];
  assign root_exponent_even = root_exponent_q + $signed(SCALE_W'(root_odd));
  assign radicand           = root_odd ? (div_quot >> 1) : div_quot;

  kt_fin_sqrt #(
    .RADICAND_W(QUOT_W)
  ) u_sqrt (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .start_i   (root_start),
    .radicand_i(radicand),
    .done_o    (root_done),
    .root_o    (root),
    .inexact_o (root_inexact)
  );

  // rounding
  logic                    round_valid_in;
  logic [QUOT_ROUND_W-1:0] round_quot;
  logic                    round_inexact;
  logic                    round_valid;
  logic                    unused_round_slot;
  logic [            63:0] round_value;
  logic                    round_saturated;

  assign round_valid_in = ((quo_state_q == QUO_DIVIDE) && div_done &&
                           (quo_fmt_q != FMT_ROOT)) ||
                          ((quo_state_q == QUO_ROOT) && root_done);
  assign round_quot = (quo_state_q == QUO_ROOT) ? QUOT_ROUND_W'(root) : div_quot[QUOT_ROUND_W-1:0];
  assign round_inexact = (quo_state_q == QUO_ROOT) ? (root_sticky_q || root_inexact) : div_inexact;

  kt_fin_round #(
    .QUOT_W (QUOT_ROUND_W),
    .SCALE_W(SCALE_W),
    .SLOT_W (1)
  ) u_round (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (round_valid_in),
    .fixed_i    (fixed_q),
    .slot_i     (1'b0),
    .scale_i    (scale_q),
    .quot_i     (round_quot),
    .inexact_i  (round_inexact),
    .valid_o    (round_valid),
    .slot_o     (unused_round_slot),
    .value_o    (round_value),
    .saturated_o(round_saturated)
  );

  // result of the current quotient, rounded or special
  logic        slot_write;
  logic [63:0] slot_value;
  logic        slot_saturated;

  always_comb begin
    slot_write     = 1'b0;
    slot_value     = round_value;
    slot_saturated = 1'b0;
    if (quo_state_q == QUO_CHOOSE && special) begin
      slot_write = 1'b1;
      if (numer_zero_q) begin
        slot_value = (quo_fmt_q == FMT_FIXED) ? DEVIATION_OF_ZERO : '0;
      end else begin
        slot_value     = (quo_fmt_q == FMT_FIXED) ? DEVIATION_HIGH : BINARY64_INF;
        slot_saturated = (quo_fmt_q == FMT_FIXED);
        if (quo_negative_q) slot_value[63] = 1'b1;
      end
    end else if (quo_state_q == QUO_ROUND && round_valid) begin
      slot_write     = 1'b1;
      slot_saturated = round_saturated;
      if (quo_negative_q) slot_value[63] = 1'b1;
    end
  end

  // control
  logic out_free;
  logic out_valid_q;
  logic quo_idle;

  assign out_free = !out_valid_q || out_take_i;
  assign quo_idle = (quo_state_q == QUO_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= UNIT_IDLE;
      quo_state_q <= QUO_IDLE;
      pc_q        <= '0;
      out_valid_q <= 1'b0;
    end else begin
      // program
      unique case (state_q)
        UNIT_IDLE: begin
          if (load_i) begin
            pc_q    <= '0;
            state_q <= UNIT_FETCH;
          end
        end
        UNIT_FETCH: begin
          pc_q    <= pc_q + 1'b1;
          state_q <= UNIT_EXEC;
        end
        UNIT_EXEC: begin
          unique case (instr_q.op)
            OP_MUL:         state_q <= UNIT_MUL;
            OP_SUB, OP_ABS: state_q <= UNIT_ADD;
            OP_QUO: begin
              if (quo_idle) state_q <= UNIT_FETCH;
            end
            default: begin
              if (quo_idle) state_q <= UNIT_DONE;
            end
          endcase
        end
        UNIT_MUL: begin
          if (mul_done) state_q <= UNIT_ADD;
        end
        UNIT_ADD: begin
          if (piece_q == PIECE_IDX_W'(WIDE_PIECES - 1)) state_q <= UNIT_FETCH;
        end
        UNIT_DONE: begin
          if (out_free) state_q <= UNIT_IDLE;
        end
        default: state_q <= UNIT_IDLE;
      endcase

      // quotient engine
      unique case (quo_state_q)
        QUO_IDLE: begin
          if (quo_start) quo_state_q <= QUO_NORM;
        end
        QUO_NORM: begin
          if (norm_out_valid && norm_out_sel) quo_state_q <= QUO_CHOOSE;
        end
        QUO_CHOOSE: begin
          quo_state_q <= special ? QUO_IDLE : QUO_DIVIDE;
        end
        QUO_DIVIDE: begin
          if (div_done) quo_state_q <= (quo_fmt_q == FMT_ROOT) ? QUO_ROOT : QUO_ROUND;
        end
        QUO_ROOT: begin
          if (root_done) quo_state_q <= QUO_ROUND;
        end
        QUO_ROUND: begin
          if (round_valid) quo_state_q <= QUO_IDLE;
        end
        default: quo_state_q <= QUO_IDLE;
      endcase

      if (state_q == UNIT_DONE && out_free) begin
        out_valid_q <= 1'b1;
      end else if (out_take_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // datapath
  always_ff @(posedge clk_i) begin
    if (state_q == UNIT_IDLE && load_i) begin
      prog_q <= load_prog;
      tag_q <= tag_i;
      label_q <= '{
          channel: job_i.meta.channel,
          mode: job_i.meta.mode,
          epoch: job_i.meta.epoch,
          gate: job_i.meta.gate,
          flags: job_i.meta.flags,
          open_ts: job_i.meta.open_ts,
          block: job_i.meta.block
      };
      regs_q <= load_regs;
      value0_q <= '0;
      value1_q <= '0;
      deviation_q <= '0;
      saturated_q <= 1'b0;
      sign_q <= 1'b0;
      stats_q <= (job_i.meta.kind == JOB_STATS);
      field_count_q <= 64'(job_i.meta.delta_count);
      field_time_q <= job_i.meta.delta_time;
      samples_q <= job_i.meta.samples;
      if (job_i.meta.kind == JOB_STATS) begin
        field_count_q <= stats_ops.min;
        field_time_q  <= stats_ops.max;
      end
    end

    if (state_q == UNIT_FETCH) instr_q <= program_step(prog_q, pc_q);

    // adder
    if (state_q == UNIT_EXEC) begin
      add_from_mul_q <= 1'b0;
      piece_q        <= '0;
      piece_carry_q  <= (instr_q.op == OP_SUB) || negate_a;
      if (instr_q.op == OP_ABS) sign_q <= source_a[WIDE_W-1];
    end else if (state_q == UNIT_MUL && mul_done) begin
      add_from_mul_q <= 1'b1;
      piece_q        <= '0;
      piece_carry_q  <= 1'b0;
    end else if (state_q == UNIT_ADD) begin
      for (int register = 0; register < REGS; register++) begin
        for (int slice = 0; slice < WIDE_PIECES; slice++) begin
          if (instr_q.dst == REG_IDX_W'(register) && piece_q == PIECE_IDX_W'(slice)) begin
            regs_q[register][slice*WIDE_PIECE_W+:WIDE_PIECE_W] <= piece_sum[WIDE_PIECE_W-1:0];
          end
        end
      end
      piece_q       <= piece_q + 1'b1;
      piece_carry_q <= piece_sum[WIDE_PIECE_W];
    end

    // quotient operands
    if (quo_start) begin
      quo_slot_q     <= slot_e'(instr_q.dst);
      quo_fmt_q      <= instr_q.fmt;
      quo_extra_q    <= instr_q.extra;
      quo_negative_q <= instr_q.negate && sign_q;
    end
    if (norm_out_valid) begin
      if (norm_out_sel) begin
        denom_msb_q  <= norm_out_msb;
        denom_zero_q <= norm_out_zero;
      end else begin
        numer_msb_q  <= norm_out_msb;
        numer_zero_q <= norm_out_zero;
      end
    end

    if (div_start) begin
      fixed_q         <= (quo_fmt_q == FMT_FIXED);
      scale_q         <= quotient_scale;
      root_exponent_q <= quotient_scale - SCALE_W'(ROOT_FIRST);
    end
    if (root_start) begin
      root_sticky_q <= div_inexact || (root_odd && div_quot[0]);
      scale_q       <= (root_exponent_even >>> 1) + $signed(SCALE_W'(BINARY64_TOP));
    end

    // results
    if (slot_write) begin
      unique case (quo_slot_q)
        SLOT_VALUE0:    value0_q <= slot_value;
        SLOT_VALUE1:    value1_q <= slot_value;
        SLOT_DEVIATION: deviation_q <= slot_value;
        default:        field_time_q <= slot_value;
      endcase
      if (slot_saturated) saturated_q <= 1'b1;
    end
  end

  // output registers
  kt_result_t               result;
  kt_result_t               out_result_q;
  logic       [  TAG_W-1:0] out_tag_q;
  logic       [BLOCK_W-1:0] out_block_q;

  always_comb begin
    result                        = '0;
    result.header.kind            = stats_q ? RESULT_STATS : RESULT_GATE;
    result.header.channel         = label_q.channel;
    result.header.mode            = label_q.mode;
    result.header.flags           = label_q.flags;
    result.header.flags.saturated = label_q.flags.saturated || saturated_q;
    result.epoch                  = label_q.epoch;
    result.gate                   = label_q.gate;
    result.samples                = samples_q;
    result.value0                 = value0_q;
    result.value1                 = value1_q;
    result.deviation              = deviation_q;
    result.delta_count            = field_count_q;
    result.delta_time             = field_time_q;
    result.open_ts                = label_q.open_ts;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == UNIT_DONE && out_free) begin
      out_tag_q    <= tag_q;
      out_result_q <= result;
      out_block_q  <= label_q.block;
    end
  end

  assign ready_o      = (state_q == UNIT_IDLE);
  assign out_valid_o  = out_valid_q;
  assign out_tag_o    = out_tag_q;
  assign out_result_o = out_result_q;
  assign out_block_o  = out_block_q;

`ifndef SYNTHESIS
  // Every value a register takes fits its width.
  logic load_fits;
  logic write_fits;

  always_comb begin
    logic [WIDE_W-1:0] mask;
    load_fits  = 1'b1;
    write_fits = 1'b1;
    for (int register = 0; register < REGS; register++) begin
      mask = reg_mask(REG_IDX_W'(register));
      if ((load_regs[register] & ~mask) != '0) load_fits = 1'b0;
      if (instr_q.dst == REG_IDX_W'(register) && (piece_sum[WIDE_PIECE_W-1:0] & ~piece_of(
              mask, piece_q
          )) != '0) begin
        write_fits = 1'b0;
      end
    end
  end

  // operand ranges of the multiplier
  logic x_fits;
  logic y_fits;
  assign x_fits = (source_a[WIDE_W-1:MUL_X_W] == '0);
  assign y_fits = ((source_b >> (32'(instr_q.rows) * MUL_LIMB_W)) == '0) || (source_a == '0);
`endif

  `KT_ASSERT(load_when_ready, load_i |-> (state_q == UNIT_IDLE))
  `KT_ASSERT(take_only_valid, out_take_i |-> out_valid_q)
  `KT_ASSERT(mul_operands_fit, mul_start |-> (x_fits && y_fits))
  `KT_ASSERT(load_fits_registers, (load_i && state_q == UNIT_IDLE) |-> load_fits)
  `KT_ASSERT(write_fits_register, (state_q == UNIT_ADD) |-> write_fits)
  `KT_ASSERT(divider_idle_at_start, div_start |-> div_idle)
  // The program writes no register while the quotient engine reads its denominator.
  `KT_ASSERT(denominator_read_undisturbed, denom_valid_q |-> (state_q == UNIT_FETCH))
  // A difference of exact sums is never negative, so a subtraction never borrows out.
  `KT_ASSERT(
      difference_not_negative,
      (state_q == UNIT_ADD && instr_q.op == OP_SUB && !add_from_mul_q && piece_q == PIECE_IDX_W'(WIDE_PIECES - 1)) |-> piece_sum[WIDE_PIECE_W])

endmodule
