`include "kt_assert.svh"

// APB4 register bank: identification, time, commit, status and interrupt, and the shadow and
// active copy of every setting. Software writes shadows and commits them. Global shadows become
// active when their commit is accepted, and a channel's shadow becomes active when kt_timebase
// switches the channel. Every access completes without wait states except a COMMIT write, which
// kt_regs_commit holds while it validates the commit. The APB response comes from flops loaded
// in the setup phase, so no input pin reaches an output pin through logic.
module kt_regs
  import kt_pkg::*;
(
  input logic clk_i,
  // The reset also gates PREADY combinationally, see below.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // APB4 slave
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [  APB_ADDR_W-1:0] paddr_i,
  input  logic [  APB_DATA_W-1:0] pwdata_i,
  input  logic [APB_DATA_W/8-1:0] pstrb_i,
  input  logic [             2:0] pprot_i,
  output logic                    pready_o,
  output logic [  APB_DATA_W-1:0] prdata_o,
  output logic                    pslverr_o,
  output logic                    irq_o,

  // settings and commits
  input  logic           [COARSE_W-1:0] coarse_i,
  output kt_ch_cfg_t     [  NUM_CH-1:0] shadow_cfg_o,
  output kt_ch_cfg_t     [  NUM_CH-1:0] active_cfg_o,
  output kt_global_cfg_t                global_cfg_o,
  output logic                          commit_valid_o,
  output kt_commit_t                    commit_o,
  input  logic           [  NUM_CH-1:0] switch_i,
  input  logic           [  NUM_CH-1:0] marker_i,

  // status, kt_fin room and results
  input logic       [    NUM_CH-1:0] no_signal_i,
  input logic       [FIN_FREE_W-1:0] fin_free_i,
  input logic       [FIN_FREE_W-1:0] fin_unreserved_i,
  input logic                        fin_reserved_retire_i,
  input logic       [    NUM_CH-1:0] seq_release_i,
  input logic       [    NUM_CH-1:0] stats_release_i,
  input logic                        result_valid_i,
  input kt_result_t                  result_i,

  // calibration
  input kt_cal_status_t cal_status_i,
  input logic           cal_done_i,
  input logic           cal_fail_i,

  // ring writer
  input  kt_ring_regs_t [1:0]                 ring_regs_i,
  output logic          [1:0][APB_DATA_W-1:0] ring_tail_o,
  input  logic          [1:0]                 ring_wm_i,
  input  logic          [1:0]                 ring_ovf_i,
  input  logic                                dma_err_i
);

  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned CH_OFFSET_W = $clog2(CH_STRIDE);
  localparam int unsigned CH_SLOT_W = APB_ADDR_W - CH_OFFSET_W;
  localparam int unsigned WINDOW_WORD_W = $clog2(RESULT_WORDS);
  localparam int unsigned TIME_HI_W = COARSE_W - APB_DATA_W;
  localparam int unsigned MODE_W = $bits(kt_mode_e);
  localparam int unsigned COMMIT_GLOBALS_BIT = NUM_CH;
  localparam int unsigned ROOM_RESERVED_LSB = 8;
  localparam int unsigned STATE_RUNNING_BIT = 0;
  localparam int unsigned STATE_PENDING_BIT = 1;
  localparam logic [APB_ADDR_W-1:0] FTB_WORD = CH_FTB_ACTIVE - CH_ACTIVE_OFFSET;
  localparam logic [APB_ADDR_W-1:0] WINDOW_SPAN = APB_ADDR_W'(RESULT_WORDS * APB_DATA_W / BYTE_W);

  // implemented register bits
  localparam logic [APB_DATA_W-1:0] CAL_CTRL_MASK = 32'h0000_1F01;
  localparam logic [APB_DATA_W-1:0] CHANNEL_BITS = APB_DATA_W'((1 << NUM_CH) - 1);
  localparam logic [APB_DATA_W-1:0] STATUS_BITS = (APB_DATA_W'(1) << ST_COMMIT_DONE)
                                                | (CHANNEL_BITS << ST_RESULT_LSB)
                                                | (CHANNEL_BITS << ST_NO_SIGNAL_LSB)
                                                | (APB_DATA_W'(1) << ST_CAL_DONE)
                                                | (APB_DATA_W'(1) << ST_CAL_FAIL)
                                                | (APB_DATA_W'(1) << ST_STREAM_WM)
                                                | (APB_DATA_W'(1) << ST_RESULT_WM)
                                                | (APB_DATA_W'(1) << ST_STREAM_OVF)
                                                | (APB_DATA_W'(1) << ST_RESULT_OVF)
                                                | (APB_DATA_W'(1) << ST_DMA_ERR)
                                                | (CHANNEL_BITS << ST_STATS_LSB);

  // reset values
  localparam logic [APB_DATA_W-1:0] CAL_CTRL_RESET = 32'h0000_1400;
  localparam logic [APB_DATA_W-1:0] CAL_INTERVAL_RESET = 32'd96_000_000;
  localparam logic [APB_DATA_W-1:0] CAL_TIMEOUT_RESET = 32'd960_000_000;
  localparam logic [APB_DATA_W-1:0] CAL_MAXBIN_RESET = 32'h0000_1000;
  localparam logic [4:0] RING_SIZE_RESET = 5'd12;
  localparam logic [APB_DATA_W-1:0] RING_WM_RESET = 32'd2048;

  localparam kt_global_cfg_t GLOBAL_RESET = '{
      ftb: FTB_RESET,
      cal_ctrl: CAL_CTRL_RESET,
      cal_interval: CAL_INTERVAL_RESET,
      cal_timeout: CAL_TIMEOUT_RESET,
      cal_maxbin: CAL_MAXBIN_RESET,
      stream_base: '0,
      stream_size: RING_SIZE_RESET,
      stream_wm: RING_WM_RESET,
      result_base: '0,
      result_size: RING_SIZE_RESET,
      result_wm: RING_WM_RESET,
      dma_ctrl: '0
  };

  function automatic kt_ch_cfg_t channel_reset(logic [CH_W-1:0] own, logic [FTB_W-1:0] ftb);
    kt_ch_cfg_t cfg;
    cfg = '{
        enable: 1'b0,
        mode: MODE_RECIP,
        fall_edge: 1'b0,
        stream: 1'b0,
        arm_source: ARM_OWN,
        partner: own,
        sample : SAMPLE_RESET,
        gate: GATE_RESET,
        holdoff: '0,
        timeout: TIMEOUT_RESET,
        nominal: NOMINAL_RESET,
        block: BLOCK_RESET,
        ftb: ftb
    };
    return cfg;
  endfunction

  // register images, offsets relative to CH_CFG; the active block ends with the channel's F_tb
  function automatic logic [APB_DATA_W-1:0] setting_read(kt_ch_cfg_t cfg,
                                                         logic [APB_ADDR_W-1:0] offset);
    logic [APB_DATA_W-1:0] data;
    data = '0;
    unique case (offset)
      CH_CFG: begin
        data[CFG_ENABLE_BIT]        = cfg.enable;
        data[CFG_MODE_LSB+:MODE_W]  = cfg.mode;
        data[CFG_FALL_BIT]          = cfg.fall_edge;
        data[CFG_STREAM_BIT]        = cfg.stream;
        data[CFG_ARM_SOURCE_BIT]    = cfg.arm_source;
        data[CFG_PARTNER_LSB+:CH_W] = cfg.partner;
      end
      CH_SAMPLE:     data = APB_DATA_W'(cfg.sample);
      CH_GATE:       data = APB_DATA_W'(cfg.gate);
      CH_HOLDOFF:    data = cfg.holdoff;
      CH_TIMEOUT:    data = cfg.timeout;
      CH_NOMINAL_LO: data = cfg.nominal[APB_DATA_W-1:0];
      CH_NOMINAL_HI: data = cfg.nominal[NOMINAL_W-1:APB_DATA_W];
      CH_BLOCK:      data = APB_DATA_W'(cfg.block);
      FTB_WORD:      data = cfg.ftb;
      default:       data = '0;
    endcase
    return data;
  endfunction

  function automatic kt_ch_cfg_t setting_write(kt_ch_cfg_t cfg, logic [APB_ADDR_W-1:0] offset,
                                               logic [APB_DATA_W-1:0] data);
    kt_ch_cfg_t next;
    next = cfg;
    unique case (offset)
      CH_CFG: begin
        next.enable     = data[CFG_ENABLE_BIT];
        next.mode       = kt_mode_e'(data[CFG_MODE_LSB+:MODE_W]);
        next.fall_edge  = data[CFG_FALL_BIT];
        next.stream     = data[CFG_STREAM_BIT];
        next.arm_source = kt_arm_source_e'(data[CFG_ARM_SOURCE_BIT]);
        next.partner    = data[CFG_PARTNER_LSB+:CH_W];
      end
      CH_SAMPLE:     next.sample = data[SAMPLE_W-1:0];
      CH_GATE:       next.gate = data[GATE_W-1:0];
      CH_HOLDOFF:    next.holdoff = data;
      CH_TIMEOUT:    next.timeout = data;
      CH_NOMINAL_LO: next.nominal[APB_DATA_W-1:0] = data;
      CH_NOMINAL_HI: next.nominal[NOMINAL_W-1:APB_DATA_W] = data;
      CH_BLOCK:      next.block = data[BLOCK_W-1:0];
      default:       next = cfg;
    endcase
    return next;
  endfunction

  function automatic logic [APB_DATA_W-1:0] global_read(kt_global_cfg_t cfg,
                                                        logic [APB_ADDR_W-1:0] location);
    logic [APB_DATA_W-1:0] data;
    data = '0;
    unique case (location)
      REG_FTB:          data = cfg.ftb;
      REG_CAL_CTRL:     data = cfg.cal_ctrl;
      REG_CAL_INTERVAL: data = cfg.cal_interval;
      REG_CAL_TIMEOUT:  data = cfg.cal_timeout;
      REG_CAL_MAXBIN:   data = cfg.cal_maxbin;
      REG_STREAM_BASE:  data = cfg.stream_base;
      REG_STREAM_SIZE:  data = APB_DATA_W'(cfg.stream_size);
      REG_STREAM_WM:    data = cfg.stream_wm;
      REG_RESULT_BASE:  data = cfg.result_base;
      REG_RESULT_SIZE:  data = APB_DATA_W'(cfg.result_size);
      REG_RESULT_WM:    data = cfg.result_wm;
      REG_DMA_CTRL:     data = APB_DATA_W'(cfg.dma_ctrl);
      default:          data = '0;
    endcase
    return data;
  endfunction

  function automatic kt_global_cfg_t global_write(
      kt_global_cfg_t cfg, logic [APB_ADDR_W-1:0] location, logic [APB_DATA_W-1:0] data);
    kt_global_cfg_t next;
    next = cfg;
    unique case (location)
      REG_FTB:          next.ftb = data;
      REG_CAL_CTRL:     next.cal_ctrl = data & CAL_CTRL_MASK;
      REG_CAL_INTERVAL: next.cal_interval = data;
      REG_CAL_TIMEOUT:  next.cal_timeout = data;
      REG_CAL_MAXBIN:   next.cal_maxbin = data;
      REG_STREAM_BASE:  next.stream_base = data;
      REG_STREAM_SIZE:  next.stream_size = data[$bits(cfg.stream_size)-1:0];
      REG_STREAM_WM:    next.stream_wm = data;
      REG_RESULT_BASE:  next.result_base = data;
      REG_RESULT_SIZE:  next.result_size = data[$bits(cfg.result_size)-1:0];
      REG_RESULT_WM:    next.result_wm = data;
      REG_DMA_CTRL:     next.dma_ctrl = data[$bits(cfg.dma_ctrl)-1:0];
      default:          next = cfg;
    endcase
    return next;
  endfunction

  function automatic logic [APB_DATA_W-1:0] merge_bytes(logic [APB_DATA_W-1:0] old_data,
                                                        logic [APB_DATA_W-1:0] new_data,
                                                        logic [APB_DATA_W/8-1:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int byte_index = 0; byte_index < APB_DATA_W / BYTE_W; byte_index++) begin
      merged[byte_index*BYTE_W+:BYTE_W] = strobe[byte_index] ? new_data[byte_index*BYTE_W+:BYTE_W]
                                                             : old_data[byte_index*BYTE_W+:BYTE_W];
    end
    return merged;
  endfunction

  // state
  kt_ch_cfg_t     [       NUM_CH-1:0] shadow_q;
  kt_ch_cfg_t     [       NUM_CH-1:0] shadow_d;
  kt_ch_cfg_t     [       NUM_CH-1:0] active_q;
  kt_ch_cfg_t     [       NUM_CH-1:0] active_d;
  kt_global_cfg_t                     global_shadow_q;
  kt_global_cfg_t                     global_shadow_d;
  kt_global_cfg_t                     global_active_q;
  kt_global_cfg_t                     global_active_d;
  logic           [   APB_DATA_W-1:0] status_q;
  logic           [   APB_DATA_W-1:0] status_d;
  logic           [   APB_DATA_W-1:0] irq_en_q;
  logic           [   APB_DATA_W-1:0] irq_en_d;
  logic           [   APB_DATA_W-1:0] stream_tail_q;
  logic           [   APB_DATA_W-1:0] stream_tail_d;
  logic           [   APB_DATA_W-1:0] result_tail_q;
  logic           [   APB_DATA_W-1:0] result_tail_d;
  logic           [    TIME_HI_W-1:0] time_hi_q;
  logic           [    TIME_HI_W-1:0] time_hi_d;
  logic                               irq_q;

  // commit engine
  logic                               commit_write;
  logic                               commit_ready;
  logic                               commit_accept;
  logic           [       NUM_CH-1:0] pending;
  logic           [      EPOCH_W-1:0] epoch;
  kt_commit_err_e                     commit_error;
  logic           [   FIN_FREE_W-1:0] reserved;
  logic                               commit_done;

  // address decode
  logic           [   APB_ADDR_W-1:0] address;
  logic                               ch_hit;
  logic           [         CH_W-1:0] channel;
  logic           [   APB_ADDR_W-1:0] ch_offset;
  logic                               ch_shadow_hit;
  logic                               ch_active_hit;
  logic                               ch_result_hit;
  logic                               ch_stats_hit;
  logic           [WINDOW_WORD_W-1:0] window_word;
  logic                               global_shadow_hit;
  logic                               global_active_hit;

  // The address is registered in every cycle, and so is its decode, which keeps both off the
  // path from the APB pins to PRDATA and shortens the read mux. APB holds PADDR from the setup
  // phase through the access phase, so the registers hold the address of every access. They
  // have no reset, because a setup phase in the last cycle of reset must still be taken.
  logic           [   APB_ADDR_W-1:0] setup_address;
  logic           [    CH_SLOT_W-1:0] setup_slot;
  logic           [   APB_ADDR_W-1:0] setup_offset;
  logic           [   APB_ADDR_W-1:0] address_q;
  logic                               ch_hit_q;
  logic           [         CH_W-1:0] channel_q;
  logic                               ch_shadow_hit_q;
  logic                               ch_active_hit_q;
  logic                               ch_result_hit_q;
  logic                               ch_stats_hit_q;
  logic                               global_shadow_hit_q;
  logic                               global_active_hit_q;

  assign setup_address = {paddr_i[APB_ADDR_W-1:WORD_LSB], WORD_LSB'(0)};
  assign setup_slot = setup_address[APB_ADDR_W-1:CH_OFFSET_W] - CH_BASE[APB_ADDR_W-1:CH_OFFSET_W];
  assign setup_offset = APB_ADDR_W'(setup_address[CH_OFFSET_W-1:0]);

  always_ff @(posedge clk_i) begin
    address_q <= setup_address;
    ch_hit_q <= (setup_address >= CH_BASE) && (setup_slot < CH_SLOT_W'(NUM_CH));
    channel_q <= setup_slot[CH_W-1:0];
    ch_shadow_hit_q <= (setup_offset - CH_CFG) <= (CH_BLOCK - CH_CFG);
    ch_active_hit_q     <= ((setup_offset >= CH_CFG + CH_ACTIVE_OFFSET)
                        && (setup_offset <= CH_BLOCK + CH_ACTIVE_OFFSET))
                        || (setup_offset == CH_FTB_ACTIVE);
    ch_result_hit_q <= (setup_offset >= CH_RESULT) && (setup_offset < CH_RESULT + WINDOW_SPAN);
    ch_stats_hit_q <= (setup_offset >= CH_STATS) && (setup_offset < CH_STATS + WINDOW_SPAN);
    global_shadow_hit_q <= (setup_address >= REG_FTB) && (setup_address <= REG_DMA_CTRL);
    global_active_hit_q <= (setup_address >= REG_FTB + GLOBAL_ACTIVE_OFFSET)
                        && (setup_address <= REG_DMA_CTRL + GLOBAL_ACTIVE_OFFSET);
  end

  assign address           = address_q;
  assign ch_hit            = ch_hit_q;
  assign channel           = channel_q;
  assign ch_offset         = APB_ADDR_W'(address[CH_OFFSET_W-1:0]);
  assign ch_shadow_hit     = ch_shadow_hit_q;
  assign ch_active_hit     = ch_active_hit_q;
  assign ch_result_hit     = ch_result_hit_q;
  assign ch_stats_hit      = ch_stats_hit_q;
  assign window_word       = ch_offset[WORD_LSB+:WINDOW_WORD_W];
  assign global_shadow_hit = global_shadow_hit_q;
  assign global_active_hit = global_active_hit_q;

  // result and statistics windows
  logic [NUM_CH-1:0]                 window_write;
  logic [NUM_CH-1:0]                 window_latch;
  logic [NUM_CH-1:0][APB_DATA_W-1:0] window_data;
  logic [NUM_CH-1:0]                 stats_write;
  logic [NUM_CH-1:0]                 stats_latch;
  logic [NUM_CH-1:0][APB_DATA_W-1:0] stats_data;
  logic                              apb_read_done;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_window
    logic own;

    assign own = result_valid_i && (result_i.header.channel == CH_W'(ch));
    assign window_write[ch] = own && (result_i.header.kind == RESULT_GATE);
    assign stats_write[ch] = own && (result_i.header.kind == RESULT_STATS);
    assign window_latch[ch] = apb_read_done && ch_hit && (channel == CH_W'(ch))
                           && (ch_offset == CH_RESULT);
    assign stats_latch[ch] = apb_read_done && ch_hit && (channel == CH_W'(ch))
                          && (ch_offset == CH_STATS);

    kt_regs_window u_window (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (window_write[ch]),
      .result_i(result_i),
      .latch_i (window_latch[ch]),
      .word_i  (window_word),
      .data_o  (window_data[ch])
    );

    kt_regs_window u_stats (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (stats_write[ch]),
      .result_i(result_i),
      .latch_i (stats_latch[ch]),
      .word_i  (window_word),
      .data_o  (stats_data[ch])
    );
  end

  // read mux and access rights
  logic [APB_DATA_W-1:0] read_data;
  logic                  readable;
  logic                  writable;
  logic                  locked;

  always_comb begin
    read_data = '0;
    readable  = 1'b0;
    writable  = 1'b0;
    locked    = 1'b0;
    if (ch_hit) begin
      if (ch_shadow_hit) begin
        read_data = setting_read(shadow_q[channel], ch_offset - CH_CFG);
        readable  = 1'b1;
        writable  = 1'b1;
        locked    = pending[channel];
      end else if (ch_active_hit) begin
        read_data = setting_read(active_q[channel], ch_offset - CH_CFG - CH_ACTIVE_OFFSET);
        readable  = 1'b1;
      end else if (ch_offset == CH_STATE) begin
        read_data[STATE_RUNNING_BIT] = active_q[channel].enable;
        read_data[STATE_PENDING_BIT] = pending[channel];
        readable                     = 1'b1;
      end else if (ch_result_hit) begin
        read_data = window_data[channel];
        readable  = 1'b1;
      end else if (ch_stats_hit) begin
        read_data = stats_data[channel];
        readable  = 1'b1;
      end
    end else if (global_shadow_hit) begin
      read_data = global_read(global_shadow_q, address);
      readable  = 1'b1;
      writable  = 1'b1;
    end else if (global_active_hit) begin
      read_data = global_read(global_active_q, address - GLOBAL_ACTIVE_OFFSET);
      readable  = 1'b1;
    end else begin
      unique case (address)
        REG_ID: begin
          read_data = KT_ID;
          readable  = 1'b1;
        end
        REG_VERSION: begin
          read_data = KT_VERSION;
          readable  = 1'b1;
        end
        REG_TIME_LO: begin
          read_data = coarse_i[APB_DATA_W-1:0];
          readable  = 1'b1;
        end
        REG_TIME_HI: begin
          read_data = APB_DATA_W'(time_hi_q);
          readable  = 1'b1;
        end
        REG_COMMIT: writable = 1'b1;
        REG_PENDING: begin
          read_data = APB_DATA_W'(pending);
          readable  = 1'b1;
        end
        REG_EPOCH: begin
          read_data = epoch;
          readable  = 1'b1;
        end
        REG_COMMIT_ERR: begin
          read_data = APB_DATA_W'(commit_error);
          readable  = 1'b1;
        end
        REG_STATUS: begin
          read_data = status_q;
          readable  = 1'b1;
          writable  = 1'b1;
        end
        REG_IRQ_EN: begin
          read_data = irq_en_q;
          readable  = 1'b1;
          writable  = 1'b1;
        end
        REG_FIN_ROOM: begin
          read_data                                = APB_DATA_W'(fin_free_i);
          read_data[ROOM_RESERVED_LSB+:FIN_FREE_W] = reserved;
          readable                                 = 1'b1;
        end
        REG_STREAM_TAIL: begin
          read_data = stream_tail_q;
          readable  = 1'b1;
          writable  = 1'b1;
        end
        REG_RESULT_TAIL: begin
          read_data = result_tail_q;
          readable  = 1'b1;
          writable  = 1'b1;
        end
        REG_STREAM_HEAD: begin
          read_data = ring_regs_i[RING_STREAM].head;
          readable  = 1'b1;
        end
        REG_STREAM_LOST: begin
          read_data = ring_regs_i[RING_STREAM].lost;
          readable  = 1'b1;
        end
        REG_STREAM_OLD_HEAD: begin
          read_data = ring_regs_i[RING_STREAM].old_head;
          readable  = 1'b1;
        end
        REG_RESULT_HEAD: begin
          read_data = ring_regs_i[RING_RESULT].head;
          readable  = 1'b1;
        end
        REG_RESULT_LOST: begin
          read_data = ring_regs_i[RING_RESULT].lost;
          readable  = 1'b1;
        end
        REG_RESULT_OLD_HEAD: begin
          read_data = ring_regs_i[RING_RESULT].old_head;
          readable  = 1'b1;
        end
        REG_CAL_STATUS: begin
          read_data[CAL_ST_CALIBRATED_LSB+:NUM_CH]               = cal_status_i.calibrated;
          read_data[CAL_ST_BANK_LSB+:NUM_CH]                     = cal_status_i.bank;
          read_data[CAL_ST_FAILED_LSB+:NUM_CH]                   = cal_status_i.failed;
          read_data[CAL_ST_OUTCOME_LSB+:$bits(kt_cal_outcome_e)] = cal_status_i.outcome;
          read_data[CAL_ST_CHANNEL_LSB+:CH_W]                    = cal_status_i.channel;
          read_data[CAL_ST_BUSY_BIT]                             = cal_status_i.busy;
          readable                                               = 1'b1;
        end
        default: begin
          readable = 1'b0;
        end
      endcase
    end
  end

  // APB handshake
  logic              access;
  logic              apb_done;
  logic              apb_error;
  logic              write_done;
  logic              commit_setup;
  logic              plain_q;
  logic              write_q;
  logic [NUM_CH-1:0] commit_mask_q;
  logic              commit_globals_q;

  assign access       = psel_i && penable_i;
  assign commit_write = access && pwrite_i && (address == REG_COMMIT);
  assign commit_setup = pwrite_i && ({paddr_i[APB_ADDR_W-1:WORD_LSB], WORD_LSB'(0)} == REG_COMMIT);

  // An access other than COMMIT completes in the cycle after its setup phase, or after a cycle
  // in which it was held (through a reset). APB holds PWRITE and PWDATA from the setup phase on,
  // so the registered copies are those of the completing cycle. Like the address, these flops
  // have no reset, so that a setup phase in the last cycle of reset is still taken.
  always_ff @(posedge clk_i) begin
    plain_q          <= psel_i && !(penable_i && pready_o) && !commit_setup;
    write_q          <= pwrite_i;
    commit_mask_q    <= pwdata_i[NUM_CH-1:0];
    commit_globals_q <= pwdata_i[COMMIT_GLOBALS_BIT];
  end

  // Held low in reset, so a host that is not reset with the block sees its transfer stall.
  assign pready_o = rst_ni && (plain_q || commit_ready);
  assign apb_done = pready_o;
  assign apb_error = commit_ready ? !commit_accept : (write_q ? (!writable || locked) : !readable);
  assign apb_read_done = apb_done && plain_q && !write_q && readable;
  assign write_done = apb_done && plain_q && write_q && writable && !locked;
  assign pslverr_o = apb_done && apb_error;
  // Read data does not wait for PREADY, which keeps the reset net off the address-to-data path.
  assign prdata_o = (plain_q && !write_q && readable) ? read_data : '0;

  // commit validation and bookkeeping
  kt_regs_commit u_commit (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .access_i             (commit_write),
    .mask_i               (commit_mask_q),
    .globals_i            (commit_globals_q),
    .ready_o              (commit_ready),
    .accept_o             (commit_accept),
    .shadow_cfg_i         (shadow_cfg_o),
    .active_cfg_i         (active_q),
    .global_shadow_i      (global_shadow_q),
    .active_ftb_i         (global_active_q.ftb),
    .marker_i             (marker_i),
    .fin_unreserved_i     (fin_unreserved_i),
    .fin_reserved_retire_i(fin_reserved_retire_i),
    .fin_retire_channel_i (result_i.header.channel),
    .seq_release_i        (seq_release_i),
    .stats_release_i      (stats_release_i),
    .pending_o            (pending),
    .epoch_o              (epoch),
    .error_o              (commit_error),
    .reserved_o           (reserved),
    .done_o               (commit_done),
    .commit_valid_o       (commit_valid_o),
    .commit_o             (commit_o)
  );

  // A global commit changes a ring when its base, size or enable differs from the active copy,
  // which is what kt_dma has loaded unless an earlier change is still draining there.
  logic stream_change;
  logic result_change;

  assign stream_change = global_shadow_q.stream_base != global_active_q.stream_base
      || global_shadow_q.stream_size != global_active_q.stream_size
      || global_shadow_q.dma_ctrl[RING_STREAM] != global_active_q.dma_ctrl[RING_STREAM];
  assign result_change = global_shadow_q.result_base != global_active_q.result_base
      || global_shadow_q.result_size != global_active_q.result_size
      || global_shadow_q.dma_ctrl[RING_RESULT] != global_active_q.dma_ctrl[RING_RESULT];

  // next state
  logic [APB_DATA_W-1:0] write_data;
  logic [APB_DATA_W-1:0] write_ones;
  logic [APB_DATA_W-1:0] status_set;
  logic [APB_DATA_W-1:0] status_clear;

  always_comb begin
    write_data = merge_bytes(read_data, pwdata_i, pstrb_i);
    write_ones = merge_bytes('0, pwdata_i, pstrb_i);

    for (int ch = 0; ch < NUM_CH; ch++) begin
      shadow_d[ch] = shadow_q[ch];
      if (write_done && ch_hit && ch_shadow_hit && (channel == CH_W'(ch))) begin
        shadow_d[ch] = setting_write(shadow_q[ch], ch_offset - CH_CFG, write_data);
      end
      // The shadow copy keeps no F_tb of its own; it is taken from the active globals.
      shadow_d[ch].ftb = '0;
      active_d[ch]     = switch_i[ch] ? shadow_cfg_o[ch] : active_q[ch];
    end

    global_shadow_d = global_shadow_q;
    if (write_done && !ch_hit && global_shadow_hit) begin
      global_shadow_d = global_write(global_shadow_q, address, write_data);
    end
    global_active_d = (commit_accept && commit_globals_q) ? global_shadow_q : global_active_q;

    status_set = '0;
    status_set[ST_COMMIT_DONE] = commit_done;
    status_set[ST_RESULT_LSB+:NUM_CH] = window_write;
    status_set[ST_NO_SIGNAL_LSB+:NUM_CH] = no_signal_i;
    status_set[ST_CAL_DONE] = cal_done_i;
    status_set[ST_CAL_FAIL] = cal_fail_i;
    status_set[ST_STREAM_WM] = ring_wm_i[RING_STREAM];
    status_set[ST_RESULT_WM] = ring_wm_i[RING_RESULT];
    status_set[ST_STREAM_OVF] = ring_ovf_i[RING_STREAM];
    status_set[ST_RESULT_OVF] = ring_ovf_i[RING_RESULT];
    status_set[ST_DMA_ERR] = dma_err_i;
    status_set[ST_STATS_LSB+:NUM_CH] = stats_write;
    status_clear = '0;
    if (write_done && !ch_hit && (address == REG_STATUS)) begin
      status_clear = write_ones;
    end
    status_d      = ((status_q & ~status_clear) | status_set) & STATUS_BITS;

    irq_en_d      = irq_en_q;
    stream_tail_d = stream_tail_q;
    result_tail_d = result_tail_q;
    if (write_done && !ch_hit) begin
      unique case (address)
        REG_IRQ_EN:      irq_en_d = write_data & STATUS_BITS;
        REG_STREAM_TAIL: stream_tail_d = write_data;
        REG_RESULT_TAIL: result_tail_d = write_data;
        default:         ;
      endcase
    end

    // ring change
    if (commit_accept && commit_globals_q) begin
      if (stream_change) stream_tail_d = '0;
      if (result_change) result_tail_d = '0;
    end

    time_hi_d = time_hi_q;
    if (apb_read_done && !ch_hit && (address == REG_TIME_LO)) begin
      time_hi_d = coarse_i[COARSE_W-1:APB_DATA_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        shadow_q[ch] <= channel_reset(CH_W'(ch), '0);
        active_q[ch] <= channel_reset(CH_W'(ch), FTB_RESET);
      end
      global_shadow_q <= GLOBAL_RESET;
      global_active_q <= GLOBAL_RESET;
      status_q        <= '0;
      irq_en_q        <= '0;
      stream_tail_q   <= '0;
      result_tail_q   <= '0;
      time_hi_q       <= '0;
      irq_q           <= 1'b0;
    end else begin
      shadow_q        <= shadow_d;
      active_q        <= active_d;
      global_shadow_q <= global_shadow_d;
      global_active_q <= global_active_d;
      status_q        <= status_d;
      irq_en_q        <= irq_en_d;
      stream_tail_q   <= stream_tail_d;
      result_tail_q   <= result_tail_d;
      time_hi_q       <= time_hi_d;
      irq_q           <= (status_q & irq_en_q) != '0;
    end
  end

  // outputs
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      shadow_cfg_o[ch]     = shadow_q[ch];
      shadow_cfg_o[ch].ftb = global_active_q.ftb;
    end
  end

  assign active_cfg_o             = active_q;
  assign ring_tail_o[RING_STREAM] = stream_tail_q;
  assign ring_tail_o[RING_RESULT] = result_tail_q;
  assign global_cfg_o             = global_active_q;
  assign irq_o                    = irq_q;

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, paddr_i[WORD_LSB-1:0]};

  // APB handshake
  `KT_ASSERT(ready_in_access, pready_o |-> psel_i && penable_i)
  `KT_ASSERT(error_with_ready, pslverr_o |-> pready_o)
  `KT_ASSERT(address_from_setup, psel_i && penable_i |-> $stable(paddr_i[APB_ADDR_W-1:WORD_LSB]))
  // verilog_format: off
  `KT_ASSERT(access_after_setup,
             psel_i && !penable_i
             |=> psel_i && penable_i && $stable(pwrite_i) && (!pwrite_i || $stable(pwdata_i)))
  // verilog_format: on
  // verilog_format: off
  `KT_ASSERT(access_stable,
             psel_i && penable_i && !pready_o
             |=> psel_i && penable_i && $stable(paddr_i) && $stable(pwrite_i) && $stable(pwdata_i))
  // verilog_format: on

  // status and interrupt
  `KT_ASSERT(irq_level, ##1 irq_o == $past((status_q & irq_en_q) != '0))
  `KT_ASSERT(status_built, (status_q & ~STATUS_BITS) == '0)

  // every reserved job held by kt_fin still has its reservation
  `KT_ASSERT(reserved_jobs_covered,
             32'(FIN_QUEUE_DEPTH) <= 32'(fin_free_i) + 32'(fin_unreserved_i) + 32'(reserved))
  `KT_ASSERT(retire_with_result, fin_reserved_retire_i |-> result_valid_i)

  // switches and the shadow lock
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_assert_ch
    `KT_ASSERT(switch_pending, switch_i[ch] |-> pending[ch])
    `KT_ASSERT(shadow_locked, pending[ch] |=> $stable(shadow_q[ch]))
  end

endmodule
