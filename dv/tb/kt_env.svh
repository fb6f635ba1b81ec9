// Testbench environment: components, register helpers, result collection and
// the scoreboard's own checks against the macro models' true edges

class kt_tb_cfg;
  string            test_name = "recip_one";
  int unsigned      seed = 1;
  int unsigned      fe_latency = FE_LATENCY_DEFAULT;
  longint unsigned  coarse_preset = 0;
  int unsigned      count_top_preset = 0;
  longint unsigned  spacing_cycles = uint64_t'(SPACING_LIMIT);
  real              period_ps = 10417.0;
  real              drive_ps = 1000.0;
  string            dump_file = "";
endclass

typedef struct {
  kt_result_t       record;
  longint unsigned  cycle;
  int unsigned      reset_gen;
} kt_result_entry_t;

class kt_env;

  kt_tb_cfg          cfg;
  virtual kt_sys_if  sys;
  virtual kt_apb_if  apb_vif;
  virtual kt_axi_if  axi_vif;
  virtual kt_fe_if   fe_vif[NUM_CH];

  kt_ref_model       model;
  kt_monitor         monitor;
  kt_apb_host        host;
  kt_axi_mem         memory;
  kt_fe_model        fe[NUM_CH];
  kt_ch_settings     settings[NUM_CH];
  kt_ring_check      rings;
  kt_mode_check      mode_check;

  int unsigned       checks;
  int unsigned       errors;
  bit                finished;

  // result collection
  bit                collecting;
  bit                servicing;
  int unsigned       poll_cycles = 100;
  kt_result_entry_t  results[NUM_CH][$];
  int unsigned       duplicate_reads[NUM_CH];
  int unsigned       commit_done_seen;
  int unsigned       no_signal_seen[NUM_CH];
  int unsigned       search_from[NUM_CH];
  real               stamp_tolerance_ps = 1500.0;
  bit                check_continuity = 1'b1;
  bit                continuity_strict = 1'b1;
  bit [31:0]         ftb = FTB_RESET;
  bit [31:0]         shadow_ftb = FTB_RESET;
  int unsigned       epoch;
  kt_ch_settings     epoch_settings[NUM_CH][int unsigned];
  bit [31:0]         epoch_ftb[NUM_CH][int unsigned];

  function new(kt_tb_cfg cfg, virtual kt_sys_if sys, virtual kt_apb_if apb_vif, virtual kt_axi_if axi_vif);
    this.cfg = cfg;
    this.sys = sys;
    this.apb_vif = apb_vif;
    this.axi_vif = axi_vif;
  endfunction

  function void build(virtual kt_fe_if fe0, virtual kt_fe_if fe1, virtual kt_fe_if fe2, virtual kt_fe_if fe3);
    fe_vif[0] = fe0;
    fe_vif[1] = fe1;
    fe_vif[2] = fe2;
    fe_vif[3] = fe3;
    model = new(cfg.fe_latency, cfg.coarse_preset, cfg.count_top_preset, cfg.spacing_cycles);
    monitor = new(sys, apb_vif, model);
    kt_fin_feed::model = model;
    kt_fin_feed::sys = sys;
    host = new(apb_vif, sys, cfg.drive_ps);
    memory = new(axi_vif, sys, cfg.drive_ps);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      monitor.fe[ch] = fe_vif[ch];
      fe[ch] = new(ch, fe_vif[ch], sys, uint64_t'(cfg.seed), cfg.fe_latency, cfg.period_ps, cfg.drive_ps);
      settings[ch] = new(ch);
    end
    rings = new(this);
    mode_check = new(this);
  endfunction

  task start();
    fork
      monitor.run();
      host.run();
      memory.run();
      fe[0].run();
      fe[1].run();
      fe[2].run();
      fe[3].run();
      collector();
    join_none
  endtask

  // scoreboard checks of the testbench itself
  function void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endfunction

  function void fail(string what);
    checks++;
    errors++;
    $error("%s", what);
  endfunction

  function void note(string what);
    if (sys.in_reset) $display("[reset] %s", what);
    else $display("[cycle %0d] %s", sys.cycle, what);
  endfunction

  // clock and reset

  task wait_cycles(longint unsigned count);
    for (longint unsigned i = 0; i < count; i++) @(posedge sys.clk);
  endtask

  task wait_until_cycle(longint unsigned cycle);
    do @(negedge sys.clk); while (sys.in_reset || sys.cycle < cycle);
  endtask

  task reset(int unsigned low_cycles = 8, real offset_ps = 3000.0);
    @(posedge sys.clk);
    #(offset_ps);
    sys.rst_ni = 1'b0;
    repeat (low_cycles) @(posedge sys.clk);
    #(cfg.drive_ps);
    sys.rst_ni = 1'b1;
    forget_epochs();
    @(negedge sys.clk);
    while (sys.in_reset) @(negedge sys.clk);
  endtask

  // registers

  task write_reg(bit [11:0] addr, bit [31:0] data, output bit err, input bit [3:0] strb = 4'hF);
    kt_apb_result_t result;
    host.write(addr, data, result, strb);
    err = result.err || result.aborted;
  endtask

  task read_reg(bit [11:0] addr, output bit [31:0] data, output bit err);
    kt_apb_result_t result;
    host.read(addr, result);
    data = result.rdata;
    err = result.err || result.aborted;
  endtask

  task write_expect(bit [11:0] addr, bit [31:0] data, bit expect_err, string what);
    bit err;
    write_reg(addr, data, err);
    check(err == expect_err, $sformatf("%s: write of 0x%08h to 0x%03h gave PSLVERR %0d, expected %0d",
                                       what, data, addr, err, expect_err));
  endtask

  task read_expect(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] data;
    bit err;
    read_reg(addr, data, err);
    check(!err && ((data ^ expected) & mask) == 0,
          $sformatf("%s: read of 0x%03h gave 0x%08h (PSLVERR %0d), expected 0x%08h under mask 0x%08h",
                    what, addr, data, err, expected, mask));
  endtask

  function bit [11:0] ch_reg(int ch, bit [11:0] offset);
    return CH_BASE + CH_STRIDE * 12'(ch) + offset;
  endfunction

  task write_settings(int ch, kt_ch_settings value, output bit err);
    bit e;
    err = 1'b0;
    write_reg(ch_reg(ch, CH_CFG), value.cfg_word(), e);
    err |= e;
    write_reg(ch_reg(ch, CH_SAMPLE), value.sample, e);
    err |= e;
    write_reg(ch_reg(ch, CH_GATE), value.gate, e);
    err |= e;
    write_reg(ch_reg(ch, CH_HOLDOFF), value.holdoff, e);
    err |= e;
    write_reg(ch_reg(ch, CH_TIMEOUT), value.timeout, e);
    err |= e;
    write_reg(ch_reg(ch, CH_NOMINAL_LO), value.nominal[31:0], e);
    err |= e;
    write_reg(ch_reg(ch, CH_NOMINAL_HI), value.nominal[63:32], e);
    err |= e;
    write_reg(ch_reg(ch, CH_BLOCK), value.block, e);
    err |= e;
  endtask

  task set_channel(int ch, kt_ch_settings value);
    bit err;
    write_settings(ch, value, err);
    check(!err, $sformatf("shadow writes of channel %0d accepted", ch));
    settings[ch] = value.copy();
  endtask

  task commit(bit [3:0] mask, bit globals, output bit accepted, output bit [3:0] code,
              output longint unsigned cycle);
    kt_apb_result_t result;
    bit [31:0] data;
    bit err;
    host.write(REG_COMMIT, {27'd0, globals, mask}, result);
    cycle = result.cycle;
    accepted = !result.err && !result.aborted;
    code = 4'd0;
    if (accepted) begin
      epoch++;
      if (globals) ftb = shadow_ftb;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (mask[ch]) begin
          epoch_settings[ch][epoch] = settings[ch].copy();
          epoch_ftb[ch][epoch] = ftb;
        end
      end
    end
    if (!accepted && !result.aborted) begin
      read_reg(REG_COMMIT_ERR, data, err);
      code = data[3:0];
    end
  endtask

  task commit_ok(bit [3:0] mask, bit globals = 1'b0);
    bit accepted;
    bit [3:0] code;
    longint unsigned cycle;
    commit(mask, globals, accepted, code, cycle);
    check(accepted, $sformatf("commit of mask 0x%0h accepted (refused with code %0d)", mask, code));
  endtask

  task wait_not_pending(bit [3:0] mask, longint unsigned max_cycles, string what);
    bit [31:0] data;
    bit err;
    longint unsigned start_cycle;
    start_cycle = sys.cycle;
    forever begin
      read_reg(REG_PENDING, data, err);
      if (!err && (data[3:0] & mask) == 0) break;
      if (sys.cycle - start_cycle > max_cycles) begin
        fail($sformatf("%s: PENDING still 0x%0h after %0d cycles", what, data[3:0], max_cycles));
        break;
      end
      wait_cycles(50);
    end
  endtask

  task enable_irq(bit [31:0] mask);
    bit err;
    write_reg(REG_IRQ_EN, mask, err);
    check(!err, "IRQ_EN write accepted");
  endtask

  // result collection, driven by irq_o with a slow poll as a fallback

  task read_window(int ch, output kt_result_t record, output bit err);
    bit [31:0] word;
    bit e;
    bit [RESULT_W-1:0] bits;
    err = 1'b0;
    for (int i = 0; i < RESULT_WORDS; i++) begin
      read_reg(ch_reg(ch, CH_RESULT + 12'(4 * i)), word, e);
      err |= e;
      bits[32*i +: 32] = word;
    end
    record = bits;
  endtask

  task collector();
    bit [31:0] status;
    bit [31:0] clear;
    bit err;
    int unsigned quiet;
    kt_result_t record;
    kt_result_entry_t entry;
    quiet = 0;
    forever begin
      servicing = 1'b0;
      @(negedge sys.clk);
      if (!collecting || sys.in_reset) continue;
      if (apb_vif.irq !== 1'b1 && quiet < poll_cycles) begin
        quiet++;
        continue;
      end
      quiet = 0;
      servicing = 1'b1;
      read_reg(REG_STATUS, status, err);
      if (err) continue;
      clear = status & 32'h0000_0FF1;
      if (clear == 0) continue;
      write_reg(REG_STATUS, clear, err);
      if (status[ST_COMMIT_DONE]) commit_done_seen++;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (status[ST_NO_SIGNAL_LSB + ch]) no_signal_seen[ch]++;
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!status[ST_RESULT_LSB + ch]) continue;
        read_window(ch, record, err);
        if (err) continue;
        if (results[ch].size() != 0 && results[ch][$].record == record
            && results[ch][$].reset_gen == sys.reset_count) begin
          duplicate_reads[ch]++;
          continue;
        end
        entry.record = record;
        entry.cycle = sys.cycle;
        entry.reset_gen = sys.reset_count;
        results[ch].push_back(entry);
        note($sformatf("result ch %0d: %s", ch, describe_result(record)));
        check_result(ch, results[ch].size() - 1);
      end
    end
  endtask

  function string describe_result(kt_result_t record);
    return $sformatf("epoch %0d gate %0d samples %0d flags 0x%03h dn %0d dt %0d open 0x%016h f %0.9g",
                     record.epoch, record.gate, record.samples, record.header.flags,
                     record.delta_count, record.delta_time, record.open_ts, $bitstoreal(record.value0));
  endfunction

  // waits until channel ch has `count` results beyond `have`
  task wait_results(int ch, int unsigned count, longint unsigned max_cycles, string what);
    longint unsigned start_cycle;
    int unsigned target;
    target = count;
    start_cycle = sys.cycle;
    while (results[ch].size() < target) begin
      if (sys.cycle - start_cycle > max_cycles) begin
        fail($sformatf("%s: channel %0d has %0d results after %0d cycles, expected %0d",
                       what, ch, results[ch].size(), max_cycles, target));
        break;
      end
      wait_cycles(20);
    end
  endtask

  // the scoreboard's own view of a result, from the macro's true edges

  function int find_capture(int ch, bit [63:0] stamp, int unsigned reset_gen, output real distance_ps);
    int best;
    real best_distance;
    real distance;
    longint signed diff;
    best = -1;
    best_distance = 1.0e30;
    for (int i = int'(search_from[ch]); i < fe[ch].captures.size(); i++) begin
      if (fe[ch].captures[i].cal || fe[ch].captures[i].reset_gen != reset_gen) continue;
      if (fe[ch].captures[i].in_reset) continue;
      diff = longint'(stamp - fe[ch].true_stamp(fe[ch].captures[i]));
      distance = real'(diff) * cfg.period_ps / 65536.0;
      if (distance < 0.0) distance = -distance;
      if (distance < best_distance) begin
        best_distance = distance;
        best = i;
      end else if (best >= 0 && distance > best_distance + 1.0e6) begin
        break;
      end
    end
    distance_ps = best_distance;
    return best;
  endfunction

  function void check_result(int ch, int index);
    kt_result_t        record;
    kt_result_t        previous;
    kt_result_flags_t  flags;
    kt_result_flags_t  previous_flags;
    int                open_index;
    int                close_index;
    real               open_distance;
    real               close_distance;
    longint unsigned   true_count;
    int unsigned       stamps;
    real               p;
    real               expected;
    real               value0;
    real               value1;
    real               nominal;
    real               deviation;
    real               seen_deviation;
    real               true_span_ps;
    string             where;
    kt_ch_settings     used;
    bit [31:0]         used_ftb;

    record = results[ch][index].record;
    flags = record.header.flags;
    where = $sformatf("channel %0d epoch %0d gate %0d", ch, record.epoch, record.gate);

    check(record.header.kind == RESULT_GATE && record.header.channel == 2'(ch)
          && record.header.spare_low == 0 && record.header.spare_high == 0 && flags.spare == 0,
          $sformatf("%s: header 0x%08h", where, record.header));
    used = settings_of(ch, record.epoch);
    if (used == null) begin
      fail($sformatf("%s: result of an epoch that never named this channel", where));
      return;
    end
    used_ftb = epoch_ftb[ch][record.epoch];
    check(record.header.mode == used.mode, $sformatf("%s: mode %0d in the header", where, record.header.mode));
    if (used.mode != 3'd0) begin
      mode_check.check(ch, index, used, used_ftb);
      return;
    end

    // a gate of one stamp: its own samples and open_ts, zero values
    if (flags.no_data) begin
      check(record.samples == 1 && record.value0 == 0 && record.value1 == 0 && record.deviation == 0
            && record.delta_count == 0 && record.delta_time == 0,
            $sformatf("%s: no-data result with samples %0d and nonzero values", where, record.samples));
      open_index = find_capture(ch, record.open_ts, results[ch][index].reset_gen, open_distance);
      check(open_index >= 0 && open_distance <= stamp_tolerance_ps,
            $sformatf("%s: no-data opening stamp 0x%016h is %0.1f ps from the nearest true edge", where,
                      record.open_ts, open_distance));
      return;
    end
    if (record.header.mode == 3'd1) begin
      check_regression(ch, index);
      return;
    end
    check(record.samples >= 2, $sformatf("%s: %0d samples without no-data", where, record.samples));
    check(record.delta_count[63:48] == 0, $sformatf("%s: delta_count above 48 bits", where));

    // arithmetic, recomputed in floating point
    p = real'(record.delta_count) * real'(used_ftb) * 65536.0;
    value0 = $bitstoreal(record.value0);
    value1 = $bitstoreal(record.value1);
    if (record.delta_time != 0 && record.delta_count != 0) begin
      expected = p / real'(record.delta_time);
      check(value0 > 0.0 && (value0 - expected) / expected < 1.0e-12 && (expected - value0) / expected < 1.0e-12,
            $sformatf("%s: value0 %0.17g, expected %0.17g", where, value0, expected));
      check(value1 > 0.0 && (value1 * expected - 1.0) < 1.0e-12 && (1.0 - value1 * expected) < 1.0e-12,
            $sformatf("%s: value1 %0.17g, expected %0.17g", where, value1, 1.0 / expected));
      nominal = real'(used.nominal) / 65536.0;
      if (nominal > 0.0 && !flags.saturated) begin
        deviation = (expected / nominal - 1.0) * 281474976710656.0;
        seen_deviation = real'($signed(record.deviation));
        check(seen_deviation - deviation < 512.0 + 1.0e-9 * (deviation < 0 ? -deviation : deviation)
              && deviation - seen_deviation < 512.0 + 1.0e-9 * (deviation < 0 ? -deviation : deviation),
              $sformatf("%s: deviation %0d, expected about %0.1f", where, $signed(record.deviation), deviation));
      end
    end else if (record.delta_count == 0) begin
      check(record.value0 == 64'h0 && record.value1 == 64'h7FF0_0000_0000_0000,
            $sformatf("%s: dn = 0 but value0 0x%016h value1 0x%016h", where, record.value0, record.value1));
    end

    // opening and closing stamps against the true edges
    open_index = find_capture(ch, record.open_ts, results[ch][index].reset_gen, open_distance);
    close_index = find_capture(ch, record.open_ts + record.delta_time, results[ch][index].reset_gen, close_distance);
    check(open_index >= 0 && open_distance <= stamp_tolerance_ps,
          $sformatf("%s: opening stamp 0x%016h is %0.1f ps from the nearest true edge", where, record.open_ts, open_distance));
    check(close_index >= 0 && close_distance <= stamp_tolerance_ps,
          $sformatf("%s: closing stamp is %0.1f ps from the nearest true edge", where, close_distance));
    if (open_index >= 0 && close_index >= open_index && open_distance <= stamp_tolerance_ps
        && close_distance <= stamp_tolerance_ps) begin
      true_count = (fe[ch].captures[close_index].count - fe[ch].captures[open_index].count) & 64'hFFFF_FFFF_FFFF;
      check(record.delta_count == true_count,
            $sformatf("%s: delta_count %0d, true events %0d", where, record.delta_count, true_count));
      stamps = 0;
      // captures of triggered arms take no part in the channel's own gates
      for (int i = open_index; i <= close_index; i++) begin
        if (fe[ch].captures[i].cal) continue;
        if (model.channels[ch].triggered_arm_at(fe[ch].captures[i].arm_cycle)) continue;
        stamps++;
      end
      check(record.samples == stamps, $sformatf("%s: samples %0d, true captures in the gate %0d", where, record.samples, stamps));
      true_span_ps = fe[ch].captures[close_index].edge_ps - fe[ch].captures[open_index].edge_ps;
      if (record.delta_count != 0 && true_span_ps > 0.0) begin
        expected = real'(true_count) * real'(used_ftb) * cfg.period_ps / true_span_ps;
        check((value0 - expected) / expected <= 2.0 * stamp_tolerance_ps / true_span_ps
              && (expected - value0) / expected <= 2.0 * stamp_tolerance_ps / true_span_ps,
              $sformatf("%s: value0 %0.12g Hz, true rate %0.12g Hz", where, value0, expected));
      end
      search_from[ch] = open_index;
    end

    // gates follow one another without dead time
    if (check_continuity && index > 0 && results[ch][index-1].reset_gen == results[ch][index].reset_gen) begin
      previous = results[ch][index-1].record;
      previous_flags = previous.header.flags;
      // Time interval results hold the extreme intervals in open_ts and
      // delta_time, and a regression result holds its residual in delta_time.
      if (!previous_flags.partial && !previous_flags.no_signal && !previous_flags.short_gate
          && !previous_flags.no_data && !flags.gap && previous.header.mode != 3'd1
          && previous.header.mode != 3'd3 && previous.header.mode != 3'd4
          && (continuity_strict || (record.epoch == previous.epoch && record.gate == previous.gate + 1))) begin
        check(record.open_ts == previous.open_ts + previous.delta_time,
              $sformatf("%s: opens at 0x%016h, previous gate closed at 0x%016h", where, record.open_ts,
                        previous.open_ts + previous.delta_time));
        if (record.epoch == previous.epoch) begin
          check(record.gate == previous.gate + 1, $sformatf("%s: follows gate %0d", where, previous.gate));
        end else begin
          check(record.gate == 0, $sformatf("%s: first gate of a new epoch", where));
        end
      end
    end
  endfunction

  extern function void check_regression(int ch, int index);

  // settings of the epoch a result belongs to, as the test committed them
  function kt_ch_settings settings_of(int ch, int unsigned result_epoch);
    if (epoch_settings[ch].exists(result_epoch)) return epoch_settings[ch][result_epoch];
    return null;
  endfunction

  function void forget_epochs();
    epoch = 0;
    ftb = FTB_RESET;
    shadow_ftb = FTB_RESET;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      epoch_settings[ch].delete();
      epoch_ftb[ch].delete();
    end
  endfunction

  // end of test

  task finish();
    int file;
    if (finished) return;
    finished = 1'b1;
    collecting = 1'b0;
    model.final_check();
    if (model.reach.num() > 0) begin
      string line = "model cases reached:";
      foreach (model.reach[name]) line = {line, $sformatf(" %s %0d", name, model.reach[name])};
      note(line);
    end
    check(memory.rule_violations == 0 && memory.idle_violations == 0
          && (!memory.expect_idle || memory.bytes_written() == 0),
          $sformatf("AXI port silent and within the rules over %0d cycles", memory.checked_cycles));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      check(fe[ch].violation_count == 0, $sformatf("macro %0d protocol kept", ch));
    end
    if (cfg.dump_file != "") begin
      file = $fopen(cfg.dump_file, "w");
      if (file == 0) begin
        fail($sformatf("cannot write %s", cfg.dump_file));
      end else begin
        $fdisplay(file, "channel,reset,in_reset,arm_cycle,sample_cycle,edge_ps,elapsed_ps,code,count,fall,cal,late");
        for (int ch = 0; ch < NUM_CH; ch++) fe[ch].dump(file);
        $fclose(file);
      end
    end
    $display("%s", monitor.summary());
    if (!memory.expect_idle) $display("  rings: %s", rings.summary());
    $display("  APB host: %0d accesses, %0d abandoned at a reset", host.access_count, host.abort_count);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      $display("  macro %0d: %0d captures (%0d late, %0d with bubbles), %0d empty, %0d ignored disarms, %0d results",
               ch, fe[ch].capture_count, fe[ch].late_count, fe[ch].bubble_count, fe[ch].empty_count,
               fe[ch].ignored_disarm_count, results[ch].size());
    end
    $display("SCOREBOARD %s model checks=%0d errors=%0d, testbench checks=%0d errors=%0d, assertion errors=%0d",
             cfg.test_name, model.checks, model.errors, checks, errors, assertion_errors);
    model.checks += checks + model.stream.checks;
    model.errors += model.stream.errors;
    model.errors += errors + assertion_errors;
    model.report(cfg.test_name);
    $finish;
  endtask

  task watchdog(longint unsigned cycles);
    fork
      begin
        for (longint unsigned i = 0; i < cycles; i++) @(posedge sys.clk);
        if (!finished) begin
          fail($sformatf("watchdog: test still running after %0d cycles", cycles));
          finish();
        end
      end
    join_none
  endtask

endclass
