`include "kt_assert.svh"

// Record decision of one channel's gate sequencer.
// Stamps open, extend and close gates. An empty boundary closes a gate on its last stamp while
// other empty records only mark it missed, and switch records close the old epoch's gate and
// load the new settings. The settings a switch record loads are decoded into flops a cycle
// ahead, and we also hand back the reservation of a switch that makes no job.
module kt_seq_decide
  import kt_pkg::*;
#(
  parameter int unsigned CHANNEL = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // record in its decision cycle
  input logic      record_valid_i,
  input kt_stamp_t record_i,
  input logic      partner_miss_i,

  // settings of the last switch
  input kt_mode_e                     loaded_mode_i,
  input kt_arm_source_e               loaded_arm_source_i,
  input logic                         loaded_fall_edge_i,
  input logic           [   CH_W-1:0] loaded_partner_i,
  input logic           [EPOCH_W-1:0] loaded_epoch_i,

  // active settings
  input kt_ch_cfg_t              active_cfg_i,
  input logic       [NUM_CH-1:0] enable_i,

  // decision
  output logic             close_o,
  output logic             close_on_current_o,
  output logic             open_o,
  output logic             open_with_gap_o,
  output logic             add_o,
  output logic             reserve_o,
  output logic             switch_alone_o,
  output kt_result_flags_t cause_o,
  output logic             load_o,
  output logic             job_valid_o,
  output logic             stale_trig_o,
  output logic             by_partner_o,

  // settings a switch record loads
  output kt_mode_e                  active_mode_o,
  output kt_mode_e                  switch_mode_o,
  output kt_arm_source_e            switch_arm_source_o,
  output logic                      switch_fall_edge_o,
  output logic           [CH_W-1:0] switch_partner_o,

  output logic release_o,
  output logic no_signal_o
);

  typedef enum logic [1:0] {
    GATE_IDLE = 2'd0,
    GATE_WAIT = 2'd1,
    GATE_OPEN = 2'd2
  } gate_state_e;

  // active settings a switch record decides on
  typedef struct packed {
    kt_mode_e        mode;
    kt_arm_source_e  arm_source;
    logic            fall_edge;
    logic [CH_W-1:0] partner;
    logic            by_partner;
  } switch_cfg_t;

  gate_state_e                   state_q;
  gate_state_e                   state_d;
  logic                          is_switch;
  logic                          by_stop;
  logic                          timeout;
  logic                          gate_open;
  logic                          close;
  logic                          close_on_current;
  logic                          open_new;
  logic                          open_with_gap;
  logic                          add;
  logic                          reserve;
  logic                          switch_alone;
  logic                          no_signal_d;
  logic                          empty_boundary;
  logic                          stale_trig;
  logic                          mark;
  logic                          marked_q;
  logic                          marked_d;
  logic                          load;
  logic                          by_partner;
  logic                          to_by_partner;
  logic                          joins_schedule;
  logic                          leaves_partner;
  logic                          leaves_stopped;
  kt_mode_e                      active_mode;
  switch_cfg_t                   switch_cfg;
  switch_cfg_t                   switch_cfg_q;
  logic             [NUM_CH-1:0] enable_q;
  kt_result_flags_t              close_cause;
  logic                          new_valid;
  logic                          release_d;

  assign is_switch = record_i.tag.epoch_switch;
  assign by_stop = record_i.flags.by_stop;

  // A tick record of totalize by the partner takes no part in the gates, and there an empty
  // TRIG record of the loaded epoch stands for the boundary it would have been.
  assign empty_boundary = is_switch || (by_partner ? record_i.tag.kind == TAG_TRIG
      && record_i.tag.epoch == loaded_epoch_i : record_i.tag.kind != TAG_TRIG
      && record_i.tag.boundary);

  // An empty TRIG record of an older epoch is a re-arm from before the switch timing out. It only
  // raises NO_SIGNAL, because its flag would land on a gate of the new epoch.
  assign stale_trig = record_i.tag.kind == TAG_TRIG && record_i.tag.epoch != loaded_epoch_i
      && !is_switch;

  // a stop never disarms a switch arm
  assign timeout = !by_stop || is_switch;
  assign gate_open = state_q == GATE_OPEN;

  // totalize gated by the partner, before and after this record's switch
  assign by_partner = loaded_mode_i == MODE_TOTAL && loaded_arm_source_i == ARM_PARTNER;
  assign to_by_partner = switch_cfg_q.by_partner;

  // A switch onto a partner's schedule, or off it while the partner stops, comes between the
  // old schedule's boundaries, so the old gate it closes is flagged short. So does a leave that
  // kt_timebase marks by a switch stamp without its boundary flag (the partner's join).
  assign joins_schedule = switch_cfg_q.arm_source == ARM_PARTNER &&
      (loaded_arm_source_i == ARM_OWN || loaded_partner_i != switch_cfg_q.partner);
  assign leaves_partner = loaded_arm_source_i == ARM_PARTNER && switch_cfg_q.arm_source == ARM_OWN;
  assign leaves_stopped = leaves_partner && !enable_q[loaded_partner_i];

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

    if (record_valid_i) begin
      unique case (record_i.kind)
        // records of triggered arms serve only the mode that asked for them
        REC_STAMP: begin
          if (record_i.tag.kind == TAG_TRIG) begin
            // only gated totalize by the partner takes them, each as a boundary
            if (by_partner && record_i.tag.epoch == loaded_epoch_i) begin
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
              if (!by_partner && switch_cfg_q.fall_edge == loaded_fall_edge_i) begin
                close_on_current       = 1'b1;
                open_with_gap          = to_by_partner;
                close_cause.short_gate = joins_schedule || leaves_stopped ||
                                         (leaves_partner && !record_i.tag.boundary);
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
                if (record_i.tag.boundary) begin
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
    end else if (partner_miss_i && gate_open) begin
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

  assign marked_d = open_new ? 1'b0 : marked_q | mark;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= GATE_IDLE;
      marked_q <= 1'b0;
    end else begin
      state_q  <= state_d;
      marked_q <= marked_d;
    end
  end

  // A disabled channel keeps its mode setting but measures nothing, so it is loaded as
  // reciprocal. Otherwise a disabled channel left in time interval would re-arm its partner.
  assign active_mode = active_cfg_i.enable ? active_cfg_i.mode : MODE_RECIP;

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

  // gate jobs of the modes that give one
  assign new_valid = close && loaded_mode_i inside {MODE_RECIP, MODE_RATIO, MODE_PULSE, MODE_TOTAL};

  // A switch into or out of raw streaming, or one that closes no gate, hands back the
  // reservation, because no job is made for it.
  assign release_d = switch_alone || (close && reserve && loaded_mode_i == MODE_RAW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_o   <= 1'b0;
      no_signal_o <= 1'b0;
    end else begin
      release_o   <= release_d;
      no_signal_o <= no_signal_d;
    end
  end

  // outputs
  assign close_o             = close;
  assign close_on_current_o  = close_on_current;
  assign open_o              = open_new;
  assign open_with_gap_o     = open_with_gap;
  assign add_o               = add;
  assign reserve_o           = reserve;
  assign switch_alone_o      = switch_alone;
  assign cause_o             = close_cause;
  assign load_o              = load;
  assign job_valid_o         = new_valid;
  assign stale_trig_o        = stale_trig;
  assign by_partner_o        = by_partner;
  assign active_mode_o       = active_mode;
  assign switch_mode_o       = switch_cfg_q.mode;
  assign switch_arm_source_o = switch_cfg_q.arm_source;
  assign switch_fall_edge_o  = switch_cfg_q.fall_edge;
  assign switch_partner_o    = switch_cfg_q.partner;

  // the record's time and count are the gate's business
  logic unused_record;
  assign unused_record = ^{
      record_i.ts,
      record_i.count,
      record_i.flags.uncal,
      record_i.flags.clamp,
      record_i.flags.overrange,
      record_i.flags.spacing,
      record_i.flags.bank,
      record_i.tag.gate,
      record_i.tag.fall_edge,
      record_i.tag.stream,
      record_i.tag.tick,
      record_i.tag.tick_channel,
      record_i.tag.late
  };

  logic unused_cfg;
  assign unused_cfg = ^{
      active_cfg_i.stream,
      active_cfg_i.sample,
      active_cfg_i.gate,
      active_cfg_i.holdoff,
      active_cfg_i.timeout,
      active_cfg_i.nominal,
      active_cfg_i.block,
      active_cfg_i.ftb
  };

  // record kinds and tags
  `KT_ASSERT(record_kind_valid,
             record_valid_i |-> record_i.kind inside {REC_STAMP, REC_EMPTY, REC_TOKEN})
  `KT_ASSERT(token_is_switch, (record_valid_i && record_i.kind == REC_TOKEN) |-> is_switch)
  `KT_ASSERT(start_token_gate_closed,
             (record_valid_i && record_i.kind == REC_TOKEN && !record_i.tag.stop) |-> !gate_open)
  `KT_ASSERT(stop_disarm_no_switch,
             (record_valid_i && record_i.kind == REC_EMPTY && by_stop) |-> !is_switch)

  // No result mixes two epochs. A re-arm can still carry the epoch before the last switch.
  `KT_ASSERT(
      epoch_matches,
      (record_valid_i && !is_switch && record_i.tag.kind != TAG_TRIG) |-> record_i.tag.epoch == loaded_epoch_i)

  // every switch gives one reserved job or one release, and nothing else does
  `KT_ASSERT(
      switch_reserves_or_releases,
      (release_d || (close && reserve && loaded_mode_i != MODE_RAW)) == (record_valid_i && is_switch))
  `KT_ASSERT_NEVER(release_and_job, release_d && new_valid)

  // an empty record closes a gate only as a boundary
  `KT_ASSERT(empty_close_is_boundary,
             (close && record_valid_i && record_i.kind == REC_EMPTY) |-> empty_boundary)

  // the settings decoded a cycle ahead still hold when a switch record loads them
  `KT_ASSERT(switch_cfg_settled, load |-> switch_cfg_q == switch_cfg)
  // The partner's enable only counts for a channel that leaves its partner's schedule. A partner
  // field that pairs nothing can name a channel whose stop falls at this switch.
  `KT_ASSERT(partner_enable_settled,
             (load && leaves_partner) |-> enable_q[loaded_partner_i] == enable_i[loaded_partner_i])

endmodule
