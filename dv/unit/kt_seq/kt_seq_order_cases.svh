// Directed gate order cases across a switch out of regression and back. Channel 0 runs S = 96
// with a boundary every third tick in regression and on every tick in reciprocal mode, while the
// other channels stay stopped. Each round runs two regression gates, switches to reciprocal on a
// boundary stamp, lets the next boundary time out so that gate 0 closes at once, and switches
// back to regression after six more ticks. The bench hands each regression job over as late as
// kt_lsq may, so the jobs of gate 0 and gate 1 must wait for the job of the switch stamp.
class order_case_source;
  localparam int unsigned TICK_CYCLES = 96;
  localparam int unsigned GATE_TICKS = 3;
  localparam int unsigned RECIP_GATE_TICKS = 1;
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
  int unsigned                  timed_out_gates;

  function new(int start);
    at              = start;
    epoch           = '0;
    gate            = '0;
    ticks           = 0;
    tick_number     = 0;
    count           = COUNT_W'({$urandom, $urandom});
    switches_out    = 0;
    timed_out_gates = 0;
    cfg             = random_cfg(1'b1, 1'b0);
    cfg.stream      = 1'b0;
    cfg.arm_source  = ARM_OWN;
    cfg.partner     = '0;
    cfg.sample      = SAMPLE_W'(TICK_CYCLES);
    cfg.gate        = GATE_W'(GATE_TICKS);

    start_token();
    for (int round = 0; round < ROUNDS; round++) begin
      repeat (2 * GATE_TICKS) tick(MODE_LSQ, 1'b0);
      switches_out++;
      tick(MODE_RECIP, 1'b0);
      timed_out_gates++;
      tick(MODE_RECIP, 1'b1);
      repeat (2 * GATE_TICKS - 1) tick(MODE_RECIP, 1'b0);
      tick(MODE_LSQ, 1'b0);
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
  // switch stamp.
  local function void tick(kt_mode_e mode, bit empty);
    stimulus item;
    item              = new();
    item.cap          = '0;
    item.fine         = '0;
    item.cap.tag.kind = TAG_MEAS;
    item.cap.tag.tick = TICK_W'(tick_number);
    tick_number++;
    if (ticks == 0 || ticks == ((cfg.mode == MODE_LSQ) ? GATE_TICKS : RECIP_GATE_TICKS)
        || mode != cfg.mode) begin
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

    if (empty) begin
      item.cap.kind = REC_EMPTY;
    end else begin
      count          = count + COUNT_W'($urandom_range(50, 2000));
      item.cap.kind  = REC_STAMP;
      item.cap.count = count;
      item.cap.code  = CODE_W'($urandom_range(0, TAPS));
      item.fine.fine = FINE_W'($urandom_range(0, FULL_FINE - 1));
    end
    item.at = at;
    items[0].push_back(item);
    at += TICK_CYCLES;
  endfunction
endclass
