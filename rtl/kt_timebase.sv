`include "kt_assert.svh"

// Coarse counter and the four channel schedulers. After reset the disarm outputs
// stay high for one more cycle and no arm goes out for FE_LATENCY + 1 cycles,
// because the macros keep any arm they held when the block was reset.
module kt_timebase
  import kt_pkg::*;
#(
  parameter int unsigned                FE_LATENCY    = FE_LATENCY_DEFAULT,
  parameter logic        [COARSE_W-1:0] COARSE_PRESET = '0
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  kt_ch_cfg_t [  NUM_CH-1:0] shadow_cfg_i,
  input  kt_ch_cfg_t [  NUM_CH-1:0] active_cfg_i,
  input  logic                      commit_valid_i,
  input  kt_commit_t                commit_i,
  output logic       [  NUM_CH-1:0] switch_o,
  output logic       [COARSE_W-1:0] coarse_o,
  output logic       [  NUM_CH-1:0] fe_arm_o,
  output logic       [  NUM_CH-1:0] fe_fall_o,
  output logic       [  NUM_CH-1:0] fe_cal_o,
  output logic       [  NUM_CH-1:0] fe_disarm_o,
  output logic       [  NUM_CH-1:0] tag_valid_o,
  output kt_tag_t    [  NUM_CH-1:0] tag_o,
  input  logic       [  NUM_CH-1:0] response_i,
  input  logic       [  NUM_CH-1:0] fe_empty_i,
  input  logic       [  NUM_CH-1:0] cal_want_i,
  input  logic       [  NUM_CH-1:0] cal_quiet_i,
  output logic       [  NUM_CH-1:0] cal_armed_o,
  output logic       [  NUM_CH-1:0] cal_abort_o,
  input  logic       [  NUM_CH-1:0] trig_valid_i,
  input  kt_tag_t    [  NUM_CH-1:0] trig_tag_i
);

  // One spare count keeps the window compare meaningful at FE_LATENCY 0.
  localparam int unsigned WINDOW_W = $clog2(FE_LATENCY + 3);
  localparam logic [WINDOW_W-1:0] WINDOW_LEN = WINDOW_W'(FE_LATENCY + 1);
  localparam int unsigned COARSE_LOW_W = COARSE_W / 2;
  localparam int unsigned COARSE_HIGH_W = COARSE_W - COARSE_LOW_W;
  localparam logic [COARSE_LOW_W-1:0] COARSE_LOW_ALMOST = {{(COARSE_LOW_W - 1) {1'b1}}, 1'b0};

  logic [ COARSE_LOW_W-1:0]                 coarse_low_q;
  logic [COARSE_HIGH_W-1:0]                 coarse_high_q;
  logic                                     coarse_carry_q;
  logic [     COARSE_W-1:0]                 coarse_q;
  logic                                     reset_disarm_q;
  logic [     WINDOW_W-1:0]                 window_q;
  logic                                     window_next;
  logic [       NUM_CH-1:0]                 channel_disarm;
  logic                                     slot_next;

  // each channel's own schedule, seen by the channels that follow it
  logic [       NUM_CH-1:0]                 sched_tick;
  logic [       NUM_CH-1:0]                 sched_boundary;
  logic [       NUM_CH-1:0][GATE_IDX_W-1:0] sched_gate;
  logic [       NUM_CH-1:0][    TICK_W-1:0] sched_tick_count;
  logic [       NUM_CH-1:0]                 sched_span;
  logic [       NUM_CH-1:0]                 sched_root;
  logic [       NUM_CH-1:0]                 sched_join;
  logic [       NUM_CH-1:0]                 sched_new;
  logic [       NUM_CH-1:0]                 sched_stop;
  logic [       NUM_CH-1:0]                 sched_own;
  logic [       NUM_CH-1:0]                 sched_follow;
  logic [       NUM_CH-1:0]                 sched_leaving;
  logic [       NUM_CH-1:0]                 sched_joining;
  logic [       NUM_CH-1:0][      CH_W-1:0] sched_target;

  // the macros' empty flags, in step with kt_capture's response
  logic [       NUM_CH-1:0]                 response_empty_q;

  // time interval primaries and the channels they trigger
  logic [       NUM_CH-1:0]                 ti_primary;
  logic [       NUM_CH-1:0][      CH_W-1:0] partner;
  logic [       NUM_CH-1:0]                 ti_partner;

  // Coarse count in two halves. The carry into the upper half is registered a cycle ahead,
  // when the lower half is one below all ones, so no carry chain spans all 48 bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_low_q   <= COARSE_PRESET[COARSE_LOW_W-1:0];
      coarse_high_q  <= COARSE_PRESET[COARSE_W-1:COARSE_LOW_W];
      coarse_carry_q <= COARSE_PRESET[COARSE_LOW_W-1:0] == '1;
    end else begin
      coarse_low_q   <= coarse_low_q + 1'b1;
      coarse_high_q  <= coarse_high_q + COARSE_HIGH_W'(coarse_carry_q);
      coarse_carry_q <= coarse_low_q == COARSE_LOW_ALMOST;
    end
  end

  assign coarse_q = {coarse_high_q, coarse_low_q};
  assign coarse_o = coarse_q;

  // reset window, counting down from FE_LATENCY + 1 in cycle COARSE_PRESET
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_disarm_q <= 1'b1;
      window_q       <= WINDOW_LEN;
    end else begin
      reset_disarm_q <= 1'b0;
      if (window_q != '0) begin
        window_q <= window_q - 1'b1;
      end
    end
  end

  assign window_next = window_q > WINDOW_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_empty_q <= '0;
    end else begin
      response_empty_q <= fe_empty_i;
    end
  end

  // the next cycle is a calibration slot
  assign slot_next = coarse_low_q[CAL_SLOT_W-1:0] == '1;

  always_comb begin
    ti_partner = '0;
    for (int primary = 0; primary < NUM_CH; primary++) begin
      if (ti_primary[primary]) begin
        ti_partner[partner[primary]] = 1'b1;
      end
    end
  end

  // channels
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel
    kt_timebase_ch #(
      .FE_LATENCY(FE_LATENCY),
      .CHANNEL   (CH_W'(ch))
    ) u_channel (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .window_next_i     (window_next),
      .slot_next_i       (slot_next),
      .shadow_cfg_i      (shadow_cfg_i[ch]),
      .commit_i          (commit_valid_i && commit_i.mask[ch]),
      .commit_epoch_i    (commit_i.epoch),
      .response_i        (response_i[ch]),
      .response_empty_i  (response_empty_q[ch]),
      .cal_want_i        (cal_want_i[ch]),
      .cal_quiet_i       (cal_quiet_i[ch]),
      .trig_valid_i      (trig_valid_i[ch]),
      .trig_tag_i        (trig_tag_i[ch]),
      .sched_tick_i      (sched_tick),
      .sched_boundary_i  (sched_boundary),
      .sched_gate_i      (sched_gate),
      .sched_tick_count_i(sched_tick_count),
      .sched_span_i      (sched_span),
      .sched_root_i      (sched_root),
      .sched_join_i      (sched_join),
      .sched_new_i       (sched_new),
      .sched_stop_i      (sched_stop),
      .sched_own_i       (sched_own),
      .sched_follow_i    (sched_follow),
      .sched_leaving_i   (sched_leaving),
      .sched_joining_i   (sched_joining),
      .sched_target_i    (sched_target),
      .sched_partner_i   (partner),
      .ti_partner_i      (ti_partner[ch]),
      .sched_tick_o      (sched_tick[ch]),
      .sched_boundary_o  (sched_boundary[ch]),
      .sched_gate_o      (sched_gate[ch]),
      .sched_tick_count_o(sched_tick_count[ch]),
      .sched_span_o      (sched_span[ch]),
      .sched_root_o      (sched_root[ch]),
      .sched_join_o      (sched_join[ch]),
      .sched_new_o       (sched_new[ch]),
      .sched_stop_o      (sched_stop[ch]),
      .sched_own_o       (sched_own[ch]),
      .sched_follow_o    (sched_follow[ch]),
      .sched_leaving_o   (sched_leaving[ch]),
      .sched_joining_o   (sched_joining[ch]),
      .sched_target_o    (sched_target[ch]),
      .ti_primary_o      (ti_primary[ch]),
      .partner_o         (partner[ch]),
      .switch_o          (switch_o[ch]),
      .arm_o             (fe_arm_o[ch]),
      .fall_o            (fe_fall_o[ch]),
      .cal_o             (fe_cal_o[ch]),
      .disarm_o          (channel_disarm[ch]),
      .cal_armed_o       (cal_armed_o[ch]),
      .cal_abort_o       (cal_abort_o[ch]),
      .tag_valid_o       (tag_valid_o[ch]),
      .tag_o             (tag_o[ch])
    );
  end

  assign fe_disarm_o = {NUM_CH{reset_disarm_q}} | channel_disarm;

  // The switch reads the shadow copy, which kt_regs holds while the commit is pending.
  logic unused_inputs;
  assign unused_inputs = ^{active_cfg_i, commit_i.globals};

  // front-end outputs
  `KT_ASSERT(no_arm_in_window, window_q != '0 |-> fe_arm_o == '0)
  `KT_ASSERT_KNOWN(arm_known, {fe_arm_o, fe_disarm_o})
  `KT_ASSERT_KNOWN(tag_valid_known, {tag_valid_o, switch_o})
  `KT_ASSERT_KNOWN(cal_known, {fe_cal_o, cal_armed_o, cal_abort_o})
  `KT_ASSERT(cal_with_arm, (fe_cal_o & ~fe_arm_o) == '0)

endmodule
