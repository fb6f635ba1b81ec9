// Unit testbench of kt_fin under four regression channels on an input that misses pulses
module tb_kt_fin_budget;
  import kt_pkg::*;
  import kt_fin_tb_pkg::*;

  localparam int unsigned DEPTH = FIN_QUEUE_DEPTH;
  localparam int unsigned CHANNELS = NUM_CH;
  localparam int LSQ_WORDS = 15;
  localparam int STATS_WORDS = 11;

  // Four channels at S = 96, G = 10 and TIMEOUT = 16 on a 1 MHz input that misses every third
  // pulse. A missed pulse only flags the gate missed, so each channel closes one gate per 960
  // cycles, on its boundary stamp or, flagged no-signal, on the empty record of a timed-out
  // boundary arm. Each gate follows a missed one and is flagged gap, so it closes its block.
  localparam longint GATE_CYCLES = 960;
  localparam longint RUN_CYCLES = 40 * GATE_CYCLES;
  localparam int unsigned STALL_LIMIT = 6000;

  // The boundary record comes up to 16 cycles after the tick when the arm catches its edge and 17
  // when it times out, and up to 24 more when the arm waits behind the channel's previous
  // response. kt_lsq hands a close over 9 cycles after its record at the earliest, and kt_stats
  // the job of a block closed early 3 cycles after the result that closed it.
  localparam longint TIMEOUT_CYCLES = 16;
  localparam int unsigned DEFERRAL = 24;
  localparam longint LSQ_LATENCY_MIN = 9;
  localparam int unsigned LSQ_LATENCY_SPREAD = 24;
  localparam longint STATS_LATENCY = 3;

  logic                  clk;
  logic                  rst_n;
  logic                  lsq_valid;
  kt_fin_job_t           lsq_job;
  logic                  lsq_taken;
  logic                  stats_valid;
  kt_fin_job_t           stats_job;
  logic                  stats_taken;
  logic                  seq_taken;
  logic [FIN_FREE_W-1:0] free;
  logic [FIN_FREE_W-1:0] unreserved;
  logic                  reserved_retire;
  logic                  result_valid;
  kt_result_t            result;
  logic [   BLOCK_W-1:0] result_block;

  kt_fin dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .job_valid_i      (1'b0),
    .job_i            ('0),
    .job_taken_o      (seq_taken),
    .lsq_job_valid_i  (lsq_valid),
    .lsq_job_i        (lsq_job),
    .lsq_job_taken_o  (lsq_taken),
    .stats_job_valid_i(stats_valid),
    .stats_job_i      (stats_job),
    .stats_job_taken_o(stats_taken),
    .free_o           (free),
    .unreserved_o     (unreserved),
    .reserved_retire_o(reserved_retire),
    .result_valid_o   (result_valid),
    .result_o         (result),
    .result_block_o   (result_block)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // a job with the cycle from which its source may hand it over
  typedef struct {
    kt_fin_job_t job;
    longint      due;
  } timed_job_t;

  fin_job_gen    generator;
  fin_scoreboard scoreboard;
  timed_job_t    lsq_due        [$];
  timed_job_t    stats_due      [$];
  longint        next_boundary  [CHANNELS];
  longint        cycle;
  int            held;
  int            max_held;
  int            lsq_word;
  int            stats_word;
  int unsigned   full_arrivals;
  int unsigned   stall_cycles;
  int unsigned   lsq_jobs;
  int unsigned   stats_jobs;
  int unsigned   timed_out_boundaries;
  int            incoming;

  function automatic void finish_test();
    $display("missed pulses: %0d regression jobs, %0d of them closed by a timed-out boundary",
             lsq_jobs, timed_out_boundaries);
    $display("statistics jobs %0d, results %0d", stats_jobs, scoreboard.results);
    $display("worst occupancy %0d of %0d entries, %0d jobs due at a full queue", max_held, DEPTH,
             full_arrivals);
    $display("RESULT tb_kt_fin_budget checks=%0d errors=%0d", scoreboard.checks,
             scoreboard.errors);
    $finish;
  endfunction

  // the flagged regression gate that a channel closes at its boundary
  function automatic void close_gate(logic [CH_W-1:0] channel);
    timed_job_t next;
    longint     record;
    bit         timed_out;
    timed_out = $urandom_range(0, 2) == 0;
    record = next_boundary[channel] + longint'($urandom_range(0, DEFERRAL))
        + (timed_out ? TIMEOUT_CYCLES + 1 : longint'($urandom_range(0, 32'(TIMEOUT_CYCLES))));
    next.job = generator.regression_random();
    next.job.meta.channel         = channel;
    next.job.meta.reserved        = 1'b0;
    next.job.meta.flags.no_data   = 1'b0;
    next.job.meta.flags.missed    = 1'b1;
    next.job.meta.flags.gap       = 1'b1;
    next.job.meta.flags.no_signal = timed_out;
    next.due = record + LSQ_LATENCY_MIN + longint'($urandom_range(0, LSQ_LATENCY_SPREAD));
    if (timed_out) timed_out_boundaries++;
    lsq_due.push_back(next);
    lsq_jobs++;
    next_boundary[channel] += GATE_CYCLES;
  endfunction

  // the block that a channel's flagged result closes early
  function automatic void close_block(logic [CH_W-1:0] channel);
    timed_job_t next;
    next.job = generator.stats_random();
    next.job.meta.channel       = channel;
    next.job.meta.reserved      = 1'b0;
    next.job.meta.flags.partial = 1'b1;
    next.due = cycle + STATS_LATENCY;
    stats_due.push_back(next);
    stats_jobs++;
  endfunction

  // One source's staging register, for the next cycle. It never waits for room in the queue,
  // only for its previous job's copy. Jobs presented in the same cycle count against the room.
  function automatic bit hand_over(ref timed_job_t due[$], input int word,
                                   output kt_fin_job_t job);
    job = generator.junk();
    if (word != 0) return 1'b1;
    if (due.size() == 0 || due[0].due > cycle) return 1'b0;
    job = due[0].job;
    void'(due.pop_front());
    if (held + incoming >= DEPTH) begin
      full_arrivals++;
      scoreboard.check(1'b0, $sformatf("job due at a full queue in cycle %0d", cycle));
      return 1'b0;
    end
    scoreboard.push(job, cycle + 1);
    incoming++;
    return 1'b1;
  endfunction

  // one clock: results and the hand-overs of the cycle that ends, then the next cycle's jobs
  task automatic clock_step();
    kt_fin_job_t job;
    bit          valid;
    if (!rst_n) begin
      lsq_valid   <= 1'b0;
      stats_valid <= 1'b0;
      lsq_word = 0;
      stats_word = 0;
    end else begin
      scoreboard.check(free == FIN_FREE_W'(DEPTH - held) && unreserved == FIN_FREE_W'(held)
                       && !reserved_retire, "free and unreserved entries");
      scoreboard.check(!seq_taken, "kt_seq's job taken without a job");
      scoreboard.check(lsq_taken == (lsq_valid && lsq_word == LSQ_WORDS - 1),
                       "kt_lsq's job taken with its last word");
      scoreboard.check(stats_taken == (stats_valid && stats_word == STATS_WORDS - 1),
                       "kt_stats' job taken with its last word");
      if (lsq_valid && lsq_word == 0) held++;
      if (stats_valid && stats_word == 0) held++;
      if (lsq_valid) lsq_word = (lsq_word == LSQ_WORDS - 1) ? 0 : lsq_word + 1;
      if (stats_valid) stats_word = (stats_word == STATS_WORDS - 1) ? 0 : stats_word + 1;
      if (result_valid) begin
        scoreboard.compare(result, result_block, cycle, 1'b0);
        held--;
        if (result.header.kind == RESULT_GATE) close_block(result.header.channel);
      end
      if (held > max_held) max_held = held;
      stall_cycles = (result_valid || scoreboard.expected.size() == 0) ? 0 : stall_cycles + 1;
      if (stall_cycles > STALL_LIMIT) begin
        scoreboard.check(1'b0, "no result for too long");
        finish_test();
      end

      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (cycle < RUN_CYCLES && cycle == next_boundary[channel]) close_gate(CH_W'(channel));
      end
      lsq_due.sort(item) with (item.due);

      incoming = 0;
      valid = hand_over(lsq_due, lsq_word, job);
      lsq_valid <= valid;
      if (valid && lsq_word == 0) lsq_job <= job;
      valid = hand_over(stats_due, stats_word, job);
      stats_valid <= valid;
      if (valid && stats_word == 0) stats_job <= job;
    end
    cycle++;
  endtask

  initial begin
    generator     = new();
    scoreboard    = new();
    cycle         = 0;
    held          = 0;
    max_held      = 0;
    lsq_word      = 0;
    stats_word    = 0;
    full_arrivals = 0;
    stall_cycles  = 0;
    lsq_jobs      = 0;
    stats_jobs    = 0;
    timed_out_boundaries = 0;
    lsq_valid     = 1'b0;
    lsq_job       = '0;
    stats_valid   = 1'b0;
    stats_job     = '0;

    // The four schedules start within a few cycles of each other, so that their boundaries and
    // blocks bunch as tightly as the hand-over allows.
    for (int channel = 0; channel < CHANNELS; channel++) begin
      next_boundary[channel] = GATE_CYCLES + 20 + longint'($urandom_range(0, 12));
    end

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    while (cycle < RUN_CYCLES || lsq_due.size() != 0 || stats_due.size() != 0
           || scoreboard.expected.size() != 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    scoreboard.check(full_arrivals == 0, "every job found room in the queue");
    scoreboard.check(longint'(lsq_jobs) == CHANNELS * (RUN_CYCLES / GATE_CYCLES - 1)
                     && stats_jobs == lsq_jobs, "one regression job and one block per gate");
    scoreboard.check(max_held <= 8, $sformatf("worst occupancy %0d above 8 ordinary jobs",
                                              max_held));
    finish_test();
  end

  initial begin
    forever begin
      @(posedge clk);
      clock_step();
    end
  end

endmodule
