// Unit testbench of kt_fin under no-signal closes of four regression channels (design review R6-2)
module tb_kt_fin_budget;
  import kt_pkg::*;
  import kt_fin_tb_pkg::*;

  localparam int unsigned DEPTH = FIN_QUEUE_DEPTH;
  localparam int LSQ_WORDS = 15;
  // Four channels at S = 96 and G = 10 on an input that misses every third pulse each close a
  // two-stamp gate every 288 cycles, so kt_lsq hands over one job per 72 cycles.
  localparam longint CLOSE_SPACING = 72;
  localparam longint RUN_CYCLES = 20 * 960;
  localparam int unsigned STALL_LIMIT = 6000;

  logic                  clk;
  logic                  rst_n;
  logic                  lsq_valid;
  kt_fin_job_t           lsq_job;
  logic                  lsq_taken;
  logic                  seq_taken;
  logic                  stats_taken;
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
    .stats_job_valid_i(1'b0),
    .stats_job_i      ('0),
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

  fin_job_gen    generator;
  fin_scoreboard scoreboard;
  kt_fin_job_t   due          [$];
  longint        cycle;
  int            held;
  int            max_held;
  int            copy_word;
  int unsigned   full_arrivals;
  int unsigned   stall_cycles;

  function automatic void finish_test();
    $display("no-signal closes: %0d jobs handed over, %0d results, worst occupancy %0d, %0d jobs due at a full queue",
             scoreboard.results + scoreboard.expected.size(), scoreboard.results, max_held,
             full_arrivals);
    $display("RESULT tb_kt_fin_budget checks=%0d errors=%0d", scoreboard.checks,
             scoreboard.errors);
    $finish;
  endfunction

  // one clock: results and the hand-over of the cycle that ends, then the next cycle's job
  task automatic clock_step();
    if (!rst_n) begin
      lsq_valid <= 1'b0;
      copy_word = 0;
    end else begin
      scoreboard.check(free == FIN_FREE_W'(DEPTH - held) && unreserved == FIN_FREE_W'(held)
                       && !reserved_retire, "free and unreserved entries");
      scoreboard.check(!seq_taken && !stats_taken, "taken without a job");
      scoreboard.check(lsq_taken == (lsq_valid && copy_word == LSQ_WORDS - 1),
                       "kt_lsq's job taken with its last word");
      if (lsq_valid && copy_word == 0) held++;
      if (lsq_valid) copy_word = (copy_word == LSQ_WORDS - 1) ? 0 : copy_word + 1;
      if (result_valid) begin
        scoreboard.compare(result, result_block, cycle, 1'b0);
        held--;
      end
      if (held > max_held) max_held = held;
      stall_cycles = (result_valid || scoreboard.expected.size() == 0) ? 0 : stall_cycles + 1;
      if (stall_cycles > STALL_LIMIT) begin
        scoreboard.check(1'b0, "no result for too long");
        finish_test();
      end

      if (cycle < RUN_CYCLES && cycle % CLOSE_SPACING == 0) begin
        kt_fin_job_t job;
        job = generator.regression_random();
        job.meta.reserved        = 1'b0;
        job.meta.flags.no_data   = 1'b0;
        job.meta.flags.no_signal = 1'b1;
        due.push_back(job);
      end

      // kt_lsq never waits for room, only for its staging register
      if (copy_word != 0) begin
        lsq_valid <= 1'b1;
      end else if (due.size() != 0) begin
        if (held >= DEPTH) begin
          full_arrivals++;
          scoreboard.check(1'b0, $sformatf("job due at a full queue in cycle %0d", cycle));
          void'(due.pop_front());
          lsq_valid <= 1'b0;
        end else begin
          lsq_valid <= 1'b1;
          lsq_job   <= due[0];
          scoreboard.push(due.pop_front(), cycle + 1);
        end
      end else begin
        lsq_valid <= 1'b0;
        lsq_job   <= generator.junk();
      end
    end
    cycle++;
  endtask

  initial begin
    generator     = new();
    scoreboard    = new();
    cycle         = 0;
    held          = 0;
    max_held      = 0;
    copy_word     = 0;
    full_arrivals = 0;
    stall_cycles  = 0;
    lsq_valid     = 1'b0;
    lsq_job       = '0;
    rst_n         = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    while (cycle < RUN_CYCLES || due.size() != 0 || scoreboard.expected.size() != 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    scoreboard.check(full_arrivals == 0, "every job found room in the queue");
    finish_test();
  end

  initial begin
    forever begin
      @(posedge clk);
      clock_step();
    end
  end

endmodule
