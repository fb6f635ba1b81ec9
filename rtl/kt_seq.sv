`include "kt_assert.svh"

// Measurement sequencer for the four channels.
// Each channel's sequencer turns its stamp records into gate jobs, regression samples and, in the
// paired modes, gates offered to the partner's sequencer. Gate jobs wait in a small per-channel
// queue, and a round-robin arbiter passes one job at a time to the final arithmetic through its
// staging register, keeping each channel's jobs in order. A job also waits while its channel has
// a regression job of an older epoch on its way through kt_lsq, so that a channel's gates reach
// the final arithmetic in the order they closed when a commit takes it out of regression. In
// turn kt_seq tells kt_lsq, per channel, the epoch of its oldest job not yet at the final
// arithmetic, so that kt_lsq holds a newer job of the channel behind it.
module kt_seq
  import kt_pkg::*;
(
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic           [    NUM_CH-1:0]              stamp_valid_i,
  input  kt_stamp_t      [    NUM_CH-1:0]              stamp_i,
  input  kt_ch_cfg_t     [    NUM_CH-1:0]              active_cfg_i,
  input  logic                                         commit_valid_i,
  input  kt_commit_t                                   commit_i,
  input  logic           [    NUM_CH-1:0]              switch_i,
  output logic                                         job_valid_o,
  output kt_fin_job_t                                  job_o,
  input  logic                                         job_taken_i,
  input  logic                                         lsq_job_valid_i,
  input  logic           [      CH_W-1:0]              lsq_job_channel_i,
  input  logic           [   EPOCH_W-1:0]              lsq_job_epoch_i,
  input  logic           [GATE_IDX_W-1:0]              lsq_job_gate_i,
  input  logic                                         lsq_job_taken_i,
  output logic           [    NUM_CH-1:0]              lsq_valid_o,
  output kt_lsq_sample_t [    NUM_CH-1:0]              lsq_sample_o,
  output kt_job_t        [    NUM_CH-1:0]              lsq_meta_o,
  output logic           [    NUM_CH-1:0]              trig_valid_o,
  output kt_tag_t        [    NUM_CH-1:0]              trig_tag_o,
  output logic           [    NUM_CH-1:0]              cal_quiet_o,
  output logic           [    NUM_CH-1:0]              release_o,
  output logic           [    NUM_CH-1:0]              no_signal_o,
  output logic           [    NUM_CH-1:0]              seq_pending_o,
  output logic           [    NUM_CH-1:0][EPOCH_W-1:0] seq_pending_epoch_o
);

  // A ratio channel can push five jobs within about one tick: after a wait for an edge across a
  // boundary, three closes come close together (the late boundary, the merged boundary behind it
  // and the next boundary tick), each forcing the held gate out, and a stop then pushes the held
  // gate and its own partial one. ROOM keeps the next commit out until the stop's reserved job has
  // left kt_fin. An SRAM store would not save these flops, because the jobs come faster than a
  // 64-bit port can write one.
  localparam int unsigned JOB_QUEUE_DEPTH = 5;

  // The queue keeps the ratio operands. Pulse width sums come out of the channel's own queue
  // when the job reaches the head, because they are complete only some cycles after the close.
  localparam int unsigned QUEUED_OPERAND_W = $bits(kt_ratio_ops_t);
  localparam int unsigned STAGED_OPERAND_W = $bits(
      kt_pulse_ops_t
  ) > QUEUED_OPERAND_W ? $bits(
      kt_pulse_ops_t
  ) : QUEUED_OPERAND_W;

  // A channel has at most the four samples of its kt_lsq queue, one in the engine and one staged
  // outstanding, so a 3-bit count of closes on their way through kt_lsq is enough.
  localparam int unsigned OUTSTANDING_W = 3;

  typedef struct packed {
    kt_job_t                     meta;
    logic [QUEUED_OPERAND_W-1:0] operands;
  } entry_t;

  logic          [NUM_CH-1:0]                    stamp_valid_q;
  kt_stamp_t     [NUM_CH-1:0]                    stamp_q;
  logic          [NUM_CH-1:0]                    close_valid;
  kt_seq_close_t [NUM_CH-1:0]                    close;
  logic          [NUM_CH-1:0]                    closed_valid;
  kt_fin_job_t   [NUM_CH-1:0]                    closed_job;
  entry_t        [NUM_CH-1:0]                    closed_entry;
  logic          [NUM_CH-1:0]                    queued;
  entry_t        [NUM_CH-1:0]                    queued_entry;
  kt_fin_job_t   [NUM_CH-1:0]                    queued_job;
  logic          [NUM_CH-1:0]                    grant;
  logic          [NUM_CH-1:0]                    trig_request;
  kt_tag_t       [NUM_CH-1:0]                    trig_request_tag;
  logic          [NUM_CH-1:0][         CH_W-1:0] trig_target;
  logic          [NUM_CH-1:0]                    self_trig;
  kt_tag_t       [NUM_CH-1:0]                    self_trig_tag;
  logic          [NUM_CH-1:0]                    enable;
  logic          [NUM_CH-1:0]                    pulse_ops_valid;
  kt_pulse_ops_t [NUM_CH-1:0]                    pulse_ops;
  logic          [NUM_CH-1:0]                    pulse_head;
  logic          [NUM_CH-1:0]                    pulse_empty;
  logic          [NUM_CH-1:0]                    ready;
  logic                                          lsq_job_staged_q;
  logic                                          lsq_arrival;
  logic          [NUM_CH-1:0]                    lsq_close;
  logic          [NUM_CH-1:0]                    lsq_arrived;
  logic          [NUM_CH-1:0][OUTSTANDING_W-1:0] lsq_outstanding_q;
  logic          [NUM_CH-1:0][      EPOCH_W-1:0] lsq_epoch_q;
  logic          [NUM_CH-1:0][      EPOCH_W-1:0] epoch_step;
  logic          [NUM_CH-1:0]                    behind_lsq;
  logic          [NUM_CH-1:0]                    own_quiet;
  logic          [NUM_CH-1:0]                    ti_waiting;
  logic          [NUM_CH-1:0][         CH_W-1:0] ti_partner;
  logic          [NUM_CH-1:0]                    held;
  logic          [NUM_CH-1:0][      EPOCH_W-1:0] held_epoch;
  logic          [NUM_CH-1:0]                    pending;
  logic          [NUM_CH-1:0][      EPOCH_W-1:0] pending_epoch;
  logic          [NUM_CH-1:0]                    latest_seen_q;
  logic          [NUM_CH-1:0][      COUNT_W-1:0] latest_count_q;
  logic          [NUM_CH-1:0][      COUNT_W-1:0] latest_next_q;
  logic          [NUM_CH-1:0]                    latest_fall_q;
  logic          [NUM_CH-1:0][      EPOCH_W-1:0] commit_epoch_q;
  logic          [NUM_CH-1:0]                    switched_q;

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

  // Latest stamp of each channel, whatever its class, epoch or the channel's role, for the
  // skipped-edge check of every time interval sequencer that takes the channel as its B. The count
  // plus one follows a cycle later, which a channel's stamps, at least three cycles apart, allow.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_seen_q  <= '0;
      latest_count_q <= '0;
      latest_next_q  <= '0;
      latest_fall_q  <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (stamp_valid_q[ch] && stamp_q[ch].kind == REC_STAMP) begin
          latest_seen_q[ch]  <= 1'b1;
          latest_count_q[ch] <= stamp_q[ch].count;
          latest_fall_q[ch]  <= stamp_q[ch].tag.fall_edge;
        end
        latest_next_q[ch] <= latest_count_q[ch] + 1'b1;
      end
    end
  end

  // order against kt_lsq
  assign lsq_arrival = lsq_job_valid_i && !lsq_job_staged_q;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_lsq_count
    assign lsq_close[ch]   = lsq_valid_o[ch] && lsq_sample_o[ch].close;
    assign lsq_arrived[ch] = lsq_arrival && lsq_job_channel_i == CH_W'(ch);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsq_job_staged_q  <= 1'b0;
      lsq_outstanding_q <= '0;
      lsq_epoch_q       <= '0;
    end else begin
      lsq_job_staged_q <= lsq_job_valid_i && !lsq_job_taken_i;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (lsq_close[ch] && !lsq_arrived[ch]) begin
          lsq_outstanding_q[ch] <= lsq_outstanding_q[ch] + 1'b1;
        end else if (lsq_arrived[ch] && !lsq_close[ch]) begin
          lsq_outstanding_q[ch] <= lsq_outstanding_q[ch] - 1'b1;
        end
        if (lsq_close[ch]) begin
          lsq_epoch_q[ch] <= lsq_meta_o[ch].epoch;
        end
      end
    end
  end

  // Epoch of each channel's active settings. A channel switches only after its commit has come,
  // and until then its active epoch is the one its sequencer loaded from its last switch record,
  // so only the commit's epoch and whether the switch has happened are kept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_epoch_q <= '0;
      switched_q     <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (commit_valid_i && commit_i.mask[ch]) begin
          commit_epoch_q[ch] <= commit_i.epoch;
          switched_q[ch]     <= switch_i[ch];
        end else if (switch_i[ch]) begin
          switched_q[ch] <= 1'b1;
        end
      end
    end
  end

  logic unused_commit;
  assign unused_commit = commit_i.globals;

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
      .latest_seen_i    (latest_seen_q),
      .latest_count_i   (latest_count_q),
      .latest_next_i    (latest_next_q),
      .latest_fall_i    (latest_fall_q),
      .active_cfg_i     (active_cfg_i[ch]),
      .active_switched_i(switched_q[ch]),
      .active_epoch_i   (commit_epoch_q[ch]),
      .enable_i         (enable),
      .close_valid_i    (close_valid),
      .close_i          (close),
      .close_valid_o    (close_valid[ch]),
      .close_o          (close[ch]),
      .job_valid_o      (closed_valid[ch]),
      .job_o            (closed_job[ch]),
      .held_valid_o     (held[ch]),
      .held_epoch_o     (held_epoch[ch]),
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
    assign pulse_head[ch] = queued[ch] && queued_entry[ch].meta.mode == MODE_PULSE;
    assign pulse_empty[ch] = pulse_ops[ch].n == '0;
    // Closes go to kt_lsq in epoch order, so the last one sent decides. When it is newer than the
    // job, the older ones have all arrived, because ROOM refused the commit in between until the
    // reserved job of the switch out of regression had left kt_fin.
    assign epoch_step[ch] = queued_entry[ch].meta.epoch - lsq_epoch_q[ch];
    assign behind_lsq[ch]  = lsq_outstanding_q[ch] != '0 && epoch_step[ch] != '0
        && !epoch_step[ch][EPOCH_W-1];
    assign ready[ch] = queued[ch] && (!pulse_head[ch] || pulse_ops_valid[ch]) && !behind_lsq[ch];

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

    // Oldest job of the channel that has not reached kt_fin. The queue's head goes first, then a
    // job leaving the ratio holding register, then the one that stays there. A job granted in
    // this cycle still counts, because it arrives only in the next one.
    assign pending[ch] = queued[ch] || closed_valid[ch] || held[ch];
    assign pending_epoch[ch] = queued[ch] ? queued_entry[ch].meta.epoch :
        closed_valid[ch] ? closed_job[ch].meta.epoch : held_epoch[ch];

    `KT_ASSERT(operands_fit,
               closed_valid[ch] |-> (closed_job[ch].operands >> QUEUED_OPERAND_W) == '0)
    `KT_ASSERT(lsq_outstanding_no_overflow, lsq_close[ch] |-> lsq_outstanding_q[ch] != '1)
    `KT_ASSERT(lsq_arrival_was_sent,
               (lsq_arrived[ch] && !lsq_close[ch]) |-> lsq_outstanding_q[ch] != '0)

    // the count plus one has settled whenever a stamp of the channel is compared with it
    `KT_ASSERT(latest_next_settled,
               (stamp_valid_q[ch] && stamp_q[ch].kind == REC_STAMP)
               |-> latest_next_q[ch] == latest_count_q[ch] + 1'b1)
  end

  // pending jobs for kt_lsq's hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_pending_o       <= '0;
      seq_pending_epoch_o <= '0;
    end else begin
      seq_pending_o       <= pending;
      seq_pending_epoch_o <= pending_epoch;
    end
  end

  kt_seq_arb #(
    .STAGED_OPERAND_W(STAGED_OPERAND_W)
  ) u_arb (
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
  // Gate order at the final arithmetic. Every close that makes a job is noted in its channel's
  // list, with its source, epoch and gate index, in the order the closes are decided, and each
  // job arriving at the final arithmetic must be the oldest entry of its channel. Gate indices
  // need not rise within an epoch, because a follower's last gates of its old epoch can carry
  // its partner's new indices. A close of kt_seq is noted a cycle after its decision, in step
  // with the regression sample of a close for kt_lsq, so a channel notes at most one close per
  // cycle. Arrivals of one cycle count in the order kt_seq, kt_lsq, which is the order in which
  // the final arithmetic queues them.
  localparam int unsigned ORDER_DEPTH = 16;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);

  typedef struct packed {
    logic                  from_lsq;
    logic [EPOCH_W-1:0]    epoch;
    logic [GATE_IDX_W-1:0] gate;
  } order_entry_t;

  logic                                       seq_job_staged_q;
  logic                                       seq_arrival;
  logic         [NUM_CH-1:0]                  seq_close_q;
  order_entry_t [NUM_CH-1:0]                  seq_close_entry_q;
  order_entry_t [NUM_CH-1:0][ORDER_DEPTH-1:0] order_q;
  logic         [NUM_CH-1:0][    ORDER_W-1:0] order_write_q;
  logic         [NUM_CH-1:0][    ORDER_W-1:0] order_read_q;
  logic         [NUM_CH-1:0][      ORDER_W:0] order_count_q;
  logic         [NUM_CH-1:0][    ORDER_W-1:0] order_read;
  logic         [NUM_CH-1:0][      ORDER_W:0] order_count;
  logic         [NUM_CH-1:0]                  order_push;
  order_entry_t [NUM_CH-1:0]                  order_push_entry;
  logic                                       seq_in_order;
  logic                                       lsq_in_order;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_close_order
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seq_close_q[ch]       <= 1'b0;
        seq_close_entry_q[ch] <= '0;
      end else begin
        seq_close_q[ch] <= g_channel[ch].u_channel.new_valid;
        seq_close_entry_q[ch] <= '{
            from_lsq: 1'b0,
            epoch: g_channel[ch].u_channel.closed_meta.epoch,
            gate: g_channel[ch].u_channel.closed_meta.gate
        };
      end
    end

    assign order_push[ch] = seq_close_q[ch] || lsq_close[ch];
    assign order_push_entry[ch] = seq_close_q[ch] ? seq_close_entry_q[ch] : '{
            from_lsq: 1'b1,
            epoch: lsq_meta_o[ch].epoch,
            gate: lsq_meta_o[ch].gate
        };

    `KT_ASSERT_NEVER(one_close_per_cycle, seq_close_q[ch] && lsq_close[ch])
    `KT_ASSERT(order_list_fits, order_push[ch] |-> order_count_q[ch] < (ORDER_W + 1)'(ORDER_DEPTH))
  end

  function automatic logic order_head_is(input order_entry_t head, input logic from_lsq,
                                         input logic [EPOCH_W-1:0] epoch,
                                         input logic [GATE_IDX_W-1:0] gate);
    return head.from_lsq == from_lsq && head.epoch == epoch && head.gate == gate;
  endfunction

  assign seq_arrival = job_valid_o && !seq_job_staged_q;

  always_comb begin
    order_read   = order_read_q;
    order_count  = order_count_q;
    seq_in_order = 1'b1;
    lsq_in_order = 1'b1;

    if (seq_arrival) begin
      seq_in_order = order_count[job_o.meta.channel] != '0 && order_head_is(
        order_q[job_o.meta.channel][order_read[job_o.meta.channel]],
        1'b0,
        job_o.meta.epoch,
        job_o.meta.gate
      );
      order_read[job_o.meta.channel] = order_read[job_o.meta.channel] + 1'b1;
      order_count[job_o.meta.channel] = order_count[job_o.meta.channel] - 1'b1;
    end

    if (lsq_arrival) begin
      lsq_in_order = order_count[lsq_job_channel_i] != '0 && order_head_is(
        order_q[lsq_job_channel_i][order_read[lsq_job_channel_i]],
        1'b1,
        lsq_job_epoch_i,
        lsq_job_gate_i
      );
      order_read[lsq_job_channel_i] = order_read[lsq_job_channel_i] + 1'b1;
      order_count[lsq_job_channel_i] = order_count[lsq_job_channel_i] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_job_staged_q <= 1'b0;
      order_q          <= '0;
      order_write_q    <= '0;
      order_read_q     <= '0;
      order_count_q    <= '0;
    end else begin
      seq_job_staged_q <= job_valid_o && !job_taken_i;
      order_read_q     <= order_read;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        order_count_q[ch] <= order_count[ch] + (ORDER_W + 1)'(order_push[ch]);
        if (order_push[ch]) begin
          order_q[ch][order_write_q[ch]] <= order_push_entry[ch];
          order_write_q[ch]              <= order_write_q[ch] + 1'b1;
        end
      end
    end
  end

  // every job arrives as the oldest close of its channel that has not arrived yet
  `KT_ASSERT(seq_job_in_gate_order, seq_in_order)
  `KT_ASSERT(lsq_job_in_gate_order, lsq_in_order)

  // A job arriving at kt_fin was announced to kt_lsq as its channel's oldest, up to its arrival.
  `KT_ASSERT(
      arrival_announced,
      seq_arrival |-> seq_pending_o[job_o.meta.channel] && seq_pending_epoch_o[job_o.meta.channel] == job_o.meta.epoch)

  // a channel switches once for each commit that names it
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_switch_once
    `KT_ASSERT(switch_after_commit,
               switch_i[ch] |-> !switched_q[ch] || (commit_valid_i && commit_i.mask[ch]))
  end

  // announced epochs follow the channel's order
  logic [NUM_CH-1:0]              pending_last_q;
  logic [NUM_CH-1:0][EPOCH_W-1:0] pending_epoch_last_q;
  logic [NUM_CH-1:0][EPOCH_W-1:0] pending_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_last_q       <= '0;
      pending_epoch_last_q <= '0;
    end else begin
      pending_last_q       <= seq_pending_o;
      pending_epoch_last_q <= seq_pending_epoch_o;
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_pending_order
    assign pending_step[ch] = seq_pending_epoch_o[ch] - pending_epoch_last_q[ch];
    `KT_ASSERT(pending_epoch_forward,
               (seq_pending_o[ch] && pending_last_q[ch]) |-> !pending_step[ch][EPOCH_W-1])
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
