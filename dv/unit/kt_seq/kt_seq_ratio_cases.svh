// Directed ratio cases: a waiting job whose B gate can no longer come, a ratio A that followed
// another channel before, a third B gate arriving with A's closing record, a B that follows A's
// new schedule under its old epoch, a B that leaves A's schedule under its old epoch, and kept
// gates across a stop. Channel 0 is A and channel 1 its B, both on ticks 100 cycles apart with
// A's boundary every second tick. Channel 2 is the channel that A follows before the ratio
// commit of the second kind, and the one that B moves to. A record carries tick k of its case,
// which falls in cycle at + 100 k, or the tick that the case gives, both counted from a base that
// each case moves past the ticks of the one before, as a tick count never goes back. Every case
// ends with its channels stopped, so each starts from stopped channels.
class ratio_case_source;
  localparam int unsigned TICK_CYCLES = 100;
  localparam int unsigned GAP_CYCLES = 400;
  localparam int unsigned ROUNDS = 2;
  localparam int unsigned CH_A = 0;
  localparam int unsigned CH_B = 1;
  localparam int unsigned CH_C = 2;

  stimulus                      items           [NUM_CH][$];
  logic        [   EPOCH_W-1:0] epoch;
  logic        [   COUNT_W-1:0] count           [NUM_CH];
  int                           at;
  int                           tick_base;

  // rounds driven of each case
  int unsigned                  switch_older;
  int unsigned                  stop_b_first;
  int unsigned                  b_stopped_a_runs;
  int unsigned                  both_silent;
  int unsigned                  silent_running;
  int unsigned                  followed_before;
  int unsigned                  third_gate;
  int unsigned                  leader_switch;
  int unsigned                  merged_switch_tick;
  int unsigned                  merged_switch_late;
  int unsigned                  b_leaves_schedule;
  int unsigned                  stale_after_stop;

  // first epochs after a jump, where a channel's epochs go back by their sign
  logic        [   EPOCH_W-1:0] jumped          [$];

  function new(int start);
    at    = start;
    tick_base = 1;
    epoch = '0;
    foreach (count[ch]) count[ch] = COUNT_W'({$urandom, $urandom});
    switch_older       = 0;
    stop_b_first       = 0;
    b_stopped_a_runs   = 0;
    both_silent        = 0;
    silent_running     = 0;
    followed_before    = 0;
    third_gate         = 0;
    leader_switch      = 0;
    merged_switch_tick = 0;
    merged_switch_late = 0;
    b_leaves_schedule  = 0;
    stale_after_stop   = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      case_switch_closes_older();
      case_stop_b_first();
      case_b_stopped_a_runs();
      case_both_silent();
      case_silent_running();
      case_followed_before();
      case_third_gate();
      case_leader_switch(1'b1);
      case_leader_switch(1'b0);
      case_merged_switch_tick();
      case_merged_switch_late();
      case_b_leaves_schedule(1'b1);
      case_b_leaves_schedule(1'b0);
      case_stale_after_stop();
    end
  endfunction

  local function kt_ch_cfg_t settings(bit enable, kt_mode_e mode, kt_arm_source_e source,
                                      int unsigned partner, int unsigned gate_ticks);
    kt_ch_cfg_t cfg;
    cfg            = random_cfg(1'b1, 1'b0);
    cfg.enable     = enable;
    cfg.mode       = enable ? mode : MODE_RECIP;
    cfg.stream     = 1'b0;
    cfg.fall_edge  = 1'b0;
    cfg.holdoff    = '0;
    cfg.arm_source = source;
    cfg.partner    = CH_W'(partner);
    cfg.sample     = SAMPLE_W'(TICK_CYCLES);
    cfg.gate       = GATE_W'(gate_ticks);
    return cfg;
  endfunction

  local function kt_ch_cfg_t ratio_a();
    return settings(1'b1, MODE_RATIO, ARM_OWN, CH_B, 2);
  endfunction

  local function kt_ch_cfg_t ratio_b();
    return settings(1'b1, MODE_RECIP, ARM_PARTNER, CH_A, 2);
  endfunction

  local function kt_ch_cfg_t stopped();
    return settings(1'b0, MODE_RECIP, ARM_OWN, 0, 2);
  endfunction

  // one record of a channel; cfg is loaded by a switch record
  local function void record(int unsigned ch, int cycle, kt_rec_kind_e kind, bit boundary,
                             bit switch_record, kt_ch_cfg_t cfg, logic [GATE_IDX_W-1:0] gate,
                             bit by_stop = 1'b0, int tick_number = -1,
                             int unsigned tick_channel = CH_A);
    stimulus item;
    item                      = new();
    item.cap                  = '0;
    item.fine                 = '0;
    item.gap                  = 0;
    item.at                   = cycle;
    item.cfg                  = cfg;
    item.cap.kind             = kind;
    item.cap.tag.kind         = (kind == REC_TOKEN) ? TAG_SWITCH : TAG_MEAS;
    item.cap.tag.epoch        = epoch;
    item.cap.tag.epoch_switch = switch_record;
    item.cap.tag.stop         = kind == REC_TOKEN && !cfg.enable;
    item.cap.by_stop          = by_stop;
    if (kind != REC_TOKEN) begin
      item.cap.tag.gate         = gate;
      item.cap.tag.boundary     = boundary;
      item.cap.tag.tick         = TICK_W'(tick_base + ((tick_number < 0)
                                                     ? (cycle - at) / TICK_CYCLES : tick_number));
      item.cap.tag.tick_channel = CH_W'(tick_channel);
    end
    if (kind == REC_STAMP) begin
      count[ch]      = count[ch] + COUNT_W'($urandom_range(40, 200));
      item.cap.code  = CODE_W'($urandom_range(0, TAPS));
      item.fine.fine = FINE_W'($urandom_range(0, FULL_FINE - 1));
    end
    item.cap.count = count[ch];
    items[ch].push_back(item);
  endfunction

  // a tick stamp of A's schedule, or of the one named, boundary at every second tick
  local function void tick(int unsigned ch, int unsigned k, int offset, kt_ch_cfg_t cfg,
                           int unsigned tick_channel = CH_A);
    record(ch, at + int'(k * TICK_CYCLES) + offset, REC_STAMP, k % 2 == 0, 1'b0, cfg,
           GATE_IDX_W'(k / 2), 1'b0, -1, tick_channel);
  endfunction

  local function void start_pair();
    epoch = epoch + 1'b1;
    record(CH_A, at, REC_TOKEN, 1'b0, 1'b1, ratio_a(), '0);
    record(CH_B, at, REC_TOKEN, 1'b0, 1'b1, ratio_b(), '0);
    at += 20;
  endfunction

  local function void next_case(int unsigned ticks);
    at += int'(ticks * TICK_CYCLES) + GAP_CYCLES;
    tick_base += 1000;
  endfunction

  // A's stop closes gate 3 while B's input is silent, and B's switch onto its own schedule
  // closes B's gate 2 flagged no-signal: A's job leaves at B's switch record.
  local function void case_switch_closes_older();
    start_pair();
    for (int unsigned k = 0; k < 8; k++) begin
      tick(CH_A, k, 0, ratio_a());
      if (k < 5) tick(CH_B, k, 4, ratio_b());
    end
    record(CH_B, at + 5 * TICK_CYCLES + 60, REC_EMPTY, 1'b0, 1'b0, ratio_b(), 2);
    epoch = epoch + 1'b1;
    record(CH_A, at + 7 * TICK_CYCLES + 30, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    record(CH_B, at + 7 * TICK_CYCLES + 200, REC_EMPTY, 1'b1, 1'b1,
           settings(1'b1, MODE_RECIP, ARM_OWN, CH_A, 2), '0, 1'b0, 1, CH_B);
    epoch = epoch + 1'b1;
    record(CH_B, at + 7 * TICK_CYCLES + 300, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    switch_older++;
    next_case(8);
  endfunction

  // One commit stops both, and B's stop token, which closes B's gate 2 partial for A's waiting
  // gate 2, comes before A's, which closes A's gate 3.
  local function void case_stop_b_first();
    start_pair();
    for (int unsigned k = 0; k < 8; k++) begin
      tick(CH_A, k, 0, ratio_a());
      if (k < 5) tick(CH_B, k, 4, ratio_b());
    end
    record(CH_B, at + 5 * TICK_CYCLES + 60, REC_EMPTY, 1'b0, 1'b0, ratio_b(), 2);
    epoch = epoch + 1'b1;
    record(CH_B, at + 7 * TICK_CYCLES + 20, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    record(CH_A, at + 7 * TICK_CYCLES + 40, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    stop_b_first++;
    next_case(8);
  endfunction

  // B stops while A goes on in ratio for two gates, then A's switch arm into reciprocal mode
  // times out and A stays silent, so A closes no further gate.
  local function void case_b_stopped_a_runs();
    start_pair();
    for (int unsigned k = 0; k < 8; k++) begin
      tick(CH_A, k, 0, ratio_a());
      if (k < 4) tick(CH_B, k, 4, ratio_b());
    end
    epoch = epoch + 1'b1;
    record(CH_B, at + 3 * TICK_CYCLES + 30, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    record(CH_A, at + 8 * TICK_CYCLES + 60, REC_EMPTY, 1'b1, 1'b1,
           settings(1'b1, MODE_RECIP, ARM_OWN, CH_B, 2), '0);
    record(CH_A, at + 10 * TICK_CYCLES + 60, REC_EMPTY, 1'b1, 1'b0,
           settings(1'b1, MODE_RECIP, ARM_OWN, CH_B, 2), 1);
    epoch = epoch + 1'b1;
    record(CH_A, at + 11 * TICK_CYCLES, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    b_stopped_a_runs++;
    next_case(11);
  endfunction

  // Both inputs fall silent. B's switch closes no gate and sends A's gate 2 away, and A's switch
  // into reciprocal mode times out and closes A's gate 3.
  local function void case_both_silent();
    kt_ch_cfg_t a_own;
    start_pair();
    for (int unsigned k = 0; k < 8; k++) begin
      tick(CH_A, k, 0, ratio_a());
      if (k < 4) tick(CH_B, k, 4, ratio_b());
    end
    record(CH_B, at + 4 * TICK_CYCLES + 60, REC_EMPTY, 1'b1, 1'b0, ratio_b(), 2);
    epoch = epoch + 1'b1;
    a_own = settings(1'b1, MODE_RECIP, ARM_OWN, CH_B, 2);
    record(CH_B, at + 8 * TICK_CYCLES + 40, REC_EMPTY, 1'b1, 1'b1,
           settings(1'b1, MODE_RECIP, ARM_PARTNER, CH_A, 2), '0);
    record(CH_A, at + 8 * TICK_CYCLES + 70, REC_EMPTY, 1'b1, 1'b1, a_own, '0);
    epoch = epoch + 1'b1;
    record(CH_A, at + 9 * TICK_CYCLES, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    record(CH_B, at + 9 * TICK_CYCLES + 20, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    both_silent++;
    next_case(9);
  endfunction

  // Both inputs fall silent while the pair runs on. B has no gate open when A's empty boundary
  // closes A's gate 2, and B's empty boundary of the same tick moves B's position past it, so
  // A's job leaves without waiting for either input or a commit.
  local function void case_silent_running();
    start_pair();
    for (int unsigned k = 0; k < 6; k++) begin
      tick(CH_A, k, 0, ratio_a());
      if (k < 4) tick(CH_B, k, 4, ratio_b());
    end
    for (int unsigned k = 4; k < 12; k++) begin
      if (k >= 6) begin
        record(CH_A, at + int'(k * TICK_CYCLES) + 60, REC_EMPTY, k % 2 == 0, 1'b0, ratio_a(),
               GATE_IDX_W'(k / 2));
      end
      record(CH_B, at + int'(k * TICK_CYCLES) + 64, REC_EMPTY, k % 2 == 0, 1'b0, ratio_b(),
             GATE_IDX_W'(k / 2));
    end
    epoch = epoch + 1'b1;
    record(CH_A, at + 12 * TICK_CYCLES, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    record(CH_B, at + 12 * TICK_CYCLES + 20, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    silent_running++;
    next_case(12);
  endfunction

  // Channel 0 follows channel 2, then one commit makes it a ratio A of channel 1 on its own
  // schedule, with a boundary every fourth tick, while channel 2 goes on with one every second.
  // Channel 0's switch stamp comes 250 cycles late, after channel 2 has closed gate 0 of the new
  // epoch. Channel 0's gate 0 must take channel 1's gate 0.
  local function void case_followed_before();
    kt_ch_cfg_t c_own;
    kt_ch_cfg_t a_follow;
    kt_ch_cfg_t a_ratio;
    c_own    = settings(1'b1, MODE_RECIP, ARM_OWN, CH_C, 2);
    a_follow = settings(1'b1, MODE_RECIP, ARM_PARTNER, CH_C, 2);
    a_ratio  = settings(1'b1, MODE_RATIO, ARM_OWN, CH_B, 4);
    epoch    = epoch + 1'b1;
    record(CH_C, at, REC_TOKEN, 1'b0, 1'b1, c_own, '0);
    record(CH_A, at, REC_TOKEN, 1'b0, 1'b1, a_follow, '0);
    at += 20;
    for (int unsigned k = 0; k < 4; k++) begin
      tick(CH_C, k, 0, c_own, CH_C);
      tick(CH_A, k, 3, a_follow, CH_C);
    end

    // the commit: all three switch at channel 2's boundary of tick 4
    epoch = epoch + 1'b1;
    record(CH_C, at + 4 * TICK_CYCLES, REC_STAMP, 1'b1, 1'b1, c_own, '0, 1'b0, -1, CH_C);
    record(CH_B, at + 4 * TICK_CYCLES + 6, REC_STAMP, 1'b1, 1'b1, ratio_b(), '0);
    record(CH_A, at + 6 * TICK_CYCLES + 50, REC_STAMP, 1'b1, 1'b1, a_ratio, '0, 1'b0, 4);
    for (int unsigned k = 5; k < 14; k++) begin
      record(CH_C, at + int'(k * TICK_CYCLES), REC_STAMP, k % 2 == 0, 1'b0, c_own,
             GATE_IDX_W'((k - 4) / 2), 1'b0, -1, CH_C);
      record(CH_B, at + int'(k * TICK_CYCLES) + 6, REC_STAMP, k % 4 == 0, 1'b0, ratio_b(),
             GATE_IDX_W'((k - 4) / 4));
      if (k >= 7) begin
        record(CH_A, at + int'(k * TICK_CYCLES) + 3, REC_STAMP, k % 4 == 0, 1'b0, a_ratio,
               GATE_IDX_W'((k - 4) / 4));
      end
    end
    epoch = epoch + 1'b1;
    record(CH_A, at + 14 * TICK_CYCLES, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    record(CH_B, at + 14 * TICK_CYCLES, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    record(CH_C, at + 14 * TICK_CYCLES + 20, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    followed_before++;
    next_case(14);
  endfunction

  // A's input stops in its gate 2 while B closes gates 2 and 3 and has 4 open. One commit stops
  // both, and their stop tokens come in one cycle: A's gate 2 enters the holding register as
  // B's gate 4 arrives as the third, and must still take B's gate 2.
  local function void case_third_gate();
    start_pair();
    for (int unsigned k = 0; k < 10; k++) begin
      if (k < 5) tick(CH_A, k, 0, ratio_a());
      tick(CH_B, k, 4, ratio_b());
    end
    record(CH_A, at + 9 * TICK_CYCLES + 40, REC_EMPTY, 1'b0, 1'b0, ratio_a(), 2, 1'b1);
    epoch = epoch + 1'b1;
    record(CH_A, at + 9 * TICK_CYCLES + 50, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    record(CH_B, at + 9 * TICK_CYCLES + 50, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    third_gate++;
    next_case(10);
  endfunction

  // A commit puts A on its own schedule in reciprocal mode at A's boundary of tick 4 and moves B
  // to follow channel 2, whose boundary is far off. Until then B follows A's new schedule under
  // its old epoch, with A's new gate indices from 0. With B silent over A's last ratio gate 1,
  // B's record of tick 4, A's closing tick, moves B's position past A's job 1, which leaves on
  // it. B's later gate of index 1, which covers ticks 6 to 8 of A's new schedule, closes clean
  // before A's late record of tick 8 closes A's new gate 0, and must not pair. With B running,
  // B's record of tick 4 closes B's gate 1, which pairs.
  local function void case_leader_switch(bit silent);
    kt_ch_cfg_t a_own;
    kt_ch_cfg_t b_moved;
    a_own   = settings(1'b1, MODE_RECIP, ARM_OWN, CH_B, 2);
    b_moved = settings(1'b1, MODE_RECIP, ARM_PARTNER, CH_C, 2);
    start_pair();
    for (int unsigned k = 0; k < 4; k++) begin
      tick(CH_A, k, 0, ratio_a());
      if (!silent || k < 2) tick(CH_B, k, 4, ratio_b());
    end
    if (silent) begin
      record(CH_B, at + 2 * TICK_CYCLES + 60, REC_EMPTY, 1'b1, 1'b0, ratio_b(), 1);
      record(CH_B, at + 3 * TICK_CYCLES + 60, REC_EMPTY, 1'b0, 1'b0, ratio_b(), 1);
    end

    // A switches, B goes on with A's new indices under the old epoch
    epoch = epoch + 1'b1;
    record(CH_A, at + 4 * TICK_CYCLES, REC_STAMP, 1'b1, 1'b1, a_own, '0);
    record(CH_A, at + 5 * TICK_CYCLES, REC_STAMP, 1'b0, 1'b0, a_own, '0);
    epoch = epoch - 1'b1;
    if (silent) begin
      record(CH_B, at + 4 * TICK_CYCLES + 60, REC_EMPTY, 1'b1, 1'b0, b_moved, '0);
    end else begin
      record(CH_B, at + 4 * TICK_CYCLES + 4, REC_STAMP, 1'b1, 1'b0, b_moved, '0);
    end
    for (int unsigned k = 5; k < 11; k++) begin
      record(CH_B, at + int'(k * TICK_CYCLES) + 4, REC_STAMP, k % 2 == 0, 1'b0, b_moved,
             GATE_IDX_W'((k - 4) / 2));
    end
    epoch = epoch + 1'b1;
    record(CH_A, at + 8 * TICK_CYCLES + 60, REC_STAMP, 1'b1, 1'b0, a_own, 2);
    record(CH_A, at + 9 * TICK_CYCLES, REC_STAMP, 1'b0, 1'b0, a_own, 2);
    record(CH_A, at + 10 * TICK_CYCLES, REC_STAMP, 1'b1, 1'b0, a_own, 3);

    // B's switch onto channel 2's schedule, then a commit stops both
    record(CH_B, at + 11 * TICK_CYCLES + 30, REC_STAMP, 1'b1, 1'b1, b_moved, '0, 1'b0, 500,
           CH_C);
    epoch = epoch + 1'b1;
    record(CH_A, at + 12 * TICK_CYCLES, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    record(CH_B, at + 12 * TICK_CYCLES + 20, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    leader_switch++;
    next_case(12);
  endfunction

  // B's input pauses over A's last ratio gate 1. B's arm of tick 1 is answered only after tick 6,
  // and its deferred arm merges ticks 2 to 6, A's switching tick 4 among them, into one late
  // boundary record of A's new gate 1 under B's old epoch. That record comes after A's job 1
  // closed on tick 4, so it moves B's position past the job, which leaves without B. B's later
  // gate of index 1 spans ticks 6 to 8 of A's new schedule and must not pair. A's input pauses
  // after its switch, so A's next close comes after that gate.
  local function void case_merged_switch_tick();
    kt_ch_cfg_t a_own;
    kt_ch_cfg_t b_moved;
    a_own   = settings(1'b1, MODE_RECIP, ARM_OWN, CH_B, 2);
    b_moved = settings(1'b1, MODE_RECIP, ARM_PARTNER, CH_C, 2);
    start_pair();
    for (int unsigned k = 0; k < 4; k++) begin
      tick(CH_A, k, 0, ratio_a());
    end
    tick(CH_B, 0, 4, ratio_b());
    record(CH_B, at + 6 * TICK_CYCLES + 40, REC_STAMP, 1'b0, 1'b0, ratio_b(), '0, 1'b0, 1);

    // A switches, and its arm of tick 5 is answered after tick 8, which merges ticks 6 to 8
    epoch = epoch + 1'b1;
    record(CH_A, at + 4 * TICK_CYCLES, REC_STAMP, 1'b1, 1'b1, a_own, '0);
    record(CH_A, at + 8 * TICK_CYCLES + 60, REC_STAMP, 1'b0, 1'b0, a_own, '0, 1'b0, 5);
    record(CH_A, at + 8 * TICK_CYCLES + 70, REC_STAMP, 1'b1, 1'b0, a_own, 2, 1'b0, 8);
    record(CH_A, at + 9 * TICK_CYCLES, REC_STAMP, 1'b0, 1'b0, a_own, 2);
    record(CH_A, at + 10 * TICK_CYCLES, REC_STAMP, 1'b1, 1'b0, a_own, 3);

    // B's merged arm and the ticks after it, with A's new indices under the old epoch
    epoch = epoch - 1'b1;
    record(CH_B, at + 6 * TICK_CYCLES + 50, REC_STAMP, 1'b1, 1'b0, b_moved, 1, 1'b0, 6);
    for (int unsigned k = 7; k < 11; k++) begin
      record(CH_B, at + int'(k * TICK_CYCLES) + 4, REC_STAMP, k % 2 == 0, 1'b0, b_moved,
             GATE_IDX_W'((k - 4) / 2));
    end

    // B's switch onto channel 2's schedule, then a commit stops both
    epoch = epoch + 1'b1;
    record(CH_B, at + 11 * TICK_CYCLES + 30, REC_STAMP, 1'b1, 1'b1, b_moved, '0, 1'b0, 500,
           CH_C);
    epoch = epoch + 1'b1;
    record(CH_A, at + 12 * TICK_CYCLES, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    record(CH_B, at + 12 * TICK_CYCLES + 20, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    merged_switch_tick++;
    next_case(12);
  endfunction

  // As above, but A's switch arm of tick 4 waits for its edge until after tick 8, so A's job 1
  // comes when B has already closed its gate of index 1 on A's new schedule, which began on
  // tick 6. That gate must not pair. B's gate 0, which B's merged record closes, pairs with A's
  // job 0.
  local function void case_merged_switch_late();
    kt_ch_cfg_t a_own;
    kt_ch_cfg_t b_moved;
    a_own   = settings(1'b1, MODE_RECIP, ARM_OWN, CH_B, 2);
    b_moved = settings(1'b1, MODE_RECIP, ARM_PARTNER, CH_C, 2);
    start_pair();
    for (int unsigned k = 0; k < 4; k++) begin
      tick(CH_A, k, 0, ratio_a());
    end
    tick(CH_B, 0, 4, ratio_b());
    record(CH_B, at + 6 * TICK_CYCLES + 40, REC_STAMP, 1'b0, 1'b0, ratio_b(), '0, 1'b0, 1);

    // A's switch stamp of tick 4, then one arm for ticks 5 to 8
    epoch = epoch + 1'b1;
    record(CH_A, at + 8 * TICK_CYCLES + 50, REC_STAMP, 1'b1, 1'b1, a_own, '0, 1'b0, 4);
    record(CH_A, at + 8 * TICK_CYCLES + 60, REC_STAMP, 1'b1, 1'b0, a_own, 2, 1'b0, 8);
    record(CH_A, at + 9 * TICK_CYCLES, REC_STAMP, 1'b0, 1'b0, a_own, 2);
    record(CH_A, at + 10 * TICK_CYCLES, REC_STAMP, 1'b1, 1'b0, a_own, 3);

    // B's merged arm and the ticks after it, with A's new indices under the old epoch
    epoch = epoch - 1'b1;
    record(CH_B, at + 6 * TICK_CYCLES + 50, REC_STAMP, 1'b1, 1'b0, b_moved, 1, 1'b0, 6);
    for (int unsigned k = 7; k < 11; k++) begin
      record(CH_B, at + int'(k * TICK_CYCLES) + 4, REC_STAMP, k % 2 == 0, 1'b0, b_moved,
             GATE_IDX_W'((k - 4) / 2));
    end

    // B's switch onto channel 2's schedule, then a commit stops both
    epoch = epoch + 1'b1;
    record(CH_B, at + 11 * TICK_CYCLES + 30, REC_STAMP, 1'b1, 1'b1, b_moved, '0, 1'b0, 500,
           CH_C);
    epoch = epoch + 1'b1;
    record(CH_A, at + 12 * TICK_CYCLES, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    record(CH_B, at + 12 * TICK_CYCLES + 20, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    merged_switch_late++;
    next_case(12);
  endfunction

  // One commit stops A, or makes it follow channel 3, and moves B to follow channel 2. From A's
  // stop or join, B is armed on channel 2's ticks under its old epoch, and B's gate 2 stays open
  // up to B's switch at channel 2's boundary. A's job of gate 2, partial or closed by the join,
  // waits for B. B's first record of channel 2's schedule carries gate index 1, below the job's,
  // and shows that B has left A's schedule: the job leaves without B, and the gate that B's
  // switch closes is not kept.
  local function void case_b_leaves_schedule(bit a_stops);
    kt_ch_cfg_t a_joins;
    kt_ch_cfg_t b_moved;
    a_joins = settings(1'b1, MODE_RECIP, ARM_PARTNER, 3, 2);
    b_moved = settings(1'b1, MODE_RECIP, ARM_PARTNER, CH_C, 2);
    start_pair();
    for (int unsigned k = 0; k < 6; k++) begin
      tick(CH_A, k, 0, ratio_a());
      tick(CH_B, k, 4, ratio_b());
    end

    // A's stop or join
    epoch = epoch + 1'b1;
    if (a_stops) begin
      record(CH_A, at + 5 * TICK_CYCLES + 40, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    end else begin
      record(CH_A, at + 5 * TICK_CYCLES + 40, REC_STAMP, 1'b1, 1'b1, a_joins, '0, 1'b0, 700, 3);
      for (int unsigned k = 1; k < 4; k++) begin
        record(CH_A, at + int'(k * TICK_CYCLES) + 5 * TICK_CYCLES + 40, REC_STAMP, 1'b0, 1'b0,
               a_joins, '0, 1'b0, 700 + int'(k), 3);
      end
    end

    // B on channel 2's schedule under the old epoch, then its switch
    epoch = epoch - 1'b1;
    for (int unsigned k = 0; k < 3; k++) begin
      record(CH_B, at + int'(k * TICK_CYCLES) + 5 * TICK_CYCLES + 60, REC_STAMP, 1'b0, 1'b0,
             b_moved, 1, 1'b0, 300 + int'(k), CH_C);
    end
    epoch = epoch + 1'b1;
    record(CH_B, at + 8 * TICK_CYCLES + 60, REC_STAMP, 1'b1, 1'b1, b_moved, '0, 1'b0, 303, CH_C);

    // a commit stops both
    epoch = epoch + 1'b1;
    if (!a_stops) begin
      record(CH_A, at + 9 * TICK_CYCLES + 40, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    end
    record(CH_B, at + 9 * TICK_CYCLES + 60, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    b_leaves_schedule++;
    next_case(10);
  endfunction

  // A's input stops in its gate 2 while B closes gates 2 and 3, and one commit stops both. A's
  // partial gate 2 takes B's gate 2, and B's gate 3 must not stay kept: the pair starts again
  // 2^31 + 1 epochs later, where gate 3 of the old epoch would compare as newer than gate 0.
  local function void case_stale_after_stop();
    start_pair();
    for (int unsigned k = 0; k < 10; k++) begin
      if (k < 5) tick(CH_A, k, 0, ratio_a());
      tick(CH_B, k, 4, ratio_b());
    end
    record(CH_A, at + 9 * TICK_CYCLES + 40, REC_EMPTY, 1'b0, 1'b0, ratio_a(), 2, 1'b1);
    epoch = epoch + 1'b1;
    record(CH_A, at + 9 * TICK_CYCLES + 50, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    record(CH_B, at + 9 * TICK_CYCLES + 70, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    next_case(10);

    epoch = epoch + EPOCH_W'(32'h7fff_ffff);
    start_pair();
    jumped.push_back(epoch);
    for (int unsigned k = 0; k < 5; k++) begin
      tick(CH_A, k, 0, ratio_a());
      tick(CH_B, k, 4, ratio_b());
    end
    epoch = epoch + 1'b1;
    record(CH_A, at + 5 * TICK_CYCLES, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    record(CH_B, at + 5 * TICK_CYCLES + 20, REC_TOKEN, 1'b0, 1'b1, stopped(), '0);
    stale_after_stop++;
    next_case(5);

    // back to the range of the epochs before the jump
    epoch = epoch + EPOCH_W'(32'h8000_0000);
    jumped.push_back(epoch + 1'b1);
  endfunction
endclass
