`include "kt_assert.svh"

// Gate sequencer of one channel.
// kt_seq_gate registers each record with its distance from the gate's opening stamp, and
// kt_seq_decide decides it in the next cycle and says when a switch record loads new settings.
// A closed gate leaves as a job, as regression samples to kt_lsq, or, in ratio mode, waits in a
// holding register for the partner's gate of the same index, or until the partner has passed it.
module kt_seq_ch
  import kt_pkg::*;
#(
  parameter int unsigned CHANNEL = 0
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic           [ NUM_CH-1:0]              stamp_valid_i,
  input  kt_stamp_t      [ NUM_CH-1:0]              stamp_i,
  input  logic           [ NUM_CH-1:0]              latest_seen_i,
  input  logic           [ NUM_CH-1:0][COUNT_W-1:0] latest_count_i,
  input  logic           [ NUM_CH-1:0][COUNT_W-1:0] latest_next_i,
  input  logic           [ NUM_CH-1:0]              latest_fall_i,
  input  kt_ch_cfg_t                                active_cfg_i,
  input  logic                                      active_switched_i,
  input  logic           [EPOCH_W-1:0]              active_epoch_i,
  input  logic           [ NUM_CH-1:0]              enable_i,
  input  logic           [ NUM_CH-1:0]              close_valid_i,
  input  kt_seq_close_t  [ NUM_CH-1:0]              close_i,
  output logic                                      close_valid_o,
  output kt_seq_close_t                             close_o,
  output logic                                      job_valid_o,
  output kt_fin_job_t                               job_o,
  output logic                                      held_valid_o,
  output logic           [EPOCH_W-1:0]              held_epoch_o,
  output logic                                      lsq_valid_o,
  output kt_lsq_sample_t                            lsq_sample_o,
  output kt_job_t                                   lsq_meta_o,
  output logic                                      trig_valid_o,
  output kt_tag_t                                   trig_tag_o,
  output logic           [   CH_W-1:0]              trig_channel_o,
  output logic                                      self_trig_valid_o,
  output kt_tag_t                                   self_trig_tag_o,
  output logic                                      cal_quiet_o,
  output logic                                      ti_waiting_o,
  output logic           [   CH_W-1:0]              ti_partner_o,
  output logic                                      pulse_ops_valid_o,
  output kt_pulse_ops_t                             pulse_ops_o,
  input  logic                                      pulse_ops_pop_i,
  output logic                                      release_o,
  output logic                                      no_signal_o
);

  // settings and epoch of the last switch
  typedef struct packed {
    kt_mode_e             mode;
    kt_arm_source_e       arm_source;
    logic                 fall_edge;
    logic [CH_W-1:0]      partner;
    logic [COARSE_W-1:0]  holdoff_negated;
    logic [EPOCH_W-1:0]   epoch;
    logic [FTB_W-1:0]     ftb;
    logic [NOMINAL_W-1:0] nominal;
    logic [BLOCK_W-1:0]   block;
  } loaded_t;

  localparam loaded_t LOADED_RESET = '{
      mode: MODE_RECIP,
      arm_source: ARM_OWN,
      fall_edge: 1'b0,
      partner: CH_W'(CHANNEL),
      holdoff_negated: '0,
      epoch: '0,
      ftb: FTB_RESET,
      nominal: NOMINAL_RESET,
      block: BLOCK_RESET
  };

  // record stages
  logic                             own_valid;
  kt_stamp_t                        own;
  logic                             entry_valid;
  kt_stamp_t                        entry;
  logic                             record_valid;
  kt_stamp_t                        record;
  logic                             current_uncal;
  logic                             current_clamp;
  logic             [  LSQ_T_W-1:0] sample_t;
  logic             [  LSQ_X_W-1:0] sample_x;

  // decision
  logic                             close;
  logic                             close_on_current;
  logic                             open_new;
  logic                             open_with_gap;
  logic                             add;
  logic                             reserve;
  logic                             switch_alone;
  kt_result_flags_t                 close_cause;
  logic                             load;
  logic                             stale_trig;
  logic                             by_partner;
  kt_mode_e                         active_mode;
  kt_mode_e                         switch_mode;
  kt_arm_source_e                   switch_arm_source;
  logic                             switch_fall_edge;
  logic             [     CH_W-1:0] switch_partner;

  // loaded settings and the closed gate
  loaded_t                          loaded_q;
  loaded_t                          loaded_d;
  kt_mode_e                         new_mode;
  logic                             several;
  kt_result_flags_t                 close_flags;
  kt_job_t                          gate_meta;
  kt_job_t                          closed_meta;

  // outputs by mode
  logic                             lsq_valid_d;
  kt_lsq_sample_t                   lsq_sample_d;
  logic                             new_valid;
  logic                             new_wait;
  kt_fin_job_t                      new_job;
  logic                             close_ticked;

  // time interval
  logic                             partner_valid;
  logic                             old_partner_valid;
  logic                             switch_record;
  logic                             partner_window;
  logic             [     CH_W-1:0] partner_active_q;
  logic                             total_active_q;
  logic             [HOLDOFF_W-1:0] holdoff_active_q;
  logic             [ COARSE_W-1:0] holdoff_negated_active_q;
  logic             [     CH_W-1:0] partner_stage1_q;
  logic             [     CH_W-1:0] partner_entry_q;
  logic             [ COARSE_W-1:0] interval_holdoff_negated;
  logic                             interval_start;
  logic                             interval_keep;
  logic                             interval_add;
  logic             [  LSQ_T_W-1:0] interval_t;
  logic             [  COUNT_W-1:0] interval_used;
  logic                             interval_any;
  logic             [SAMPLES_W-1:0] interval_ambiguous;
  logic             [     TS_W-1:0] interval_minimum;
  logic             [     TS_W-1:0] interval_maximum;
  logic                             interval_uncal;
  logic                             interval_clamp;

  // pulse width, and totalize gated by the partner's ticks
  logic                             pulse_trig_valid;
  kt_tag_t                          pulse_trig_tag;
  logic                             pulse_idle;
  logic                             partner_miss;
  logic                             total_trig_valid;
  kt_tag_t                          total_trig_tag;
  logic                             total_quiet;

  // stage 0
  assign own_valid = stamp_valid_i[CHANNEL];
  assign own       = stamp_i[CHANNEL];

  kt_seq_gate #(
    .CHANNEL(CHANNEL)
  ) u_gate (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .own_valid_i       (own_valid),
    .own_i             (own),
    .entry_valid_o     (entry_valid),
    .entry_o           (entry),
    .record_valid_o    (record_valid),
    .record_o          (record),
    .open_i            (open_new),
    .open_with_gap_i   (open_with_gap),
    .add_i             (add),
    .close_i           (close),
    .close_on_current_i(close_on_current),
    .reserve_i         (reserve),
    .switch_alone_i    (switch_alone),
    .cause_i           (close_cause),
    .loaded_mode_i     (loaded_q.mode),
    .loaded_epoch_i    (loaded_q.epoch),
    .loaded_ftb_i      (loaded_q.ftb),
    .loaded_nominal_i  (loaded_q.nominal),
    .loaded_block_i    (loaded_q.block),
    .current_uncal_o   (current_uncal),
    .current_clamp_o   (current_clamp),
    .sample_t_o        (sample_t),
    .sample_x_o        (sample_x),
    .several_o         (several),
    .meta_o            (gate_meta),
    .close_valid_o     (close_valid_o),
    .close_o           (close_o)
  );

  // stage 1
  kt_seq_decide #(
    .CHANNEL(CHANNEL)
  ) u_decide (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .record_valid_i     (record_valid),
    .record_i           (record),
    .partner_miss_i     (partner_miss),
    .loaded_mode_i      (loaded_q.mode),
    .loaded_arm_source_i(loaded_q.arm_source),
    .loaded_fall_edge_i (loaded_q.fall_edge),
    .loaded_partner_i   (loaded_q.partner),
    .loaded_epoch_i     (loaded_q.epoch),
    .active_cfg_i       (active_cfg_i),
    .enable_i           (enable_i),
    .close_o            (close),
    .close_on_current_o (close_on_current),
    .open_o             (open_new),
    .open_with_gap_o    (open_with_gap),
    .add_o              (add),
    .reserve_o          (reserve),
    .switch_alone_o     (switch_alone),
    .cause_o            (close_cause),
    .load_o             (load),
    .job_valid_o        (new_valid),
    .stale_trig_o       (stale_trig),
    .by_partner_o       (by_partner),
    .active_mode_o      (active_mode),
    .switch_mode_o      (switch_mode),
    .switch_arm_source_o(switch_arm_source),
    .switch_fall_edge_o (switch_fall_edge),
    .switch_partner_o   (switch_partner),
    .release_o          (release_o),
    .no_signal_o        (no_signal_o)
  );

  // loaded settings
  assign new_mode = load ? switch_mode : loaded_q.mode;

  always_comb begin
    loaded_d = loaded_q;
    if (load) begin
      loaded_d = '{
          mode: switch_mode,
          arm_source: switch_arm_source,
          fall_edge: switch_fall_edge,
          partner: switch_partner,
          holdoff_negated: holdoff_negated_active_q,
          epoch: record.tag.epoch,
          ftb: active_cfg_i.ftb,
          nominal: active_cfg_i.nominal,
          block: active_cfg_i.block
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= LOADED_RESET;
    end else begin
      loaded_q <= loaded_d;
    end
  end

  // closed gate
  assign close_flags = gate_meta.flags;

  always_comb begin
    closed_meta = gate_meta;
    if (loaded_q.mode == MODE_TI) begin
      closed_meta.kind            = interval_any ? JOB_RECIP : JOB_PASS;
      closed_meta.flags.no_data   = !interval_any;
      closed_meta.flags.ambiguous = interval_ambiguous != '0;
      closed_meta.flags.uncal     = close_flags.uncal | interval_uncal;
      closed_meta.flags.clamp     = close_flags.clamp | interval_clamp;
      closed_meta.samples         = interval_ambiguous;
      closed_meta.delta_count     = interval_used;
      closed_meta.delta_time      = interval_minimum;
      closed_meta.open_ts         = interval_maximum;
    end
  end

  // regression samples
  always_comb begin
    lsq_sample_d = '0;
    if (loaded_q.mode == MODE_LSQ) begin
      lsq_sample_d.add   = add || close_on_current;
      lsq_sample_d.close = close;
    end
    if (loaded_q.mode == MODE_TI) begin
      lsq_sample_d.close = close;
    end
    lsq_sample_d.open = open_new && new_mode inside {MODE_LSQ, MODE_TI};
    if (lsq_sample_d.add) begin
      lsq_sample_d.x = sample_x;
      lsq_sample_d.t = sample_t;
    end

    // an interval paired in the previous cycle goes in ahead of this record's close
    if (interval_add) begin
      lsq_sample_d.add = 1'b1;
      lsq_sample_d.t   = interval_t;
    end
  end

  assign lsq_valid_d = lsq_sample_d.add || lsq_sample_d.close || lsq_sample_d.open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsq_valid_o <= 1'b0;
    end else begin
      lsq_valid_o <= lsq_valid_d;
    end
  end

  // Data registers are reset too, so that bits that only ever load constants, and copies that
  // synthesis merges, start alike in the design and its netlist.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsq_sample_o <= '0;
    end else begin
      if (lsq_valid_d) begin
        lsq_sample_o <= lsq_sample_d;
      end
    end
  end

  // job fields towards kt_lsq, reset because several of them are constants
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsq_meta_o <= '0;
    end else if (lsq_valid_d) begin
      lsq_meta_o <= closed_meta;
      if (closed_meta.kind == JOB_RECIP) begin
        lsq_meta_o.kind <= JOB_LSQ;
      end
    end
  end

  // time interval against the partner
  // Partner and holdoff only change at a switch, long before the records they apply to, so local
  // copies a cycle late keep the settings bank off the stage 0 paths. The holdoff is negated from
  // a plain copy, so two cycles late, to keep its carry chain off the input.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partner_active_q         <= '0;
      holdoff_active_q         <= '0;
      holdoff_negated_active_q <= '0;
    end else begin
      partner_active_q         <= active_cfg_i.partner;
      holdoff_active_q         <= active_cfg_i.holdoff;
      holdoff_negated_active_q <= -COARSE_W'(holdoff_active_q);
    end
  end

  // gate-by-partner totalize in the active settings, in step with the partner copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_active_q <= '0;
    end else begin
      total_active_q <= active_cfg_i.enable && active_cfg_i.mode == MODE_TOTAL
          && active_cfg_i.arm_source == ARM_PARTNER;
    end
  end

  // A partner setting that names the channel itself gives no B, because A's own records would
  // pair with themselves while A's loaded mode is still time interval.
  assign partner_valid = stamp_valid_i[partner_active_q]
      && stamp_i[partner_active_q].kind != REC_TOKEN && partner_active_q != CH_W'(CHANNEL);

  // Until A's switch stamp, the partner of the loaded settings still answers the waiting
  // measurement when a commit has moved the pair to another channel.
  assign old_partner_valid = stamp_valid_i[loaded_q.partner]
      && stamp_i[loaded_q.partner].kind != REC_TOKEN && loaded_q.mode == MODE_TI
      && loaded_q.partner != partner_active_q && loaded_q.partner != CH_W'(CHANNEL);

  // a record of the new partner while A's switch record is still on its way, taken from flops
  // rather than loaded_d to keep the switch decision off this path
  assign switch_record = record_valid && record.tag.epoch_switch;
  assign partner_window = !switch_record && loaded_q.mode == MODE_TI
      && partner_stage1_q != loaded_q.partner;

  assign interval_holdoff_negated = own.tag.epoch_switch ? holdoff_negated_active_q
      : loaded_q.holdoff_negated;
  assign interval_start = record_valid && record.kind == REC_STAMP
      && record.tag.kind != TAG_TRIG && new_mode == MODE_TI;

  assign interval_keep = !(record_valid && record.kind != REC_STAMP
      && !(record.kind == REC_EMPTY && stale_trig));

  // the partner that a re-arm goes to, as it was when its B record came in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partner_entry_q  <= '0;
      partner_stage1_q <= '0;
      trig_channel_o   <= '0;
    end else begin
      partner_entry_q  <= partner_active_q;
      partner_stage1_q <= partner_entry_q;
      trig_channel_o   <= partner_stage1_q;
    end
  end

  kt_seq_ti #(
    .CHANNEL(CHANNEL)
  ) u_interval (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .a_valid_i           (own_valid),
    .a_ts_i              (own.ts),
    .a_holdoff_negated_i (interval_holdoff_negated),
    .a_entry_valid_i     (entry_valid),
    .a_entry_i           (entry),
    .a_record_valid_i    (record_valid),
    .a_record_i          (record),
    .b_valid_i           (partner_valid),
    .b_stamp_i           (stamp_i[partner_active_q]),
    .b_window_i          (partner_window),
    .b_previous_seen_i   (latest_seen_i[partner_active_q]),
    .b_previous_count_i  (latest_count_i[partner_active_q]),
    .b_previous_next_i   (latest_next_i[partner_active_q]),
    .b_previous_fall_i   (latest_fall_i[partner_active_q]),
    .old_valid_i         (old_partner_valid),
    .old_stamp_i         (stamp_i[loaded_q.partner]),
    .old_previous_seen_i (latest_seen_i[loaded_q.partner]),
    .old_previous_count_i(latest_count_i[loaded_q.partner]),
    .old_previous_next_i (latest_next_i[loaded_q.partner]),
    .old_previous_fall_i (latest_fall_i[loaded_q.partner]),
    .start_i             (interval_start),
    .start_uncal_i       (current_uncal),
    .start_clamp_i       (current_clamp),
    .keep_i              (interval_keep),
    .epoch_i             (loaded_d.epoch),
    .mode_ti_i           (new_mode == MODE_TI),
    .active_ti_i         (active_mode == MODE_TI),
    .gate_open_i         (open_new),
    .active_switched_i   (active_switched_i),
    .active_epoch_i      (active_epoch_i),
    .trig_valid_o        (trig_valid_o),
    .trig_tag_o          (trig_tag_o),
    .waiting_o           (ti_waiting_o),
    .add_o               (interval_add),
    .add_t_o             (interval_t),
    .used_o              (interval_used),
    .any_used_o          (interval_any),
    .ambiguous_o         (interval_ambiguous),
    .minimum_o           (interval_minimum),
    .maximum_o           (interval_maximum),
    .uncal_o             (interval_uncal),
    .clamp_o             (interval_clamp)
  );

  // pulse width
  kt_seq_pulse u_pulse (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .record_valid_i(record_valid),
    .record_i      (record),
    .pulse_mode_i  (new_mode == MODE_PULSE),
    .close_i       (close && loaded_q.mode == MODE_PULSE),
    .trig_valid_o  (pulse_trig_valid),
    .trig_tag_o    (pulse_trig_tag),
    .idle_o        (pulse_idle),
    .ops_valid_o   (pulse_ops_valid_o),
    .ops_o         (pulse_ops_o),
    .ops_pop_i     (pulse_ops_pop_i)
  );

  // totalize gated by the partner's ticks
  kt_seq_total u_total (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .partner_valid_i  (stamp_valid_i[partner_active_q]),
    .partner_stamp_i  (stamp_i[partner_active_q]),
    .partner_i        (partner_active_q),
    .partner_follows_i(total_active_q),
    .record_valid_i   (record_valid),
    .record_i         (record),
    .by_partner_i     (by_partner),
    .epoch_i          (loaded_q.epoch),
    .loaded_partner_i (loaded_q.partner),
    .next_by_partner_i(loaded_d.mode == MODE_TOTAL && loaded_d.arm_source == ARM_PARTNER),
    .next_epoch_i     (loaded_d.epoch),
    .next_partner_i   (loaded_d.partner),
    .next_fall_edge_i (loaded_d.fall_edge),
    .trig_valid_o     (total_trig_valid),
    .trig_tag_o       (total_trig_tag),
    .miss_o           (partner_miss),
    .quiet_o          (total_quiet)
  );

  assign cal_quiet_o       = pulse_idle && total_quiet;
  assign ti_partner_o      = partner_active_q;

  assign self_trig_valid_o = pulse_trig_valid || total_trig_valid;
  assign self_trig_tag_o   = pulse_trig_valid ? pulse_trig_tag : total_trig_tag;

  // gate jobs, held for the partner in ratio mode
  assign new_wait          = loaded_q.mode == MODE_RATIO;
  assign new_job           = '{meta: closed_meta, operands: '0};

  // the closing record's tick, when it is a tick of this channel's own schedule
  assign close_ticked = record_valid && record.kind != REC_TOKEN
      && record.tag.tick_channel == CH_W'(CHANNEL);

  kt_seq_ratio #(
    .CHANNEL(CHANNEL)
  ) u_ratio (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .close_valid_i (close_valid_i),
    .close_i       (close_i),
    .gate_close_i  (close),
    .new_valid_i   (new_valid),
    .new_wait_i    (new_wait),
    .new_job_i     (new_job),
    .new_ticked_i  (close_ticked),
    .new_tick_i    (record.tag.tick),
    .several_i     (several),
    .partner_i     (loaded_q.partner),
    .next_ratio_i  (new_mode == MODE_RATIO),
    .next_partner_i(loaded_d.partner),
    .job_valid_o   (job_valid_o),
    .job_o         (job_o),
    .held_valid_o  (held_valid_o),
    .held_epoch_o  (held_epoch_o)
  );

  // settings the sequencer does not use
  logic unused_cfg;
  assign unused_cfg = ^{
      active_cfg_i.stream,
      active_cfg_i.sample,
      active_cfg_i.gate,
      active_cfg_i.timeout
  };

  // time interval adds only its calibration flags to those of the gate
  logic unused_flags;
  assign unused_flags = ^{
      close_flags.spare,
      close_flags.missed,
      close_flags.saturated,
      close_flags.ambiguous,
      close_flags.spacing,
      close_flags.gap,
      close_flags.short_gate,
      close_flags.no_data,
      close_flags.no_signal,
      close_flags.partial
  };

  // modes that are built
  `KT_ASSERT(mode_built, loaded_q.mode != 3'd7)

  `KT_ASSERT_NEVER(two_self_triggers, pulse_trig_valid && total_trig_valid)

  // the settings decoded a cycle ahead still hold when a switch record loads them
  `KT_ASSERT(switch_record_loads, switch_record == load)
  `KT_ASSERT(
      holdoff_settled,
      (load || (own_valid && own.tag.epoch_switch)) |-> holdoff_negated_active_q == -COARSE_W'(active_cfg_i.holdoff))

endmodule
