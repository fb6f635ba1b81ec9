// Self-test of the reference model's exact arithmetic
module tb_kt_ref_model;
  import kt_ref_arith_pkg::*;
  import kt_ref_pkg::*;

  localparam int RANDOM_CASES = 2000;

  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic wide_t pow2(int n);
    return wide_t'(1) << n;
  endfunction

  task automatic check_bits(string what, bit [63:0] seen, bit [63:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $error("%s: expected %h, seen %h", what, expected, seen);
    end
  endtask

  task automatic check_fixed(string what, bit negative, wide_t magnitude, wide_t den,
                             bit [63:0] expected, bit expected_saturated);
    bit saturated;
    bit [63:0] seen;
    seen = fixed_round_saturate(negative, magnitude, den, saturated);
    check_bits(what, seen, expected);
    check_bits({what, " saturation"}, 64'(saturated), 64'(expected_saturated));
  endtask

  // hand-worked binary64 cases
  task automatic binary64_cases();
    check_bits("1/1", rational_to_binary64(1, 1), 64'h3FF0_0000_0000_0000);
    check_bits("1/3", rational_to_binary64(1, 3), 64'h3FD5_5555_5555_5555);
    check_bits("2/3", rational_to_binary64(2, 3), 64'h3FE5_5555_5555_5555);
    check_bits("0/7", rational_to_binary64(0, 7), 64'h0000_0000_0000_0000);
    check_bits("3/2", rational_to_binary64(3, 2), 64'h3FF8_0000_0000_0000);

    // 1000 events over 9600 periods at 96 MHz is 10 MHz exactly
    check_bits("10 MHz", rational_to_binary64(wide_t'(1000) * 96_000_000 * 65536,
                                              wide_t'(9600) * 65536), 64'h4163_12D0_0000_0000);

    // exact ties round to the even neighbour
    check_bits("2^53+1", rational_to_binary64(pow2(53) + 1, 1), 64'h4340_0000_0000_0000);
    check_bits("2^53+3", rational_to_binary64(pow2(53) + 3, 1), 64'h4340_0000_0000_0002);
    check_bits("1+2^-53", rational_to_binary64(pow2(53) + 1, pow2(53)), 64'h3FF0_0000_0000_0000);
    check_bits("1+3*2^-53", rational_to_binary64(pow2(53) + 3, pow2(53)), 64'h3FF0_0000_0000_0002);

    // a hair either side of a tie
    check_bits("1+3*2^-54", rational_to_binary64(pow2(54) + 3, pow2(54)), 64'h3FF0_0000_0000_0001);
    check_bits("tie+", rational_to_binary64(pow2(107) + pow2(54) + 1, pow2(107)),
               64'h3FF0_0000_0000_0001);
    check_bits("tie-", rational_to_binary64(pow2(107) + pow2(54) - 1, pow2(107)),
               64'h3FF0_0000_0000_0000);

    // rounding carries into the exponent
    check_bits("2-2^-54", rational_to_binary64(pow2(55) - 1, pow2(54)), 64'h4000_0000_0000_0000);

    // wide operands like a regression job
    check_bits("2^200/2^100", rational_to_binary64(pow2(200), pow2(100)), 64'h4630_0000_0000_0000);
    check_bits("2^-300", rational_to_binary64(1, pow2(300)), 64'h2D30_0000_0000_0000);

    // the ends of the range
    check_bits("largest normal", rational_to_binary64((pow2(53) - 1) << 971, 1),
               64'h7FEF_FFFF_FFFF_FFFF);
    check_bits("2^1020", rational_to_binary64(pow2(1020), 1), 64'h7FB0_0000_0000_0000);
    check_bits("overflow", rational_to_binary64((pow2(54) - 1) << 970, 1), 64'h7FF0_0000_0000_0000);
    check_bits("smallest normal", rational_to_binary64(1, pow2(1022)), 64'h0010_0000_0000_0000);
    check_bits("subnormal", rational_to_binary64(1, pow2(1023)), 64'h0008_0000_0000_0000);
    check_bits("subnormal tie", rational_to_binary64(3, pow2(1075)), 64'h0000_0000_0000_0002);
  endtask

  // deviation rounding and saturation
  task automatic fixed_cases();
    check_fixed("0", 1'b0, 0, 5, 64'd0, 1'b0);
    check_fixed("+0.5", 1'b0, 1, 2, 64'd0, 1'b0);
    check_fixed("+1.5", 1'b0, 3, 2, 64'd2, 1'b0);
    check_fixed("+2.5", 1'b0, 5, 2, 64'd2, 1'b0);
    check_fixed("-0.5", 1'b1, 1, 2, 64'd0, 1'b0);
    check_fixed("-1.5", 1'b1, 3, 2, -64'sd2, 1'b0);
    check_fixed("-2.5", 1'b1, 5, 2, -64'sd2, 1'b0);
    check_fixed("+2/3", 1'b0, 2, 3, 64'd1, 1'b0);
    check_fixed("-1/3", 1'b1, 1, 3, 64'd0, 1'b0);
    check_fixed("max", 1'b0, pow2(63) - 1, 1, 64'h7FFF_FFFF_FFFF_FFFF, 1'b0);
    check_fixed("max+", 1'b0, pow2(63), 1, 64'h7FFF_FFFF_FFFF_FFFF, 1'b1);
    check_fixed("min", 1'b1, pow2(63), 1, 64'h8000_0000_0000_0000, 1'b0);
    check_fixed("min-", 1'b1, pow2(63) + 1, 1, 64'h8000_0000_0000_0000, 1'b1);
    check_fixed("max tie", 1'b0, pow2(64) - 1, 2, 64'h7FFF_FFFF_FFFF_FFFF, 1'b1);

    // one part in 2^48 above nominal
    check_fixed("1 lsb", 1'b0, pow2(48) * 1, pow2(48), 64'd1, 1'b0);
  endtask

  task automatic other_cases();
    check_bits("popcount 0", 64'(popcount256('0)), 64'd0);
    check_bits("popcount all", 64'(popcount256('1)), 64'd256);
    check_bits("popcount 3", 64'(popcount256(256'h8000_0000_0000_0000_0000_0000_0000_0000_0000_0000_0000_0000_0000_0000_0000_0101)), 64'd3);
    check_bits("gray 0", 64'(gray_to_binary32(32'h0)), 64'd0);
    check_bits("gray 2", 64'(gray_to_binary32(32'h3)), 64'd2);
    check_bits("gray top", 64'(gray_to_binary32(32'h8000_0000)), 64'hFFFF_FFFF);
  endtask

  // The simulator's division and product of exactly
  // representable doubles are correctly rounded, so they give an independent
  // expectation for random operands below 2^53.
  task automatic random_cases();
    longint unsigned a;
    longint unsigned b;
    real quotient;
    for (int i = 0; i < RANDOM_CASES; i++) begin
      a = {$urandom(), $urandom()} >> ($urandom_range(11, 62));
      b = {$urandom(), $urandom()} >> ($urandom_range(11, 62));
      if (a == 0) a = 1;
      if (b == 0) b = 1;
      quotient = real'(a) / real'(b);
      check_bits($sformatf("%0d/%0d", a, b), rational_to_binary64(wide_t'(a), wide_t'(b)), $realtobits(quotient));
      check_bits($sformatf("%0d*%0d", a, b), rational_to_binary64(wide_t'(a) * wide_t'(b), 1),
                 $realtobits(real'(a) * real'(b)));
    end
  endtask


  // Hand-worked cycle-level scenarios. The events are what a core that
  // follows the specification drives, worked out by hand, so the model must
  // accept them all; the faulty events at the end must each be caught.
  kt_ref_model model;

  function automatic bit [255:0] taps_of(int code);
    bit [255:0] taps = '0;
    for (int i = 0; i < code; i++) taps[i] = 1'b1;
    return taps;
  endfunction

  task automatic respond(int ch, longint unsigned cycle, int code, bit [31:0] count);
    model.fe_response(ch, cycle, 1'b0, taps_of(code), count ^ (count >> 1));
  endtask

  task automatic write(longint unsigned cycle, bit [11:0] addr, bit [31:0] data);
    model.apb_write(cycle, addr, data, 4'hF, 1'b0);
  endtask

  task automatic read_result(int ch, longint unsigned cycle, bit [31:0] words[16]);
    for (int i = 0; i < 16; i++)
      model.apb_read(cycle + longint'(i), 12'(32'h180 + ch * 32'h100 + 4 * i), words[i], 1'b0);
  endtask

  function automatic void fill_result(ref bit [31:0] words[16], input bit [1:0] ch, bit [15:0] flags, bit [31:0] epoch,
                                      bit [31:0] gate, bit [31:0] samples, real value0, real value1,
                                      bit [63:0] deviation, bit [63:0] delta_count, bit [63:0] delta_time,
                                      bit [63:0] open_ts);
    words[0] = {flags, 8'h0, 2'b0, ch, 4'h1};
    words[1] = epoch;
    words[2] = gate;
    words[3] = samples;
    {words[5], words[4]} = value0 == 0.0 ? 64'h0 : $realtobits(value0);
    {words[7], words[6]} = value1 == 0.0 ? 64'h0 : $realtobits(value1);
    {words[9], words[8]} = deviation;
    {words[11], words[10]} = delta_count;
    {words[13], words[12]} = delta_time;
    {words[15], words[14]} = open_ts;
  endfunction

  task automatic expect_model_clean(string what);
    checks++;
    if (model.errors != 0) begin
      errors++;
      $error("%s: the model reported %0d errors on events that follow the specification", what, model.errors);
    end
  endtask

  // one channel started, a timeout in the middle of a gate and a stop
  task automatic scenario_start_timeout_stop();
    bit [31:0] words[16];
    model = new(4, 1000, 0, 960_000_000);
    model.reset_begin();
    model.reset_end(1000);
    write(1001, 12'h104, 320);
    write(1002, 12'h108, 3);
    write(1003, 12'h110, 50);
    write(1004, 12'h100, 1);
    write(1005, 12'h024, 1);
    write(1006, 12'h010, 1);
    model.apb_read(1007, 12'h014, 1, 1'b0);

    // gate 0 over three ticks, 320 cycles apart
    model.fe_arm(0, 1009, 0, 0);
    model.irq(1020, 1'b1);
    respond(0, 1034, 100, 10);
    write(1200, 12'h020, 1);
    model.irq(1202, 1'b0);
    model.apb_read(1300, 12'h014, 0, 1'b0);
    model.fe_arm(0, 1329, 0, 0);
    respond(0, 1354, 100, 20);
    model.fe_arm(0, 1649, 0, 0);
    respond(0, 1674, 100, 30);
    model.fe_arm(0, 1969, 0, 0);
    respond(0, 1994, 100, 40);

    // no edge in the middle of gate 1: timeout disarm and an empty response,
    // which flags the gate missed, so it closes at its boundary and the next
    // gate is flagged gap
    model.fe_arm(0, 2289, 0, 0);
    model.fe_disarm(0, 2339);
    model.fe_response(0, 2344, 1'b1, '0, '0);
    model.fe_arm(0, 2609, 0, 0);
    respond(0, 2630, 50, 55);
    model.fe_arm(0, 2929, 0, 0);
    respond(0, 2950, 50, 65);

    // stop with no arm outstanding
    write(2970, 12'h100, 0);
    write(2980, 12'h010, 1);
    model.irq(3020, 1'b1);

    model.apb_read(5000, 12'h020, 32'h0100_0111, 1'b0);
    model.apb_read(5001, 12'h018, 2, 1'b0);
    model.apb_read(5002, 12'h014, 0, 1'b0);
    model.apb_read(5003, 12'h164, 0, 1'b0);
    model.apb_read(5004, 12'h140, 0, 1'b0);
    model.apb_read(5005, 12'h144, 320, 1'b0);
    model.apb_read(5006, 12'h160, 96_000_000, 1'b0);

    fill_result(words, 0, 16'h0035, 1, 2, 1, 0.0, 0.0, 0, 0, 0, 64'(2946) * 65536 - 14150);
    read_result(0, 5010, words);

    model.apb_read(5030, 12'h008, 5030, 1'b0);
    model.apb_read(5031, 12'h00C, 0, 1'b0);
    model.apb_read(5032, 12'h02C, 0, 1'b1);
    model.apb_write(5033, 12'h000, 1, 4'hF, 1'b1);
    model.apb_read(5034, 12'h01C, 0, 1'b0);
    model.apb_read(5035, 12'h028, 32, 1'b0);
    model.time_passes(6000);
    model.final_check();
    checks++;
    if (model.predicted_results(0) != 3) begin
      errors++;
      $error("scenario 1: expected 3 predicted results, model has %0d", model.predicted_results(0));
    end else begin
      checks++;
      if (!model.channels[0].results[1].words[0][26] || model.channels[0].results[1].words[0][17]
          || model.channels[0].results[1].words[3] != 3) begin
        errors++;
        $error("scenario 1: gate 1 predicted with word 0 %h and %0d samples, expected missed, not no-signal, and 3",
               model.channels[0].results[1].words[0], model.channels[0].results[1].words[3]);
      end
    end
    expect_model_clean("scenario 1");

    // faults the model must catch
    model.faults_expected = 1'b1;
    model.fe_arm(0, 6001, 0, 0);
    model.apb_read(6002, 12'h180, 32'h0025_0002, 1'b0);
    model.apb_read(6003, 12'h018, 3, 1'b0);
    model.apb_write(6004, 12'h104, 5, 4'hF, 1'b1);
    checks++;
    if (model.errors != 4) begin
      errors++;
      $error("scenario 1 faults: expected the model to catch 4, it caught %0d", model.errors);
    end
  endtask

  // deferral, a count wrap, an edge-changing switch at a boundary and a timeout
  task automatic scenario_switch();
    bit [31:0] words[16];
    model = new(4, 0, 0, 960_000_000);
    model.reset_begin();
    model.reset_end(0);
    write(1, 12'h204, 480);
    write(2, 12'h208, 2);
    write(3, 12'h200, 1);
    write(4, 12'h010, 2);

    // the tick of cycle 487 waits for the late response of cycle 507
    model.fe_arm(1, 7, 0, 0);
    respond(1, 507, 10, 32'hFFFF_FFFE);
    model.fe_arm(1, 509, 0, 0);
    respond(1, 520, 10, 32'hFFFF_FFFF);
    model.fe_arm(1, 967, 0, 0);
    respond(1, 978, 10, 0);

    // new S, G, timeout and edge from the boundary tick of cycle 1927
    write(1000, 12'h204, 960);
    write(1001, 12'h208, 1);
    write(1002, 12'h210, 16);
    write(1003, 12'h200, 32'h11);
    write(1010, 12'h010, 2);
    model.apb_write(1011, 12'h204, 300, 4'hF, 1'b1);
    model.fe_arm(1, 1447, 0, 0);
    respond(1, 1452, 10, 1);
    model.apb_read(1926, 12'h244, 480, 1'b0);
    model.fe_arm(1, 1927, 1, 0);
    model.apb_read(1928, 12'h244, 960, 1'b0);
    respond(1, 1940, 20, 2);

    fill_result(words, 1, 16'h0020, 1, 0, 3, 192.0e6 / 471.0, 471.0 / 192.0e6, 64'hFFFF_0A6F_87FD_641E, 2,
                64'(471) * 65536, 64'(503) * 65536 - 2830);
    read_result(1, 2200, words);

    model.fe_arm(1, 2887, 1, 0);
    respond(1, 2900, 20, 4);
    fill_result(words, 1, 16'h0028, 1, 1, 2, 96.0e6 / 474.0, 474.0 / 96.0e6, 64'hFFFF_052F_4FB7_69A4, 1,
                64'(474) * 65536, 64'(974) * 65536 - 2830);
    read_result(1, 3500, words);

    model.fe_arm(1, 3847, 1, 0);
    model.fe_disarm(1, 3863);
    model.fe_response(1, 3868, 1'b1, '0, '0);
    fill_result(words, 1, 16'h0030, 2, 0, 2, 200.0e3, 1.0 / 200.0e3, 64'hFFFF_051E_B851_EB85, 2,
                64'(960) * 65536, 64'(1936) * 65536 - 5660);
    read_result(1, 4500, words);

    model.fe_arm(1, 4807, 1, 0);
    respond(1, 4816, 20, 8);

    model.apb_read(5000, 12'h020, 32'h0200_0221, 1'b0);
    fill_result(words, 1, 16'h0026, 2, 1, 1, 0.0, 0.0, 0, 0, 0, 64'(2896) * 65536 - 5660);
    read_result(1, 5010, words);
    model.expect_all_results(1);
    model.time_passes(5100);
    model.final_check();
    expect_model_clean("scenario 2");
  endtask

  // a switch arm that times out, then a stop with an arm outstanding
  task automatic scenario_timed_out_switch_and_stop();
    bit [31:0] words[16];
    model = new(4, 0, 0, 960_000_000);
    model.reset_begin();
    model.reset_end(0);
    write(1, 12'h304, 960);
    write(2, 12'h308, 1);
    write(3, 12'h310, 20);
    write(4, 12'h300, 1);
    write(5, 12'h010, 4);
    model.fe_arm(2, 8, 0, 0);
    respond(2, 20, 30, 1);
    model.fe_arm(2, 968, 0, 0);
    respond(2, 980, 30, 11);

    // the switch rides on the boundary arm of cycle 1928, which times out
    write(1000, 12'h304, 1920);
    write(1010, 12'h010, 4);
    model.apb_read(1011, 12'h014, 4, 1'b0);
    model.fe_arm(2, 1928, 0, 0);
    model.fe_disarm(2, 1948);
    model.fe_response(2, 1953, 1'b1, '0, '0);
    fill_result(words, 2, 16'h0020, 1, 0, 2, 1.0e6, 1.0 / 1.0e6, 64'hFFFF_1999_9999_999A, 10,
                64'(960) * 65536, 64'(16) * 65536 - 8490);
    read_result(2, 2200, words);
    model.apb_read(2300, 12'h014, 0, 1'b0);
    fill_result(words, 2, 16'h0026, 1, 1, 1, 0.0, 0.0, 0, 0, 0, 64'(976) * 65536 - 8490);
    read_result(2, 3500, words);

    // the first stamp of the new epoch opens its gate after the no-signal gap
    model.fe_arm(2, 3848, 0, 0);
    respond(2, 3860, 30, 40);

    // stop in cycle 5772 while the arm of cycle 5768 waits for an edge
    write(5700, 12'h300, 0);
    model.fe_arm(2, 5768, 0, 0);
    write(5770, 12'h010, 4);
    model.fe_disarm(2, 5772);
    model.fe_response(2, 5777, 1'b1, '0, '0);

    model.apb_read(9000, 12'h020, 32'h0400_0441, 1'b0);
    model.apb_read(9001, 12'h018, 3, 1'b0);
    model.apb_read(9002, 12'h014, 0, 1'b0);
    fill_result(words, 2, 16'h0035, 2, 1, 1, 0.0, 0.0, 0, 0, 0, 64'(3856) * 65536 - 8490);
    read_result(2, 9010, words);
    model.expect_all_results(2);
    model.time_passes(9100);
    model.final_check();
    expect_model_clean("scenario 3");
  endtask

  // event counts of channels 0 and 1 at their next captures
  bit [31:0] tick_counts[2];

  // Channel 1 starts on channel 0's schedule, leaves it at channel 0's
  // switching boundary and joins it again from its own schedule.
  task automatic scenario_partner_schedule();
    bit [15:0] switch_flags[$];
    tick_counts = '{10, 7};
    model = new(4, 0, 0, 960_000_000);
    model.reset_begin();
    model.reset_end(0);
    write(1, 12'h104, 320);
    write(2, 12'h108, 3);
    write(3, 12'h100, 1);
    write(4, 12'h204, 400);
    write(5, 12'h208, 3);
    write(6, 12'h200, 32'h41);
    write(10, 12'h010, 3);
    for (longint unsigned tick = 13; tick <= 653; tick += 320) tick_both(tick);

    // back to its own schedule at channel 0's switching boundary of 973
    write(680, 12'h200, 1);
    write(700, 12'h010, 3);
    tick_both(973);
    tick_one(0, 1293);
    tick_one(1, 1373);
    tick_one(0, 1613);
    tick_one(1, 1773);
    tick_one(0, 1933);

    // joins again at channel 0's boundary of 2893, not at its own of 2173
    write(1990, 12'h200, 32'h41);
    write(2000, 12'h010, 3);
    tick_one(1, 2173);
    tick_one(0, 2253);
    tick_both(2573);
    tick_both(2893);
    model.apb_read(2940, 12'h014, 0, 1'b0);
    model.time_passes(2950);
    model.final_check();
    expect_model_clean("scenario 4");

    foreach (model.channels[1].results[i])
      if (model.channels[1].results[i].origin.substr(0, 5) == "switch")
        switch_flags.push_back(model.channels[1].results[i].words[0][31:16]);
    checks++;
    if (switch_flags.size() != 2 || switch_flags[0][F_SHORT] || !switch_flags[1][F_SHORT]) begin
      errors++;
      $error("scenario 4: flags of the gates that the two switches close: %p, expected short on the second only",
             switch_flags);
    end

    // an arm on channel 1's own S after it joined channel 0 again
    model.faults_expected = 1'b1;
    model.fe_arm(1, 2973, 0, 0);
    checks++;
    if (model.errors != 1) begin
      errors++;
      $error("scenario 4 faults: expected the model to catch 1, it caught %0d", model.errors);
    end
  endtask

  task automatic tick_one(int ch, longint unsigned tick);
    model.fe_arm(ch, tick, 0, 0);
    respond(ch, tick + 7 + 2 * ch, 100, tick_counts[ch]);
    tick_counts[ch] += 30;
  endtask

  task automatic tick_both(longint unsigned tick);
    model.fe_arm(0, tick, 0, 0);
    model.fe_arm(1, tick, 0, 0);
    respond(0, tick + 7, 100, tick_counts[0]);
    respond(1, tick + 9, 100, tick_counts[1]);
    tick_counts[0] += 30;
    tick_counts[1] += 30;
  endtask

  // One B record into the time interval rules, then a check of what it did.
  // A is channel 0, and its active mode is time interval throughout.
  task automatic b_step(kt_ref_interval sequencer, string what, bit trig, bit late, bit [31:0] epoch, int owner,
                        bit [TICK_W-1:0] tick, longint unsigned cycle, bit [47:0] count, bit [47:0] previous,
                        bit paired, bit rearm, bit ambiguous = 1'b0, bit previous_fall = 1'b0,
                        bit moved = 1'b0, bit [31:0] active_epoch = epoch);
    sequencer.b_record(1'b1, trig, late, epoch, owner, tick, 1'b0, 64'(cycle) << 16, count, 1'b1, previous,
                       previous_fall, 1'b1, active_epoch, moved);
    checks++;
    if (sequencer.paired !== paired || sequencer.rearm !== rearm || sequencer.ambiguous !== ambiguous) begin
      errors++;
      $error("%s: paired %0d re-arm %0d ambiguous %0d, expected %0d %0d %0d", what,
             sequencer.paired, sequencer.rearm, sequencer.ambiguous, paired, rearm, ambiguous);
    end
  endtask

  // One record of the old partner between A's switch cycle and A's switch record
  task automatic old_step(kt_ref_interval sequencer, string what, bit stamp, bit trig, bit [31:0] epoch, int owner,
                          bit [TICK_W-1:0] tick, longint unsigned cycle, bit [47:0] count, bit [47:0] previous,
                          bit paired, bit ambiguous, bit waiting);
    sequencer.old_partner_record(stamp, trig, 1'b0, epoch, owner, tick, 1'b0, 64'(cycle) << 16, count, 1'b1,
                                 previous, 1'b0);
    checks++;
    if (sequencer.paired !== paired || sequencer.rearm !== 1'b0 || sequencer.ambiguous !== ambiguous ||
        sequencer.waiting !== waiting) begin
      errors++;
      $error("%s: paired %0d re-arm %0d ambiguous %0d waiting %0d, expected %0d 0 %0d %0d", what,
             sequencer.paired, sequencer.rearm, sequencer.ambiguous, sequencer.waiting, paired, ambiguous, waiting);
    end
  endtask

  task automatic still_waiting(kt_ref_interval sequencer, string what);
    checks++;
    if (sequencer.waiting !== 1'b1) begin
      errors++;
      $error("%s: the measurement no longer waits", what);
    end
  endtask

  task automatic class_other(kt_ref_interval sequencer, string what);
    checks++;
    if (sequencer.position != TICK_OTHER) begin
      errors++;
      $error("%s: class %0d, expected other", what, sequencer.position);
    end
  endtask

  // B's ticks by tick number. Times are in cycles and the holdoff is 20 cycles.
  task automatic interval_cases();
    kt_ref_interval sequencer = new(0);

    // B pausing over three ticks of A (the specification's first example)
    sequencer.a_tick(1'b1, 1'b0, 32'd5, 32'd0, 64'd1000 << 16, 1'b1, 20, TICK_W'(41), 0);
    b_step(sequencer, "current B past the threshold", 1'b0, 1'b0, 32'd5, 0, 41, 1030, 48'd10, 48'd9, 1'b1, 1'b0);
    sequencer.a_tick(1'b1, 1'b0, 32'd5, 32'd0, 64'd1100 << 16, 1'b1, 20, TICK_W'(42), 0);
    sequencer.a_tick(1'b1, 1'b0, 32'd5, 32'd0, 64'd1200 << 16, 1'b1, 20, TICK_W'(43), 0);
    sequencer.a_tick(1'b1, 1'b0, 32'd5, 32'd0, 64'd1300 << 16, 1'b1, 20, TICK_W'(44), 0);
    b_step(sequencer, "B of an older tick before the threshold", 1'b0, 1'b0, 32'd5, 0, 42, 1310, 48'd11, 48'd10,
           1'b0, 1'b0);
    b_step(sequencer, "late B of the current tick, one edge on", 1'b0, 1'b1, 32'd5, 0, 44, 1330, 48'd12, 48'd11,
           1'b1, 1'b0);

    // the same, with the older record past the threshold
    sequencer.a_tick(1'b1, 1'b0, 32'd5, 32'd0, 64'd1400 << 16, 1'b1, 20, TICK_W'(45), 0);
    sequencer.a_tick(1'b1, 1'b0, 32'd5, 32'd0, 64'd1500 << 16, 1'b1, 20, TICK_W'(46), 0);
    b_step(sequencer, "B of an older tick past the threshold ends it", 1'b0, 1'b0, 32'd5, 0, 45, 1525, 48'd13,
           48'd12, 1'b0, 1'b0, 1'b1);
    b_step(sequencer, "nothing waits for the late B after it", 1'b0, 1'b1, 32'd5, 0, 46, 1540, 48'd14, 48'd13,
           1'b0, 1'b0);

    // early, re-armed, and a re-arm that skipped an edge
    sequencer.a_tick(1'b1, 1'b0, 32'd5, 32'd0, 64'd1600 << 16, 1'b1, 20, TICK_W'(47), 0);
    b_step(sequencer, "current B before the threshold", 1'b0, 1'b0, 32'd5, 0, 47, 1605, 48'd15, 48'd14, 1'b0, 1'b1);
    b_step(sequencer, "its re-arm two edges on", 1'b1, 1'b0, 32'd5, 0, 47, 1625, 48'd17, 48'd15, 1'b1, 1'b0, 1'b1);

    // ahead records: B's capture of A's next tick, its re-arm ahead again
    b_step(sequencer, "ahead B with nothing waiting", 1'b0, 1'b0, 32'd5, 0, 48, 1690, 48'd18, 48'd17, 1'b0, 1'b1);
    b_step(sequencer, "ahead TRIG with nothing waiting", 1'b1, 1'b0, 32'd5, 0, 48, 1695, 48'd19, 48'd18, 1'b0,
           1'b1);
    sequencer.a_tick(1'b1, 1'b0, 32'd5, 32'd0, 64'd1700 << 16, 1'b1, 20, TICK_W'(48), 0);
    b_step(sequencer, "the answer is current after A's stamp", 1'b1, 1'b0, 32'd5, 0, 48, 1725, 48'd20, 48'd19,
           1'b1, 1'b0);
    sequencer.a_tick(1'b1, 1'b0, 32'd5, 32'd0, 64'd1800 << 16, 1'b1, 20, TICK_W'(49), 0);
    b_step(sequencer, "ahead B before the threshold", 1'b0, 1'b0, 32'd5, 0, 50, 1805, 48'd21, 48'd20, 1'b0, 1'b1);
    b_step(sequencer, "ahead B past the threshold ends it", 1'b1, 1'b0, 32'd5, 0, 50, 1830, 48'd22, 48'd21, 1'b0,
           1'b1, 1'b1);

    // another tick channel, an empty record and a timeout of A
    sequencer.a_tick(1'b1, 1'b0, 32'd5, 32'd0, 64'd1900 << 16, 1'b1, 20, TICK_W'(50), 0);
    b_step(sequencer, "B numbered by another channel", 1'b0, 1'b0, 32'd5, 2, 50, 1905, 48'd23, 48'd22, 1'b0, 1'b0);
    sequencer.b_record(1'b0, 1'b0, 1'b0, 32'd5, 0, TICK_W'(49), 1'b0, 64'd1908 << 16, 48'd23, 1'b1, 48'd23, 1'b0,
                       1'b1, 32'd5);
    b_step(sequencer, "B after an empty record of an older tick", 1'b0, 1'b0, 32'd5, 0, 50, 1909, 48'd23, 48'd23,
           1'b0, 1'b1);
    sequencer.b_record(1'b0, 1'b1, 1'b0, 32'd5, 0, TICK_W'(50), 1'b0, 64'd1910 << 16, 48'd23, 1'b1, 48'd23, 1'b0,
                       1'b1, 32'd5);
    b_step(sequencer, "B after its empty record", 1'b1, 1'b0, 32'd5, 0, 50, 1930, 48'd24, 48'd23, 1'b0, 1'b0);
    sequencer.a_tick(1'b0, 1'b0, 32'd5, 32'd0, 64'd2000 << 16, 1'b1, 20, TICK_W'(51), 0);
    b_step(sequencer, "B after A's timeout", 1'b0, 1'b0, 32'd5, 0, 51, 2005, 48'd25, 48'd24, 1'b0, 1'b0);

    // a commit that moves A's partner (the specification's second example),
    // records of channels 1 and 2 both seen as B's here
    sequencer.a_tick(1'b1, 1'b0, 32'd5, 32'd0, 64'd2100 << 16, 1'b1, 20, TICK_W'(79), 0);
    b_step(sequencer, "channel 1 re-arm before the threshold", 1'b1, 1'b0, 32'd5, 0, 79, 2110, 48'd30, 48'd29,
           1'b0, 1'b1);
    b_step(sequencer, "channel 2 switch stamp ahead", 1'b0, 1'b1, 32'd6, 0, 80, 2112, 48'd70, 48'd69, 1'b0, 1'b1);
    sequencer.a_tick(1'b1, 1'b1, 32'd6, 32'd0, 64'd2150 << 16, 1'b1, 20, TICK_W'(80), 0);
    b_step(sequencer, "channel 2 re-arm pairs", 1'b1, 1'b0, 32'd6, 0, 80, 2175, 48'd71, 48'd70, 1'b1, 1'b0);

    // epochs: an old-epoch re-arm after A's switch stamp never pairs
    sequencer.a_tick(1'b1, 1'b1, 32'd7, 32'd0, 64'd2300 << 16, 1'b1, 20, TICK_W'(81), 0);
    b_step(sequencer, "old-epoch re-arm before the threshold", 1'b1, 1'b0, 32'd6, 0, 80, 2310, 48'd72, 48'd71, 1'b0,
           1'b0);
    b_step(sequencer, "late switch stamp, one edge on", 1'b0, 1'b1, 32'd7, 0, 81, 2330, 48'd73, 48'd72, 1'b1, 1'b0);
    sequencer.a_tick(1'b1, 1'b1, 32'd8, 32'd0, 64'd2400 << 16, 1'b1, 20, TICK_W'(82), 0);
    b_step(sequencer, "old-epoch re-arm past the threshold ends it", 1'b1, 1'b0, 32'd7, 0, 81, 2425, 48'd74,
           48'd73, 1'b0, 1'b0, 1'b1);
    b_step(sequencer, "late switch stamp after it", 1'b0, 1'b1, 32'd8, 0, 82, 2440, 48'd75, 48'd74, 1'b0, 1'b0);

    // A's token keeps L, and the wrap of the tick number
    sequencer.a_token(32'd9, 1'b1);
    b_step(sequencer, "B after A's token", 1'b0, 1'b0, 32'd9, 0, 82, 2500, 48'd76, 48'd75, 1'b0, 1'b0);
    sequencer.a_tick(1'b1, 1'b0, 32'd9, 32'd0, 64'd2600 << 16, 1'b1, 20, '1, 0);
    b_step(sequencer, "ahead across the wrap", 1'b0, 1'b0, 32'd9, 0, 0, 2590, 48'd77, 48'd76, 1'b0, 1'b1);

    // a late stamp after a stamp of the other edge, and L of another channel
    sequencer.a_tick(1'b1, 1'b0, 32'd9, 32'd0, 64'd2700 << 16, 1'b1, 20, TICK_W'(1), 0);
    b_step(sequencer, "late B after a stamp of the other edge", 1'b0, 1'b1, 32'd9, 0, 1, 2730, 48'd80, 48'd79, 1'b1,
           1'b0, 1'b1, 1'b1);
    sequencer.a_tick(1'b1, 1'b1, 32'd10, 32'd0, 64'd2800 << 16, 1'b0, 20, TICK_W'(200), 3);
    sequencer.a_token(32'd10, 1'b0);
    b_step(sequencer, "B of A's loaded epoch while A is not in time interval", 1'b0, 1'b0, 32'd10, 0, 5, 2810,
           48'd81, 48'd80, 1'b0, 1'b0);
    b_step(sequencer, "B switched first while L is another channel's tick", 1'b0, 1'b0, 32'd11, 0, 5, 2820, 48'd82,
           48'd81, 1'b0, 1'b1);
    b_step(sequencer, "B of a newer epoch that did not switch A", 1'b0, 1'b0, 32'd11, 0, 6, 2830, 48'd83, 48'd82, 1'b0,
           1'b0, 1'b0, 1'b0, 1'b0, 32'd12);

    // A's switch moved the pair from channel 1 to channel 2 (epoch 12 to 13)
    // and A's switch record is still to come
    sequencer.a_tick(1'b1, 1'b0, 32'd12, 32'd0, 64'd3000 << 16, 1'b1, 20, TICK_W'(90), 0);
    b_step(sequencer, "new partner ahead past the threshold", 1'b0, 1'b0, 32'd13, 0, 91, 3030, 48'd90, 48'd89, 1'b0,
           1'b1, 1'b0, 1'b0, 1'b1);
    still_waiting(sequencer, "new partner ahead past the threshold");
    b_step(sequencer, "new partner of a newer epoch that did not switch A", 1'b0, 1'b0, 32'd13, 0, 91, 3031, 48'd90,
           48'd89, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 32'd14);
    still_waiting(sequencer, "new partner of a newer epoch that did not switch A");
    b_step(sequencer, "new partner of A's loaded epoch before the threshold", 1'b0, 1'b0, 32'd12, 0, 91, 3010,
           48'd90, 48'd89, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 32'd13);
    class_other(sequencer, "new partner of A's loaded epoch before the threshold");
    b_step(sequencer, "new partner of A's loaded epoch past the threshold", 1'b1, 1'b0, 32'd12, 0, 91, 3031,
           48'd90, 48'd89, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 32'd13);
    class_other(sequencer, "new partner of A's loaded epoch past the threshold");
    still_waiting(sequencer, "new partner of A's loaded epoch");
    b_step(sequencer, "new partner of another tick channel past the threshold", 1'b0, 1'b0, 32'd12, 2, 90, 3032,
           48'd91, 48'd90, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    b_step(sequencer, "new partner current past the threshold", 1'b1, 1'b0, 32'd12, 0, 90, 3034, 48'd92, 48'd91,
           1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    still_waiting(sequencer, "new partner records of class other and current");
    old_step(sequencer, "old partner's re-arm past the threshold", 1'b1, 1'b1, 32'd12, 0, 90, 3040, 48'd40, 48'd39,
             1'b1, 1'b0, 1'b0);
    old_step(sequencer, "old partner after the pairing", 1'b1, 1'b1, 32'd12, 0, 90, 3050, 48'd41, 48'd40, 1'b0,
             1'b0, 1'b0);
    sequencer.a_tick(1'b1, 1'b0, 32'd12, 32'd0, 64'd3100 << 16, 1'b1, 20, TICK_W'(91), 0);
    sequencer.b_record(1'b0, 1'b0, 1'b0, 32'd12, 0, TICK_W'(91), 1'b0, 64'd3105 << 16, 48'd92, 1'b1, 48'd92, 1'b0,
                       1'b1, 32'd12, 1'b1);
    still_waiting(sequencer, "new partner empty current");
    old_step(sequencer, "old partner of an older tick past the threshold", 1'b1, 1'b1, 32'd12, 0, 90, 3125, 48'd42,
             48'd41, 1'b0, 1'b0, 1'b1);
    sequencer.a_tick(1'b1, 1'b0, 32'd12, 32'd0, 64'd3200 << 16, 1'b1, 20, TICK_W'(92), 0);
    old_step(sequencer, "old partner before the threshold", 1'b1, 1'b1, 32'd12, 0, 92, 3210, 48'd43, 48'd42, 1'b0,
             1'b1, 1'b0);
    sequencer.a_tick(1'b1, 1'b0, 32'd12, 32'd0, 64'd3300 << 16, 1'b1, 20, TICK_W'(93), 0);
    old_step(sequencer, "old partner's re-arm two edges past its own previous", 1'b1, 1'b1, 32'd12, 0, 93, 3330,
             48'd45, 48'd43, 1'b1, 1'b1, 1'b0);
    sequencer.a_tick(1'b1, 1'b0, 32'd12, 32'd0, 64'd3400 << 16, 1'b1, 20, TICK_W'(94), 0);
    old_step(sequencer, "old partner empty, other epoch", 1'b0, 1'b1, 32'd11, 0, 94, 3410, 48'd45, 48'd45, 1'b0,
             1'b0, 1'b1);
    old_step(sequencer, "old partner empty, current", 1'b0, 1'b1, 32'd12, 0, 94, 3412, 48'd45, 48'd45, 1'b0, 1'b0,
             1'b0);
  endtask

  // Commit validation of channels moved to another partner. The active
  // copies are loaded straight into the model, switched from cycle 500, and
  // each commit is judged in cycle 1000 unless a case says otherwise.
  function automatic ch_regs_t settings_of(bit enable, int mode, bit stream, bit by_partner, int partner,
                                           int unsigned sample = 96_000);
    ch_regs_t regs = CH_RESET;
    regs[S_CFG] = {22'd0, 2'(partner % 4), 1'b0, by_partner, stream, 1'b0, 3'(mode % 8), enable};
    regs[S_SAMPLE] = sample;
    regs[S_GATE] = (960 + sample - 1) / sample;
    regs[S_TIMEOUT] = 1_000;
    return regs;
  endfunction

  function automatic ch_regs_t own(int unsigned sample, int mode = 0, bit stream = 1'b0);
    return settings_of(1'b1, mode, stream, 1'b0, 0, sample);
  endfunction

  function automatic ch_regs_t follower(int partner, int mode = 0, bit stream = 1'b0);
    return settings_of(1'b1, mode, stream, 1'b1, partner);
  endfunction

  function automatic ch_regs_t off();
    return settings_of(1'b0, 0, 1'b0, 1'b0, 0);
  endfunction

  task automatic expect_commit(string what, ch_regs_t active[NUM_CH], ch_regs_t next[NUM_CH], bit [3:0] mask,
                               int expected, longint unsigned cycle = 1000);
    int codes[$];
    model = new(4, 0, 0, 960_000_000);
    model.reset_begin();
    model.reset_end(0);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      model.set_active(ch, active[ch], 500, 1);
      model.shadow[ch] = next[ch];
    end
    model.commit_outcomes(cycle, mask, 1'b0, codes);
    checks++;
    if (codes.size() != 1 || codes[0] != expected) begin
      errors++;
      $error("moved channel, %s: commit of mask 0x%0h gives codes %p, expected %0d", what, mask, codes, expected);
    end
  endtask

  task automatic moved_cases();
    ch_regs_t active[NUM_CH];
    ch_regs_t next[NUM_CH];
    int modes[3] = '{0, 1, MODE_PULSE};

    // channels 0 and 1 stream pulse width on channel 2 (S = 288) and move
    // to channel 3 (S = 96) while channel 2 stops
    active = '{follower(2, MODE_PULSE, 1), follower(2, MODE_PULSE, 1), own(288), own(96)};
    foreach (modes[i]) begin
      next = '{follower(3, modes[i]), follower(3, modes[i]), off(), own(96)};
      expect_commit($sformatf("pulse width streaming onto S 96, new mode %0d", modes[i]), active, next, 4'b1111,
                    ERR_STREAM);
    end
    next = '{follower(3, 0, 1), follower(3, 0, 1), off(), own(96)};
    expect_commit("pulse width streaming onto S 96, new stream bit set", active, next, 4'b1111, ERR_STREAM);

    // STREAM comes before the PAIRING refusal of the unnamed channel 2
    next = '{follower(3), follower(3), off(), own(96)};
    expect_commit("pulse width streaming onto S 96, channel 2 not named", active, next, 4'b1011, ERR_STREAM);

    // the stream bits cleared first with the old partner, then the move
    next = '{follower(2, MODE_PULSE), follower(2, MODE_PULSE), own(288), own(96)};
    expect_commit("stream bits cleared on the old partner", active, next, 4'b0111, 0);
    active = '{follower(2, MODE_PULSE), follower(2, MODE_PULSE), own(288), own(96)};
    next = '{follower(3), follower(3), off(), own(96)};
    expect_commit("pulse width without stream onto S 96", active, next, 4'b1111, 0);

    // mode 0 streams one record per tick, so S = 96 is enough
    active = '{follower(2, 0, 1), off(), own(288), own(96)};
    next = '{follower(3, 0, 1), off(), own(288), own(96)};
    expect_commit("mode 0 streaming onto S 96", active, next, 4'b1101, 0);

    // the old partner's new shadow S counts as well
    active = '{follower(2, MODE_PULSE, 1), off(), own(288), own(288)};
    next = '{follower(3), off(), own(96), own(288)};
    expect_commit("old partner's shadow S 96", active, next, 4'b1101, ERR_STREAM);
    next = '{follower(3), off(), own(288), own(288)};
    expect_commit("old partner's shadow S 288", active, next, 4'b1101, 0);

    // the limit of 288 on the new partner's S
    active = '{follower(2, MODE_PULSE, 1), off(), own(288), own(287)};
    next = '{follower(3), off(), own(288), own(287)};
    expect_commit("pulse width streaming onto S 287", active, next, 4'b1101, ERR_STREAM);
    active[3] = own(288);
    next[3] = own(288);
    expect_commit("pulse width streaming onto S 288", active, next, 4'b1101, 0);

    // gated totalize by partner is triggered only by its old partner, so
    // neither PAIRING nor STREAM holds it on the new schedule
    active = '{follower(2, MODE_TOTAL), off(), own(960), own(480)};
    next = '{follower(3), off(), own(960), own(480)};
    expect_commit("gated totalize onto S 480", active, next, 4'b1101, 0);
    active[3] = own(96);
    next[3] = own(96);
    expect_commit("gated totalize onto S 96", active, next, 4'b1101, 0);
    active = '{follower(2, MODE_TOTAL, 1), off(), own(960), own(96)};
    expect_commit("streaming gated totalize onto S 96", active, next, 4'b1101, 0);
    active[3] = own(192);
    next[3] = own(192);
    expect_commit("streaming gated totalize onto S 192", active, next, 4'b1101, 0);

    // raw streaming makes one record per tick
    active = '{follower(2, MODE_RAW), off(), own(288), own(96)};
    next = '{follower(3), off(), own(288), own(96)};
    expect_commit("raw streaming onto S 96", active, next, 4'b1101, 0);

    // no own schedule in the linked set sets no limit, and PAIRING refuses
    active = '{follower(1, MODE_PULSE, 1), off(), off(), off()};
    next = '{follower(2), off(), off(), off()};
    expect_commit("pulse width streaming, no own schedule linked", active, next, 4'b0111, ERR_PAIRING);

    // channel 2 leaves channel 3 (S = 96) in the commit that makes it
    // channel 0's partner, so channel 0 can ride channel 3's schedule
    active = '{follower(1, MODE_PULSE, 1), own(288), follower(3), own(96)};
    next = '{follower(2), own(288), own(288), off()};
    expect_commit("chain through a partner that leaves its own", active, next, 4'b1111, ERR_STREAM);
    active[3] = own(288);
    expect_commit("chain through a partner that leaves its own, S 288", active, next, 4'b1111, 0);

    // not moved: the active copy is off, the new copy is off, or the partner stays
    active = '{settings_of(1'b0, MODE_PULSE, 1'b1, 1'b1, 2), off(), own(288), own(96)};
    next = '{follower(3), off(), own(288), own(96)};
    expect_commit("active copy not enabled", active, next, 4'b1101, 0);
    active[0] = follower(2, MODE_PULSE, 1);
    expect_commit("active copy enabled", active, next, 4'b1101, ERR_STREAM);
    next[0] = settings_of(1'b0, 0, 1'b0, 1'b1, 3);
    expect_commit("new copy not enabled", active, next, 4'b1101, 0);
    next = '{follower(2), off(), own(96), own(96)};
    expect_commit("same partner", active, next, 4'b0101, 0);

    // the active copy as it stands in the completing cycle
    active = '{follower(2, MODE_PULSE, 1), off(), own(288), own(96)};
    next = '{follower(3), off(), own(288), own(96)};
    expect_commit("before the switch to the active copy", active, next, 4'b1101, 0, 499);
    expect_commit("in the cycle of the switch to the active copy", active, next, 4'b1101, ERR_STREAM, 500);
  endtask

  initial begin
    moved_cases();
    scenario_start_timeout_stop();
    scenario_switch();
    scenario_timed_out_switch_and_stop();
    scenario_partner_schedule();
    interval_cases();
    binary64_cases();
    fixed_cases();
    other_cases();
    random_cases();
    $display("RESULT kt_ref_model checks=%0d errors=%0d", checks, errors);
    $finish;
  end

endmodule
