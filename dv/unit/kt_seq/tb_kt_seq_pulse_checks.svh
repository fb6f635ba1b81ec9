// Checks of the directed pulse width cases, included in the testbench module

// pulse width jobs of the directed cases with a value, and without
int unsigned pulse_valued[NUM_CH];
int unsigned pulse_empty[NUM_CH];

always @(posedge clk) begin
  if (cases != null && job_valid === 1'b1 && job.meta.mode == MODE_PULSE) begin
    if (job.meta.kind == JOB_RECIP) begin
      pulse_valued[job.meta.channel] <= pulse_valued[job.meta.channel] + 1;
    end else begin
      pulse_empty[job.meta.channel] <= pulse_empty[job.meta.channel] + 1;
    end
  end
end

// Every job was compared with the model's as it left. Here the cases must have happened, and the
// ticks that fell between f and r2 must have left the measurements whole.
task automatic check_pulse_cases();
  for (int ch = 0; ch < NUM_CH; ch++) begin
    $display("pulse width case channel %0d: %0d measurements, %0d jobs with a value, %0d without,",
             ch, models[ch].seen[CASE_PULSE_DONE], pulse_valued[ch], pulse_empty[ch]);
    $display("  %0d cycles a tick was held, %0d TRIG stamps of another epoch", cases.held_ticks[ch],
             models[ch].seen[CASE_PULSE_OTHER_EPOCH]);
  end
  $display("pulse width cases: %0d deferred switch arms, %0d re-arms of another epoch (%0d empty)",
           cases.deferred_switches, cases.foreign_arms, cases.foreign_empty);
  $display("pulse width cases: %0d stops right behind r2", cases.stops_after_r2);
  $display("pulse width cases: r1 on a count ending in 16'hFFFF measured %0d times on E rising,",
           cases.wrap_done[0]);
  $display("  %0d times on E falling", cases.wrap_done[1]);

  // S = 96 on 100 kHz, and S 40 cycles longer than the pulse
  for (int ch = 0; ch < 2; ch++) begin
    check(models[ch].seen[CASE_PULSE_DONE] >= 15 && pulse_valued[ch] >= 10,
          $sformatf("channel %0d: %0d measurements, %0d jobs with a value", ch,
                    models[ch].seen[CASE_PULSE_DONE], pulse_valued[ch]));
    check(cases.held_ticks[ch] != 0, $sformatf("channel %0d: no tick held", ch));
  end
  check(pulse_empty[0] <= 2, $sformatf("channel 0: %0d gates without a measurement",
                                       pulse_empty[0]));

  // stop tokens in the cycle after r2, whose gate must still take that measurement
  check(cases.stops_after_r2 >= 3 && models[1].seen[CASE_PULSE_STOP] >= 3,
        "channel 1: too few stops right behind r2");

  // switch ticks behind the old epoch's triggered arms
  check(cases.deferred_switches >= 3 && models[2].seen[CASE_PULSE_DONE] >= 20 &&
        pulse_valued[2] >= 10, "channel 2: too few deferred switches or measurements");

  // re-arms of the old epoch after the switch into pulse width
  check(cases.foreign_arms >= 3 && models[3].seen[CASE_PULSE_OTHER_EPOCH] != 0 &&
        pulse_valued[3] != 0, "channel 3: no measurement after a switch with an old-epoch re-arm");
  check(cases.foreign_empty != 0, "channel 3: no old-epoch re-arm timed out");
  $display("pulse width cases: old-epoch re-arms timed out in an open gate %0d %s, %0d %s",
           models[3].seen[CASE_STALE_TRIG_PULSE], "in pulse width",
           models[3].seen[CASE_STALE_TRIG_RECIP], "in reciprocal,");
  $display("  %0d beside a waiting time interval measurement", models[3].seen[CASE_STALE_TRIG_TI]);

  // the falling-edge correction of pw carried into the upper half of n_r1, and not on E rising
  check(cases.wrap_done[0] != 0 && cases.wrap_done[1] != 0,
        "channel 2: no measurement from an r1 on a count ending in 16'hFFFF on each edge");
endtask
