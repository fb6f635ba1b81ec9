// Equivalence miter for mutant M018: kt_seq_ch against its copy with the fault
module equiv_M018
  import kt_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input logic       stamp_valid_i,
  input kt_stamp_t  stamp_i,
  input kt_ch_cfg_t active_cfg_i
);

  logic    gold_job_valid;
  logic    fault_job_valid;
  kt_job_t gold_job;
  kt_job_t fault_job;
  logic    gold_release;
  logic    fault_release;
  logic    gold_no_signal;
  logic    fault_no_signal;
  logic    gold_time_borrow;
  logic    fault_time_borrow;
  logic    gold_count_borrow;
  logic    fault_count_borrow;
  logic    [COUNT_W-1:0] gold_open_count;
  logic    [COUNT_W-1:0] fault_open_count;
  logic    started = 1'b0;

  kt_seq_ch u_gold (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .stamp_valid_i (stamp_valid_i),
    .stamp_i       (stamp_i),
    .active_cfg_i  (active_cfg_i),
    .job_valid_o   (gold_job_valid),
    .job_o         (gold_job),
    .time_borrow_o (gold_time_borrow),
    .count_borrow_o(gold_count_borrow),
    .open_count_o  (gold_open_count),
    .release_o     (gold_release),
    .no_signal_o   (gold_no_signal)
  );

  kt_seq_ch_mutant u_fault (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .stamp_valid_i (stamp_valid_i),
    .stamp_i       (stamp_i),
    .active_cfg_i  (active_cfg_i),
    .job_valid_o   (fault_job_valid),
    .job_o         (fault_job),
    .time_borrow_o (fault_time_borrow),
    .count_borrow_o(fault_count_borrow),
    .open_count_o  (fault_open_count),
    .release_o     (fault_release),
    .no_signal_o   (fault_no_signal)
  );

  // both copies start in reset, then see any input sequence
  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_ni);
  end

  always_ff @(posedge clk_i) begin
    if (started) begin
      assert (gold_job_valid == fault_job_valid);
      assert (!gold_job_valid || gold_job == fault_job);
      assert (!gold_job_valid || gold_time_borrow == fault_time_borrow);
      assert (!gold_job_valid || gold_count_borrow == fault_count_borrow);
      assert (!gold_job_valid || gold_open_count == fault_open_count);
      assert (gold_release == fault_release);
      assert (gold_no_signal == fault_no_signal);
    end
  end

endmodule
