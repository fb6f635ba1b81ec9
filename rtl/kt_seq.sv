`include "kt_assert.svh"

// Measurement sequencer for the four channels, reciprocal mode.
// Each channel's sequencer turns its stamp records into gate jobs, which wait
// in a small per-channel queue. A round-robin arbiter then passes one job per
// cycle to the final arithmetic, keeping each channel's jobs in order.
module kt_seq
  import kt_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic       [NUM_CH-1:0] stamp_valid_i,
  input  kt_stamp_t  [NUM_CH-1:0] stamp_i,
  input  kt_ch_cfg_t [NUM_CH-1:0] active_cfg_i,
  output logic                    job_valid_o,
  output kt_job_t                 job_o,
  output logic       [NUM_CH-1:0] release_o,
  output logic       [NUM_CH-1:0] no_signal_o
);

  // A channel's jobs come from records at least REARM_MIN cycles apart,
  // except that a stop token can follow the record before it at once. The
  // arbiter serves a waiting channel within NUM_CH cycles, so two entries
  // are enough.
  localparam int unsigned JOB_QUEUE_DEPTH = 2;

  logic    [NUM_CH-1:0] closed_valid;
  kt_job_t [NUM_CH-1:0] closed_job;
  logic    [NUM_CH-1:0] queued;
  kt_job_t [NUM_CH-1:0] queued_job;
  logic    [NUM_CH-1:0] grant;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel
    kt_seq_ch #(
      .CHANNEL(ch)
    ) u_channel (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stamp_valid_i(stamp_valid_i[ch]),
      .stamp_i      (stamp_i[ch]),
      .active_cfg_i (active_cfg_i[ch]),
      .job_valid_o  (closed_valid[ch]),
      .job_o        (closed_job[ch]),
      .release_o    (release_o[ch]),
      .no_signal_o  (no_signal_o[ch])
    );

    kt_seq_queue #(
      .DEPTH(JOB_QUEUE_DEPTH)
    ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (closed_valid[ch]),
      .job_i  (closed_job[ch]),
      .pop_i  (grant[ch]),
      .valid_o(queued[ch]),
      .job_o  (queued_job[ch])
    );
  end

  kt_seq_arb u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .request_i  (queued),
    .job_i      (queued_job),
    .grant_o    (grant),
    .job_valid_o(job_valid_o),
    .job_o      (job_o)
  );

  `KT_ASSERT_KNOWN(job_valid_known, job_valid_o)
  `KT_ASSERT_KNOWN(channel_flags_known, {release_o, no_signal_o})

endmodule
