// kt_fin's job entries, results and the reservation releases, reported to the reference model for ROOM
module kt_fin_probe
  import kt_pkg::*;
(
  input logic                clk_i,
  input logic                job_valid,
  input kt_fin_job_t         job,
  input logic                lsq_job_valid,
  input kt_fin_job_t         lsq_job,
  input logic                stats_job_valid,
  input kt_fin_job_t         stats_job,
  input logic [NUM_CH-1:0]   seq_release,
  input logic [NUM_CH-1:0]   stats_release,
  input logic                result_valid,
  input kt_result_t          result
);

  // Sampled on the falling edge, as the monitor samples the ports, and
  // stamped with the testbench's cycle count.
  always @(negedge clk_i) begin
    kt_tb_pkg::kt_fin_feed::report(job_valid === 1'b1, job.meta, lsq_job_valid === 1'b1, lsq_job.meta,
                                   stats_job_valid === 1'b1, stats_job.meta, seq_release, stats_release,
                                   result_valid === 1'b1, result);
  end

endmodule

bind kt_top kt_fin_probe u_fin_probe (.*);
