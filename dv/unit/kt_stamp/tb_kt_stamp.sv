// Testbench of the record stream merge: random channel streams, markers and the 64-bit wrap
module tb_kt_stamp;
  import kt_pkg::*;

  localparam int unsigned FE_LATENCY = FE_LATENCY_DEFAULT;

  // records leave timestamp assembly FE_LATENCY + 6 cycles after their sample cycle
  localparam int ASSEMBLY_LAG = FE_LATENCY + 6;
  localparam int DRAIN_CYCLES = 200;

  // an expected stream record with its sort key
  typedef struct {
    longint   sample;
    int       fine;
    int       channel;
    longint   position;
    kt_srec_t record;
  } expect_t;

  logic                                clk;
  logic                                rst_n;
  logic      [COARSE_W-1:0]            coarse;
  logic      [NUM_CH-1:0]              stamp_valid;
  kt_stamp_t [NUM_CH-1:0]              stamp;
  logic                                stream_valid;
  kt_srec_t                            stream_rec;

  kt_stamp_merge #(
    .CHANNELS  (NUM_CH),
    .FE_LATENCY(FE_LATENCY)
  ) u_merge (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .coarse_i      (coarse),
    .stamp_valid_i (stamp_valid),
    .stamp_i       (stamp),
    .stream_valid_o(stream_valid),
    .stream_rec_o  (stream_rec)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned checks;
  int unsigned errors;
  int unsigned pushed_total;
  int unsigned released_total;
  int unsigned markers_seen;
  int unsigned wraps_seen;

  // model state
  longint      cycle;
  expect_t     pending[$];
  expect_t     driven[$];
  bit          released_any;
  expect_t     last_released;
  longint      position[NUM_CH];
  longint      next_push[NUM_CH];
  bit          short_gap_used[NUM_CH];
  bit          streaming[NUM_CH];
  int unsigned epoch;
  int unsigned gap_max;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // sign of the key difference a - b, with times unwrapped by their sample cycles
  function automatic int compare(expect_t a, expect_t b);
    longint difference;
    difference = (a.sample - b.sample) * 65536 - longint'(a.fine) + longint'(b.fine);
    if (difference != 0) return difference < 0 ? -1 : 1;
    if (a.channel != b.channel) return a.channel < b.channel ? -1 : 1;
    if (a.position != b.position) return a.position < b.position ? -1 : 1;
    return 0;
  endfunction

  // stream record as the specification's tables give it
  function automatic kt_srec_t stream_record(bit [1:0] ch, kt_stamp_t s, bit as_marker);
    kt_srec_t r;
    logic [127:0] bits;
    bits = '0;
    bits[63:0] = s.ts;
    if (as_marker) begin
      bits[95:64]   = s.tag.epoch;
      bits[113:112] = 2'd1;
      bits[116]     = s.tag.stop;
    end else if (s.kind == REC_STAMP) begin
      bits[111:64]  = s.count;
      bits[113:112] = 2'd0;
      bits[116]     = s.flags.uncal;
      bits[117]     = s.flags.clamp | s.flags.overrange;
      bits[118]     = s.tag.boundary | s.tag.epoch_switch;
      bits[119]     = s.flags.spacing;
    end else begin
      bits[111:64]  = s.count;
      bits[113:112] = 2'd2;
      bits[116]     = 1'b1;
      bits[117]     = !s.flags.by_stop;
    end
    bits[115:114] = ch;
    bits[127:120] = s.tag.epoch[7:0];
    r = kt_srec_t'(bits);
    return r;
  endfunction

  // one record of channel ch leaving assembly in this cycle
  function automatic kt_stamp_t make_stamp(bit [1:0] ch, longint sample, int fine);
    kt_stamp_t s;
    int        pick;
    s = kt_stamp_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    pick = $urandom_range(99);
    s.kind = pick < 80 ? REC_STAMP : pick < 90 ? REC_EMPTY : REC_TOKEN;
    if (s.kind != REC_STAMP) fine = 0;
    s.ts = TS_W'(sample) * 64'd65536 - TS_W'(fine);
    s.tag.stream = streaming[ch];
    s.tag.epoch_switch = $urandom_range(99) < (s.kind == REC_TOKEN ? 90 : 6);
    if (s.tag.epoch_switch) begin
      epoch++;
      s.tag.epoch = epoch;
      s.tag.stop = $urandom_range(3) == 0;
    end
    return s;
  endfunction

  function automatic void add_expect(int ch, kt_stamp_t s, longint sample, int fine, bit as_marker);
    expect_t e;
    e.sample = sample;
    e.fine = fine;
    e.channel = ch;
    e.position = position[ch]++;
    e.record = stream_record(2'(ch), s, as_marker);
    driven.push_back(e);
  endfunction

  // the merge takes this cycle's records at the clock edge
  task automatic drive_cycle(bit traffic);
    driven.delete();
    coarse = COARSE_W'(cycle);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      stamp_valid[ch] = 1'b0;
      stamp[ch] = kt_stamp_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                              $urandom});
      if (traffic && cycle >= next_push[ch]) begin
        longint sample;
        int     fine;
        sample = cycle - longint'(ASSEMBLY_LAG);
        // the seam values 0 and 65,536 a quarter of the time
        fine = int'($urandom_range(65536));
        if ($urandom_range(3) == 0) fine = $urandom_range(1) != 0 ? 65536 : 0;
        stamp[ch] = make_stamp(2'(ch), sample, fine);
        if (stamp[ch].kind != REC_STAMP) fine = 0;
        stamp_valid[ch] = 1'b1;
        if (stamp[ch].tag.stream && stamp[ch].kind != REC_TOKEN) begin
          add_expect(ch, stamp[ch], sample, fine, 1'b0);
        end
        if (stamp[ch].tag.epoch_switch) begin
          add_expect(ch, stamp[ch], sample, fine, 1'b1);
          if ($urandom_range(3) == 0) streaming[ch] = !streaming[ch];
        end
        if (sample[COARSE_W-1:0] == '0 || (sample - 1) % (64'd1 << COARSE_W) == 0) wraps_seen++;
        // a token may follow a response in the next cycle, otherwise arms are spaced out
        if (!short_gap_used[ch] && $urandom_range(9) == 0) begin
          next_push[ch] = cycle + 1;
          short_gap_used[ch] = 1'b1;
        end else begin
          next_push[ch] = cycle + longint'($urandom_range(gap_max, 7));
          short_gap_used[ch] = 1'b0;
          // channel 0 samples the coarse wrap itself when its next push would land on it, pass
          // over it, or fall in the six cycles before it
          if (ch == 0) begin
            longint wrap_push;
            wrap_push = ((sample >> COARSE_W) + 1) * (64'd1 << COARSE_W) + longint'(ASSEMBLY_LAG);
            if (wrap_push >= cycle + 7 && wrap_push < next_push[ch] + 7) next_push[ch] = wrap_push;
          end
        end
      end
    end
  endtask

  // The output of this edge was chosen before this cycle's records arrived, so it is checked
  // against the records pending before them. A record that arrives must sort after everything
  // already released.
  task automatic check_edge();
    if (stream_valid) begin
      int best;
      best = -1;
      foreach (pending[i]) begin
        if (best < 0 || compare(pending[i], pending[best]) < 0) best = i;
      end
      check(best >= 0, "record released with none pending");
      if (best >= 0) begin
        check(stream_rec == pending[best].record,
              $sformatf("released %h, expected %h of channel %0d", stream_rec,
                        pending[best].record, pending[best].channel));
        last_released = pending[best];
        released_any = 1'b1;
        pending.delete(best);
      end
      released_total++;
      if (stream_rec.kind == SREC_MARKER) markers_seen++;
    end
    foreach (driven[i]) begin
      if (released_any) begin
        check(compare(driven[i], last_released) > 0,
              $sformatf("record of channel %0d arrived behind released ones", driven[i].channel));
      end
      pending.push_back(driven[i]);
      pushed_total++;
    end
  endtask

  task automatic run(int unsigned cycles, bit traffic);
    repeat (cycles) begin
      drive_cycle(traffic);
      @(posedge clk);
      #1;
      cycle++;
      check_edge();
    end
  endtask

  task automatic restart(longint start);
    stamp_valid = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    pending.delete();
    released_any = 1'b0;
    cycle = start;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      position[ch] = 0;
      next_push[ch] = cycle + longint'(ASSEMBLY_LAG) + longint'($urandom_range(10));
      short_gap_used[ch] = 1'b0;
      streaming[ch] = $urandom_range(4) != 0;
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    epoch = 0;
    stamp_valid = '0;
    stamp = '0;
    coarse = '0;
    rst_n = 1'b0;
    cycle = 0;
    #1;

    // light traffic across the coarse and timestamp wrap
    gap_max = 40;
    restart((64'd1 << COARSE_W) - 64'd3000);
    run(8000, 1'b1);

    // reset under traffic, then dense traffic from an arbitrary count
    restart(longint'({$urandom, $urandom}) & ((64'd1 << COARSE_W) - 1));
    gap_max = 12;
    run(20000, 1'b1);

    // dense traffic into the wrap again
    restart((64'd1 << COARSE_W) - 64'd4000);
    gap_max = 9;
    run(12000, 1'b1);
    run(DRAIN_CYCLES, 1'b0);

    check(pending.size() == 0, $sformatf("%0d records never released", pending.size()));
    check(markers_seen > 50, $sformatf("only %0d markers", markers_seen));
    check(wraps_seen > 0, "no record sampled at the coarse wrap");
    $display("tb_kt_stamp: %0d records in, %0d out, %0d markers", pushed_total, released_total,
             markers_seen);
    $display("RESULT kt_stamp checks=%0d errors=%0d", checks, errors);
    $finish;
  end

endmodule
