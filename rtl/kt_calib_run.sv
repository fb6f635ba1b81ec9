`include "kt_assert.svh"

// Calibration runs, one channel at a time. A run clears the shared histogram, asks for
// calibration arms until H hits are counted, and then sweeps the bins once: each bin's running
// sum gives the bin-center entry written into the channel's idle bank, and the same pass
// gathers the checks that decide whether the bank is swapped.
module kt_calib_run
  import kt_pkg::*;
(
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  kt_global_cfg_t                          global_cfg_i,
  input  logic           [NUM_CH-1:0]             running_i,
  input  logic           [NUM_CH-1:0]             cal_valid_i,
  input  logic           [NUM_CH-1:0]             cal_hit_i,
  input  logic           [NUM_CH-1:0][CODE_W-1:0] cal_code_i,
  input  logic           [NUM_CH-1:0]             cal_abort_i,
  output logic           [NUM_CH-1:0]             cal_want_o,

  // table load and swap of the run's channel
  output logic [        CH_W-1:0] channel_o,
  output logic                    table_write_o,
  output logic [$clog2(TAPS)-1:0] table_code_o,
  output logic [     TABLE_W-1:0] table_data_o,
  output logic                    swap_o,
  output logic [$clog2(TAPS)-1:0] swap_top_o,

  // run state and result pulses
  output logic                         busy_o,
  output kt_cal_outcome_e              outcome_o,
  output logic            [NUM_CH-1:0] failed_o,
  output logic                         done_o,
  output logic                         fail_o
);

  localparam int unsigned BIN_W = $clog2(TAPS);
  localparam int unsigned INDEX_W = BIN_W + 1;
  // The running sum only has to reach H, at most 2^20. A carry out of it means the bins hold
  // more than H hits, which is kept as a flag so the adders stay short.
  localparam int unsigned TOTAL_W = HIST_W + 1;
  localparam int unsigned NUM_W = TOTAL_W + 1;
  localparam int unsigned SCALE_W = NUM_W + CAL_LOG_MIN - 7;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_LOG_LSB = 8;
  localparam logic [CAL_LOG_W-1:0] LOG_MIN = CAL_LOG_W'(CAL_LOG_MIN);
  localparam logic [CAL_LOG_W-1:0] LOG_MAX = CAL_LOG_W'(CAL_LOG_MAX);
  localparam logic [INDEX_W-1:0] LAST_BIN = INDEX_W'(TAPS - 1);
  localparam logic [INDEX_W-1:0] FLUSH_LAST = INDEX_W'(2);
  // The sweep state lasts until the last bin's sums are registered, 2 cycles after its read.
  localparam logic [INDEX_W-1:0] SWEEP_LAST = INDEX_W'(TAPS + 1);
  // The entry is num * 2^16 / 2^(k+1). Scaling num up by 2^(CAL_LOG_MIN - 7) first turns that
  // into one right shift by k - (CAL_LOG_MIN - 2), at least 2.
  localparam int unsigned SCALE_UP = CAL_LOG_MIN - 7;
  localparam logic [CAL_LOG_W-1:0] SHIFT_BASE = CAL_LOG_W'(CAL_LOG_MIN - 2);
  localparam logic [COUNTER_W-1:0] COUNTER_TOP = '1;
  // CAL_MAXBIN is a width in T/65536, so a bin is too wide when h * 2^16 > CAL_MAXBIN * H.
  localparam int unsigned LIMIT_W = COUNTER_W + CAL_LOG_MAX;

  kt_cal_state_e                   state_q;
  kt_cal_state_e                   state_d;
  logic            [     CH_W-1:0] channel_q;
  logic            [     CH_W-1:0] channel_d;
  logic            [  INDEX_W-1:0] index_q;
  logic            [  INDEX_W-1:0] index_d;
  logic            [CAL_LOG_W-1:0] log_q;
  logic            [CAL_LOG_W-1:0] log_d;
  logic            [  LIMIT_W-1:0] limit_q;
  logic            [  LIMIT_W-1:0] limit_d;
  logic            [   HIST_W-1:0] count_q;
  logic            [   HIST_W-1:0] count_d;
  logic            [COUNTER_W-1:0] elapsed_q;
  logic            [COUNTER_W-1:0] elapsed_d;
  logic            [COUNTER_W-1:0] since_q;
  logic            [COUNTER_W-1:0] since_d;
  logic                            enable_q;
  logic                            first_q;
  logic                            first_d;
  logic                            overrange_q;
  logic                            overrange_d;
  kt_cal_outcome_e                 outcome_q;
  kt_cal_outcome_e                 outcome_d;
  logic            [   NUM_CH-1:0] failed_q;
  logic            [   NUM_CH-1:0] failed_d;
  logic                            done_q;
  logic                            fail_q;

  // settings
  logic                            enable;
  logic            [CAL_LOG_W-1:0] log_setting;
  logic            [CAL_LOG_W-1:0] log_clamped;
  logic            [     HIST_W:0] hits;

  assign enable = global_cfg_i.cal_ctrl[CTRL_ENABLE_BIT];
  assign log_setting = global_cfg_i.cal_ctrl[CTRL_LOG_LSB+:CAL_LOG_W];
  assign log_clamped = log_setting < LOG_MIN ? LOG_MIN : log_setting > LOG_MAX ? LOG_MAX
                                                                            : log_setting;
  assign hits = (HIST_W + 1)'(1) << log_q;

  // next running channel in turn
  logic [CH_W-1:0] search_base;
  logic [CH_W-1:0] next_channel;
  logic            any_running;

  assign search_base = (outcome_q == OUTCOME_NONE) ? '0 : channel_q + CH_W'(1);

  always_comb begin
    next_channel = search_base;
    any_running  = 1'b0;
    for (int step = NUM_CH - 1; step >= 0; step--) begin
      if (running_i[search_base+CH_W'(step)]) begin
        next_channel = search_base + CH_W'(step);
        any_running  = 1'b1;
      end
    end
  end

  // start, end and hit conditions
  logic start;
  logic abandon;
  logic timeout;
  logic collect;
  logic hit;
  logic last_hit;
  logic hit_overrange;
  logic run_stop;
  logic gathering;

  assign start = (state_q == CAL_IDLE) && enable && any_running
              && (first_q || (enable && !enable_q) || since_q >= global_cfg_i.cal_interval);
  assign gathering = (state_q == CAL_CLEAR) || (state_q == CAL_COLLECT);
  assign abandon = (state_q != CAL_IDLE) && (cal_abort_i[channel_q] || !running_i[channel_q]);
  assign timeout = gathering && (elapsed_q >= global_cfg_i.cal_timeout);
  assign run_stop = abandon || timeout;
  assign collect = (state_q == CAL_COLLECT) && !run_stop;
  assign hit = collect && cal_valid_i[channel_q] && cal_hit_i[channel_q];
  assign last_hit = hit && (count_q == HIST_W'(hits - 1'b1));
  assign hit_overrange = cal_code_i[channel_q][BIN_W];

  // histogram update, read in the cycle after the hit and written two cycles later
  logic              hit_read_q;
  logic              hit_wait_q;
  logic              hit_write_q;
  logic [ BIN_W-1:0] hit_read_bin_q;
  logic [ BIN_W-1:0] hit_wait_bin_q;
  logic [ BIN_W-1:0] hit_write_bin_q;
  logic [HIST_W-1:0] hit_bin_q;

  // sweep pipeline: read, data, sums, table write
  logic              sweep_read;
  logic              sweep_data_q;
  logic              sweep_sum_q;
  logic              sweep_write_q;
  logic [ BIN_W-1:0] sweep_data_bin_q;
  logic [ BIN_W-1:0] sweep_sum_bin_q;
  logic [ BIN_W-1:0] sweep_write_bin_q;
  logic [HIST_W-1:0] bin_q;

  // histogram port
  logic              hist_en;
  logic              hist_we;
  logic [ BIN_W-1:0] hist_addr;
  logic [HIST_W-1:0] hist_wdata;
  logic [HIST_W-1:0] hist_rdata;
  logic              clear_write;

  assign clear_write = state_q == CAL_CLEAR;
  assign sweep_read  = (state_q == CAL_SWEEP) && (index_q <= LAST_BIN);

  always_comb begin
    hist_en    = 1'b0;
    hist_we    = 1'b0;
    hist_addr  = '0;
    hist_wdata = '0;
    if (clear_write) begin
      hist_en   = 1'b1;
      hist_we   = 1'b1;
      hist_addr = BIN_W'(index_q);
    end else if (hit_read_q) begin
      hist_en   = 1'b1;
      hist_addr = hit_read_bin_q;
    end else if (hit_write_q) begin
      hist_en    = 1'b1;
      hist_we    = 1'b1;
      hist_addr  = hit_write_bin_q;
      hist_wdata = hit_bin_q + HIST_W'(1);
    end else if (sweep_read) begin
      hist_en   = 1'b1;
      hist_addr = BIN_W'(index_q);
    end
  end

  kt_ram_1p #(
    .DEPTH(TAPS),
    .WIDTH(HIST_W)
  ) u_histogram (
    .clk_i  (clk_i),
    .en_i   (hist_en),
    .we_i   (hist_we),
    .addr_i (hist_addr),
    .wdata_i(hist_wdata),
    .rdata_o(hist_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_read_q    <= 1'b0;
      hit_wait_q    <= 1'b0;
      hit_write_q   <= 1'b0;
      sweep_data_q  <= 1'b0;
      sweep_sum_q   <= 1'b0;
      sweep_write_q <= 1'b0;
    end else begin
      hit_read_q    <= hit && !hit_overrange;
      hit_wait_q    <= hit_read_q && !run_stop;
      hit_write_q   <= hit_wait_q && !run_stop;
      sweep_data_q  <= sweep_read && !run_stop;
      sweep_sum_q   <= sweep_data_q && !run_stop;
      sweep_write_q <= sweep_sum_q && !run_stop;
    end
  end

  always_ff @(posedge clk_i) begin
    hit_read_bin_q    <= cal_code_i[channel_q][BIN_W-1:0];
    hit_wait_bin_q    <= hit_read_bin_q;
    hit_write_bin_q   <= hit_wait_bin_q;
    sweep_data_bin_q  <= BIN_W'(index_q);
    sweep_sum_bin_q   <= sweep_data_bin_q;
    sweep_write_bin_q <= sweep_sum_bin_q;
    if (hit_wait_q) begin
      hit_bin_q <= hist_rdata;
    end
    if (sweep_data_q) begin
      bin_q <= hist_rdata;
    end
  end

  // running sums and checks
  logic [TOTAL_W-1:0] cum_q;
  logic [TOTAL_W-1:0] cum_d;
  logic               excess_q;
  logic               excess_d;
  logic [  NUM_W-1:0] num_q;
  logic [  NUM_W-1:0] num_d;
  logic               seen_q;
  logic               seen_d;
  logic               hole_q;
  logic               hole_d;
  logic               gap_q;
  logic               gap_d;
  logic               wide_q;
  logic               wide_d;
  logic [  BIN_W-1:0] top_q;
  logic [  BIN_W-1:0] top_d;
  logic [  NUM_W-1:0] top_num_q;
  logic [  NUM_W-1:0] top_num_d;
  logic [ HIST_W-1:0] top_bin_q;
  logic [ HIST_W-1:0] top_bin_d;
  logic               bin_filled;

  assign bin_filled = bin_q != '0;

  always_comb begin
    cum_d     = cum_q;
    excess_d  = excess_q;
    num_d     = num_q;
    seen_d    = seen_q;
    hole_d    = hole_q;
    gap_d     = gap_q;
    wide_d    = wide_q;
    top_d     = top_q;
    top_num_d = top_num_q;
    top_bin_d = top_bin_q;
    if (start) begin
      cum_d    = '0;
      excess_d = 1'b0;
      seen_d   = 1'b0;
      hole_d   = 1'b0;
      gap_d    = 1'b0;
      wide_d   = 1'b0;
      top_d    = '0;
    end else if (sweep_sum_q) begin
      num_d             = {cum_q, 1'b0} + NUM_W'(bin_q);
      {excess_d, cum_d} = {1'b0, cum_q} + (TOTAL_W + 1)'(bin_q);
      excess_d          = excess_d || excess_q;
      if (bin_filled) begin
        seen_d    = 1'b1;
        hole_d    = 1'b0;
        gap_d     = gap_q || hole_q;
        top_d     = sweep_sum_bin_q;
        top_num_d = num_d;
        top_bin_d = bin_q;
      end else if (seen_q) begin
        hole_d = 1'b1;
      end
      wide_d = wide_q || (LIMIT_W'({bin_q, FRAC_W'(0)}) > limit_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cum_q    <= '0;
      excess_q <= 1'b0;
      seen_q   <= 1'b0;
      hole_q   <= 1'b0;
      gap_q    <= 1'b0;
      wide_q   <= 1'b0;
      top_q    <= '0;
    end else begin
      cum_q    <= cum_d;
      excess_q <= excess_d;
      seen_q   <= seen_d;
      hole_q   <= hole_d;
      gap_q    <= gap_d;
      wide_q   <= wide_d;
      top_q    <= top_d;
    end
  end

  always_ff @(posedge clk_i) begin
    num_q     <= num_d;
    top_num_q <= top_num_d;
    top_bin_q <= top_bin_d;
  end

  // table entry
  logic [  SCALE_W-1:0] scaled;
  logic [CAL_LOG_W-1:0] shift;
  logic [  SCALE_W-1:0] entry;

  assign scaled        = {num_q, SCALE_UP'(0)};
  assign shift         = log_q - SHIFT_BASE;
  assign entry         = scaled >> shift;

  assign channel_o     = channel_q;
  assign table_write_o = sweep_write_q;
  assign table_code_o  = sweep_write_bin_q;
  assign table_data_o  = entry[TABLE_W-1:0];

  // verdict
  kt_cal_outcome_e verdict_q;
  kt_cal_outcome_e verdict;

  always_comb begin
    if (overrange_q) begin
      verdict = OUTCOME_RANGE;
    end else if (excess_q || (cum_q != TOTAL_W'(hits))) begin
      verdict = OUTCOME_TOTAL;
    end else if (gap_q) begin
      verdict = OUTCOME_GAP;
    end else if (wide_q) begin
      verdict = OUTCOME_WIDE;
    end else begin
      verdict = OUTCOME_SWAPPED;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == CAL_DECIDE) begin
      verdict_q <= verdict;
    end
  end

  assign swap_o     = (state_q == CAL_END) && !abandon && (verdict_q == OUTCOME_SWAPPED);
  assign swap_top_o = top_q;

  // run state
  always_comb begin
    state_d     = state_q;
    channel_d   = channel_q;
    index_d     = index_q;
    log_d       = log_q;
    limit_d     = limit_q;
    count_d     = count_q;
    overrange_d = overrange_q;
    outcome_d   = outcome_q;
    failed_d    = failed_q;
    elapsed_d   = (elapsed_q == COUNTER_TOP) ? elapsed_q : elapsed_q + 1'b1;
    since_d     = (since_q == COUNTER_TOP) ? since_q : since_q + 1'b1;
    first_d     = enable && (first_q || !enable_q);

    unique case (state_q)
      CAL_IDLE: begin
        if (start) begin
          state_d     = CAL_CLEAR;
          channel_d   = next_channel;
          index_d     = '0;
          log_d       = log_clamped;
          limit_d     = LIMIT_W'(global_cfg_i.cal_maxbin) << log_clamped;
          count_d     = '0;
          overrange_d = 1'b0;
          elapsed_d   = COUNTER_W'(1);
          since_d     = COUNTER_W'(1);
          first_d     = 1'b0;
        end
      end
      CAL_CLEAR: begin
        index_d = index_q + 1'b1;
        if (index_q == LAST_BIN) begin
          state_d = CAL_COLLECT;
        end
      end
      CAL_COLLECT: begin
        if (hit) begin
          count_d     = count_q + 1'b1;
          overrange_d = overrange_q || hit_overrange;
        end
        if (last_hit) begin
          state_d = CAL_FLUSH;
          index_d = '0;
        end
      end
      CAL_FLUSH: begin
        index_d = index_q + 1'b1;
        if (index_q == FLUSH_LAST) begin
          state_d = CAL_SWEEP;
          index_d = '0;
        end
      end
      CAL_SWEEP: begin
        index_d = index_q + 1'b1;
        if (index_q == SWEEP_LAST) begin
          state_d = CAL_DECIDE;
        end
      end
      CAL_DECIDE: begin
        state_d = CAL_END;
      end
      CAL_END: begin
        state_d             = CAL_IDLE;
        outcome_d           = verdict_q;
        failed_d[channel_q] = verdict_q != OUTCOME_SWAPPED;
      end
      default: begin
        state_d = CAL_IDLE;
      end
    endcase

    // An abandonment overrides everything, even the swap in the run's last cycle.
    if (abandon) begin
      state_d   = CAL_IDLE;
      outcome_d = OUTCOME_ABANDONED;
      failed_d  = failed_q;
    end else if (timeout) begin
      state_d             = CAL_IDLE;
      outcome_d           = OUTCOME_TIMEOUT;
      failed_d[channel_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= CAL_IDLE;
      channel_q   <= '0;
      index_q     <= '0;
      log_q       <= LOG_MIN;
      limit_q     <= '0;
      count_q     <= '0;
      elapsed_q   <= '0;
      since_q     <= '0;
      enable_q    <= 1'b0;
      first_q     <= 1'b0;
      overrange_q <= 1'b0;
      outcome_q   <= OUTCOME_NONE;
      failed_q    <= '0;
      done_q      <= 1'b0;
      fail_q      <= 1'b0;
    end else begin
      state_q <= state_d;
      channel_q <= channel_d;
      index_q <= index_d;
      log_q <= log_d;
      limit_q <= limit_d;
      count_q <= count_d;
      elapsed_q <= elapsed_d;
      since_q <= since_d;
      enable_q <= enable;
      first_q <= first_d;
      overrange_q <= overrange_d;
      outcome_q <= outcome_d;
      failed_q <= failed_d;
      done_q <= (state_q == CAL_END) && !abandon && (verdict_q == OUTCOME_SWAPPED);
      fail_q <= !abandon && (timeout || ((state_q == CAL_END) && (verdict_q != OUTCOME_SWAPPED)));
    end
  end

  // outputs
  always_comb begin
    cal_want_o            = '0;
    cal_want_o[channel_q] = state_q == CAL_COLLECT;
  end

  assign busy_o    = state_q != CAL_IDLE;
  assign outcome_o = outcome_q;
  assign failed_o  = failed_q;
  assign done_o    = done_q;
  assign fail_o    = fail_q;

  logic unused_settings;
  assign unused_settings = ^{global_cfg_i.ftb, global_cfg_i.cal_ctrl[31:CTRL_LOG_LSB+CAL_LOG_W],
                             global_cfg_i.cal_ctrl[CTRL_LOG_LSB-1:CTRL_ENABLE_BIT+1],
                             global_cfg_i.stream_base, global_cfg_i.stream_size,
                             global_cfg_i.stream_wm, global_cfg_i.result_base,
                             global_cfg_i.result_size, global_cfg_i.result_wm,
                             global_cfg_i.dma_ctrl};

  // histogram port: one access per cycle, and hits far enough apart for the update
  logic [3:0] hist_requests;

  assign hist_requests = {clear_write, hit_read_q, hit_write_q, sweep_read};

  `KT_ASSERT(one_histogram_access, $onehot0(hist_requests))
  `KT_ASSUME(hits_spaced, hit |=> !hit [* 3])

  // every table built is monotonic and spans exactly one period
  logic [SCALE_W-1:0] previous_entry_q;

  always_ff @(posedge clk_i) begin
    if (sweep_write_q) begin
      previous_entry_q <= entry;
    end
  end

  // verilog_format: off
  `KT_ASSERT(table_monotonic,
             sweep_write_q && (sweep_write_bin_q != '0) |-> entry >= previous_entry_q)
  `KT_ASSERT(table_one_period,
             swap_o |-> (top_num_q + NUM_W'(top_bin_q)) == (NUM_W'(2) << log_q))
  // verilog_format: on
  `KT_ASSERT(want_one_channel, $onehot0(cal_want_o))
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_want_check
    `KT_ASSERT(want_running, cal_want_o[ch] |-> $past(running_i[ch]))
  end
  `KT_ASSERT_KNOWN(state_known, state_q)

endmodule
