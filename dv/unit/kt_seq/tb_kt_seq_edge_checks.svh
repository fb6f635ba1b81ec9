  // The directed cases of far tick numbers and of B's first stamp, beside the model's checks:
  // the first stamp and the stale re-arm answer give no interval, the stale answer and the moved
  // B's stamp re-arm nothing, and the counted channel stays unquiet over the long silence of its
  // partner. In the new partner's case B is re-armed once, from its switch stamp, never with A's
  // old epoch, and both the old partner's stamp and the re-arm's answer pair.
  task automatic check_edge_cases();
    check(edges_run != null, "directed edge cases did not run");
    if (edges_run == null) return;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      check(edges_run.items[ch].size() == 0,
            $sformatf("directed edge cases: channel %0d's records not all driven", ch));
    end
    check(edges_run.rearms == 1 && edges_run.b_triggers == 1,
          $sformatf("directed edge cases: %0d re-arms of B expected by the model, %0d seen",
                    edges_run.rearms, edges_run.b_triggers));
    check(edges_run.intervals == 3,
          $sformatf("directed edge cases: %0d intervals, expected 3", edges_run.intervals));
    check(edges_run.quiet_cycles == edges_run.quiet_to - edges_run.quiet_from
          && edges_run.quiet_high == 0,
          $sformatf("directed edge cases: counted channel quiet in %0d of %0d cycles of the silence",
                    edges_run.quiet_high, edges_run.quiet_cycles));
    check(edges_run.window_rearms == 1 && edges_run.window_b_triggers == 1
          && edges_run.window_old_rearms == 0,
          $sformatf({"new partner's case: %0d re-arms of B expected by the model, %0d seen, ",
                     "%0d of them with A's old epoch"}, edges_run.window_rearms,
                    edges_run.window_b_triggers, edges_run.window_old_rearms));
    check(edges_run.window_intervals == 2,
          $sformatf("new partner's case: %0d intervals, expected 2", edges_run.window_intervals));
    $display("directed edge cases: %0d intervals, %0d re-arms of B, quiet low %0d cycles",
             edges_run.intervals, edges_run.b_triggers,
             edges_run.quiet_cycles - edges_run.quiet_high);
    $display("new partner's case: %0d intervals, %0d re-arms of B, %0d with A's old epoch",
             edges_run.window_intervals, edges_run.window_b_triggers,
             edges_run.window_old_rearms);
  endtask
