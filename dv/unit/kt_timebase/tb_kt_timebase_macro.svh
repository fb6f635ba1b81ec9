// One channel's macro and the response path of kt_capture in front of the DUT
class tb_macro;
  int unsigned channel;
  longint      latency;
  tb_tally     tally;
  signal_e     signal;
  longint      hint;
  longint      forced_gap[$];

  bit          armed;
  bit          armed_cal;
  int unsigned cal_hits;
  bit          cancelled;
  longint      snapshot;
  longint      respond_at;

  // tags of the DUT, in the order kt_capture pairs them
  kt_tag_t     queue[$];

  function new(int unsigned channel, longint latency, tb_tally tally);
    this.channel = channel;
    this.latency = latency;
    this.tally   = tally;
    signal       = SIGNAL_FAST;
    hint         = 96;
    armed        = 0;
    cancelled    = 0;
  endfunction

  function longint pick_gap(bit cal);
    signal_e kind;
    // the oscillator edge falls in any of the first few sample cycles
    if (cal) return longint'($urandom_range(3, 0));
    if (forced_gap.size() != 0) return forced_gap.pop_front();
    kind = signal;
    if (kind == SIGNAL_MIXED) kind = signal_e'($urandom_range(2, 0));
    case (kind)
      SIGNAL_FAST: return longint'($urandom_range(12, 0));
      SIGNAL_SLOW: return longint'($urandom_range(int'(3 * hint), int'(hint / 2)));
      default:     return NEVER;
    endcase
  endfunction

  // One cycle of the macro. Returns whether the macro responds in cycle k. A calibration arm
  // keeps to the macro contract: its earliest sample cycle is a + 2, and a disarm in cycle d
  // cancels a snapshot after the edge that ends d. A measurement arm may sample one cycle
  // sooner than the contract allows, so that the four-cycle rule is exercised on its own.
  function bit step(longint k, bit arm, bit cal, bit disarm);
    bit valid;
    longint gap;
    valid = 0;
    if (disarm && armed && !cancelled) begin
      if (snapshot > k + longint'(armed_cal)) begin
        cancelled  = 1;
        respond_at = k + 1 + latency;
      end else begin
        tally.disarm_races++;
      end
    end
    if (armed && respond_at == k) begin
      valid = 1;
      armed = 0;
    end
    if (arm) begin
      tally.check(!armed, $sformatf("channel %0d: arm in cycle %0d while the macro holds one",
                                    channel, k));
      gap        = pick_gap(cal);
      armed      = 1;
      cancelled  = 0;
      armed_cal  = cal;
      snapshot   = k + 1 + longint'(cal) + gap;
      if (cal && gap == 0) cal_hits++;
      respond_at = snapshot + latency;
    end
    return valid;
  endfunction
endclass
