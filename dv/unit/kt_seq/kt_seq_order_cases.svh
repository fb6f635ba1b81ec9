// Directed gate order cases across a switch out of regression and back. Channel 0 runs S = 96
// and G = 10 with TIMEOUT = 900, while the other channels stay stopped. Each round runs one
// regression gate and switches to reciprocal, but the switch arm waits 895 cycles for its edge.
// The ticks deferred behind it merge into one late arm, and the next boundary stamp closes gate 0
// of the new mode 65 cycles after the switch stamp. The bench hands each regression job over as
// late as kt_lsq may, so gate 0's job must wait for the job of the switch stamp. After the
// rounds the gate index starts again from 0 within the reciprocal epoch, as a follower's last
// gates of its old epoch carry its partner's new indices, and the jobs still leave in the order
// their gates closed. Channel 0's partner field names channel 2, which pairs nothing, and
// channel 2 is started and stopped by tokens of its own around each switch of channel 0, at an
// offset that steps from 2 to 9 cycles after, so that channel 2's enable changes near
// channel 0's switch record.
class order_case_source;
  localparam int unsigned TICK_CYCLES = 96;
  localparam int unsigned GATE_TICKS = 10;
  localparam int unsigned SWITCH_WAIT = 895;
  localparam int unsigned MERGED_DELAY = 6;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned OTHER = 2;
  localparam int OFFSET_FIRST = 2;
  localparam int OFFSETS = 8;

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
  int unsigned                  index_restarts;
  bit                           restart_index;

  function new(int start);
    at              = start;
    epoch           = '0;
    gate            = '0;
    ticks           = 0;
    tick_number     = 0;
    count           = COUNT_W'({$urandom, $urandom});
    switches_out    = 0;
    late_switches   = 0;
    index_restarts  = 0;
    restart_index   = 1'b0;
    cfg             = random_cfg(1'b1, 1'b0);
    cfg.stream      = 1'b0;
    cfg.arm_source  = ARM_OWN;
    cfg.partner     = CH_W'(OTHER);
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
    restart_index = 1'b1;
    repeat (3 * GATE_TICKS) tick(MODE_RECIP, 0);
    tick(MODE_LSQ, 0);
    other_tokens();
  endfunction

  // Tokens of channel 2 in pulse width on its own schedule, one near each switch of channel 0,
  // alternately starting and stopping it.
  local function void other_tokens();
    kt_ch_cfg_t         other_cfg;
    logic [EPOCH_W-1:0] other_epoch;
    int                 switches;
    other_cfg            = random_cfg(1'b1, 1'b0);
    other_cfg.stream     = 1'b0;
    other_cfg.mode       = MODE_PULSE;
    other_cfg.arm_source = ARM_OWN;
    other_cfg.partner    = CH_W'(OTHER);
    other_epoch          = EPOCH_W'(32'h4000_0000);
    other_cfg.enable     = 1'b0;
    switches             = 0;
    for (int i = 0; i < items[0].size(); i++) begin
      stimulus token;
      if (!items[0][i].cap.tag.epoch_switch || items[0][i].cap.kind != REC_STAMP) continue;
      other_epoch               = other_epoch + 1'b1;
      other_cfg.enable          = !other_cfg.enable;
      token                     = new();
      token.cap                 = '0;
      token.fine                = '0;
      token.cfg                 = other_cfg;
      token.cap.kind            = REC_TOKEN;
      token.cap.tag.kind        = TAG_SWITCH;
      token.cap.tag.epoch       = other_epoch;
      token.cap.tag.epoch_switch = 1'b1;
      token.cap.tag.stop        = !other_cfg.enable;
      token.at                  = items[0][i].at + OFFSET_FIRST + switches % OFFSETS;
      items[OTHER].push_back(token);
      switches++;
    end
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
      end else if (restart_index) begin
        gate          = '0;
        restart_index = 1'b0;
        index_restarts++;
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
