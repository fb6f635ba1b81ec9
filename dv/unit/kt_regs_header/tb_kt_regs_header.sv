// Checks the C register header against kt_pkg and the register map
module tb_kt_regs_header;
  import kt_pkg::*;

  import "DPI-C" function int kt_header_count();
  import "DPI-C" function string kt_header_name(input int index);
  import "DPI-C" function longint kt_header_value(input int index);
  import "DPI-C" function int kt_header_global_active(input int offset);
  import "DPI-C" function int kt_header_ch_reg(input int channel, input int offset);
  import "DPI-C" function int kt_header_ch_active(input int channel, input int offset);
  import "DPI-C" function int kt_header_ch_result_word(input int channel, input int word);
  import "DPI-C" function int kt_header_ch_stats_word(input int channel, input int word);
  import "DPI-C" function int kt_header_st_result(input int channel);
  import "DPI-C" function int kt_header_st_no_signal(input int channel);
  import "DPI-C" function int kt_header_st_stats(input int channel);

  // fields that kt_pkg does not name, from the register map
  localparam longint FIN_ROOM_FREE_MASK = 64'h0000_003F;
  localparam longint FIN_ROOM_RESERVED_SHIFT = 8;
  localparam longint FIN_ROOM_RESERVED_MASK = 64'h0000_1F00;
  localparam longint CAL_CTRL_HITS_LOG2_SHIFT = 8;
  localparam longint CAL_CTRL_HITS_LOG2_MASK = 64'h0000_1F00;
  localparam longint RING_SIZE_MIN = 12;
  localparam longint RING_SIZE_MAX = 24;

  int checks;
  int errors;
  longint expected[string];

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // lowest set bit of a wide vector
  function automatic int lowest_bit(logic [RESULT_W-1:0] value);
    for (int bit_index = 0; bit_index < RESULT_W; bit_index++) begin
      if (value[bit_index]) return bit_index;
    end
    return -1;
  endfunction

  function automatic longint word_of(int bit_index);
    longint wide;
    wide = 64'(bit_index);
    return wide / 32;
  endfunction

  // word index of a result field, found by setting the field alone
  function automatic void result_words(string name, kt_result_t probe);
    int low;
    low = lowest_bit(probe);
    expected[{name, "_LO"}] = word_of(low);
    expected[{name, "_HI"}] = word_of(low) + 1;
  endfunction

  function automatic void fill_expected();
    kt_result_t result;
    kt_result_header_t header;
    kt_result_flags_t flags;
    logic [31:0] header_word;

    expected["KT_NUM_CH"] = longint'(NUM_CH);
    expected["KT_RESULT_WORDS"] = longint'(RESULT_WORDS);
    expected["KT_ID_VALUE"] = longint'(KT_ID);
    expected["KT_VERSION_VALUE"] = longint'(KT_VERSION);

    expected["KT_REG_ID"] = longint'(REG_ID);
    expected["KT_REG_VERSION"] = longint'(REG_VERSION);
    expected["KT_REG_TIME_LO"] = longint'(REG_TIME_LO);
    expected["KT_REG_TIME_HI"] = longint'(REG_TIME_HI);
    expected["KT_REG_COMMIT"] = longint'(REG_COMMIT);
    expected["KT_REG_PENDING"] = longint'(REG_PENDING);
    expected["KT_REG_EPOCH"] = longint'(REG_EPOCH);
    expected["KT_REG_COMMIT_ERR"] = longint'(REG_COMMIT_ERR);
    expected["KT_REG_STATUS"] = longint'(REG_STATUS);
    expected["KT_REG_IRQ_EN"] = longint'(REG_IRQ_EN);
    expected["KT_REG_FIN_ROOM"] = longint'(REG_FIN_ROOM);
    expected["KT_REG_FTB"] = longint'(REG_FTB);
    expected["KT_REG_CAL_CTRL"] = longint'(REG_CAL_CTRL);
    expected["KT_REG_CAL_INTERVAL"] = longint'(REG_CAL_INTERVAL);
    expected["KT_REG_CAL_TIMEOUT"] = longint'(REG_CAL_TIMEOUT);
    expected["KT_REG_CAL_MAXBIN"] = longint'(REG_CAL_MAXBIN);
    expected["KT_REG_STREAM_BASE"] = longint'(REG_STREAM_BASE);
    expected["KT_REG_STREAM_SIZE"] = longint'(REG_STREAM_SIZE);
    expected["KT_REG_STREAM_WM"] = longint'(REG_STREAM_WM);
    expected["KT_REG_RESULT_BASE"] = longint'(REG_RESULT_BASE);
    expected["KT_REG_RESULT_SIZE"] = longint'(REG_RESULT_SIZE);
    expected["KT_REG_RESULT_WM"] = longint'(REG_RESULT_WM);
    expected["KT_REG_DMA_CTRL"] = longint'(REG_DMA_CTRL);
    expected["KT_GLOBAL_ACTIVE_OFFSET"] = longint'(GLOBAL_ACTIVE_OFFSET);
    expected["KT_REG_STREAM_HEAD"] = longint'(REG_STREAM_HEAD);
    expected["KT_REG_STREAM_TAIL"] = longint'(REG_STREAM_TAIL);
    expected["KT_REG_STREAM_LOST"] = longint'(REG_STREAM_LOST);
    expected["KT_REG_STREAM_OLD_HEAD"] = longint'(REG_STREAM_OLD_HEAD);
    expected["KT_REG_RESULT_HEAD"] = longint'(REG_RESULT_HEAD);
    expected["KT_REG_RESULT_TAIL"] = longint'(REG_RESULT_TAIL);
    expected["KT_REG_RESULT_LOST"] = longint'(REG_RESULT_LOST);
    expected["KT_REG_RESULT_OLD_HEAD"] = longint'(REG_RESULT_OLD_HEAD);
    expected["KT_REG_CAL_STATUS"] = longint'(REG_CAL_STATUS);

    expected["KT_CH_BASE"] = longint'(CH_BASE);
    expected["KT_CH_STRIDE"] = longint'(CH_STRIDE);
    expected["KT_CH_CFG"] = longint'(CH_CFG);
    expected["KT_CH_SAMPLE"] = longint'(CH_SAMPLE);
    expected["KT_CH_GATE"] = longint'(CH_GATE);
    expected["KT_CH_HOLDOFF"] = longint'(CH_HOLDOFF);
    expected["KT_CH_TIMEOUT"] = longint'(CH_TIMEOUT);
    expected["KT_CH_NOMINAL_LO"] = longint'(CH_NOMINAL_LO);
    expected["KT_CH_NOMINAL_HI"] = longint'(CH_NOMINAL_HI);
    expected["KT_CH_BLOCK"] = longint'(CH_BLOCK);
    expected["KT_CH_ACTIVE_OFFSET"] = longint'(CH_ACTIVE_OFFSET);
    expected["KT_CH_FTB_ACTIVE"] = longint'(CH_FTB_ACTIVE);
    expected["KT_CH_STATE"] = longint'(CH_STATE);
    expected["KT_CH_RESULT"] = longint'(CH_RESULT);
    expected["KT_CH_STATS"] = longint'(CH_STATS);

    // COMMIT holds the mask in its low bits and the global bit above it
    expected["KT_COMMIT_MASK_SHIFT"] = longint'(0);
    expected["KT_COMMIT_MASK_MASK"] = longint'((1 << NUM_CH) - 1);
    expected["KT_COMMIT_GLOBALS_SHIFT"] = longint'(NUM_CH);
    expected["KT_COMMIT_GLOBALS"] = longint'(1 << NUM_CH);

    expected["KT_COMMIT_OK"] = longint'(COMMIT_OK);
    expected["KT_COMMIT_ERR_EMPTY"] = longint'(COMMIT_ERR_EMPTY);
    expected["KT_COMMIT_ERR_OVERLAP"] = longint'(COMMIT_ERR_OVERLAP);
    expected["KT_COMMIT_ERR_RANGE"] = longint'(COMMIT_ERR_RANGE);
    expected["KT_COMMIT_ERR_SPAN"] = longint'(COMMIT_ERR_SPAN);
    expected["KT_COMMIT_ERR_STREAM"] = longint'(COMMIT_ERR_STREAM);
    expected["KT_COMMIT_ERR_PAIRING"] = longint'(COMMIT_ERR_PAIRING);
    expected["KT_COMMIT_ERR_FTB"] = longint'(COMMIT_ERR_FTB);
    expected["KT_COMMIT_ERR_ROOM"] = longint'(COMMIT_ERR_ROOM);
    expected["KT_COMMIT_ERR_MODE"] = longint'(COMMIT_ERR_MODE);

    expected["KT_ST_COMMIT_DONE_SHIFT"] = longint'(ST_COMMIT_DONE);
    expected["KT_ST_RESULT_SHIFT"] = longint'(ST_RESULT_LSB);
    expected["KT_ST_NO_SIGNAL_SHIFT"] = longint'(ST_NO_SIGNAL_LSB);
    expected["KT_ST_CAL_DONE_SHIFT"] = longint'(ST_CAL_DONE);
    expected["KT_ST_CAL_FAIL_SHIFT"] = longint'(ST_CAL_FAIL);
    expected["KT_ST_STREAM_WM_SHIFT"] = longint'(ST_STREAM_WM);
    expected["KT_ST_RESULT_WM_SHIFT"] = longint'(ST_RESULT_WM);
    expected["KT_ST_STREAM_OVF_SHIFT"] = longint'(ST_STREAM_OVF);
    expected["KT_ST_RESULT_OVF_SHIFT"] = longint'(ST_RESULT_OVF);
    expected["KT_ST_DMA_ERR_SHIFT"] = longint'(ST_DMA_ERR);
    expected["KT_ST_STATS_SHIFT"] = longint'(ST_STATS_LSB);
    expected["KT_ST_COMMIT_DONE"] = longint'(1 << ST_COMMIT_DONE);
    expected["KT_ST_CAL_DONE"] = longint'(1 << ST_CAL_DONE);
    expected["KT_ST_CAL_FAIL"] = longint'(1 << ST_CAL_FAIL);
    expected["KT_ST_STREAM_WM"] = longint'(1 << ST_STREAM_WM);
    expected["KT_ST_RESULT_WM"] = longint'(1 << ST_RESULT_WM);
    expected["KT_ST_STREAM_OVF"] = longint'(1 << ST_STREAM_OVF);
    expected["KT_ST_RESULT_OVF"] = longint'(1 << ST_RESULT_OVF);
    expected["KT_ST_DMA_ERR"] = longint'(1 << ST_DMA_ERR);

    expected["KT_FIN_ROOM_FREE_SHIFT"] = longint'(0);
    expected["KT_FIN_ROOM_FREE_MASK"] = longint'(FIN_ROOM_FREE_MASK);
    expected["KT_FIN_ROOM_RESERVED_SHIFT"] = longint'(FIN_ROOM_RESERVED_SHIFT);
    expected["KT_FIN_ROOM_RESERVED_MASK"] = longint'(FIN_ROOM_RESERVED_MASK);
    expected["KT_CAL_ST_CALIBRATED_SHIFT"] = longint'(CAL_ST_CALIBRATED_LSB);
    expected["KT_CAL_ST_CALIBRATED_MASK"] = longint'(((1 << NUM_CH) - 1) << CAL_ST_CALIBRATED_LSB);
    expected["KT_CAL_ST_BANK_SHIFT"] = longint'(CAL_ST_BANK_LSB);
    expected["KT_CAL_ST_BANK_MASK"] = longint'(((1 << NUM_CH) - 1) << CAL_ST_BANK_LSB);
    expected["KT_CAL_ST_FAILED_SHIFT"] = longint'(CAL_ST_FAILED_LSB);
    expected["KT_CAL_ST_FAILED_MASK"] = longint'(((1 << NUM_CH) - 1) << CAL_ST_FAILED_LSB);
    expected["KT_CAL_ST_OUTCOME_SHIFT"] = longint'(CAL_ST_OUTCOME_LSB);
    expected["KT_CAL_ST_OUTCOME_MASK"] = longint'(((1 << $bits(kt_cal_outcome_e)) - 1)
                                                  << CAL_ST_OUTCOME_LSB);
    expected["KT_CAL_ST_CHANNEL_SHIFT"] = longint'(CAL_ST_CHANNEL_LSB);
    expected["KT_CAL_ST_CHANNEL_MASK"] = longint'(((1 << CH_W) - 1) << CAL_ST_CHANNEL_LSB);
    expected["KT_CAL_ST_BUSY"] = longint'(1 << CAL_ST_BUSY_BIT);
    expected["KT_CAL_OUTCOME_NONE"] = longint'(OUTCOME_NONE);
    expected["KT_CAL_OUTCOME_SWAPPED"] = longint'(OUTCOME_SWAPPED);
    expected["KT_CAL_OUTCOME_TIMEOUT"] = longint'(OUTCOME_TIMEOUT);
    expected["KT_CAL_OUTCOME_ABANDONED"] = longint'(OUTCOME_ABANDONED);
    expected["KT_CAL_OUTCOME_RANGE"] = longint'(OUTCOME_RANGE);
    expected["KT_CAL_OUTCOME_TOTAL"] = longint'(OUTCOME_TOTAL);
    expected["KT_CAL_OUTCOME_GAP"] = longint'(OUTCOME_GAP);
    expected["KT_CAL_OUTCOME_WIDE"] = longint'(OUTCOME_WIDE);
    expected["KT_CAL_CTRL_RECAL_EN"] = longint'(1);
    expected["KT_CAL_CTRL_HITS_LOG2_SHIFT"] = longint'(CAL_CTRL_HITS_LOG2_SHIFT);
    expected["KT_CAL_CTRL_HITS_LOG2_MASK"] = longint'(CAL_CTRL_HITS_LOG2_MASK);
    expected["KT_DMA_CTRL_STREAM_EN"] = longint'(1);
    expected["KT_DMA_CTRL_RESULT_EN"] = longint'(2);

    expected["KT_CFG_ENABLE_SHIFT"] = longint'(CFG_ENABLE_BIT);
    expected["KT_CFG_ENABLE"] = longint'(1 << CFG_ENABLE_BIT);
    expected["KT_CFG_MODE_SHIFT"] = longint'(CFG_MODE_LSB);
    expected["KT_CFG_MODE_MASK"] = longint'(((1 << $bits(kt_mode_e)) - 1) << CFG_MODE_LSB);
    expected["KT_CFG_FALL_SHIFT"] = longint'(CFG_FALL_BIT);
    expected["KT_CFG_FALL"] = longint'(1 << CFG_FALL_BIT);
    expected["KT_CFG_STREAM_SHIFT"] = longint'(CFG_STREAM_BIT);
    expected["KT_CFG_STREAM"] = longint'(1 << CFG_STREAM_BIT);
    expected["KT_CFG_ARM_SOURCE_SHIFT"] = longint'(CFG_ARM_SOURCE_BIT);
    expected["KT_CFG_ARM_PARTNER"] = 64'(ARM_PARTNER) << CFG_ARM_SOURCE_BIT;
    expected["KT_CFG_PARTNER_SHIFT"] = longint'(CFG_PARTNER_LSB);
    expected["KT_CFG_PARTNER_MASK"] = longint'(((1 << CH_W) - 1) << CFG_PARTNER_LSB);

    expected["KT_MODE_RECIP"] = longint'(MODE_RECIP);
    expected["KT_MODE_LSQ"] = longint'(MODE_LSQ);
    expected["KT_MODE_RATIO"] = longint'(MODE_RATIO);
    expected["KT_MODE_TI"] = longint'(MODE_TI);
    expected["KT_MODE_PULSE"] = longint'(MODE_PULSE);
    expected["KT_MODE_TOTAL"] = longint'(MODE_TOTAL);
    expected["KT_MODE_RAW"] = longint'(MODE_RAW);

    expected["KT_SAMPLE_MASK"] = longint'((longint'(1) << SAMPLE_W) - 1);
    expected["KT_GATE_MASK"] = longint'((longint'(1) << GATE_W) - 1);
    expected["KT_BLOCK_MASK"] = longint'((longint'(1) << BLOCK_W) - 1);
    expected["KT_STATE_RUNNING"] = longint'(1);
    expected["KT_STATE_PENDING"] = longint'(2);

    expected["KT_SAMPLE_MIN"] = longint'(SAMPLE_MIN);
    expected["KT_SAMPLE_MAX"] = longint'(SAMPLE_MAX);
    expected["KT_GATE_MAX"] = longint'(GATE_MAX);
    expected["KT_GATE_SPAN_MIN"] = longint'(GATE_SPAN_MIN);
    expected["KT_GATE_SPAN_MAX"] = longint'(GATE_SPAN_MAX);
    expected["KT_ARM_SPAN_MAX"] = longint'(ARM_SPAN_MAX);
    expected["KT_TIMEOUT_MIN"] = longint'(TIMEOUT_MIN);
    expected["KT_BLOCK_MIN"] = longint'(BLOCK_MIN);
    expected["KT_BLOCK_MAX"] = longint'(BLOCK_MAX);
    expected["KT_STREAM_SLOT"] = longint'(STREAM_SLOT);
    expected["KT_RING_SIZE_MIN"] = longint'(RING_SIZE_MIN);
    expected["KT_RING_SIZE_MAX"] = longint'(RING_SIZE_MAX);
    expected["KT_FIN_QUEUE_DEPTH"] = longint'(FIN_QUEUE_DEPTH);
    expected["KT_FIN_RESERVE_PER_CH"] = longint'(FIN_RESERVE_PER_CH);

    expected["KT_FTB_RESET"] = longint'(FTB_RESET);
    expected["KT_SAMPLE_RESET"] = longint'(SAMPLE_RESET);
    expected["KT_GATE_RESET"] = longint'(GATE_RESET);
    expected["KT_TIMEOUT_RESET"] = longint'(TIMEOUT_RESET);
    expected["KT_NOMINAL_RESET"] = longint'(NOMINAL_RESET);
    expected["KT_BLOCK_RESET"] = longint'(BLOCK_RESET);

    // result words from the layout of kt_result_t
    result = '0;
    result.header = '1;
    expected["KT_RESULT_HEADER"] = word_of(lowest_bit(result));
    result = '0;
    result.epoch = '1;
    expected["KT_RESULT_EPOCH"] = word_of(lowest_bit(result));
    result = '0;
    result.gate = '1;
    expected["KT_RESULT_GATE"] = word_of(lowest_bit(result));
    result = '0;
    result.samples = '1;
    expected["KT_RESULT_SAMPLES"] = word_of(lowest_bit(result));
    result = '0;
    result.value0 = '1;
    result_words("KT_RESULT_VALUE0", result);
    result = '0;
    result.value1 = '1;
    result_words("KT_RESULT_VALUE1", result);
    result = '0;
    result.deviation = '1;
    result_words("KT_RESULT_DEVIATION", result);
    result = '0;
    result.delta_count = '1;
    result_words("KT_RESULT_DELTA_COUNT", result);
    result = '0;
    result.delta_time = '1;
    result_words("KT_RESULT_DELTA_TIME", result);
    result = '0;
    result.open_ts = '1;
    result_words("KT_RESULT_OPEN_TS", result);

    // header fields from the layout of kt_result_header_t
    header = '0;
    header.kind = kt_result_type_e'('1);
    header_word = 32'(header);
    expected["KT_HEADER_TYPE_MASK"] = longint'(header_word);
    expected["KT_HEADER_TYPE_SHIFT"] = longint'(lowest_bit(RESULT_W'(header_word)));
    header = '0;
    header.channel = '1;
    header_word = 32'(header);
    expected["KT_HEADER_CHANNEL_MASK"] = longint'(header_word);
    expected["KT_HEADER_CHANNEL_SHIFT"] = longint'(lowest_bit(RESULT_W'(header_word)));
    header = '0;
    header.mode = kt_mode_e'('1);
    header_word = 32'(header);
    expected["KT_HEADER_MODE_MASK"] = longint'(header_word);
    expected["KT_HEADER_MODE_SHIFT"] = longint'(lowest_bit(RESULT_W'(header_word)));
    header = '0;
    header.flags = '1;
    header_word = 32'(header);
    expected["KT_HEADER_FLAGS_MASK"] = longint'(header_word);
    expected["KT_HEADER_FLAGS_SHIFT"] = longint'(lowest_bit(RESULT_W'(header_word)));
    expected["KT_TYPE_GATE"] = longint'(RESULT_GATE);
    expected["KT_TYPE_STATS"] = longint'(RESULT_STATS);

    // flag bits from the layout of kt_result_flags_t
    flags = '0;
    flags.partial = 1'b1;
    expected["KT_FLAG_PARTIAL"] = longint'(flags);
    flags = '0;
    flags.no_signal = 1'b1;
    expected["KT_FLAG_NO_SIGNAL"] = longint'(flags);
    flags = '0;
    flags.no_data = 1'b1;
    expected["KT_FLAG_NO_DATA"] = longint'(flags);
    flags = '0;
    flags.short_gate = 1'b1;
    expected["KT_FLAG_SHORT"] = longint'(flags);
    flags = '0;
    flags.gap = 1'b1;
    expected["KT_FLAG_GAP"] = longint'(flags);
    flags = '0;
    flags.uncal = 1'b1;
    expected["KT_FLAG_UNCAL"] = longint'(flags);
    flags = '0;
    flags.clamp = 1'b1;
    expected["KT_FLAG_CLAMP"] = longint'(flags);
    flags = '0;
    flags.spacing = 1'b1;
    expected["KT_FLAG_SPACING"] = longint'(flags);
    flags = '0;
    flags.ambiguous = 1'b1;
    expected["KT_FLAG_AMBIGUOUS"] = longint'(flags);
    flags = '0;
    flags.saturated = 1'b1;
    expected["KT_FLAG_SATURATED"] = longint'(flags);
    flags = '0;
    flags.missed = 1'b1;
    expected["KT_FLAG_MISSED"] = longint'(flags);
  endfunction

  initial begin
    int count;
    bit seen[string];
    string name;
    longint value;
    logic [APB_ADDR_W-1:0] global_settings[$];
    logic [APB_ADDR_W-1:0] channel_settings[$];
    int offset;
    int block;

    fill_expected();

    // every value the header exports
    count = kt_header_count();
    check(count > 0, "the header exports no values");
    for (int index = 0; index < count; index++) begin
      name = kt_header_name(index);
      value = kt_header_value(index);
      check(!seen.exists(name), $sformatf("%s exported twice", name));
      seen[name] = 1'b1;
      if (!expected.exists(name)) begin
        check(1'b0, $sformatf("%s = 0x%0h has no expected value", name, value));
      end else begin
        check(value == expected[name],
              $sformatf("%s = 0x%0h, expected 0x%0h", name, value, expected[name]));
      end
    end

    // every value the testbench expects
    foreach (expected[key]) begin
      check(seen.exists(key), $sformatf("%s missing from the header", key));
    end

    // macros with arguments
    global_settings = '{REG_FTB, REG_CAL_CTRL, REG_CAL_INTERVAL, REG_CAL_TIMEOUT, REG_CAL_MAXBIN,
                        REG_STREAM_BASE, REG_STREAM_SIZE, REG_STREAM_WM, REG_RESULT_BASE,
                        REG_RESULT_SIZE, REG_RESULT_WM, REG_DMA_CTRL};
    foreach (global_settings[index]) begin
      offset = int'(global_settings[index]);
      check(kt_header_global_active(offset) == offset + int'(GLOBAL_ACTIVE_OFFSET),
            $sformatf("KT_GLOBAL_ACTIVE(0x%0h)", offset));
    end

    channel_settings = '{CH_CFG, CH_SAMPLE, CH_GATE, CH_HOLDOFF, CH_TIMEOUT, CH_NOMINAL_LO,
                         CH_NOMINAL_HI, CH_BLOCK, CH_FTB_ACTIVE, CH_STATE};
    for (int ch = 0; ch < NUM_CH; ch++) begin
      block = int'(CH_BASE) + ch * int'(CH_STRIDE);
      foreach (channel_settings[index]) begin
        offset = int'(channel_settings[index]);
        check(kt_header_ch_reg(ch, offset) == block + offset,
              $sformatf("KT_CH_REG(%0d, 0x%0h)", ch, offset));
        check(kt_header_ch_active(ch, offset) == block + offset + int'(CH_ACTIVE_OFFSET),
              $sformatf("KT_CH_ACTIVE(%0d, 0x%0h)", ch, offset));
      end
      for (int word = 0; word < RESULT_WORDS; word++) begin
        check(kt_header_ch_result_word(ch, word) == block + int'(CH_RESULT) + 4 * word,
              $sformatf("KT_CH_RESULT_WORD(%0d, %0d)", ch, word));
        check(kt_header_ch_stats_word(ch, word) == block + int'(CH_STATS) + 4 * word,
              $sformatf("KT_CH_STATS_WORD(%0d, %0d)", ch, word));
      end
      check(kt_header_st_result(ch) == 1 << (ST_RESULT_LSB + ch),
            $sformatf("KT_ST_RESULT(%0d)", ch));
      check(kt_header_st_no_signal(ch) == 1 << (ST_NO_SIGNAL_LSB + ch),
            $sformatf("KT_ST_NO_SIGNAL(%0d)", ch));
      check(kt_header_st_stats(ch) == 1 << (ST_STATS_LSB + ch),
            $sformatf("KT_ST_STATS(%0d)", ch));
    end

    $display("RESULT kt_regs_header checks=%0d errors=%0d", checks, errors);
    $finish;
  end

endmodule
