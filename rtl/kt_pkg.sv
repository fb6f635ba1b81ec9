// Shared types, sizes and register offsets of the Korat-TIC core
package kt_pkg;

  // sizes
  localparam int unsigned NUM_CH = 4;
  localparam int unsigned CH_W = 2;
  localparam int unsigned TAPS = 256;
  localparam int unsigned CODE_W = 9;
  localparam int unsigned COARSE_W = 48;
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned TS_W = 64;
  localparam int unsigned GRAY_W = 32;
  localparam int unsigned COUNT_W = 48;
  localparam int unsigned COUNT_TOP_W = COUNT_W - GRAY_W;
  localparam int unsigned EPOCH_W = 32;
  localparam int unsigned GATE_IDX_W = 32;
  localparam int unsigned FINE_W = 17;
  localparam int unsigned TABLE_W = 16;
  localparam int unsigned SAMPLE_W = 27;
  localparam int unsigned GATE_W = 31;
  localparam int unsigned HOLDOFF_W = 32;
  localparam int unsigned TIMEOUT_W = 32;
  localparam int unsigned NOMINAL_W = 64;
  localparam int unsigned BLOCK_W = 17;
  localparam int unsigned FTB_W = 32;
  localparam int unsigned DEV_W = 64;
  localparam int unsigned SAMPLES_W = 32;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ID_W = 4;

  // limits
  localparam int unsigned FE_LATENCY_DEFAULT = 4;
  localparam int unsigned REARM_MIN = 4;
  localparam int unsigned NOMINAL_STEP = 283;
  localparam int unsigned FULL_PERIOD = 65536;
  localparam int unsigned SPACING_LIMIT = 960_000_000;
  localparam int unsigned SAMPLE_MIN = 96;
  localparam int unsigned SAMPLE_MAX = 96_000_000;
  localparam int unsigned GATE_MAX = 1 << 30;
  localparam longint unsigned GATE_SPAN_MIN = 960;
  localparam longint unsigned GATE_SPAN_MAX = 64'd96_000_000_000;
  localparam int unsigned ARM_SPAN_MAX = 960_000_000;
  localparam int unsigned TIMEOUT_MIN = 16;
  localparam int unsigned BLOCK_MIN = 4;
  localparam int unsigned BLOCK_MAX = 65536;
  localparam int unsigned STREAM_SLOT = 96;
  localparam int unsigned FIN_QUEUE_DEPTH = 32;
  localparam int unsigned FIN_FREE_W = 6;
  localparam int unsigned FIN_RESERVE_PER_CH = 2;
  localparam int unsigned RESULT_WORDS = 16;
  localparam int unsigned RESULT_W = RESULT_WORDS * 32;

  // modes and settings
  typedef enum logic [2:0] {
    MODE_RECIP = 3'd0,
    MODE_LSQ   = 3'd1,
    MODE_RATIO = 3'd2,
    MODE_TI    = 3'd3,
    MODE_PULSE = 3'd4,
    MODE_TOTAL = 3'd5,
    MODE_RAW   = 3'd6
  } kt_mode_e;

  typedef enum logic {
    ARM_OWN     = 1'b0,
    ARM_PARTNER = 1'b1
  } kt_arm_source_e;

  typedef struct packed {
    logic                  enable;
    kt_mode_e              mode;
    logic                  fall_edge;
    logic                  stream;
    kt_arm_source_e        arm_source;
    logic [CH_W-1:0]       partner;
    logic [SAMPLE_W-1:0]   sample;
    logic [GATE_W-1:0]     gate;
    logic [HOLDOFF_W-1:0]  holdoff;
    logic [TIMEOUT_W-1:0]  timeout;
    logic [NOMINAL_W-1:0]  nominal;
    logic [BLOCK_W-1:0]    block;
    logic [FTB_W-1:0]      ftb;
  } kt_ch_cfg_t;

  typedef struct packed {
    logic [FTB_W-1:0]      ftb;
    logic [31:0]           cal_ctrl;
    logic [31:0]           cal_interval;
    logic [31:0]           cal_timeout;
    logic [31:0]           cal_maxbin;
    logic [AXI_ADDR_W-1:0] stream_base;
    logic [4:0]            stream_size;
    logic [31:0]           stream_wm;
    logic [AXI_ADDR_W-1:0] result_base;
    logic [4:0]            result_size;
    logic [31:0]           result_wm;
    logic [1:0]            dma_ctrl;
  } kt_global_cfg_t;

  typedef struct packed {
    logic [NUM_CH-1:0]  mask;
    logic               globals;
    logic [EPOCH_W-1:0] epoch;
  } kt_commit_t;

  // arm tags
  typedef enum logic [1:0] {
    TAG_MEAS   = 2'd0,
    TAG_CAL    = 2'd1,
    TAG_SWITCH = 2'd2,
    TAG_TRIG   = 2'd3
  } kt_tag_kind_e;

  // Tick numbers are compared by the sign of their wrapped difference. The answer to a re-arm of
  // a time interval partner can come up to 6.1 * 10^7 ticks behind A's latest tick.
  localparam int unsigned TICK_W = 28;

  typedef struct packed {
    kt_tag_kind_e          kind;
    logic [EPOCH_W-1:0]    epoch;
    logic [GATE_IDX_W-1:0] gate;
    logic                  boundary;
    logic                  epoch_switch;
    logic                  stop;
    logic                  fall_edge;
    logic                  stream;
    logic [TICK_W-1:0]     tick;
    logic [CH_W-1:0]       tick_channel;
    logic                  late;
  } kt_tag_t;

  // a calibration slot is a cycle whose coarse count has these low bits clear
  localparam int unsigned CAL_SLOT_W = 3;

  // capture and stamp records
  typedef enum logic [1:0] {
    REC_STAMP = 2'd0,
    REC_EMPTY = 2'd1,
    REC_TOKEN = 2'd2
  } kt_rec_kind_e;

  typedef struct packed {
    kt_rec_kind_e        kind;
    kt_tag_t             tag;
    logic [CODE_W-1:0]   code;
    logic [COARSE_W-1:0] sample_cycle;
    logic [COUNT_W-1:0]  count;
    logic                overrange;
    logic                spacing;
    logic                by_stop;
  } kt_cap_t;

  typedef struct packed {
    logic [FINE_W-1:0] fine;
    logic              uncal;
    logic              clamp;
    logic              bank;
  } kt_fine_t;

  typedef struct packed {
    logic uncal;
    logic clamp;
    logic overrange;
    logic spacing;
    logic by_stop;
    logic bank;
  } kt_stamp_flags_t;

  typedef struct packed {
    kt_rec_kind_e       kind;
    kt_tag_t            tag;
    logic [TS_W-1:0]    ts;
    logic [COUNT_W-1:0] count;
    kt_stamp_flags_t    flags;
  } kt_stamp_t;

  // result flags, bit positions of the result header's flag field
  typedef struct packed {
    logic [4:0] spare;
    logic       missed;
    logic       saturated;
    logic       ambiguous;
    logic       spacing;
    logic       clamp;
    logic       uncal;
    logic       gap;
    logic       short_gate;
    logic       no_data;
    logic       no_signal;
    logic       partial;
  } kt_result_flags_t;

  // jobs for the final arithmetic
  typedef enum logic [1:0] {
    JOB_PASS  = 2'd0,
    JOB_RECIP = 2'd1,
    JOB_LSQ   = 2'd2,
    JOB_STATS = 2'd3
  } kt_job_kind_e;

  typedef struct packed {
    kt_job_kind_e          kind;
    logic [CH_W-1:0]       channel;
    kt_mode_e              mode;
    logic [EPOCH_W-1:0]    epoch;
    logic [GATE_IDX_W-1:0] gate;
    kt_result_flags_t      flags;
    logic                  reserved;
    logic [SAMPLES_W-1:0]  samples;
    logic [COUNT_W-1:0]    delta_count;
    logic [TS_W-1:0]       delta_time;
    logic [TS_W-1:0]       open_ts;
    logic [FTB_W-1:0]      ftb;
    logic [NOMINAL_W-1:0]  nominal;
    logic [BLOCK_W-1:0]    block;
  } kt_job_t;

  // regression sums, widths for the largest gate (2^30 samples of 1,000 s at 400 MHz)
  localparam int unsigned LSQ_X_W = 39;
  localparam int unsigned LSQ_T_W = 53;
  localparam int unsigned LSQ_N_W = 31;
  localparam int unsigned LSQ_SX_W = 69;
  localparam int unsigned LSQ_ST_W = 83;
  localparam int unsigned LSQ_SXX_W = 108;
  localparam int unsigned LSQ_SXT_W = 122;
  localparam int unsigned LSQ_STT_W = 136;
  localparam int unsigned LSQ_LIMB_W = 16;
  localparam int unsigned LSQ_CHUNK_W = 32;
  localparam int unsigned LSQ_CHUNKS = (LSQ_STT_W + LSQ_CHUNK_W - 1) / LSQ_CHUNK_W;
  localparam int unsigned LSQ_CHUNK_INDEX_W = 3;

  // one sample of a channel into the regression sums
  typedef struct packed {
    logic               add;
    logic               close;
    logic               open;
    logic [LSQ_X_W-1:0] x;
    logic [LSQ_T_W-1:0] t;
  } kt_lsq_sample_t;

  typedef struct packed {
    logic [LSQ_STT_W-1:0] stt;
    logic [LSQ_SXT_W-1:0] sxt;
    logic [LSQ_SXX_W-1:0] sxx;
    logic [LSQ_ST_W-1:0]  st;
    logic [LSQ_SX_W-1:0]  sx;
    logic [LSQ_N_W-1:0]   n;
  } kt_lsq_sums_t;

  // operands of the other job kinds, in the low bits of kt_fin_job_t.operands
  localparam int unsigned PULSE_SUM_W = 88;
  localparam int unsigned STATS_SV_W = 80;
  localparam int unsigned STATS_SVV_W = 144;
  localparam int unsigned STATS_SDD_W = 146;

  typedef struct packed {
    logic [COUNT_W-1:0] delta_count_b;
    logic [TS_W-1:0]    delta_time_b;
  } kt_ratio_ops_t;

  // sum_width is signed; n counts input periods, up to 4 * 10^11 in a 1,000 s gate
  typedef struct packed {
    logic [PULSE_SUM_W-1:0] sum_period;
    logic [PULSE_SUM_W-1:0] sum_width;
    logic [COUNT_W-1:0]     n;
  } kt_pulse_ops_t;

  typedef struct packed {
    logic [DEV_W-1:0]       max;
    logic [DEV_W-1:0]       min;
    logic [STATS_SDD_W-1:0] sdd;
    logic [STATS_SVV_W-1:0] svv;
    logic [STATS_SV_W-1:0]  sv;
    logic [BLOCK_W-1:0]     k;
  } kt_stats_ops_t;

  localparam int unsigned OPERAND_W = 576;

  typedef struct packed {
    kt_job_t              meta;
    logic [OPERAND_W-1:0] operands;
  } kt_fin_job_t;

  // A gate as the sequencer closed it, offered to the partner channel's sequencer. none marks a
  // record that closed no gate. located marks a record that gives the channel's position, the
  // epoch, gate index, boundary and switch flags and tick fields of its tag, which every record
  // but a TRIG record does. position_ticked is clear for a token, whose tick fields are zero.
  typedef struct packed {
    logic                  none;
    logic                  located;
    logic [EPOCH_W-1:0]    position_epoch;
    logic [GATE_IDX_W-1:0] position_gate;
    logic                  position_boundary;
    logic                  position_switch;
    logic                  position_ticked;
    logic [TICK_W-1:0]     position_tick;
    logic [CH_W-1:0]       position_tick_channel;
    logic                  several;
    logic [EPOCH_W-1:0]    epoch;
    logic [GATE_IDX_W-1:0] gate;
    kt_result_flags_t      flags;
    logic [COUNT_W-1:0]    delta_count;
    logic [TS_W-1:0]       delta_time;
  } kt_seq_close_t;

  // result record, word 0 in the low bits
  typedef enum logic [3:0] {
    RESULT_GATE  = 4'h1,
    RESULT_STATS = 4'h2
  } kt_result_type_e;

  typedef struct packed {
    kt_result_flags_t flags;
    logic [4:0]       spare_high;
    kt_mode_e         mode;
    logic [1:0]       spare_low;
    logic [CH_W-1:0]  channel;
    kt_result_type_e  kind;
  } kt_result_header_t;

  typedef struct packed {
    logic [TS_W-1:0]       open_ts;
    logic [TS_W-1:0]       delta_time;
    logic [63:0]           delta_count;
    logic [DEV_W-1:0]      deviation;
    logic [63:0]           value1;
    logic [63:0]           value0;
    logic [SAMPLES_W-1:0]  samples;
    logic [GATE_IDX_W-1:0] gate;
    logic [EPOCH_W-1:0]    epoch;
    kt_result_header_t     header;
  } kt_result_t;

  // commit refusal codes
  typedef enum logic [3:0] {
    COMMIT_OK          = 4'd0,
    COMMIT_ERR_EMPTY   = 4'd1,
    COMMIT_ERR_OVERLAP = 4'd2,
    COMMIT_ERR_MODE    = 4'd3,
    COMMIT_ERR_RANGE   = 4'd4,
    COMMIT_ERR_SPAN    = 4'd5,
    COMMIT_ERR_STREAM  = 4'd6,
    COMMIT_ERR_PAIRING = 4'd7,
    COMMIT_ERR_FTB     = 4'd8,
    COMMIT_ERR_ROOM    = 4'd9
  } kt_commit_err_e;

  // calibration
  localparam int unsigned HIST_W = 21;
  localparam int unsigned CAL_LOG_MIN = 12;
  localparam int unsigned CAL_LOG_MAX = 20;

  localparam int unsigned CAL_LOG_W = 5;

  typedef enum logic [2:0] {
    CAL_IDLE    = 3'd0,
    CAL_CLEAR   = 3'd1,
    CAL_COLLECT = 3'd2,
    CAL_FLUSH   = 3'd3,
    CAL_SWEEP   = 3'd4,
    CAL_DECIDE  = 3'd5,
    CAL_END     = 3'd6
  } kt_cal_state_e;

  // how a run ended, CAL_STATUS bits 14:12
  typedef enum logic [2:0] {
    OUTCOME_NONE      = 3'd0,
    OUTCOME_SWAPPED   = 3'd1,
    OUTCOME_TIMEOUT   = 3'd2,
    OUTCOME_ABANDONED = 3'd3,
    OUTCOME_RANGE     = 3'd4,
    OUTCOME_TOTAL     = 3'd5,
    OUTCOME_GAP       = 3'd6,
    OUTCOME_WIDE      = 3'd7
  } kt_cal_outcome_e;

  typedef struct packed {
    logic              busy;
    logic [CH_W-1:0]   channel;
    kt_cal_outcome_e   outcome;
    logic [NUM_CH-1:0] failed;
    logic [NUM_CH-1:0] bank;
    logic [NUM_CH-1:0] calibrated;
  } kt_cal_status_t;

  // CAL_STATUS fields
  localparam int unsigned CAL_ST_CALIBRATED_LSB = 0;
  localparam int unsigned CAL_ST_BANK_LSB = 4;
  localparam int unsigned CAL_ST_FAILED_LSB = 8;
  localparam int unsigned CAL_ST_OUTCOME_LSB = 12;
  localparam int unsigned CAL_ST_CHANNEL_LSB = 16;
  localparam int unsigned CAL_ST_BUSY_BIT = 20;

  // record stream, byte 0 of a record in the low bits
  typedef enum logic [1:0] {
    SREC_STAMP    = 2'd0,
    SREC_MARKER   = 2'd1,
    SREC_STATUS   = 2'd2,
    SREC_OVERFLOW = 2'd3
  } kt_srec_type_e;

  typedef struct packed {
    logic [7:0]         epoch;
    logic [3:0]         flags;
    logic [CH_W-1:0]    channel;
    kt_srec_type_e      kind;
    logic [COUNT_W-1:0] count;
    logic [TS_W-1:0]    time_stamp;
  } kt_srec_t;

  // ring writer state seen in the registers
  typedef enum logic {
    RING_STREAM = 1'b0,
    RING_RESULT = 1'b1
  } kt_ring_e;

  typedef struct packed {
    logic [31:0] old_head;
    logic [31:0] lost;
    logic [31:0] head;
  } kt_ring_regs_t;

  // register offsets, global block
  localparam logic [APB_ADDR_W-1:0] REG_ID            = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION       = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_TIME_LO       = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_TIME_HI       = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT        = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_PENDING       = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_EPOCH         = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT_ERR    = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS        = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_EN        = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_FIN_ROOM      = 12'h028;

  // global settings, shadow copy; the active copy sits GLOBAL_ACTIVE_OFFSET above
  localparam logic [APB_ADDR_W-1:0] REG_FTB           = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_CTRL      = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_INTERVAL  = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_TIMEOUT   = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_MAXBIN    = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_BASE   = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_SIZE   = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_WM     = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_BASE   = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_SIZE   = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_WM     = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_DMA_CTRL      = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] GLOBAL_ACTIVE_OFFSET = 12'h040;
  localparam int unsigned GLOBAL_SETTINGS = 12;

  // live ring and calibration registers
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_HEAD     = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_TAIL     = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_LOST     = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_OLD_HEAD = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_HEAD     = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_TAIL     = 12'h0D4;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_LOST     = 12'h0D8;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_OLD_HEAD = 12'h0DC;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_STATUS      = 12'h0E0;

  // per-channel block at CH_BASE + channel * CH_STRIDE
  localparam logic [APB_ADDR_W-1:0] CH_BASE           = 12'h100;
  localparam logic [APB_ADDR_W-1:0] CH_STRIDE         = 12'h100;
  localparam logic [APB_ADDR_W-1:0] CH_CFG            = 12'h000;
  localparam logic [APB_ADDR_W-1:0] CH_SAMPLE         = 12'h004;
  localparam logic [APB_ADDR_W-1:0] CH_GATE           = 12'h008;
  localparam logic [APB_ADDR_W-1:0] CH_HOLDOFF        = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] CH_TIMEOUT        = 12'h010;
  localparam logic [APB_ADDR_W-1:0] CH_NOMINAL_LO     = 12'h014;
  localparam logic [APB_ADDR_W-1:0] CH_NOMINAL_HI     = 12'h018;
  localparam logic [APB_ADDR_W-1:0] CH_BLOCK          = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] CH_ACTIVE_OFFSET  = 12'h040;
  localparam logic [APB_ADDR_W-1:0] CH_FTB_ACTIVE     = 12'h060;
  localparam logic [APB_ADDR_W-1:0] CH_STATE          = 12'h064;
  localparam logic [APB_ADDR_W-1:0] CH_RESULT         = 12'h080;
  localparam logic [APB_ADDR_W-1:0] CH_STATS          = 12'h0C0;

  // CFG register fields
  localparam int unsigned CFG_ENABLE_BIT = 0;
  localparam int unsigned CFG_MODE_LSB = 1;
  localparam int unsigned CFG_FALL_BIT = 4;
  localparam int unsigned CFG_STREAM_BIT = 5;
  localparam int unsigned CFG_ARM_SOURCE_BIT = 6;
  localparam int unsigned CFG_PARTNER_LSB = 8;

  // STATUS and IRQ_EN bits
  localparam int unsigned ST_COMMIT_DONE = 0;
  localparam int unsigned ST_RESULT_LSB = 4;
  localparam int unsigned ST_NO_SIGNAL_LSB = 8;
  localparam int unsigned ST_CAL_DONE = 12;
  localparam int unsigned ST_CAL_FAIL = 13;
  localparam int unsigned ST_STREAM_WM = 16;
  localparam int unsigned ST_RESULT_WM = 17;
  localparam int unsigned ST_STREAM_OVF = 18;
  localparam int unsigned ST_RESULT_OVF = 19;
  localparam int unsigned ST_DMA_ERR = 20;
  localparam int unsigned ST_STATS_LSB = 24;

  // identification
  localparam logic [31:0] KT_ID = 32'h4B54_4943;
  localparam logic [31:0] KT_VERSION = 32'h0001_0000;

  // reset values of the settings
  localparam logic [FTB_W-1:0] FTB_RESET = 32'd96_000_000;
  localparam logic [SAMPLE_W-1:0] SAMPLE_RESET = 27'd96_000;
  localparam logic [GATE_W-1:0] GATE_RESET = 31'd1000;
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_RESET = 32'd96_000_000;
  localparam logic [NOMINAL_W-1:0] NOMINAL_RESET = 64'd655_360_000_000;
  localparam logic [BLOCK_W-1:0] BLOCK_RESET = 17'd100;

endpackage
