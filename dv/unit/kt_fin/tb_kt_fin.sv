// Unit testbench of kt_fin
module tb_kt_fin;
  import kt_pkg::*;
  import kt_fin_tb_pkg::*;

  parameter int unsigned OPERAND_W = 128;

  localparam int unsigned DEPTH = FIN_QUEUE_DEPTH;
  localparam longint BUDGET_WINDOW = 960;
  localparam int BUDGET_JOBS = 8;
  localparam int unsigned STALL_LIMIT = 4000;

  typedef enum int {
    PACE_FULL,
    PACE_RANDOM,
    PACE_BURST,
    PACE_SPREAD,
    PACE_SINGLE
  } pace_e;

  logic                  clk;
  logic                  rst_n;
  logic                  job_valid;
  kt_job_t               job;
  logic [FIN_FREE_W-1:0] free;
  logic                  reserved_enq;
  logic                  result_valid;
  kt_result_t            result;

  kt_fin #(
    .OPERAND_W (OPERAND_W)
  ) dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .job_valid_i    (job_valid),
    .job_i          (job),
    .free_o         (free),
    .reserved_enq_o (reserved_enq),
    .result_valid_o (result_valid),
    .result_o       (result)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fin_job_gen    generator;
  fin_scoreboard scoreboard;

  kt_job_t     pending[$];
  pace_e       pace;
  int unsigned random_percent;
  longint      cycle;
  int          predicted_free;
  int          burst_left;
  int          max_held;
  bit          track_held;
  bit          track_latency;
  int          stall_cycles;
  int unsigned jobs_sent;
  int unsigned full_cycles;
  longint      last_result_cycle;

  // driver, monitor and the free-count model in one clocked loop, so that
  // sampling and driving follow a fixed order
  task automatic clock_step();
    bit send;

    if (!rst_n) begin
      job_valid      <= 1'b0;
      predicted_free = DEPTH;
      scoreboard.flush();
      scoreboard.check(!result_valid && free == FIN_FREE_W'(DEPTH), "outputs idle in reset");
    end else begin
      // the cycle that ends here
      scoreboard.check(free == FIN_FREE_W'(predicted_free),
                       $sformatf("free_o %0d, expected %0d", free, predicted_free));
      scoreboard.check(reserved_enq == (job_valid && job.reserved), "reserved_enq_o");
      if (result_valid) begin
        scoreboard.compare(result, cycle, track_latency);
        last_result_cycle = cycle;
      end
      if (track_held && DEPTH - predicted_free > max_held) max_held = DEPTH - predicted_free;
      if (predicted_free == 0) full_cycles++;
      predicted_free = predicted_free - int'(job_valid) + int'(result_valid);

      if (result_valid || scoreboard.expected.size() == 0) stall_cycles = 0;
      else stall_cycles++;
      if (stall_cycles > STALL_LIMIT) begin
        scoreboard.check(1'b0, "no result for too long");
        finish_test();
      end

      // the next cycle
      send = (pending.size() != 0) && (predicted_free > 0);
      unique case (pace)
        PACE_FULL:   ;
        PACE_RANDOM: send = send && ($urandom_range(99, 0) < random_percent);
        PACE_BURST: begin
          if ((cycle + 1) % BUDGET_WINDOW == 0) burst_left = BUDGET_JOBS;
          send = send && (burst_left > 0);
        end
        PACE_SPREAD: send = send && ((cycle + 1) % (BUDGET_WINDOW / longint'(BUDGET_JOBS)) == 0);
        default:     send = send && (scoreboard.expected.size() == 0) && !job_valid;
      endcase
      if (send) begin
        job_valid <= 1'b1;
        job       <= pending[0];
        scoreboard.push(pending.pop_front(), cycle + 1);
        jobs_sent++;
        if (burst_left > 0) burst_left--;
      end else begin
        // idle cycles carry junk that must be ignored
        job_valid <= 1'b0;
        job       <= generator.base(kt_job_kind_e'($urandom_range(3, 0)));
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

  function automatic void finish_test();
    $display("jobs sent %0d, results checked %0d, cycles %0d", jobs_sent, scoreboard.results,
             cycle);
    $display("RESULT kt_fin checks=%0d errors=%0d", scoreboard.checks, scoreboard.errors);
    $finish;
  endfunction

  task automatic drain();
    while (pending.size() != 0 || scoreboard.expected.size() != 0) @(posedge clk);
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
    burst_left    = 0;
    max_held      = 0;
    track_held    = 1'b0;
    track_latency = 1'b0;
    stall_cycles  = 0;
    jobs_sent     = 0;
    full_cycles   = 0;
    job_valid     = 1'b0;
    job           = '0;
    // a real falling edge, so that flops from a random start state reset at once
    rst_n         = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("JOBS=%d", random_jobs)) random_jobs = 3000;

    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // isolated jobs: latency with an empty queue
    for (int i = 0; i < 12; i++) pending.push_back(generator.recip_random());
    for (int i = 0; i < 4; i++) pending.push_back(generator.pass());
    track_latency = 1'b1;
    run_jobs(PACE_SINGLE);
    track_latency = 1'b0;
    $display("latency from job to result: min %0d max %0d cycles",
             scoreboard.latency_min, scoreboard.latency_max);

    // constructed cases, loosely paced
    for (int i = 0; i < 24; i++) begin
      pending.push_back(generator.tie_value0(1'b0));
      pending.push_back(generator.tie_value0(1'b1));
      pending.push_back(generator.tie_value1(1'b0));
      pending.push_back(generator.tie_value1(1'b1));
      pending.push_back(generator.tie_deviation(1'b0));
      pending.push_back(generator.tie_deviation(1'b1));
      pending.push_back(generator.tie_deviation(1'b0, 40));
      pending.push_back(generator.tie_deviation(1'b1, 40));
    end
    for (int bits = 2; bits <= 64; bits++) begin
      pending.push_back(generator.tie_deviation(1'b0, bits));
      pending.push_back(generator.tie_deviation(1'b1, bits));
    end
    for (int i = 0; i < 12; i++) begin
      for (int variant = 0; variant < 3; variant++) pending.push_back(generator.exact(variant));
      for (int edge_case = 0; edge_case < 4; edge_case++) begin
        pending.push_back(generator.saturation_edge(edge_case));
      end
      pending.push_back(generator.saturation_near());
      pending.push_back(generator.saturation_near());
      pending.push_back(generator.single_count_long_time());
      for (int which = 0; which < 3; which++) pending.push_back(generator.rounding_carry(which));
      pending.push_back(generator.zero_count());
      pending.push_back(generator.zero_ftb());
      pending.push_back(generator.recip_typical());
      pending.push_back(generator.pass());
    end
    pending.push_back(generator.largest_saturating());
    run_jobs(PACE_RANDOM, 30);
    $display("constructed cases done: %0d results, %0d saturated", scoreboard.results,
             scoreboard.saturations);

    // whole-range mix, back to back: the queue fills and stays full
    for (int i = 0; i < random_jobs / 2; i++) pending.push_back(generator.mixed());
    run_jobs(PACE_FULL);
    $display("back-to-back phase done: %0d cycles with a full queue", full_cycles);

    // whole-range mix, random gaps
    for (int i = 0; i < random_jobs - random_jobs / 2; i++) pending.push_back(generator.mixed());
    run_jobs(PACE_RANDOM, 2);

    // sustained rate of reciprocal jobs against the budget of 8 per 960 cycles
    begin
      longint first_cycle;
      real    per_job;
      first_cycle = cycle;
      for (int i = 0; i < 200; i++) pending.push_back(generator.recip_random());
      run_jobs(PACE_FULL);
      per_job = real'(last_result_cycle - first_cycle) / 200.0;
      $display("sustained reciprocal jobs: %.1f cycles per job, %.1f jobs per 960 cycles", per_job,
               960.0 / per_job);
      scoreboard.check(per_job * real'(BUDGET_JOBS) <= real'(BUDGET_WINDOW),
                       "reciprocal jobs keep up with 8 per 960 cycles");
    end

    // budget: eight reciprocal jobs per 960 cycles, as one burst and spread out
    track_held = 1'b1;
    for (int i = 0; i < 20 * BUDGET_JOBS; i++) pending.push_back(generator.recip_random());
    run_jobs(PACE_BURST);
    $display("8 jobs per 960 cycles in one burst: worst occupancy %0d", max_held);
    max_held = 0;
    for (int i = 0; i < 20 * BUDGET_JOBS; i++) pending.push_back(generator.recip_random());
    run_jobs(PACE_SPREAD);
    $display("8 jobs per 960 cycles spread evenly: worst occupancy %0d", max_held);
    track_held = 1'b0;

    // reset in mid-traffic, then a job in the first cycle after it
    for (int i = 0; i < 40; i++) pending.push_back(generator.mixed());
    pace = PACE_FULL;
    repeat (150) @(posedge clk);
    #3 rst_n = 1'b0;
    pending.delete();
    repeat (2) @(posedge clk);
    #3 rst_n = 1'b1;
    for (int i = 0; i < 24; i++) pending.push_back(generator.mixed());
    run_jobs(PACE_FULL);
    scoreboard.check(free == FIN_FREE_W'(DEPTH), "queue empty at the end");

    finish_test();
  end

endmodule
