`include "kt_assert.svh"

// Measurement sequencer for the four channels, reciprocal mode.
// Each channel's sequencer turns its stamp records into gate jobs, which wait
// in a small per-channel queue. The upper halves of a job's differences are
// finished at the queue's output, and a round-robin arbiter then passes one job
// per cycle to the final arithmetic, keeping each channel's jobs in order.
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
  localparam int unsigned TIME_LOW_W = TS_W / 2;
  localparam int unsigned TIME_HIGH_W = TS_W - TIME_LOW_W;
  localparam int unsigned COUNT_LOW_W = COUNT_W / 2;
  localparam int unsigned COUNT_HIGH_W = COUNT_W - COUNT_LOW_W;

  // job whose upper halves of delta_time and delta_count still hold the closing stamp's bits
  typedef struct packed {
    logic                    time_borrow;
    logic                    count_borrow;
    logic [COUNT_HIGH_W-1:0] open_count_high;
    kt_job_t                 job;
  } entry_t;

  logic    [NUM_CH-1:0]              closed_valid;
  kt_job_t [NUM_CH-1:0]              closed_job;
  logic    [NUM_CH-1:0]              closed_time_borrow;
  logic    [NUM_CH-1:0]              closed_count_borrow;
  logic    [NUM_CH-1:0][COUNT_W-1:0] closed_open_count;
  entry_t  [NUM_CH-1:0]              closed_entry;
  logic    [NUM_CH-1:0]              queued;
  entry_t  [NUM_CH-1:0]              queued_entry;
  kt_job_t [NUM_CH-1:0]              queued_job;
  logic    [NUM_CH-1:0]              grant;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel
    kt_seq_ch #(
      .CHANNEL(ch)
    ) u_channel (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .stamp_valid_i (stamp_valid_i[ch]),
      .stamp_i       (stamp_i[ch]),
      .active_cfg_i  (active_cfg_i[ch]),
      .job_valid_o   (closed_valid[ch]),
      .job_o         (closed_job[ch]),
      .time_borrow_o (closed_time_borrow[ch]),
      .count_borrow_o(closed_count_borrow[ch]),
      .open_count_o  (closed_open_count[ch]),
      .release_o     (release_o[ch]),
      .no_signal_o   (no_signal_o[ch])
    );

    assign closed_entry[ch] = '{
            time_borrow: closed_time_borrow[ch],
            count_borrow: closed_count_borrow[ch],
            open_count_high: closed_open_count[ch][COUNT_W-1:COUNT_LOW_W],
            job: closed_job[ch]
        };

    kt_seq_queue #(
      .DEPTH(JOB_QUEUE_DEPTH),
      .WIDTH($bits(entry_t))
    ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (closed_valid[ch]),
      .entry_i(closed_entry[ch]),
      .pop_i  (grant[ch]),
      .valid_o(queued[ch]),
      .entry_o(queued_entry[ch])
    );

    // upper halves of the differences
    always_comb begin
      queued_job[ch] = queued_entry[ch].job;
      queued_job[ch].delta_time[TS_W-1:TIME_LOW_W] =
          queued_entry[ch].job.delta_time[TS_W-1:TIME_LOW_W]
          - queued_entry[ch].job.open_ts[TS_W-1:TIME_LOW_W]
          - TIME_HIGH_W'(queued_entry[ch].time_borrow);
      queued_job[ch].delta_count[COUNT_W-1:COUNT_LOW_W] =
          queued_entry[ch].job.delta_count[COUNT_W-1:COUNT_LOW_W]
          - queued_entry[ch].open_count_high
          - COUNT_HIGH_W'(queued_entry[ch].count_borrow);
    end

`ifndef SYNTHESIS
    // The finished halves must agree with one subtraction over the whole width.
    logic [   TS_W-1:0] time_plain;
    logic [COUNT_W-1:0] count_plain;

    assign time_plain = queued_entry[ch].job.delta_time
        - {queued_entry[ch].job.open_ts[TS_W-1:TIME_LOW_W], TIME_LOW_W'(0)}
        - {TIME_HIGH_W'(queued_entry[ch].time_borrow), TIME_LOW_W'(0)};
    assign count_plain = queued_entry[ch].job.delta_count
        - {queued_entry[ch].open_count_high, COUNT_LOW_W'(0)}
        - {COUNT_HIGH_W'(queued_entry[ch].count_borrow), COUNT_LOW_W'(0)};
`endif

    `KT_ASSERT(upper_halves_match,
               queued[ch] |-> queued_job[ch].delta_time == time_plain
                   && queued_job[ch].delta_count == count_plain)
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

`ifndef SYNTHESIS
  logic delta_time_positive;
  assign delta_time_positive = !job_o.delta_time[TS_W-1] && job_o.delta_time != '0;
`endif

  `KT_ASSERT(gate_length_positive, (job_valid_o && job_o.kind == JOB_RECIP) |-> delta_time_positive)
  `KT_ASSERT_KNOWN(job_valid_known, job_valid_o)
  `KT_ASSERT_KNOWN(channel_flags_known, {release_o, no_signal_o})

endmodule
