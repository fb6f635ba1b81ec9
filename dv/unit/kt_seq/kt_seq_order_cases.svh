// Directed gate order cases across a switch out of regression and back. Channel 0 runs S = 96
// and G = 10 with TIMEOUT = 900, while the other channels stay stopped. Each round runs one
// regression gate and switches to reciprocal, but the switch arm waits 895 cycles for its edge.
// The ticks deferred behind it merge into one late arm, and the next boundary stamp closes gate 0
// of the new mode 65 cycles after the switch stamp. The bench hands each regression job over as
// late as kt_lsq may, so gate 0's job must wait for the job of the switch stamp.
class order_case_source;
  localparam int unsigned TICK_CYCLES = 96;
  localparam int unsigned GATE_TICKS = 10;
  localparam int unsigned SWITCH_WAIT = 895;
  localparam int unsigned MERGED_DELAY = 6;
  localparam int unsigned ROUNDS = 4;

  stimulus                      items           [NUM_CH][$];
  kt_ch_cfg_t                   cfg;
  logic        [   EPOCH_W-1:0] epoch;
  logic        [GATE_IDX_W-1:0] gate;
  logic        [   COUNT_W-1:0] count;
  int unsigned                  ticks;
  int unsigned                  tick_number;
  int                           at;

  // what the run reached
  int unsigned                  switches_out;
  int unsigned                  late_switches;

  function new(int start);
    at              = start;
    epoch           = '0;
    gate            = '0;
    ticks           = 0;
    tick_number     = 0;
    count           = COUNT_W'({$urandom, $urandom});
    switches_out    = 0;
    late_switches   = 0;
    cfg             = random_cfg(1'b1, 1'b0);
    cfg.stream      = 1'b0;
    cfg.arm_source  = ARM_OWN;
    cfg.partner     = '0;
    cfg.sample      = SAMPLE_W'(TICK_CYCLES);
    cfg.gate        = GATE_W'(GATE_TICKS);

    start_token();
    for (int round = 0; round < ROUNDS; round++) begin
      repeat (GATE_TICKS) tick(MODE_LSQ, 0);
      switches_out++;
      late_switches++;
      tick(MODE_RECIP, SWITCH_WAIT);
      repeat (GATE_TICKS) tick(MODE_RECIP, 0);
    end
    tick(MODE_LSQ, 0);
  endfunction

  local function void start_token();
    stimulus item;
    item                      = new();
    item.cap                  = '0;
    item.fine                 = '0;
    epoch                     = epoch + 1'b1;
    cfg.mode                  = MODE_LSQ;
    item.cfg                  = cfg;
    item.cap.kind             = REC_TOKEN;
    item.cap.tag.kind         = TAG_SWITCH;
    item.cap.tag.epoch        = epoch;
    item.cap.tag.epoch_switch = 1'b1;
    item.at                   = at;
    items[0].push_back(item);
    at += 10;
  endfunction

  // One tick of channel 0. A change of mode is loaded on the next boundary, which is then the
  // switch stamp. An arm that waits for its edge defers the ticks of that time into one late arm
  // right behind its stamp.
  local function void tick(kt_mode_e mode, int unsigned wait_cycles);
    stimulus item;
    int unsigned deferred;
    item              = new();
    item.cap          = '0;
    item.fine         = '0;
    item.cap.tag.kind = TAG_MEAS;
    item.cap.tag.tick = TICK_W'(tick_number);
    tick_number++;
    if (ticks == 0 || ticks == GATE_TICKS || mode != cfg.mode) begin
      item.cap.tag.boundary = 1'b1;
      ticks                 = 1;
      if (mode != cfg.mode) begin
        cfg.mode                  = mode;
        epoch                     = epoch + 1'b1;
        gate                      = '0;
        item.cfg                  = cfg;
        item.cap.tag.epoch_switch = 1'b1;
      end else if (tick_number > 1) begin
        gate = gate + 1'b1;
      end
    end else begin
      ticks++;
    end
    item.cap.tag.epoch = epoch;
    item.cap.tag.gate  = gate;

    count          = count + COUNT_W'($urandom_range(50, 2000));
    item.cap.kind  = REC_STAMP;
    item.cap.count = count;
    item.cap.code  = CODE_W'($urandom_range(0, TAPS));
    item.fine.fine = FINE_W'($urandom_range(0, FULL_FINE - 1));
    item.at        = at + int'(wait_cycles);
    items[0].push_back(item);
    at += TICK_CYCLES;

    deferred = 0;
    while (at <= item.at) begin
      deferred++;
      tick_number++;
      ticks++;
      at += TICK_CYCLES;
    end
    if (deferred != 0) begin
      stimulus merged;
      merged                = new();
      merged.cap            = item.cap;
      merged.fine           = '0;
      merged.cap.tag.tick   = TICK_W'(tick_number - 1);
      merged.cap.tag.boundary = 1'b0;
      merged.cap.tag.epoch_switch = 1'b0;
      merged.cap.tag.late   = 1'b1;
      count                 = count + COUNT_W'($urandom_range(1, 3));
      merged.cap.count      = count;
      merged.cap.code       = CODE_W'($urandom_range(0, TAPS));
      merged.fine.fine      = FINE_W'($urandom_range(0, FULL_FINE - 1));
      merged.at             = item.at + int'(MERGED_DELAY);
      items[0].push_back(merged);
    end
  endfunction
endclass
