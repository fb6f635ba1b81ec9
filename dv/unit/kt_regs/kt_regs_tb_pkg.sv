// Reference model, timebase stand-in, APB driver and generator of the kt_regs unit testbench
package kt_regs_tb_pkg;

  // register map
  localparam int ADDR_ID = 'h000;
  localparam int ADDR_VERSION = 'h004;
  localparam int ADDR_TIME_LO = 'h008;
  localparam int ADDR_TIME_HI = 'h00C;
  localparam int ADDR_COMMIT = 'h010;
  localparam int ADDR_PENDING = 'h014;
  localparam int ADDR_EPOCH = 'h018;
  localparam int ADDR_COMMIT_ERR = 'h01C;
  localparam int ADDR_STATUS = 'h020;
  localparam int ADDR_IRQ_EN = 'h024;
  localparam int ADDR_FIN_ROOM = 'h028;
  localparam int ADDR_GLOBALS = 'h040;
  localparam int ADDR_FTB = 'h040;
  localparam int ADDR_CAL_CTRL = 'h044;
  localparam int ADDR_CAL_INTERVAL = 'h048;
  localparam int ADDR_STREAM_BASE = 'h054;
  localparam int ADDR_STREAM_SIZE = 'h058;
  localparam int ADDR_STREAM_WM = 'h05C;
  localparam int ADDR_RESULT_BASE = 'h060;
  localparam int ADDR_RESULT_SIZE = 'h064;
  localparam int ADDR_DMA_CTRL = 'h06C;
  localparam int GLOBALS_ACTIVE = 'h040;
  localparam int GLOBAL_COUNT = 12;
  localparam int ADDR_STREAM_HEAD = 'h0C0;
  localparam int ADDR_STREAM_TAIL = 'h0C4;
  localparam int ADDR_STREAM_LOST = 'h0C8;
  localparam int ADDR_STREAM_OLD_HEAD = 'h0CC;
  localparam int ADDR_RESULT_HEAD = 'h0D0;
  localparam int ADDR_RESULT_TAIL = 'h0D4;
  localparam int ADDR_RESULT_LOST = 'h0D8;
  localparam int ADDR_RESULT_OLD_HEAD = 'h0DC;
  localparam int ADDR_CAL_STATUS = 'h0E0;
  localparam int CHANNEL_BASE = 'h100;
  localparam int CHANNEL_STRIDE = 'h100;
  localparam int OFFSET_CFG = 'h00;
  localparam int OFFSET_SAMPLE = 'h04;
  localparam int OFFSET_GATE = 'h08;
  localparam int OFFSET_HOLDOFF = 'h0C;
  localparam int OFFSET_TIMEOUT = 'h10;
  localparam int OFFSET_NOMINAL_LO = 'h14;
  localparam int OFFSET_NOMINAL_HI = 'h18;
  localparam int OFFSET_BLOCK = 'h1C;
  localparam int OFFSET_ACTIVE = 'h40;
  localparam int OFFSET_FTB_ACTIVE = 'h60;
  localparam int OFFSET_STATE = 'h64;
  localparam int OFFSET_RESULT = 'h80;
  localparam int OFFSET_STATS = 'hC0;
  localparam int CHANNELS = 4;
  localparam int SETTINGS = 8;
  localparam int WINDOW_WORDS = 16;

  // register contents
  localparam bit [31:0] ID_VALUE = 32'h4B54_4943;
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam bit [31:0] STATUS_BITS = 32'h0F1F_3FF1;
  localparam bit [31:0] IRQ_EN_BITS = 32'h0F1F_3FF1;
  localparam bit [31:0] CAL_CTRL_BITS = 32'h0000_1F01;
  localparam int STATUS_COMMIT_DONE = 0;
  localparam int STATUS_RESULT = 4;
  localparam int STATUS_NO_SIGNAL = 8;
  localparam int STATUS_CAL_DONE = 12;
  localparam int STATUS_CAL_FAIL = 13;
  localparam int STATUS_STREAM_WM = 16;
  localparam int STATUS_RESULT_WM = 17;
  localparam int STATUS_STREAM_OVF = 18;
  localparam int STATUS_RESULT_OVF = 19;
  localparam int STATUS_DMA_ERR = 20;
  localparam int STATUS_STATS = 24;
  localparam bit [3:0] TYPE_GATE = 4'd1;
  localparam bit [3:0] TYPE_STATS = 4'd2;
  localparam int COMMIT_GLOBAL_BIT = 4;

  // commit rules
  localparam int COMMIT_WAIT = 4;
  localparam bit [7:0] MODES_BUILT = 8'b0111_1111;
  localparam bit [7:0] PARTNER_BUILT = 8'b0111_1111;
  localparam bit [2:0] MODE_RATIO_VALUE = 3'd2;
  localparam bit [2:0] MODE_TI_VALUE = 3'd3;
  localparam bit [2:0] MODE_PULSE_VALUE = 3'd4;
  localparam bit [2:0] MODE_TOTAL_VALUE = 3'd5;
  localparam bit [2:0] MODE_RAW_VALUE = 3'd6;
  localparam longint SAMPLE_LOW = 96;
  localparam longint SAMPLE_HIGH = 96_000_000;
  localparam longint GATE_HIGH = 1 << 30;
  localparam longint SPAN_LOW = 960;
  localparam longint SPAN_HIGH = 64'd96_000_000_000;
  localparam longint ARM_SPAN_HIGH = 960_000_000;
  localparam longint TIMEOUT_LOW = 16;
  localparam longint BLOCK_LOW = 4;
  localparam longint BLOCK_HIGH = 65_536;
  localparam longint SLOT = 96;
  localparam int RESERVE_PER_CHANNEL = 2;
  localparam int FIN_DEPTH = 32;

  localparam bit [3:0] CODE_OK = 4'd0;
  localparam bit [3:0] CODE_EMPTY = 4'd1;
  localparam bit [3:0] CODE_OVERLAP = 4'd2;
  localparam bit [3:0] CODE_MODE = 4'd3;
  localparam bit [3:0] CODE_RANGE = 4'd4;
  localparam bit [3:0] CODE_SPAN = 4'd5;
  localparam bit [3:0] CODE_STREAM = 4'd6;
  localparam bit [3:0] CODE_PAIRING = 4'd7;
  localparam bit [3:0] CODE_FTB = 4'd8;
  localparam bit [3:0] CODE_ROOM = 4'd9;

  typedef enum int {
    KIND_UNMAPPED,
    KIND_RO,
    KIND_RW,
    KIND_WO,
    KIND_W1C
  } access_kind_e;

  typedef struct packed {
    bit        enable;
    bit [2:0]  mode;
    bit        fall;
    bit        stream;
    bit        arm_partner;
    bit [1:0]  partner;
    bit [26:0] sample;
    bit [30:0] gate;
    bit [31:0] holdoff;
    bit [31:0] timeout;
    bit [63:0] nominal;
    bit [16:0] block;
    bit [31:0] ftb;
  } settings_t;

  typedef struct packed {
    bit [31:0] ftb;
    bit [31:0] cal_ctrl;
    bit [31:0] cal_interval;
    bit [31:0] cal_timeout;
    bit [31:0] cal_maxbin;
    bit [31:0] stream_base;
    bit [4:0]  stream_size;
    bit [31:0] stream_wm;
    bit [31:0] result_base;
    bit [4:0]  result_size;
    bit [31:0] result_wm;
    bit [1:0]  dma_ctrl;
  } globals_t;

  // what the testbench drives in one cycle
  typedef struct packed {
    bit         rst_n;
    bit         psel;
    bit         penable;
    bit         pwrite;
    bit [11:0]  paddr;
    bit [31:0]  pwdata;
    bit [3:0]   pstrb;
    bit [2:0]   pprot;
    bit [47:0]  coarse;
    bit [3:0]   switch_now;
    bit [3:0]   marker;
    bit [3:0]   no_signal;
    bit [5:0]   fin_free;
    bit [5:0]   fin_unreserved;
    bit         fin_retire;
    bit [3:0]   seq_release;
    bit [3:0]   stats_release;
    bit         result_valid;
    bit [511:0] result;
    bit [3:0]   cal_calibrated;
    bit [3:0]   cal_bank;
    bit [3:0]   cal_failed;
    bit [2:0]   cal_outcome;
    bit [1:0]   cal_channel;
    bit         cal_busy;
    bit         cal_done;
    bit         cal_fail;
    bit [1:0][31:0] ring_head;
    bit [1:0][31:0] ring_lost;
    bit [1:0][31:0] ring_old_head;
    bit [1:0]   ring_wm;
    bit [1:0]   ring_ovf;
    bit         dma_err;
  } cycle_in_t;

  // what the block shows in one cycle, settings aside
  typedef struct packed {
    bit        pready;
    bit [31:0] prdata;
    bit        pslverr;
    bit        irq;
    bit        commit_valid;
    bit [3:0]  commit_mask;
    bit        commit_globals;
    bit [31:0] commit_epoch;
    bit [1:0][31:0] ring_tail;
  } cycle_out_t;

  typedef struct {
    bit         write;
    bit [11:0]  addr;
    bit [31:0]  data;
    bit [3:0]   strb;
    bit [3:0]   no_signal_in_access;
    bit         result_in_access;
    bit [511:0] result;
    bit [6:0]   pulses_in_access;
    int         gap;
  } apb_request_t;

  typedef struct {
    bit         done;
    bit         aborted;
    bit [31:0]  rdata;
    bit         err;
    int         waits;
    longint     cycle;
    bit [47:0]  coarse;
  } apb_response_t;

  function automatic bit [31:0] byte_mask(bit [3:0] strobe);
    bit [31:0] mask;
    for (int index = 0; index < 4; index++) begin
      mask[index*8+:8] = {8{strobe[index]}};
    end
    return mask;
  endfunction

  function automatic int count_ones(bit [3:0] value);
    int count;
    count = 0;
    for (int index = 0; index < 4; index++) begin
      count += value[index];
    end
    return count;
  endfunction

  function automatic int channel_address(int channel, int offset);
    return CHANNEL_BASE + channel * CHANNEL_STRIDE + offset;
  endfunction

  function automatic settings_t default_settings(int channel);
    settings_t settings;
    settings = '0;
    settings.partner = 2'(channel);
    settings.sample = 27'd96_000;
    settings.gate = 31'd1000;
    settings.timeout = 32'd96_000_000;
    settings.nominal = 64'h98_9680_0000;
    settings.block = 17'd100;
    settings.ftb = 32'd96_000_000;
    return settings;
  endfunction

  function automatic globals_t default_globals();
    globals_t globals;
    globals = '0;
    globals.ftb = 32'd96_000_000;
    globals.cal_ctrl = 32'h1400;
    globals.cal_interval = 32'd96_000_000;
    globals.cal_timeout = 32'd960_000_000;
    globals.cal_maxbin = 32'h1000;
    globals.stream_size = 5'd12;
    globals.stream_wm = 32'd2048;
    globals.result_size = 5'd12;
    globals.result_wm = 32'd2048;
    return globals;
  endfunction

  function automatic bit [31:0] settings_word(settings_t settings, int index);
    case (index)
      0: return {22'd0, settings.partner, 1'b0, settings.arm_partner, settings.stream, settings.fall,
                 settings.mode, settings.enable};
      1: return 32'(settings.sample);
      2: return 32'(settings.gate);
      3: return settings.holdoff;
      4: return settings.timeout;
      5: return settings.nominal[31:0];
      6: return settings.nominal[63:32];
      7: return 32'(settings.block);
      default: return '0;
    endcase
  endfunction

  function automatic settings_t settings_update(settings_t settings, int index, bit [31:0] data);
    case (index)
      0: begin
        settings.enable = data[0];
        settings.mode = data[3:1];
        settings.fall = data[4];
        settings.stream = data[5];
        settings.arm_partner = data[6];
        settings.partner = data[9:8];
      end
      1: settings.sample = data[26:0];
      2: settings.gate = data[30:0];
      3: settings.holdoff = data;
      4: settings.timeout = data;
      5: settings.nominal[31:0] = data;
      6: settings.nominal[63:32] = data;
      7: settings.block = data[16:0];
      default: ;
    endcase
    return settings;
  endfunction

  function automatic bit [31:0] globals_word(globals_t globals, int index);
    case (index)
      0: return globals.ftb;
      1: return globals.cal_ctrl;
      2: return globals.cal_interval;
      3: return globals.cal_timeout;
      4: return globals.cal_maxbin;
      5: return globals.stream_base;
      6: return 32'(globals.stream_size);
      7: return globals.stream_wm;
      8: return globals.result_base;
      9: return 32'(globals.result_size);
      10: return globals.result_wm;
      11: return 32'(globals.dma_ctrl);
      default: return '0;
    endcase
  endfunction

  function automatic globals_t globals_update(globals_t globals, int index, bit [31:0] data);
    case (index)
      0: globals.ftb = data;
      1: globals.cal_ctrl = data & CAL_CTRL_BITS;
      2: globals.cal_interval = data;
      3: globals.cal_timeout = data;
      4: globals.cal_maxbin = data;
      5: globals.stream_base = data;
      6: globals.stream_size = data[4:0];
      7: globals.stream_wm = data;
      8: globals.result_base = data;
      9: globals.result_size = data[4:0];
      10: globals.result_wm = data;
      11: globals.dma_ctrl = data[1:0];
      default: ;
    endcase
    return globals;
  endfunction

  function automatic bit is_paired(settings_t settings);
    return settings.mode == MODE_RATIO_VALUE || settings.mode == MODE_TI_VALUE
        || settings.arm_partner;
  endfunction

  function automatic bit ring_bad(bit [31:0] base, bit [4:0] size);
    longint unsigned ring_bytes;
    if (size < 12 || size > 24) return 1'b1;
    ring_bytes = longint'(1) << size;
    return (longint'(base) % ring_bytes) != 0;
  endfunction

  // The register bank as the specification describes it, one call per clock cycle
  class kt_regs_model;
    settings_t shadow[CHANNELS];
    settings_t active[CHANNELS];
    globals_t global_shadow;
    globals_t global_active;
    bit [31:0] status;
    bit [31:0] irq_en;
    bit [31:0] stream_tail;
    bit [31:0] result_tail;
    bit [15:0] time_hi;
    bit irq;
    bit [3:0] commit_channels[$];
    bit [3:0] commit_left[$];
    bit [31:0] epoch;
    bit [3:0] commit_err;
    int reserved;
    bit [3:0] gate_out;
    bit [31:0] window[CHANNELS][WINDOW_WORDS];
    bit [31:0] buffer[CHANNELS][WINDOW_WORDS];
    bit [31:0] stats_window[CHANNELS][WINDOW_WORDS];
    bit [31:0] stats_buffer[CHANNELS][WINDOW_WORDS];
    int waited;
    bit commit_valid;
    bit [3:0] commit_mask;
    bit commit_globals;
    bit [31:0] commit_epoch;
    int verdicts[16];
    int moved_named;
    int moved_refused;
    int completions;
    int ring_changes;
    string trouble[$];

    function new();
      reset();
    endfunction

    function void reset();
      for (int ch = 0; ch < CHANNELS; ch++) begin
        shadow[ch] = default_settings(ch);
        active[ch] = default_settings(ch);
        for (int word = 0; word < WINDOW_WORDS; word++) begin
          window[ch][word] = '0;
          buffer[ch][word] = '0;
          stats_window[ch][word] = '0;
          stats_buffer[ch][word] = '0;
        end
      end
      global_shadow = default_globals();
      global_active = default_globals();
      status = '0;
      irq_en = '0;
      stream_tail = '0;
      result_tail = '0;
      time_hi = '0;
      irq = 1'b0;
      commit_channels.delete();
      commit_left.delete();
      epoch = '0;
      commit_err = CODE_OK;
      reserved = 0;
      gate_out = '0;
      waited = 0;
      commit_valid = 1'b0;
      commit_mask = '0;
      commit_globals = 1'b0;
      commit_epoch = '0;
    endfunction

    function bit [3:0] pending();
      bit [3:0] channels;
      channels = '0;
      foreach (commit_channels[index]) channels |= commit_channels[index];
      return channels;
    endfunction

    function bit [3:0] waiting();
      bit [3:0] channels;
      channels = '0;
      foreach (commit_left[index]) channels |= commit_left[index];
      return channels;
    endfunction

    // shadow settings as the block presents them, with the active global F
    function settings_t shadow_view(int ch);
      settings_t view;
      view = shadow[ch];
      view.ftb = global_active.ftb;
      return view;
    endfunction

    // access class and read value of a word address
    function access_kind_e decode(int address, cycle_in_t in, output bit [31:0] value);
      int ch;
      int offset;
      bit [3:0] channels;
      value = '0;
      if (address >= CHANNEL_BASE && address < CHANNEL_BASE + CHANNELS * CHANNEL_STRIDE) begin
        ch = (address - CHANNEL_BASE) / CHANNEL_STRIDE;
        offset = address % CHANNEL_STRIDE;
        if (offset < SETTINGS * 4) begin
          value = settings_word(shadow[ch], offset / 4);
          return KIND_RW;
        end
        if (offset >= OFFSET_ACTIVE && offset < OFFSET_ACTIVE + SETTINGS * 4) begin
          value = settings_word(active[ch], (offset - OFFSET_ACTIVE) / 4);
          return KIND_RO;
        end
        if (offset == OFFSET_FTB_ACTIVE) begin
          value = active[ch].ftb;
          return KIND_RO;
        end
        if (offset == OFFSET_STATE) begin
          channels = pending();
          value = {30'd0, channels[ch], active[ch].enable};
          return KIND_RO;
        end
        if (offset >= OFFSET_RESULT && offset < OFFSET_RESULT + WINDOW_WORDS * 4) begin
          value = (offset == OFFSET_RESULT) ? window[ch][0] : buffer[ch][(offset - OFFSET_RESULT) / 4];
          return KIND_RO;
        end
        if (offset >= OFFSET_STATS && offset < OFFSET_STATS + WINDOW_WORDS * 4) begin
          value = (offset == OFFSET_STATS) ? stats_window[ch][0]
                                           : stats_buffer[ch][(offset - OFFSET_STATS) / 4];
          return KIND_RO;
        end
        return KIND_UNMAPPED;
      end
      if (address >= ADDR_GLOBALS && address < ADDR_GLOBALS + GLOBAL_COUNT * 4) begin
        value = globals_word(global_shadow, (address - ADDR_GLOBALS) / 4);
        return KIND_RW;
      end
      if (address >= ADDR_GLOBALS + GLOBALS_ACTIVE
          && address < ADDR_GLOBALS + GLOBALS_ACTIVE + GLOBAL_COUNT * 4) begin
        value = globals_word(global_active, (address - ADDR_GLOBALS - GLOBALS_ACTIVE) / 4);
        return KIND_RO;
      end
      case (address)
        ADDR_ID: value = ID_VALUE;
        ADDR_VERSION: value = VERSION_VALUE;
        ADDR_TIME_LO: value = in.coarse[31:0];
        ADDR_TIME_HI: value = 32'(time_hi);
        ADDR_COMMIT: return KIND_WO;
        ADDR_PENDING: value = 32'(pending());
        ADDR_EPOCH: value = epoch;
        ADDR_COMMIT_ERR: value = 32'(commit_err);
        ADDR_STATUS: begin
          value = status;
          return KIND_W1C;
        end
        ADDR_IRQ_EN: begin
          value = irq_en;
          return KIND_RW;
        end
        ADDR_FIN_ROOM: value = {19'd0, 5'(reserved), 2'd0, in.fin_free};
        ADDR_STREAM_TAIL: begin
          value = stream_tail;
          return KIND_RW;
        end
        ADDR_RESULT_TAIL: begin
          value = result_tail;
          return KIND_RW;
        end
        ADDR_STREAM_HEAD: value = in.ring_head[0];
        ADDR_STREAM_LOST: value = in.ring_lost[0];
        ADDR_STREAM_OLD_HEAD: value = in.ring_old_head[0];
        ADDR_RESULT_HEAD: value = in.ring_head[1];
        ADDR_RESULT_LOST: value = in.ring_lost[1];
        ADDR_RESULT_OLD_HEAD: value = in.ring_old_head[1];
        // bits 3:0 calibrated, 7:4 bank, 11:8 failed, 14:12 outcome, 17:16 channel, 20 busy
        ADDR_CAL_STATUS: begin
          value = {11'd0, in.cal_busy, 2'd0, in.cal_channel, 1'd0, in.cal_outcome, in.cal_failed,
                   in.cal_bank, in.cal_calibrated};
        end
        default: return KIND_UNMAPPED;
      endcase
      return KIND_RO;
    endfunction

    // A channel moves when both copies enable it on a partner's schedule and name different
    // partners.
    function bit moves(int ch);
      return active[ch].enable && active[ch].arm_partner && shadow[ch].enable
          && shadow[ch].arm_partner && active[ch].partner != shadow[ch].partner;
    endfunction

    // channels linked to ch by pairings, directly or through others, in either copy
    function bit [3:0] linked_to(int ch);
      bit [3:0] linked;
      linked = 4'(1 << ch);
      repeat (CHANNELS) begin
        for (int other = 0; other < CHANNELS; other++) begin
          if (is_paired(active[other]) && (linked[other] || linked[active[other].partner])) begin
            linked[other] = 1'b1;
            linked[active[other].partner] = 1'b1;
          end
          if (is_paired(shadow[other]) && (linked[other] || linked[shadow[other].partner])) begin
            linked[other] = 1'b1;
            linked[shadow[other].partner] = 1'b1;
          end
        end
      end
      return linked;
    endfunction

    // S_m: the smallest own S among the linked channels, active and shadow. With no such
    // schedule there is no limit.
    function longint moved_sample(int ch);
      longint smallest;
      bit [3:0] linked;
      smallest = longint'(1) << 40;
      linked = linked_to(ch);
      for (int other = 0; other < CHANNELS; other++) begin
        if (linked[other] && active[other].enable && !active[other].arm_partner
            && longint'(active[other].sample) < smallest) begin
          smallest = longint'(active[other].sample);
        end
        if (linked[other] && shadow[other].enable && !shadow[other].arm_partner
            && longint'(shadow[other].sample) < smallest) begin
          smallest = longint'(shadow[other].sample);
        end
      end
      return smallest;
    endfunction

    // the commit rules in their order
    function bit [3:0] evaluate(bit [3:0] mask, bit globals, bit [5:0] fin_unreserved);
      longint unsigned sample;
      longint unsigned gate;
      longint followed[CHANNELS];
      settings_t settings;
      if (mask == 0 && !globals) return CODE_EMPTY;
      if ((mask & pending()) != 0) return CODE_OVERLAP;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (mask[ch] && shadow[ch].enable
            && (!MODES_BUILT[shadow[ch].mode]
                || (shadow[ch].arm_partner && !PARTNER_BUILT[shadow[ch].mode]))) begin
          return CODE_MODE;
        end
      end
      for (int ch = 0; ch < CHANNELS; ch++) begin
        settings = shadow[ch];
        sample = 64'(settings.sample);
        gate = 64'(settings.gate);
        if (mask[ch] && settings.enable
            && (sample < SAMPLE_LOW || sample > SAMPLE_HIGH || gate < 1 || gate > GATE_HIGH
                || sample * gate < SPAN_LOW || sample * gate > SPAN_HIGH
                || 64'(settings.timeout) < TIMEOUT_LOW || settings.nominal == 0
                || 64'(settings.block) < BLOCK_LOW || 64'(settings.block) > BLOCK_HIGH)) begin
          return CODE_RANGE;
        end
      end
      if (globals && (global_shadow.ftb == 0
                      || ring_bad(global_shadow.stream_base, global_shadow.stream_size)
                      || ring_bad(global_shadow.result_base, global_shadow.result_size))) begin
        return CODE_RANGE;
      end
      // S of the schedule each channel follows
      for (int ch = 0; ch < CHANNELS; ch++) begin
        settings = shadow[ch];
        followed[ch] = settings.arm_partner ? longint'(shadow[settings.partner].sample)
                                            : longint'(settings.sample);
      end
      for (int ch = 0; ch < CHANNELS; ch++) begin
        settings = shadow[ch];
        if (mask[ch] && settings.enable
            && (longint'(settings.sample) + longint'(settings.timeout) + longint'(settings.holdoff)
                > ARM_SPAN_HIGH
                || (settings.mode == MODE_TI_VALUE
                    && longint'(settings.holdoff) > followed[ch] + longint'(settings.timeout)))) begin
          return CODE_SPAN;
        end
      end
      for (int ch = 0; ch < CHANNELS; ch++) begin
        longint records;
        bit interval_b;
        settings = shadow[ch];
        records = 1;
        if (settings.mode == MODE_PULSE_VALUE) records = 3;
        if (settings.mode == MODE_TOTAL_VALUE && settings.arm_partner) records = 2;
        interval_b = 0;
        for (int primary = 0; primary < CHANNELS; primary++) begin
          if (shadow[primary].enable && shadow[primary].mode == MODE_TI_VALUE
              && shadow[primary].partner == 2'(ch)) begin
            interval_b = 1;
          end
        end
        if (mask[ch] && settings.enable && (settings.stream || settings.mode == MODE_RAW_VALUE)
            && (followed[ch] < records * SLOT || interval_b)) begin
          return CODE_STREAM;
        end
      end
      // a named channel that moves, streaming pulse width by its active settings
      for (int ch = 0; ch < CHANNELS; ch++) begin
        settings = active[ch];
        if (!mask[ch] || !moves(ch)) continue;
        moved_named++;
        if (settings.mode == MODE_PULSE_VALUE && settings.stream && moved_sample(ch) < 3 * SLOT) begin
          moved_refused++;
          return CODE_STREAM;
        end
      end
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (is_paired(active[ch]) && mask[ch] != mask[active[ch].partner]) return CODE_PAIRING;
        if (is_paired(shadow[ch]) && mask[ch] != mask[shadow[ch].partner]) return CODE_PAIRING;
        if (mask[ch] && shadow[ch].enable && shadow[ch].arm_partner
            && !(shadow[shadow[ch].partner].enable && !shadow[shadow[ch].partner].arm_partner)) begin
          return CODE_PAIRING;
        end
        // a partner that triggers its own arms, and gates counted on partner ticks under 10 us
        if (mask[ch] && shadow[ch].enable
            && (shadow[ch].mode == MODE_TI_VALUE || shadow[ch].mode == MODE_RATIO_VALUE)
            && shadow[shadow[ch].partner].enable
            && (shadow[shadow[ch].partner].mode == MODE_PULSE_VALUE
                || (shadow[shadow[ch].partner].mode == MODE_TOTAL_VALUE
                    && shadow[shadow[ch].partner].arm_partner))) begin
          return CODE_PAIRING;
        end
        if (mask[ch] && shadow[ch].enable && shadow[ch].mode == MODE_TOTAL_VALUE
            && shadow[ch].arm_partner && longint'(shadow[shadow[ch].partner].sample) < SPAN_LOW) begin
          return CODE_PAIRING;
        end
        // a time interval or ratio channel that names itself, or whose enabled B is not armed
        // on its ticks
        if (mask[ch] && shadow[ch].enable
            && (shadow[ch].mode == MODE_TI_VALUE || shadow[ch].mode == MODE_RATIO_VALUE)
            && (int'(shadow[ch].partner) == ch
                || (shadow[shadow[ch].partner].enable
                    && !(shadow[shadow[ch].partner].arm_partner
                         && int'(shadow[shadow[ch].partner].partner) == ch)))) begin
          return CODE_PAIRING;
        end
        // a ratio channel whose B is disabled
        if (mask[ch] && shadow[ch].enable && shadow[ch].mode == MODE_RATIO_VALUE
            && !shadow[shadow[ch].partner].enable) begin
          return CODE_PAIRING;
        end
      end
      if (globals && global_shadow.ftb != global_active.ftb) begin
        for (int ch = 0; ch < CHANNELS; ch++) begin
          if (active[ch].enable && !mask[ch]) return CODE_FTB;
        end
      end
      if (int'(fin_unreserved) + reserved + RESERVE_PER_CHANNEL * count_ones(mask) > FIN_DEPTH)
        return CODE_ROOM;
      if (reserved + RESERVE_PER_CHANNEL * count_ones(mask) > RESERVE_PER_CHANNEL * CHANNELS)
        return CODE_ROOM;
      if ((mask & gate_out) != 0) return CODE_ROOM;
      return CODE_OK;
    endfunction

    // one clock cycle: the outputs of the cycle, then the state at its end
    function void step(cycle_in_t in, output cycle_out_t out);
      int address;
      bit access;
      bit commit_access;
      bit complete;
      access_kind_e kind;
      bit [31:0] value;
      bit [31:0] merged;
      bit [3:0] verdict;
      bit accept;
      int ch;
      int offset;
      settings_t next_shadow[CHANNELS];
      settings_t next_active[CHANNELS];
      globals_t next_global_shadow;
      globals_t next_global_active;
      bit [31:0] next_status;
      bit [31:0] next_irq_en;
      bit [31:0] status_clear;
      bit [31:0] status_set;
      bit [31:0] next_window[CHANNELS][WINDOW_WORDS];
      bit [31:0] next_buffer[CHANNELS][WINDOW_WORDS];
      bit [31:0] next_stats_window[CHANNELS][WINDOW_WORDS];
      bit [31:0] next_stats_buffer[CHANNELS][WINDOW_WORDS];
      bit [3:0] left;
      int result_channel;
      int next_reserved;
      bit [3:0] pending_now;

      if (!in.rst_n) begin
        reset();
      end

      out = '0;
      out.irq = irq;
      out.commit_valid = commit_valid;
      out.commit_mask = commit_mask;
      out.commit_globals = commit_globals;
      out.commit_epoch = commit_epoch;
      out.ring_tail[0] = stream_tail;
      out.ring_tail[1] = result_tail;
      if (!in.rst_n) return;

      pending_now = pending();
      address = int'({in.paddr[11:2], 2'b00});
      access = in.psel && in.penable;
      commit_access = access && in.pwrite && address == ADDR_COMMIT;
      complete = access && (!commit_access || waited == COMMIT_WAIT);
      out.pready = complete;

      next_shadow = shadow;
      next_active = active;
      next_global_shadow = global_shadow;
      next_global_active = global_active;
      next_irq_en = irq_en;
      next_window = window;
      next_buffer = buffer;
      next_stats_window = stats_window;
      next_stats_buffer = stats_buffer;
      status_clear = '0;
      status_set = '0;
      accept = 1'b0;
      verdict = CODE_OK;

      // the access that completes in this cycle
      if (complete) begin
        kind = decode(address, in, value);
        if (commit_access) begin
          verdict = evaluate(in.pwdata[3:0], in.pwdata[COMMIT_GLOBAL_BIT], in.fin_unreserved);
          verdicts[verdict]++;
          accept = verdict == CODE_OK;
          out.pslverr = !accept;
        end else if (in.pwrite) begin
          merged = (value & ~byte_mask(in.pstrb)) | (in.pwdata & byte_mask(in.pstrb));
          if (kind == KIND_W1C) begin
            status_clear = in.pwdata & byte_mask(in.pstrb);
          end else if (kind != KIND_RW) begin
            out.pslverr = 1'b1;
          end else if (address >= CHANNEL_BASE) begin
            ch = (address - CHANNEL_BASE) / CHANNEL_STRIDE;
            offset = address % CHANNEL_STRIDE;
            if (pending_now[ch]) begin
              out.pslverr = 1'b1;
            end else begin
              next_shadow[ch] = settings_update(shadow[ch], offset / 4, merged);
            end
          end else if (address >= ADDR_GLOBALS && address < ADDR_GLOBALS + GLOBAL_COUNT * 4) begin
            next_global_shadow = globals_update(global_shadow, (address - ADDR_GLOBALS) / 4, merged);
          end else if (address == ADDR_IRQ_EN) begin
            next_irq_en = merged & IRQ_EN_BITS;
          end else if (address == ADDR_STREAM_TAIL) begin
            stream_tail = merged;
          end else if (address == ADDR_RESULT_TAIL) begin
            result_tail = merged;
          end
        end else begin
          if (kind == KIND_UNMAPPED || kind == KIND_WO) begin
            out.pslverr = 1'b1;
          end else begin
            out.prdata = value;
            if (address == ADDR_TIME_LO) begin
              time_hi = in.coarse[47:32];
            end
            if (address >= CHANNEL_BASE && address % CHANNEL_STRIDE == OFFSET_RESULT) begin
              ch = (address - CHANNEL_BASE) / CHANNEL_STRIDE;
              next_buffer[ch] = window[ch];
            end
            if (address >= CHANNEL_BASE && address % CHANNEL_STRIDE == OFFSET_STATS) begin
              ch = (address - CHANNEL_BASE) / CHANNEL_STRIDE;
              next_stats_buffer[ch] = stats_window[ch];
            end
          end
        end
      end
      waited = (commit_access && !complete) ? waited + 1 : 0;

      // accepted commit
      if (accept) begin
        epoch++;
        if (in.pwdata[3:0] != 0) begin
          commit_channels.push_back(in.pwdata[3:0]);
          commit_left.push_back(in.pwdata[3:0]);
        end else begin
          status_set[STATUS_COMMIT_DONE] = 1'b1;
          completions++;
        end
        if (in.pwdata[COMMIT_GLOBAL_BIT]) begin
          next_global_active = global_shadow;
          // a ring change starts software's tail of that ring at zero
          if (global_shadow.stream_base != global_active.stream_base
              || global_shadow.stream_size != global_active.stream_size
              || global_shadow.dma_ctrl[0] != global_active.dma_ctrl[0]) begin
            stream_tail = '0;
            ring_changes++;
          end
          if (global_shadow.result_base != global_active.result_base
              || global_shadow.result_size != global_active.result_size
              || global_shadow.dma_ctrl[1] != global_active.dma_ctrl[1]) begin
            result_tail = '0;
            ring_changes++;
          end
        end
      end else if (complete && commit_access) begin
        commit_err = verdict;
      end
      commit_valid = accept;
      if (accept) begin
        commit_mask = in.pwdata[3:0];
        commit_globals = in.pwdata[COMMIT_GLOBAL_BIT];
        commit_epoch = epoch;
      end

      // switches and markers
      for (int index = 0; index < CHANNELS; index++) begin
        if (in.switch_now[index]) begin
          if (!pending_now[index]) begin
            trouble.push_back($sformatf("switch of channel %0d without a pending commit", index));
          end
          next_active[index] = shadow_view(index);
        end
      end
      if ((in.marker & ~waiting()) != 0) begin
        trouble.push_back($sformatf("marker 0x%0h for channels not waiting", in.marker));
      end
      for (int index = commit_left.size() - 1; index >= 0; index--) begin
        left = commit_left[index] & ~in.marker;
        if (left == 0 && commit_left[index] != 0) begin
          commit_channels.delete(index);
          commit_left.delete(index);
          status_set[STATUS_COMMIT_DONE] = 1'b1;
          completions++;
        end else begin
          commit_left[index] = left;
        end
      end

      // reservations, the gate reservation of a retiring job by its result's channel
      next_reserved = reserved + (accept ? RESERVE_PER_CHANNEL * count_ones(in.pwdata[3:0]) : 0)
                    - int'(in.fin_retire) - count_ones(in.seq_release) - count_ones(in.stats_release);
      if (next_reserved < 0) begin
        trouble.push_back("reservations released that were never made");
        next_reserved = 0;
      end
      reserved = next_reserved;
      for (int gate_ch = 0; gate_ch < CHANNELS; gate_ch++) begin
        if (in.seq_release[gate_ch] || (in.fin_retire && int'(in.result[5:4]) == gate_ch)) begin
          if (!gate_out[gate_ch]) trouble.push_back("gate reservation returned twice");
          gate_out[gate_ch] = 1'b0;
        end
        if (accept && in.pwdata[gate_ch]) gate_out[gate_ch] = 1'b1;
      end

      // results and status
      // a gate result goes to the result window, a statistics result to the statistics window
      if (in.result_valid) begin
        result_channel = int'(in.result[5:4]);
        if (in.result[3:0] == TYPE_GATE) begin
          for (int word = 0; word < WINDOW_WORDS; word++) begin
            next_window[result_channel][word] = in.result[word*32+:32];
          end
          status_set[STATUS_RESULT+result_channel] = 1'b1;
        end else if (in.result[3:0] == TYPE_STATS) begin
          for (int word = 0; word < WINDOW_WORDS; word++) begin
            next_stats_window[result_channel][word] = in.result[word*32+:32];
          end
          status_set[STATUS_STATS+result_channel] = 1'b1;
        end
      end
      status_set[STATUS_NO_SIGNAL+:4] = in.no_signal;
      status_set[STATUS_CAL_DONE] = in.cal_done;
      status_set[STATUS_CAL_FAIL] = in.cal_fail;
      status_set[STATUS_STREAM_WM] = in.ring_wm[0];
      status_set[STATUS_RESULT_WM] = in.ring_wm[1];
      status_set[STATUS_STREAM_OVF] = in.ring_ovf[0];
      status_set[STATUS_RESULT_OVF] = in.ring_ovf[1];
      status_set[STATUS_DMA_ERR] = in.dma_err;
      next_status = ((status & ~status_clear) | status_set) & STATUS_BITS;

      irq = (status & irq_en) != 0;
      shadow = next_shadow;
      active = next_active;
      global_shadow = next_global_shadow;
      global_active = next_global_active;
      status = next_status;
      irq_en = next_irq_en;
      window = next_window;
      buffer = next_buffer;
      stats_window = next_stats_window;
      stats_buffer = next_stats_buffer;
    endfunction
  endclass

  // Stands in for kt_timebase, kt_stamp, kt_seq and kt_fin around the register bank
  class kt_regs_env;
    longint switch_at[CHANNELS];
    longint marker_at[CHANNELS];
    longint release_at[CHANNELS];
    bit hold_marker[CHANNELS];
    int switch_delay_max = 6;
    int marker_delay_max = 10;
    int no_signal_per_mille = 0;
    int result_per_mille = 0;
    int fin_change_per_mille = 0;
    int pulse_per_mille = 0;
    int live_change_per_mille = 0;
    int stats_percent = 20;
    bit [6:0] pulse_once;
    bit [3:0] cal_calibrated;
    bit [3:0] cal_bank;
    bit [3:0] cal_failed;
    bit [2:0] cal_outcome;
    bit [1:0] cal_channel;
    bit cal_busy;
    bit [1:0][31:0] ring_head;
    bit [1:0][31:0] ring_lost;
    bit [1:0][31:0] ring_old_head;
    bit [5:0] fin_unreserved = 6'd0;
    longint unreserved_at = -1;
    bit [5:0] unreserved_to;
    int job_percent = 50;
    bit hold_retire;
    longint held_retire[$];
    int held_channel[$];
    bit [47:0] coarse;

    function new();
      clear();
    endfunction

    function void clear();
      for (int ch = 0; ch < CHANNELS; ch++) begin
        switch_at[ch] = -1;
        marker_at[ch] = -1;
        release_at[ch] = -1;
      end
      held_retire.delete();
      held_channel.delete();
    endfunction

    // let the held reserved job of a channel retire, or every one with ch < 0
    function void let_retire(int ch, longint cycle);
      foreach (held_channel[index]) begin
        if ((ch < 0 || held_channel[index] == ch) && held_retire[index] < 0) held_retire[index] = cycle;
      end
    endfunction

    function longint pick(longint low, longint high);
      longint span;
      span = high - low;
      return low + 64'($urandom_range(32'(span), 0));
    endfunction

    // a commit left the block in this cycle
    function void commit_seen(longint cycle, bit [3:0] mask);
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (mask[ch]) begin
          switch_at[ch] = cycle + 1 + pick(0, 64'(switch_delay_max));
          if (hold_marker[ch]) begin
            marker_at[ch] = -1;
            release_at[ch] = -1;
          end else begin
            marker_at[ch] = switch_at[ch] + 1 + pick(0, 64'(marker_delay_max));
            release_at[ch] = pick(switch_at[ch], marker_at[ch]);
          end
        end
      end
    endfunction

    // let a held channel have its marker, no sooner than the given cycle
    function void let_marker(int ch, longint cycle);
      hold_marker[ch] = 1'b0;
      if (switch_at[ch] >= 0 && marker_at[ch] < 0) begin
        marker_at[ch] = (cycle > switch_at[ch]) ? cycle : switch_at[ch] + 1;
        release_at[ch] = marker_at[ch];
      end
    endfunction

    function void random_result(bit [1:0] ch, output bit [511:0] result);
      for (int word = 0; word < WINDOW_WORDS; word++) begin
        result[word*32+:32] = $urandom();
      end
      result[5:4] = ch;
      result[3:0] = ($urandom_range(99, 0) < stats_percent) ? TYPE_STATS : TYPE_GATE;
    endfunction

    function void drive(longint cycle, inout cycle_in_t in);
      int retiring;
      coarse++;
      in.coarse = coarse;
      if (!in.rst_n) begin
        clear();
        in.fin_free = 6'(FIN_DEPTH);
        return;
      end
      for (int ch = 0; ch < CHANNELS; ch++) begin
        in.switch_now[ch] = switch_at[ch] == cycle;
        if (marker_at[ch] == cycle) begin
          in.marker[ch] = 1'b1;
          in.stats_release[ch] = 1'b1;
          switch_at[ch] = -1;
          marker_at[ch] = -1;
        end
        // the gate reservation comes back at once, or rides on a job that kt_fin holds
        if (release_at[ch] == cycle) begin
          if ($urandom_range(99, 0) < job_percent) begin
            held_retire.push_back(hold_retire ? -1 : cycle + 1 + pick(0, 60));
            held_channel.push_back(ch);
          end else begin
            in.seq_release[ch] = 1'b1;
          end
          release_at[ch] = -1;
        end
        if ($urandom_range(999, 0) < no_signal_per_mille) in.no_signal[ch] = 1'b1;
      end
      retiring = -1;
      foreach (held_retire[index]) begin
        if (retiring < 0 && held_retire[index] >= 0 && held_retire[index] <= cycle) retiring = index;
      end
      if (retiring >= 0) begin
        in.fin_retire = 1'b1;
        in.result_valid = 1'b1;
        random_result(2'(held_channel[retiring]), in.result);
        held_retire.delete(retiring);
        held_channel.delete(retiring);
      end else if ($urandom_range(999, 0) < result_per_mille) begin
        in.result_valid = 1'b1;
        random_result(2'($urandom_range(3, 0)), in.result);
      end
      if ($urandom_range(999, 0) < live_change_per_mille) begin
        {cal_calibrated, cal_bank, cal_failed} = 12'($urandom());
        cal_outcome = 3'($urandom_range(7, 0));
        cal_channel = 2'($urandom_range(3, 0));
        cal_busy = 1'($urandom_range(1, 0));
        for (int ring = 0; ring < 2; ring++) begin
          ring_head[ring] = $urandom();
          ring_lost[ring] = $urandom();
          ring_old_head[ring] = $urandom();
        end
      end
      in.cal_calibrated = cal_calibrated;
      in.cal_bank = cal_bank;
      in.cal_failed = cal_failed;
      in.cal_outcome = cal_outcome;
      in.cal_channel = cal_channel;
      in.cal_busy = cal_busy;
      in.ring_head = ring_head;
      in.ring_lost = ring_lost;
      in.ring_old_head = ring_old_head;
      {in.cal_done, in.cal_fail, in.ring_wm, in.ring_ovf, in.dma_err} = pulse_once;
      pulse_once = '0;
      if ($urandom_range(999, 0) < pulse_per_mille) begin
        {in.cal_done, in.cal_fail, in.ring_wm, in.ring_ovf, in.dma_err} = 7'(1 << $urandom_range(6, 0));
      end
      // Unreserved jobs stay within the 24 entries that the budget gives them.
      if ($urandom_range(999, 0) < fin_change_per_mille) begin
        fin_unreserved = 6'($urandom_range(24, 0));
      end
      if (cycle == unreserved_at) fin_unreserved = unreserved_to;
      in.fin_unreserved = fin_unreserved;
      in.fin_free = 6'(FIN_DEPTH - int'(fin_unreserved) - held_channel.size());
    endfunction
  endclass

  // APB4 host, one access at a time
  class kt_regs_driver;
    typedef enum int {
      IDLE,
      SETUP,
      ACCESS
    } phase_e;

    apb_request_t queue[$];
    int queue_id[$];
    apb_response_t responses[int];
    int next_id;
    phase_e phase = IDLE;
    apb_request_t current;
    int current_id;
    int gap_left = -1;
    int waits;
    bit hold_through_reset = 1'b1;

    function int submit(apb_request_t request);
      queue.push_back(request);
      queue_id.push_back(next_id);
      next_id++;
      return next_id - 1;
    endfunction

    function bit busy();
      return phase != IDLE || queue.size() != 0;
    endfunction

    function void drive(inout cycle_in_t in);
      if (!in.rst_n && phase != IDLE && !hold_through_reset) begin
        responses[current_id].done = 1'b1;
        responses[current_id].aborted = 1'b1;
        phase = IDLE;
      end
      case (phase)
        IDLE: begin
          if (queue.size() != 0) begin
            if (gap_left < 0) gap_left = (queue[0].gap < 0) ? $urandom_range(2, 0) : queue[0].gap;
            if (gap_left == 0) begin
              current = queue.pop_front();
              current_id = queue_id.pop_front();
              gap_left = -1;
              waits = 0;
              phase = SETUP;
            end else begin
              gap_left--;
            end
          end
        end
        SETUP: phase = ACCESS;
        ACCESS: waits++;
        default: ;
      endcase
      if (phase != IDLE) begin
        in.psel = 1'b1;
        in.penable = phase == ACCESS;
        in.pwrite = current.write;
        in.paddr = current.addr;
        in.pwdata = current.write ? current.data : $urandom();
        in.pstrb = current.write ? current.strb : 4'h0;
        in.pprot = 3'($urandom_range(7, 0));
        if (phase == ACCESS && waits == 0) begin
          in.no_signal |= current.no_signal_in_access;
          {in.cal_done, in.cal_fail, in.ring_wm, in.ring_ovf, in.dma_err} |= current.pulses_in_access;
          if (current.result_in_access) begin
            in.result_valid = 1'b1;
            in.result = current.result;
          end
        end
      end
    endfunction

    // the block's answer in this cycle
    function void sample(longint cycle, cycle_in_t in, bit pready, bit [31:0] prdata, bit pslverr);
      apb_response_t response;
      if (phase == ACCESS && in.rst_n && pready) begin
        response.done = 1'b1;
        response.aborted = 1'b0;
        response.rdata = prdata;
        response.err = pslverr;
        response.waits = waits;
        response.cycle = cycle;
        response.coarse = in.coarse;
        responses[current_id] = response;
        phase = IDLE;
      end
    endfunction
  endclass

  // Random traffic that keeps enough valid commits to move the pending table
  class kt_regs_generator;
    kt_regs_model model;

    function new(kt_regs_model model);
      this.model = model;
    endfunction

    function bit [3:0] pairing_closure(bit [3:0] mask);
      bit [3:0] closed;
      closed = mask;
      repeat (CHANNELS) begin
        for (int ch = 0; ch < CHANNELS; ch++) begin
          if (is_paired(model.active[ch]) && (closed[ch] || closed[model.active[ch].partner])) begin
            closed[ch] = 1'b1;
            closed[model.active[ch].partner] = 1'b1;
          end
          if (is_paired(model.shadow[ch]) && (closed[ch] || closed[model.shadow[ch].partner])) begin
            closed[ch] = 1'b1;
            closed[model.shadow[ch].partner] = 1'b1;
          end
        end
      end
      return closed;
    endfunction

    // A fifth of the CFG writes keep a channel's active mode and stream bit on a partner's
    // schedule under another partner, which moves the channel if it follows one now.
    function bit [31:0] setting_value(int index, int ch);
      int pick;
      settings_t moved;
      pick = $urandom_range(99, 0);
      case (index)
        0: begin
          if (pick < 20) begin
            moved = model.active[ch];
            moved.enable = 1'b1;
            moved.arm_partner = 1'b1;
            moved.partner = 2'(moved.partner + $urandom_range(3, 1));
            return settings_word(moved, 0);
          end
          return {22'd0, 2'($urandom_range(3, 0)), 1'b0, 1'($urandom_range(4, 0) == 0),
                  1'($urandom_range(1, 0)), 1'($urandom_range(1, 0)),
                  3'(($urandom_range(3, 0) == 0) ? $urandom_range(7, 0) : 0),
                  1'($urandom_range(2, 0) != 0)};
        end
        1: begin
          if (pick < 70) return $urandom_range(20_000, 96);
          return (pick < 90) ? $urandom_range(1000, 96) : $urandom_range(200, 0);
        end
        2: return (pick < 90) ? $urandom_range(200, 10) : $urandom_range(12, 0);
        3: return (pick < 90) ? $urandom_range(1000, 0) : 32'd960_000_000 - $urandom_range(100_000, 0);
        4: return (pick < 90) ? $urandom_range(100_000, 16) : $urandom_range(20, 0);
        5, 6: return (pick < 95) ? $urandom() : 32'd0;
        7: return (pick < 90) ? $urandom_range(1000, 4) : $urandom_range(5, 0);
        default: return $urandom();
      endcase
    endfunction

    function bit [31:0] global_value(int index);
      int pick;
      pick = $urandom_range(99, 0);
      case (index)
        0: return (pick < 70) ? model.global_shadow.ftb : (pick < 97) ? 32'd96_000_000 + $urandom_range(3, 0) : 32'd0;
        5, 8: return (pick < 80) ? ($urandom() & 32'hFF00_0000) : $urandom();
        6, 9: return (pick < 90) ? $urandom_range(24, 12) : $urandom_range(31, 0);
        default: return $urandom();
      endcase
    endfunction

    function apb_request_t next();
      apb_request_t request;
      int pick;
      int ch;
      int index;
      bit [3:0] mask;
      request.write = 1'b1;
      request.strb = ($urandom_range(9, 0) == 0) ? 4'($urandom_range(15, 0)) : 4'hF;
      request.no_signal_in_access = '0;
      request.result_in_access = 1'b0;
      request.result = '0;
      request.pulses_in_access = '0;
      request.gap = -1;
      request.data = '0;
      pick = $urandom_range(99, 0);
      ch = $urandom_range(CHANNELS - 1, 0);
      if (pick < 30) begin
        index = $urandom_range(SETTINGS - 1, 0);
        request.addr = 12'(channel_address(ch, index * 4));
        request.data = setting_value(index, ch);
      end else if (pick < 36) begin
        index = $urandom_range(GLOBAL_COUNT - 1, 0);
        request.addr = 12'(ADDR_GLOBALS + index * 4);
        request.data = global_value(index);
        request.strb = 4'hF;
      end else if (pick < 56) begin
        mask = 4'($urandom_range(15, 0));
        if ($urandom_range(2, 0) != 0) mask = pairing_closure(mask);
        request.addr = 12'(ADDR_COMMIT);
        request.data = {27'd0, 1'($urandom_range(4, 0) == 0), mask};
        if ($urandom_range(19, 0) == 0) request.data |= $urandom() & 32'hFFFF_FFE0;
      end else if (pick < 62) begin
        request.addr = 12'(ADDR_STATUS);
        request.data = $urandom();
      end else if (pick < 65) begin
        request.addr = 12'(ADDR_IRQ_EN);
        request.data = $urandom();
      end else if (pick < 67) begin
        request.addr = 12'(($urandom_range(1, 0) == 0) ? ADDR_STREAM_TAIL : ADDR_RESULT_TAIL);
        request.data = $urandom();
      end else if (pick < 70) begin
        request.addr = 12'($urandom_range(4095, 0));
        request.data = $urandom();
      end else begin
        request.write = 1'b0;
        request.strb = '0;
        pick = $urandom_range(99, 0);
        if (pick < 30) begin
          request.addr = 12'(channel_address(ch, OFFSET_RESULT
                                             + (($urandom_range(3, 0) == 0) ? 0 : 4 * $urandom_range(15, 0))));
        end else if (pick < 55) begin
          request.addr = 12'(channel_address(ch, 4 * $urandom_range(63, 0)));
        end else if (pick < 85) begin
          request.addr = 12'(4 * $urandom_range(63, 0));
        end else begin
          request.addr = 12'($urandom_range(4095, 0));
        end
      end
      return request;
    endfunction
  endclass

endpackage
