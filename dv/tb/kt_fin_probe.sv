// kt_fin's job entries, results and the reservation releases, reported to the reference model for ROOM
module kt_fin_probe
  import kt_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic [2:0]            job_valid,
  input logic [2:0]            job_taken,
  input logic [2:0]            job_reserved,
  input logic [2:0][CH_W-1:0]  job_channel,
  input logic [2:0][EPOCH_W-1:0] job_epoch,
  input logic [2:0][GATE_IDX_W-1:0] job_gate,
  input logic [NUM_CH-1:0]     seq_release,
  input logic [NUM_CH-1:0]     stats_release,
  input logic                  result_valid,
  input logic [CH_W-1:0]       result_channel,
  input logic                  result_gate,
  input logic [EPOCH_W-1:0]    result_epoch,
  input logic [GATE_IDX_W-1:0] result_gate_index
);

  // A source holds its valid until kt_fin takes the job, and the job arrives in
  // the first cycle of that valid.
  logic [2:0] valid_before;
  logic [2:0] taken_before;
  logic [2:0] job_arrives;

  assign job_arrives = job_valid & (~valid_before | taken_before);

  // Sampled on the falling edge, as the monitor samples the ports, and
  // stamped with the testbench's cycle count. Nothing is reported while the
  // core's own reset is low, because a start from random contents can show a
  // clock edge at time 0 before the testbench has driven its reset.
  always @(negedge clk_i) begin
    if (rst_ni === 1'b1)
      kt_tb_pkg::kt_fin_feed::report(job_arrives, job_reserved, job_channel, job_epoch, job_gate, seq_release,
                                     stats_release, result_valid === 1'b1, result_channel, result_gate,
                                     result_epoch, result_gate_index);
    if (rst_ni !== 1'b1) begin
      valid_before <= '0;
      taken_before <= '0;
    end else begin
      valid_before <= job_valid;
      taken_before <= job_taken;
    end
  end

endmodule

// kt_seq, kt_lsq and kt_stats hand jobs to kt_fin; only the fields that ROOM needs are taken
bind kt_top kt_fin_probe u_fin_probe (
  .clk_i            (clk_i),
  .rst_ni           (rst_n),
  .job_valid        ({stats_job_valid === 1'b1, lsq_job_valid === 1'b1, job_valid === 1'b1}),
  .job_taken        ({stats_job_taken === 1'b1, lsq_job_taken === 1'b1, job_taken === 1'b1}),
  .job_reserved     ({stats_job.meta.reserved, lsq_job.meta.reserved, job.meta.reserved}),
  .job_channel      ({stats_job.meta.channel, lsq_job.meta.channel, job.meta.channel}),
  .job_epoch        ({stats_job.meta.epoch, lsq_job.meta.epoch, job.meta.epoch}),
  .job_gate         ({stats_job.meta.gate, lsq_job.meta.gate, job.meta.gate}),
  .seq_release      (seq_release),
  .stats_release    (stats_release),
  .result_valid     (result_valid),
  .result_channel   (result.header.channel),
  .result_gate      (result.header.kind == kt_pkg::RESULT_GATE),
  .result_epoch     (result.epoch),
  .result_gate_index(result.gate)
);
