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

  // latency from the closing sample's valid to the job's, as the specification states it, for
  // an idle unit with and without an add in the closing sample
  localparam int LATENCY_IDLE_ADD = 28;
  localparam int LATENCY_IDLE_CLOSE = 5;
  localparam int WIDE_W = 192;
  localparam longint REARM_CYCLES = 4;
  localparam longint SLOT_CYCLES = 96;
  localparam longint LATENCY_MAX = 332;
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
  } expected_t;

  logic                        clk;
  logic                        rst_n;
  logic           [NUM_CH-1:0] lsq_valid;
  kt_lsq_sample_t [NUM_CH-1:0] lsq_sample;
  kt_job_t        [NUM_CH-1:0] lsq_meta;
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
  int          jobs_checked;
  int          samples_sent;
  bit          top_gate[NUM_CH];
  bit          track_idle;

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
    return meta;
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
      job_expected.meta = meta;
      job_expected.sums = packed_sums(sums[ch]);
      job_expected.cycle = cycle;
      job_expected.add = sample.add;
      expected[ch].push_back(job_expected);
    end
    if (sample.open) sums[ch] = open_sums();
  endfunction

  // the next sample of a channel's gate
  function automatic kt_lsq_sample_t next_sample(logic [CH_W-1:0] ch);
    kt_lsq_sample_t sample;
    int             choice;
    sample = '0;
    if (top_gate[ch]) begin
      sample.x = '1;
      sample.t = '1;
    end else begin
      sample.x = LSQ_X_W'(random_value(LSQ_X_W));
      sample.t = LSQ_T_W'(random_value(LSQ_T_W));
    end
    if (!gate_open[ch]) begin
      sample.open = 1'b1;
    end else if (gate_left[ch] > 0) begin
      sample.add = 1'b1;
      gate_left[ch]--;
    end else begin
      // boundary, stop, edge change or a close on the last stamp
      choice = $urandom_range(9, 0);
      sample.add = choice < 6 || choice == 9;
      sample.close = 1'b1;
      sample.open = choice < 8;
    end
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
    end
    gate_open[ch] = sample.open || (gate_open[ch] && !sample.close);
    return sample;
  endfunction

  function automatic bit may_send(int ch);
    bit spaced;
    spaced = cycle - last_sent[ch] >= REARM_CYCLES;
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
      job_taken <= 1'b0;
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
      end
      after_take = int'(job_taken);
      if (job_valid) copy_word = (copy_word == TAKE_WORDS - 1) ? 0 : copy_word + 1;
      job_taken <= (copy_word == TAKE_WORDS - 1);

      if (job_valid && copy_word == 1) begin
        ch = int'(job.meta.channel);
        if (expected[ch].size() == 0) begin
          check(1'b0, $sformatf("channel %0d: job without a closing sample", ch));
        end else begin
          head = expected[ch].pop_front();
          latency = int'(cycle - head.cycle);
          check(job.meta == head.meta, $sformatf("channel %0d: job fields", ch));
          check(job.operands == OPERAND_W'(head.sums),
                $sformatf("channel %0d: sums %h, expected %h", ch,
                          job.operands[$bits(kt_lsq_sums_t)-1:0], head.sums));
          check(longint'(latency) <= LATENCY_MAX, $sformatf("latency %0d", latency));
          if (track_idle) begin
            check(latency == (head.add ? LATENCY_IDLE_ADD : LATENCY_IDLE_CLOSE),
                  $sformatf("idle latency %0d, add %0d", latency, head.add));
          end
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          jobs_checked++;
        end
      end

      if (sync_wait > 0) sync_wait--;
      for (int c = 0; c < NUM_CH; c++) begin
        kt_lsq_sample_t sample;
        kt_job_t        meta;
        if (credit[c] < BURST * SLOT) credit[c]++;
        meta = random_meta(CH_W'(c));
        if (may_send(c)) begin
          sample = next_sample(CH_W'(c));
          model_sample(c, sample, meta);
          lsq_valid[c]  <= 1'b1;
          lsq_sample[c] <= sample;
          lsq_meta[c]   <= meta;
          last_sent[c] = cycle;
          credit[c] -= SLOT;
          samples_sent++;
        end else begin
          // idle cycles carry junk that must be ignored
          lsq_valid[c]  <= 1'b0;
          lsq_sample[c] <= kt_lsq_sample_t'($bits(kt_lsq_sample_t)'(random_wide()));
          lsq_meta[c]   <= meta;
        end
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
    jobs_checked = 0;
    samples_sent = 0;
    sync_wait    = 0;
    track_idle   = 1'b0;
    lsq_valid    = '0;
    lsq_sample   = '0;
    lsq_meta     = '0;
    clear_model();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // one channel, one sample at a time: the idle latency
    track_idle = 1'b1;
    run(PACE_SINGLE, 40 * int'(LATENCY_MAX));
    drain();
    track_idle = 1'b0;

    // every channel at one sample per slot
    run(PACE_FULL, 1500 * SLOT);
    drain();

    // bursts of three at the re-arm spacing, then the sustained rate
    run(PACE_BURST, 1500 * SLOT);
    drain();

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
    $display("%0d jobs handed over in the cycle after the previous one was taken", back_to_back);
    check(back_to_back > 0, "a job waits for the staging register");
    check(jobs_checked > 1000, "too few jobs checked");
    checks_o = checks;
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
