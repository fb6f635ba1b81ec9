// Cover points of the test plan, bound into kt_top and read from the coverage data
module kt_cover
  import kt_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_n,

  input logic                          psel_i,
  input logic                          penable_i,
  input logic                          pready_o,
  input logic                          pslverr_o,
  input logic                          irq_o,

  input logic                          awvalid_o,
  input logic                          awready_i,
  input logic        [            7:0] awlen_o,
  input logic                          wvalid_o,
  input logic                          wready_i,
  input logic                          bvalid_i,
  input logic                          bready_o,
  input logic        [            1:0] bresp_i,

  input logic        [     NUM_CH-1:0] fe_arm_o,
  input logic        [     NUM_CH-1:0] fe_cal_o,
  input logic        [     NUM_CH-1:0] fe_disarm_o,
  input logic        [     NUM_CH-1:0] fe_valid_i,
  input logic        [     NUM_CH-1:0] fe_empty_i,

  input logic        [   COARSE_W-1:0] coarse,
  input logic                          commit_valid,
  input kt_commit_t                    commit,
  input kt_ch_cfg_t  [     NUM_CH-1:0] active_cfg,
  input logic        [     NUM_CH-1:0] cap_valid,
  input kt_cap_t     [     NUM_CH-1:0] cap,
  input logic        [     NUM_CH-1:0] lookup_valid,
  input kt_cal_status_t                cal_status,
  input logic                          cal_done,
  input logic                          cal_fail,
  input logic        [     NUM_CH-1:0] stamp_valid,
  input logic                          stream_valid,
  input kt_srec_t                      stream_rec,
  input logic        [     NUM_CH-1:0] trig_valid,
  input logic        [     NUM_CH-1:0] no_signal,
  input logic                          result_valid,
  input kt_result_t                    result,
  input kt_ring_regs_t [          1:0] ring_regs,
  input logic        [            1:0] ring_wm,
  input logic        [            1:0] ring_ovf,
  input logic                          dma_err
);

  localparam int unsigned BURSTS_W = 4;
  localparam int unsigned ARMS_W = 4;

  // per-channel history
  logic [NUM_CH-1:0]                  counted_q;
  logic [NUM_CH-1:0][COUNT_TOP_W-1:0] count_top_q;
  logic [NUM_CH-1:0][ARMS_W-1:0]      arms_q;
  logic [NUM_CH-1:0]                  cal_arm_q;
  logic [NUM_CH-1:0]                  bank_q;
  logic [NUM_CH-1:0]                  lookup_q;
  logic                               stream_high_q;
  logic                               rst_n_q;
  logic [BURSTS_W-1:0]                bursts_q;
  logic [31:0]                        old_head_q;
  logic [NUM_CH-1:0][EPOCH_W-1:0]     switch_epoch_q;

  logic [NUM_CH-1:0]                  count_carry;
  logic [NUM_CH-1:0]                  count_wrap;
  logic [NUM_CH-1:0]                  arms_out;
  logic [NUM_CH-1:0]                  cal_disarm;
  logic [NUM_CH-1:0]                  empty_responses;
  logic [NUM_CH-1:0]                  spacing;
  logic [NUM_CH-1:0]                  by_stop;
  logic [NUM_CH-1:0]                  raw_stamps;
  logic [NUM_CH-1:0]                  bank_flip;
  logic [NUM_CH-1:0]                  triggered;
  logic [NUM_CH-1:0]                  trig_older;
  logic [NUM_CH-1:0]                  trig_streamed;
  logic [NUM_CH-1:0]                  pulse_fast;
  logic                               pulse_fast_result;
  logic                               total_partner_result;
  logic                               aw_taken;
  logic                               b_taken;
  logic                               apb_done;
  logic                               unused_fields;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      automatic logic [COUNT_TOP_W-1:0] top = cap[ch].count[COUNT_W-1:GRAY_W];
      automatic logic stamp = cap_valid[ch] && cap[ch].kind == REC_STAMP;
      count_carry[ch]     = stamp && counted_q[ch] && top != count_top_q[ch];
      count_wrap[ch]      = count_carry[ch] && top == '0 && count_top_q[ch] == '1;
      arms_out[ch]        = arms_q[ch] != '0;
      cal_disarm[ch]      = fe_disarm_o[ch] && cal_arm_q[ch];
      empty_responses[ch] = fe_valid_i[ch] && fe_empty_i[ch];
      spacing[ch]         = cap_valid[ch] && cap[ch].spacing;
      by_stop[ch]         = cap_valid[ch] && cap[ch].by_stop;
      raw_stamps[ch]      = stamp_valid[ch] && active_cfg[ch].enable
                         && active_cfg[ch].mode == MODE_RAW;
      bank_flip[ch]       = cal_status.bank[ch] != bank_q[ch];
    end
  end

  // channels that take triggered arms, and triggered captures
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      automatic logic trig_stamp = cap_valid[ch] && cap[ch].kind == REC_STAMP && cap[ch].tag.kind == TAG_TRIG;
      automatic logic [EPOCH_W-1:0] own_age = cap[ch].tag.epoch - switch_epoch_q[ch];
      automatic logic [EPOCH_W-1:0] partner_age = cap[ch].tag.epoch - switch_epoch_q[active_cfg[ch].partner];
      triggered[ch] = active_cfg[ch].enable
                   && (active_cfg[ch].mode == MODE_PULSE
                       || (active_cfg[ch].mode == MODE_TOTAL && active_cfg[ch].arm_source == ARM_PARTNER));
      for (int other = 0; other < NUM_CH; other++) begin
        if (other != ch && active_cfg[other].enable && active_cfg[other].mode == MODE_TI
            && active_cfg[other].partner == CH_W'(ch))
          triggered[ch] = 1'b1;
      end
      trig_older[ch]    = trig_stamp && (own_age[EPOCH_W-1] || partner_age[EPOCH_W-1]);
      trig_streamed[ch] = trig_stamp && cap[ch].tag.stream;
      pulse_fast[ch]    = active_cfg[ch].mode == MODE_PULSE && active_cfg[ch].sample <= SAMPLE_W'(192);
    end
  end

  assign pulse_fast_result    = result_valid && result.header.kind == RESULT_GATE
                             && result.header.mode == MODE_PULSE && !result.header.flags.no_data
                             && pulse_fast[result.header.channel];
  assign total_partner_result = result_valid && result.header.kind == RESULT_GATE
                             && result.header.mode == MODE_TOTAL && result.header.flags.no_signal
                             && active_cfg[result.header.channel].arm_source == ARM_PARTNER;

  assign aw_taken    = awvalid_o && awready_i;
  assign b_taken     = bvalid_i && bready_o;
  assign apb_done    = psel_i && penable_i && pready_o;

  // only some fields of the records and settings are covered
  assign unused_fields = ^{commit, cal_status, stream_rec, result, ring_regs};

  always_ff @(posedge clk_i) begin
    rst_n_q  <= rst_n;
    bank_q   <= cal_status.bank;
    lookup_q <= lookup_valid;
    if (!rst_n) begin
      counted_q     <= '0;
      count_top_q   <= '0;
      arms_q        <= '0;
      cal_arm_q     <= '0;
      stream_high_q <= 1'b0;
      bursts_q      <= '0;
      old_head_q    <= '0;
      switch_epoch_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (cap_valid[ch] && cap[ch].kind == REC_STAMP) begin
          counted_q[ch]   <= 1'b1;
          count_top_q[ch] <= cap[ch].count[COUNT_W-1:GRAY_W];
        end
        if (fe_arm_o[ch] && !fe_valid_i[ch]) arms_q[ch] <= arms_q[ch] + 1'b1;
        else if (fe_valid_i[ch] && !fe_arm_o[ch] && arms_out[ch]) arms_q[ch] <= arms_q[ch] - 1'b1;
        if (fe_arm_o[ch] && fe_cal_o[ch]) cal_arm_q[ch] <= 1'b1;
        else if (fe_valid_i[ch]) cal_arm_q[ch] <= 1'b0;
        if (cap_valid[ch] && cap[ch].tag.epoch_switch) switch_epoch_q[ch] <= cap[ch].tag.epoch;
      end
      if (stream_valid) stream_high_q <= stream_rec.time_stamp[TS_W-1];
      if (aw_taken && !b_taken) bursts_q <= bursts_q + 1'b1;
      else if (b_taken && !aw_taken && bursts_q != '0) bursts_q <= bursts_q - 1'b1;
      old_head_q <= ring_regs[RING_STREAM].old_head;
    end
  end

  // The reset points look at the first cycle of the internal reset, which also catches a pulse
  // on rst_ni shorter than a cycle, and at the history from before it, so they carry no disable.
  reset_with_arms_out : cover property (@(posedge clk_i) !rst_n && rst_n_q && |arms_out);
  reset_with_bursts_out : cover property (@(posedge clk_i) !rst_n && rst_n_q && bursts_q != '0);
  apb_first_cycle_after_reset : cover property (@(posedge clk_i) rst_n && !rst_n_q && psel_i);

  // capture and counts
  count_carry_32 : cover property (@(posedge clk_i) disable iff (!rst_n) |count_carry);
  count_wrap_48 : cover property (@(posedge clk_i) disable iff (!rst_n) |count_wrap);
  coarse_wrap : cover property (@(posedge clk_i) disable iff (!rst_n) coarse == '1);
  spacing_flag : cover property (@(posedge clk_i) disable iff (!rst_n) |spacing);
  empty_response : cover property (@(posedge clk_i) disable iff (!rst_n) |empty_responses);
  capture_by_stop : cover property (@(posedge clk_i) disable iff (!rst_n) |by_stop);
  stamps_same_cycle : cover property (@(posedge clk_i) disable iff (!rst_n)
      $countones(stamp_valid) >= 2);
  no_signal_raised : cover property (@(posedge clk_i) disable iff (!rst_n) |no_signal);
  triggered_arm : cover property (@(posedge clk_i) disable iff (!rst_n) |trig_valid);

  // commits and registers
  commit_all_channels : cover property (@(posedge clk_i) disable iff (!rst_n)
      commit_valid && &commit.mask);
  commit_globals : cover property (@(posedge clk_i) disable iff (!rst_n)
      commit_valid && commit.globals);
  apb_error : cover property (@(posedge clk_i) disable iff (!rst_n) apb_done && pslverr_o);
  irq_raised : cover property (@(posedge clk_i) disable iff (!rst_n) $rose(irq_o));

  // calibration
  cal_run_done : cover property (@(posedge clk_i) disable iff (!rst_n) cal_done);
  cal_fail_gap : cover property (@(posedge clk_i) disable iff (!rst_n)
      cal_fail && cal_status.outcome == OUTCOME_GAP);
  cal_fail_wide : cover property (@(posedge clk_i) disable iff (!rst_n)
      cal_fail && cal_status.outcome == OUTCOME_WIDE);
  cal_fail_timeout : cover property (@(posedge clk_i) disable iff (!rst_n)
      cal_fail && cal_status.outcome == OUTCOME_TIMEOUT);
  cal_abandoned : cover property (@(posedge clk_i) disable iff (!rst_n)
      cal_status.outcome == OUTCOME_ABANDONED && !$stable(cal_status.outcome));
  cal_arm_disarmed : cover property (@(posedge clk_i) disable iff (!rst_n) |cal_disarm);
  lookup_in_swap_cycle : cover property (@(posedge clk_i) disable iff (!rst_n)
      |(lookup_q & bank_flip));
  lookup_after_swap : cover property (@(posedge clk_i) disable iff (!rst_n)
      |(lookup_valid & bank_flip));

  // results
  result_recip : cover property (@(posedge clk_i) disable iff (!rst_n)
      result_valid && result.header.kind == RESULT_GATE && result.header.mode == MODE_RECIP);
  result_lsq : cover property (@(posedge clk_i) disable iff (!rst_n)
      result_valid && result.header.kind == RESULT_GATE && result.header.mode == MODE_LSQ);
  result_ratio : cover property (@(posedge clk_i) disable iff (!rst_n)
      result_valid && result.header.kind == RESULT_GATE && result.header.mode == MODE_RATIO);
  result_interval : cover property (@(posedge clk_i) disable iff (!rst_n)
      result_valid && result.header.kind == RESULT_GATE && result.header.mode == MODE_TI);
  result_pulse : cover property (@(posedge clk_i) disable iff (!rst_n)
      result_valid && result.header.kind == RESULT_GATE && result.header.mode == MODE_PULSE);
  result_total : cover property (@(posedge clk_i) disable iff (!rst_n)
      result_valid && result.header.kind == RESULT_GATE && result.header.mode == MODE_TOTAL);
  result_stats : cover property (@(posedge clk_i) disable iff (!rst_n)
      result_valid && result.header.kind == RESULT_STATS);
  raw_stamp : cover property (@(posedge clk_i) disable iff (!rst_n) |raw_stamps);
  result_partial : cover property (@(posedge clk_i) disable iff (!rst_n)
      result_valid && result.header.flags.partial);
  result_no_signal : cover property (@(posedge clk_i) disable iff (!rst_n)
      result_valid && result.header.flags.no_signal);
  result_no_data : cover property (@(posedge clk_i) disable iff (!rst_n)
      result_valid && result.header.flags.no_data);
  result_gap : cover property (@(posedge clk_i) disable iff (!rst_n)
      result_valid && result.header.flags.gap);
  result_ambiguous : cover property (@(posedge clk_i) disable iff (!rst_n)
      result_valid && result.header.flags.ambiguous);

  // record stream and rings
  stream_marker : cover property (@(posedge clk_i) disable iff (!rst_n)
      stream_valid && stream_rec.kind == SREC_MARKER);
  stream_status : cover property (@(posedge clk_i) disable iff (!rst_n)
      stream_valid && stream_rec.kind == SREC_STATUS);
  stream_across_wrap : cover property (@(posedge clk_i) disable iff (!rst_n)
      stream_valid && stream_high_q && !stream_rec.time_stamp[TS_W-1]);
  aw_stalled : cover property (@(posedge clk_i) disable iff (!rst_n) awvalid_o && !awready_i);
  w_stalled : cover property (@(posedge clk_i) disable iff (!rst_n) wvalid_o && !wready_i);
  burst_16 : cover property (@(posedge clk_i) disable iff (!rst_n) aw_taken && awlen_o == 8'd15);
  bursts_4_out : cover property (@(posedge clk_i) disable iff (!rst_n) bursts_q == BURSTS_W'(4));
  response_slverr : cover property (@(posedge clk_i) disable iff (!rst_n)
      b_taken && bresp_i == 2'b10);
  response_decerr : cover property (@(posedge clk_i) disable iff (!rst_n)
      b_taken && bresp_i == 2'b11);
  ring_error : cover property (@(posedge clk_i) disable iff (!rst_n) $rose(dma_err));
  ring_watermark : cover property (@(posedge clk_i) disable iff (!rst_n) |ring_wm);
  ring_overflow : cover property (@(posedge clk_i) disable iff (!rst_n) |ring_ovf);
  ring_changed : cover property (@(posedge clk_i) disable iff (!rst_n)
      rst_n_q && ring_regs[RING_STREAM].old_head != old_head_q);

  // triggered arms and the design review's R4 cases
  trig_older_epoch : cover property (@(posedge clk_i) disable iff (!rst_n) |trig_older);
  trig_stamp_streamed : cover property (@(posedge clk_i) disable iff (!rst_n) |trig_streamed);
  result_pulse_fast_tick : cover property (@(posedge clk_i) disable iff (!rst_n) pulse_fast_result);
  total_partner_no_signal : cover property (@(posedge clk_i) disable iff (!rst_n)
      total_partner_result);
  cal_run_beside_triggered : cover property (@(posedge clk_i) disable iff (!rst_n) cal_done && |triggered);

endmodule

bind kt_top kt_cover u_cover (.*);
