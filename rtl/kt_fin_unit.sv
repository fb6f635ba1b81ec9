`include "kt_assert.svh"

// One recurrence unit of the final arithmetic, working on a whole job.
// It keeps the job's normalized operands, runs the job's quotients one after
// another on its divider and rounds each as the next one starts. A finished
// job waits in the output registers until it is retired, so the unit can
// already run its next job.
module kt_fin_unit #(
  parameter int unsigned OPERAND_W = 128,
  parameter int unsigned TAG_W     = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // prepared job
  input  logic                         load_i,
  output logic                         ready_o,
  input  logic [            TAG_W-1:0] tag_i,
  input  logic                         zero_i,
  input  logic [        OPERAND_W-1:0] count_ftb_i,
  input  logic [$clog2(OPERAND_W)-1:0] count_ftb_msb_i,
  input  logic [        OPERAND_W-1:0] delta_time_i,
  input  logic [$clog2(OPERAND_W)-1:0] delta_time_msb_i,
  input  logic [        OPERAND_W-1:0] nominal_time_i,
  input  logic [$clog2(OPERAND_W)-1:0] nominal_time_msb_i,

  // finished job
  output logic             out_valid_o,
  input  logic             out_take_i,
  output logic [TAG_W-1:0] out_tag_o,
  output logic [     63:0] out_value0_o,
  output logic [     63:0] out_value1_o,
  output logic [     63:0] out_deviation_o,
  output logic             out_saturated_o
);

  localparam int unsigned INDEX_W = $clog2(OPERAND_W);
  localparam int unsigned SCALE_W = INDEX_W + 3;
  localparam int unsigned QUOT_W = 66;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned SLOT_W = 2;

  // quotient program of a reciprocal job
  // Each result is q * 2^scale, with q = numerator / (2 * denominator) after
  // normalization. Value0 takes 16 from P = dn * F * 2^16 and 1 for the halved
  // q, value1 takes -16 + 1, and the deviation's quotient
  // dn * F * 2^80 / (NOM * dt) takes 80 + 1.
  localparam logic [SLOT_W-1:0] SLOT_VALUE0 = 2'd0;
  localparam logic [SLOT_W-1:0] SLOT_VALUE1 = 2'd1;
  localparam logic [SLOT_W-1:0] SLOT_DEVIATION = 2'd2;
  localparam logic [STEP_W-1:0] STEPS_BINARY64 = 6'd28;
  localparam logic [STEP_W-1:0] STEPS_FIXED = 6'd33;
  localparam int SCALE_VALUE0 = 17;
  localparam int SCALE_VALUE1 = -15;
  localparam int SCALE_DEVIATION = 81;

  localparam logic [63:0] BINARY64_INF = 64'h7FF0_0000_0000_0000;
  localparam logic [63:0] DEVIATION_OF_ZERO = 64'hFFFF_0000_0000_0000;

  typedef enum logic [1:0] {
    UNIT_IDLE,
    UNIT_RUN,
    UNIT_DONE
  } unit_state_e;

  unit_state_e                 state_q;
  logic        [   SLOT_W-1:0] issue_q;
  logic        [   SLOT_W-1:0] running_q;

  logic        [    TAG_W-1:0] tag_q;
  logic        [OPERAND_W-1:0] count_ftb_q;
  logic        [  INDEX_W-1:0] count_ftb_msb_q;
  logic        [OPERAND_W-1:0] delta_time_q;
  logic        [  INDEX_W-1:0] delta_time_msb_q;
  logic        [OPERAND_W-1:0] nominal_time_q;
  logic        [  INDEX_W-1:0] nominal_time_msb_q;

  logic        [         63:0] value0_q;
  logic        [         63:0] value1_q;
  logic        [         63:0] deviation_q;
  logic                        saturated_q;

  logic                        out_valid_q;
  logic        [    TAG_W-1:0] out_tag_q;
  logic        [         63:0] out_value0_q;
  logic        [         63:0] out_value1_q;
  logic        [         63:0] out_deviation_q;
  logic                        out_saturated_q;

  logic                        div_start;
  logic        [OPERAND_W-1:0] div_numer;
  logic        [OPERAND_W-1:0] div_denom;
  logic        [   STEP_W-1:0] div_steps;
  logic signed [  SCALE_W-1:0] div_scale;
  logic                        div_fixed;
  logic                        div_idle;
  logic                        div_done;
  logic        [   QUOT_W-1:0] div_quot;
  logic                        div_inexact;

  logic signed [  SCALE_W-1:0] scale_q;
  logic                        fixed_q;

  logic                        round_valid;
  logic        [   SLOT_W-1:0] round_slot;
  logic        [         63:0] round_value;
  logic                        round_saturated;

  logic                        finished;
  logic                        out_free;

  // operand store
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      tag_q              <= tag_i;
      count_ftb_q        <= count_ftb_i;
      count_ftb_msb_q    <= count_ftb_msb_i;
      delta_time_q       <= delta_time_i;
      delta_time_msb_q   <= delta_time_msb_i;
      nominal_time_q     <= nominal_time_i;
      nominal_time_msb_q <= nominal_time_msb_i;
    end
  end

  // quotient issue
  always_comb begin
    div_numer = count_ftb_q;
    div_denom = delta_time_q;
    div_steps = STEPS_BINARY64;
    div_fixed = 1'b0;
    div_scale = SCALE_W'($signed({1'b0, count_ftb_msb_q})) -
        SCALE_W'($signed({1'b0, delta_time_msb_q})) + SCALE_W'(SCALE_VALUE0);
    unique case (issue_q)
      SLOT_VALUE1: begin
        div_numer = delta_time_q;
        div_denom = count_ftb_q;
        div_scale = SCALE_W'($signed({1'b0, delta_time_msb_q})) -
            SCALE_W'($signed({1'b0, count_ftb_msb_q})) + SCALE_W'(SCALE_VALUE1);
      end
      SLOT_DEVIATION: begin
        div_denom = nominal_time_q;
        div_steps = STEPS_FIXED;
        div_fixed = 1'b1;
        div_scale = SCALE_W'($signed({1'b0, count_ftb_msb_q})) -
            SCALE_W'($signed({1'b0, nominal_time_msb_q})) + SCALE_W'(SCALE_DEVIATION);
      end
      default: ;
    endcase
  end

  assign div_start = (state_q == UNIT_RUN) && div_idle && (issue_q <= SLOT_DEVIATION);

  kt_fin_div #(
    .OPERAND_W(OPERAND_W),
    .QUOT_W   (QUOT_W),
    .STEP_W   (STEP_W)
  ) u_div (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (div_start),
    .numer_i  (div_numer),
    .denom_i  (div_denom),
    .steps_i  (div_steps),
    .idle_o   (div_idle),
    .done_o   (div_done),
    .quot_o   (div_quot),
    .inexact_o(div_inexact)
  );

  // the running quotient's format and scale travel to the rounding stage
  always_ff @(posedge clk_i) begin
    if (div_start) begin
      scale_q <= div_scale;
      fixed_q <= div_fixed;
    end
  end

  kt_fin_round #(
    .QUOT_W (QUOT_W),
    .SCALE_W(SCALE_W),
    .SLOT_W (SLOT_W)
  ) u_round (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (div_done),
    .fixed_i    (fixed_q),
    .slot_i     (running_q),
    .scale_i    (scale_q),
    .quot_i     (div_quot),
    .inexact_i  (div_inexact),
    .valid_o    (round_valid),
    .slot_o     (round_slot),
    .value_o    (round_value),
    .saturated_o(round_saturated)
  );

  // job results
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      value0_q    <= '0;
      value1_q    <= BINARY64_INF;
      deviation_q <= DEVIATION_OF_ZERO;
      saturated_q <= 1'b0;
    end else if (round_valid) begin
      unique case (round_slot)
        SLOT_VALUE0: value0_q <= round_value;
        SLOT_VALUE1: value1_q <= round_value;
        default: begin
          deviation_q <= round_value;
          saturated_q <= round_saturated;
        end
      endcase
    end
  end

  // control
  // Quotients finish in issue order, so the deviation's rounding ends the job.
  assign finished = round_valid && (round_slot == SLOT_DEVIATION);
  assign out_free = !out_valid_q || out_take_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= UNIT_IDLE;
      issue_q     <= '0;
      running_q   <= '0;
      out_valid_q <= 1'b0;
    end else begin
      unique case (state_q)
        UNIT_IDLE: begin
          if (load_i) begin
            issue_q <= '0;
            state_q <= zero_i ? UNIT_DONE : UNIT_RUN;
          end
        end
        UNIT_RUN: begin
          if (div_start) begin
            issue_q   <= issue_q + 1'b1;
            running_q <= issue_q;
          end
          if (finished) state_q <= UNIT_DONE;
        end
        UNIT_DONE: begin
          if (out_free) state_q <= UNIT_IDLE;
        end
        default: state_q <= UNIT_IDLE;
      endcase

      if (state_q == UNIT_DONE && out_free) begin
        out_valid_q <= 1'b1;
      end else if (out_take_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == UNIT_DONE && out_free) begin
      out_tag_q       <= tag_q;
      out_value0_q    <= value0_q;
      out_value1_q    <= value1_q;
      out_deviation_q <= deviation_q;
      out_saturated_q <= saturated_q;
    end
  end

  assign ready_o         = (state_q == UNIT_IDLE);
  assign out_valid_o     = out_valid_q;
  assign out_tag_o       = out_tag_q;
  assign out_value0_o    = out_value0_q;
  assign out_value1_o    = out_value1_q;
  assign out_deviation_o = out_deviation_q;
  assign out_saturated_o = out_saturated_q;

  `KT_ASSERT(load_when_ready, load_i |-> (state_q == UNIT_IDLE))
  `KT_ASSERT(take_only_valid, out_take_i |-> out_valid_q)
  `KT_ASSERT(round_in_order, round_valid |-> (state_q == UNIT_RUN))

endmodule
