// Calibration engine: run schedule, calibration arms, histogram, tables, swap and status

  localparam int CODES = 257;
  localparam int ST_CAL_DONE = 12;
  localparam int ST_CAL_FAIL = 13;
  localparam int G_CAL_CTRL = 1;
  localparam int G_CAL_INTERVAL = 2;
  localparam int G_CAL_TIMEOUT = 3;
  localparam int G_CAL_MAXBIN = 4;

  // cycles of a run, counted from its start or from the response of its last hit
  localparam longint unsigned CAL_CLEAR_CYCLES = 256;
  localparam longint unsigned CAL_SEEN_DELAY = 3;
  localparam longint unsigned CAL_SWAP_DELAY = 264;
  localparam longint unsigned CAL_END_DELAY = 266;

  // outcomes as CAL_STATUS bits 14:12 give them; 0 is no run since reset
  localparam int CAL_SWAPPED = 1;
  localparam int CAL_TIMED_OUT = 2;
  localparam int CAL_ABANDONED = 3;
  localparam int CAL_RANGE = 4;
  localparam int CAL_TOTAL = 5;
  localparam int CAL_GAP = 6;
  localparam int CAL_WIDE = 7;

  typedef bit [16:0] fine_table_t[CODES];

  // a stamp as the model predicted it, for scoring against true edge times
  typedef struct {
    longint unsigned response_cycle;
    int code;
    bit [63:0] ts;
    bit uncal;
    bit clamp;
  } stamp_log_t;

  // table entry of code c: the center of its bin, floor((2 cum(c-1) + h(c)) 2^16 / (2H))
  function automatic void build_table(int unsigned hist[CODES], int log2_hits, output fine_table_t entries,
                                      output int highest);
    longint unsigned cum;
    cum = 0;
    highest = -1;
    for (int c = 0; c < CODES; c++) entries[c] = '0;
    for (int c = 0; c < 256; c++) begin
      if (hist[c] != 0) highest = c;
      entries[c] = 17'(((2 * cum + longint'(hist[c])) << 16) >> (log2_hits + 1));
      cum += longint'(hist[c]);
    end
  endfunction

  // the checks in their order; CAL_SWAPPED when every one passes
  function automatic int table_outcome(int unsigned hist[CODES], bit overrange, int log2_hits,
                                       longint unsigned max_bin);
    longint unsigned total;
    int lowest;
    int highest;
    if (overrange) return CAL_RANGE;
    total = 0;
    lowest = -1;
    highest = -1;
    for (int c = 0; c < 256; c++) begin
      total += longint'(hist[c]);
      if (hist[c] != 0) begin
        if (lowest < 0) lowest = c;
        highest = c;
      end
    end
    if (total != (64'd1 << log2_hits)) return CAL_TOTAL;
    for (int c = lowest; c <= highest; c++) if (hist[c] == 0) return CAL_GAP;
    for (int c = 0; c < 256; c++) if (longint'(hist[c]) > max_bin) return CAL_WIDE;
    return CAL_SWAPPED;
  endfunction

  class kt_ref_cal_run;
    int channel;
    int log2_hits;
    longint unsigned max_bin;
    longint unsigned start;
    longint unsigned timeout_at;
    longint unsigned abandon_at = NEVER;
    bit aborted;
    longint unsigned last_hit = NEVER;
    longint unsigned end_cycle = NEVER;
    int unsigned hist[CODES];
    longint unsigned seen[$];
    int codes[$];
    bit overrange;
    int outcome;
    int unsigned arms;
    int unsigned empties;
    int unsigned discarded;

    function bit complete();
      return seen.size() == (1 << log2_hits);
    endfunction

    // hits that kt_calib has counted by the end of this cycle; seen rises
    function int unsigned counted_by(longint unsigned cycle);
      int low = 0;
      int high = seen.size();
      while (low < high) begin
        int middle = (low + high) / 2;
        if (seen[middle] <= cycle) low = middle + 1;
        else high = middle;
      end
      return low;
    endfunction
  endclass

  // a swap, for the lookups of stamps with this response cycle or later
  typedef struct {
    longint unsigned from;
    bit bank;
    int top;
  } cal_swap_t;

  // one change of CAL_STATUS, read from its cycle on
  typedef struct {
    longint unsigned from;
    bit [31:0] value;
  } cal_status_t;

  class kt_ref_calib;
    kt_ref_model model;

    fine_table_t tables[NUM_CH][2];
    cal_swap_t swaps_of[NUM_CH][$];
    bit [31:0] status_now;
    cal_status_t status_changes[$];

    kt_ref_cal_run run;
    kt_ref_cal_run finished_runs[$];
    int last_channel;
    bit rise_pending;
    longint unsigned rise_cycle;
    bit started_before;
    longint unsigned last_start;
    longint unsigned checked;

    kt_ref_event done_sets[$];
    kt_ref_event fail_sets[$];
    stamp_log_t stamps[NUM_CH][$];
    bit log_stamps;
    int unsigned swaps;
    int unsigned failures;

    function new(kt_ref_model model);
      this.model = model;
      log_stamps = 1'b0;
      clear(0);
    endfunction

    function void clear(longint unsigned cycle);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        swaps_of[ch].delete();
        stamps[ch].delete();
      end
      status_now = '0;
      status_changes.delete();
      status_changes.push_back('{from: 0, value: 32'h0});
      run = null;
      finished_runs.delete();
      last_channel = NUM_CH - 1;
      rise_pending = 1'b0;
      started_before = 1'b0;
      checked = cycle;
      done_sets.delete();
      fail_sets.delete();
      swaps = 0;
      failures = 0;
    endfunction

    // run schedule

    function bit enabled_at(longint unsigned cycle);
      bit [31:0] cal_ctrl = model.global_read_active(G_CAL_CTRL, cycle);
      return cal_ctrl[0];
    endfunction

    // A global commit that sets bit 0 makes a run due from the cycle after it.
    function void globals_committed(longint unsigned cycle);
      if (!enabled_at(cycle) && enabled_at(cycle + 1) && !rise_pending) begin
        rise_pending = 1'b1;
        rise_cycle = cycle + 1;
      end
    endfunction

    function longint unsigned due_from();
      longint unsigned due = NEVER;
      if (rise_pending) due = rise_cycle;
      if (started_before)
        due = min_cycle(due, last_start + longint'(model.global_read_active(G_CAL_INTERVAL, checked + 1)));
      return due;
    endfunction

    function int next_channel(longint unsigned cycle);
      for (int i = 1; i <= NUM_CH; i++) begin
        int ch = (last_channel + i) % NUM_CH;
        if (model.eligible_at(ch, cycle)) return ch;
      end
      return -1;
    endfunction

    // The next cycle in which the engine acts, given that every channel has
    // been stepped up to but not including channel_next.
    function longint unsigned next_event(longint unsigned channel_next);
      longint unsigned cycle;
      if (run != null) return run_end_candidate();
      cycle = max_cycle(due_from(), checked + 1);
      if (cycle == NEVER) return NEVER;
      return cycle <= channel_next ? cycle : NEVER;
    endfunction

    // the cycle in which the run in progress ends, as far as known now
    function longint unsigned run_end_candidate();
      longint unsigned cycle = run.abandon_at;
      if (run.complete()) cycle = min_cycle(cycle, run.last_hit + CAL_END_DELAY);
      else cycle = min_cycle(cycle, run.timeout_at);
      return cycle;
    endfunction

    function void step(longint unsigned cycle, longint unsigned channel_next);
      if (run != null) begin
        finish_run(cycle);
        return;
      end

      // A due run waits for bit 0 and a running channel. Neither can change
      // before the next channel step or global commit, so skip to there.
      if (enabled_at(cycle) && next_channel(cycle) >= 0) begin
        start_run(cycle);
      end else begin
        checked = cycle;
        if (channel_next != NEVER && channel_next > cycle) checked = channel_next - 1;
        if (model.global_active_from > cycle && model.global_active_from - 1 < checked)
          checked = model.global_active_from - 1;
        if (channel_next == NEVER) checked = max_cycle(cycle, model.now);
      end
    endfunction

    function void start_run(longint unsigned cycle);
      bit [31:0] cal_ctrl = model.global_read_active(G_CAL_CTRL, cycle);
      longint unsigned timeout = longint'(model.global_read_active(G_CAL_TIMEOUT, cycle));
      run = new();
      run.channel = next_channel(cycle);
      run.log2_hits = int'(cal_ctrl[12:8]);
      if (run.log2_hits < 12) run.log2_hits = 12;
      if (run.log2_hits > 20) run.log2_hits = 20;
      run.max_bin = longint'(model.global_read_active(G_CAL_MAXBIN, cycle));
      run.start = cycle;
      run.timeout_at = cycle + (timeout == 0 ? 1 : timeout);
      rise_pending = 1'b0;
      started_before = 1'b1;
      last_start = cycle;
      last_channel = run.channel;
      checked = cycle;
      status_now[20] = 1'b1;
      status_now[17:16] = 2'(run.channel);
      status_changes.push_back('{from: cycle + 1, value: status_now});
      if (model.trace)
        $display("kt_ref_model: %0d calibration run on ch%0d, 2^%0d hits", cycle, run.channel, run.log2_hits);
    endfunction

    function void finish_run(longint unsigned cycle);
      kt_ref_event set;
      int ch = run.channel;
      if (run.abandon_at <= cycle) run.outcome = CAL_ABANDONED;
      else if (!run.complete()) run.outcome = CAL_TIMED_OUT;
      run.end_cycle = cycle;
      if (run.outcome == CAL_ABANDONED && swaps_of[ch].size() > 0 && swaps_of[ch][$].from > cycle)
        void'(swaps_of[ch].pop_back());

      status_now[20] = 1'b0;
      status_now[14:12] = 3'(run.outcome);
      if (run.outcome == CAL_SWAPPED) begin
        status_now[ch] = 1'b1;
        status_now[4 + ch] = !status_now[4 + ch];
        status_now[8 + ch] = 1'b0;
        set = new(cycle + 1, cycle + 1, $sformatf("ch%0d calibration done", ch));
        done_sets.push_back(set);
        swaps++;
      end else if (run.outcome != CAL_ABANDONED) begin
        status_now[8 + ch] = 1'b1;
        set = new(cycle + 1, cycle + 1, $sformatf("ch%0d calibration failed (outcome %0d)", ch, run.outcome));
        fail_sets.push_back(set);
        failures++;
      end
      status_changes.push_back('{from: cycle + 1, value: status_now});
      if (set != null) model.add_check_window(set.lo, set.hi);
      $display("kt_ref_model: cycle %0d: ch%0d calibration run from cycle %0d ends with outcome %0d%s, %0d of %0d hits, %0d arms (%0d empty)",
               cycle, ch, run.start, run.outcome, run.aborted ? " by cal_abort" : "", run.seen.size(),
               1 << run.log2_hits, run.arms, run.empties);
      finished_runs.push_back(run);
      run = null;
      checked = cycle;
    endfunction

    // channel side

    // the run in progress, or the one that ended last
    function kt_ref_cal_run latest();
      if (run != null) return run;
      if (finished_runs.size() != 0) return finished_runs[$];
      return null;
    endfunction

    // cal_want of a channel in a cycle. The engine steps ahead of the channels
    // within a cycle, so a slot may ask about the cycle in which a run ended.
    // cal_want is still high in the cycle in which a run times out.
    function bit want(int ch, longint unsigned cycle);
      kt_ref_cal_run last = latest();
      if (last == null || last.channel != ch) return 1'b0;
      if (cycle < last.start + CAL_CLEAR_CYCLES + 1) return 1'b0;
      if (cycle > last.timeout_at || cycle >= last.abandon_at || cycle > last.end_cycle) return 1'b0;
      return last.counted_by(cycle - 1) < (1 << last.log2_hits);
    endfunction

    // a run on this channel whose cal_want may still be high, so its slots must be stepped
    function bit collecting(int ch);
      kt_ref_cal_run last = latest();
      if (last == null || last.channel != ch) return 1'b0;
      return last.end_cycle == NEVER || last.end_cycle + 8 >= model.now;
    endfunction

    function void note_arm(int ch);
      if (run != null && run.channel == ch) run.arms++;
    endfunction

    // A stop abandons the channel's run: with cal_abort in the stop's cycle
    // when a calibration arm is outstanding, else when its enable reads 0.
    function void channel_stopped(int ch, longint unsigned cycle, bit arm_outstanding);
      if (run == null || run.channel != ch || run.abandon_at != NEVER) return;
      run.abandon_at = arm_outstanding ? cycle : cycle + 1;
      run.aborted = arm_outstanding;
    endfunction

    // the response to a calibration arm, in cycle a + 2 + FE_LATENCY
    function void response(int ch, longint unsigned cycle, bit empty, bit [255:0] taps);
      int code;
      longint unsigned seen_at = cycle + CAL_SEEN_DELAY;
      if (run == null || run.channel != ch) return;
      if (empty) begin
        run.empties++;
        return;
      end
      if (run.complete() || seen_at >= run.timeout_at || seen_at >= run.abandon_at) begin
        run.discarded++;
        return;
      end
      code = popcount256(taps);
      if (code < 256) run.hist[code]++;
      else run.overrange = 1'b1;
      run.seen.push_back(seen_at);
      run.codes.push_back(code);
      if (run.complete()) complete_run(cycle);
    endfunction

    // the H-th hit: the table is built, checked and, if good, swapped in
    function void complete_run(longint unsigned cycle);
      int ch = run.channel;
      bit idle;
      int top;
      run.last_hit = cycle;
      run.outcome = table_outcome(run.hist, run.overrange, run.log2_hits, run.max_bin);
      idle = swaps_of[ch].size() == 0 ? 1'b1 : !swaps_of[ch][$].bank;
      build_table(run.hist, run.log2_hits, tables[ch][idle], top);
      if (run.outcome == CAL_GAP)
        for (int c = 1; c < top; c++)
          if (run.hist[c] == 0)
            $display("kt_ref_model: cycle %0d: ch%0d calibration run has no hit at code %0d (%0d and %0d beside it)",
                     cycle, ch, c, run.hist[c-1], run.hist[c+1]);
      if (run.outcome == CAL_SWAPPED)
        swaps_of[ch].push_back('{from: cycle + CAL_SWAP_DELAY, bank: idle, top: top});
    endfunction

    // fine value of a measurement response in cycle r
    function void lookup(int ch, int code, longint unsigned cycle, output bit [16:0] fine, output bit uncal,
                         output bit clamp);
      int chosen = -1;
      for (int i = 0; i < swaps_of[ch].size(); i++) if (swaps_of[ch][i].from <= cycle) chosen = i;
      if (chosen < 0) begin
        clamp = code * NOMINAL_STEP >= FULL_PERIOD;
        fine = clamp ? 17'(FULL_PERIOD) : 17'(code * NOMINAL_STEP);
        uncal = 1'b1;
        return;
      end
      uncal = 1'b0;
      clamp = code > swaps_of[ch][chosen].top;
      fine = clamp ? 17'(FULL_PERIOD) : tables[ch][swaps_of[ch][chosen].bank][code];
    endfunction

    function void note_stamp(int ch, longint unsigned cycle, int code, bit [63:0] ts, bit uncal, bit clamp);
      stamp_log_t entry;
      if (!log_stamps) return;
      entry.response_cycle = cycle;
      entry.code = code;
      entry.ts = ts;
      entry.uncal = uncal;
      entry.clamp = clamp;
      stamps[ch].push_back(entry);
    endfunction

    // registers

    function void read_status(longint unsigned cycle, bit [31:0] data);
      bit [31:0] expected = 32'h0;
      foreach (status_changes[i]) if (status_changes[i].from <= cycle) expected = status_changes[i].value;
      model.compare32($sformatf("CAL_STATUS in cycle %0d", cycle), data, expected);
    endfunction

    // queries for the tests

    function bit calibrated(int ch);
      return swaps_of[ch].size() != 0;
    endfunction

    function bit active_bank(int ch);
      return swaps_of[ch][$].bank;
    endfunction

    function int top_code(int ch);
      return swaps_of[ch][$].top;
    endfunction

    function int unsigned runs_with(int outcome);
      int unsigned count = 0;
      foreach (finished_runs[i]) if (finished_runs[i].outcome == outcome) count++;
      return count;
    endfunction

    function void dump_tables(string path);
      int file;
      file = $fopen(path, "w");
      if (file == 0) begin
        model.fail($sformatf("cannot write %s", path));
        return;
      end
      $fdisplay(file, "channel,bank,code,fine");
      for (int ch = 0; ch < NUM_CH; ch++)
        for (int b = 0; b < 2; b++)
          for (int c = 0; c < CODES; c++) $fdisplay(file, "%0d,%0d,%0d,%0d", ch, b, c, tables[ch][b][c]);
      $fclose(file);
    endfunction

    function void dump_stamps(string path);
      int file;
      file = $fopen(path, "w");
      if (file == 0) begin
        model.fail($sformatf("cannot write %s", path));
        return;
      end
      $fdisplay(file, "channel,response_cycle,code,ts,uncal,clamp");
      for (int ch = 0; ch < NUM_CH; ch++)
        for (int i = 0; i < stamps[ch].size(); i++)
          $fdisplay(file, "%0d,%0d,%0d,%0d,%0d,%0d", ch, stamps[ch][i].response_cycle, stamps[ch][i].code,
                    stamps[ch][i].ts, stamps[ch][i].uncal, stamps[ch][i].clamp);
      $fclose(file);
    endfunction
  endclass
