// Self-test of the reference model's stream merge, ring check, mode values and statistics blocks
module tb_kt_ref_stream;
  import kt_ref_arith_pkg::*;
  import kt_ref_pkg::*;

  int unsigned checks = 0;
  int unsigned errors = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  task automatic check_bits(string what, bit [63:0] seen, bit [63:0] expected);
    check(seen === expected, $sformatf("%s: expected %h, seen %h", what, expected, seen));
  endtask

  function automatic bit near(real seen, real expected);
    real diff = seen - expected;
    if (diff < 0.0) diff = -diff;
    return diff <= 1.0e-12 * (expected < 0.0 ? -expected : expected) + 1.0e-300;
  endfunction

  function automatic srec_t record(bit [1:0] kind, bit [1:0] ch, bit [63:0] ts, bit [47:0] count, bit [3:0] flags,
                                   bit [7:0] epoch);
    srec_t rec;
    rec.kind = kind;
    rec.channel = ch;
    rec.time_stamp = ts;
    rec.count = count;
    rec.flags = flags;
    rec.epoch = epoch;
    rec.position = 0;
    rec.cycle = 0;
    return rec;
  endfunction

  // the packed layout against kt_pkg's record type
  task automatic layout_case();
    kt_pkg::kt_srec_t from_package;
    srec_t rec = record(SREC_STATUS, 3, 64'h0123_4567_89AB_CDEF, 48'hFEDC_BA98_7654, 4'b0011, 8'hA5);
    from_package.time_stamp = rec.time_stamp;
    from_package.count = rec.count;
    from_package.kind = kt_pkg::SREC_STATUS;
    from_package.channel = 2'd3;
    from_package.flags = 4'b0011;
    from_package.epoch = 8'hA5;
    check(srec_pack(rec) == 128'(from_package), "stream record packs as kt_srec_t");
    check(srec_pack(srec_unpack(srec_pack(rec))) == srec_pack(rec), "stream record unpacks");
    check(srec_pack(rec)[119:112] == 8'b0011_1110, "byte 14 holds type, channel and flags");
  endtask

  // merge order: time, then channel, then position; a marker right after its switch record
  task automatic merge_case();
    kt_ref_stream stream = new();
    srec_t expected[$];
    stream.stamp(1, 64'h100, 48'd5, 1'b1, 1'b0, 1'b0, 1'b0, 32'd7, 0);
    stream.stamp(0, 64'h100, 48'd9, 1'b1, 1'b0, 1'b1, 1'b0, 32'd8, 0);
    stream.marker(0, 64'h100, 32'd8, 1'b0, 0);
    stream.status(2, 64'h0F0, 48'd3, 1'b1, 32'd7, 0);
    stream.stamp(1, 64'h180, 48'd6, 1'b1, 1'b1, 1'b0, 1'b1, 32'd7, 0);
    expected.push_back(record(SREC_STATUS, 2, 64'h0F0, 48'd3, 4'b0011, 8'd7));
    expected.push_back(record(SREC_STAMP, 0, 64'h100, 48'd9, 4'b0101, 8'd8));
    expected.push_back(record(SREC_MARKER, 0, 64'h100, 48'd8, 4'b0000, 8'd8));
    expected.push_back(record(SREC_STAMP, 1, 64'h100, 48'd5, 4'b0001, 8'd7));
    expected.push_back(record(SREC_STAMP, 1, 64'h180, 48'd6, 4'b1011, 8'd7));
    foreach (expected[i]) stream.check_record(srec_pack(expected[i]), longint'(i));
    stream.check_drained("merge order");
    check(stream.errors == 0, $sformatf("merge order: %0d mismatches", stream.errors));
  endtask

  // across the 2^64 wrap the later time is numerically smaller
  task automatic wrap_case();
    kt_ref_stream stream = new();
    stream.stamp(0, 64'h10, 48'd2, 1'b0, 1'b0, 1'b0, 1'b0, 32'd1, 0);
    stream.stamp(3, 64'hFFFF_FFFF_FFFF_FFF0, 48'd1, 1'b0, 1'b0, 1'b0, 1'b0, 32'd1, 0);
    stream.marker(2, 64'hFFFF_FFFF_FFFF_FFF0, 32'h1234_5678, 1'b1, 0);
    stream.check_record(srec_pack(record(SREC_MARKER, 2, 64'hFFFF_FFFF_FFFF_FFF0, 48'h1234_5678, 4'b0001,
                                         8'h78)), 0);
    stream.check_record(srec_pack(record(SREC_STAMP, 3, 64'hFFFF_FFFF_FFFF_FFF0, 48'd1, 4'b0000, 8'd1)), 1);
    stream.check_record(srec_pack(record(SREC_STAMP, 0, 64'h10, 48'd2, 4'b0000, 8'd1)), 2);
    stream.check_drained("wrap");
    check(stream.errors == 0, $sformatf("merge across the wrap: %0d mismatches", stream.errors));
  endtask

  function automatic kt_ref_stream four_records();
    kt_ref_stream stream = new();
    for (int i = 0; i < 4; i++) begin
      longint unsigned time_stamp = 100 * (longint'(i) + 1);
      stream.stamp(i % 2, time_stamp, 48'(i), 1'b0, 1'b0, 1'b0, 1'b0, 32'(i + 1), 0);
    end
    return stream;
  endfunction

  function automatic bit [127:0] nth(int i);
    longint unsigned time_stamp = 100 * (longint'(i) + 1);
    return srec_pack(record(SREC_STAMP, 2'(i % 2), time_stamp, 48'(i), 4'b0000, 8'(i + 1)));
  endfunction

  // an overflow record stands for a run of lost records and carries the last one's fields
  task automatic overflow_cases();
    kt_ref_stream stream;
    stream = four_records();
    stream.check_record(nth(0), 0);
    stream.check_record(srec_pack(record(SREC_OVERFLOW, 0, 64'd300, 48'd2, 4'b0000, 8'd3)), 1);
    stream.check_record(nth(3), 2);
    stream.check_drained("overflow");
    check(stream.errors == 0 && stream.lost == 2, $sformatf("overflow of two: %0d mismatches, %0d lost",
                                                           stream.errors, stream.lost));

    // allowed skip after an error response
    stream = four_records();
    stream.check_record(nth(0), 0);
    stream.skip_allowed = 2;
    stream.check_record(nth(3), 1);
    stream.check_drained("skip");
    check(stream.errors == 0 && stream.skipped == 2, $sformatf("skip of two: %0d mismatches", stream.errors));
  endtask

  // every fault the ring check must catch, one at a time
  task automatic fault_cases();
    kt_ref_stream stream;
    string names[7] = '{"duplicate", "swapped", "overflow time", "overflow channel", "extra", "missing",
                        "skip beyond its allowance"};
    for (int fault = 0; fault < 7; fault++) begin
      stream = four_records();
      stream.faults_expected = 1'b1;
      case (fault)
        0: begin
          stream.check_record(nth(0), 0);
          stream.check_record(nth(0), 1);
        end
        1: begin
          stream.check_record(nth(1), 0);
          stream.check_record(nth(0), 1);
        end
        2: stream.check_record(srec_pack(record(SREC_OVERFLOW, 0, 64'd100, 48'd2, 4'b0000, 8'd2)), 0);
        3: stream.check_record(srec_pack(record(SREC_OVERFLOW, 0, 64'd200, 48'd2, 4'b0000, 8'd2)), 0);
        4: begin
          for (longint i = 0; i < 4; i++) stream.check_record(nth(int'(i)), i);
          stream.check_record(nth(3), 4);
        end
        5: begin
          for (longint i = 0; i < 3; i++) stream.check_record(nth(int'(i)), i);
          stream.check_drained("missing");
        end
        default: begin
          stream.check_record(nth(0), 0);
          stream.skip_allowed = 1;
          stream.check_record(nth(3), 1);
        end
      endcase
      check(stream.errors != 0, $sformatf("ring check misses a %s record", names[fault]));
    end
  endtask

  // mode values, worked by hand
  task automatic mode_cases();
    mode_values_t values;
    bit [63:0] intervals[$];
    longint signed width;
    longint unsigned period;
    longint unsigned periods;

    // 3 events in 4 units against 2 in 6: ratio 18/8, 2^-3 above a nominal of 2
    values = kt_ref_modes::ratio_values(48'd3, 64'd4, 48'd2, 64'd6, 64'd131072);
    check_bits("ratio 2.25", values.value0, 64'h4002_0000_0000_0000);
    check_bits("ratio deviation 2^45", values.deviation, 64'h0000_2000_0000_0000);
    values = kt_ref_modes::ratio_values(48'd3, 64'd4, 48'd2, 64'd6, 64'd147456);
    check_bits("ratio at its nominal", values.deviation, 64'h0);
    values = kt_ref_modes::ratio_values(48'd3, 64'd4, 48'd0, 64'd6, 64'd131072);
    check_bits("ratio with B at zero", values.value0, BINARY64_INF);

    // 1,000 events in one second at 96 MHz
    values = kt_ref_modes::total_values(48'd1000, 64'd96_000_000 << 16, 32'd96_000_000);
    check_bits("totalize count", values.value0, 64'h408F_4000_0000_0000);
    check_bits("totalize time", values.value1, 64'h3FF0_0000_0000_0000);

    // intervals of 3 and 5 periods at F = 4 Hz: mean 1 s, spread sqrt(2)/4 s
    intervals = '{64'd3 << 16, 64'd5 << 16};
    values = kt_ref_modes::interval_values(intervals, 1, 32'd4);
    check_bits("interval mean", values.value0, 64'h3FF0_0000_0000_0000);
    check_bits("interval minimum", values.delta_time, 64'd3 << 16);
    check_bits("interval maximum", values.open_ts, 64'd5 << 16);
    check_bits("interval count", 64'(values.delta_count), 64'd2);
    check_bits("interval ambiguous", 64'(values.samples), 64'd1);
    check(near(kt_ref_modes::interval_spread(intervals, 32'd4), 0.35355339059327373),
          "interval spread sqrt(2)/4");

    // pulse of 300 in a period of 1000, rising edge, no skipped period
    kt_ref_modes::pulse_terms(64'd1000, 48'd10, 64'd1300, 48'd10, 64'd2000, 48'd11, 1'b0, width, period, periods);
    check(width == 300 && period == 1000 && periods == 1,
          $sformatf("pulse terms %0d %0d %0d, expected 300 1000 1", width, period, periods));
    // the falling capture one period late: two periods, twice the width
    kt_ref_modes::pulse_terms(64'd1000, 48'd10, 64'd2300, 48'd11, 64'd3000, 48'd12, 1'b0, width, period, periods);
    check(width == 600 && period == 2000 && periods == 2,
          $sformatf("pulse terms with a skipped period %0d %0d %0d, expected 600 2000 2", width, period, periods));
    // falling configured edge: the rising capture in between is not a whole period
    kt_ref_modes::pulse_terms(64'd1000, 48'd10, 64'd1700, 48'd11, 64'd2000, 48'd11, 1'b1, width, period, periods);
    check(width == 700 && period == 1000 && periods == 1,
          $sformatf("pulse terms on the falling edge %0d %0d %0d, expected 700 1000 1", width, period, periods));
    values = kt_ref_modes::pulse_values(600, 1'b0, 2000, 2, 32'd4);
    check_bits("pulse mean width 75 * 2^-16 s", values.value0, 64'h3F52_C000_0000_0000);
    check_bits("pulse duty 0.3", values.value1, 64'h3FD3_3333_3333_3333);
  endtask

  // statistics blocks: full, cut by a flag, cut by an epoch, and too short
  task automatic stats_cases();
    kt_ref_stats stats = new(0);
    longint signed list[$];
    real mean;
    real spread;
    real allan;
    bit [15:0] gap = 16'd1 << F_GAP;
    bit [15:0] no_signal = 16'd1 << F_NO_SIGNAL;
    for (int g = 1; g <= 4; g++) stats.gate(32'd1, 32'(g), 16'h0, longint'(g), 4);
    stats.gate(32'd1, 32'd5, 16'd1 << F_UNCAL, 64'sd5, 4);
    stats.gate(32'd1, 32'd6, 16'h0, 64'sd6, 4);
    stats.gate(32'd1, 32'd7, gap, 64'sd7, 4);
    stats.gate(32'd1, 32'd8, 16'h0, -64'sd3, 4);
    stats.gate(32'd1, 32'd9, 16'h0, 64'sd1, 4);
    stats.gate(32'd2, 32'd0, 16'h0, 64'sd9, 4);
    stats.gate(32'd2, 32'd1, no_signal, 64'sd9, 4);
    check(stats.closed.size() == 4, $sformatf("%0d blocks closed, expected 4", stats.closed.size()));
    if (stats.closed.size() == 4) begin
      check(stats.closed[0].gates == 4 && !stats.closed[0].partial && stats.closed[0].first_gate == 1,
            $sformatf("full block: %s", stats.closed[0].describe()));
      check(stats.closed[1].gates == 2 && stats.closed[1].partial && !stats.closed[1].no_data
            && stats.closed[1].first_gate == 5, $sformatf("block cut by a gap: %s", stats.closed[1].describe()));
      check(stats.closed[2].gates == 2 && stats.closed[2].partial && stats.closed[2].low == -3
            && stats.closed[2].high == 1, $sformatf("block cut by an epoch: %s", stats.closed[2].describe()));
      check(stats.closed[3].gates == 1 && stats.closed[3].partial && stats.closed[3].no_data
            && stats.closed[3].epoch == 2, $sformatf("block of one gate: %s", stats.closed[3].describe()));
      check_bits("mean of 1..4", kt_ref_stats::mean_bits(stats.closed[0].values), 64'h4004_0000_0000_0000);
      check_bits("mean of -3, 1", kt_ref_stats::mean_bits(stats.closed[2].values), 64'hBFF0_0000_0000_0000);
      kt_ref_stats::finish(stats.closed[0].values, mean, spread, allan);
      check(near(mean, 2.5) && near(spread, 1.2909944487358056) && near(allan, 0.7071067811865476),
            $sformatf("1..4: mean %0.17g spread %0.17g Allan %0.17g", mean, spread, allan));
    end
    // a result of a mode without statistics closes the open block; flags carry over
    stats.gate(32'd3, 32'd0, 16'd1 << F_UNCAL, 64'sd1, 4);
    stats.gate(32'd3, 32'd1, 16'd1 << F_SATURATED, 64'sd2, 4);
    stats.gate(32'd3, 32'd2, 16'h0, 64'sd0, 4, 1'b0);
    check(stats.closed.size() == 5 && stats.closed[4].gates == 2
          && stats.closed[4].flags() == ((16'd1 << F_PARTIAL) | (16'd1 << F_UNCAL) | (16'd1 << F_SATURATED)),
          $sformatf("block cut by a mode without statistics: %0d blocks", stats.closed.size()));
    if (stats.closed.size() >= 4)
      check(stats.closed[3].flags() == ((16'd1 << F_PARTIAL) | (16'd1 << F_NO_DATA)),
            $sformatf("flags of a block of one gate 0x%03h", stats.closed[3].flags()));
    list = '{64'sh8000_0000_0000_0000, 64'sh8000_0000_0000_0000};
    check_bits("mean of two -2^63", kt_ref_stats::mean_bits(list), 64'hC3E0_0000_0000_0000);
  endtask

  initial begin
    kt_ref_model model;
    model = new(4, 0, 0, 960_000_000);
    check(model.stream != null && !model.stream.live, "a new model has its stream, not live");
    layout_case();
    merge_case();
    wrap_case();
    overflow_cases();
    fault_cases();
    mode_cases();
    stats_cases();
    $display("RESULT kt_ref_stream checks=%0d errors=%0d", checks, errors);
    $finish;
  end

endmodule
