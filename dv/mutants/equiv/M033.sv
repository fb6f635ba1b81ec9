// Equivalence miter for mutant M033: kt_lsq_mul against its copy with the fault
module equiv_M033
  import kt_pkg::*;
(
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic [2:0]              start_i,
  input logic [4*LSQ_LIMB_W-1:0] a_i,
  input logic [4*LSQ_LIMB_W-1:0] b_i
);

  localparam int unsigned LIMB_W = LSQ_LIMB_W;

  logic [2:0] gold_busy;
  logic [2:0] fault_busy;
  logic       started = 1'b0;

  // the three shapes of kt_lsq: x^2, x t and t^2
  logic [6*LIMB_W-1:0] gold_xx;
  logic [6*LIMB_W-1:0] fault_xx;
  logic [7*LIMB_W-1:0] gold_xt;
  logic [7*LIMB_W-1:0] fault_xt;
  logic [8*LIMB_W-1:0] gold_tt;
  logic [8*LIMB_W-1:0] fault_tt;

  kt_lsq_mul #(
    .A_LIMBS(3),
    .B_LIMBS(3)
  ) u_gold_xx (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (start_i[0]),
    .a_i      (a_i[3*LIMB_W-1:0]),
    .b_i      (b_i[3*LIMB_W-1:0]),
    .busy_o   (gold_busy[0]),
    .product_o(gold_xx)
  );

  kt_lsq_mul_mutant #(
    .A_LIMBS(3),
    .B_LIMBS(3)
  ) u_fault_xx (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (start_i[0]),
    .a_i      (a_i[3*LIMB_W-1:0]),
    .b_i      (b_i[3*LIMB_W-1:0]),
    .busy_o   (fault_busy[0]),
    .product_o(fault_xx)
  );

  kt_lsq_mul #(
    .A_LIMBS(3),
    .B_LIMBS(4)
  ) u_gold_xt (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (start_i[1]),
    .a_i      (a_i[3*LIMB_W-1:0]),
    .b_i      (b_i),
    .busy_o   (gold_busy[1]),
    .product_o(gold_xt)
  );

  kt_lsq_mul_mutant #(
    .A_LIMBS(3),
    .B_LIMBS(4)
  ) u_fault_xt (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (start_i[1]),
    .a_i      (a_i[3*LIMB_W-1:0]),
    .b_i      (b_i),
    .busy_o   (fault_busy[1]),
    .product_o(fault_xt)
  );

  kt_lsq_mul #(
    .A_LIMBS(4),
    .B_LIMBS(4)
  ) u_gold_tt (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (start_i[2]),
    .a_i      (a_i),
    .b_i      (b_i),
    .busy_o   (gold_busy[2]),
    .product_o(gold_tt)
  );

  kt_lsq_mul_mutant #(
    .A_LIMBS(4),
    .B_LIMBS(4)
  ) u_fault_tt (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (start_i[2]),
    .a_i      (a_i),
    .b_i      (b_i),
    .busy_o   (fault_busy[2]),
    .product_o(fault_tt)
  );

  // both copies start in reset, then see any input sequence
  always_ff @(posedge clk_i) started <= 1'b1;

  // The product register has no reset. Both copies power up with the same contents, as one chip
  // with or without the fault would, and those contents are otherwise free.
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
      assume (gold_xx == fault_xx && gold_xt == fault_xt && gold_tt == fault_tt);
    end
  end

  always_ff @(posedge clk_i) begin
    if (started) begin
      assert (gold_busy == fault_busy);
      assert (gold_xx == fault_xx);
      assert (gold_xt == fault_xt);
      assert (gold_tt == fault_tt);
    end
  end

endmodule
