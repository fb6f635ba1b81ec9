// Testbench of timestamp assembly and the gate sequencer, run as in the core
module tb_kt_seq;
  import kt_pkg::*;
  import kt_seq_tb_pkg::*;

  // fixed latencies of the units under test
  localparam int STAMP_LATENCY = 3;
  localparam int LOOKUP_LATENCY = 2;

  // Release and no-signal pulses may follow their record by a few cycles. A job leaves 5 to 12
  // cycles after the record that closed its gate, or that let a ratio gate leave.
  localparam int PULSE_WINDOW = 4;
  localparam int JOB_LATENCY_MIN = 5;
  localparam int JOB_WINDOW = 12;
  localparam int PULSE_JOB_LATENCY_MIN = 26;
  localparam int PULSE_JOB_WINDOW = 29;
  localparam int DRAIN_CYCLES = 80;
  localparam int SWITCH_SETTLE = 12;
  localparam int LOOP_CYCLES = 60000;
  localparam int PULSE_CASE_CYCLES = 40000;
  localparam int MOVE_CYCLES = 40000;
  localparam int TOTAL_CASE_CYCLES = 100000;

  // The regression sums are not part of this bench. Each close sent to them comes back as a job
  // handed to the final arithmetic this many cycles later, as from an idle unit. A job held
  // behind one leaves within HELD_WINDOW cycles after it, plus one copy for each job of its
  // channel ahead of it.
  localparam int LSQ_JOB_DELAY = 5;
  localparam int ORDER_LSQ_JOB_DELAY = 331;
  localparam int ORDER_CASE_CYCLES = 16000;
  localparam int RATIO_CASE_CYCLES = 52000;
  localparam int EDGE_CASE_CYCLES = 3600;
  localparam int HELD_WINDOW = 44;
  localparam int COPY_CYCLES = 10;
  localparam int PARTNER_WAIT_SETTLED = 8;

  typedef struct {
    kt_stamp_t stamp;
    int        due;
  } stamp_expect_t;

  typedef struct {
    kt_fine_t fine;
    int       due;
  } lookup_answer_t;

  typedef struct {
    kt_fin_job_t job;
    int          record;
    int          earliest;
    int          window;
    int          held_until;
    int          held_window;
  } job_expect_t;

  typedef struct packed {
    logic [CH_W-1:0]       channel;
    logic [EPOCH_W-1:0]    epoch;
    logic [GATE_IDX_W-1:0] gate;
  } lsq_job_expect_t;

  logic                                clk;
  logic                                rst_n;
  logic       [NUM_CH-1:0]             cap_valid;
  kt_cap_t    [NUM_CH-1:0]             cap;
  logic       [NUM_CH-1:0]             lookup_valid;
  logic       [NUM_CH-1:0][CODE_W-1:0] lookup_code;
  kt_fine_t   [NUM_CH-1:0]             lookup;
  logic       [NUM_CH-1:0]             stamp_valid;
  kt_stamp_t  [NUM_CH-1:0]             stamp;
  logic       [NUM_CH-1:0]             marker;
  kt_ch_cfg_t [NUM_CH-1:0]             active_cfg;
  logic                                commit_valid;
  kt_commit_t                          commit;
  logic       [NUM_CH-1:0]             switch_now;
  logic                                job_valid;
  kt_fin_job_t                         job;
  logic           [NUM_CH-1:0]         lsq_valid;
  kt_lsq_sample_t [NUM_CH-1:0]         lsq_sample;
  kt_job_t        [NUM_CH-1:0]         lsq_meta;
  logic           [NUM_CH-1:0]         trig_valid;
  kt_tag_t        [NUM_CH-1:0]         trig_tag;
  logic           [NUM_CH-1:0]         cal_quiet;
  logic       [NUM_CH-1:0]             seq_release;
  logic       [NUM_CH-1:0]             no_signal;
  logic                                lsq_job_valid;
  lsq_job_expect_t                     lsq_job;
  logic       [NUM_CH-1:0]             seq_pending;
  logic       [NUM_CH-1:0][EPOCH_W-1:0] seq_pending_epoch;

  kt_stamp u_stamp (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .cap_valid_i    (cap_valid),
    .cap_i          (cap),
    .lookup_valid_o (lookup_valid),
    .lookup_code_o  (lookup_code),
    .lookup_i       (lookup),
    .stamp_valid_o  (stamp_valid),
    .stamp_o        (stamp),
    .marker_o       (marker)
  );

  kt_seq u_seq (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .stamp_valid_i (stamp_valid),
    .stamp_i       (stamp),
    .active_cfg_i  (active_cfg),
    .commit_valid_i(commit_valid),
    .commit_i      (commit),
    .switch_i      (switch_now),
    .job_valid_o   (job_valid),
    .job_o         (job),
    .job_taken_i   (job_valid),
    .lsq_job_valid_i   (lsq_job_valid),
    .lsq_job_channel_i (lsq_job.channel),
    .lsq_job_epoch_i   (lsq_job.epoch),
    .lsq_job_gate_i    (lsq_job.gate),
    .lsq_job_taken_i   (lsq_job_valid),
    .lsq_valid_o   (lsq_valid),
    .lsq_sample_o  (lsq_sample),
    .lsq_meta_o    (lsq_meta),
    .trig_valid_o  (trig_valid),
    .trig_tag_o    (trig_tag),
    .cal_quiet_o   (cal_quiet),
    .release_o     (seq_release),
    .no_signal_o   (no_signal),
    .seq_pending_o       (seq_pending),
    .seq_pending_epoch_o (seq_pending_epoch)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int now;
  always @(posedge clk) now <= now + 1;

  lsq_job_expect_t       lsq_jobs[$];
  int                    lsq_job_due[$];
  int                    lsq_delay;
  int unsigned           held_jobs;
  int unsigned           pending_checked;
  int unsigned           partner_wait_run[NUM_CH];
  int unsigned           pending_for_partner;
  int unsigned           order_arrivals;
  bit                    order_seen[NUM_CH];
  logic [EPOCH_W-1:0]    order_epoch[NUM_CH];
  logic [GATE_IDX_W-1:0] order_gate[NUM_CH];
  int unsigned checks;
  int unsigned errors;
  int          max_job_latency;
  int          jobs_seen;
  int          records_driven;
  int          meeting_jobs;

  logic [COARSE_W-1:0] coarse_base;
  channel_source       sources[NUM_CH];
  channel_model        models[NUM_CH];
  stimulus             upcoming[NUM_CH];
  int                  countdown[NUM_CH];
  int                  last_switch_driven;
  stamp_expect_t       stamp_queue[NUM_CH][$];
  lookup_answer_t      lookup_queue[NUM_CH][$];
  job_expect_t         job_queue[NUM_CH][$];
  int                  release_queue[NUM_CH][$];
  int                  no_signal_queue[NUM_CH][$];
  lsq_expect_t         lsq_queue[NUM_CH][$];
  trig_expect_t        trig_queue[NUM_CH][$];
  bit                  driven_now[NUM_CH];

  // calibration quiet bits predicted by the models, from the cycle a trigger would go out
  typedef struct {
    bit [NUM_CH-1:0] quiet;
    bit [NUM_CH-1:0] waiting;
    int              due;
  } quiet_expect_t;
  quiet_expect_t       quiet_queue[$];
  quiet_expect_t       quiet_state;
  bit [NUM_CH-1:0]     quiet_expected;
  int unsigned         quiet_low_interval;
  int unsigned         quiet_low_pulse;
  int unsigned         quiet_low_total;
  kt_stamp_t           driven_record[NUM_CH];
  int                  triggers_seen;
  bit                  regression_phase;
  int                  regression_boundaries;
  int                  regression_closes;
  pair_source          pair;
  move_source          move;
  move_source          move_run;
  loop_source          loop;
  pulse_case_source    cases;
  total_case_source    totals;
  order_case_source    orders;
  order_case_source    orders_run;
  ratio_case_source    ratios;
  ratio_case_source    ratios_run;
  edge_case_source     edges;
  edge_case_source     edges_run;
  int unsigned         order_held_jobs;
  int unsigned         long_gate_pairs;
  int unsigned         partner_enable_moved;
  int                  pulse_jobs;
  int                  max_pulse_latency;
  int                  min_pulse_latency;
  int                  samples_seen;
  bit                  driven_stamp[NUM_CH];
  logic [CODE_W-1:0]   driven_code[NUM_CH];
  int unsigned         case_total[CASE_COUNT];
  latest_stamp_t       latest_stamp[NUM_CH];

  // epoch of each channel's active settings, and the commits and switches that carry it to the
  // sequencer, one commit per cycle
  bit                  active_switched[NUM_CH];
  logic [EPOCH_W-1:0]  active_epoch[NUM_CH];
  int                  switch_channel[$];
  logic [EPOCH_W-1:0]  switch_epoch[$];

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", now, what);
    end
  endfunction

  // fresh stimulus and model state, as after a reset of the core
  function automatic void start_channels(bit first_now, int unsigned lockstep_records,
                                         bit paired, int unsigned sample_gap = 0,
                                         bit regression_only = 1'b0);
    channel_source::reset_epochs();
    switch_channel.delete();
    switch_epoch.delete();
    commit_valid = 1'b0;
    commit       = '0;
    switch_now   = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (models[ch] != null) begin
        foreach (models[ch].seen[i]) case_total[i] += models[ch].seen[i];
      end
      sources[ch]  = new(ch, lockstep_records, sample_gap, regression_only);
      models[ch]   = new(ch);
      latest_stamp[ch] = '{seen: 1'b0, count: '0, fall: 1'b0, named: '0};
      upcoming[ch] = sources[ch].next();
      countdown[ch] = (first_now && ch == 0) ? 0 : int'(upcoming[ch].gap);
      active_cfg[ch] = '{
          enable: 1'b0,
          mode: MODE_RECIP,
          fall_edge: 1'b0,
          stream: 1'b0,
          arm_source: ARM_OWN,
          partner: CH_W'(ch),
          sample: SAMPLE_RESET,
          gate: GATE_RESET,
          holdoff: '0,
          timeout: TIMEOUT_RESET,
          nominal: NOMINAL_RESET,
          block: BLOCK_RESET,
          ftb: FTB_RESET
      };
      active_switched[ch] = 1'b0;
      active_epoch[ch]    = '0;
      stamp_queue[ch].delete();
      lookup_queue[ch].delete();
      job_queue[ch].delete();
      release_queue[ch].delete();
      no_signal_queue[ch].delete();
      lsq_queue[ch].delete();
      trig_queue[ch].delete();
    end
    quiet_queue.delete();
    quiet_state = '{quiet: '1, waiting: '0, due: 0};
    lsq_jobs.delete();
    lsq_job_due.delete();
    lsq_job_valid = 1'b0;
    lsq_job = '0;
    foreach (order_seen[ch]) order_seen[ch] = 1'b0;
    foreach (partner_wait_run[ch]) partner_wait_run[ch] = 0;
    pair = null;
    move = null;
    loop = null;
    cases = null;
    totals = null;
    orders = null;
    ratios = null;
    edges = null;
    if (paired) begin
      pair = new(now + 10);
    end
  endfunction

  // A channel's active settings change at its switch. The sequencer hears of it through a
  // commit and a switch in one cycle, which the core never does but which reaches the same
  // state a cycle later.
  function automatic void set_active(int ch, kt_ch_cfg_t cfg, logic [EPOCH_W-1:0] epoch);
    active_cfg[ch] = cfg;
    if (!active_switched[ch] || active_epoch[ch] != epoch) begin
      active_switched[ch] = 1'b1;
      active_epoch[ch]    = epoch;
      switch_channel.push_back(ch);
      switch_epoch.push_back(epoch);
    end
  endfunction

  function automatic void drive_switches();
    commit_valid = 1'b0;
    commit       = '0;
    switch_now   = '0;
    if (switch_epoch.size() != 0) begin
      commit_valid = 1'b1;
      commit.epoch = switch_epoch[0];
      while (switch_epoch.size() != 0 && switch_epoch[0] == commit.epoch) begin
        commit.mask[switch_channel[0]] = 1'b1;
        switch_now[switch_channel[0]]  = 1'b1;
        void'(switch_channel.pop_front());
        void'(switch_epoch.pop_front());
      end
    end
  endfunction

  function automatic string job_text(kt_fin_job_t value);
    return $sformatf({"kind %0d channel %0d mode %0d epoch %0d gate %0d flags %h reserved %b ",
                      "samples %0d dn %h dt %h open %h operands %h"},
                     value.meta.kind, value.meta.channel, value.meta.mode, value.meta.epoch,
                     value.meta.gate, value.meta.flags, value.meta.reserved, value.meta.samples,
                     value.meta.delta_count, value.meta.delta_time, value.meta.open_ts,
                     value.operands[$bits(kt_ratio_ops_t)-1:0]);
  endfunction

  function automatic bit epoch_older(logic [EPOCH_W-1:0] epoch, logic [EPOCH_W-1:0] than);
    logic [EPOCH_W-1:0] step;
    step = than - epoch;
    return step != '0 && !step[EPOCH_W-1];
  endfunction

  // A channel's jobs reach the final arithmetic in gate order, whichever unit sends them. The
  // gates of one epoch all come from one unit and are checked in order against the model's jobs,
  // so here only the epoch may not go back. Gate indices need not rise within an epoch, because
  // a follower's last gates of its old epoch can carry its partner's new indices.
  function automatic void check_order(logic [CH_W-1:0] ch, logic [EPOCH_W-1:0] epoch,
                                      logic [GATE_IDX_W-1:0] gate, string source);
    order_arrivals++;

    // the directed ratio cases restart a pair after a jump of half the epoch range
    if (ratios_run != null && epoch inside {ratios_run.jumped}) begin
      order_seen[ch] = 1'b0;
    end
    if (order_seen[ch]) begin
      check(!epoch_older(epoch, order_epoch[ch]),
            $sformatf("channel %0d: %s job of epoch %0d gate %0d after epoch %0d gate %0d", ch,
                      source, epoch, gate, order_epoch[ch], order_gate[ch]));
    end
    order_seen[ch]  = 1'b1;
    order_epoch[ch] = epoch;
    order_gate[ch]  = gate;
  endfunction

  function automatic bit older_lsq_job_queued(logic [CH_W-1:0] ch, logic [EPOCH_W-1:0] epoch);
    foreach (lsq_jobs[i]) begin
      if (lsq_jobs[i].channel == ch && epoch_older(lsq_jobs[i].epoch, epoch)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit older_lsq_job_pending(logic [CH_W-1:0] ch, logic [EPOCH_W-1:0] epoch);
    if (older_lsq_job_queued(ch, epoch)) return 1'b1;
    if (lsq_job_valid && lsq_job.channel == ch && epoch_older(lsq_job.epoch, epoch)) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Stand-in for the regression sums' hand-over. A job driven here arrives at the next edge,
  // and a sequencer job held behind it can follow two cycles later.
  task automatic hand_over_lsq_jobs();
    if (lsq_job_valid) begin
      int ahead;
      ahead = 0;
      check_order(lsq_job.channel, lsq_job.epoch, lsq_job.gate, "regression");
      for (int i = 0; i < job_queue[lsq_job.channel].size(); i++) begin
        if (epoch_older(lsq_job.epoch, job_queue[lsq_job.channel][i].job.meta.epoch)
            && !older_lsq_job_queued(lsq_job.channel,
                                     job_queue[lsq_job.channel][i].job.meta.epoch)) begin
          job_queue[lsq_job.channel][i].held_until  = now;
          job_queue[lsq_job.channel][i].held_window = HELD_WINDOW + ahead * COPY_CYCLES;
          ahead++;
        end
      end
    end
    lsq_job_valid = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (lsq_valid[ch] === 1'b1 && lsq_sample[ch].close) begin
        lsq_jobs.push_back('{channel: CH_W'(ch), epoch: lsq_meta[ch].epoch,
                             gate: lsq_meta[ch].gate});
        lsq_job_due.push_back(now + lsq_delay);
      end
    end
    if (lsq_jobs.size() != 0 && lsq_job_due[0] <= now) begin
      lsq_job       = lsq_jobs.pop_front();
      lsq_job_valid = 1'b1;
      void'(lsq_job_due.pop_front());
    end
  endtask

  // outputs of the cycle that just began
  task automatic observe();
    while (quiet_queue.size() != 0 && quiet_queue[0].due <= now) begin
      quiet_state = quiet_queue.pop_front();
    end
    // A waiting measurement holds off the partner named in the cycle before, which is the
    // setting driven so far.
    quiet_expected = quiet_state.quiet;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (quiet_state.waiting[ch] && active_cfg[ch].partner != CH_W'(ch)) begin
        quiet_expected[active_cfg[ch].partner] = 1'b0;
      end
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      check(cal_quiet[ch] === quiet_expected[ch],
            $sformatf("channel %0d: calibration quiet %b, expected %b", ch, cal_quiet[ch],
                      quiet_expected[ch]));
      if (quiet_state.waiting[ch] && active_cfg[ch].partner != CH_W'(ch)) quiet_low_interval++;
      if (!quiet_state.quiet[ch] && models[ch].mode == MODE_PULSE) quiet_low_pulse++;
      if (!quiet_state.quiet[ch] && models[ch].mode == MODE_TOTAL) quiet_low_total++;
    end
    if (edges != null) begin
      edges.observe(now, trig_valid, trig_tag[edges.CH_B], cal_quiet,
                    lsq_valid[0] === 1'b1 && lsq_sample[0].add);
    end
    hand_over_lsq_jobs();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (stamp_queue[ch].size() != 0 && stamp_queue[ch][0].due == now) begin
        stamp_expect_t expected;
        expected = stamp_queue[ch].pop_front();
        check(stamp_valid[ch] === 1'b1, $sformatf("channel %0d: stamp missing", ch));
        check(stamp[ch] === expected.stamp,
              $sformatf("channel %0d: stamp %p, expected %p", ch, stamp[ch], expected.stamp));
        check(marker[ch] === expected.stamp.tag.epoch_switch,
              $sformatf("channel %0d: marker %b, switch %b", ch, marker[ch],
                        expected.stamp.tag.epoch_switch));
      end else begin
        check(stamp_valid[ch] === 1'b0 && marker[ch] === 1'b0,
              $sformatf("channel %0d: stamp or marker out of turn", ch));
      end

      if (seq_release[ch] === 1'b1) begin
        check(release_queue[ch].size() != 0, $sformatf("channel %0d: release without a switch", ch));
        if (release_queue[ch].size() != 0) begin
          int record = release_queue[ch].pop_front();
          check(now > record && now <= record + PULSE_WINDOW,
                $sformatf("channel %0d: release %0d cycles after its record", ch, now - record));
        end
      end else begin
        check(seq_release[ch] === 1'b0, $sformatf("channel %0d: release unknown", ch));
      end
      if (release_queue[ch].size() != 0 && now > release_queue[ch][0] + PULSE_WINDOW) begin
        check(1'b0, $sformatf("channel %0d: release missing", ch));
        void'(release_queue[ch].pop_front());
      end

      if (no_signal[ch] === 1'b1) begin
        check(no_signal_queue[ch].size() != 0, $sformatf("channel %0d: stray no-signal", ch));
        if (no_signal_queue[ch].size() != 0) begin
          int record = no_signal_queue[ch].pop_front();
          check(now > record && now <= record + PULSE_WINDOW,
                $sformatf("channel %0d: no-signal %0d cycles after its record", ch, now - record));
        end
      end else begin
        check(no_signal[ch] === 1'b0, $sformatf("channel %0d: no-signal unknown", ch));
      end
      if (no_signal_queue[ch].size() != 0 && now > no_signal_queue[ch][0] + PULSE_WINDOW) begin
        check(1'b0, $sformatf("channel %0d: no-signal missing", ch));
        void'(no_signal_queue[ch].pop_front());
      end

      if (lsq_queue[ch].size() != 0 && lsq_queue[ch][0].due == now) begin
        lsq_expect_t expected;
        expected = lsq_queue[ch].pop_front();
        samples_seen++;
        if (regression_phase && expected.sample.close) begin
          if (expected.sample.add) begin
            regression_boundaries++;
          end else begin
            regression_closes++;
          end
        end
        check(lsq_valid[ch] === 1'b1, $sformatf("channel %0d: regression sample missing", ch));
        check(lsq_sample[ch] === expected.sample,
              $sformatf("channel %0d: sample %p, expected %p", ch, lsq_sample[ch],
                        expected.sample));
        if (expected.sample.close) begin
          check(lsq_meta[ch] === expected.meta,
                $sformatf("channel %0d: sample job fields %p, expected %p", ch, lsq_meta[ch],
                          expected.meta));
        end
      end else begin
        check(lsq_valid[ch] === 1'b0, $sformatf("channel %0d: regression sample out of turn", ch));
      end
      if (trig_queue[ch].size() != 0 && trig_queue[ch][0].due == now) begin
        trig_expect_t expected;
        expected = trig_queue[ch].pop_front();
        triggers_seen++;
        check(trig_valid[ch] === 1'b1, $sformatf("channel %0d: re-arm missing", ch));
        check(trig_tag[ch] === expected.tag,
              $sformatf("channel %0d: re-arm tag %p, expected %p", ch, trig_tag[ch],
                        expected.tag));
      end else begin
        check(trig_valid[ch] === 1'b0, $sformatf("channel %0d: re-arm out of turn", ch));
      end

      if (job_queue[ch].size() != 0 && (job_queue[ch][0].held_until < 0
          ? now > job_queue[ch][0].record + job_queue[ch][0].window
            && !older_lsq_job_pending(CH_W'(ch), job_queue[ch][0].job.meta.epoch)
          : now > job_queue[ch][0].held_until + job_queue[ch][0].held_window)) begin
        check(1'b0, $sformatf("channel %0d: job of record at %0d missing", ch,
                              job_queue[ch][0].record));
        void'(job_queue[ch].pop_front());
      end
    end

    // The pending bit of a channel is set up to the arrival of its oldest job, with that job's
    // epoch, and a job still waiting for the partner's gate counts. A job is surely in the
    // sequencer once it could have arrived, and a ratio gate once it has waited a few cycles.
    for (int ch = 0; ch < NUM_CH; ch++) begin
      partner_wait_run[ch] = models[ch].pending ? partner_wait_run[ch] + 1 : 0;
      if ((job_queue[ch].size() != 0 && now >= job_queue[ch][0].record + job_queue[ch][0].earliest)
          || partner_wait_run[ch] >= PARTNER_WAIT_SETTLED) begin
        check(seq_pending[ch] === 1'b1, $sformatf("channel %0d: a job is outstanding, pending %b",
                                                  ch, seq_pending[ch]));
      end
      if (job_valid === 1'b1 && job.meta.channel == CH_W'(ch)) begin
        check(seq_pending[ch] === 1'b1 && seq_pending_epoch[ch] === job.meta.epoch,
              $sformatf("channel %0d: job of epoch %0d arrived, pending %b epoch %0d", ch,
                        job.meta.epoch, seq_pending[ch], seq_pending_epoch[ch]));
        pending_checked++;
      end else if (seq_pending[ch] !== 1'b0) begin
        logic [EPOCH_W-1:0] oldest;
        check(seq_pending[ch] === 1'b1 && (job_queue[ch].size() != 0 || models[ch].pending),
              $sformatf("channel %0d: pending %b with no job outstanding", ch, seq_pending[ch]));
        oldest = (job_queue[ch].size() != 0) ? job_queue[ch][0].job.meta.epoch
            : models[ch].pending_job.meta.epoch;
        check(seq_pending_epoch[ch] === oldest,
              $sformatf("channel %0d: pending epoch %0d, oldest job of epoch %0d", ch,
                        seq_pending_epoch[ch], oldest));
        pending_checked++;
        if (job_queue[ch].size() == 0) pending_for_partner++;
      end
    end

    if (job_valid === 1'b1) begin
      logic [CH_W-1:0] ch;
      ch = job.meta.channel;
      jobs_seen++;
      check_order(ch, job.meta.epoch, job.meta.gate, "sequencer");
      if (ratios_run != null && ch == CH_W'(ratio_case_source::CH_A)
          && job.meta.epoch inside {ratios_run.long_epochs} && job.meta.kind != JOB_PASS
          && !job.meta.flags.no_signal && !job.meta.flags.no_data) begin
        long_gate_pairs++;
      end
      check(job_queue[ch].size() != 0, $sformatf("unexpected job %p", job));
      if (job_queue[ch].size() != 0) begin
        job_expect_t expected = job_queue[ch].pop_front();
        check(job === expected.job, $sformatf("job %s, expected %s", job_text(job),
                                              job_text(expected.job)));
        if (expected.held_until >= 0) begin
          held_jobs++;
          if (orders != null) order_held_jobs++;
          check(now >= expected.held_until + 1 && now >= expected.record + expected.earliest
                && now <= expected.held_until + expected.held_window,
                $sformatf("job %0d cycles after the regression job it waited for: %s",
                          now - expected.held_until, job_text(job)));
        end else begin
          check(now >= expected.record + expected.earliest
                && now <= expected.record + expected.window,
                $sformatf("job %0d cycles after its record", now - expected.record));
        end
        if (expected.job.meta.mode == MODE_PULSE) begin
          pulse_jobs++;
          if (now - expected.record < min_pulse_latency) begin
            min_pulse_latency = now - expected.record;
          end
          if (now - expected.record > max_pulse_latency) begin
            max_pulse_latency = now - expected.record;
          end
        end else if (now - expected.record > max_job_latency) begin
          max_job_latency = now - expected.record;
        end
      end
    end else begin
      check(job_valid === 1'b0, "job valid unknown");
    end
  endtask

  // the record of a channel due in this cycle, if any
  function automatic stimulus due_item(int ch, bit generate_records);
    stimulus item;
    if (!generate_records) begin
      return null;
    end
    if (loop != null) begin
      if (loop.items[ch].size() != 0 && loop.items[ch][0].at == now) begin
        return loop.items[ch].pop_front();
      end
      return null;
    end
    if (orders != null) begin
      if (orders.items[ch].size() != 0 && orders.items[ch][0].at == now) begin
        return orders.items[ch].pop_front();
      end
      return null;
    end
    if (ratios != null) begin
      if (ratios.items[ch].size() != 0 && ratios.items[ch][0].at == now) begin
        return ratios.items[ch].pop_front();
      end
      return null;
    end
    if (edges != null) begin
      if (edges.items[ch].size() != 0 && edges.items[ch][0].at == now) begin
        return edges.items[ch].pop_front();
      end
      return null;
    end
    if (cases != null) begin
      if (cases.items[ch].size() != 0 && cases.items[ch][0].at == now) begin
        return cases.items[ch].pop_front();
      end
      return null;
    end
    if (move != null) begin
      if (ch < 3) begin
        while (move.items[0].size() < 3 || move.items[1].size() < 3 || move.items[2].size() < 3)
        begin
          move.next_tick();
        end
        if (move.items[ch][0].at == now) begin
          return move.take(ch);
        end
      end
      return null;
    end
    if (totals != null) begin
      if (totals.items[ch].size() != 0 && totals.items[ch][0].at == now) begin
        return totals.items[ch].pop_front();
      end
      return null;
    end
    if (pair != null && ch < 2) begin
      while (pair.items[0].size() < 3 || pair.items[1].size() < 3) begin
        pair.next_tick();
      end
      if (pair.items[ch][0].at == now) begin
        return pair.items[ch].pop_front();
      end
      return null;
    end
    if (countdown[ch] != 0) begin
      return null;
    end

    // A switch that leaves a partner's schedule is flagged short by the partner's enable when
    // the record is decided, some cycles after it is driven. Starts and stops wait until every
    // switch record driven before them has been decided, so that the model sees the same enable.
    if (upcoming[ch].cap.tag.epoch_switch && upcoming[ch].cfg.enable != active_cfg[ch].enable
        && now - last_switch_driven < SWITCH_SETTLE) begin
      return null;
    end
    item = upcoming[ch];
    upcoming[ch]  = sources[ch].next();
    countdown[ch] = int'(upcoming[ch].gap);
    return item;
  endfunction

  // A random channel follows a stopped partner now and then, so that some later switch leaves
  // that partner while it is still stopped. While channels 0 and 1 run as a pair, whose stops the
  // settle rule cannot hold back, the other channels pick their partners among themselves.
  function automatic void pick_partner(int ch, stimulus item);
    int stopped[$];
    if (!item.cfg.enable || item.cfg.arm_source != ARM_PARTNER) return;
    if (pair != null && ch >= 2) begin
      if (item.cfg.partner < 2) item.cfg.partner = CH_W'(2 + now % 2);
      return;
    end
    if (pair != null || now % 2 == 0) return;
    for (int other = 0; other < NUM_CH; other++) begin
      if (other != ch && !active_cfg[other].enable) stopped.push_back(other);
    end
    if (stopped.size() != 0) begin
      item.cfg.partner = CH_W'(stopped[(now / 2) % stopped.size()]);
    end
  endfunction

  function automatic logic [NUM_CH-1:0] enables();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      enables[ch] = active_cfg[ch].enable;
    end
  endfunction

  // records and lookup answers of this cycle
  task automatic drive(bit generate_records);
    int departure;
    departure = now + STAMP_LATENCY;

    // waiting ratio gates against what their partners gave in earlier cycles
    for (int ch = 0; ch < NUM_CH; ch++) begin
      models[ch].compare();
    end
    if (loop != null && generate_records) begin
      loop.step(now);
    end
    if (cases != null && generate_records) begin
      cases.step(now);
    end
    if (totals != null && generate_records) begin
      totals.step(now);
      while (totals.settings_at.size() != 0 && totals.settings_at[0] <= now) begin
        set_active(totals.settings_ch.pop_front(), totals.settings_cfg.pop_front(),
                   totals.settings_epoch.pop_front());
        void'(totals.settings_at.pop_front());
      end
    end

    if (move != null && generate_records) begin
      while (move.settings_at.size() != 0 && move.settings_at[0] <= now) begin
        set_active(0, move.settings_cfg.pop_front(), move.settings_epoch.pop_front());
        void'(move.settings_at.pop_front());
      end
    end
    if (edges != null && generate_records) begin
      while (edges.switch_at.size() != 0 && edges.switch_at[0] <= now) begin
        set_active(edges.CH_A, edges.switch_cfg.pop_front(), edges.switch_epoch.pop_front());
        void'(edges.switch_at.pop_front());
      end
    end
    if (pair != null && generate_records) begin
      while (pair.settings_at.size() != 0 && pair.settings_at[0] <= now) begin
        set_active(0, pair.settings_cfg.pop_front(), pair.settings_epoch.pop_front());
        void'(pair.settings_at.pop_front());
      end
    end

    for (int ch = 0; ch < NUM_CH; ch++) begin
      kt_cap_t junk;
      stimulus item;
      junk = kt_cap_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      cap_valid[ch]    = 1'b0;
      cap[ch]          = junk;
      driven_stamp[ch] = 1'b0;

      item = due_item(ch, generate_records);
      driven_now[ch] = item != null;
      if (item != null) begin
        kt_stamp_t expected;

        item.cap.sample_cycle = coarse_base + COARSE_W'(now) - COARSE_W'(FE_LATENCY_DEFAULT);
        cap_valid[ch] = 1'b1;
        cap[ch] = item.cap;
        records_driven++;
        if (item.cap.tag.epoch_switch) begin
          if (loop == null && move == null && totals == null && ratios == null) begin
            pick_partner(ch, item);
          end
          set_active(ch, item.cfg, item.cap.tag.epoch);
          // A follower joins its partner no earlier than the partner's own switch, which the
          // stimulus can place a few cycles after the follower's.
          if (item.cfg.enable && item.cfg.arm_source == ARM_PARTNER
              && int'(item.cfg.partner) != ch) begin
            set_active(int'(item.cfg.partner), active_cfg[item.cfg.partner], item.cap.tag.epoch);
          end
          last_switch_driven = now;
        end
        if (item.cap.kind == REC_STAMP) begin
          driven_stamp[ch] = 1'b1;
          driven_code[ch]  = item.cap.code;
          lookup_queue[ch].push_back('{fine: item.fine, due: now + LOOKUP_LATENCY});
        end

        expected = channel_model::assemble(item.cap, item.fine);
        driven_record[ch] = expected;
        if (pair != null && ch == 1 && item.cap.kind == REC_STAMP) begin
          pair.driven_count = item.cap.count;
        end
        stamp_queue[ch].push_back('{stamp: expected, due: departure});
        models[ch].take(expected, active_cfg[ch], enables(), departure);
      end
      if (countdown[ch] > 0) begin
        countdown[ch]--;
      end

      if (lookup_queue[ch].size() != 0 && lookup_queue[ch][0].due == now) begin
        lookup[ch] = lookup_queue[ch][0].fine;
        void'(lookup_queue[ch].pop_front());
      end else begin
        lookup[ch] = kt_fine_t'($urandom);
      end
    end

    // Partner records reach the time interval sequencers after their own records. When a commit
    // has moved the pair, a record of the partner of A's loaded settings goes before the active
    // partner's.
    for (int ch = 0; ch < NUM_CH; ch++) begin
      logic [CH_W-1:0] source;
      logic [CH_W-1:0] old_source;
      source = active_cfg[ch].partner;
      old_source = models[ch].partner;
      if (old_source != source && old_source != CH_W'(ch) && driven_now[old_source]
          && models[ch].enabled && models[ch].mode == MODE_TI) begin
        models[ch].take_old_partner(driven_record[old_source], latest_stamp[old_source],
                                    departure);
      end
      if (driven_now[source]) begin
        int unsigned after_switch;
        after_switch = models[ch].seen[CASE_TOTAL_PARTNER_AFTER_SWITCH];
        models[ch].take_partner(driven_record[source], source,
                                active_cfg[ch].enable && active_cfg[ch].mode == MODE_TI,
                                active_cfg[ch].enable && active_cfg[ch].mode == MODE_TOTAL
                                && active_cfg[ch].arm_source == ARM_PARTNER,
                                active_switched[ch], active_epoch[ch],
                                latest_stamp[source], departure);
        if (totals != null && models[ch].seen[CASE_TOTAL_PARTNER_AFTER_SWITCH] != after_switch)
        begin
          totals.window_record(int'(source));
        end
      end
    end

    // each channel's latest stamp, for the skipped-edge check of a later B stamp
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (driven_now[ch] && driven_record[ch].kind == REC_STAMP) begin
        latest_stamp[ch] = '{
            seen: 1'b1,
            count: driven_record[ch].count,
            fall: driven_record[ch].tag.fall_edge,
            named: '0
        };
        for (int a = 0; a < NUM_CH; a++) begin
          latest_stamp[ch].named[a] = a != ch && active_cfg[a].partner == CH_W'(ch);
        end
      end
    end

    if (driven_now.or()) begin
      quiet_expect_t next;
      next.due = departure + TRIGGER_LATENCY;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        next.quiet[ch]   = models[ch].own_quiet();
        next.waiting[ch] = models[ch].waiting;
      end
      quiet_queue.push_back(next);
    end

    // partner gates and positions of this cycle reach the ratio sequencers after their own
    // records
    for (int ch = 0; ch < NUM_CH; ch++) begin
      logic [CH_W-1:0] source;
      source = models[ch].partner_source();
      models[ch].keep(models[source].closes, models[source].located, models[source].located_epoch,
                      models[source].located_gate, models[source].located_boundary,
                      models[source].located_switch, models[source].located_ticked,
                      models[source].located_tick, models[source].located_tick_channel);
    end

    for (int ch = 0; ch < NUM_CH; ch++) begin
      models[ch].closes.delete();
      models[ch].located = 1'b0;
      while (models[ch].jobs.size() != 0) begin
        kt_fin_job_t next_job;
        int          earliest;
        int          window;
        for (int other = 0; other < ch; other++) begin
          if (job_queue[other].size() != 0 && job_queue[other][$].record == departure) begin
            meeting_jobs++;
          end
        end
        next_job = models[ch].jobs.pop_front();
        if (next_job.meta.mode == MODE_PULSE) begin
          earliest = PULSE_JOB_LATENCY_MIN;
          window   = PULSE_JOB_WINDOW;
        end else begin
          earliest = JOB_LATENCY_MIN;
          window   = JOB_WINDOW;
        end
        // a job behind another of its channel leaves after it
        if (job_queue[ch].size() != 0
            && departure + window <= job_queue[ch][$].record + job_queue[ch][$].window) begin
          window = job_queue[ch][$].record + job_queue[ch][$].window - departure + 1;
        end
        job_queue[ch].push_back('{job: next_job, record: departure, earliest: earliest,
                                  window: window, held_until: -1, held_window: 0});
      end
      while (models[ch].releases.size() != 0) begin
        void'(models[ch].releases.pop_front());
        release_queue[ch].push_back(departure);
      end
      while (models[ch].no_signals.size() != 0) begin
        void'(models[ch].no_signals.pop_front());
        no_signal_queue[ch].push_back(departure);
      end
      // an interval and the record two cycles behind its B record share one sample
      while (models[ch].samples.size() != 0) begin
        lsq_expect_t sample;
        sample = models[ch].samples.pop_front();
        if (lsq_queue[ch].size() != 0 && lsq_queue[ch][$].due == sample.due) begin
          lsq_expect_t merged;
          merged = lsq_queue[ch].pop_back();
          if (sample.sample.add) begin
            merged.sample.add = 1'b1;
            merged.sample.t = sample.sample.t;
          end
          merged.sample.close = merged.sample.close | sample.sample.close;
          merged.sample.open = merged.sample.open | sample.sample.open;
          if (sample.sample.close) begin
            merged.meta = sample.meta;
          end
          sample = merged;
        end
        lsq_queue[ch].push_back(sample);
      end
      while (models[ch].triggers.size() != 0) begin
        trig_expect_t trigger;
        trigger = models[ch].triggers.pop_front();
        trig_queue[trigger.target].push_back(trigger);
        if (pair != null && trigger.target == 1) begin
          pair.insert_triggered(trigger.tag, now + (($urandom_range(0, 3) == 0) ?
                               $urandom_range(40, 150) : $urandom_range(14, 40)), trigger.due);
        end
        if (loop != null) begin
          loop.trigger(int'(trigger.target), trigger.tag, trigger.due);
        end
        if (cases != null) begin
          cases.trigger(int'(trigger.target), trigger.tag, trigger.due);
        end
        if (move != null) begin
          move.trigger(int'(trigger.target), trigger.tag, trigger.due);
        end
        if (totals != null) begin
          totals.trigger(int'(trigger.target), trigger.tag, trigger.due);
        end
        if (edges != null) begin
          edges.trigger(int'(trigger.target), trigger.tag, trigger.due);
        end
      end
    end

    drive_switches();
  endtask

  task automatic check_lookups();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      check(lookup_valid[ch] === driven_stamp[ch],
            $sformatf("channel %0d: lookup request %b, stamp driven %b", ch, lookup_valid[ch],
                      driven_stamp[ch]));
      if (driven_stamp[ch]) begin
        check(lookup_code[ch] === driven_code[ch], $sformatf("channel %0d: lookup code", ch));
      end
    end
  endtask

  `include "tb_kt_seq_pulse_checks.svh"
  `include "tb_kt_seq_total_checks.svh"
  `include "tb_kt_seq_edge_checks.svh"

  task automatic check_quiet();
    check(stamp_valid === '0 && marker === '0 && job_valid === 1'b0 && seq_release === '0
          && no_signal === '0 && lsq_valid === '0 && trig_valid === '0,
          "output active during reset");
  endtask

  initial begin
    int run_cycles;
    int unsigned loop_seed;
    int reset_at;
    int regression_at;
    int reset_length;
    int end_at;
    bit reset_done;
    bit regression_done;
    bit loop_done;
    bit cases_done;
    bit move_done;
    bit totals_done;
    bit orders_done;
    bit ratios_done;
    bit edges_done;

    if (!$value$plusargs("SEED=%d", loop_seed)) begin
      loop_seed = 1;
    end
    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = 150000;
    end
    checks          = 0;
    errors          = 0;
    max_job_latency = 0;
    jobs_seen       = 0;
    records_driven  = 0;
    meeting_jobs    = 0;
    samples_seen    = 0;
    triggers_seen   = 0;
    regression_phase      = 1'b0;
    lsq_delay             = LSQ_JOB_DELAY;
    held_jobs             = 0;
    pending_checked       = 0;
    pending_for_partner   = 0;
    order_arrivals        = 0;
    regression_boundaries = 0;
    regression_closes     = 0;
    now             = 0;
    last_switch_driven = -SWITCH_SETTLE;
    pulse_jobs        = 0;
    quiet_low_interval = 0;
    quiet_low_pulse    = 0;
    quiet_low_total    = 0;
    max_pulse_latency = 0;
    min_pulse_latency = 1000;
    foreach (case_total[i]) case_total[i] = 0;

    // start a few thousand cycles before the coarse count wraps
    coarse_base = COARSE_W'(48'hFFFF_FFFF_FFFF) - COARSE_W'($urandom_range(1000, 8000));
    reset_at = $urandom_range(run_cycles / 6, run_cycles / 4);
    regression_at = $urandom_range((3 * run_cycles) / 5, (2 * run_cycles) / 3);
    reset_length = $urandom_range(1, 5);
    reset_done = 1'b0;
    regression_done = 1'b0;
    loop_done = 1'b0;
    cases_done = 1'b0;
    move_done = 1'b0;
    totals_done = 1'b0;
    orders_done = 1'b0;
    ratios_done = 1'b0;
    edges_done = 1'b0;
    order_held_jobs = 0;
    long_gate_pairs = 0;
    partner_enable_moved = 0;
    end_at = run_cycles + LOOP_CYCLES + PULSE_CASE_CYCLES + MOVE_CYCLES + TOTAL_CASE_CYCLES
        + ORDER_CASE_CYCLES + RATIO_CASE_CYCLES + EDGE_CASE_CYCLES;

    rst_n     = 1'b0;
    cap_valid = '0;
    cap       = '0;
    lookup    = '0;
    start_channels(1'b0, 24, 1'b0);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while (now < end_at + DRAIN_CYCLES) begin
      bit records_on;
      records_on = now < end_at;

      // reset in mid-traffic, then a record in the first cycle after it
      // Second reset: four channels in regression mode with arms S = 96 cycles apart.
      // Third reset: pulse width and totalize gated by the partner in a closed loop.
      // Fourth reset: time interval with commits that move A's partner.
      // Fifth reset: old-epoch re-arms after a switch into totalize gated by the partner.
      // Sixth reset: the directed pulse width cases.
      // Seventh reset: gate order across switches out of regression, with late regression jobs.
      // Eighth reset: the directed ratio cases.
      // Ninth reset: the directed cases of far tick numbers and of B's first stamp.
      if (!edges_done && now == run_cycles + LOOP_CYCLES + MOVE_CYCLES + TOTAL_CASE_CYCLES
                                + PULSE_CASE_CYCLES + ORDER_CASE_CYCLES + RATIO_CASE_CYCLES) begin
        #2 rst_n = 1'b0;
        #1 check_quiet();
        cap_valid = '0;
        @(negedge clk);
        start_channels(1'b0, 0, 1'b0);
        for (int ch = 0; ch < NUM_CH; ch++) begin
          countdown[ch] = 1 << 30;
        end
        lsq_delay = LSQ_JOB_DELAY;
        edges = new(now + 20);
        edges_run = edges;
        rst_n = 1'b1;
        edges_done = 1'b1;
      end else if (!ratios_done && now == run_cycles + LOOP_CYCLES + MOVE_CYCLES + TOTAL_CASE_CYCLES
                                 + PULSE_CASE_CYCLES + ORDER_CASE_CYCLES) begin
        #2 rst_n = 1'b0;
        #1 check_quiet();
        cap_valid = '0;
        @(negedge clk);
        start_channels(1'b0, 0, 1'b0);
        for (int ch = 0; ch < NUM_CH; ch++) begin
          countdown[ch] = 1 << 30;
        end
        lsq_delay = LSQ_JOB_DELAY;
        ratios = new(now + 20);
        ratios_run = ratios;
        rst_n = 1'b1;
        ratios_done = 1'b1;
      end else if (!orders_done && now == run_cycles + LOOP_CYCLES + MOVE_CYCLES + TOTAL_CASE_CYCLES
                                 + PULSE_CASE_CYCLES) begin
        #2 rst_n = 1'b0;
        #1 check_quiet();
        check_pulse_cases();
        cap_valid = '0;
        @(negedge clk);
        start_channels(1'b0, 0, 1'b0);
        for (int ch = 0; ch < NUM_CH; ch++) begin
          countdown[ch] = 1 << 30;
        end
        lsq_delay = ORDER_LSQ_JOB_DELAY;
        orders = new(now + 20);
        orders_run = orders;
        rst_n = 1'b1;
        orders_done = 1'b1;
      end else if (!move_done && now == run_cycles + LOOP_CYCLES) begin
        #2 rst_n = 1'b0;
        #1 check_quiet();
        cap_valid = '0;
        @(negedge clk);
        start_channels(1'b0, 0, 1'b0);
        for (int ch = 0; ch < NUM_CH; ch++) begin
          countdown[ch] = 1 << 30;
        end
        move = new(now + 20);
        move_run = move;
        rst_n = 1'b1;
        move_done = 1'b1;
      end else if (!totals_done && now == run_cycles + LOOP_CYCLES + MOVE_CYCLES) begin
        #2 rst_n = 1'b0;
        #1 check_quiet();
        cap_valid = '0;
        @(negedge clk);
        start_channels(1'b0, 0, 1'b0);
        totals = new(now + 20);
        rst_n = 1'b1;
        totals_done = 1'b1;
      end else if (!cases_done
                   && now == run_cycles + LOOP_CYCLES + MOVE_CYCLES + TOTAL_CASE_CYCLES) begin
        #2 rst_n = 1'b0;
        #1 check_quiet();
        check_total_cases();
        cap_valid = '0;
        @(negedge clk);
        start_channels(1'b0, 0, 1'b0);

        // The pulse width cases draw from a seed of their own as well, because some of them are
        // reached only a few times and would move with every change of the phases before them.
        process::self().srandom(loop_seed + 1);
        cases = new(now + 20);
        rst_n = 1'b1;
        cases_done = 1'b1;
      end else if (!loop_done && now == run_cycles) begin
        #2 rst_n = 1'b0;
        #1 check_quiet();
        cap_valid = '0;
        @(negedge clk);
        start_channels(1'b0, 0, 1'b0);
        for (int ch = 0; ch < NUM_CH; ch++) begin
          countdown[ch] = 1 << 30;
        end

        // The closed loop draws from a seed of its own, so that its cases do not move with the
        // draws of the phases before it.
        process::self().srandom(loop_seed);
        loop = new(now + 20);
        rst_n = 1'b1;
        loop_done = 1'b1;
        regression_phase = 1'b0;
      end else if (!regression_done && now == regression_at) begin
        #2 rst_n = 1'b0;
        #1 check_quiet();
        cap_valid = '0;
        @(negedge clk);
        start_channels(1'b1, 0, 1'b0, SAMPLE_MIN, 1'b1);
        rst_n = 1'b1;
        regression_done = 1'b1;
        regression_phase = 1'b1;
      end else if (!reset_done && now == reset_at) begin
        #2 rst_n = 1'b0;
        #1 check_quiet();
        cap_valid = '0;
        repeat (reset_length) begin
          @(negedge clk);
          check_quiet();
        end
        start_channels(1'b1, 0, 1'b1);
        rst_n = 1'b1;
        reset_done = 1'b1;
      end else begin
        observe();
      end

      drive(records_on);
      #1 check_lookups();

      // Channel 0's switch record of the gate order cases loads while the enable of the channel
      // its partner field names, which pairs nothing, changes at the next edge.
      if (orders != null && u_seq.g_channel[0].u_channel.u_decide.load
          && u_seq.g_channel[0].u_channel.u_decide.enable_q[2]
             !== u_seq.g_channel[0].u_channel.u_decide.enable_i[2]) begin
        partner_enable_moved++;
      end
      @(negedge clk);
    end

    // everything expected has come out
    for (int ch = 0; ch < NUM_CH; ch++) begin
      check(stamp_queue[ch].size() == 0, $sformatf("channel %0d: stamps left", ch));
      check(job_queue[ch].size() == 0, $sformatf("channel %0d: jobs left", ch));
      check(release_queue[ch].size() == 0, $sformatf("channel %0d: releases left", ch));
      check(no_signal_queue[ch].size() == 0, $sformatf("channel %0d: no-signals left", ch));
      check(lsq_queue[ch].size() == 0, $sformatf("channel %0d: regression samples left", ch));
      check(trig_queue[ch].size() == 0, $sformatf("channel %0d: re-arms left", ch));
    end

    // every rule was exercised
    for (int ch = 0; ch < NUM_CH; ch++) begin
      foreach (models[ch].seen[i]) case_total[i] += models[ch].seen[i];
    end
    for (int i = 0; i < CASE_COUNT; i++) begin
      case_e name;
      name = case_e'(i);
      $display("case %s: %0d", name.name(), case_total[i]);
      check(case_total[i] != 0, $sformatf("case %s never occurred", name.name()));
    end
    check(orders_run != null && orders_run.switches_out == order_case_source::ROUNDS
          && orders_run.late_switches == order_case_source::ROUNDS
          && order_held_jobs >= order_case_source::ROUNDS && orders_run.index_restarts == 1
          && partner_enable_moved != 0,
          {"gate order cases: a late switch out of regression missing, gate 0's job not held, ",
           "no gate index restart within an epoch, or no switch as the partner field's channel ",
           "changed its enable"});
    if (orders_run != null) begin
      $display("gate order cases: %0d late switches out of regression, %0d held jobs, %s %0d",
               orders_run.late_switches, order_held_jobs, "gate index restarts in an epoch",
               orders_run.index_restarts);
      $display("gate order cases: %0d switches of channel 0 as channel 2's enable changed",
               partner_enable_moved);
    end
    check(ratios_run != null && ratios_run.switch_older == ratio_case_source::ROUNDS
          && ratios_run.stop_b_first == ratio_case_source::ROUNDS
          && ratios_run.b_stopped_a_runs == ratio_case_source::ROUNDS
          && ratios_run.both_silent == ratio_case_source::ROUNDS
          && ratios_run.silent_running == ratio_case_source::ROUNDS
          && ratios_run.followed_before == ratio_case_source::ROUNDS
          && ratios_run.third_gate == ratio_case_source::ROUNDS
          && ratios_run.leader_switch == 2 * ratio_case_source::ROUNDS
          && ratios_run.merged_switch_tick == ratio_case_source::ROUNDS
          && ratios_run.merged_switch_late == ratio_case_source::ROUNDS
          && ratios_run.b_leaves_schedule == 2 * ratio_case_source::ROUNDS
          && ratios_run.stale_after_stop == ratio_case_source::ROUNDS
          && ratios_run.long_gate == ratio_case_source::ROUNDS
          && ratios_run.items[0].size() == 0 && ratios_run.items[1].size() == 0
          && ratios_run.items[2].size() == 0,
          "directed ratio cases: a round missing or not driven to its end");
    $display("long gate ratio jobs that took B's gate: %0d", long_gate_pairs);
    check(long_gate_pairs == 4 * ratio_case_source::ROUNDS,
          "long gate cases: a ratio job whose gate spans over 2^27 ticks left without B");
    check_edge_cases();
    check(reset_done && regression_done && loop_done && cases_done && move_done && totals_done
          && orders_done && ratios_done && edges_done,
          "reset in mid-traffic did not happen");
    check(move_run != null && move_run.moves != 0 && move_run.rearms_after_move != 0
          && move_run.leaves != 0 && move_run.window_answers != 0 && move_run.window_late != 0
          && move_run.window_same_cycle != 0 && move_run.late_switches != 0,
          "no commit moved A's partner with the old partner's re-arm still out, or none left");
    if (move_run != null) begin
      $display("partner moves %0d (%0d out of time interval), re-arms answered after a move %0d",
               move_run.moves, move_run.leaves, move_run.rearms_after_move);
      $display("moves with A's switch stamp late %0d, old partner's answers before it %0d",
               move_run.window_moves, move_run.window_answers);
      $display("  of them late behind the new partner's records %0d, with its switch stamp %0d",
               move_run.window_late, move_run.window_same_cycle);
      $display("new partner's switch stamps late past the threshold %0d", move_run.late_switches);
    end
    $display("pulse width jobs %0d, latency %0d to %0d cycles", pulse_jobs, min_pulse_latency,
             max_pulse_latency);
    check(pulse_jobs != 0, "no pulse width job");
    $display("regression at S = 96: %0d boundary samples, %0d closes without a stamp",
             regression_boundaries, regression_closes);
    check(regression_boundaries != 0 && regression_closes != 0,
          "regression at S = 96 saw no boundary or no close without a stamp");
    check(meeting_jobs != 0, "jobs of two channels never met");
    check(quiet_low_interval != 0 && quiet_low_pulse != 0 && quiet_low_total != 0,
          "a role never held its channel's calibration quiet bit low");
    $display("cycles with the quiet bit held low: time interval B %0d, pulse width %0d, %s %0d",
             quiet_low_interval, quiet_low_pulse, "gate-by-partner totalize", quiet_low_total);

    $display("records %0d, jobs %0d, regression samples %0d, re-arms %0d", records_driven,
             jobs_seen, samples_seen, triggers_seen);
    $display("jobs meeting another channel's %0d, longest job latency %0d cycles", meeting_jobs,
             max_job_latency);
    $display("jobs held behind a regression job %0d, arrivals checked for gate order %0d",
             held_jobs, order_arrivals);
    $display("pending bits checked %0d, with only a job waiting for the partner %0d",
             pending_checked, pending_for_partner);
    check(pending_for_partner != 0, "no pending bit for a job waiting for the partner's gate");
    $display("RESULT kt_seq checks=%0d errors=%0d", checks, errors);
    $finish;
  end

endmodule
