// Statistics blocks: which gates enter, where blocks close, and their exact sums

  localparam int ST_STATS = 24;

  localparam bit [15:0] STATS_CARRIED = (16'd1 << F_UNCAL) | (16'd1 << F_CLAMP) | (16'd1 << F_SATURATED);
  localparam bit [15:0] STATS_BREAKING = (16'd1 << F_PARTIAL) | (16'd1 << F_NO_SIGNAL) | (16'd1 << F_SHORT)
                                         | (16'd1 << F_GAP) | (16'd1 << F_NO_DATA) | (16'd1 << F_SPACING);

  class kt_ref_block;
    int channel;
    bit [31:0] epoch;
    bit [31:0] first_gate;
    int unsigned gates;
    bit partial;
    bit no_data;
    longint signed low;
    longint signed high;
    longint signed values[$];
    bit values_known = 1'b1;
    bit [15:0] carried;
    bit [63:0] open_ts;

    function string describe();
      return $sformatf("ch%0d block of epoch %0d from gate %0d (open 0x%016h): %0d gates%s%s, min %0d max %0d%s",
                       channel, epoch, first_gate, open_ts, gates, partial ? ", partial" : "",
                       no_data ? ", no-data" : "", low, high, values_known ? "" : ", values unknown");
    endfunction

    // the header flags of the block's result
    function bit [15:0] flags();
      bit [15:0] value = carried;
      value[F_PARTIAL] = partial;
      value[F_NO_DATA] = no_data;
      return value;
    endfunction
  endclass

  class kt_ref_stats;
    int channel;
    bit open;
    kt_ref_block block;
    kt_ref_block closed[$];

    function new(int channel);
      this.channel = channel;
    endfunction

    function void clear();
      open = 1'b0;
      closed.delete();
    endfunction

    function void close(bit partial);
      if (!open) return;
      block.partial = partial;
      block.no_data = block.gates < 2;
      closed.push_back(block);
      open = 1'b0;
    endfunction

    // One gate result of the channel. `value` is the mode's statistic as a
    // signed integer (the deviation, or dn in totalize). A result of a mode
    // without statistics, or one that is not clean, enters no block and closes
    // the open one early; so does the first result of another epoch.
    function void gate(bit [31:0] epoch, bit [31:0] gate_index, bit [15:0] flags, longint signed value,
                       int unsigned block_length, bit has_stats = 1'b1, bit value_known = 1'b1,
                       bit [63:0] gate_open_ts = '0);
      if (open && epoch != block.epoch) close(1'b1);
      if ((flags & STATS_BREAKING) != 0 || !has_stats) begin
        close(1'b1);
        return;
      end
      if (!open) begin
        open = 1'b1;
        block = new();
        block.channel = channel;
        block.epoch = epoch;
        block.first_gate = gate_index;
        block.open_ts = gate_open_ts;
        block.low = value;
        block.high = value;
      end
      block.values.push_back(value);
      block.values_known &= value_known;
      block.carried |= flags & STATS_CARRIED;
      block.gates++;
      if (value < block.low) block.low = value;
      if (value > block.high) block.high = value;
      if (block.gates == block_length) close(1'b0);
    endfunction

    // the block mean Sv / k as correctly rounded binary64, sign included
    static function bit [63:0] mean_bits(longint signed list[$]);
      wide_t magnitude = 0;
      bit negative;
      wide_t positive_sum = 0;
      wide_t negative_sum = 0;
      bit [63:0] bits;
      foreach (list[i]) begin
        // the unsigned copy keeps -2^63 exact
        longint unsigned size = list[i] < 0 ? longint'(-list[i]) : longint'(list[i]);
        if (list[i] < 0) negative_sum += wide_t'(size);
        else positive_sum += wide_t'(size);
      end
      negative = negative_sum > positive_sum;
      magnitude = negative ? negative_sum - positive_sum : positive_sum - negative_sum;
      if (list.size() == 0 || magnitude == 0) return 64'h0;
      bits = rational_to_binary64(magnitude, wide_t'(list.size()));
      bits[63] = negative;
      return bits;
    endfunction

    // mean, standard deviation and Allan deviation of a closed block, in the
    // units of its values; for tolerance checks of kt_fin's finished values
    static function void finish(longint signed list[$], output real mean, output real deviation,
                                output real allan);
      real acc = 0.0;
      real diff = 0.0;
      mean = 0.0;
      deviation = 0.0;
      allan = 0.0;
      if (list.size() < 2) return;
      foreach (list[i]) mean += real'(list[i]);
      mean /= real'(list.size());
      foreach (list[i]) acc += (real'(list[i]) - mean) ** 2;
      deviation = $sqrt(acc / real'(list.size() - 1));
      for (int i = 1; i < list.size(); i++) diff += (real'(list[i]) - real'(list[i-1])) ** 2;
      allan = $sqrt(diff / (2.0 * real'(list.size() - 1)));
    endfunction
  endclass
