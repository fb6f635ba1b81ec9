// Unit testbench of kt_stats against an exact model of the block rules and sums
module tb_kt_stats;
  import kt_pkg::*;

  localparam int WIDE_W = 192;
  localparam int QUEUE_DEPTH = 8;
  // engine cycles of a result that enters a block, with margin
  localparam int ENTER_CYCLES = 32;
  // cycles from the valid of the result that closes a block to the job's valid, with the
  // queue empty, as the specification states them
  localparam int LATENCY_EARLY = 3;
  localparam int LATENCY_FULL = 32;
  // results that kt_fin can retire in a row, and its spacing after them
  localparam int FLOOD_RUN = 6;
  localparam int FLOOD_SPACING = 12;

  typedef struct {
    bit                       open;
    kt_mode_e                 mode;
    logic [EPOCH_W-1:0]       epoch;
    logic [GATE_IDX_W-1:0]    gate;
    logic [TS_W-1:0]          open_ts;
    logic [BLOCK_W-1:0]       block;
    bit                       uncal;
    bit                       clamp;
    bit                       saturated;
    int                       count;
    logic signed [WIDE_W-1:0] sv;
    logic signed [WIDE_W-1:0] svv;
    logic signed [WIDE_W-1:0] sdd;
    logic signed [DEV_W-1:0]  min;
    logic signed [DEV_W-1:0]  max;
    logic signed [DEV_W-1:0]  previous;
  } block_t;

  logic               clk;
  logic               rst_n;
  logic               result_valid;
  kt_result_t         result;
  logic [BLOCK_W-1:0] result_block;
  logic [NUM_CH-1:0]  marker;
  logic               job_valid;
  kt_fin_job_t        job;
  logic [NUM_CH-1:0]  release_out;
  logic               job_taken;

  // The final arithmetic copies a block job in 11 words and takes it with the last one.
  localparam int TAKE_WORDS = 11;
  int          copy_word;
  kt_fin_job_t staged_job;
  // jobs that arrive in the cycle after a take, so they waited for the staging register
  int          after_take;
  int          back_to_back;

  kt_stats dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .result_valid_i (result_valid),
    .result_i       (result),
    .result_block_i (result_block),
    .marker_i       (marker),
    .job_valid_o    (job_valid),
    .job_o          (job),
    .job_taken_i    (job_taken),
    .release_o      (release_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int          checks;
  int          errors;
  longint      cycle;
  block_t      blocks[NUM_CH];
  kt_fin_job_t expected[$];
  longint      expected_cycle[$];
  bit          track_idle;
  logic [NUM_CH-1:0] marker_before;
  int          jobs_checked;
  int          partial_jobs;
  int          single_jobs;
  int          full_jobs;

  // per-channel stimulus state
  logic [EPOCH_W-1:0]    epoch[NUM_CH];
  logic [GATE_IDX_W-1:0] gate[NUM_CH];
  kt_mode_e              mode[NUM_CH];
  logic [BLOCK_W-1:0]    block_setting[NUM_CH];
  int                    flag_percent;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic signed [DEV_W-1:0] random_value();
    unique case ($urandom_range(9, 0))
      0:       return {1'b1, 63'b0};
      1:       return {1'b0, {63{1'b1}}};
      2:       return DEV_W'($signed($urandom_range(2000, 0)) - 1000);
      3:       return '0;
      default: return random64();
    endcase
  endfunction

  // the model
  // a block of one gate leaves flagged no-data with zero operands
  function automatic void emit(logic [CH_W-1:0] ch, bit partial);
    kt_fin_job_t   j;
    kt_stats_ops_t ops;
    blocks[ch].open = 1'b0;
    j = '0;
    j.meta.kind            = JOB_STATS;
    j.meta.channel         = ch;
    j.meta.mode            = blocks[ch].mode;
    j.meta.epoch           = blocks[ch].epoch;
    j.meta.gate            = blocks[ch].gate;
    j.meta.flags.partial   = partial;
    j.meta.flags.uncal     = blocks[ch].uncal;
    j.meta.flags.clamp     = blocks[ch].clamp;
    j.meta.flags.saturated = blocks[ch].saturated;
    j.meta.samples         = SAMPLES_W'(blocks[ch].count);
    j.meta.open_ts         = blocks[ch].open_ts;
    j.meta.block           = blocks[ch].block;
    ops.k   = BLOCK_W'(blocks[ch].count);
    ops.sv  = STATS_SV_W'(blocks[ch].sv);
    ops.svv = STATS_SVV_W'(blocks[ch].svv);
    ops.sdd = STATS_SDD_W'(blocks[ch].sdd);
    ops.min = blocks[ch].min;
    ops.max = blocks[ch].max;
    if (blocks[ch].count == 1) begin
      j.meta.flags.no_data = 1'b1;
      ops = '0;
    end
    j.operands = OPERAND_W'(ops);
    expected.push_back(j);
    expected_cycle.push_back(cycle);
  endfunction

  function automatic void model_result(kt_result_t r, logic [BLOCK_W-1:0] block);
    logic [CH_W-1:0]         ch;
    logic                    unused_fields;
    bit                      has_stats;
    bit                      clean;
    bit                      enter;
    logic signed [DEV_W-1:0] v;
    logic signed [WIDE_W-1:0] step;
    unused_fields = ^{r.value0, r.value1, r.delta_time, r.samples};
    if (r.header.kind != RESULT_GATE) return;
    ch = r.header.channel;
    has_stats = r.header.mode inside {MODE_RECIP, MODE_LSQ, MODE_RATIO, MODE_TOTAL};
    clean = !(r.header.flags.partial || r.header.flags.no_signal || r.header.flags.no_data
        || r.header.flags.short_gate || r.header.flags.gap || r.header.flags.spacing);
    enter = has_stats && clean;
    v = (r.header.mode == MODE_TOTAL) ? r.delta_count : r.deviation;
    if (blocks[ch].open && (!enter || r.epoch != blocks[ch].epoch)) emit(ch, 1'b1);
    if (!enter) return;
    if (!blocks[ch].open) begin
      blocks[ch].open      = 1'b1;
      blocks[ch].mode      = r.header.mode;
      blocks[ch].epoch     = r.epoch;
      blocks[ch].gate      = r.gate;
      blocks[ch].open_ts   = r.open_ts;
      blocks[ch].block     = block;
      blocks[ch].uncal     = 1'b0;
      blocks[ch].clamp     = 1'b0;
      blocks[ch].saturated = 1'b0;
      blocks[ch].count     = 0;
      blocks[ch].sv        = '0;
      blocks[ch].svv       = '0;
      blocks[ch].sdd       = '0;
      blocks[ch].min       = v;
      blocks[ch].max       = v;
    end else begin
      step = WIDE_W'(v) - WIDE_W'(blocks[ch].previous);
      blocks[ch].sdd += step * step;
    end
    blocks[ch].count++;
    blocks[ch].sv  += WIDE_W'(v);
    blocks[ch].svv += WIDE_W'(v) * WIDE_W'(v);
    if (v < blocks[ch].min) blocks[ch].min = v;
    if (v > blocks[ch].max) blocks[ch].max = v;
    blocks[ch].uncal     |= r.header.flags.uncal;
    blocks[ch].clamp     |= r.header.flags.clamp;
    blocks[ch].saturated |= r.header.flags.saturated;
    blocks[ch].previous  = v;
    if (blocks[ch].count == int'(blocks[ch].block)) emit(ch, 1'b0);
  endfunction

  // a gate result of channel ch, junk in the fields kt_stats does not read
  function automatic kt_result_t make_result(logic [CH_W-1:0] ch, logic signed [DEV_W-1:0] v);
    kt_result_t r;
    for (int i = 0; i < $bits(kt_result_t); i += 32) r[i+:32] = $urandom();
    r.header.kind = ($urandom_range(19, 0) == 0) ? RESULT_STATS : RESULT_GATE;
    r.header.channel = ch;
    r.header.mode = mode[ch];
    r.header.flags = '0;
    if ($urandom_range(99, 0) < flag_percent) begin
      r.header.flags = kt_result_flags_t'(16'(1) << $urandom_range(9, 0));
    end else if ($urandom_range(3, 0) == 0) begin
      r.header.flags.uncal = 1'($urandom());
      r.header.flags.clamp = 1'($urandom());
      r.header.flags.saturated = 1'($urandom());
    end
    r.epoch = epoch[ch];
    r.gate = gate[ch];
    gate[ch]++;
    r.deviation = v;
    r.delta_count = {16'b0, v[COUNT_W-1:0]};
    return r;
  endfunction

  function automatic void new_epoch(logic [CH_W-1:0] ch);
    epoch[ch] = epoch[ch] + 1 + EPOCH_W'($urandom_range(3, 0));
    gate[ch] = '0;
    unique case ($urandom_range(9, 0))
      0:       mode[ch] = MODE_TI;
      1:       mode[ch] = MODE_PULSE;
      2:       mode[ch] = MODE_TOTAL;
      3:       mode[ch] = MODE_RATIO;
      4:       mode[ch] = MODE_LSQ;
      default: mode[ch] = MODE_RECIP;
    endcase
    block_setting[ch] = BLOCK_W'($urandom_range(9, BLOCK_MIN));
  endfunction

  // outputs of the cycle that ends
  task automatic monitor();
    if (!rst_n) begin
      check(!job_valid && release_out == '0, "outputs idle in reset");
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

      check(release_out == marker_before, $sformatf("release %b after marker %b", release_out,
                                                    marker_before));
      if (job_valid && copy_word == 1) begin
        if (expected.size() == 0) begin
          check(1'b0, "job without a closed block");
        end else begin
          kt_fin_job_t head;
          int          latency;
          head = expected.pop_front();
          latency = int'(cycle - expected_cycle.pop_front());
          if (track_idle) begin
            check(latency == (head.meta.flags.partial ? LATENCY_EARLY : LATENCY_FULL),
                  $sformatf("latency %0d of a job with flags %b", latency, head.meta.flags));
          end
          check(job.meta == head.meta, $sformatf("job fields %p, expected %p", job.meta,
                                                  head.meta));
          check(job.operands == head.operands,
                $sformatf("channel %0d operands %h, expected %h", head.meta.channel,
                          job.operands, head.operands));
          jobs_checked++;
          if (head.meta.flags.no_data) single_jobs++;
          else if (head.meta.flags.partial) partial_jobs++;
          else full_jobs++;
        end
      end
    end
    marker_before = rst_n ? marker : '0;
    cycle++;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      monitor();
    end
  end

  task automatic send(logic [CH_W-1:0] ch, logic signed [DEV_W-1:0] v);
    kt_result_t r;
    r = make_result(ch, v);
    // drive after the monitor has counted this edge
    @(posedge clk);
    #1;
    result_valid <= 1'b1;
    result       <= r;
    result_block <= block_setting[ch];
    marker       <= NUM_CH'($urandom_range(15, 0)) & NUM_CH'({4{$urandom_range(3, 0) == 0}});
    model_result(r, block_setting[ch]);
    @(posedge clk);
    #1;
    result_valid <= 1'b0;
    result       <= kt_result_t'({$urandom(), $urandom()});
    marker       <= '0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      result_valid <= 1'b0;
      marker       <= NUM_CH'($urandom_range(15, 0)) & NUM_CH'({4{$urandom_range(7, 0) == 0}});
    end
  endtask

  // results of random channels; a burst fills at most the queue, then the engine catches up
  task automatic traffic(int results, int burst);
    int in_burst;
    in_burst = 0;
    for (int i = 0; i < results; i++) begin
      logic [CH_W-1:0] ch;
      ch = CH_W'($urandom_range(NUM_CH - 1, 0));
      if ($urandom_range(99, 0) < 3) new_epoch(ch);
      send(ch, random_value());
      in_burst++;
      if (in_burst >= burst) begin
        idle(ENTER_CYCLES * (burst + 1));
        in_burst = 0;
      end
    end
    idle(ENTER_CYCLES * (QUEUE_DEPTH + 2));
  endtask

  // Flagged results as fast as kt_fin can retire them: six in consecutive cycles, then one per
  // 12 cycles. Each closes or skips a block in one engine cycle, or waits for the staging
  // register.
  task automatic flood(int results);
    for (int i = 0; i < results; i++) begin
      logic [CH_W-1:0] ch;
      kt_result_t      r;
      if (i >= FLOOD_RUN) idle(FLOOD_SPACING - 1);
      ch = CH_W'($urandom_range(NUM_CH - 1, 0));
      r = make_result(ch, random_value());
      r.header.kind = RESULT_GATE;
      r.header.flags.gap = 1'b1;
      @(posedge clk);
      #1;
      result_valid <= 1'b1;
      result       <= r;
      result_block <= block_setting[ch];
      model_result(r, block_setting[ch]);
    end
    idle(ENTER_CYCLES);
  endtask

  // one block of BLOCK_MAX gates whose sums reach the top of their widths
  task automatic long_block(logic [CH_W-1:0] ch, bit alternate);
    new_epoch(ch);
    mode[ch] = MODE_RECIP;
    block_setting[ch] = BLOCK_W'(BLOCK_MAX);
    flag_percent = 0;
    for (int i = 0; i < BLOCK_MAX; i++) begin
      logic signed [DEV_W-1:0] v;
      v = (alternate && i % 2 == 1) ? {1'b0, {63{1'b1}}} : {1'b1, 63'b0};
      send(ch, v);
      idle(ENTER_CYCLES - 2);
    end
    idle(ENTER_CYCLES * 2);
  endtask

  initial begin
    checks = 0;
    errors = 0;
    cycle = 0;
    jobs_checked = 0;
    partial_jobs = 0;
    single_jobs = 0;
    full_jobs = 0;
    track_idle = 1'b0;
    flag_percent = 5;
    result_valid = 1'b0;
    result = '0;
    result_block = '0;
    marker = '0;
    marker_before = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      blocks[c].open = 1'b0;
      epoch[c] = EPOCH_W'($urandom());
      gate[c] = '0;
      new_epoch(CH_W'(c));
    end
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // clean gates, few flags, then many; the first results find the engine idle
    track_idle = 1'b1;
    traffic(3000, 1);
    track_idle = 1'b0;
    traffic(3000, QUEUE_DEPTH);
    flag_percent = 30;
    traffic(3000, 4);

    // blocks of clean gates cut by floods of flagged results
    flag_percent = 0;
    for (int i = 0; i < 20; i++) begin
      traffic(40, 2);
      flood($urandom_range(64, 16));
    end

    // resets with results queued
    for (int i = 0; i < 10; i++) begin
      flag_percent = 5;
      traffic($urandom_range(60, 1), QUEUE_DEPTH);
      fork
        send(CH_W'($urandom_range(NUM_CH - 1, 0)), random_value());
      join
      #3 rst_n = 1'b0;
      expected.delete();
      expected_cycle.delete();
      for (int c = 0; c < NUM_CH; c++) blocks[c].open = 1'b0;
      repeat (2) @(posedge clk);
      #2 rst_n = 1'b1;
    end
    traffic(500, 2);

    // the largest block, once at the most negative value, once alternating between extremes
    long_block(1, 1'b0);
    long_block(2, 1'b1);

    check(expected.size() == 0, $sformatf("%0d jobs never left", expected.size()));
    check(full_jobs > 100 && partial_jobs > 100 && single_jobs > 20, "too few blocks of a kind");
    $display("jobs checked %0d: %0d full, %0d partial, %0d of one gate; %0d cycles",
             jobs_checked, full_jobs, partial_jobs, single_jobs, cycle);
    $display("%0d jobs handed over in the cycle after the previous one was taken", back_to_back);
    check(back_to_back > 0, "a job waits for the staging register");
    $display("RESULT kt_stats checks=%0d errors=%0d", checks, errors);
    $finish;
  end

endmodule
