// Random commits that move followers, stop, start and join leaders and swap pairs

// The settings of all four channels as one commit leaves them
class kt_sweep_config;
  kt_ch_settings ch[NUM_CH];

  function new();
    for (int c = 0; c < NUM_CH; c++) ch[c] = new(c);
  endfunction

  function kt_sweep_config copy();
    kt_sweep_config other = new();
    for (int c = 0; c < NUM_CH; c++) other.ch[c] = ch[c].copy();
    return other;
  endfunction

  function bit leader(int c);
    return ch[c].enable && !ch[c].arm_source;
  endfunction

  function bit follows(int c, int p);
    return ch[c].enable && ch[c].arm_source && int'(ch[c].partner) == p;
  endfunction

  // a commit that names c must also name its partner
  function bit paired(int c);
    return ch[c].mode == 3'd2 || ch[c].mode == 3'd3 || ch[c].arm_source;
  endfunction

  // c is the B that a ratio or time interval channel measures against
  function bit is_b(int c);
    int a = int'(ch[c].partner);
    return follows(c, a) && leader(a) && (ch[a].mode == 3'd2 || ch[a].mode == 3'd3) && int'(ch[a].partner) == c;
  endfunction

  function void followers_of(int p, output int list[$]);
    list.delete();
    for (int c = 0; c < NUM_CH; c++) if (c != p && follows(c, p)) list.push_back(c);
  endfunction

  function longint unsigned span(int c);
    return longint'(ch[c].sample) * longint'(ch[c].gate);
  endfunction

  // S and G of the schedule that c follows
  function longint unsigned schedule_span(int c);
    return ch[c].arm_source ? span(int'(ch[c].partner)) : span(c);
  endfunction

  function bit differs(kt_sweep_config other, int c);
    kt_ch_settings a = ch[c];
    kt_ch_settings b = other.ch[c];
    return a.enable != b.enable || a.mode != b.mode || a.fall_edge != b.fall_edge || a.stream != b.stream ||
           a.arm_source != b.arm_source || a.partner != b.partner || a.sample != b.sample || a.gate != b.gate ||
           a.holdoff != b.holdoff || a.timeout != b.timeout || a.nominal != b.nominal || a.block != b.block;
  endfunction

  function string describe();
    string line = "";
    for (int c = 0; c < NUM_CH; c++) begin
      kt_ch_settings s = ch[c];
      string role;
      if (!s.enable) role = "off";
      else if (s.arm_source) role = $sformatf("mode %0d on %0d", s.mode, s.partner);
      else if (s.mode == 3'd2 || s.mode == 3'd3) role = $sformatf("mode %0d B %0d S %0d G %0d", s.mode, s.partner, s.sample, s.gate);
      else role = $sformatf("mode %0d S %0d G %0d", s.mode, s.sample, s.gate);
      line = {line, $sformatf("%s%0d %s T %0d", c == 0 ? "" : ", ", c, role, s.timeout)};
    end
    return line;
  endfunction
endclass

// Each round draws a start configuration of paired channels around one kind
// of change, commits it, then commits the change itself, both written at a
// random place against a boundary of the channel that matters, with input
// pauses on the way. Every commit is checked at the ports: every enabled
// channel stays armed, every ratio takes B's gate from inside A's gate, and
// every commit completes in its bound. The model checks everything else.
class kt_test_sweep extends kt_test_edge_cases;

  // round foci
  localparam int FOCUS_MOVE_STOP = 0;
  localparam int FOCUS_MOVE_JOIN = 1;
  localparam int FOCUS_RATIO_MOVE = 2;
  localparam int FOCUS_MOVE_CHAIN = 3;
  localparam int FOCUS_LEADER_STOP = 4;
  localparam int FOCUS_START = 5;
  localparam int FOCUS_JOIN = 6;
  localparam int FOCUS_SWAP = 7;
  localparam int FOCUS_CROSS = 8;
  localparam int FOCUS_RANDOM = 9;
  localparam int FOCI = 10;

  // kinds of change in one commit
  localparam int KIND_MOVE_STOP = 0;
  localparam int KIND_MOVE_JOIN = 1;
  localparam int KIND_MOVE_KEEP = 2;
  localparam int KIND_MOVE_CHAIN = 3;
  localparam int KIND_B_MOVE = 4;
  localparam int KIND_LEADER_STOP = 5;
  localparam int KIND_START = 6;
  localparam int KIND_JOIN = 7;
  localparam int KIND_LEAVE = 8;
  localparam int KIND_SWAP = 9;
  localparam int KIND_CROSS = 10;
  localparam int KIND_RATIO = 11;
  localparam int KIND_INTERVAL = 12;
  localparam int KIND_TOTAL = 13;
  localparam int KIND_MODE = 14;
  localparam int KINDS = 15;

  // where the write fell against the boundary it aimed at
  localparam int TIMING_NONE = 0;
  localparam int TIMING_BEFORE = 1;
  localparam int TIMING_ON = 2;
  localparam int TIMING_AFTER = 3;
  localparam int TIMING_FAR = 4;
  localparam int TIMINGS = 5;

  typedef struct {
    int ch;
    int index;
  } result_ref_t;

  int unsigned rounds = 10;
  kt_rng rng;
  real freq[NUM_CH];
  kt_sweep_config active;

  // epochs and stops as the commits gave them
  int unsigned channel_epoch[NUM_CH];
  longint unsigned stop_cycle[NUM_CH][int unsigned];

  // arm check: the first arm of a running channel, and where the unchecked part starts
  longint unsigned enabled_since[NUM_CH];
  longint unsigned unchecked_from[NUM_CH];

  // ratio and time interval results of the result ring not yet checked
  int unsigned result_next[NUM_CH];
  result_ref_t waiting[$];

  // Pauses for the round that moves a ratio's B: the pair starts (stage 1)
  // with the pauses placed from its first tick, and A switches at the
  // boundary that closes its gate 1 (stage 2). B's late record then merges
  // A's switching tick into A's new gate 1, above B's gate 0.
  int recipe_stage;
  int recipe_a = -1;
  int recipe_b = -1;
  int recipe_q = -1;
  bit recipe_wanted;
  bit recipe_placed;
  longint unsigned recipe_switch;
  longint unsigned recipe_span_new;

  // counts for the report
  int unsigned commits;
  int unsigned accepted_commits;
  int unsigned refused[16];
  int unsigned kinds[KINDS];
  int unsigned timings[TIMINGS];
  int unsigned foci[FOCI];
  int unsigned long_waits;
  int unsigned recipe_rounds;
  int unsigned windows_checked;
  int unsigned ratio_checked;
  int unsigned ratio_left;
  int unsigned interval_checked;
  real worst_gap_share;
  real worst_done_share;

  function new(kt_env env, string scenario);
    super.new(env, scenario);
    void'($value$plusargs("SWEEP_ROUNDS=%d", rounds));
  endfunction

  function longint unsigned budget();
    return 500_000 * longint'(rounds) + 1_000_000;
  endfunction

  function string focus_name(int focus);
    case (focus)
      FOCUS_MOVE_STOP: return "follower moves, old partner stops";
      FOCUS_MOVE_JOIN: return "follower moves, old partner joins a third";
      FOCUS_RATIO_MOVE: return "ratio B moves, A switches first";
      FOCUS_MOVE_CHAIN: return "follower moves to a channel leaving its leader";
      FOCUS_LEADER_STOP: return "leader stops";
      FOCUS_START: return "stopped channels start";
      FOCUS_JOIN: return "leader joins a third";
      FOCUS_SWAP: return "pair swaps";
      FOCUS_CROSS: return "two pairs swap crosswise";
      default: return "random settings";
    endcase
  endfunction

  function string kind_name(int kind);
    case (kind)
      KIND_MOVE_STOP: return "follower moved, old partner stopped";
      KIND_MOVE_JOIN: return "follower moved, old partner joined a third";
      KIND_MOVE_KEEP: return "follower moved, old partner runs on";
      KIND_MOVE_CHAIN: return "follower moved to a channel that leaves its leader";
      KIND_B_MOVE: return "B of a running ratio or time interval A moved";
      KIND_LEADER_STOP: return "leader stopped";
      KIND_START: return "channel started";
      KIND_JOIN: return "leader joined a third";
      KIND_LEAVE: return "follower went onto its own schedule";
      KIND_SWAP: return "pair swapped";
      KIND_CROSS: return "pairs swapped crosswise";
      KIND_RATIO: return "ratio pair";
      KIND_INTERVAL: return "time interval pair";
      KIND_TOTAL: return "gate-by-partner totalize";
      default: return "mode changed";
    endcase
  endfunction

  function string timing_name(int timing);
    case (timing)
      TIMING_BEFORE: return "just before";
      TIMING_ON: return "on";
      TIMING_AFTER: return "just after";
      TIMING_FAR: return "far from";
      default: return "untimed";
    endcase
  endfunction

  task body();
    int order[FOCI];
    bit ok = 1'b1;
    rng = new(kt_rng::mix(64'(env.cfg.seed) ^ 64'h5357_4545_5000_0001));
    env.continuity_strict = 1'b0;
    collect(4'b1111);
    setup_rings();
    fork
      watch_arms();
    join_none
    active = new();
    for (int c = 0; c < NUM_CH; c++) begin
      active.ch[c] = env.settings[c].copy();
      freq[c] = rng.range(2.5e6, 14.0e6);
      signal(c, freq[c], rng.range(-2.0e-5, 2.0e-5), 4.0);
      env.mode_check.input_paused[c] = 1'b1;
      unchecked_from[c] = kt_ref_pkg::NEVER;
      enabled_since[c] = kt_ref_pkg::NEVER;
    end
    // odd seeds run background calibration across every round
    if (env.cfg.seed % 2 == 1) background_calibration(12, 30_000, 4_000_000);
    env.note($sformatf("sweep: %0d rounds, FE_LATENCY %0d, background calibration %0d", rounds, env.cfg.fe_latency,
                       env.cfg.seed % 2));

    for (int round = 0; round < int'(rounds) && ok; round++) begin
      if (round % FOCI == 0) shuffle_foci(order);
      run_focus(order[round % FOCI], round, ok);
    end

    // everything off, then the rings read to the end
    if (ok) begin
      kt_sweep_config off = active.copy();
      for (int c = 0; c < NUM_CH; c++) make_off(off, c);
      commit_config(off, "stop all", -1, ok);
    end
    env.wait_cycles(3_000);
    rings.drain(200_000, "sweep");
    env.check(rings.rings[0].lost == 0 && rings.rings[0].overflow_records == 0,
              $sformatf("sweep: %0d stream records lost, %0d overflow records", rings.rings[0].lost,
                        rings.rings[0].overflow_records));
    expect_all_out(4'b1111, "sweep");
    check_results(1'b1);
    report();
  endtask

  // stimulus and settings

  // a draw below `limit` for 64-bit cycle arithmetic
  function longint unsigned below(longint unsigned limit);
    return longint'(rng.below(uint32_t'(limit)));
  endfunction

  function void shuffle_foci(output int order[FOCI]);
    for (int i = 0; i < FOCI; i++) order[i] = i;
    for (int i = FOCI - 1; i > 0; i--) begin
      int j = int'(rng.below(i + 1));
      int t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
  endfunction

  function void shuffle_channels(output int order[NUM_CH]);
    for (int i = 0; i < NUM_CH; i++) order[i] = i;
    for (int i = NUM_CH - 1; i > 0; i--) begin
      int j = int'(rng.below(i + 1));
      int t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
  endfunction

  // A far schedule puts its boundaries 15,360 to 48,000 cycles apart, well
  // beyond the arm bound, so a follower that waits for it shows the wait.
  function void draw_schedule(kt_ch_settings s, bit distant);
    if (distant) begin
      s.sample = 960 + rng.below(641);
      s.gate = 16 + rng.below(15);
    end else begin
      s.sample = 96 + rng.below(1105);
      s.gate = 2 + rng.below(19);
      while (s.sample * s.gate < 960) s.gate++;
    end
    s.timeout = 800 + rng.below(3201);
  endfunction

  // gates of 960 to 1,280 cycles, for the ratio round
  function void draw_short(kt_ch_settings s);
    s.sample = 96 + rng.below(65);
    s.gate = 5 + rng.below(4);
    while (s.sample * s.gate < 960) s.gate++;
  endfunction

  function void make_off(kt_sweep_config s, int c);
    s.ch[c].enable = 1'b0;
    s.ch[c].mode = 3'd0;
    s.ch[c].arm_source = 1'b0;
    s.ch[c].partner = 2'(c);
    s.ch[c].holdoff = 0;
    if (s.ch[c].sample * s.ch[c].gate < 960 || s.ch[c].sample > 2_400 || s.ch[c].timeout > 6_000)
      draw_schedule(s.ch[c], 1'b0);
  endfunction

  function void make_leader(kt_sweep_config s, int c, bit distant);
    make_off(s, c);
    s.ch[c].enable = 1'b1;
    draw_schedule(s.ch[c], distant);
  endfunction

  function void make_follower(kt_sweep_config s, int c, int p);
    make_off(s, c);
    s.ch[c].enable = 1'b1;
    s.ch[c].arm_source = 1'b1;
    s.ch[c].partner = 2'(p);
    draw_schedule(s.ch[c], 1'b0);
  endfunction

  function void ensure_leader(kt_sweep_config s, int c, bit distant);
    if (!s.leader(c) || (distant && s.span(c) < 15_000) || (!distant && s.span(c) > 24_000)) make_leader(s, c, distant);
  endfunction

  function void ensure_follower(kt_sweep_config s, int c, int p);
    if (!s.follows(c, p)) make_follower(s, c, p);
  endfunction

  // a channel whose role the focus leaves open: kept, or drawn again
  function void open_role(kt_sweep_config s, int c);
    int leaders[$];
    if (rng.chance(0.5)) return;
    for (int p = 0; p < NUM_CH; p++) if (p != c && s.leader(p)) leaders.push_back(p);
    case (rng.below(4))
      0: make_off(s, c);
      1: make_leader(s, c, rng.chance(0.25));
      default: begin
        if (leaders.size() != 0) make_follower(s, c, leaders[rng.below(leaders.size())]);
        else make_leader(s, c, 1'b0);
      end
    endcase
  endfunction

  // a follower whose partner no longer leads stops, leads, or follows another leader
  function void rehome(kt_sweep_config s, int c);
    int leaders[$];
    for (int p = 0; p < NUM_CH; p++) if (p != c && s.leader(p)) leaders.push_back(p);
    case (rng.below(3))
      0: make_off(s, c);
      1: make_leader(s, c, 1'b0);
      default: begin
        if (leaders.size() != 0) make_follower(s, c, leaders[rng.below(leaders.size())]);
        else make_off(s, c);
      end
    endcase
  endfunction

  // Modes of leaders and followers drawn again with the given chance, apart
  // from the fixed channels. B of a ratio stays in mode 0, so that its own
  // results carry the gate a ratio takes.
  function void draw_modes(kt_sweep_config s, bit [3:0] fixed, real chance);
    for (int c = 0; c < NUM_CH; c++) begin
      int list[$];
      int offs[$];
      if (fixed[c] || !s.leader(c) || !rng.chance(chance)) continue;
      s.followers_of(c, list);
      for (int o = 0; o < NUM_CH; o++) if (o != c && !s.ch[o].enable) offs.push_back(o);
      s.ch[c].partner = 2'(c);
      s.ch[c].holdoff = 0;
      case (rng.below(10))
        0, 1, 2, 3: s.ch[c].mode = 3'd0;
        4, 5: s.ch[c].mode = 3'd1;
        6, 7: begin
          s.ch[c].mode = list.size() != 0 ? 3'd2 : 3'd0;
          if (list.size() != 0) s.ch[c].partner = 2'(list[rng.below(list.size())]);
        end
        8: begin
          if (list.size() != 0 && (offs.size() == 0 || rng.chance(0.7))) begin
            s.ch[c].mode = 3'd3;
            s.ch[c].partner = 2'(list[rng.below(list.size())]);
          end else if (offs.size() != 0) begin
            s.ch[c].mode = 3'd3;
            s.ch[c].partner = 2'(offs[rng.below(offs.size())]);
          end
          if (s.ch[c].mode == 3'd3) s.ch[c].holdoff = rng.below(s.ch[c].sample / 2);
        end
        default: s.ch[c].mode = 3'd5;
      endcase
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (fixed[c] || !(s.ch[c].enable && s.ch[c].arm_source) || !rng.chance(chance)) continue;
      case (rng.below(4))
        0, 1: s.ch[c].mode = 3'd0;
        2: s.ch[c].mode = 3'd1;
        default: s.ch[c].mode = 3'd5;
      endcase
    end
    legalize(s);
  endfunction

  // settings that commit validation accepts (PAIRING, SPAN and RANGE)
  function void legalize(kt_sweep_config s);
    for (int pass = 0; pass < 4; pass++) begin
      for (int c = 0; c < NUM_CH; c++)
        if (s.ch[c].enable && s.ch[c].arm_source && (int'(s.ch[c].partner) == c || !s.leader(int'(s.ch[c].partner))))
          rehome(s, c);
      for (int c = 0; c < NUM_CH; c++) begin
        int list[$];
        int offs[$];
        int b;
        if (!s.leader(c)) continue;
        if (s.ch[c].mode == 3'd4 || s.ch[c].mode > 3'd5) s.ch[c].mode = 3'd0;
        b = int'(s.ch[c].partner);
        s.followers_of(c, list);
        for (int o = 0; o < NUM_CH; o++) if (o != c && !s.ch[o].enable) offs.push_back(o);
        if (s.ch[c].mode == 3'd2 && !(b != c && s.follows(b, c))) begin
          if (list.size() != 0) s.ch[c].partner = 2'(list[rng.below(list.size())]);
          else s.ch[c].mode = 3'd0;
        end
        if (s.ch[c].mode == 3'd3 && !(b != c && (!s.ch[b].enable || s.follows(b, c)))) begin
          if (list.size() != 0) s.ch[c].partner = 2'(list[rng.below(list.size())]);
          else if (offs.size() != 0) s.ch[c].partner = 2'(offs[rng.below(offs.size())]);
          else s.ch[c].mode = 3'd0;
        end
        if (s.ch[c].mode != 3'd3 || s.ch[c].holdoff > s.ch[c].sample + s.ch[c].timeout) s.ch[c].holdoff = 0;
      end
      for (int c = 0; c < NUM_CH; c++) begin
        int p;
        if (!(s.ch[c].enable && s.ch[c].arm_source)) continue;
        p = int'(s.ch[c].partner);
        if (s.ch[c].mode != 3'd0 && s.ch[c].mode != 3'd1 && s.ch[c].mode != 3'd5) s.ch[c].mode = 3'd0;
        if (s.is_b(c) && s.ch[p].mode == 3'd2) s.ch[c].mode = 3'd0;
        if (s.ch[c].mode == 3'd5 && (s.is_b(c) || s.ch[p].sample < 960)) s.ch[c].mode = 3'd0;
        s.ch[c].holdoff = 0;
      end
    end
  endfunction

  // nominal values follow from mode and partner, so they change only with them
  function void set_nominals(kt_sweep_config s);
    for (int c = 0; c < NUM_CH; c++) begin
      real hz = freq[c];
      if (s.ch[c].mode == 3'd2) hz = freq[c] / freq[s.ch[c].partner];
      s.ch[c].set_nominal_hz(hz);
    end
  endfunction

  // the named channels, closed under pairing in the active and the new settings
  function bit [3:0] closure(kt_sweep_config old, kt_sweep_config next, bit [3:0] mask);
    for (int pass = 0; pass < NUM_CH; pass++)
      for (int x = 0; x < NUM_CH; x++) begin
        if (!mask[x]) continue;
        if (old.paired(x)) mask[old.ch[x].partner] = 1'b1;
        if (next.paired(x)) mask[next.ch[x].partner] = 1'b1;
        for (int y = 0; y < NUM_CH; y++)
          if ((old.paired(y) && int'(old.ch[y].partner) == x) || (next.paired(y) && int'(next.ch[y].partner) == x))
            mask[y] = 1'b1;
      end
    return mask;
  endfunction

  // one round: the start configuration of its focus, then the change

  task run_focus(int focus, int round, output bit ok);
    int r[NUM_CH];
    kt_sweep_config setup = active.copy();
    kt_sweep_config change;
    bit [3:0] fixed = '0;
    int anchor = -1;
    shuffle_channels(r);
    foci[focus]++;
    case (focus)
      FOCUS_MOVE_STOP, FOCUS_MOVE_JOIN: begin
        ensure_leader(setup, r[1], 1'b0);
        ensure_follower(setup, r[0], r[1]);
        ensure_leader(setup, r[2], 1'b1);
        if (focus == FOCUS_MOVE_JOIN) ensure_leader(setup, r[3], 1'b0);
        else open_role(setup, r[3]);
      end
      FOCUS_RATIO_MOVE: begin
        make_off(setup, r[0]);
        make_off(setup, r[1]);
        ensure_leader(setup, r[2], 1'b1);
        open_role(setup, r[3]);
        fixed = (4'b1 << r[0]) | (4'b1 << r[1]);
      end
      FOCUS_MOVE_CHAIN: begin
        ensure_leader(setup, r[1], 1'b0);
        ensure_follower(setup, r[0], r[1]);
        ensure_leader(setup, r[3], rng.chance(0.5));
        ensure_follower(setup, r[2], r[3]);
      end
      FOCUS_LEADER_STOP, FOCUS_JOIN: begin
        ensure_leader(setup, r[0], 1'b0);
        ensure_follower(setup, r[1], r[0]);
        ensure_leader(setup, r[3], rng.chance(0.4));
        if (rng.chance(0.5)) ensure_follower(setup, r[2], r[0]);
        else open_role(setup, r[2]);
      end
      FOCUS_START: begin
        make_off(setup, r[0]);
        ensure_leader(setup, r[1], rng.chance(0.3));
        if (rng.chance(0.5)) make_off(setup, r[2]);
        else open_role(setup, r[2]);
        open_role(setup, r[3]);
      end
      FOCUS_SWAP: begin
        ensure_leader(setup, r[0], 1'b0);
        ensure_follower(setup, r[1], r[0]);
        open_role(setup, r[2]);
        open_role(setup, r[3]);
      end
      FOCUS_CROSS: begin
        ensure_leader(setup, r[0], 1'b0);
        ensure_follower(setup, r[1], r[0]);
        ensure_leader(setup, r[2], 1'b0);
        ensure_follower(setup, r[3], r[2]);
      end
      default: begin
      end
    endcase
    legalize(setup);
    if (focus != FOCUS_RANDOM) draw_modes(setup, fixed, 0.6);
    if (focus == FOCUS_RANDOM) anchor = pick_leader(setup);
    else anchor = pick_leader(active);
    env.note($sformatf("round %0d: %s", round, focus_name(focus)));
    commit_config(setup, $sformatf("round %0d start", round), anchor, ok);
    if (!ok) return;
    if (focus == FOCUS_RATIO_MOVE) begin
      ratio_move(r, round, ok);
      return;
    end
    env.wait_cycles(2_000 + 2 * longint'(near_span(active)));

    change = active.copy();
    case (focus)
      FOCUS_MOVE_STOP: begin
        change.ch[r[0]].partner = 2'(r[2]);
        make_off(change, r[1]);
        anchor = r[2];
      end
      FOCUS_MOVE_JOIN: begin
        change.ch[r[0]].partner = 2'(r[2]);
        change.ch[r[1]].arm_source = 1'b1;
        change.ch[r[1]].partner = 2'(r[3]);
        change.ch[r[1]].mode = rng.chance(0.5) ? 3'd0 : 3'd1;
        anchor = rng.chance(0.7) ? r[2] : r[3];
      end
      FOCUS_MOVE_CHAIN: begin
        change.ch[r[0]].partner = 2'(r[2]);
        change.ch[r[2]].arm_source = 1'b0;
        change.ch[r[2]].partner = 2'(r[2]);
        draw_schedule(change.ch[r[2]], rng.chance(0.4));
        if (rng.chance(0.5)) make_off(change, r[1]);
        anchor = r[3];
      end
      FOCUS_LEADER_STOP: begin
        make_off(change, r[0]);
        anchor = change.leader(r[3]) ? r[3] : r[0];
      end
      FOCUS_START: begin
        if (rng.chance(0.5) && active.leader(r[1])) make_follower(change, r[0], r[1]);
        else make_leader(change, r[0], rng.chance(0.3));
        if (!active.ch[r[2]].enable && rng.chance(0.5)) begin
          if (change.leader(r[0])) make_follower(change, r[2], r[0]);
          else make_leader(change, r[2], 1'b0);
        end
        anchor = r[1];
      end
      FOCUS_JOIN: begin
        change.ch[r[0]].arm_source = 1'b1;
        change.ch[r[0]].partner = 2'(r[3]);
        change.ch[r[0]].mode = rng.chance(0.5) ? 3'd0 : 3'd1;
        for (int c = 0; c < NUM_CH; c++)
          if (active.follows(c, r[0]) && rng.chance(0.5)) change.ch[c].partner = 2'(r[3]);
        anchor = r[3];
      end
      FOCUS_SWAP: begin
        change.ch[r[1]].arm_source = 1'b0;
        change.ch[r[1]].partner = 2'(r[1]);
        change.ch[r[1]].mode = rng.chance(0.5) ? 3'd0 : 3'd1;
        draw_schedule(change.ch[r[1]], rng.chance(0.2));
        change.ch[r[0]].arm_source = 1'b1;
        change.ch[r[0]].partner = 2'(r[1]);
        change.ch[r[0]].mode = rng.chance(0.5) ? 3'd0 : 3'd1;
        for (int c = 0; c < NUM_CH; c++)
          if (c != r[1] && active.follows(c, r[0]) && rng.chance(0.5)) change.ch[c].partner = 2'(r[1]);
        anchor = r[0];
      end
      FOCUS_CROSS: begin
        for (int k = 0; k < 2; k++) begin
          int f = r[2 * k + 1];
          int l = r[2 * k];
          int other = r[3 - 2 * k];
          change.ch[f].arm_source = 1'b0;
          change.ch[f].partner = 2'(f);
          change.ch[f].mode = rng.chance(0.5) ? 3'd0 : 3'd1;
          draw_schedule(change.ch[f], 1'b0);
          change.ch[l].arm_source = 1'b1;
          change.ch[l].partner = 2'(other);
          change.ch[l].mode = 3'd0;
        end
        // the lower-numbered follower leaves on its partner's boundary
        anchor = r[1] < r[3] ? r[0] : r[2];
      end
      default: begin
        int order[NUM_CH];
        shuffle_channels(order);
        foreach (order[i]) begin
          int c = order[i];
          case (rng.below(5))
            0: make_off(change, c);
            1, 2: make_leader(change, c, rng.chance(0.25));
            default: begin
              int leaders[$];
              for (int p = 0; p < NUM_CH; p++) if (p != c && change.leader(p)) leaders.push_back(p);
              if (leaders.size() != 0) make_follower(change, c, leaders[rng.below(leaders.size())]);
              else make_leader(change, c, 1'b0);
            end
          endcase
        end
        draw_modes(change, '0, 1.0);
        add_ratio(change);
      end
    endcase
    legalize(change);
    if (focus != FOCUS_RANDOM) draw_modes(change, fixed, 0.15);
    commit_config(change, $sformatf("round %0d change", round), anchor, ok,
                  focus == FOCUS_MOVE_STOP || focus == FOCUS_MOVE_JOIN || focus == FOCUS_MOVE_CHAIN);
  endtask

  // Ratio A on r[0] with B on r[1] start together just after a boundary of
  // the far channel r[2], so that its next boundary is a far gate away. A
  // then switches to its own schedule in mode 0 or 1 at the boundary that
  // closes its gate 1, while B moves to r[2].
  task ratio_move(int r[NUM_CH], int round, output bit ok);
    kt_sweep_config pair = active.copy();
    kt_sweep_config change;
    kt_ch_settings next_a = new(r[0]);
    make_leader(pair, r[0], 1'b0);
    draw_short(pair.ch[r[0]]);
    pair.ch[r[0]].timeout = 6_000;
    pair.ch[r[0]].mode = 3'd2;
    pair.ch[r[0]].partner = 2'(r[1]);
    make_follower(pair, r[1], r[0]);
    pair.ch[r[1]].timeout = 6_000;
    legalize(pair);
    draw_short(next_a);
    recipe_a = r[0];
    recipe_b = r[1];
    recipe_q = r[2];
    recipe_span_new = longint'(next_a.sample) * longint'(next_a.gate);
    recipe_placed = 1'b0;
    recipe_wanted = rng.uniform() < 0.85;
    recipe_stage = 1;
    commit_config(pair, $sformatf("round %0d pair", round), r[2], ok, 1'b0, TIMING_AFTER, 1'b1);
    recipe_stage = 0;
    if (!ok || !(active.leader(r[0]) && active.follows(r[1], r[0]) && active.ch[r[0]].mode == 3'd2)) begin
      recipe_a = -1;
      return;
    end

    change = active.copy();
    change.ch[r[0]].mode = rng.chance(0.6) ? 3'd0 : 3'd1;
    change.ch[r[0]].partner = 2'(r[0]);
    change.ch[r[0]].sample = next_a.sample;
    change.ch[r[0]].gate = next_a.gate;
    change.ch[r[1]].partner = 2'(r[2]);
    legalize(change);
    recipe_stage = 2;
    commit_config(change, $sformatf("round %0d change", round), r[0], ok);
    recipe_stage = 0;
    recipe_a = -1;
  endtask

  // The ratio round's pauses send its gates away without B, so the random
  // round holds a ratio pair whenever a leader has a follower.
  function void add_ratio(kt_sweep_config s);
    for (int c = 0; c < NUM_CH; c++) if (s.leader(c) && s.ch[c].mode == 3'd2) return;
    for (int c = 0; c < NUM_CH; c++) begin
      int list[$];
      if (!s.leader(c)) continue;
      s.followers_of(c, list);
      if (list.size() == 0) continue;
      s.ch[c].mode = 3'd2;
      s.ch[c].partner = 2'(list[0]);
      s.ch[c].holdoff = 0;
      s.ch[list[0]].mode = 3'd0;
      return;
    end
  endfunction

  // a running channel on its own schedule to time the write against, -1 when there is none
  function int pick_leader(kt_sweep_config s);
    int leaders[$];
    for (int c = 0; c < NUM_CH; c++) if (s.leader(c)) leaders.push_back(c);
    return leaders.size() == 0 ? -1 : leaders[rng.below(leaders.size())];
  endfunction

  // the longest gate of the running schedules that are not far ones
  function longint unsigned near_span(kt_sweep_config s);
    longint unsigned longest = 0;
    for (int c = 0; c < NUM_CH; c++)
      if (s.leader(c) && s.span(c) <= 24_000 && s.span(c) > longest) longest = s.span(c);
    return longest;
  endfunction

  // one commit and its checks

  task commit_config(kt_sweep_config next, string what, int anchor, output bit ok, input bit late_bias = 1'b0,
                     input int forced = -1, input bit quick = 1'b0);
    kt_sweep_config old = active;
    bit [3:0] changed = '0;
    bit [3:0] mask;
    bit [KINDS-1:0] seen;
    longint unsigned target;
    longint unsigned boundary;
    longint unsigned w;
    longint unsigned done_at;
    longint unsigned limit;
    int timing;
    int unsigned retries = 0;
    bit accepted;
    bit [3:0] code;
    string line;
    ok = 1'b1;
    set_nominals(next);
    for (int c = 0; c < NUM_CH; c++) if (old.differs(next, c)) changed[c] = 1'b1;
    if (changed == 0) begin
      env.note($sformatf("%s: no change to commit", what));
      return;
    end
    mask = closure(old, next, changed);

    wait_room();
    for (int c = 0; c < NUM_CH; c++) if (mask[c]) env.set_channel(c, next.ch[c]);
    if (recipe_stage == 2) aim_recipe(target, boundary, timing);
    else aim(anchor, target, boundary, timing, late_bias, forced);
    place_pauses(old, next, target);
    timed_commit(mask, target, accepted, code, w);
    while (!accepted && code == REFUSE_ROOM && retries < 200) begin
      retries++;
      env.wait_cycles(20);
      timed_commit(mask, env.sys.cycle, accepted, code, w);
    end
    commits++;
    if (!accepted) begin
      refused[code]++;
      env.note($sformatf("%s: commit of mask 0x%0h refused with code %0d, settings %s", what, mask, code,
                         next.describe()));
      for (int c = 0; c < NUM_CH; c++) if (mask[c]) env.set_channel(c, old.ch[c]);
      return;
    end
    accepted_commits++;

    // where the write fell
    if (boundary == kt_ref_pkg::NEVER || retries != 0) timing = TIMING_NONE;
    else if (w + 2 == boundary) timing = TIMING_ON;
    else if (w + 2 < boundary) timing = w + 2 + 12 >= boundary ? TIMING_BEFORE : TIMING_FAR;
    else timing = w + 2 <= boundary + 12 ? TIMING_AFTER : TIMING_FAR;
    timings[timing]++;
    seen = classify(old, next);
    line = "";
    for (int k = 0; k < KINDS; k++)
      if (seen[k]) begin
        kinds[k]++;
        line = {line, line == "" ? "" : "; ", kind_name(k)};
      end
    env.note($sformatf("%s: mask 0x%0h written in %0d, %s; %s; settings %s", what, mask, w,
                       timing == TIMING_NONE ? "untimed" : $sformatf("%s the boundary of channel %0d in %0d",
                                                                      timing_name(timing), anchor, boundary),
                       line, next.describe()));
    note_waits(old, next, w);
    for (int c = 0; c < NUM_CH; c++) begin
      if (!mask[c]) continue;
      if (old.ch[c].enable && !next.ch[c].enable) stop_cycle[c][channel_epoch[c]] = w + 2;
      channel_epoch[c] = env.epoch;
    end

    // the commit completes within its bound
    limit = completion_limit(old, next);
    wait_done(mask, w, limit, what, done_at, ok);
    active = next;
    if (!ok) return;
    if (!quick) env.wait_cycles(3_000 + 2 * longint'(max_timeout(next)) + (3 * near_span(next)) / 2);
    check_windows(old, next, w, done_at, what);
    check_results(1'b0);
  endtask

  // FIN_ROOM shows no reservation, so ROOM takes the timed write
  task wait_room();
    bit [31:0] room;
    bit err;
    longint unsigned start = env.sys.cycle;
    forever begin
      env.read_reg(REG_FIN_ROOM, room, err);
      if (!err && room[12:8] == 0) break;
      if (env.sys.cycle > start + 100_000) begin
        env.note($sformatf("FIN_ROOM 0x%08h after %0d cycles, commit written anyway", room, env.sys.cycle - start));
        break;
      end
      env.wait_cycles(50);
    end
  endtask

  // a boundary of channel anchor, and the write placed just before it, on it, just after it or far from it
  function void aim(int anchor, output longint unsigned target, output longint unsigned boundary, output int timing,
                    input bit late_bias, input int forced);
    longint unsigned lead = env.sys.cycle + 500;
    longint unsigned span;
    kt_ref_pkg::kt_ref_channel channel;
    timing = TIMING_NONE;
    boundary = kt_ref_pkg::NEVER;
    target = lead + below(400);
    if (anchor < 0) return;
    channel = env.model.channels[anchor];
    if (!channel.running || channel.follows_partner()) return;
    span = longint'(channel.active[kt_ref_pkg::S_SAMPLE]) * longint'(channel.active[kt_ref_pkg::S_GATE]);
    boundary = next_boundary(anchor);
    if (boundary == kt_ref_pkg::NEVER) return;
    while (boundary < lead + 100) boundary += span;
    // a moved follower waits longest when the write just misses its new partner's boundary
    if (forced >= 0) begin
      timing = forced;
    end else if (late_bias) begin
      int unsigned draw = rng.below(20);
      timing = draw < 3 ? TIMING_BEFORE : draw < 6 ? TIMING_ON : draw < 14 ? TIMING_AFTER : TIMING_FAR;
    end else begin
      timing = 1 + int'(rng.below(4));
    end
    case (timing)
      TIMING_BEFORE: target = boundary - 3 - below(10);
      TIMING_ON: target = boundary - 2;
      TIMING_AFTER: target = boundary - 1 + below(10);
      default: begin
        if (span < 200) target = boundary - 2;
        else target = boundary - 32 - below(span - 64);
        if (target < lead) begin
          boundary += span;
          target += span;
        end
      end
    endcase
  endfunction

  // A switches at the boundary that closes its gate 1 when the pauses were
  // placed, otherwise at one where B's new partner is at least three of A's
  // new gates away.
  function void aim_recipe(output longint unsigned target, output longint unsigned boundary,
                           output int timing);
    kt_ref_pkg::kt_ref_channel a = env.model.channels[recipe_a];
    kt_ref_pkg::kt_ref_channel q = env.model.channels[recipe_q];
    longint unsigned span_a = longint'(a.active[kt_ref_pkg::S_SAMPLE]) * longint'(a.active[kt_ref_pkg::S_GATE]);
    longint unsigned span_q = longint'(q.active[kt_ref_pkg::S_SAMPLE]) * longint'(q.active[kt_ref_pkg::S_GATE]);
    longint unsigned q_boundary = next_boundary(recipe_q);
    if (recipe_placed) begin
      boundary = recipe_switch;
    end else begin
      boundary = next_boundary(recipe_a);
      while (boundary < env.sys.cycle + 800) boundary += span_a;
      for (int i = 0; i < 1_000 && q_boundary != kt_ref_pkg::NEVER; i++) begin
        longint unsigned first_q = q_boundary;
        while (first_q < boundary - span_a) first_q += span_q;
        if (first_q >= boundary + 3 * recipe_span_new + 500) break;
        boundary += span_a;
      end
    end
    case (rng.below(3))
      0: begin
        timing = TIMING_ON;
        target = boundary - 2;
      end
      1: begin
        timing = TIMING_BEFORE;
        target = boundary - 3 - below(10);
      end
      default: begin
        timing = TIMING_FAR;
        target = boundary - 32 - below(span_a - 64);
      end
    endcase
  endfunction

  // Input pauses of the round. When the ratio pair starts, B is mostly
  // silent from its gate 0, after three ticks so that the gate keeps data,
  // up to A's new gate 1 after A's switch, and A from
  // just after its switch for two to three new gates, both inside their
  // TIMEOUT. Otherwise some channels pause somewhere between
  // now and a gate past the write, shorter or longer than TIMEOUT.
  function void place_pauses(kt_sweep_config old, kt_sweep_config next, longint unsigned target);
    longint unsigned now = env.sys.cycle;
    bit recipe = recipe_stage == 1 && recipe_wanted && pause_free(recipe_a) && pause_free(recipe_b);
    if (recipe) begin
      longint unsigned first = target + 3;
      longint unsigned span_old = next.span(recipe_a);
      longint unsigned sample = longint'(next.ch[recipe_a].sample);
      longint unsigned b_from = first + 3 * sample + 60 + below(span_old - 3 * sample - 160);
      longint unsigned b_to;
      longint unsigned a_from;
      longint unsigned a_to;
      recipe_switch = first + 2 * span_old;
      b_to = recipe_switch + recipe_span_new + below(recipe_span_new * 9 / 10);
      a_from = recipe_switch + 20 + below(30);
      a_to = recipe_switch + (recipe_span_new * 21) / 10 + below(recipe_span_new * 9 / 10);
      silence(recipe_b, b_from, b_to);
      silence(recipe_a, a_from, a_to);
      recipe_placed = 1'b1;
      recipe_rounds++;
      env.note($sformatf("pauses: channel %0d from %0d to %0d, channel %0d from %0d to %0d, A to switch in %0d",
                         recipe_b, b_from, b_to, recipe_a, a_from, a_to, recipe_switch));
    end
    for (int c = 0; c < NUM_CH; c++) begin
      longint unsigned span;
      longint unsigned from;
      longint unsigned length;
      int unsigned timeout;
      if (recipe_a >= 0 && (c == recipe_a || c == recipe_b)) continue;
      if (!(old.ch[c].enable || next.ch[c].enable) || !pause_free(c) || !rng.chance(0.35)) continue;
      span = old.ch[c].enable ? old.schedule_span(c) : next.schedule_span(c);
      if (span > 20_000) span = 20_000;
      timeout = old.ch[c].enable ? old.ch[c].timeout : 0;
      if (next.ch[c].enable && next.ch[c].timeout > timeout) timeout = next.ch[c].timeout;
      from = now + 100 + below(target > now ? target - now + span : span);
      length = 50 + below(longint'(timeout) * 8 / 5);
      silence(c, from, from + length);
      env.note($sformatf("pause: channel %0d from %0d to %0d", c, from, from + length));
    end
  endfunction

  // the input's silent window, if any, is over
  function bit pause_free(int c);
    kt_signal input_signal = env.fe[c].input_signal;
    return input_signal.stop_ps > 1.0e29 || input_signal.resume_ps < $realtime;
  endfunction

  // A COMMIT write that completes in cycle `target` when the bus is idle.
  // The collector and the ring reads stand aside just before it.
  task timed_commit(bit [3:0] mask, longint unsigned target, output bit accepted, output bit [3:0] code,
                    output longint unsigned w);
    longint unsigned call;
    if (target > env.sys.cycle + write_latency + 200) env.wait_until_cycle(target - write_latency - 200);
    rings.running = 1'b0;
    env.collecting = 1'b0;
    while (rings.busy || env.servicing || env.host.busy) env.wait_cycles(1);
    if (target > env.sys.cycle + write_latency) env.wait_until_cycle(target - write_latency);
    call = env.sys.cycle;
    env.host.next_gap = 0;
    env.commit(mask, 1'b0, accepted, code, w);
    if (accepted) write_latency = w - call;
    env.collecting = 1'b1;
    rings.running = 1'b1;
  endtask

  // the kinds of change from one configuration to the next
  function bit [KINDS-1:0] classify(kt_sweep_config old, kt_sweep_config next);
    bit [KINDS-1:0] seen = '0;
    int leavers[$];
    for (int c = 0; c < NUM_CH; c++) begin
      kt_ch_settings o = old.ch[c];
      kt_ch_settings n = next.ch[c];
      int p = int'(o.partner);
      int q = int'(n.partner);
      if (old.follows(c, p) && next.follows(c, q) && q != p) begin
        if (!next.ch[p].enable) seen[KIND_MOVE_STOP] = 1'b1;
        else if (next.ch[p].arm_source && int'(next.ch[p].partner) != q) seen[KIND_MOVE_JOIN] = 1'b1;
        else if (next.leader(p)) seen[KIND_MOVE_KEEP] = 1'b1;
        if (old.ch[q].enable && old.ch[q].arm_source) seen[KIND_MOVE_CHAIN] = 1'b1;
        if (old.is_b(c) && next.ch[p].enable) seen[KIND_B_MOVE] = 1'b1;
      end
      if (old.follows(c, p) && next.leader(c)) begin
        seen[KIND_LEAVE] = 1'b1;
        leavers.push_back(c);
        if (next.follows(p, c)) seen[KIND_SWAP] = 1'b1;
      end
      if (old.leader(c) && !n.enable) seen[KIND_LEADER_STOP] = 1'b1;
      if (!o.enable && n.enable) seen[KIND_START] = 1'b1;
      if (old.leader(c) && n.enable && n.arm_source && !old.follows(q, c)) seen[KIND_JOIN] = 1'b1;
      if (o.enable && n.enable && o.mode != n.mode) seen[KIND_MODE] = 1'b1;
      if ((old.leader(c) && o.mode == 3'd2) || (next.leader(c) && n.mode == 3'd2)) seen[KIND_RATIO] = 1'b1;
      if ((old.leader(c) && o.mode == 3'd3) || (next.leader(c) && n.mode == 3'd3)) seen[KIND_INTERVAL] = 1'b1;
      if ((o.enable && o.arm_source && o.mode == 3'd5) || (n.enable && n.arm_source && n.mode == 3'd5))
        seen[KIND_TOTAL] = 1'b1;
    end
    foreach (leavers[i])
      foreach (leavers[j]) begin
        int from_i = int'(old.ch[leavers[i]].partner);
        int from_j = int'(old.ch[leavers[j]].partner);
        if (i != j && from_i != from_j && next.follows(from_i, leavers[j]) && next.follows(from_j, leavers[i]))
          seen[KIND_CROSS] = 1'b1;
      end
    return seen;
  endfunction

  // Reach only: a moved follower whose old partner stops or joins a third
  // channel waits for its new partner's switch longer than the arm bound.
  // The boundaries come from the model, as the commit left it.
  function void note_waits(kt_sweep_config old, kt_sweep_config next, longint unsigned w);
    for (int c = 0; c < NUM_CH; c++) begin
      int p = int'(old.ch[c].partner);
      int q = int'(next.ch[c].partner);
      longint unsigned from;
      longint unsigned switch_at;
      if (!(old.follows(c, p) && next.follows(c, q) && q != p)) continue;
      if (!next.ch[p].enable) from = w + 2;
      else if (next.ch[p].arm_source && int'(next.ch[p].partner) != q) from = switching_boundary(int'(next.ch[p].partner), w);
      else continue;
      switch_at = switching_boundary(q, w);
      if (switch_at != kt_ref_pkg::NEVER && from != kt_ref_pkg::NEVER && switch_at > from + arm_bound(old, next, c)) begin
        long_waits++;
        env.note($sformatf("channel %0d waits for channel %0d's switch from %0d to about %0d", c, q, from, switch_at));
      end
    end
  endfunction

  // the first tick of channel x under a commit written in w, by the model's schedule
  function longint unsigned switching_boundary(int x, longint unsigned w);
    kt_ref_pkg::kt_ref_channel channel = env.model.channels[x];
    longint unsigned boundary;
    longint unsigned span;
    if (!channel.running) return w + 3;
    if (channel.follows_partner()) return switching_boundary(kt_ref_pkg::cfg_partner(channel.active), w);
    span = longint'(channel.active[kt_ref_pkg::S_SAMPLE]) * longint'(channel.active[kt_ref_pkg::S_GATE]);
    boundary = next_boundary(x);
    if (boundary == kt_ref_pkg::NEVER) return boundary;
    while (boundary < w + 2) boundary += span;
    return boundary;
  endfunction

  // checks

  function int unsigned max_timeout(kt_sweep_config s);
    int unsigned longest = 0;
    for (int c = 0; c < NUM_CH; c++) if (s.ch[c].enable && s.ch[c].timeout > longest) longest = s.ch[c].timeout;
    return longest;
  endfunction

  // Every enabled channel arms at least once per tick of the schedule it
  // follows, each arm ended by its TIMEOUT, a deferred arm going out at most
  // FE_LATENCY + 3 cycles after the response behind one calibration arm of
  // FE_LATENCY + 4. Around a commit the channel can pass from one schedule to
  // another, so the bound takes two ticks of the slowest schedule in play.
  function longint unsigned arm_bound(kt_sweep_config old, kt_sweep_config next, int c);
    longint unsigned sample = 0;
    longint unsigned timeout = longint'(old.ch[c].timeout > next.ch[c].timeout ? longint'(old.ch[c].timeout) : longint'(next.ch[c].timeout));
    for (int x = 0; x < NUM_CH; x++) begin
      if (old.leader(x) && longint'(old.ch[x].sample) > sample) sample = longint'(old.ch[x].sample);
      if (next.leader(x) && longint'(next.ch[x].sample) > sample) sample = longint'(next.ch[x].sample);
    end
    return 2 * sample + timeout + 2 * longint'(env.cfg.fe_latency) + 16;
  endfunction

  // A commit completes once every named channel has switched: at the first
  // boundary from w + 2 of the slowest running schedule (w + 3 for a
  // crosswise swap), behind one outstanding arm and up to three triggers of
  // its own, each ended by TIMEOUT, then its own TIMEOUT and the record's way
  // to the marker.
  function longint unsigned completion_limit(kt_sweep_config old, kt_sweep_config next);
    longint unsigned span = 0;
    longint unsigned timeout = max_timeout(old) > max_timeout(next) ? longint'(max_timeout(old)) : longint'(max_timeout(next));
    for (int x = 0; x < NUM_CH; x++) if (old.leader(x) && old.span(x) > span) span = old.span(x);
    return span + 5 * (timeout + longint'(env.cfg.fe_latency) + 8) + 100;
  endfunction

  task wait_done(bit [3:0] mask, longint unsigned w, longint unsigned limit, string what,
                 output longint unsigned done_at, output bit done);
    bit [31:0] pending;
    bit err;
    forever begin
      env.read_reg(REG_PENDING, pending, err);
      if (!err && (pending[3:0] & mask) == 0) break;
      if (env.sys.cycle > w + limit + 4_000) break;
      env.wait_cycles(16);
    end
    done_at = env.sys.cycle;
    done = !err && (pending[3:0] & mask) == 0;
    if (real'(done_at - w) / real'(limit) > worst_done_share) worst_done_share = real'(done_at - w) / real'(limit);
    env.check(done && done_at <= w + limit + 40,
              $sformatf("%s: commit of mask 0x%0h written in %0d, PENDING 0x%0h in cycle %0d (bound w + %0d)", what,
                        mask, w, pending[3:0], done_at, limit));
  endtask

  // the last measurement arm of channel ch before `cycle`, 0 when there is none
  function longint unsigned arm_before(int ch, longint unsigned cycle);
    int low = 0;
    int high = arm_log[ch].size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (arm_log[ch][middle] < cycle) low = middle + 1;
      else high = middle;
    end
    for (int i = low - 1; i >= 0; i--) if (!cal_log[ch][i]) return arm_log[ch][i];
    return 0;
  endfunction

  function void check_arms(int c, longint unsigned from, longint unsigned to, longint unsigned bound, string what);
    longint unsigned at;
    longint unsigned gap;
    if (to <= from) return;
    gap = longest_wait(c, from, to, at);
    windows_checked++;
    if (real'(gap) / real'(bound) > worst_gap_share) worst_gap_share = real'(gap) / real'(bound);
    env.check(gap <= bound, $sformatf("%s: channel %0d enabled but not armed for %0d cycles from cycle %0d (bound %0d)",
                                      what, c, gap, at, bound));
  endfunction

  // every enabled channel armed from its first arm up to now, or up to w + 1 when the commit stopped it
  function void check_windows(kt_sweep_config old, kt_sweep_config next, longint unsigned w, longint unsigned done_at,
                              string what);
    longint unsigned now = env.sys.cycle;
    for (int c = 0; c < NUM_CH; c++) begin
      longint unsigned bound = arm_bound(old, next, c);
      longint unsigned from;
      if (old.ch[c].enable && unchecked_from[c] != kt_ref_pkg::NEVER) begin
        // from the last arm before the unchecked part, so no gap is split
        from = arm_before(c, unchecked_from[c] + 1);
        if (from < enabled_since[c]) from = enabled_since[c];
        check_arms(c, from, next.ch[c].enable ? now : w + 1, bound, what);
      end
      if (!next.ch[c].enable) begin
        unchecked_from[c] = kt_ref_pkg::NEVER;
        enabled_since[c] = kt_ref_pkg::NEVER;
        continue;
      end
      if (!old.ch[c].enable || unchecked_from[c] == kt_ref_pkg::NEVER) begin
        from = arm_from(c, w + 2);
        env.check(from != kt_ref_pkg::NEVER && from <= done_at,
                  $sformatf("%s: channel %0d started, first arm in %0d, commit complete in %0d", what, c,
                            from == kt_ref_pkg::NEVER ? 0 : from, done_at));
        if (from == kt_ref_pkg::NEVER) continue;
        enabled_since[c] = from;
        check_arms(c, from, now, bound, what);
      end
      unchecked_from[c] = now;
    end
  endfunction

  // the capture of channel ch whose true stamp is nearest to ts, -1 when none is near
  function int capture_of(int ch, bit [63:0] ts);
    longint unsigned cycle = ts >> 16;
    real tolerance = env.stamp_tolerance_ps * 65536.0 / env.cfg.period_ps;
    real best_distance = tolerance;
    int best = -1;
    int low = 0;
    int high = env.fe[ch].captures.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (env.fe[ch].captures[middle].sample_cycle + 1 < cycle) low = middle + 1;
      else high = middle;
    end
    for (int i = low; i < env.fe[ch].captures.size() && env.fe[ch].captures[i].sample_cycle <= cycle + 2; i++) begin
      real distance;
      if (env.fe[ch].captures[i].cal) continue;
      distance = real'(longint'(ts - env.fe[ch].true_stamp(env.fe[ch].captures[i])));
      if (distance < 0.0) distance = -distance;
      if (distance <= best_distance) begin
        best_distance = distance;
        best = i;
      end
    end
    return best;
  endfunction

  // new ratio and time interval results of the result ring, with those still waiting for B's gate
  task check_results(bit final_pass);
    result_ref_t still[$];
    while (rings.busy) env.wait_cycles(1);
    rings.service_all();
    for (int a = 0; a < NUM_CH; a++)
      while (result_next[a] < rings.ring_results[a].size()) begin
        result_ref_t entry;
        entry.ch = a;
        entry.index = int'(result_next[a]);
        waiting.push_back(entry);
        result_next[a]++;
      end
    foreach (waiting[i]) if (!check_one(waiting[i].ch, waiting[i].index, final_pass)) still.push_back(waiting[i]);
    waiting = still;
  endtask

  // 0 while the result's B gate has not reached the ring
  function bit check_one(int a, int index, bit final_pass);
    kt_result_t record = rings.ring_results[a][index];
    kt_ch_settings used = env.settings_of(a, record.epoch);
    kt_result_flags_t flags = record.header.flags;
    if (used == null || !used.enable) return 1'b1;
    if (used.mode == 3'd3) begin
      // B's stamp of an interval lies within S + TIMEOUT of A's (SPAN's holdoff argument)
      longint unsigned limit = (longint'(used.sample) + longint'(used.timeout)) << 16;
      if (record.delta_count == 0) return 1'b1;
      interval_checked++;
      env.check(record.open_ts <= limit,
                $sformatf("time interval result of channel %0d epoch %0d gate %0d: longest interval %0d above (S + TIMEOUT) * 2^16 = %0d",
                          a, record.epoch, record.gate, record.open_ts, limit));
      return 1'b1;
    end
    if (used.mode != 3'd2) return 1'b1;
    if (flags.no_signal || flags.no_data) begin
      ratio_left++;
      return 1'b1;
    end
    return check_ratio(a, record, used, final_pass);
  endfunction

  // The ratio's B gate is the gate of B whose dn and dt give its value
  // exactly. B's gate must open on A's opening tick or later and before A's
  // closing tick, so its first stamp's arm lies after A's arm before the
  // opening one (a gap-flagged gate aside) and before A's closing arm, or
  // before A's stop for a partial gate. Its closing stamp is B's record of A's
  // closing tick, whose arm can wait behind one outstanding arm of B and one
  // calibration arm.
  function bit check_ratio(int a, kt_result_t record, kt_ch_settings used, bit final_pass);
    int b = int'(used.partner);
    int match = -1;
    string where = $sformatf("ratio result of channel %0d epoch %0d gate %0d (flags 0x%03h)", a, record.epoch,
                             record.gate, record.header.flags);
    kt_result_t gate;
    kt_ch_settings b_used;
    int a_open;
    int a_close;
    int b_first;
    int b_last;
    bit stopped;
    longint unsigned close_arm;
    longint unsigned previous;
    longint unsigned tolerance;
    longint unsigned first_arm;
    longint unsigned last_arm;
    foreach (rings.ring_results[b][j]) begin
      kt_result_t other = rings.ring_results[b][j];
      mode_values_t values;
      if (other.header.mode != 3'd0 || other.header.flags.no_data || other.delta_count == 0) continue;
      values = kt_ref_modes::ratio_values(record.delta_count[47:0], record.delta_time, other.delta_count[47:0],
                                          other.delta_time, used.nominal);
      if (values.value0 != record.value0 || values.value1 != record.value1 || values.deviation != record.deviation)
        continue;
      if (match < 0 || (other.epoch == record.epoch && other.gate == record.gate)) match = j;
    end
    if (match < 0) begin
      if (!final_pass) return 1'b0;
      env.fail($sformatf("%s: no gate of channel %0d gives its value 0x%016h", where, b, record.value0));
      return 1'b1;
    end
    gate = rings.ring_results[b][match];
    a_open = capture_of(a, record.open_ts);
    a_close = capture_of(a, record.open_ts + record.delta_time);
    b_first = capture_of(b, gate.open_ts);
    b_last = capture_of(b, gate.open_ts + gate.delta_time);
    if (a_open < 0 || a_close < 0 || b_first < 0 || b_last < 0) begin
      env.fail($sformatf("%s: a stamp of A's gate or of B's gate %0d.%0d matches no capture (%0d %0d %0d %0d)", where,
                         gate.epoch, gate.gate, a_open, a_close, b_first, b_last));
      return 1'b1;
    end
    b_used = env.settings_of(b, gate.epoch);
    stopped = record.header.flags.partial && stop_cycle[a].exists(record.epoch);
    close_arm = stopped ? stop_cycle[a][record.epoch] : env.fe[a].captures[a_close].arm_cycle;
    previous = arm_before(a, env.fe[a].captures[a_open].arm_cycle);
    tolerance = (b_used == null ? longint'(used.timeout) : longint'(b_used.timeout)) + 2 * longint'(env.cfg.fe_latency) + 12;
    first_arm = env.fe[b].captures[b_first].arm_cycle;
    last_arm = env.fe[b].captures[b_last].arm_cycle;
    ratio_checked++;
    env.check(first_arm < close_arm + (stopped ? 1 : 0) && (record.header.flags.gap || first_arm > previous)
              && last_arm <= close_arm + tolerance,
              $sformatf("%s: B's gate %0d.%0d (dn %0d) has its stamps armed in %0d and %0d, A's gate from its arm in %0d (previous arm %0d) to %s in %0d, allowed up to %0d for B's closing stamp",
                        where, gate.epoch, gate.gate, gate.delta_count, first_arm, last_arm,
                        env.fe[a].captures[a_open].arm_cycle, previous, stopped ? "its stop" : "its closing arm",
                        close_arm, close_arm + tolerance));
    return 1'b1;
  endfunction

  function void report();
    string line = "";
    for (int code = 1; code < 16; code++) if (refused[code] != 0) line = {line, $sformatf(" code %0d: %0d", code, refused[code])};
    env.note($sformatf("sweep: %0d rounds, %0d commits written, %0d accepted, refused:%s", rounds, commits,
                       accepted_commits, line == "" ? " none" : line));
    for (int f = 0; f < FOCI; f++) env.note($sformatf("sweep focus %s: %0d rounds", focus_name(f), foci[f]));
    for (int k = 0; k < KINDS; k++) env.note($sformatf("sweep reached %s: %0d commits", kind_name(k), kinds[k]));
    for (int t = 0; t < TIMINGS; t++) env.note($sformatf("sweep writes %s a boundary: %0d", timing_name(t), timings[t]));
    env.note($sformatf("sweep: %0d moved followers waited past the arm bound for their new partner, the ratio round's pauses placed in %0d rounds",
                       long_waits, recipe_rounds));
    env.note($sformatf("sweep checks: %0d arm windows (longest gap %0.2f of its bound), commits complete at up to %0.2f of their bound, %0d ratio results held against B's gate, %0d left without B, %0d time interval results",
                       windows_checked, worst_gap_share, worst_done_share, ratio_checked, ratio_left, interval_checked));
    env.check(windows_checked > 0 && ratio_checked > 0 && accepted_commits >= rounds,
              $sformatf("sweep: checks ran (%0d arm windows, %0d ratio results, %0d commits accepted)", windows_checked,
                        ratio_checked, accepted_commits));
  endfunction
endclass

class kt_test_list_sweep;
  static function kt_test create(string name, kt_env env);
    if (name == "sweep_moves") begin
      kt_test_sweep test = new(env, name);
      return test;
    end
    return null;
  endfunction
endclass
