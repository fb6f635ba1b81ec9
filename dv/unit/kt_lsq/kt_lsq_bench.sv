// One kt_lsq with its stimulus and an exact model of the sums

module kt_lsq_bench
  import kt_pkg::*;
#(
  parameter string        NAME = "default",
  parameter kt_lsq_sums_t OPEN_SUMS = kt_lsq_sums_t'(LSQ_N_W'(1)),
  // gates of TOP_ADDS samples at the largest x and t, next to the random ones
  parameter int unsigned  TOP_ADDS = 0
) (
  output bit done_o,
  output int checks_o,
  output int errors_o
);

  // cycles from the closing sample's valid to the first cycle of the job's valid, on an idle
  // unit with and without an add in the closing sample
  localparam int LATENCY_IDLE_ADD = 27;
  localparam int LATENCY_IDLE_CLOSE = 4;
  localparam int WIDE_W = 192;
  localparam longint REARM_CYCLES = 4;
  localparam longint SLOT_CYCLES = 96;
  localparam longint LATENCY_MAX = 331;
  // a job of a channel whose own hold started at most HOLD_SPACING cycles before its close
  localparam longint LATENCY_MAX_HELD = 759;
  // At most three closes in any shortest gate, and more than one only as a bunch that closes
  // within a few dozen cycles.
  localparam longint CLOSE_SPAN = 960;
  localparam int CLOSES_PER_SPAN = 3;
  localparam longint BUNCH_CYCLES = 48;
  // kt_seq ends a hold within 200 cycles, and a channel meets at most one hold in 4,800 cycles
  localparam int HOLD_MAX = 200;
  localparam longint HOLD_SPACING = 4800;
  // the specification's input bound: 4 + floor(W / 80) samples in any W cycles
  localparam int SLOT = 80;
  localparam int BURST = 4;

  typedef enum int {
    PACE_FULL,
    PACE_BURST,
    PACE_SYNC_BURST,
    PACE_SPARSE,
    PACE_SINGLE,
    PACE_OFF
  } pace_e;

  typedef struct {
    logic [WIDE_W-1:0] n;
    logic [WIDE_W-1:0] sx;
    logic [WIDE_W-1:0] st;
    logic [WIDE_W-1:0] sxx;
    logic [WIDE_W-1:0] sxt;
    logic [WIDE_W-1:0] stt;
  } model_sums_t;

  typedef struct {
    kt_job_t      meta;
    kt_lsq_sums_t sums;
    longint       cycle;
    bit           add;
    // last cycle that drove a hold of this job, or -1
    longint       held_until;
    // a pending kt_seq job of the same or a newer epoch was driven meanwhile
    bit           pending_not_older;
    // its channel met a hold at most HOLD_SPACING cycles before the close
    bit           held_channel;
  } expected_t;

  // a scripted sample: an add, an add that closes and opens, or a stop's close
  typedef struct {
    longint cycle;
    bit     close;
    bit     stop;
    bit     hold;
  } plan_t;

  logic                        clk;
  logic                        rst_n;
  logic           [NUM_CH-1:0] lsq_valid;
  kt_lsq_sample_t [NUM_CH-1:0] lsq_sample;
  kt_job_t        [NUM_CH-1:0] lsq_meta;
  logic           [NUM_CH-1:0] seq_pending;
  logic           [NUM_CH-1:0][EPOCH_W-1:0] seq_pending_epoch;
  logic                        job_valid;
  kt_fin_job_t                 job;
  logic                        job_taken;

  // The final arithmetic copies a job in 15 words and takes it with the last one.
  localparam int TAKE_WORDS = 15;
  int          copy_word;
  kt_fin_job_t staged_job;
  // jobs that arrive in the cycle after a take, so they waited for the staging register
  int          after_take;
  int          back_to_back;

  kt_lsq #(
    .OPEN_SUMS (OPEN_SUMS)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .lsq_valid_i  (lsq_valid),
    .lsq_sample_i (lsq_sample),
    .lsq_meta_i   (lsq_meta),
    .seq_pending_i       (seq_pending),
    .seq_pending_epoch_i (seq_pending_epoch),
    .job_valid_o  (job_valid),
    .job_o        (job),
    .job_taken_i  (job_taken)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int          checks;
  int          errors;
  longint      cycle;
  pace_e       pace;
  model_sums_t sums[NUM_CH];
  bit          gate_open[NUM_CH];
  int          gate_left[NUM_CH];
  longint      last_sent[NUM_CH];
  int          credit[NUM_CH];
  int          phase_offset[NUM_CH];
  int          sync_wait;
  expected_t   expected[NUM_CH][$];
  int          latency_min;
  int          latency_max;
  int          latency_max_held;
  int          jobs_checked;
  int          samples_sent;
  bit          top_gate[NUM_CH];
  bit          track_idle;

  // gate spacing, stops and epochs of each channel
  longint             close_times[NUM_CH][$];
  bit                 bunch[NUM_CH];
  bit                 stop_next[NUM_CH];
  bit                 stopped[NUM_CH];
  logic [EPOCH_W-1:0] epoch[NUM_CH];
  int                 stop_percent;

  // kt_seq's pending jobs as the bench plays them
  bit                 holds_on;
  int                 hold_percent;
  int                 hold_left[NUM_CH];
  longint             hold_start[NUM_CH];
  bit                 hold_driven[NUM_CH];
  logic [EPOCH_W-1:0] hold_epoch[NUM_CH];
  logic [NUM_CH-1:0]  pending_seen[2];
  logic [EPOCH_W-1:0] pending_epoch_seen[2][NUM_CH];

  // scripted samples of each channel, which override the pace while there are any
  plan_t              plan[NUM_CH][$];
  longint             arrivals[NUM_CH][$];

  // cases, each counted and required
  int                 two_closes_pending;
  int                 stops_after_boundary;
  int                 holds_started;
  int                 held_jobs_delayed;
  int                 released_by_epoch;
  int                 pending_not_older;
  int                 hold_cases;
  int                 bunch_cases;
  int                 fill_max;
  int                 fill_now[NUM_CH];
  int                 slots_max;
  int                 slots_now[NUM_CH];

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s: %s", NAME, what);
    end
  endfunction

  function automatic logic [WIDE_W-1:0] random_wide();
    logic [WIDE_W-1:0] value;
    for (int i = 0; i < WIDE_W / 32; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  function automatic kt_job_t random_meta(logic [CH_W-1:0] ch);
    kt_job_t meta;
    for (int i = 0; i < $bits(kt_job_t); i++) meta[i] = 1'($urandom());
    meta.kind = ($urandom_range(3, 0) == 0) ? JOB_PASS : JOB_LSQ;
    meta.channel = ch;
    meta.mode = MODE_LSQ;
    meta.epoch = epoch[ch];
    return meta;
  endfunction

  // the rule of the hold: a pending kt_seq job of an older epoch
  function automatic bit holds(logic pending, logic [EPOCH_W-1:0] pending_epoch,
                               logic [EPOCH_W-1:0] job_epoch);
    int signed age;
    age = int'(job_epoch - pending_epoch);
    return pending && age > 0;
  endfunction

  // How far below a close's epoch kt_seq's pending epoch may lie, so that it holds that close
  // and none of the channel's earlier ones, as a real pending job would.
  function automatic int hold_room(logic [CH_W-1:0] ch, logic [EPOCH_W-1:0] job_epoch);
    int room;
    room = 3;
    for (int i = 0; i + 1 < expected[ch].size(); i++) begin
      int age;
      age = int'(job_epoch - expected[ch][i].meta.epoch);
      if (age < room) room = age;
    end
    return room;
  endfunction

  function automatic bit close_allowed(logic [CH_W-1:0] ch);
    while (close_times[ch].size() != 0 && cycle - close_times[ch][0] >= CLOSE_SPAN) begin
      void'(close_times[ch].pop_front());
    end
    if (close_times[ch].size() == 0) return 1'b1;
    return bunch[ch] && close_times[ch].size() < CLOSES_PER_SPAN
        && cycle - close_times[ch][0] <= BUNCH_CYCLES;
  endfunction

  // The first close of a span decides whether up to two more follow it as a bunch.
  function automatic void note_close(logic [CH_W-1:0] ch);
    if (close_times[ch].size() == 0) bunch[ch] = $urandom_range(2, 0) == 0;
    close_times[ch].push_back(cycle);
  endfunction

  function automatic void restart_spacing(logic [CH_W-1:0] ch);
    close_times[ch].delete();
    close_times[ch].push_back(cycle);
    bunch[ch] = 1'b0;
  endfunction

  // values spread over every limb, with the extremes often
  function automatic logic [WIDE_W-1:0] random_value(int width);
    logic [WIDE_W-1:0] top;
    logic [WIDE_W-1:0] value;
    top = (WIDE_W'(1) << width) - 1;
    unique case ($urandom_range(9, 0))
      0:       value = top;
      1:       value = '0;
      2:       value = WIDE_W'($urandom_range(1000, 0));
      3:       value = top - WIDE_W'($urandom_range(1000, 0));
      4:       value = WIDE_W'(1) << $urandom_range(width - 1, 0);
      default: value = random_wide() & top;
    endcase
    return value;
  endfunction

  function automatic model_sums_t open_sums();
    model_sums_t s;
    s.n   = WIDE_W'(OPEN_SUMS.n);
    s.sx  = WIDE_W'(OPEN_SUMS.sx);
    s.st  = WIDE_W'(OPEN_SUMS.st);
    s.sxx = WIDE_W'(OPEN_SUMS.sxx);
    s.sxt = WIDE_W'(OPEN_SUMS.sxt);
    s.stt = WIDE_W'(OPEN_SUMS.stt);
    return s;
  endfunction

  function automatic bit fits(model_sums_t s);
    return (s.n >> LSQ_N_W) == 0 && (s.sx >> LSQ_SX_W) == 0 && (s.st >> LSQ_ST_W) == 0
        && (s.sxx >> LSQ_SXX_W) == 0 && (s.sxt >> LSQ_SXT_W) == 0 && (s.stt >> LSQ_STT_W) == 0;
  endfunction

  function automatic kt_lsq_sums_t packed_sums(model_sums_t s);
    kt_lsq_sums_t p;
    p.n   = LSQ_N_W'(s.n);
    p.sx  = LSQ_SX_W'(s.sx);
    p.st  = LSQ_ST_W'(s.st);
    p.sxx = LSQ_SXX_W'(s.sxx);
    p.sxt = LSQ_SXT_W'(s.sxt);
    p.stt = LSQ_STT_W'(s.stt);
    return p;
  endfunction

  // the model: add, then close, then open
  function automatic void model_sample(int ch, kt_lsq_sample_t sample, kt_job_t meta);
    logic [WIDE_W-1:0] x;
    logic [WIDE_W-1:0] t;
    expected_t         job_expected;
    x = WIDE_W'(sample.x);
    t = WIDE_W'(sample.t);
    if (sample.add) begin
      sums[ch].n   += 1;
      sums[ch].sx  += x;
      sums[ch].st  += t;
      sums[ch].sxx += x * x;
      sums[ch].sxt += x * t;
      sums[ch].stt += t * t;
      check(fits(sums[ch]), $sformatf("channel %0d: the stimulus left the sum widths", ch));
    end
    if (sample.close) begin
      if (expected[ch].size() != 0) two_closes_pending++;
      job_expected.meta = meta;
      job_expected.sums = packed_sums(sums[ch]);
      job_expected.cycle = cycle;
      job_expected.add = sample.add;
      job_expected.held_until = -1;
      job_expected.pending_not_older = 1'b0;
      job_expected.held_channel = cycle - hold_start[ch] <= HOLD_SPACING;
      expected[ch].push_back(job_expected);
    end
    if (sample.open) sums[ch] = open_sums();
  endfunction

  // the next sample of a channel's gate
  function automatic kt_lsq_sample_t next_sample(logic [CH_W-1:0] ch);
    kt_lsq_sample_t sample;
    int             choice;
    plan_t          entry;
    sample = '0;
    if (top_gate[ch]) begin
      sample.x = '1;
      sample.t = '1;
    end else begin
      sample.x = LSQ_X_W'(random_value(LSQ_X_W));
      sample.t = LSQ_T_W'(random_value(LSQ_T_W));
    end
    if (plan[ch].size() != 0) begin
      entry = plan[ch].pop_front();
      if (entry.stop) begin
        sample.close = 1'b1;
        stopped[ch]  = 1'b1;
      end else if (!gate_open[ch]) begin
        sample.open = 1'b1;
      end else begin
        sample.add   = 1'b1;
        sample.close = entry.close;
        sample.open  = entry.close;
      end
      if (sample.close && !stopped[ch]) note_close(ch);
      if (sample.open) gate_left[ch] = 0;
      gate_open[ch] = sample.open || (gate_open[ch] && !sample.close);
      return sample;
    end
    if (stop_next[ch]) begin
      // a stop token right behind a boundary
      sample.close = 1'b1;
      stop_next[ch] = 1'b0;
      stopped[ch] = 1'b1;
      stops_after_boundary++;
    end else if (!gate_open[ch]) begin
      sample.open = 1'b1;
      if (stopped[ch]) restart_spacing(ch);
      stopped[ch] = 1'b0;
    end else if (gate_left[ch] > 0 || !close_allowed(ch)) begin
      sample.add = 1'b1;
      if (gate_left[ch] > 0) gate_left[ch]--;
    end else begin
      // boundary, stop, edge change or a close on the last stamp
      choice = $urandom_range(9, 0);
      sample.add = choice < 6 || choice == 9;
      sample.close = 1'b1;
      sample.open = choice < 8;
      if (sample.open && pace != PACE_SINGLE && $urandom_range(99, 0) < stop_percent) begin
        stop_next[ch] = 1'b1;
      end
    end
    if (sample.close && !stopped[ch]) note_close(ch);
    if (sample.open) begin
      // With the top open sums every gate must add the largest values, or stay short of the
      // top, so the sums keep their widths.
      top_gate[ch] = TOP_ADDS != 0;
      unique case ($urandom_range(7, 0))
        0:       gate_left[ch] = 0;
        1:       gate_left[ch] = $urandom_range(120, 20);
        default: gate_left[ch] = $urandom_range(12, 1);
      endcase
      if (top_gate[ch]) begin
        gate_left[ch] = ($urandom_range(3, 0) == 0) ? $urandom_range(TOP_ADDS - 1, 0)
            : TOP_ADDS - 1;
      end
      // one sample at a time comes too slowly for long gates
      if (pace == PACE_SINGLE) gate_left[ch] = $urandom_range(2, 0);
      // the next close of a bunch comes with the next sample
      if (bunch[ch] && close_times[ch].size() != 0 && close_times[ch].size() < CLOSES_PER_SPAN)
      begin
        gate_left[ch] = 0;
      end
    end
    gate_open[ch] = sample.open || (gate_open[ch] && !sample.close);
    return sample;
  endfunction

  // A switch at a boundary starts the next gate in a new epoch.
  function automatic void next_epoch(logic [CH_W-1:0] ch, logic close, logic open);
    if (close && open && $urandom_range(3, 0) == 0) epoch[ch]++;
  endfunction

  function automatic bit may_send(int ch);
    bit spaced;
    if (plan[ch].size() != 0) return cycle == plan[ch][0].cycle;
    spaced = cycle - last_sent[ch] >= REARM_CYCLES;
    // a stop follows its boundary in the next cycle when the input bound allows it
    if (stop_next[ch]) return pace != PACE_OFF && credit[ch] >= SLOT;
    // a stopped channel starts again once its jobs have left
    if (stopped[ch] && expected[ch].size() != 0) return 1'b0;
    // a gate at the top of the widths waits for its boundary rather than add
    if (top_gate[ch] && gate_open[ch] && gate_left[ch] == 0 && !close_allowed(CH_W'(ch))) begin
      return 1'b0;
    end
    unique case (pace)
      PACE_FULL:       return (cycle + longint'(phase_offset[ch])) % SLOT_CYCLES == 0;
      PACE_BURST:      return spaced && credit[ch] >= SLOT && $urandom_range(3, 0) != 0;
      PACE_SYNC_BURST: return spaced && credit[ch] >= SLOT && sync_wait == 0;
      PACE_SPARSE:     return spaced && $urandom_range(999, 0) < 3;
      PACE_SINGLE:     return ch == 0 && spaced && expected[0].size() == 0 && !job_valid
                           && cycle - last_sent[ch] > LATENCY_MAX;
      default:         return 1'b0;
    endcase
  endfunction

  // one clock: check the job that leaves, then drive the next samples
  task automatic clock_step();
    int        ch;
    expected_t head;
    int        latency;

    if (!rst_n) begin
      check(!job_valid, "job_valid in reset");
      lsq_valid <= '0;
      seq_pending <= '0;
      job_taken <= 1'b0;
      pending_seen[0] = '0;
      pending_seen[1] = '0;
      copy_word = 0;
      after_take = 0;
    end else begin
      // staging register: held until taken
      if (job_valid && copy_word != 0) begin
        check(job == staged_job, "staged job changed before it was taken");
      end else if (!job_valid && copy_word != 0) begin
        check(1'b0, "job_valid dropped before the job was taken");
      end
      if (job_valid && copy_word == 0) begin
        staged_job = job;
        if (after_take != 0) back_to_back++;
        // loaded at the last edge, from the inputs driven two steps ago
        ch = int'(job.meta.channel);
        check(!holds(pending_seen[1][ch], pending_epoch_seen[1][ch], job.meta.epoch),
              $sformatf("channel %0d: job of epoch %h staged behind a pending epoch %h", ch,
                        job.meta.epoch, pending_epoch_seen[1][ch]));
      end
      after_take = int'(job_taken);
      if (job_valid) copy_word = (copy_word == TAKE_WORDS - 1) ? 0 : copy_word + 1;
      job_taken <= (copy_word == TAKE_WORDS - 1);

      if (job_valid && copy_word == 1) begin
        ch = int'(job.meta.channel);
        if (expected[ch].size() == 0) begin
          check(1'b0, $sformatf("channel %0d: job without a closing sample", ch));
        end else begin
          // This edge is the first to see the job's valid, so the valid rose one cycle before.
          head = expected[ch].pop_front();
          latency = int'(cycle - 1 - head.cycle);
          arrivals[ch].push_back(cycle - 1);
          check(job.meta == head.meta, $sformatf("channel %0d: job fields", ch));
          check(job.operands == OPERAND_W'(head.sums),
                $sformatf("channel %0d: sums %h, expected %h", ch,
                          job.operands[$bits(kt_lsq_sums_t)-1:0], head.sums));
          // Only a hold of the job's own channel may take it past the unheld bound.
          check(longint'(latency) <= (head.held_channel ? LATENCY_MAX_HELD : LATENCY_MAX),
                $sformatf("channel %0d: latency %0d, held channel %0d", ch, latency,
                          head.held_channel));
          if (track_idle) begin
            // An idle unit's arbiter takes the close in the first cycle without a hold, so a hold
            // that lasts past the close's own cycle delays the job by every cycle it lasts.
            int idle;
            int delay;
            idle  = head.add ? LATENCY_IDLE_ADD : LATENCY_IDLE_CLOSE;
            delay = head.held_until <= head.cycle ? 0 : int'(head.held_until - head.cycle);
            check(latency == idle + delay,
                  $sformatf("idle latency %0d, add %0d, held until %0d", latency, head.add,
                            head.held_until < 0 ? -1 : int'(head.held_until - head.cycle)));
            if (delay > 0) held_jobs_delayed++;
            else if (head.pending_not_older) pending_not_older++;
          end
          if (latency < latency_min) latency_min = latency;
          if (head.held_channel && latency > latency_max_held) latency_max_held = latency;
          if (!head.held_channel && latency > latency_max) latency_max = latency;
          jobs_checked++;
        end
      end

      if (sync_wait > 0) sync_wait--;
      for (int c = 0; c < NUM_CH; c++) begin
        kt_lsq_sample_t sample;
        kt_job_t        meta;
        bit             scripted_hold;
        int             room;
        if (credit[c] < BURST * SLOT) credit[c]++;
        meta = random_meta(CH_W'(c));
        if (may_send(c)) begin
          scripted_hold = plan[c].size() != 0 && plan[c][0].hold;
          sample = next_sample(CH_W'(c));
          model_sample(c, sample, meta);
          next_epoch(CH_W'(c), sample.close, sample.open);
          lsq_valid[c]  <= 1'b1;
          lsq_sample[c] <= sample;
          lsq_meta[c]   <= meta;
          last_sent[c] = cycle;
          credit[c] -= SLOT;
          samples_sent++;
          // kt_seq still owes an older job of this channel. Apart from the one-sample runs, a
          // channel meets at most one hold in HOLD_SPACING cycles.
          room = hold_room(CH_W'(c), meta.epoch);
          if (sample.close && hold_left[c] == 0 && holds_on && room > 0
              && (scripted_hold || ($urandom_range(99, 0) < hold_percent
                                    && (pace == PACE_SINGLE
                                        || cycle - hold_start[c] > HOLD_SPACING)))) begin
            hold_left[c] = scripted_hold ? HOLD_MAX : $urandom_range(HOLD_MAX, 1);
            hold_epoch[c] = meta.epoch - EPOCH_W'($urandom_range(room, 1));
            hold_start[c] = cycle;
            expected[c][$].held_channel = 1'b1;
            holds_started++;
          end
        end else begin
          // idle cycles carry junk that must be ignored
          lsq_valid[c]  <= 1'b0;
          lsq_sample[c] <= kt_lsq_sample_t'($bits(kt_lsq_sample_t)'(random_wide()));
          lsq_meta[c]   <= meta;
        end
      end

      // pending kt_seq jobs: a hold, or one of the same or a newer epoch that holds nothing
      pending_seen[1] = pending_seen[0];
      pending_epoch_seen[1] = pending_epoch_seen[0];
      for (int c = 0; c < NUM_CH; c++) begin
        logic               pending;
        logic [EPOCH_W-1:0] pending_epoch;
        if (hold_left[c] > 0) begin
          pending = 1'b1;
          pending_epoch = hold_epoch[c];
          hold_left[c]--;
          hold_driven[c] = 1'b1;
        end else begin
          pending = $urandom_range(2, 0) == 0;
          pending_epoch = epoch[c] + EPOCH_W'($urandom_range(2, 0));
          if (hold_driven[c] && pending && expected[c].size() != 0) released_by_epoch++;
          hold_driven[c] = 1'b0;
        end
        seq_pending[c] <= pending;
        seq_pending_epoch[c] <= pending_epoch;
        pending_seen[0][c] = pending;
        pending_epoch_seen[0][c] = pending_epoch;
        for (int i = 0; i < expected[c].size(); i++) begin
          if (holds(pending, pending_epoch, expected[c][i].meta.epoch)) begin
            expected[c][i].held_until = cycle;
          end else if (pending) begin
            expected[c][i].pending_not_older = 1'b1;
          end
        end
      end

      // deepest queue and slot use inside the unit, for the cover checks
      fill_now[0]  = int'(dut.g_queue[0].u_queue.fill_q);
      fill_now[1]  = int'(dut.g_queue[1].u_queue.fill_q);
      fill_now[2]  = int'(dut.g_queue[2].u_queue.fill_q);
      fill_now[3]  = int'(dut.g_queue[3].u_queue.fill_q);
      slots_now[0] = int'(dut.meta_fill_q[0]);
      slots_now[1] = int'(dut.meta_fill_q[1]);
      slots_now[2] = int'(dut.meta_fill_q[2]);
      slots_now[3] = int'(dut.meta_fill_q[3]);
      for (int c = 0; c < NUM_CH; c++) begin
        if (slots_now[c] > slots_max) slots_max = slots_now[c];
        if (fill_now[c] > fill_max) fill_max = fill_now[c];
      end
    end
    cycle++;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      clock_step();
    end
  end

  function automatic void clear_model();
    for (int c = 0; c < NUM_CH; c++) begin
      expected[c].delete();
      gate_open[c] = 1'b0;
      top_gate[c]  = 1'b0;
      credit[c]    = BURST * SLOT;
      last_sent[c] = -LATENCY_MAX - 1;
      restart_spacing(CH_W'(c));
      stop_next[c] = 1'b0;
      stopped[c] = 1'b0;
      hold_left[c] = 0;
      hold_driven[c] = 1'b0;
      hold_start[c] = -HOLD_SPACING - 1;
      plan[c].delete();
      unique case ($urandom_range(2, 0))
        0:       epoch[c] = 32'h7fff_fffe;
        1:       epoch[c] = 32'hffff_fffe;
        default: epoch[c] = $urandom();
      endcase
    end
  endfunction

  task automatic run(pace_e mode, int cycles);
    pace = mode;
    for (int c = 0; c < NUM_CH; c++) phase_offset[c] = $urandom_range(SLOT - 1, 0);
    repeat (cycles) @(posedge clk);
  endtask

  // stop sending and wait for every job still owed
  task automatic drain();
    int waited;
    pace = PACE_OFF;
    while ((plan[0].size() + plan[1].size() + plan[2].size() + plan[3].size()) != 0) begin
      @(posedge clk);
    end
    waited = 0;
    while ((expected[0].size() + expected[1].size() + expected[2].size() + expected[3].size())
           != 0 && longint'(waited) < 4 * LATENCY_MAX) begin
      @(posedge clk);
      waited++;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      check(expected[c].size() == 0,
            $sformatf("channel %0d: %0d jobs never left", c, expected[c].size()));
    end
  endtask

  // Wait until no job is owed and every channel may close again.
  task automatic settle();
    int waited;
    bit quiet;
    pace   = PACE_OFF;
    waited = 0;
    quiet  = 1'b0;
    while (!quiet && waited < 8 * int'(CLOSE_SPAN)) begin
      quiet = 1'b1;
      for (int c = 0; c < NUM_CH; c++) begin
        if (expected[c].size() != 0 || plan[c].size() != 0 || hold_left[c] != 0
            || !close_allowed(CH_W'(c))) begin
          quiet = 1'b0;
        end
      end
      if (!quiet) begin
        @(posedge clk);
        waited++;
      end
    end
    check(quiet, "the unit settled before a scripted case");
  endtask

  function automatic plan_t step(longint at, bit close, bit stop = 1'b0, bit hold = 1'b0);
    plan_t entry;
    entry.cycle = at;
    entry.close = close;
    entry.stop  = stop;
    entry.hold  = hold;
    return entry;
  endfunction

  // Open a gate on every channel, then wait out the first sample.
  task automatic open_all();
    settle();
    for (int c = 0; c < NUM_CH; c++) plan[c].push_back(step(cycle + 2, 1'b0));
    repeat (int'(LATENCY_MAX)) @(posedge clk);
    for (int c = 0; c < NUM_CH; c++) arrivals[c].delete();
  endtask

  // One channel closes three bunched gates whose first close is held for the longest hold, and
  // then sends at the input bound. The other channels close one gate each right after the held
  // close and go on at the input bound, and their jobs must leave while the hold lasts.
  task automatic hold_case(int held);
    longint start;
    bit     others_during;
    bit     held_after;
    open_all();
    start = cycle + 2;
    plan[held].push_back(step(start, 1'b1, 1'b0, 1'b1));
    plan[held].push_back(step(start + 4, 1'b1));
    plan[held].push_back(step(start + 8, 1'b1));
    plan[held].push_back(step(start + 12, 1'b0));
    for (int k = 1; k <= 11; k++) plan[held].push_back(step(start + longint'(SLOT * k), 1'b0));
    for (int offset = 1; offset < NUM_CH; offset++) begin
      plan[(held + offset) % NUM_CH].push_back(step(start + longint'(offset), 1'b1));
    end
    pace = PACE_BURST;
    repeat (12 * SLOT + 2 * int'(LATENCY_MAX)) @(posedge clk);
    drain();

    others_during = 1'b1;
    for (int offset = 1; offset < NUM_CH; offset++) begin
      int other;
      other = (held + offset) % NUM_CH;
      if (arrivals[other].size() == 0 || arrivals[other][0] >= start + longint'(HOLD_MAX)) begin
        others_during = 1'b0;
        check(1'b0, $sformatf("channel %0d: job left %0d cycles after channel %0d's held close",
                              other, arrivals[other].size() == 0 ? -1
                                                                  : arrivals[other][0] - start,
                              held));
      end
    end
    held_after = arrivals[held].size() >= 3 && arrivals[held][0] >= start + longint'(HOLD_MAX);
    check(held_after, $sformatf("channel %0d: %0d jobs, the first %0d cycles after its close",
                                held, arrivals[held].size(), arrivals[held].size() == 0 ? -1
                                                                : arrivals[held][0] - start));
    if (others_during && held_after) hold_cases++;
  endtask

  // Three closes of one channel within one tick and a stop right behind them, so all four wait in
  // the unit at once. Every other case holds the first close for the longest hold as well.
  task automatic bunch_case(int ch, bit hold);
    longint start;
    open_all();
    start = cycle + 2;
    plan[ch].push_back(step(start, 1'b1, 1'b0, hold));
    plan[ch].push_back(step(start + 4, 1'b1));
    plan[ch].push_back(step(start + 8, 1'b1));
    plan[ch].push_back(step(start + 9, 1'b1, 1'b1));
    drain();
    check(arrivals[ch].size() == 4,
          $sformatf("channel %0d: %0d jobs of three bunched closes and a stop", ch,
                    arrivals[ch].size()));
    if (arrivals[ch].size() == 4) bunch_cases++;
  endtask

  // asynchronous reset between clock edges, with traffic in flight
  task automatic reset_now(int cycles);
    #3 rst_n = 1'b0;
    clear_model();
    repeat (cycles) @(posedge clk);
    #2 rst_n = 1'b1;
  endtask

  initial begin
    checks       = 0;
    errors       = 0;
    cycle        = 0;
    done_o       = 1'b0;
    pace         = PACE_OFF;
    latency_min  = 1 << 30;
    latency_max  = 0;
    latency_max_held = 0;
    jobs_checked = 0;
    samples_sent = 0;
    sync_wait    = 0;
    track_idle   = 1'b0;
    lsq_valid    = '0;
    lsq_sample   = '0;
    lsq_meta     = '0;
    seq_pending  = '0;
    seq_pending_epoch = '0;
    pending_seen[0] = '0;
    pending_seen[1] = '0;
    holds_on     = 1'b0;
    hold_percent = 0;
    stop_percent = 0;
    two_closes_pending = 0;
    stops_after_boundary = 0;
    holds_started = 0;
    held_jobs_delayed = 0;
    released_by_epoch = 0;
    pending_not_older = 0;
    hold_cases = 0;
    bunch_cases = 0;
    slots_max = 0;
    fill_max = 0;
    clear_model();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // one channel, one sample at a time: the idle latency, then with holds of every length
    track_idle = 1'b1;
    run(PACE_SINGLE, 40 * int'(LATENCY_MAX));
    drain();
    holds_on = 1'b1;
    hold_percent = 60;
    run(PACE_SINGLE, 200 * int'(LATENCY_MAX));
    drain();
    track_idle = 1'b0;

    // every channel at one sample per slot, then with stops behind boundaries and holds
    holds_on = 1'b0;
    hold_percent = 0;
    run(PACE_FULL, 1500 * SLOT);
    drain();
    stop_percent = 30;
    holds_on = 1'b1;
    hold_percent = 40;
    run(PACE_FULL, 1500 * SLOT);
    drain();

    // bursts of three at the re-arm spacing, then the sustained rate
    run(PACE_BURST, 1500 * SLOT);
    drain();

    // a held channel beside three that go on, and bunched closes with a stop
    if (TOP_ADDS == 0) begin
      hold_percent = 0;
      for (int i = 0; i < 20; i++) hold_case(i % NUM_CH);
      for (int i = 0; i < 12; i++) bunch_case(i % NUM_CH, i % 2 == 1);
      hold_percent = 40;
    end

    // all four channels burst in the same cycle after a pause
    for (int i = 0; i < 100; i++) begin
      pace = PACE_OFF;
      repeat (BURST * SLOT) @(posedge clk);
      sync_wait = 0;
      run(PACE_SYNC_BURST, $urandom_range(8 * SLOT, SLOT));
    end
    drain();

    // resets in mid-gate under full traffic
    for (int i = 0; i < 30; i++) begin
      run(i % 2 == 0 ? PACE_FULL : PACE_BURST, $urandom_range(30 * SLOT, 1));
      reset_now($urandom_range(4, 1));
    end
    run(PACE_BURST, 100 * SLOT);
    drain();

    run(PACE_SPARSE, 100 * SLOT);
    drain();

    $display("%s: %0d samples, %0d jobs checked, latency min %0d max %0d cycles", NAME,
             samples_sent, jobs_checked, latency_min, latency_max);
    $display("%s: latency up to %0d cycles in a channel after its own hold", NAME,
             latency_max_held);
    $display("%0d jobs handed over in the cycle after the previous one was taken", back_to_back);
    $display("%s: %0d closes while another of the channel was owed, %0d stops behind a boundary",
             NAME, two_closes_pending, stops_after_boundary);
    $display("%s: %0d holds, %0d idle jobs delayed by a hold, %0d released by a newer epoch", NAME,
             holds_started, held_jobs_delayed, released_by_epoch);
    $display("%s: %0d idle jobs beside a pending job not older", NAME, pending_not_older);
    $display("%s: %0d held channels beside three that went on, %0d bunches of three and a stop",
             NAME, hold_cases, bunch_cases);
    $display("%s: queue fill up to %0d of 8, job slots up to %0d of 4", NAME, fill_max,
             slots_max);
    check(back_to_back > 0, "a job waits for the staging register");
    check(jobs_checked > 1000, "too few jobs checked");
    check(two_closes_pending >= 20, "two closes of a channel pending at once");
    check(stops_after_boundary >= 20, "stops right behind a boundary close");
    check(holds_started >= 50, "holds");
    check(held_jobs_delayed >= 20, "idle jobs delayed by a hold");
    check(released_by_epoch >= 5, "holds ended by a newer pending epoch");
    check(pending_not_older >= 20, "idle jobs not held by a pending job of a later epoch");
    check(TOP_ADDS != 0 || hold_cases == 20, "held channels beside three that go on");
    check(TOP_ADDS != 0 || bunch_cases == 12, "three bunched closes and a stop");
    check(TOP_ADDS != 0 || slots_max == 4, "every job slot of a channel in use");
    check(TOP_ADDS != 0 || fill_max >= 6, "a queue six deep");
    checks_o = checks;
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
