// Checks of the directed gate-by-partner totalize case, included in the testbench module

// Every job and trigger was compared with the model's as it came out. Here the case must have
// happened: old-epoch re-arms of channel 2 answered after its switch into totalize gated by
// channel 1, some of them while the first trigger of the new epoch was still unanswered.
task automatic check_total_cases();
  $display("totalize cases: %0d switches into totalize, %0d old-epoch re-arms (%0d empty)",
           totals.switches_to_total, totals.foreign_arms, totals.foreign_empty);
  $display("  %0d old-epoch TRIG records with a trigger unanswered, %0d triggers, %0d gates",
           models[2].seen[CASE_TOTAL_PARTNER_OTHER_EPOCH],
           models[2].seen[CASE_TOTAL_PARTNER_TRIGGER], models[2].seen[CASE_TOTAL_PARTNER_GATE]);
  check(totals.switches_to_total >= 4 && totals.foreign_arms >= 4,
        "channel 2: too few switches into totalize with an old-epoch re-arm");
  check(totals.foreign_empty != 0, "channel 2: no old-epoch re-arm timed out");
  check(models[2].seen[CASE_TOTAL_PARTNER_OTHER_EPOCH] >= 2,
        "channel 2: no old-epoch TRIG record met an unanswered trigger");
  check(models[2].seen[CASE_TOTAL_PARTNER_GATE] != 0, "channel 2: no gated totalize job");
  $display("  %0d commits into the pair (%0d with P's last tick late), %0d of C alone %s (%0d %s)",
           totals.pair_switches, totals.late_ticks, totals.alone_switches, "out of totalize",
           totals.partner_switches, "onto Q");
  $display("  tick records after C's switch, before its switch stamp: %0d %s, %0d %s, %0d %s",
           totals.window_pair, "into the pair", totals.window_alone, "to another mode",
           totals.window_partner, "of Q");
  check(totals.window_pair != 0 && totals.window_alone != 0 && totals.window_partner != 0,
        "channel 2: a commit out of totalize without a tick record between switch and stamp");
endtask
