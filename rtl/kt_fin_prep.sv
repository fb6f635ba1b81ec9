`include "kt_assert.svh"

// Operand preparation for the recurrence units.
// A job's two products (nominal times delta time, then delta count times the
// timebase frequency) are formed on the limb multiplier, and every operand is
// normalized on its way into the output registers. The registers hold one
// prepared job until a recurrence unit takes it.
module kt_fin_prep
  import kt_pkg::*;
#(
  parameter int unsigned OPERAND_W = 128,
  parameter int unsigned TAG_W     = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // next compute job of the queue
  input  logic                 job_valid_i,
  input  logic [    TAG_W-1:0] job_tag_i,
  input  logic [  COUNT_W-1:0] job_delta_count_i,
  input  logic [     TS_W-1:0] job_delta_time_i,
  input  logic [    FTB_W-1:0] job_ftb_i,
  input  logic [NOMINAL_W-1:0] job_nominal_i,
  output logic                 job_take_o,

  // prepared operands
  output logic                         op_valid_o,
  input  logic                         op_take_i,
  output logic [            TAG_W-1:0] op_tag_o,
  output logic                         op_zero_o,
  output logic [        OPERAND_W-1:0] op_count_ftb_o,
  output logic [$clog2(OPERAND_W)-1:0] op_count_ftb_msb_o,
  output logic [        OPERAND_W-1:0] op_delta_time_o,
  output logic [$clog2(OPERAND_W)-1:0] op_delta_time_msb_o,
  output logic [        OPERAND_W-1:0] op_nominal_time_o,
  output logic [$clog2(OPERAND_W)-1:0] op_nominal_time_msb_o
);

  localparam int unsigned INDEX_W = $clog2(OPERAND_W);
  localparam int unsigned LIMB_W = 16;
  localparam int unsigned LIMBS = 4;
  localparam int unsigned MUL_W = LIMBS * LIMB_W;
  localparam int unsigned PROD_W = 2 * MUL_W;

  typedef enum logic [1:0] {
    SEL_DELTA_TIME,
    SEL_NOMINAL_TIME,
    SEL_COUNT_FTB
  } operand_sel_e;

  typedef enum logic [1:0] {
    PREP_IDLE,
    PREP_NOMINAL_TIME,
    PREP_COUNT_FTB,
    PREP_NORMALIZE
  } prep_state_e;

  if (OPERAND_W < PROD_W) begin : g_width_check
    $error("kt_fin_prep: OPERAND_W must hold a 128-bit product");
  end

  prep_state_e state_q, state_d;
  logic                         op_valid_q;
  logic         [    TAG_W-1:0] tag_q;
  logic         [  COUNT_W-1:0] delta_count_q;
  logic         [    FTB_W-1:0] ftb_q;

  logic         [OPERAND_W-1:0] count_ftb_q;
  logic         [  INDEX_W-1:0] count_ftb_msb_q;
  logic                         count_ftb_zero_q;
  logic         [OPERAND_W-1:0] delta_time_q;
  logic         [  INDEX_W-1:0] delta_time_msb_q;
  logic         [OPERAND_W-1:0] nominal_time_q;
  logic         [  INDEX_W-1:0] nominal_time_msb_q;

  logic                         start;
  logic                         mul_start;
  logic         [    MUL_W-1:0] mul_x;
  logic         [    MUL_W-1:0] mul_y;
  logic                         mul_done;
  logic         [   PROD_W-1:0] mul_product;

  logic                         norm_valid;
  operand_sel_e                 norm_sel;
  logic         [OPERAND_W-1:0] norm_value;
  logic                         norm_out_valid;
  logic         [          1:0] norm_out_sel;
  logic         [OPERAND_W-1:0] norm_out_value;
  logic         [  INDEX_W-1:0] norm_out_msb;
  logic                         norm_out_zero;

  // A new job may start while the previous one is being taken, because the
  // normalizer writes the output registers two cycles after its input at the
  // earliest.
  assign start      = (state_q == PREP_IDLE) && job_valid_i && (!op_valid_q || op_take_i);
  assign job_take_o = start;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      PREP_IDLE: begin
        if (start) state_d = PREP_NOMINAL_TIME;
      end
      PREP_NOMINAL_TIME: begin
        if (mul_done) state_d = PREP_COUNT_FTB;
      end
      PREP_COUNT_FTB: begin
        if (mul_done) state_d = PREP_NORMALIZE;
      end
      PREP_NORMALIZE: begin
        if (norm_out_valid && operand_sel_e'(norm_out_sel) == SEL_COUNT_FTB) state_d = PREP_IDLE;
      end
      default: state_d = PREP_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= PREP_IDLE;
      op_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == PREP_NORMALIZE && state_d == PREP_IDLE) begin
        op_valid_q <= 1'b1;
      end else if (op_take_i) begin
        op_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      tag_q         <= job_tag_i;
      delta_count_q <= job_delta_count_i;
      ftb_q         <= job_ftb_i;
    end
  end

  // products
  // The nominal product goes first, so delta time is normalized meanwhile.
  // The count product starts as soon as the array is free.
  always_comb begin
    mul_start = 1'b0;
    mul_x     = '0;
    mul_y     = '0;
    if (start) begin
      mul_start = 1'b1;
      mul_x     = job_nominal_i;
      mul_y     = job_delta_time_i;
    end else if (state_q == PREP_NOMINAL_TIME && mul_done) begin
      mul_start = 1'b1;
      mul_x     = MUL_W'(delta_count_q);
      mul_y     = MUL_W'(ftb_q);
    end
  end

  kt_fin_mul #(
    .LIMB_W(LIMB_W),
    .LIMBS (LIMBS)
  ) u_mul (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (mul_start),
    .x_i      (mul_x),
    .y_i      (mul_y),
    .done_o   (mul_done),
    .product_o(mul_product)
  );

  // normalization
  always_comb begin
    norm_valid = 1'b0;
    norm_sel   = SEL_DELTA_TIME;
    norm_value = '0;
    if (start) begin
      norm_valid = 1'b1;
      norm_sel   = SEL_DELTA_TIME;
      norm_value = OPERAND_W'(job_delta_time_i);
    end else if (mul_done) begin
      norm_valid = 1'b1;
      norm_sel   = (state_q == PREP_NOMINAL_TIME) ? SEL_NOMINAL_TIME : SEL_COUNT_FTB;
      norm_value = OPERAND_W'(mul_product);
    end
  end

  kt_fin_norm #(
    .WIDTH(OPERAND_W),
    .SEL_W(2)
  ) u_norm (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(norm_valid),
    .sel_i  (norm_sel),
    .value_i(norm_value),
    .valid_o(norm_out_valid),
    .sel_o  (norm_out_sel),
    .value_o(norm_out_value),
    .msb_o  (norm_out_msb),
    .zero_o (norm_out_zero)
  );

  always_ff @(posedge clk_i) begin
    if (norm_out_valid) begin
      unique case (operand_sel_e'(norm_out_sel))
        SEL_DELTA_TIME: begin
          delta_time_q     <= norm_out_value;
          delta_time_msb_q <= norm_out_msb;
        end
        SEL_NOMINAL_TIME: begin
          nominal_time_q     <= norm_out_value;
          nominal_time_msb_q <= norm_out_msb;
        end
        default: begin
          count_ftb_q      <= norm_out_value;
          count_ftb_msb_q  <= norm_out_msb;
          count_ftb_zero_q <= norm_out_zero;
        end
      endcase
    end
  end

  assign op_valid_o            = op_valid_q;
  assign op_tag_o              = tag_q;
  assign op_zero_o             = count_ftb_zero_q;
  assign op_count_ftb_o        = count_ftb_q;
  assign op_count_ftb_msb_o    = count_ftb_msb_q;
  assign op_delta_time_o       = delta_time_q;
  assign op_delta_time_msb_o   = delta_time_msb_q;
  assign op_nominal_time_o     = nominal_time_q;
  assign op_nominal_time_msb_o = nominal_time_msb_q;

  `KT_ASSERT(take_only_valid, op_take_i |-> op_valid_q)

endmodule
