// Unit testbench of kt_fin
module tb_kt_fin;
  import kt_pkg::*;
  import kt_fin_tb_pkg::*;

  localparam int unsigned DEPTH = FIN_QUEUE_DEPTH;
  localparam int SOURCES = 3;
  localparam longint BUDGET_WINDOW = 960;
  localparam int BUDGET_CHANNELS = 4;
  // queue entries that ordinary gate and block jobs may hold at the budget
  localparam int ORDINARY_BOUND = 8;
  localparam int unsigned STALL_LIMIT = 6000;
  // words of each source's job image, which the copy into its bank takes in as many cycles
  localparam int WORDS[SOURCES] = '{10, 15, 11};
  // job times with an empty queue, from the specification's arithmetic budget (0: not stated)
  function automatic longint job_time(string name);
    case (name)
      "MODE_RECIP":                return 172;
      "MODE_LSQ":                  return 357;
      "MODE_RATIO":                return 185;
      "MODE_TI":                   return 235;
      "MODE_PULSE":                return 120;
      "MODE_TOTAL":                return 113;
      "statistics":                return 294;
      "statistics, no-data":       return 29;
      "pass-through":              return 27;
      default:                     return 0;
    endcase
  endfunction

  typedef enum int {
    PACE_FULL,
    PACE_RANDOM,
    PACE_SINGLE,
    PACE_BUDGET,
    PACE_TRIPLE,
    PACE_STORM,
    PACE_BURST
  } pace_e;

  logic                  clk;
  logic                  rst_n;
  logic                  job_valid     [SOURCES];
  kt_fin_job_t           job           [SOURCES];
  logic                  taken         [SOURCES];
  logic [FIN_FREE_W-1:0] free;
  logic [FIN_FREE_W-1:0] unreserved;
  logic                  reserved_retire;
  logic                  result_valid;
  kt_result_t            result;
  logic [   BLOCK_W-1:0] result_block;

  kt_fin dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .job_valid_i      (job_valid[SOURCE_SEQ]),
    .job_i            (job[SOURCE_SEQ]),
    .job_taken_o      (taken[SOURCE_SEQ]),
    .lsq_job_valid_i  (job_valid[SOURCE_LSQ]),
    .lsq_job_i        (job[SOURCE_LSQ]),
    .lsq_job_taken_o  (taken[SOURCE_LSQ]),
    .stats_job_valid_i(job_valid[SOURCE_STATS]),
    .stats_job_i      (job[SOURCE_STATS]),
    .stats_job_taken_o(taken[SOURCE_STATS]),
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

  fin_job_gen    generator;
  fin_scoreboard scoreboard;

  kt_fin_job_t pending    [SOURCES][$];
  pace_e       pace;
  int unsigned random_percent;
  longint      cycle;
  int          predicted_free;
  int          predicted_unreserved;
  bit          reserved_order [$];
  int          max_held;
  int          max_unreserved;
  bit          track_held;
  bit          track_latency;
  int          stall_cycles;
  int unsigned jobs_sent;
  int unsigned jobs_lost;
  int unsigned three_at_once;
  int unsigned full_cycles;
  longint      last_result_cycle;
  int          budget_left    [SOURCES];
  // hand-over: words copied of each staged job, and the spacing of arrivals
  int          copy_word      [SOURCES];
  longint      last_arrival   [SOURCES];
  longint      spacing_min    [SOURCES];
  int unsigned spaced_arrivals[SOURCES];

  // driver, monitor and the free-count model in one clocked loop, so that
  // sampling and driving follow a fixed order
  task automatic clock_step();
    int room;
    int sent;
    int unreserved_sent;
    bit retired_reserved;
    bit send;
    bit triple;
    bit expect_taken;

    if (!rst_n) begin
      foreach (job_valid[source]) job_valid[source] <= 1'b0;
      foreach (copy_word[source]) copy_word[source] = 0;
      predicted_free       = DEPTH;
      predicted_unreserved = 0;
      reserved_order.delete();
      scoreboard.flush();
      scoreboard.check(!result_valid && !reserved_retire && free == FIN_FREE_W'(DEPTH)
                       && unreserved == '0, "outputs idle in reset");
    end else begin
      // the cycle that ends here
      scoreboard.check(free == FIN_FREE_W'(predicted_free),
                       $sformatf("free_o %0d, expected %0d", free, predicted_free));
      scoreboard.check(unreserved == FIN_FREE_W'(predicted_unreserved),
                       $sformatf("unreserved_o %0d, expected %0d", unreserved,
                                 predicted_unreserved));
      sent            = 0;
      unreserved_sent = 0;
      foreach (job_valid[source]) begin
        expect_taken = job_valid[source] && copy_word[source] == WORDS[source] - 1;
        scoreboard.check(taken[source] == expect_taken,
                         $sformatf("source %0d: taken %b, expected %b", source, taken[source],
                                   expect_taken));
        if (job_valid[source] && copy_word[source] == 0) begin
          if (cycle - last_arrival[source] < spacing_min[source]) begin
            spacing_min[source] = cycle - last_arrival[source];
          end
          if (cycle - last_arrival[source] == longint'(WORDS[source])) spaced_arrivals[source]++;
          last_arrival[source] = cycle;
        end
      end
      foreach (job_valid[source]) begin
        if (job_valid[source] && copy_word[source] == 0) begin
          sent++;
          reserved_order.push_back(job[source].meta.reserved);
          if (!job[source].meta.reserved) unreserved_sent++;
        end
      end
      foreach (job_valid[source]) begin
        if (job_valid[source]) begin
          copy_word[source] = (copy_word[source] == WORDS[source] - 1) ? 0 : copy_word[source] + 1;
        end
      end
      if (sent == SOURCES) three_at_once++;
      retired_reserved = 1'b0;
      if (result_valid) begin
        scoreboard.compare(result, result_block, cycle, track_latency);
        last_result_cycle = cycle;
        if (reserved_order.size() != 0) retired_reserved = reserved_order.pop_front();
      end
      scoreboard.check(reserved_retire == retired_reserved,
                       $sformatf("reserved_retire_o %b, expected %b", reserved_retire,
                                 retired_reserved));
      if (pace == PACE_STORM) storm_step();
      if (pace == PACE_BURST) burst_step();
      if (track_held && DEPTH - predicted_free > max_held) max_held = DEPTH - predicted_free;
      if (track_held && predicted_unreserved > max_unreserved) max_unreserved = predicted_unreserved;
      if (predicted_free == 0) full_cycles++;
      predicted_free       = predicted_free - sent + int'(result_valid);
      predicted_unreserved = predicted_unreserved + unreserved_sent
                           - int'(result_valid && !retired_reserved);

      if (result_valid || scoreboard.expected.size() == 0) stall_cycles = 0;
      else stall_cycles++;
      if (stall_cycles > STALL_LIMIT) begin
        scoreboard.check(1'b0, "no result for too long");
        finish_test();
      end

      // the next cycle, sources in the order kt_seq, kt_lsq, kt_stats
      room   = predicted_free;
      triple = (room >= SOURCES);
      foreach (pending[source]) triple = triple && (pending[source].size() != 0);
      foreach (copy_word[source]) triple = triple && (copy_word[source] == 0);
      if ((cycle + 1) % BUDGET_WINDOW == 0) begin
        foreach (budget_left[source]) budget_left[source] = BUDGET_CHANNELS;
      end
      for (int source = 0; source < SOURCES; source++) begin
        // a staged job stays until it is taken
        if (copy_word[source] != 0) begin
          job_valid[source] <= 1'b1;
          continue;
        end
        send = (pending[source].size() != 0) && (room > 0);
        unique case (pace)
          PACE_FULL:   ;
          PACE_RANDOM: send = send && ($urandom_range(99, 0) < random_percent);
          PACE_BUDGET: send = send && (budget_left[source] > 0);
          PACE_TRIPLE: send = send && triple;
          PACE_STORM, PACE_BURST: begin
            // Upstream units never wait, so a job due at a full queue is lost.
            if (pending[source].size() != 0 && room == 0) begin
              scoreboard.check(1'b0, $sformatf("job of source %0d due at a full queue", source));
              void'(pending[source].pop_front());
              jobs_lost++;
            end
          end
          default: begin
            send = send && (scoreboard.expected.size() == 0) && (sent == 0) && (room == DEPTH)
                && copy_word[0] == 0 && copy_word[1] == 0 && copy_word[2] == 0;
          end
        endcase
        if (send) begin
          job_valid[source] <= 1'b1;
          job[source]       <= pending[source][0];
          scoreboard.push(pending[source].pop_front(), cycle + 1);
          jobs_sent++;
          room--;
          sent = DEPTH;
          if (budget_left[source] > 0) budget_left[source]--;
        end else begin
          job_valid[source] <= 1'b0;
          job[source]       <= generator.junk();
        end
      end
    end
    cycle++;
  endtask

  // Stop and start storm on one regression channel (design review R3-1)
  // The testbench stands in for the commit room rule of the register bank and
  // for the channel's commits. The other three channels close a regression
  // gate and a statistics block every 960 cycles, the budget's rate.
  localparam int STORM_WINDOWS = 40;
  localparam int OTHER_CHANNELS = 3;
  localparam int RESERVE_LIMIT = 8;
  localparam int RETRY_CYCLES = 8;

  bit          storm_active;
  bit          storm_stop_next;
  longint      storm_start_cycle;
  longint      storm_ready_cycle;
  longint      storm_release_due [$];
  longint      storm_gate_due    [$];
  longint      storm_stats_due   [$];
  longint      storm_gate_release_due [$];
  bit          storm_gate_out;
  int          reservations;
  int          max_reservations;
  int unsigned storm_stops;
  int unsigned storm_starts;
  int unsigned storm_refusals;

  function automatic int take_due(ref longint due[$]);
    int count;
    count = 0;
    for (int index = due.size() - 1; index >= 0; index--) begin
      if (due[index] <= cycle) begin
        due.delete(index);
        count++;
      end
    end
    return count;
  endfunction

  function automatic void storm_step();
    int held_reserved;
    int arrivals;
    int unsigned gate_latency;
    kt_fin_job_t gate_job;
    kt_fin_job_t block_job;
    longint marker;

    // reservations as the register bank holds them in this cycle, then those returned in it
    held_reserved = DEPTH - int'(free) - int'(unreserved);
    scoreboard.check(reservations + int'(unreserved) <= DEPTH,
                     $sformatf("%0d reservations with %0d unreserved entries in use", reservations,
                               unreserved));
    scoreboard.check(held_reserved <= reservations,
                     $sformatf("%0d reserved jobs held with %0d reservations", held_reserved,
                               reservations));
    if (reserved_retire) storm_gate_out = 1'b0;
    if (take_due(storm_gate_release_due) != 0) storm_gate_out = 1'b0;
    reservations = reservations - int'(reserved_retire) - take_due(storm_release_due);
    scoreboard.check(reservations >= 0, "reservations returned that were never made");

    // jobs due from the other channels and the storm channel
    if (storm_active && (cycle - storm_start_cycle) % BUDGET_WINDOW == 0) begin
      for (int ch = 0; ch < OTHER_CHANNELS; ch++) begin
        gate_job = generator.regression_largest();
        gate_job.meta.reserved = 1'b0;
        pending[SOURCE_LSQ].push_back(gate_job);
        block_job = generator.stats_largest_alternating();
        block_job.meta.reserved = 1'b0;
        pending[SOURCE_STATS].push_back(block_job);
      end
    end
    arrivals = take_due(storm_gate_due);
    for (int i = 0; i < arrivals; i++) begin
      gate_job = generator.regression_largest();
      gate_job.meta.reserved = 1'b1;
      pending[SOURCE_LSQ].push_back(gate_job);
    end
    arrivals = take_due(storm_stats_due);
    for (int i = 0; i < arrivals; i++) begin
      block_job = generator.stats_no_data();
      block_job.meta.reserved = 1'b0;
      pending[SOURCE_STATS].push_back(block_job);
    end

    // the next commit of the storm channel, with the room rule of the register bank, which
    // also waits for the gate reservation of the channel's last commit
    if (storm_active && cycle >= storm_ready_cycle) begin
      if (int'(unreserved) + reservations + 2 <= DEPTH && reservations + 2 <= RESERVE_LIMIT
          && !storm_gate_out) begin
        storm_gate_out = 1'b1;
        reservations += 2;
        marker = cycle + longint'($urandom_range(12, 4));
        storm_release_due.push_back(marker + 1);
        if (storm_stop_next) begin
          // a partial regression gate, its job from kt_lsq 9 to 319 cycles after the marker
          gate_latency = ($urandom_range(1, 0) == 1) ? $urandom_range(20, 9) : $urandom_range(319, 9);
          storm_gate_due.push_back(marker + longint'(gate_latency));
          storm_stats_due.push_back(marker + longint'($urandom_range(400, 20)));
          storm_stops++;
        end else begin
          storm_release_due.push_back(marker + 3);
          storm_gate_release_due.push_back(marker + 3);
          storm_starts++;
        end
        storm_stop_next   = !storm_stop_next;
        storm_ready_cycle = marker + 2 + longint'(RETRY_CYCLES);
      end else begin
        storm_refusals++;
        storm_ready_cycle = cycle + longint'(RETRY_CYCLES);
      end
    end
    if (reservations > max_reservations) max_reservations = reservations;
  endfunction

  // Bunched closes on four channels of one paused input
  // Each episode runs one or two full-load windows, then the input pauses for two boundaries and
  // every channel closes the three gates of those boundaries within a few dozen cycles, each
  // gate with a block job. The commits' 8 reserved entries come as pass-through jobs in the same
  // span. The next full-load window starts at the boundary after the burst.
  localparam int BURST_EPISODES = 16;
  localparam int BURST_CLOSES = 3;
  localparam int BURST_RESERVED = 8;
  localparam int BURST_ORDINARY_BOUND = DEPTH - BURST_RESERVED;
  localparam longint BURST_CHECK_DELAY = 900;

  typedef struct {
    longint      due;
    source_e     source;
    kt_fin_job_t job;
  } burst_job_t;

  burst_job_t  burst_due[$];
  longint      burst_check[$];
  int unsigned bursts_seen;
  int unsigned burst_lost_before;
  int          burst_worst_reserved;

  function automatic void burst_schedule(longint due, source_e source, kt_fin_job_t job,
                                         bit reserved = 1'b0);
    burst_job_t entry;
    entry.due    = due;
    entry.source = source;
    entry.job    = job;
    entry.job.meta.reserved = reserved;
    burst_due.push_back(entry);
  endfunction

  function automatic void burst_window(longint start, bit [BUDGET_CHANNELS-1:0] regression);
    for (int ch = 0; ch < BUDGET_CHANNELS; ch++) begin
      if (regression[ch]) burst_schedule(start, SOURCE_LSQ, generator.regression_largest());
      else burst_schedule(start, SOURCE_SEQ, generator.recip_typical());
      burst_schedule(start, SOURCE_STATS, generator.stats_largest_alternating());
    end
  endfunction

  // one episode from a window start, returning the start of the next
  function automatic longint burst_episode(longint start, bit all_regression);
    bit     [BUDGET_CHANNELS-1:0] regression;
    int                           windows;
    longint                       boundary;
    longint                       close_last;
    longint                       close;
    longint                       first_close;
    longint                       latency;

    for (int ch = 0; ch < BUDGET_CHANNELS; ch++) begin
      regression[ch] = all_regression || ($urandom_range(1, 0) == 1);
    end
    windows = $urandom_range(2, 1);
    for (int window = 0; window < windows; window++) begin
      burst_window(start + longint'(window) * BUDGET_WINDOW, regression);
    end

    // The arm of the third boundary closes the last gate, and the two late closes come before it.
    boundary    = start + (longint'(windows) + 2) * BUDGET_WINDOW;
    first_close = boundary + BUDGET_WINDOW;
    for (int ch = 0; ch < BUDGET_CHANNELS; ch++) begin
      close_last = boundary + longint'($urandom_range(40, 8));
      close      = close_last - longint'($urandom_range(48, 8));
      for (int gate = 0; gate < BURST_CLOSES; gate++) begin
        if (gate == BURST_CLOSES - 1) close = close_last;
        else if (gate == 1) close = close + longint'($urandom_range(int'(close_last - close), 4));
        if (close < first_close) first_close = close;
        // kt_lsq at its shortest sum latency, kt_seq within its hand-over delay
        latency = regression[ch] ? longint'($urandom_range(24, 9)) : longint'($urandom_range(12, 5));
        if (regression[ch]) burst_schedule(close + latency, SOURCE_LSQ, generator.regression_largest());
        else burst_schedule(close + latency, SOURCE_SEQ, generator.recip_typical());
        burst_schedule(close + latency, SOURCE_STATS, generator.stats_largest_alternating());
      end
    end
    for (int i = 0; i < BURST_RESERVED; i++) begin
      burst_schedule(first_close + longint'($urandom_range(80, 0)), SOURCE_SEQ, generator.pass(),
                     1'b1);
    end
    burst_check.push_back(boundary + BURST_CHECK_DELAY);
    return boundary + BUDGET_WINDOW;
  endfunction

  function automatic void burst_step();
    burst_job_t later[$];
    int         held_reserved;
    bit         waiting;

    later.delete();
    foreach (burst_due[index]) begin
      if (burst_due[index].due <= cycle) begin
        pending[burst_due[index].source].push_back(burst_due[index].job);
      end else begin
        later.push_back(burst_due[index]);
      end
    end
    burst_due = later;

    // reserved entries held stay within the commits' limit
    held_reserved = (DEPTH - predicted_free) - predicted_unreserved;
    if (held_reserved > burst_worst_reserved) burst_worst_reserved = held_reserved;
    scoreboard.check(held_reserved <= BURST_RESERVED,
                     $sformatf("%0d reserved entries held", held_reserved));

    // a burst counts once all its jobs have reached kt_fin, none lost
    if (burst_check.size() != 0 && burst_check[0] <= cycle) begin
      void'(burst_check.pop_front());
      waiting = 1'b0;
      foreach (pending[source]) waiting = waiting || (pending[source].size() != 0);
      foreach (burst_due[index]) waiting = waiting || (burst_due[index].due <= cycle);
      scoreboard.check(!waiting, "burst handed over within its window");
      if (!waiting && jobs_lost == burst_lost_before) bursts_seen++;
      burst_lost_before = jobs_lost;
    end
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      clock_step();
    end
  end

  function automatic void finish_test();
    $display("jobs sent %0d, results checked %0d, cycles %0d", jobs_sent, scoreboard.results,
             cycle);
    $display("RESULT kt_fin checks=%0d errors=%0d", scoreboard.checks, scoreboard.errors);
    $finish;
  endfunction

  function automatic bit all_sent();
    foreach (pending[source]) begin
      if (pending[source].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain();
    while (!all_sent() || scoreboard.expected.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic run_jobs(pace_e mode, int unsigned percent = 50);
    pace           = mode;
    random_percent = percent;
    drain();
  endtask

  int unsigned random_jobs;

  initial begin
    generator     = new();
    scoreboard    = new();
    pace          = PACE_FULL;
    cycle         = 0;
    max_held      = 0;
    track_held    = 1'b0;
    max_unreserved = 0;
    track_latency = 1'b0;
    stall_cycles  = 0;
    jobs_sent     = 0;
    jobs_lost     = 0;
    three_at_once = 0;
    full_cycles   = 0;
    storm_active  = 1'b0;
    foreach (job_valid[source]) begin
      job_valid[source]   = 1'b0;
      job[source]         = '0;
      budget_left[source] = 0;
      copy_word[source]   = 0;
      last_arrival[source] = -1000;
      spacing_min[source] = 1 << 30;
      spaced_arrivals[source] = 0;
    end
    // a real falling edge, so that flops from a random start state reset at once
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("JOBS=%d", random_jobs)) random_jobs = 900;

    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // isolated jobs: latency with an empty queue
    for (int i = 0; i < 4; i++) begin
      pending[SOURCE_SEQ].push_back(generator.recip_random());
      pending[SOURCE_SEQ].push_back(generator.ratio_random());
      pending[SOURCE_SEQ].push_back(generator.pulse_random());
      pending[SOURCE_SEQ].push_back(generator.total_random());
      pending[SOURCE_SEQ].push_back(generator.pass());
      pending[SOURCE_LSQ].push_back(generator.regression_largest());
      pending[SOURCE_LSQ].push_back(generator.interval_random());
      pending[SOURCE_STATS].push_back(generator.stats_largest_alternating());
      pending[SOURCE_LSQ].push_back(generator.no_data(SOURCE_LSQ));
      pending[SOURCE_STATS].push_back(generator.stats_no_data());
    end
    track_latency = 1'b1;
    run_jobs(PACE_SINGLE);
    track_latency = 1'b0;
    foreach (scoreboard.latency_max[name]) begin
      $display("latency from job to result with an empty queue, %s: %0d cycles", name,
               scoreboard.latency_max[name]);
      scoreboard.check(scoreboard.latency_max[name] == job_time(name),
                       $sformatf("job time of %s", name));
    end

    // constructed cases, loosely paced
    for (int i = 0; i < 16; i++) begin
      pending[SOURCE_SEQ].push_back(generator.tie_value0(1'b0));
      pending[SOURCE_SEQ].push_back(generator.tie_value0(1'b1));
      pending[SOURCE_SEQ].push_back(generator.tie_deviation(1'b0));
      pending[SOURCE_SEQ].push_back(generator.tie_deviation(1'b1));
      for (int which = 0; which < 4; which++) begin
        pending[SOURCE_SEQ].push_back(generator.saturation_edge(which));
      end
      pending[SOURCE_SEQ].push_back(generator.no_data(SOURCE_SEQ));
      pending[SOURCE_SEQ].push_back(generator.ratio_tie(i % 2 == 0));
      pending[SOURCE_SEQ].push_back(generator.total_tie(i % 2 == 0));
      pending[SOURCE_SEQ].push_back(generator.pulse_tie(i % 2 == 0));
      pending[SOURCE_STATS].push_back(generator.stats_root_exact_tie(i % 2 == 0));
      pending[SOURCE_STATS].push_back(generator.stats_no_data());
      begin
        kt_fin_job_t line;
        line = generator.regression_exact_line();
        scoreboard.check(fin_model::expect_result(line).delta_time == '0,
                         "model gives an exact line a zero residual");
        pending[SOURCE_LSQ].push_back(line);
      end
      pending[SOURCE_LSQ].push_back(generator.regression_largest());
      pending[SOURCE_LSQ].push_back(generator.regression_no_events());
      pending[SOURCE_LSQ].push_back(generator.no_data(SOURCE_LSQ));
      for (int which = 0; which < 3; which++) begin
        pending[SOURCE_STATS].push_back(generator.stats_largest(which));
      end
      pending[SOURCE_STATS].push_back(generator.stats_largest_alternating());
      for (int tie = 0; tie < 4; tie++) pending[SOURCE_STATS].push_back(generator.stats_root_tie());
    end
    run_jobs(PACE_RANDOM, 20);
    $display("constructed cases done: %0d results, %0d saturated", scoreboard.results,
             scoreboard.saturations);

    // three jobs in one cycle, whenever three entries are free
    begin
      int unsigned triples_before;
      triples_before = three_at_once;
      for (int i = 0; i < 60; i++) begin
        pending[SOURCE_SEQ].push_back(generator.seq_mixed());
        pending[SOURCE_LSQ].push_back(generator.lsq_mixed());
        pending[SOURCE_STATS].push_back(generator.stats_mixed());
      end
      run_jobs(PACE_TRIPLE);
      scoreboard.check(three_at_once - triples_before == 60, "three jobs arrive together 60 times");
    end

    // each source at its stated spacing from an empty queue: five jobs each, every one in the
    // cycle after the previous one was taken
    for (int i = 0; i < 5; i++) begin
      pending[SOURCE_SEQ].push_back(generator.seq_mixed());
      pending[SOURCE_LSQ].push_back(generator.lsq_mixed());
      pending[SOURCE_STATS].push_back(generator.stats_mixed());
    end
    foreach (spaced_arrivals[source]) begin
      spaced_arrivals[source] = 0;
      spacing_min[source]     = 1 << 30;
      last_arrival[source]    = -1000;
    end
    run_jobs(PACE_FULL);
    foreach (spaced_arrivals[source]) begin
      $display("source %0d: %0d jobs at the spacing of %0d cycles, closest %0d", source,
               spaced_arrivals[source], WORDS[source], spacing_min[source]);
      scoreboard.check(spaced_arrivals[source] == 4 && spacing_min[source] == longint'(WORDS[source]),
                       $sformatf("source %0d hands over every %0d cycles", source, WORDS[source]));
    end

    // whole-range mix from all three sources, back to back: the queue fills and stays full
    for (int i = 0; i < random_jobs / 2; i++) begin
      pending[SOURCE_SEQ].push_back(generator.seq_mixed());
      if (i % 2 == 0) pending[SOURCE_LSQ].push_back(generator.lsq_mixed());
      if (i % 3 == 0) pending[SOURCE_STATS].push_back(generator.stats_mixed());
    end
    run_jobs(PACE_FULL);
    $display("back-to-back phase done: %0d cycles with a full queue, %0d cycles with three jobs arriving",
             full_cycles, three_at_once);

    // whole-range mix, random gaps
    for (int i = 0; i < random_jobs / 2; i++) begin
      pending[SOURCE_SEQ].push_back(generator.seq_mixed());
      pending[SOURCE_LSQ].push_back(generator.lsq_mixed());
      pending[SOURCE_STATS].push_back(generator.stats_mixed());
    end
    run_jobs(PACE_RANDOM, 3);

    // full load: a regression job and a block job per channel every 960 cycles, each
    // source's four jobs in consecutive cycles from the start of a window
    begin
      longint first_cycle;
      real    per_window;
      int     windows;
      windows = 24;
      repeat (int'(BUDGET_WINDOW - (cycle % BUDGET_WINDOW))) @(posedge clk);
      track_held  = 1'b1;
      max_held    = 0;
      first_cycle = cycle;
      for (int i = 0; i < windows * BUDGET_CHANNELS; i++) begin
        pending[SOURCE_LSQ].push_back(generator.regression_largest());
        pending[SOURCE_STATS].push_back(generator.stats_largest_alternating());
      end
      run_jobs(PACE_BUDGET);
      track_held = 1'b0;
      per_window = real'(last_result_cycle - first_cycle) / real'(windows);
      $display("full load: %0d windows of 8 jobs in %0d cycles, %.1f cycles per window, worst occupancy %0d",
               windows, last_result_cycle - first_cycle, per_window, max_held);
      scoreboard.check(max_held <= ORDINARY_BOUND,
                       $sformatf("full load holds %0d entries, bound %0d", max_held, ORDINARY_BOUND));
      scoreboard.check(last_result_cycle - first_cycle
                       <= longint'(windows) * BUDGET_WINDOW + BUDGET_WINDOW,
                       "full load keeps up with 8 jobs per 960 cycles");
    end

    // stop and start storm: no job may find the queue full
    begin
      int unsigned full_before;
      repeat (int'(BUDGET_WINDOW - (cycle % BUDGET_WINDOW))) @(posedge clk);
      full_before       = full_cycles;
      reservations      = 0;
      max_reservations  = 0;
      storm_stops       = 0;
      storm_starts      = 0;
      storm_refusals    = 0;
      storm_stop_next   = 1'b1;
      storm_gate_out    = 1'b0;
      storm_start_cycle = cycle + 1;
      storm_ready_cycle = cycle + 1;
      max_held          = 0;
      track_held        = 1'b1;
      storm_active      = 1'b1;
      pace              = PACE_STORM;
      repeat (STORM_WINDOWS * int'(BUDGET_WINDOW)) @(posedge clk);
      storm_active = 1'b0;
      while (storm_gate_due.size() != 0 || storm_stats_due.size() != 0) @(posedge clk);
      drain();
      repeat (20) @(posedge clk);
      track_held = 1'b0;
      $display("storm: %0d stops and %0d starts accepted, %0d refused for room, worst occupancy %0d, most reservations %0d, %0d cycles full",
               storm_stops, storm_starts, storm_refusals, max_held, max_reservations,
               full_cycles - full_before);
      scoreboard.check(reservations == 0, $sformatf("%0d reservations left after the storm",
                                                    reservations));
      scoreboard.check(storm_stops >= STORM_WINDOWS && storm_refusals != 0,
                       "storm stops at least once per window and meets the room rule");
    end

    // bunched closes on top of full-load windows: no job may find the queue full, and the
    // ordinary jobs leave the reservations their 8 entries
    begin
      int unsigned full_before;
      longint      start;
      repeat (int'(BUDGET_WINDOW - (cycle % BUDGET_WINDOW))) @(posedge clk);
      full_before          = full_cycles;
      bursts_seen          = 0;
      burst_lost_before    = jobs_lost;
      burst_worst_reserved = 0;
      max_held             = 0;
      max_unreserved       = 0;
      start                = cycle + 1;
      for (int episode = 0; episode < BURST_EPISODES; episode++) begin
        start = burst_episode(start, episode % 2 == 0);
      end
      track_held = 1'b1;
      pace       = PACE_BURST;
      while (burst_due.size() != 0 || burst_check.size() != 0) @(posedge clk);
      drain();
      track_held = 1'b0;
      $display("bursts: %0d of %0d, worst ordinary occupancy %0d, worst occupancy %0d, most reserved entries %0d, %0d cycles full",
               bursts_seen, BURST_EPISODES, max_unreserved, max_held, burst_worst_reserved,
               full_cycles - full_before);
      scoreboard.check(bursts_seen == BURST_EPISODES,
                       $sformatf("%0d of %0d bursts handed over", bursts_seen, BURST_EPISODES));
      scoreboard.check(max_unreserved <= BURST_ORDINARY_BOUND,
                       $sformatf("bursts hold %0d ordinary entries, bound %0d", max_unreserved,
                                 BURST_ORDINARY_BOUND));
      scoreboard.check(burst_worst_reserved == BURST_RESERVED,
                       "the commits' reserved entries are all held at once");
    end

    // reset in mid-traffic, then jobs in the first cycle after it
    for (int i = 0; i < 40; i++) begin
      pending[SOURCE_SEQ].push_back(generator.seq_mixed());
      pending[SOURCE_LSQ].push_back(generator.lsq_mixed());
      pending[SOURCE_STATS].push_back(generator.stats_mixed());
    end
    pace = PACE_FULL;
    repeat (300) @(posedge clk);
    #3 rst_n = 1'b0;
    foreach (pending[source]) pending[source].delete();
    repeat (2) @(posedge clk);
    #3 rst_n = 1'b1;
    for (int i = 0; i < 16; i++) begin
      pending[SOURCE_SEQ].push_back(generator.seq_mixed());
      pending[SOURCE_LSQ].push_back(generator.lsq_mixed());
      pending[SOURCE_STATS].push_back(generator.stats_mixed());
    end
    run_jobs(PACE_FULL);
    scoreboard.check(free == FIN_FREE_W'(DEPTH), "queue empty at the end");

    finish_test();
  end

endmodule
