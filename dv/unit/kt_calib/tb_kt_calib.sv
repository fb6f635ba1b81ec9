// Unit testbench of kt_calib: histograms, tables, checks, swap timing and the run schedule
module tb_kt_calib;
  import kt_pkg::*;
  import tb_kt_calib_pkg::*;

  localparam int PERIOD = 10;

  logic                                  clk;
  logic                                  rst_n;
  logic           [NUM_CH-1:0]           lookup_valid;
  logic           [NUM_CH-1:0][CODE_W-1:0] lookup_code;
  kt_fine_t       [NUM_CH-1:0]           lookup;
  kt_global_cfg_t                        global_cfg;
  kt_ch_cfg_t     [NUM_CH-1:0]           active_cfg;
  logic           [NUM_CH-1:0]           cal_valid;
  logic           [NUM_CH-1:0]           cal_hit;
  logic           [NUM_CH-1:0][CODE_W-1:0] cal_code;
  logic           [NUM_CH-1:0]           cal_want;
  logic           [NUM_CH-1:0]           cal_armed;
  logic           [NUM_CH-1:0]           cal_abort;
  kt_cal_status_t                        cal_status;
  logic                                  cal_done;
  logic                                  cal_fail;

  kt_calib u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .lookup_valid_i(lookup_valid),
    .lookup_code_i (lookup_code),
    .lookup_o      (lookup),
    .global_cfg_i  (global_cfg),
    .active_cfg_i  (active_cfg),
    .cal_valid_i   (cal_valid),
    .cal_hit_i     (cal_hit),
    .cal_code_i    (cal_code),
    .cal_want_o    (cal_want),
    .cal_armed_i   (cal_armed),
    .cal_abort_i   (cal_abort),
    .cal_status_o  (cal_status),
    .cal_done_o    (cal_done),
    .cal_fail_o    (cal_fail)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // test settings, driven by the sequence below
  tb_calib_model   model;
  tb_random        rng;
  tb_delay_line    line[NUM_CH];
  longint unsigned cycle;
  bit [NUM_CH-1:0] running;
  kt_mode_e        mode_setting[NUM_CH];
  // swaps on a channel that had the triggered role when its run ended
  int unsigned     triggered_swaps[NUM_CH];
  kt_arm_source_e  source_setting[NUM_CH];
  int unsigned     partner_setting[NUM_CH];
  int unsigned     hit_percent[NUM_CH];
  int unsigned     arm_gap_max[NUM_CH];
  int unsigned     stray_percent;
  int unsigned     lookup_percent;
  bit              fast_hits;
  bit              sweep_request[NUM_CH];
  bit              abort_request[NUM_CH];
  bit              pattern[NUM_CH];
  int unsigned     pattern_count[NUM_CH];

  // inputs of the next cycle, applied just after the clock edge
  bit [NUM_CH-1:0] next_valid;
  bit [NUM_CH-1:0] next_hit;
  int unsigned     next_code[NUM_CH];
  bit [NUM_CH-1:0] next_armed;
  longint unsigned response_due[NUM_CH];
  longint unsigned arm_allowed[NUM_CH];
  bit              response_pending[NUM_CH];
  longint unsigned stray_allowed[NUM_CH];
  int unsigned     sweep_code[NUM_CH];
  bit              sweeping[NUM_CH];

  function automatic void plan_cycle();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      next_valid[ch] = 0;
      next_hit[ch] = 0;
      next_armed[ch] = 0;
      next_code[ch] = 0;

      // calibration arms while the engine wants them, each answered 1 to 3 cycles later
      if (response_pending[ch] && cycle + 1 == response_due[ch]) begin
        response_pending[ch] = 0;
        next_valid[ch] = 1;
        next_hit[ch] = rng.chance(hit_percent[ch]);
        next_code[ch] = line[ch].draw(rng);
        // codes 10 to 41 in turn, the example of the specification
        if (pattern[ch]) begin
          next_code[ch] = 10 + pattern_count[ch] % 32;
          pattern_count[ch]++;
        end
        arm_allowed[ch] = cycle + (fast_hits ? 4 : 4 + {32'd0, rng.range(0, arm_gap_max[ch])});
        stray_allowed[ch] = cycle + 1 + 4;
      end else if (!response_pending[ch] && cal_want[ch] && cycle + 1 >= arm_allowed[ch]) begin
        next_armed[ch] = 1;
        response_pending[ch] = 1;
        // the fastest a channel can answer keeps hits exactly four cycles apart
        response_due[ch] = cycle + 1 + (fast_hits ? 1 : {32'd0, rng.range(1, 3)});
      end else if (!response_pending[ch] && !cal_want[ch] && cycle + 1 >= stray_allowed[ch]
                   && rng.chance(stray_percent)) begin
        // a response the engine must ignore: another channel's, or outside the collecting phase
        next_valid[ch] = 1;
        next_hit[ch] = rng.chance(50);
        next_code[ch] = line[ch].draw(rng);
        stray_allowed[ch] = cycle + 1 + 4;
        arm_allowed[ch] = cycle + 1 + 3;
      end
    end
  endfunction

  // drive
  // Each signal is built whole in a variable and assigned once, because Verilator drops some
  // nonblocking writes to single elements inside a loop.
  initial forever begin
    kt_ch_cfg_t [NUM_CH-1:0]             next_cfg;
    logic       [NUM_CH-1:0]             next_lookup_valid;
    logic       [NUM_CH-1:0][CODE_W-1:0] next_lookup_code;
    logic       [NUM_CH-1:0][CODE_W-1:0] next_cal_code;
    logic       [NUM_CH-1:0]             next_abort;

    @(posedge clk);
    #1;
    if (!rst_n) begin
      cal_valid    <= '0;
      cal_hit      <= '0;
      cal_armed    <= '0;
      lookup_valid <= '0;
      foreach (response_pending[ch]) response_pending[ch] = 0;
    end else begin
      plan_cycle();
      next_cfg = active_cfg;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        next_cal_code[ch] = CODE_W'(next_code[ch]);
        next_abort[ch] = abort_request[ch];
        abort_request[ch] = 0;
        next_cfg[ch].enable = running[ch];
        next_cfg[ch].mode = mode_setting[ch];
        next_cfg[ch].arm_source = source_setting[ch];
        next_cfg[ch].partner = CH_W'(partner_setting[ch]);

        // a sweep over every code after a swap, else random lookups, and a lookup in every
        // cycle around a predicted swap
        if (sweep_request[ch] && !sweeping[ch]) begin
          sweeping[ch] = 1;
          sweep_code[ch] = 0;
          sweep_request[ch] = 0;
        end
        if (sweeping[ch]) begin
          next_lookup_valid[ch] = 1'b1;
          next_lookup_code[ch]  = CODE_W'(sweep_code[ch]);
          if (sweep_code[ch] == TAPS) sweeping[ch] = 0;
          sweep_code[ch]++;
        end else if (model.predicted_end != 0 && ch == model.channel
                     && cycle + 4 >= model.predicted_end && cycle <= model.predicted_end + 4) begin
          next_lookup_valid[ch] = 1'b1;
          next_lookup_code[ch]  = CODE_W'(rng.range(0, TAPS));
        end else begin
          next_lookup_valid[ch] = rng.chance(lookup_percent);
          next_lookup_code[ch]  = CODE_W'(rng.range(0, TAPS));
        end
      end
      cal_valid    <= next_valid;
      cal_hit      <= next_hit;
      cal_code     <= next_cal_code;
      cal_armed    <= next_armed;
      cal_abort    <= next_abort;
      active_cfg   <= next_cfg;
      lookup_valid <= next_lookup_valid;
      lookup_code  <= next_lookup_code;
    end
  end

  // Channels that kt_seq triggers: pulse width, gated totalize on the partner's ticks, and
  // any channel that an enabled time interval channel names as partner
  function automatic bit [NUM_CH-1:0] triggered_channels(kt_ch_cfg_t [NUM_CH-1:0] cfg);
    bit [NUM_CH-1:0] result;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      result[ch] = cfg[ch].enable && (cfg[ch].mode == MODE_PULSE
                || (cfg[ch].mode == MODE_TOTAL && cfg[ch].arm_source == ARM_PARTNER));
    end
    for (int primary = 0; primary < NUM_CH; primary++) begin
      if (cfg[primary].enable && cfg[primary].mode == MODE_TI
          && cfg[cfg[primary].partner].enable) begin
        result[cfg[primary].partner] = 1;
      end
    end
    return result;
  endfunction

  initial forever begin
    @(negedge clk);
    if (!rst_n) begin
      model.reset();
    end else begin
      tb_inputs_t  in;
      tb_outputs_t out;

      in.rst_n        = 1;
      in.cal_ctrl     = global_cfg.cal_ctrl;
      in.cal_interval = global_cfg.cal_interval;
      in.cal_timeout  = global_cfg.cal_timeout;
      in.cal_maxbin   = global_cfg.cal_maxbin;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        in.running[ch]      = active_cfg[ch].enable;
        in.cal_valid[ch]    = cal_valid[ch];
        in.cal_hit[ch]      = cal_hit[ch];
        in.cal_code[ch]     = {23'd0, cal_code[ch]};
        in.cal_abort[ch]    = cal_abort[ch];
        in.lookup_valid[ch] = lookup_valid[ch];
        in.lookup_code[ch]  = {23'd0, lookup_code[ch]};
        out.fine[ch]        = lookup[ch].fine;
        out.uncal[ch]       = lookup[ch].uncal;
        out.clamp[ch]       = lookup[ch].clamp;
        out.fine_bank[ch]   = lookup[ch].bank;
      end
      out.cal_want   = cal_want;
      out.busy       = cal_status.busy;
      out.channel    = {30'd0, cal_status.channel};
      out.outcome    = {29'd0, cal_status.outcome};
      out.failed     = cal_status.failed;
      out.bank       = cal_status.bank;
      out.calibrated = cal_status.calibrated;
      out.done       = cal_done;
      out.fail       = cal_fail;

      model.compare(cycle, out);
      model.step(cycle, in);
      if (cal_done) begin
        sweep_request[cal_status.channel] = 1;
        if (triggered_channels(active_cfg)[cal_status.channel]) begin
          triggered_swaps[cal_status.channel]++;
        end
      end
    end
    cycle++;
  end

  // Sequence steps change inputs 2 ns after a clock edge, after the driver, so a change of the
  // running channels reaches the block one cycle after a change of the settings.
  task automatic next_cycle();
    @(posedge clk);
    #2;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) next_cycle();
  endtask

  // returns in the cycle after the last run ends, so that the caller can still stop the next
  task automatic wait_runs(int unsigned count, int unsigned limit);
    int unsigned target;
    int unsigned waited;
    target = model.runs_ended + count;
    waited = 0;
    while (model.runs_ended < target && waited < limit) begin
      next_cycle();
      waited++;
    end
    model.check(model.runs_ended >= target,
                $sformatf("%0d runs did not end within %0d cycles", count, limit));
  endtask

  task automatic set_ctrl(bit enable, bit [4:0] log_hits);
    global_cfg.cal_ctrl = {19'd0, log_hits, 7'd0, enable};
  endtask

  // one batch of runs, started by the enable's rise and stopped after the last one
  task automatic runs(int unsigned count, bit [4:0] log_hits, int unsigned limit);
    set_ctrl(1, log_hits);
    wait_runs(count, limit);
    set_ctrl(0, log_hits);
    // let the lookup sweep after a swap finish
    wait_cycles(300);
  endtask

  task automatic expect_outcomes(kt_cal_outcome_e expected[$], string what);
    int unsigned size;
    size = model.history.size();
    for (int index = 0; index < expected.size(); index++) begin
      kt_cal_outcome_e got;
      got = (size >= expected.size()) ? model.history[size-expected.size()+index] : OUTCOME_NONE;
      model.check(got == expected[index],
                  $sformatf("%s, run %0d: outcome %0d, expected %0d", what, index, got,
                            expected[index]));
    end
  endtask

  task automatic wait_collecting(int unsigned hits_seen);
    while (!(model.active && model.collecting && model.count >= {32'd0, hits_seen})) next_cycle();
  endtask

  task automatic reset_dut(int unsigned cycles);
    rst_n = 1'b0;
    wait_cycles(cycles);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned seed;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng   = new({32'd0, seed});
    model = new();
    cycle = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      line[ch]             = new(rng, 27, 63);
      hit_percent[ch]      = 90;
      arm_gap_max[ch]      = 3;
      sweep_request[ch]    = 0;
      abort_request[ch]    = 0;
      sweeping[ch]         = 0;
      arm_allowed[ch]      = 0;
      stray_allowed[ch]    = 0;
      response_pending[ch] = 0;
      pattern[ch]          = 0;
      pattern_count[ch]    = 0;
      active_cfg[ch]       = '0;
      mode_setting[ch]     = MODE_RECIP;
      source_setting[ch]   = ARM_OWN;
      partner_setting[ch]  = ch;
    end
    stray_percent           = 5;
    lookup_percent          = 40;
    fast_hits               = 0;
    running                 = '1;
    cal_abort               = '0;
    global_cfg              = '0;
    global_cfg.cal_interval = 32'd60_000;
    global_cfg.cal_timeout  = 32'd400_000;
    global_cfg.cal_maxbin   = 32'h1000;
    set_ctrl(0, 12);

    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(20);
    model.check(cal_status == '0, "CAL_STATUS after reset");

    // round robin over four running channels on the interval, then k = 13 on channel 0
    $display("--- round robin");
    set_ctrl(1, 12);
    wait_runs(4, 400_000);
    set_ctrl(1, 13);
    wait_runs(1, 400_000);
    set_ctrl(0, 13);
    wait_cycles(300);
    expect_outcomes('{OUTCOME_SWAPPED, OUTCOME_SWAPPED, OUTCOME_SWAPPED, OUTCOME_SWAPPED, OUTCOME_SWAPPED}, "round robin");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      model.check(model.calibrated[ch], $sformatf("channel %0d not calibrated", ch));
    end
    model.check(model.channel_runs[0] == 2 && model.channel == 0, "fifth run not on channel 0");

    // a stopped channel is skipped, and no run starts while no channel runs
    $display("--- stopped channels");
    running[1] = 0;
    wait_cycles(2);
    runs(2, 12, 400_000);
    model.check(model.channel_runs[1] == 1, "stopped channel 1 was calibrated");
    model.check(model.channel == 3, "second run after channel 0 not on channel 3");
    running = '0;
    wait_cycles(2);
    set_ctrl(1, 12);
    wait_cycles(2_000);
    model.check(!model.active, "a run started with no channel running");
    running[2] = 1;
    wait_runs(1, 400_000);
    set_ctrl(0, 12);
    model.check(model.channel == 2, "run not on the one running channel");
    running = '1;
    wait_cycles(300);

    // abandonment by cal_abort and by the channel stopping, in collection and in the sweep
    $display("--- abandonment");
    global_cfg.cal_interval = 32'd0;
    set_ctrl(1, 12);
    wait_collecting(100);
    abort_request[model.channel] = 1;
    wait_runs(1, 400_000);
    wait_collecting(50);
    running[model.channel] = 0;
    wait_runs(1, 400_000);
    running = '1;
    while (!(model.active && !model.collecting && model.predicted_end != 0)) next_cycle();
    wait_cycles(100);
    running[model.channel] = 0;
    wait_runs(1, 400_000);
    set_ctrl(0, 12);
    running = '1;
    expect_outcomes('{OUTCOME_ABANDONED, OUTCOME_ABANDONED, OUTCOME_ABANDONED}, "abandonment");
    wait_cycles(300);

    // Channels that take triggered arms are calibrated in turn like any other: B of a time
    // interval pair, pulse width and gated totalize on the partner's ticks. Channel 0 times
    // channel 1, channel 2 is in pulse width and channel 3 counts on channel 2's ticks.
    $display("--- triggered channels calibrated");
    global_cfg.cal_interval = 32'd0;
    mode_setting[0] = MODE_TI;
    partner_setting[0] = 1;
    source_setting[1] = ARM_PARTNER;
    partner_setting[1] = 0;
    mode_setting[2] = MODE_PULSE;
    mode_setting[3] = MODE_TOTAL;
    source_setting[3] = ARM_PARTNER;
    partner_setting[3] = 2;
    wait_cycles(2);
    begin
      int unsigned earlier_runs[NUM_CH];
      int unsigned earlier_swaps[NUM_CH];
      foreach (earlier_runs[ch]) earlier_runs[ch] = model.channel_runs[ch];
      foreach (earlier_swaps[ch]) earlier_swaps[ch] = triggered_swaps[ch];
      runs(8, 12, 1_200_000);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        model.check(model.channel_runs[ch] == earlier_runs[ch] + 2,
                    $sformatf("channel %0d: %0d runs of 8, expected 2", ch,
                              model.channel_runs[ch] - earlier_runs[ch]));
      end
      expect_outcomes('{OUTCOME_SWAPPED, OUTCOME_SWAPPED, OUTCOME_SWAPPED, OUTCOME_SWAPPED,
                        OUTCOME_SWAPPED, OUTCOME_SWAPPED, OUTCOME_SWAPPED, OUTCOME_SWAPPED},
                      "runs on triggered channels");
      for (int ch = 1; ch < NUM_CH; ch++) begin
        model.check(triggered_swaps[ch] == earlier_swaps[ch] + 2,
                    $sformatf("channel %0d: %0d swaps in the triggered role, expected 2", ch,
                              triggered_swaps[ch] - earlier_swaps[ch]));
      end

      // a stopped channel is still skipped
      running[0] = 0;
      wait_cycles(2);
      foreach (earlier_runs[ch]) earlier_runs[ch] = model.channel_runs[ch];
      runs(3, 12, 600_000);
      model.check(model.channel_runs[0] == earlier_runs[0], "a run went to a stopped channel");
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      mode_setting[ch] = MODE_RECIP;
      source_setting[ch] = ARM_OWN;
      partner_setting[ch] = ch;
    end
    running = '1;
    wait_cycles(2);

    // A channel that takes on the triggered role while its run clears or collects, or after its
    // last hit, keeps its run, which swaps.
    $display("--- triggered role taken in mid-run");
    begin
      int unsigned first_run;
      logic [CH_W-1:0] second_run;
      int unsigned third_run;

      set_ctrl(1, 12);
      wait_collecting(100);
      first_run = model.channel;
      mode_setting[(first_run+1)%NUM_CH] = MODE_TI;
      partner_setting[(first_run+1)%NUM_CH] = first_run;
      wait_runs(1, 400_000);
      mode_setting[(first_run+1)%NUM_CH] = MODE_RECIP;
      partner_setting[(first_run+1)%NUM_CH] = (first_run + 1) % NUM_CH;

      while (!(model.active && cycle >= model.start_cycle + 20 && cycle < model.start_cycle + 200))
        next_cycle();
      second_run = CH_W'(model.channel);
      mode_setting[second_run] = MODE_PULSE;
      wait_runs(1, 400_000);
      mode_setting[second_run] = MODE_RECIP;

      while (!(model.active && !model.collecting && model.predicted_end != 0)) next_cycle();
      wait_cycles(10);
      third_run = model.channel;
      mode_setting[third_run] = MODE_TOTAL;
      source_setting[third_run] = ARM_PARTNER;
      partner_setting[third_run] = (third_run + 1) % NUM_CH;
      wait_runs(1, 400_000);
      mode_setting[third_run] = MODE_RECIP;
      source_setting[third_run] = ARM_OWN;
      partner_setting[third_run] = third_run;
      set_ctrl(0, 12);
      wait_cycles(300);
      expect_outcomes('{OUTCOME_SWAPPED, OUTCOME_SWAPPED, OUTCOME_SWAPPED},
                      "triggered role taken in mid-run");
    end

    // failing checks: a dead tap region, a too-wide bin and codes past the line, back to back
    $display("--- failing checks");
    global_cfg.cal_maxbin = 32'd200;
    for (int ch = 0; ch < NUM_CH; ch++) line[ch] = new(rng, 27, 63);
    line[(model.channel+1)%NUM_CH].kill(60, 63);
    line[(model.channel+2)%NUM_CH].widen(120, 2500);
    line[(model.channel+3)%NUM_CH] = new(rng, 20, 30);
    runs(3, 12, 400_000);
    expect_outcomes('{OUTCOME_GAP, OUTCOME_WIDE, OUTCOME_RANGE}, "failing checks");
    global_cfg.cal_maxbin = 32'h1000;
    for (int ch = 0; ch < NUM_CH; ch++) line[ch] = new(rng, 27, 63);

    // too few hits by the timeout, and timeouts shorter than the clearing
    $display("--- timeouts");
    for (int ch = 0; ch < NUM_CH; ch++) hit_percent[ch] = 10;
    global_cfg.cal_timeout = 32'd5_000;
    runs(1, 12, 400_000);
    global_cfg.cal_timeout = 32'd257;
    runs(1, 12, 400_000);
    global_cfg.cal_timeout = 32'd0;
    runs(1, 12, 400_000);
    expect_outcomes('{OUTCOME_TIMEOUT, OUTCOME_TIMEOUT, OUTCOME_TIMEOUT}, "timeouts");
    for (int ch = 0; ch < NUM_CH; ch++) hit_percent[ch] = 90;
    global_cfg.cal_timeout = 32'd400_000;

    // passing runs after failures clear the failed bits
    $display("--- recovery");
    runs(4, 12, 600_000);
    expect_outcomes('{OUTCOME_SWAPPED, OUTCOME_SWAPPED, OUTCOME_SWAPPED, OUTCOME_SWAPPED}, "recovery");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      model.check(!model.failed[ch], $sformatf("channel %0d still failed", ch));
    end

    // reset in mid-run, then a run from the nominal tables
    $display("--- reset in mid-run");
    set_ctrl(1, 12);
    wait_collecting(500);
    reset_dut(5);
    wait_cycles(2);
    model.check(cal_status.calibrated == '0, "tables still calibrated after a reset");
    wait_runs(1, 400_000);
    set_ctrl(0, 12);
    wait_cycles(300);
    expect_outcomes('{OUTCOME_SWAPPED}, "first run after reset");
    model.check(model.channel == 0, "first run after reset not on channel 0");

    // the enable's rise starts a run at once, and k below 12 is taken as 12
    $display("--- enable again");
    global_cfg.cal_interval = 32'd60_000;
    set_ctrl(1, 3);
    wait_cycles(1);
    model.check(model.active && model.log_hits == CAL_LOG_MIN, "no run at the enable's rise");
    wait_runs(1, 400_000);
    set_ctrl(0, 3);
    wait_cycles(300);
    expect_outcomes('{OUTCOME_SWAPPED}, "k of 3");

    // exactly 128 hits in each of codes 10 to 41, bins 2048 wide: CAL_MAXBIN at that width
    // passes, one below it fails
    $display("--- bins at CAL_MAXBIN");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      hit_percent[ch] = 100;
      pattern[ch] = 1;
    end
    stray_percent = 0;
    global_cfg.cal_maxbin = 32'd2047;
    runs(1, 12, 400_000);
    global_cfg.cal_maxbin = 32'd2048;
    runs(1, 12, 400_000);
    expect_outcomes('{OUTCOME_WIDE, OUTCOME_SWAPPED}, "bins at CAL_MAXBIN");
    model.check(model.top[model.channel] == 41 && model.table_value[model.channel][10] == 1024
                && model.table_value[model.channel][11] == 3072
                && model.table_value[model.channel][41] == 64_512,
                "table of the specification's example");
    for (int ch = 0; ch < NUM_CH; ch++) pattern[ch] = 0;
    global_cfg.cal_maxbin = 32'h1000;

    // a histogram word that changes after collection, as a memory fault would, fails TOTAL
    $display("--- histogram fault");
    set_ctrl(1, 12);
    while (!(model.active && !model.collecting && model.predicted_end != 0)) next_cycle();
    wait_cycles(8);
    u_dut.u_run.u_histogram.g_macro.g_row[0].g_column[0].g_256x32.u_macro.u_model.array[150] += 1;
    model.histogram[150]++;
    wait_runs(1, 400_000);
    set_ctrl(0, 12);
    wait_cycles(300);
    expect_outcomes('{OUTCOME_TOTAL}, "histogram fault");

    // k = 16, whose entries are a right shift of the bin sums
    $display("--- k = 16");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      arm_gap_max[ch] = 0;
      hit_percent[ch] = 100;
    end
    stray_percent = 0;
    runs(1, 16, 1_000_000);
    expect_outcomes('{OUTCOME_SWAPPED}, "k = 16");

    // k = 20, the most hits a run takes, with the bins near their 21-bit range
    $display("--- k = 20");
    global_cfg.cal_timeout = 32'd6_000_000;
    fast_hits = 1;
    lookup_percent = 5;
    runs(1, 20, 5_000_000);
    expect_outcomes('{OUTCOME_SWAPPED}, "k = 20");

    $display("runs %0d: swapped %0d, timeout %0d, abandoned %0d, range %0d, total %0d, gap %0d, wide %0d",
             model.runs_ended, model.outcome_count[1], model.outcome_count[2],
             model.outcome_count[3], model.outcome_count[4], model.outcome_count[5],
             model.outcome_count[6], model.outcome_count[7]);
    $display("RESULT kt_calib checks=%0d errors=%0d", model.checks, model.errors);
    $finish;
  end

endmodule
