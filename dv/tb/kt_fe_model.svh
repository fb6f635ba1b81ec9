// Front-end macro of one channel: comparator input, calibration oscillator,
// 256-tap delay line and Gray event counter, in real time

typedef struct {
  int unsigned     reset_gen;
  bit              in_reset;
  longint unsigned arm_cycle;
  longint unsigned sample_tick;
  longint unsigned sample_cycle;
  real             edge_ps;
  real             elapsed_ps;
  int unsigned     code;
  longint unsigned count;
  bit              fall;
  bit              cal;
  bit              late;
  int unsigned     bubbles;
} kt_fe_capture_t;

typedef struct {
  longint unsigned due_tick;
  bit              empty;
  bit [255:0]      taps;
  bit [31:0]       gray;
} kt_fe_response_t;

class kt_fe_model;

  int                 channel;
  virtual kt_fe_if    vif;
  virtual kt_sys_if   sys;
  kt_rng              rng;
  kt_signal           input_signal;
  kt_signal           oscillator;

  int unsigned        latency;
  real                period_ps;
  real                drive_ps;
  real                tap_ps[256];
  real                reach_ps[256];
  real                meta_window_ps = 3.0;
  real                meta_late_chance = 0.5;
  real                bubble_chance = 0.3;
  longint unsigned    count_preset = 0;

  // state of the one arm the macro can hold
  bit                 armed;
  bit                 arm_fall;
  bit                 arm_cal;
  bit                 late_taken;
  real                edge_ps;
  longint unsigned    arm_cycle;
  kt_fe_response_t    responses[$];

  kt_fe_capture_t     captures[$];
  int unsigned        arm_count;
  int unsigned        capture_count;
  int unsigned        empty_count;
  int unsigned        late_count;
  int unsigned        bubble_count;
  int unsigned        ignored_disarm_count;
  int unsigned        violation_count;

  localparam real NEVER = 1.0e30;

  function new(int channel, virtual kt_fe_if vif, virtual kt_sys_if sys, longint unsigned seed,
               int unsigned latency, real period_ps, real drive_ps);
    real sum;
    this.channel = channel;
    this.vif = vif;
    this.sys = sys;
    this.latency = latency;
    this.period_ps = period_ps;
    this.drive_ps = drive_ps;
    rng = new(kt_rng::mix(seed ^ (64'h1000 + uint64_t'(channel))));

    // tap delays of this instance
    sum = 0.0;
    for (int i = 0; i < 256; i++) begin
      tap_ps[i] = rng.range(27.0, 63.0);
      sum += tap_ps[i];
      reach_ps[i] = sum;
    end

    input_signal = new(rng.next());
    oscillator = new(rng.next());
    oscillator.freq_hz = rng.range(60.0e6, 140.0e6);
    oscillator.start_ps = rng.range(0.0, 20000.0);
    oscillator.jitter_ps = 1.5;
  endfunction

  // after the input changed, an outstanding arm waits for the new input's edge
  function void retarget(real now_ps);
    longint index;
    if (!armed || arm_cal || edge_ps <= now_ps) return;
    index = input_signal.next_edge(now_ps, arm_fall);
    edge_ps = (index < 0) ? NEVER : input_signal.edge_time(index, arm_fall);
  endfunction

  function real line_ps();
    return reach_ps[255];
  endfunction

  // taps the edge has passed after elapsed time f
  function int unsigned code_of(real elapsed);
    int unsigned low;
    int unsigned high;
    int unsigned mid;
    low = 0;
    high = 256;
    while (low < high) begin
      mid = (low + high) / 2;
      if (reach_ps[mid] <= elapsed) low = mid + 1;
      else high = mid;
    end
    return low;
  endfunction

  static function bit [31:0] to_gray(bit [31:0] value);
    return value ^ (value >> 1);
  endfunction

  function bit [255:0] snapshot(int unsigned code, output int unsigned bubbles);
    bit [255:0] taps;
    int unsigned swaps;
    int j;
    bit held;
    taps = '0;
    for (int i = 0; i < 256; i++) taps[i] = (i < int'(code));
    bubbles = 0;
    if (code > 1 && code < 255 && rng.chance(bubble_chance)) begin
      // adjacent taps sampled out of order near the transition
      swaps = 1 + rng.below(2);
      for (int k = 0; k < int'(swaps); k++) begin
        j = int'(code) - 2 + int'(rng.below(3));
        if (j >= 0 && j < 255 && taps[j] != taps[j+1]) begin
          held = taps[j];
          taps[j] = taps[j+1];
          taps[j+1] = held;
          bubbles++;
        end
      end
    end
    return taps;
  endfunction

  // snapshot at the clock edge that begins cycle `now_tick`
  function void take_capture(real now_ps, longint unsigned now_tick);
    kt_fe_capture_t  capture;
    kt_fe_response_t response;
    real             elapsed;
    int unsigned     bubbles;
    longint          events;

    elapsed = now_ps - edge_ps;
    events = input_signal.count_upto(edge_ps);
    if (!(elapsed > 0.0 && (elapsed <= period_ps || (late_taken && elapsed <= period_ps + meta_window_ps)))) begin
      $error("macro %0d: model fault, elapsed time %0.3f ps at the snapshot", channel, elapsed);
      note_error();
    end

    capture.reset_gen = sys.reset_count;
    capture.in_reset = 1'b0;
    capture.arm_cycle = arm_cycle;
    capture.sample_tick = now_tick;
    capture.sample_cycle = 0;
    capture.edge_ps = edge_ps;
    capture.elapsed_ps = elapsed;
    capture.code = code_of(elapsed);
    capture.count = count_preset + uint64_t'(events);
    capture.fall = arm_fall;
    capture.cal = arm_cal;
    capture.late = late_taken;

    response.due_tick = now_tick + uint64_t'(latency);
    response.empty = 1'b0;
    response.taps = snapshot(capture.code, bubbles);
    response.gray = to_gray(capture.count[31:0]);
    capture.bubbles = bubbles;
    if (bubbles != 0) bubble_count++;

    captures.push_back(capture);
    responses.push_back(response);
    capture_count++;
    armed = 1'b0;
  endfunction

  function void violation(string what);
    violation_count++;
    $error("macro %0d: %s", channel, what);
    note_error();
  endfunction

  task run();
    bit              arm_s;
    bit              fall_s;
    bit              cal_s;
    bit              disarm_s;
    longint unsigned cycle_s;
    real             now_ps;
    longint unsigned now_tick;
    longint          index;
    kt_signal        source;
    kt_fe_response_t response;
    bit              driving;
    bit              fill_cycle;
    longint unsigned junk;

    armed = 1'b0;
    driving = 1'b0;
    now_tick = 0;
    vif.valid = 1'b0;
    vif.empty = 1'b0;
    vif.taps = '0;
    vif.count = '0;

    forever begin
      // the core's outputs of the cycle that is ending
      @(negedge vif.clk);
      arm_s = (vif.arm === 1'b1);
      fall_s = (vif.fall === 1'b1);
      cal_s = (vif.cal === 1'b1);
      disarm_s = (vif.disarm === 1'b1);
      cycle_s = sys.cycle;

      @(posedge vif.clk);
      now_ps = $realtime;
      now_tick++;
      fill_cycle = 1'b0;

      // snapshot first: a disarm that races with it is ignored
      if (armed && edge_ps < now_ps) begin
        if (!late_taken && now_ps - edge_ps < meta_window_ps && rng.chance(meta_late_chance)) begin
          late_taken = 1'b1;
          late_count++;
        end else begin
          take_capture(now_ps, now_tick);
          fill_cycle = 1'b1;
        end
      end

      if (disarm_s) begin
        if (armed) begin
          armed = 1'b0;
          response.due_tick = now_tick + uint64_t'(latency);
          response.empty = 1'b1;
          response.taps = {rng.next(), rng.next(), rng.next(), rng.next()};
          junk = rng.next();
          response.gray = junk[31:0];
          responses.push_back(response);
          empty_count++;
        end else begin
          ignored_disarm_count++;
        end
      end

      if (arm_s) begin
        if (armed || responses.size() != 0) violation("armed again before the previous response");
        arm_count++;
        armed = 1'b1;
        arm_fall = fall_s;
        arm_cal = cal_s;
        arm_cycle = cycle_s;
        late_taken = 1'b0;
        source = cal_s ? oscillator : input_signal;
        index = source.next_edge(now_ps, fall_s);
        edge_ps = (index < 0) ? NEVER : source.edge_time(index, fall_s);
      end

      #(drive_ps);
      if (fill_cycle) begin
        captures[captures.size()-1].sample_cycle = sys.cycle;
        captures[captures.size()-1].in_reset = sys.in_reset;
      end
      if (responses.size() != 0 && responses[0].due_tick == now_tick) begin
        response = responses.pop_front();
        vif.valid = 1'b1;
        vif.empty = response.empty;
        vif.taps = response.taps;
        vif.count = response.gray;
        driving = 1'b1;
      end else if (driving) begin
        // taps and count are undefined outside a response
        junk = rng.next();
        vif.valid = 1'b0;
        vif.empty = junk[40];
        vif.taps = {rng.next(), rng.next(), rng.next(), rng.next()};
        vif.count = junk[31:0];
        driving = 1'b0;
      end
    end
  endtask

  // timestamp of a capture in T/65536, modulo 2^64, from its true edge time
  function bit [63:0] true_stamp(kt_fe_capture_t capture);
    bit [63:0] coarse;
    longint unsigned fraction;
    coarse = capture.sample_cycle << 16;
    fraction = uint64_t'(capture.elapsed_ps / period_ps * 65536.0 + 0.5);
    return coarse - fraction;
  endfunction

  function void dump(int file);
    foreach (captures[i]) begin
      $fdisplay(file, "%0d,%0d,%0d,%0d,%0d,%0.4f,%0.4f,%0d,%0d,%0d,%0d,%0d", channel,
                captures[i].reset_gen, captures[i].in_reset, captures[i].arm_cycle,
                captures[i].sample_cycle, captures[i].edge_ps, captures[i].elapsed_ps,
                captures[i].code, captures[i].count, captures[i].fall, captures[i].cal,
                captures[i].late);
    end
  endfunction

endclass
