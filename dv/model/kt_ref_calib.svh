// Calibration engine as seen at the macro ports: arms, histogram, tables, swap and status

  // The specification fixes no cycle for a swap or for the status bits of a
  // run. The model accepts either table for lookups up to this many cycles
  // after the response that completed the run, and either status there.
  localparam longint unsigned SWAP_LATENCY_MAX = 2048;

  localparam int CODES = 257;
  localparam int ST_CAL_DONE = 12;
  localparam int ST_CAL_FAIL = 13;
  localparam int G_CAL_CTRL = 1;
  localparam int G_CAL_TIMEOUT = 3;
  localparam int G_CAL_MAXBIN = 4;

  typedef bit [16:0] fine_table_t[CODES];

  // one fine lookup, with the value of the other bank where a swap may race it
  typedef struct {
    bit [16:0] fine;
    bit uncal;
    bit clamp;
    bit ambiguous;
    bit [16:0] alt_fine;
    bit alt_uncal;
    bit alt_clamp;
  } fine_lookup_t;

  // a stamp as the model predicted it, for scoring against true edge times
  typedef struct {
    longint unsigned response_cycle;
    int code;
    bit [63:0] ts;
    bit uncal;
    bit clamp;
    bit ambiguous;
  } stamp_log_t;

  // table entry of code c: the center of its bin, (2 cum(c-1) + h(c)) 2^16 / (2H)
  function automatic void build_table(int unsigned hist[CODES], int log2_hits, output fine_table_t entries,
                                      output int highest);
    longint unsigned cum;
    cum = 0;
    highest = -1;
    for (int c = 0; c < CODES; c++) begin
      if (hist[c] != 0) highest = c;
      entries[c] = 17'(((2 * cum + longint'(hist[c])) << 16) >> (log2_hits + 1));
      cum += longint'(hist[c]);
    end
  endfunction

  // the run checks: hit total, top code below 256, no hole, widest bin
  function automatic string table_fault(int unsigned hist[CODES], int log2_hits, longint unsigned max_bin);
    longint unsigned total;
    int lowest;
    int highest;
    total = 0;
    lowest = -1;
    highest = -1;
    for (int c = 0; c < CODES; c++) begin
      total += longint'(hist[c]);
      if (hist[c] != 0) begin
        if (lowest < 0) lowest = c;
        highest = c;
      end
      if (longint'(hist[c]) > max_bin) return $sformatf("code %0d holds %0d hits, above CAL_MAXBIN %0d", c, hist[c], max_bin);
    end
    if (total != (64'd1 << log2_hits)) return $sformatf("%0d hits, expected %0d", total, 64'd1 << log2_hits);
    if (highest >= 256) return "hits at code 256";
    for (int c = lowest; c <= highest; c++)
      if (hist[c] == 0) return $sformatf("code %0d empty between codes %0d and %0d", c, lowest, highest);
    return "";
  endfunction

  class kt_ref_cal_run;
    int channel;
    int log2_hits;
    longint unsigned max_bin;
    longint unsigned timeout;
    longint unsigned first_arm;
    int unsigned hist[CODES];
    int unsigned hits;
    int unsigned discarded;
    int unsigned arms;
    bit abandoned;
  endclass

  class kt_ref_calib;
    kt_ref_model model;

    // tables, by channel and bank
    fine_table_t tables[NUM_CH][2];
    int highest[NUM_CH][2];
    bit calibrated[NUM_CH];
    bit bank[NUM_CH];
    bit failed[NUM_CH];
    bit failed_known[NUM_CH];

    // a swap that may still be on its way
    bit swap_pending[NUM_CH];
    kt_ref_event swap_window[NUM_CH];

    // runs and the one calibration arm the engine may hold
    kt_ref_cal_run run;
    kt_ref_cal_run finished_runs[$];
    bit arm_out;
    int arm_channel;
    longint unsigned arm_cycle;

    kt_ref_event done_sets[$];
    kt_ref_event fail_sets[$];
    stamp_log_t stamps[NUM_CH][$];
    bit log_stamps;
    int unsigned swaps;
    int unsigned failures;

    function new(kt_ref_model model);
      this.model = model;
      clear();
    endfunction

    function void clear();
      for (int ch = 0; ch < NUM_CH; ch++) begin
        calibrated[ch] = 1'b0;
        bank[ch] = 1'b0;
        failed[ch] = 1'b0;
        failed_known[ch] = 1'b1;
        swap_pending[ch] = 1'b0;
        swap_window[ch] = null;
        highest[ch][0] = -1;
        highest[ch][1] = -1;
        stamps[ch].delete();
      end
      run = null;
      finished_runs.delete();
      arm_out = 1'b0;
      done_sets.delete();
      fail_sets.delete();
    endfunction

    // a swap whose window lies wholly before this cycle has happened
    function void settle(longint unsigned cycle);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!swap_pending[ch] || swap_window[ch].hi >= cycle) continue;
        swap_pending[ch] = 1'b0;
        bank[ch] = !bank[ch];
        calibrated[ch] = 1'b1;
      end
    endfunction

    function void nominal(int code, output bit [16:0] fine, output bit uncal, output bit clamp);
      fine = code * NOMINAL_STEP >= FULL_PERIOD ? 17'(FULL_PERIOD) : 17'(code * NOMINAL_STEP);
      uncal = 1'b1;
      clamp = code * NOMINAL_STEP >= FULL_PERIOD;
    endfunction

    function void from_table(int ch, bit which, int code, output bit [16:0] fine, output bit uncal,
                             output bit clamp);
      uncal = 1'b0;
      clamp = code >= 256 || code > highest[ch][which];
      fine = clamp ? 17'(FULL_PERIOD) : tables[ch][which][code];
    endfunction

    // fine value of a measurement response in cycle r
    function fine_lookup_t lookup(int ch, int code, longint unsigned cycle);
      fine_lookup_t out;
      settle(cycle);
      out = '{default: '0};
      if (calibrated[ch]) from_table(ch, bank[ch], code, out.fine, out.uncal, out.clamp);
      else nominal(code, out.fine, out.uncal, out.clamp);
      if (swap_pending[ch] && swap_window[ch].lo <= cycle) begin
        out.ambiguous = 1'b1;
        from_table(ch, !bank[ch], code, out.alt_fine, out.alt_uncal, out.alt_clamp);
      end
      return out;
    endfunction

    function void note_stamp(int ch, longint unsigned cycle, int code, bit [63:0] ts, bit uncal, bit clamp,
                             bit ambiguous);
      stamp_log_t entry;
      if (!log_stamps) return;
      entry.response_cycle = cycle;
      entry.code = code;
      entry.ts = ts;
      entry.uncal = uncal;
      entry.clamp = clamp;
      entry.ambiguous = ambiguous;
      stamps[ch].push_back(entry);
    endfunction

    // a calibration arm on channel ch in cycle a
    function void observe_arm(int ch, longint unsigned cycle);
      bit [31:0] cal_ctrl;
      model.count_check();
      if (arm_out) begin
        model.fail($sformatf("ch%0d: calibration arm in cycle %0d while channel %0d's calibration arm of cycle %0d is outstanding",
                             ch, cycle, arm_channel, arm_cycle));
      end
      if (run != null && run.channel != ch && !run.abandoned) close_run(cycle, "another channel's arm");
      if (run != null && run.channel == ch && cycle >= run.first_arm + run.timeout) close_run(cycle, "the next run's arm");
      if (run == null) begin
        cal_ctrl = model.global_read_active(G_CAL_CTRL, cycle);
        run = new();
        run.channel = ch;
        run.log2_hits = int'(cal_ctrl[12:8]);
        run.max_bin = longint'(model.global_read_active(G_CAL_MAXBIN, cycle));
        run.timeout = longint'(model.global_read_active(G_CAL_TIMEOUT, cycle));
        run.first_arm = cycle;
        if (run.log2_hits < 12 || run.log2_hits > 20)
          model.fail($sformatf("ch%0d: calibration run started with CAL_CTRL 0x%08h, hits outside 2^12 to 2^20", ch,
                               cal_ctrl));
      end
      run.arms++;
      arm_out = 1'b1;
      arm_channel = ch;
      arm_cycle = cycle;
    endfunction

    // a run that ends without its H hits: timed out, or abandoned by a stop
    function void close_run(longint unsigned cycle, string why);
      kt_ref_event fail_set;
      if (run == null) return;
      if (!run.abandoned) begin
        model.count_check();
        if (cycle < run.first_arm + run.timeout)
          model.fail($sformatf("ch%0d: calibration run from cycle %0d left with %0d of %0d hits before CAL_TIMEOUT (%s in cycle %0d)",
                               run.channel, run.first_arm, run.hits, 64'd1 << run.log2_hits, why, cycle));
        fail_set = new(run.first_arm + 1, cycle + SWAP_LATENCY_MAX,
                       $sformatf("ch%0d calibration run timed out", run.channel));
        fail_sets.push_back(fail_set);
        model.add_check_window(fail_set.lo, fail_set.hi);
        failed[run.channel] = 1'b1;
        failed_known[run.channel] = 1'b0;
        failures++;
      end
      finished_runs.push_back(run);
      run = null;
    endfunction

    // A stop disarms the channel's calibration arm and abandons its run
    // without a swap and without CAL_FAIL.
    function void abandon(int ch);
      if (run == null || run.channel != ch) return;
      run.abandoned = 1'b1;
      failed_known[ch] = 1'b0;
      finished_runs.push_back(run);
      run = null;
    endfunction

    // the response to a calibration arm of cycle a, in cycle r
    function void observe_response(int ch, longint unsigned arm_at, longint unsigned cycle, bit empty,
                                   bit [255:0] taps);
      int code;
      arm_out = 1'b0;
      if (empty || run == null || run.channel != ch) return;

      // only a hit in the first sample cycle after the arm counts
      if (cycle - longint'(model.fe_latency) != arm_at + 1) begin
        run.discarded++;
        return;
      end
      code = popcount256(taps);
      run.hist[code]++;
      run.hits++;
      if (run.hits == (32'd1 << run.log2_hits)) finish_run(cycle);
    endfunction

    function void finish_run(longint unsigned cycle);
      string fault;
      int ch;
      bit idle;
      kt_ref_event set;
      ch = run.channel;
      settle(cycle);
      idle = !bank[ch];
      fault = table_fault(run.hist, run.log2_hits, run.max_bin);
      build_table(run.hist, run.log2_hits, tables[ch][idle], highest[ch][idle]);
      if (fault == "") begin
        swap_pending[ch] = 1'b1;
        swap_window[ch] = new(cycle + 1, cycle + SWAP_LATENCY_MAX, $sformatf("ch%0d table swap", ch));
        set = new(cycle + 1, cycle + SWAP_LATENCY_MAX, $sformatf("ch%0d calibration done", ch));
        done_sets.push_back(set);
        failed[ch] = 1'b0;
        swaps++;
        $display("kt_ref_model: cycle %0d: ch%0d calibration run of %0d hits passes its checks (%0d discarded, highest code %0d)",
                 cycle, ch, run.hits, run.discarded, highest[ch][idle]);
      end else begin
        set = new(cycle + 1, cycle + SWAP_LATENCY_MAX, $sformatf("ch%0d calibration failed: %s", ch, fault));
        fail_sets.push_back(set);
        failed[ch] = 1'b1;
        failures++;
        $display("kt_ref_model: cycle %0d: ch%0d calibration run fails: %s", cycle, ch, fault);
      end
      failed_known[ch] = 1'b0;
      model.add_check_window(set.lo, set.hi);
      finished_runs.push_back(run);
      run = null;
    endfunction

    // CAL_STATUS: a field whose change may still be on its way takes either value
    function void read_status(longint unsigned cycle, bit [31:0] data);
      settle(cycle);
      model.count_check();
      if (data[31:12] != 0) model.fail($sformatf("CAL_STATUS %h: bits 31:12 expected 0", data));
      for (int ch = 0; ch < NUM_CH; ch++) begin
        bit in_window = swap_pending[ch] && swap_window[ch].lo <= cycle;
        model.count_check();
        if (!in_window && (data[ch] != calibrated[ch] || data[4 + ch] != bank[ch]))
          model.fail($sformatf("CAL_STATUS ch%0d: calibrated %0d bank %0d, expected %0d and %0d", ch, data[ch],
                               data[4 + ch], calibrated[ch], bank[ch]));
        if (in_window && !((data[ch] == calibrated[ch] && data[4 + ch] == bank[ch]) ||
                           (data[ch] && data[4 + ch] == !bank[ch])))
          model.fail($sformatf("CAL_STATUS ch%0d: calibrated %0d bank %0d during its swap", ch, data[ch], data[4 + ch]));
        if (failed_known[ch] && data[8 + ch] != failed[ch])
          model.fail($sformatf("CAL_STATUS ch%0d: last run failed %0d, expected %0d", ch, data[8 + ch], failed[ch]));
        else if (!failed_known[ch] && data[8 + ch] == failed[ch]) failed_known[ch] = 1'b1;
      end
    endfunction

    // hits of the finished runs of a channel, for the tests
    function int unsigned runs_passed(int ch);
      int unsigned count = 0;
      foreach (finished_runs[i])
        if (finished_runs[i].channel == ch && !finished_runs[i].abandoned &&
            finished_runs[i].hits == (32'd1 << finished_runs[i].log2_hits) &&
            table_fault(finished_runs[i].hist, finished_runs[i].log2_hits, finished_runs[i].max_bin) == "")
          count++;
      return count;
    endfunction

    function void dump_stamps(string path);
      int file;
      file = $fopen(path, "w");
      if (file == 0) begin
        model.fail($sformatf("cannot write %s", path));
        return;
      end
      $fdisplay(file, "channel,response_cycle,code,ts,uncal,clamp,ambiguous");
      for (int ch = 0; ch < NUM_CH; ch++)
        for (int i = 0; i < stamps[ch].size(); i++)
          $fdisplay(file, "%0d,%0d,%0d,%0d,%0d,%0d,%0d", ch, stamps[ch][i].response_cycle, stamps[ch][i].code,
                    stamps[ch][i].ts, stamps[ch][i].uncal, stamps[ch][i].clamp, stamps[ch][i].ambiguous);
      $fclose(file);
    endfunction

    function void dump_tables(string path);
      int file;
      file = $fopen(path, "w");
      if (file == 0) begin
        model.fail($sformatf("cannot write %s", path));
        return;
      end
      $fdisplay(file, "channel,bank,code,fine,highest,active");
      for (int ch = 0; ch < NUM_CH; ch++)
        for (int b = 0; b < 2; b++)
          for (int c = 0; c < CODES; c++)
            $fdisplay(file, "%0d,%0d,%0d,%0d,%0d,%0d", ch, b, c, tables[ch][b][c], highest[ch][b],
                      calibrated[ch] && bank[ch] == b);
      $fclose(file);
    endfunction
  endclass
