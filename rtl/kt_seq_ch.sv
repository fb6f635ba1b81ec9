`include "kt_assert.svh"

// Gate sequencer of one channel.
// A record is registered together with its full time and count distance from the gate's opening
// stamp, and decided in the next cycle: stamps open, extend and close gates, an empty boundary
// closes a gate on its last stamp while other empty records only flag it missed, and switch
// records close the old epoch's gate and load the new settings. A closed gate leaves as a job,
// as regression samples to kt_lsq, or, in ratio mode, waits in a holding register until the
// partner's gate of the same index has closed.
module kt_seq_ch
  import kt_pkg::*;
#(
  parameter int unsigned CHANNEL = 0
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic           [ NUM_CH-1:0] stamp_valid_i,
  input  kt_stamp_t      [ NUM_CH-1:0] stamp_i,
  input  kt_ch_cfg_t                   active_cfg_i,
  input  logic           [ NUM_CH-1:0] enable_i,
  input  logic           [ NUM_CH-1:0] close_valid_i,
  input  kt_seq_close_t  [ NUM_CH-1:0] close_i,
  output logic                         close_valid_o,
  output kt_seq_close_t                close_o,
  output logic                         job_valid_o,
  output kt_fin_job_t                  job_o,
  output logic                         held_valid_o,
  output logic           [EPOCH_W-1:0] held_epoch_o,
  output logic                         lsq_valid_o,
  output kt_lsq_sample_t               lsq_sample_o,
  output kt_job_t                      lsq_meta_o,
  output logic                         trig_valid_o,
  output kt_tag_t                      trig_tag_o,
  output logic           [   CH_W-1:0] trig_channel_o,
  output logic                         self_trig_valid_o,
  output kt_tag_t                      self_trig_tag_o,
  output logic                         cal_quiet_o,
  output logic                         ti_waiting_o,
  output logic           [   CH_W-1:0] ti_partner_o,
  output logic                         pulse_ops_valid_o,
  output kt_pulse_ops_t                pulse_ops_o,
  input  logic                         pulse_ops_pop_i,
  output logic                         release_o,
  output logic                         no_signal_o
);

  typedef enum logic [1:0] {
    GATE_IDLE = 2'd0,
    GATE_WAIT = 2'd1,
    GATE_OPEN = 2'd2
  } gate_state_e;

  // opening stamp of a gate
  typedef struct packed {
    logic [TS_W-1:0]    ts;
    logic [COUNT_W-1:0] count;
    logic               uncal;
    logic               clamp;
  } opening_t;

  // distance of the latest stamp from the opening one
  typedef struct packed {
    logic [TS_W-1:0]    delta_time;
    logic [COUNT_W-1:0] delta_count;
    logic               uncal;
    logic               clamp;
  } latest_t;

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

  // active settings a switch record decides on
  typedef struct packed {
    kt_mode_e        mode;
    kt_arm_source_e  arm_source;
    logic            fall_edge;
    logic [CH_W-1:0] partner;
    logic            by_partner;
  } switch_cfg_t;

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


  // stage 0: record and its distance from the opening stamp
  logic                              own_valid;
  kt_stamp_t                         own;
  logic                              entry_valid_q;
  kt_stamp_t                         entry_q;
  logic                              record_valid_q;
  kt_stamp_t                         record_q;
  logic             [      TS_W-1:0] distance_time_q;
  logic             [   COUNT_W-1:0] distance_count_q;

  // gate state
  gate_state_e                       state_q;
  gate_state_e                       state_d;
  loaded_t                           loaded_q;
  loaded_t                           loaded_d;
  opening_t                          opening_q;
  logic             [GATE_IDX_W-1:0] gate_q;
  logic                              gap_q;
  logic                              gap_d;
  latest_t                           latest_q;
  logic             [ SAMPLES_W-1:0] samples_q;
  logic                              spacing_q;
  logic                              spacing_d;

  // stage 1 decision
  opening_t                          current;
  latest_t                           distance;
  latest_t                           closing;
  logic                              is_switch;
  logic                              by_stop;
  logic                              timeout;
  logic                              gate_open;
  logic                              close;
  logic                              close_on_current;
  logic                              several;
  logic                              open_new;
  logic                              open_with_gap;
  logic                              add;
  logic                              reserve;
  logic                              switch_alone;
  logic                              no_signal_d;
  logic                              empty_boundary;
  logic                              stale_trig;
  logic                              mark;
  logic                              marked_q;
  logic                              marked_d;
  logic                              load;
  logic                              by_partner;
  logic                              to_by_partner;
  logic                              joins_schedule;
  logic                              leaves_stopped;
  kt_mode_e                          new_mode;
  kt_mode_e                          active_mode;
  switch_cfg_t                       switch_cfg;
  switch_cfg_t                       switch_cfg_q;
  logic             [    NUM_CH-1:0] enable_q;
  kt_result_flags_t                  close_cause;
  kt_result_flags_t                  close_flags;
  logic             [ SAMPLES_W-1:0] samples_added;
  kt_job_t                           closed_meta;
  kt_job_t                           gate_meta;

  // outputs by mode
  logic                              release_d;
  logic                              lsq_valid_d;
  kt_lsq_sample_t                    lsq_sample_d;
  logic                              new_valid;
  logic                              new_wait;

  // time interval
  logic                              partner_valid;
  logic                              old_partner_valid;
  logic                              partner_loaded;
  logic                              switch_record;
  logic                              partner_window;
  logic             [      CH_W-1:0] partner_active_q;
  logic                              total_active_q;
  logic             [ HOLDOFF_W-1:0] holdoff_active_q;
  logic             [  COARSE_W-1:0] holdoff_negated_active_q;
  logic             [      CH_W-1:0] partner_stage1_q;
  logic             [      CH_W-1:0] partner_entry_q;
  logic             [  COARSE_W-1:0] interval_holdoff_negated;
  logic                              interval_start;
  logic                              interval_keep;
  logic                              interval_add;
  logic             [   LSQ_T_W-1:0] interval_t;
  logic             [   COUNT_W-1:0] interval_used;
  logic                              interval_any;
  logic             [ SAMPLES_W-1:0] interval_ambiguous;
  logic             [      TS_W-1:0] interval_minimum;
  logic             [      TS_W-1:0] interval_maximum;
  logic                              interval_uncal;
  logic                              interval_clamp;

  // jobs through the partner matching
  kt_fin_job_t                       new_job;

  // pulse width, and totalize gated by the partner's ticks
  logic                              pulse_trig_valid;
  kt_tag_t                           pulse_trig_tag;
  logic                              pulse_idle;
  logic                              partner_miss;
  logic                              total_trig_valid;
  kt_tag_t                           total_trig_tag;
  logic                              total_quiet;

  // stage 0
  assign own_valid = stamp_valid_i[CHANNEL];
  assign own       = stamp_i[CHANNEL];

  // The distances take two stages, which is why a stamp must be three cycles behind the
  // record before it: the opening stamp is read in both stages.
  kt_seq_sub #(
    .WIDTH(TS_W)
  ) u_distance_time (
    .clk_i  (clk_i),
    .valid_i(own_valid),
    .a_i    (own.ts),
    .b_i    (opening_q.ts),
    .diff_o (distance_time_q)
  );

  kt_seq_sub #(
    .WIDTH(COUNT_W)
  ) u_distance_count (
    .clk_i  (clk_i),
    .valid_i(own_valid),
    .a_i    (own.count),
    .b_i    (opening_q.count),
    .diff_o (distance_count_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q  <= 1'b0;
      record_valid_q <= 1'b0;
    end else begin
      entry_valid_q  <= own_valid;
      record_valid_q <= entry_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (own_valid) begin
      entry_q <= own;
    end
    if (entry_valid_q) begin
      record_q <= entry_q;
    end
  end

  // stage 1
  assign current = '{
          ts: record_q.ts,
          count: record_q.count,
          uncal: record_q.flags.uncal,
          clamp: record_q.flags.clamp | record_q.flags.overrange
      };

  assign distance = '{
          delta_time: distance_time_q,
          delta_count: distance_count_q,
          uncal: current.uncal,
          clamp: current.clamp
      };

  assign is_switch = record_q.tag.epoch_switch;
  assign by_stop = record_q.flags.by_stop;

  // A tick record of totalize by the partner takes no part in the gates, and there an empty
  // TRIG record of the loaded epoch stands for the boundary it would have been.
  assign empty_boundary = is_switch || (by_partner ? record_q.tag.kind == TAG_TRIG
      && record_q.tag.epoch == loaded_q.epoch : record_q.tag.kind != TAG_TRIG
      && record_q.tag.boundary);

  // An empty TRIG record of an older epoch is a re-arm from before the switch timing out. It only
  // raises NO_SIGNAL, because its flag would land on a gate of the new epoch.
  assign stale_trig = record_q.tag.kind == TAG_TRIG && record_q.tag.epoch != loaded_q.epoch
      && !is_switch;

  // a stop never disarms a switch arm
  assign timeout = !by_stop || is_switch;
  assign gate_open = state_q == GATE_OPEN;

  // totalize gated by the partner, before and after this record's switch
  assign by_partner = loaded_q.mode == MODE_TOTAL && loaded_q.arm_source == ARM_PARTNER;
  assign to_by_partner = switch_cfg_q.by_partner;

  // A switch onto a partner's schedule, or off it while the partner stops, comes between the
  // old schedule's boundaries, so the old gate it closes is flagged short.
  assign joins_schedule = switch_cfg_q.arm_source == ARM_PARTNER &&
      (loaded_q.arm_source == ARM_OWN || loaded_q.partner != switch_cfg_q.partner);
  assign leaves_stopped = loaded_q.arm_source == ARM_PARTNER &&
      switch_cfg_q.arm_source == ARM_OWN && !enable_q[loaded_q.partner];

  // record decision
  always_comb begin
    close            = 1'b0;
    close_on_current = 1'b0;
    open_new         = 1'b0;
    open_with_gap    = 1'b0;
    add              = 1'b0;
    reserve          = 1'b0;
    switch_alone     = 1'b0;
    no_signal_d      = 1'b0;
    mark             = 1'b0;
    load             = 1'b0;
    close_cause      = '0;
    state_d          = state_q;

    if (record_valid_q) begin
      unique case (record_q.kind)
        // records of triggered arms serve only the mode that asked for them
        REC_STAMP: begin
          if (record_q.tag.kind == TAG_TRIG) begin
            // only gated totalize by the partner takes them, each as a boundary
            if (by_partner && record_q.tag.epoch == loaded_q.epoch) begin
              open_new = 1'b1;
              unique case (state_q)
                GATE_IDLE: ;
                GATE_WAIT: open_with_gap = 1'b1;
                default: begin
                  close            = 1'b1;
                  close_on_current = 1'b1;
                end
              endcase
            end
          end else if (is_switch) begin
            load          = 1'b1;
            open_new      = !to_by_partner;
            open_with_gap = state_q == GATE_WAIT;
            if (gate_open) begin
              close   = 1'b1;
              reserve = 1'b1;
              if (!by_partner && switch_cfg_q.fall_edge == loaded_q.fall_edge) begin
                close_on_current       = 1'b1;
                open_with_gap          = to_by_partner;
                close_cause.short_gate = joins_schedule || leaves_stopped;
              end else begin
                close_cause.short_gate = 1'b1;
                open_with_gap          = 1'b1;
              end
            end else begin
              switch_alone = 1'b1;
            end

            // A switch into totalize by the partner opens no gate, and the first triggered stamp
            // opens gate 0, flagged gap if a gate was open or waiting.
            if (to_by_partner) begin
              state_d = open_with_gap ? GATE_WAIT : GATE_IDLE;
            end
          end else if (by_partner) begin
            // tick stamps take no part
          end else begin
            unique case (state_q)
              GATE_IDLE: open_new = 1'b1;
              GATE_WAIT: begin
                open_new      = 1'b1;
                open_with_gap = 1'b1;
              end
              default: begin
                if (record_q.tag.boundary) begin
                  close            = 1'b1;
                  close_on_current = 1'b1;
                  open_new         = 1'b1;
                end else begin
                  add = 1'b1;
                end
              end
            endcase
          end
        end

        // Only an empty boundary closes the open gate, and the next stamp then opens one flagged
        // gap. Any other timeout flags the open gate missed and keeps it, so that an input that
        // misses edges closes no more gates than one that does not.
        REC_EMPTY: begin
          if (timeout) begin
            no_signal_d = 1'b1;
            load        = is_switch;
            if (empty_boundary) begin
              state_d = GATE_WAIT;
              if (gate_open) begin
                close                 = 1'b1;
                reserve               = is_switch;
                close_cause.no_signal = 1'b1;
              end else begin
                switch_alone = is_switch;
              end
            end else if (stale_trig) begin
              // raises NO_SIGNAL only
            end else if (gate_open) begin
              mark = 1'b1;
            end else begin
              state_d = GATE_WAIT;
            end
          end
        end

        // every token is a switch
        REC_TOKEN: begin
          load    = 1'b1;
          state_d = GATE_IDLE;
          if (gate_open) begin
            close               = 1'b1;
            reserve             = 1'b1;
            close_cause.partial = 1'b1;
          end else begin
            switch_alone = 1'b1;
          end
        end

        default: ;
      endcase
    end else if (partner_miss && gate_open) begin
      close                 = 1'b1;
      close_cause.no_signal = 1'b1;
      state_d               = GATE_WAIT;
    end

    // A missed gate's closing stamp may have waited for its edge past the boundary tick, so the
    // gate it opens is flagged gap.
    if (marked_q) begin
      close_cause.missed = 1'b1;
      if (close) begin
        open_with_gap = 1'b1;
      end
    end

    if (open_new) begin
      state_d = GATE_OPEN;
    end
  end

  // A disabled channel keeps its mode setting but measures nothing, so it is loaded as
  // reciprocal. Otherwise a disabled channel left in time interval would re-arm its partner.
  assign active_mode = active_cfg_i.enable ? active_cfg_i.mode : MODE_RECIP;
  assign new_mode = load ? switch_cfg_q.mode : loaded_q.mode;

  // The settings that steer a switch record's decision are decoded into flops a cycle ahead, to
  // keep the settings bank off the decision paths. They are the same as in the decision cycle,
  // because a channel's active copy changes at its switch, long before the switch record is
  // decided here, and the next switch of it or of its partner needs a commit that is accepted
  // only after this record's marker.
  assign switch_cfg = '{
          mode: active_mode,
          arm_source: active_cfg_i.arm_source,
          fall_edge: active_cfg_i.fall_edge,
          partner: active_cfg_i.partner,
          by_partner: active_mode == MODE_TOTAL && active_cfg_i.arm_source == ARM_PARTNER
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_cfg_q <= '{
          mode: MODE_RECIP,
          arm_source: ARM_OWN,
          fall_edge: 1'b0,
          partner: CH_W'(CHANNEL),
          by_partner: 1'b0
      };
      enable_q <= '0;
    end else begin
      switch_cfg_q <= switch_cfg;
      enable_q     <= enable_i;
    end
  end

  // gate counters and flags
  kt_seq_count #(
    .WIDTH(SAMPLES_W),
    .START(SAMPLES_W'(1))
  ) u_samples (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .restart_i(open_new),
    .step_i   (add),
    .value_o  (samples_q),
    .next_o   (samples_added)
  );

  always_comb begin
    gap_d     = gap_q;
    spacing_d = spacing_q;
    marked_d  = marked_q | mark;
    loaded_d  = loaded_q;

    if (open_new) begin
      gap_d     = open_with_gap;
      spacing_d = 1'b0;
      marked_d  = 1'b0;
    end else if (add) begin
      spacing_d = spacing_q | record_q.flags.spacing;
    end

    if (load) begin
      loaded_d = '{
          mode: switch_cfg_q.mode,
          arm_source: switch_cfg_q.arm_source,
          fall_edge: switch_cfg_q.fall_edge,
          partner: switch_cfg_q.partner,
          holdoff_negated: holdoff_negated_active_q,
          epoch: record_q.tag.epoch,
          ftb: active_cfg_i.ftb,
          nominal: active_cfg_i.nominal,
          block: active_cfg_i.block
      };
    end
  end

  // control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= GATE_IDLE;
      loaded_q  <= LOADED_RESET;
      spacing_q <= 1'b0;
      marked_q  <= 1'b0;
      gap_q     <= 1'b0;
    end else begin
      state_q   <= state_d;
      loaded_q  <= loaded_d;
      spacing_q <= spacing_d;
      marked_q  <= marked_d;
      gap_q     <= gap_d;
    end
  end

  // gate contents
  always_ff @(posedge clk_i) begin
    if (open_new) begin
      opening_q <= current;
      gate_q    <= record_q.tag.gate;
      latest_q  <= '{delta_time: '0, delta_count: '0, uncal: current.uncal, clamp: current.clamp};
    end else if (add) begin
      latest_q <= distance;
    end
  end

  // closed gate
  assign closing = close_on_current ? distance : latest_q;
  assign several = close_on_current || (samples_q != SAMPLES_W'(1));

  always_comb begin
    close_flags         = close_cause;
    close_flags.gap     = gap_q;
    close_flags.uncal   = opening_q.uncal | closing.uncal;
    close_flags.clamp   = opening_q.clamp | closing.clamp;
    close_flags.spacing = spacing_q | (close_on_current & record_q.flags.spacing);
    close_flags.no_data = !several;
  end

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

  assign gate_meta = '{
          kind: several ? JOB_RECIP : JOB_PASS,
          channel: CH_W'(CHANNEL),
          mode: loaded_q.mode,
          epoch: loaded_q.epoch,
          gate: gate_q,
          flags: close_flags,
          reserved: reserve,
          samples: close_on_current ? samples_added : samples_q,
          delta_count: closing.delta_count,
          delta_time: closing.delta_time,
          open_ts: opening_q.ts,
          ftb: loaded_q.ftb,
          nominal: loaded_q.nominal,
          block: loaded_q.block
      };

  // The gate offered to a partner, or a switch that closed none. It leaves unregistered, so that
  // the partner sees it in the cycle after this record's decision, as it sees its own.
  assign close_valid_o = close || switch_alone;
  assign close_o = '{
          none: !close,
          several: several,
          epoch: close ? loaded_q.epoch : record_q.tag.epoch,
          gate: gate_q,
          flags: close_flags,
          delta_count: closing.delta_count,
          delta_time: closing.delta_time
      };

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
      lsq_sample_d.x = distance.delta_count[LSQ_X_W-1:0];
      lsq_sample_d.t = distance.delta_time[LSQ_T_W-1:0];
    end

    // an interval paired in the previous cycle goes in ahead of this record's close
    if (interval_add) begin
      lsq_sample_d.add = 1'b1;
      lsq_sample_d.t   = interval_t;
    end
  end

  assign lsq_valid_d = lsq_sample_d.add || lsq_sample_d.close || lsq_sample_d.open;

  // A switch into or out of raw streaming, or one that closes no gate, hands back the
  // reservation, because no job is made for it.
  assign release_d   = switch_alone || (close && reserve && loaded_q.mode == MODE_RAW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_o   <= 1'b0;
      no_signal_o <= 1'b0;
      lsq_valid_o <= 1'b0;
    end else begin
      release_o   <= release_d;
      no_signal_o <= no_signal_d;
      lsq_valid_o <= lsq_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lsq_valid_d) begin
      lsq_sample_o <= lsq_sample_d;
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
  always_ff @(posedge clk_i) begin
    partner_active_q         <= active_cfg_i.partner;
    holdoff_active_q         <= active_cfg_i.holdoff;
    holdoff_negated_active_q <= -COARSE_W'(holdoff_active_q);
  end

  // gate-by-partner totalize in the active settings, in step with the partner copy
  always_ff @(posedge clk_i) begin
    total_active_q <= active_cfg_i.enable && active_cfg_i.mode == MODE_TOTAL
        && active_cfg_i.arm_source == ARM_PARTNER;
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

  // B's record of stage 2 against the loaded partner after A's record of the cycle, taken from
  // flops rather than loaded_d to keep the switch decision off this path
  assign switch_record = record_valid_q && is_switch;
  assign partner_loaded = switch_record ? partner_stage1_q == switch_cfg_q.partner
      : partner_stage1_q == loaded_q.partner;

  // a record of the new partner while A's switch record is still on its way
  assign partner_window = !switch_record && loaded_q.mode == MODE_TI
      && partner_stage1_q != loaded_q.partner;

  assign interval_holdoff_negated = own.tag.epoch_switch ? holdoff_negated_active_q
      : loaded_q.holdoff_negated;
  assign interval_start = record_valid_q && record_q.kind == REC_STAMP
      && record_q.tag.kind != TAG_TRIG && new_mode == MODE_TI;

  assign interval_keep = !(record_valid_q && record_q.kind != REC_STAMP
      && !(record_q.kind == REC_EMPTY && stale_trig));

  // the partner that a re-arm goes to, as it was when its B record came in
  always_ff @(posedge clk_i) begin
    partner_entry_q  <= partner_active_q;
    partner_stage1_q <= partner_entry_q;
    trig_channel_o   <= partner_stage1_q;
  end

  kt_seq_ti #(
    .CHANNEL(CHANNEL)
  ) u_interval (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .a_valid_i          (own_valid),
    .a_ts_i             (own.ts),
    .a_holdoff_negated_i(interval_holdoff_negated),
    .a_entry_valid_i    (entry_valid_q),
    .a_entry_i          (entry_q),
    .a_record_valid_i   (record_valid_q),
    .a_record_i         (record_q),
    .b_valid_i          (partner_valid),
    .b_stamp_i          (stamp_i[partner_active_q]),
    .b_loaded_i         (partner_loaded),
    .b_window_i         (partner_window),
    .old_valid_i        (old_partner_valid),
    .old_stamp_i        (stamp_i[loaded_q.partner]),
    .start_i            (interval_start),
    .start_uncal_i      (current.uncal),
    .start_clamp_i      (current.clamp),
    .keep_i             (interval_keep),
    .epoch_i            (loaded_d.epoch),
    .mode_ti_i          (new_mode == MODE_TI),
    .active_ti_i        (active_mode == MODE_TI),
    .gate_open_i        (open_new),
    .trig_valid_o       (trig_valid_o),
    .trig_tag_o         (trig_tag_o),
    .waiting_o          (ti_waiting_o),
    .add_o              (interval_add),
    .add_t_o            (interval_t),
    .used_o             (interval_used),
    .any_used_o         (interval_any),
    .ambiguous_o        (interval_ambiguous),
    .minimum_o          (interval_minimum),
    .maximum_o          (interval_maximum),
    .uncal_o            (interval_uncal),
    .clamp_o            (interval_clamp)
  );

  // pulse width
  kt_seq_pulse u_pulse (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .record_valid_i(record_valid_q),
    .record_i      (record_q),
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
    .record_valid_i   (record_valid_q),
    .record_i         (record_q),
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

  assign cal_quiet_o = pulse_idle && total_quiet;
  assign ti_partner_o = partner_active_q;

  assign self_trig_valid_o = pulse_trig_valid || total_trig_valid;
  assign self_trig_tag_o = pulse_trig_valid ? pulse_trig_tag : total_trig_tag;

  // gate jobs of the modes that give one
  assign new_valid = close && loaded_q.mode inside {MODE_RECIP, MODE_RATIO, MODE_PULSE, MODE_TOTAL};
  assign new_wait = loaded_q.mode == MODE_RATIO;
  assign new_job = '{meta: closed_meta, operands: '0};

  kt_seq_ratio u_ratio (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .close_valid_i (close_valid_i),
    .close_i       (close_i),
    .gate_close_i  (close),
    .new_valid_i   (new_valid),
    .new_wait_i    (new_wait),
    .new_job_i     (new_job),
    .several_i     (several),
    .partner_i     (loaded_q.partner),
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

  // record kinds and tags
  `KT_ASSERT(record_kind_valid,
             record_valid_q |-> record_q.kind inside {REC_STAMP, REC_EMPTY, REC_TOKEN})
  `KT_ASSERT(token_is_switch, (record_valid_q && record_q.kind == REC_TOKEN) |-> is_switch)
  `KT_ASSERT(start_token_gate_closed,
             (record_valid_q && record_q.kind == REC_TOKEN && !record_q.tag.stop) |-> !gate_open)
  `KT_ASSERT(stop_disarm_no_switch,
             (record_valid_q && record_q.kind == REC_EMPTY && by_stop) |-> !is_switch)

  // The distance is taken against the opening stamp before the records ahead of it have been
  // decided, so a stamp must be at least three cycles behind the previous record.
  `KT_ASSERT_NEVER(stamp_back_to_back,
                   own_valid && own.kind == REC_STAMP && (entry_valid_q || record_valid_q))

  // No result mixes two epochs. A re-arm can still carry the epoch before the last switch.
  `KT_ASSERT(
      epoch_matches,
      (record_valid_q && !is_switch && record_q.tag.kind != TAG_TRIG) |-> record_q.tag.epoch == loaded_q.epoch)

  // modes that are built
  `KT_ASSERT(mode_built, loaded_q.mode != 3'd7)

  // every switch gives one reserved job or one release, and nothing else does
  `KT_ASSERT(
      switch_reserves_or_releases,
      (release_d || (close && reserve && loaded_q.mode != MODE_RAW)) == (record_valid_q && is_switch))
  `KT_ASSERT_NEVER(release_and_job, release_d && new_valid)

  // an empty record closes a gate only as a boundary
  `KT_ASSERT(empty_close_is_boundary,
             (close && record_valid_q && record_q.kind == REC_EMPTY) |-> empty_boundary)

  `KT_ASSERT_NEVER(two_self_triggers, pulse_trig_valid && total_trig_valid)

  // the settings decoded a cycle ahead still hold when a switch record loads them
  `KT_ASSERT(switch_cfg_settled, load |-> switch_cfg_q == switch_cfg)
  `KT_ASSERT(switch_record_loads, switch_record == load)
  `KT_ASSERT(partner_loaded_from_flops, partner_loaded == (partner_stage1_q == loaded_d.partner))
  `KT_ASSERT(partner_enable_settled,
             load |-> enable_q[loaded_q.partner] == enable_i[loaded_q.partner])
  `KT_ASSERT(
      holdoff_settled,
      (load || (own_valid && own.tag.epoch_switch)) |-> holdoff_negated_active_q == -COARSE_W'(active_cfg_i.holdoff))

  // the holding register never drops a gate

endmodule
