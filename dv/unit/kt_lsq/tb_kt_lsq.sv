// Unit testbench of kt_lsq: one unit with the product's open sums, one that opens its gates
// near the top of every sum width
module tb_kt_lsq;
  import kt_pkg::*;

  // Gates of the top bench that add TOP_ADDS samples at the largest x and t end with every sum
  // at its all-ones value, so each carry runs across every chunk.
  localparam int unsigned TOP_ADDS = 8;
  localparam logic [LSQ_X_W-1:0] X_TOP = '1;
  localparam logic [LSQ_T_W-1:0] T_TOP = '1;

  function automatic kt_lsq_sums_t top_open_sums();
    kt_lsq_sums_t s;
    s.n   = '1 - LSQ_N_W'(TOP_ADDS);
    s.sx  = '1 - LSQ_SX_W'(TOP_ADDS) * LSQ_SX_W'(X_TOP);
    s.st  = '1 - LSQ_ST_W'(TOP_ADDS) * LSQ_ST_W'(T_TOP);
    s.sxx = '1 - LSQ_SXX_W'(TOP_ADDS) * LSQ_SXX_W'(X_TOP) * LSQ_SXX_W'(X_TOP);
    s.sxt = '1 - LSQ_SXT_W'(TOP_ADDS) * LSQ_SXT_W'(X_TOP) * LSQ_SXT_W'(T_TOP);
    s.stt = '1 - LSQ_STT_W'(TOP_ADDS) * LSQ_STT_W'(T_TOP) * LSQ_STT_W'(T_TOP);
    return s;
  endfunction

  localparam kt_lsq_sums_t TOP_OPEN = top_open_sums();

  bit done_plain;
  bit done_top;
  int checks_plain;
  int checks_top;
  int errors_plain;
  int errors_top;

  kt_lsq_bench #(
    .NAME ("plain")
  ) u_plain (
    .done_o   (done_plain),
    .checks_o (checks_plain),
    .errors_o (errors_plain)
  );

  kt_lsq_bench #(
    .NAME      ("top"),
    .OPEN_SUMS (TOP_OPEN),
    .TOP_ADDS  (TOP_ADDS)
  ) u_top (
    .done_o   (done_top),
    .checks_o (checks_top),
    .errors_o (errors_top)
  );

  initial begin
    wait (done_plain && done_top);
    $display("RESULT kt_lsq checks=%0d errors=%0d", checks_plain + checks_top,
             errors_plain + errors_top);
    $finish;
  end

endmodule
