`include "kt_assert.svh"

// Measurement sequencer for the four channels.
// Each channel's sequencer turns its stamp records into gate jobs, regression samples and, in the
// paired modes, gates offered to the partner's sequencer. Gate jobs wait in a small per-channel
// queue, and a round-robin arbiter passes one job at a time to the final arithmetic through its
// staging register, keeping each channel's jobs in order.
module kt_seq
  import kt_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic           [NUM_CH-1:0] stamp_valid_i,
  input  kt_stamp_t      [NUM_CH-1:0] stamp_i,
  input  kt_ch_cfg_t     [NUM_CH-1:0] active_cfg_i,
  output logic                        job_valid_o,
  output kt_fin_job_t                 job_o,
  input  logic                        job_taken_i,
  output logic           [NUM_CH-1:0] lsq_valid_o,
  output kt_lsq_sample_t [NUM_CH-1:0] lsq_sample_o,
  output kt_job_t        [NUM_CH-1:0] lsq_meta_o,
  output logic           [NUM_CH-1:0] trig_valid_o,
  output kt_tag_t        [NUM_CH-1:0] trig_tag_o,
  output logic           [NUM_CH-1:0] cal_quiet_o,
  output logic           [NUM_CH-1:0] release_o,
  output logic           [NUM_CH-1:0] no_signal_o
);

  // A channel pushes at most three jobs in three cycles (a ratio gate forced out of its holding
  // register, then a gate and a stop token right behind it). Its next gate comes at least 960
  // cycles later, and the twelve jobs of four channels pass the staging register well before.
  localparam int unsigned JOB_QUEUE_DEPTH = 4;

  // The queue keeps the ratio operands. Pulse width sums come out of the channel's own queue
  // when the job reaches the head, because they are complete only some cycles after the close.
  localparam int unsigned QUEUED_OPERAND_W = $bits(kt_ratio_ops_t);

  typedef struct packed {
    kt_job_t                     meta;
    logic [QUEUED_OPERAND_W-1:0] operands;
  } entry_t;

  logic          [NUM_CH-1:0]           stamp_valid_q;
  kt_stamp_t     [NUM_CH-1:0]           stamp_q;
  logic          [NUM_CH-1:0]           close_valid;
  kt_seq_close_t [NUM_CH-1:0]           close;
  logic          [NUM_CH-1:0]           closed_valid;
  kt_fin_job_t   [NUM_CH-1:0]           closed_job;
  entry_t        [NUM_CH-1:0]           closed_entry;
  logic          [NUM_CH-1:0]           queued;
  entry_t        [NUM_CH-1:0]           queued_entry;
  kt_fin_job_t   [NUM_CH-1:0]           queued_job;
  logic          [NUM_CH-1:0]           grant;
  logic          [NUM_CH-1:0]           trig_request;
  kt_tag_t       [NUM_CH-1:0]           trig_request_tag;
  logic          [NUM_CH-1:0][CH_W-1:0] trig_target;
  logic          [NUM_CH-1:0]           self_trig;
  kt_tag_t       [NUM_CH-1:0]           self_trig_tag;
  logic          [NUM_CH-1:0]           enable;
  logic          [NUM_CH-1:0]           pulse_ops_valid;
  kt_pulse_ops_t [NUM_CH-1:0]           pulse_ops;
  logic          [NUM_CH-1:0]           pulse_head;
  logic          [NUM_CH-1:0]           pulse_empty;
  logic          [NUM_CH-1:0]           ready;
  logic          [NUM_CH-1:0]           own_quiet;
  logic          [NUM_CH-1:0]           ti_waiting;
  logic          [NUM_CH-1:0][CH_W-1:0] ti_partner;

  // Records are registered on entry, so that the wide differences start from flops next to them
  // and not from timestamp assembly.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_valid_q <= '0;
    end else begin
      stamp_valid_q <= stamp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (stamp_valid_i[ch]) begin
        stamp_q[ch] <= stamp_i[ch];
      end
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_enable
    assign enable[ch] = active_cfg_i[ch].enable;
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel
    kt_seq_ch #(
      .CHANNEL(ch)
    ) u_channel (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .stamp_valid_i    (stamp_valid_q),
      .stamp_i          (stamp_q),
      .active_cfg_i     (active_cfg_i[ch]),
      .enable_i         (enable),
      .close_valid_i    (close_valid),
      .close_i          (close),
      .close_valid_o    (close_valid[ch]),
      .close_o          (close[ch]),
      .job_valid_o      (closed_valid[ch]),
      .job_o            (closed_job[ch]),
      .lsq_valid_o      (lsq_valid_o[ch]),
      .lsq_sample_o     (lsq_sample_o[ch]),
      .lsq_meta_o       (lsq_meta_o[ch]),
      .trig_valid_o     (trig_request[ch]),
      .trig_tag_o       (trig_request_tag[ch]),
      .trig_channel_o   (trig_target[ch]),
      .self_trig_valid_o(self_trig[ch]),
      .self_trig_tag_o  (self_trig_tag[ch]),
      .cal_quiet_o      (own_quiet[ch]),
      .ti_waiting_o     (ti_waiting[ch]),
      .ti_partner_o     (ti_partner[ch]),
      .pulse_ops_valid_o(pulse_ops_valid[ch]),
      .pulse_ops_o      (pulse_ops[ch]),
      .pulse_ops_pop_i  (grant[ch] && pulse_head[ch]),
      .release_o        (release_o[ch]),
      .no_signal_o      (no_signal_o[ch])
    );

    assign closed_entry[ch] = '{
            meta: closed_job[ch].meta,
            operands: closed_job[ch].operands[QUEUED_OPERAND_W-1:0]
        };

    kt_lsq_queue #(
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

    // A pulse width job waits at the head for its sums, and a gate without a whole period is
    // sent as no-data.
    assign pulse_head[ch]  = queued[ch] && queued_entry[ch].meta.mode == MODE_PULSE;
    assign pulse_empty[ch] = pulse_ops[ch].n == '0;
    assign ready[ch]       = queued[ch] && (!pulse_head[ch] || pulse_ops_valid[ch]);

    always_comb begin
      queued_job[ch] = '{
          meta: queued_entry[ch].meta,
          operands: OPERAND_W'(queued_entry[ch].operands)
      };
      if (pulse_head[ch]) begin
        queued_job[ch].meta.kind          = pulse_empty[ch] ? JOB_PASS : JOB_RECIP;
        queued_job[ch].meta.flags.no_data = pulse_empty[ch];
        queued_job[ch].operands           = pulse_empty[ch] ? '0 : OPERAND_W'(pulse_ops[ch]);
      end
    end

    `KT_ASSERT(operands_fit,
               closed_valid[ch] |-> (closed_job[ch].operands >> QUEUED_OPERAND_W) == '0)
  end

  kt_seq_arb u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .request_i  (ready),
    .job_i      (queued_job),
    .grant_o    (grant),
    .job_valid_o(job_valid_o),
    .job_o      (job_o),
    .job_taken_i(job_taken_i)
  );

  // A channel re-arms its partner in time interval mode and itself in pulse width mode and in
  // totalize gated by the partner. The pairing rules leave one source of triggers per channel.
  always_comb begin
    trig_valid_o = self_trig;
    trig_tag_o   = self_trig_tag;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (trig_request[ch]) begin
        trig_valid_o[trig_target[ch]] = 1'b1;
        trig_tag_o[trig_target[ch]]   = trig_request_tag[ch];
      end
    end
  end

  // A time interval measurement that waits for B keeps B from calibration arms.
  always_comb begin
    cal_quiet_o = own_quiet;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (ti_waiting[ch] && ti_partner[ch] != CH_W'(ch)) begin
        cal_quiet_o[ti_partner[ch]] = 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  logic [NUM_CH-1:0][CH_W:0] requests_per_target;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      requests_per_target[ch] = (CH_W + 1)'(self_trig[ch]);
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (trig_request[ch]) begin
        requests_per_target[trig_target[ch]] += 1'b1;
      end
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_target
    `KT_ASSERT(one_trigger_per_target, requests_per_target[ch] <= (CH_W + 1)'(1))
  end
`endif

`ifndef SYNTHESIS
  logic delta_time_positive;
  assign delta_time_positive = !job_o.meta.delta_time[TS_W-1] && job_o.meta.delta_time != '0;
`endif

  `KT_ASSERT(
      gate_length_positive,
      (job_valid_o && job_o.meta.kind == JOB_RECIP && job_o.meta.mode != MODE_PULSE) |-> delta_time_positive)
  `KT_ASSERT_KNOWN(job_valid_known, job_valid_o)
  `KT_ASSERT_KNOWN(channel_flags_known, {release_o, no_signal_o, lsq_valid_o})

endmodule
