`include "kt_assert.svh"

// Gate sequencer of one channel, reciprocal mode.
// Records are taken one per cycle in arrival order: stamps open, extend and
// close gates, empty records close a gate on its last stamp, and switch
// records close the old epoch's gate and load the new settings. The lower
// halves of the time and count differences from the opening stamp are worked
// out for every stamp while the record is decoded, so a closed gate leaves as
// a job in the same cycle. The upper halves leave as the stamp's own bits with
// the borrow, and kt_seq takes the opening's off behind the job queue.
module kt_seq_ch
  import kt_pkg::*;
#(
  parameter int unsigned CHANNEL = 0
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     stamp_valid_i,
  input  kt_stamp_t                stamp_i,
  input  kt_ch_cfg_t               active_cfg_i,
  output logic                     job_valid_o,
  output kt_job_t                  job_o,
  output logic                     time_borrow_o,
  output logic                     count_borrow_o,
  output logic       [COUNT_W-1:0] open_count_o,
  output logic                     release_o,
  output logic                     no_signal_o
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

  // latest stamp, as its distance from the opening one in lower halves, and as its own upper
  // halves with the borrows out of the lower ones
  typedef struct packed {
    logic [TS_W-1:0]    delta_time;
    logic [COUNT_W-1:0] delta_count;
    logic               time_borrow;
    logic               count_borrow;
    logic               uncal;
    logic               clamp;
  } latest_t;

  // settings and epoch of the last switch
  typedef struct packed {
    kt_mode_e             mode;
    logic                 fall_edge;
    logic [EPOCH_W-1:0]   epoch;
    logic [FTB_W-1:0]     ftb;
    logic [NOMINAL_W-1:0] nominal;
    logic [BLOCK_W-1:0]   block;
  } loaded_t;

  localparam loaded_t LOADED_RESET = '{
      mode: MODE_RECIP,
      fall_edge: 1'b0,
      epoch: '0,
      ftb: FTB_RESET,
      nominal: NOMINAL_RESET,
      block: BLOCK_RESET
  };

  // halves of the gate differences
  localparam int unsigned TIME_LOW_W = TS_W / 2;
  localparam int unsigned COUNT_LOW_W = COUNT_W / 2;

  gate_state_e                        state_q;
  gate_state_e                        state_d;
  loaded_t                            loaded_q;
  loaded_t                            loaded_d;
  opening_t                           opening_q;
  logic             [ GATE_IDX_W-1:0] gate_q;
  logic                               gap_q;
  logic                               gap_d;
  latest_t                            latest_q;
  latest_t                            latest_d;
  logic             [  SAMPLES_W-1:0] samples_q;
  logic             [  SAMPLES_W-1:0] samples_d;
  logic                               spacing_q;
  logic                               spacing_d;

  opening_t                           current;
  logic             [ TIME_LOW_W-1:0] time_low;
  logic                               time_borrow;
  logic             [COUNT_LOW_W-1:0] count_low;
  logic                               count_borrow;
  latest_t                            distance;
  latest_t                            closing;
  logic                               is_switch;
  logic                               by_stop;
  logic                               timeout;
  logic                               gate_open;
  logic                               close;
  logic                               close_on_current;
  logic                               several;
  logic                               open_new;
  logic                               open_with_gap;
  logic                               add;
  logic                               reserve;
  logic                               release_d;
  logic                               no_signal_d;
  logic                               load;
  kt_result_flags_t                   close_cause;
  kt_result_flags_t                   close_flags;
  logic             [  SAMPLES_W-1:0] samples_added;

  assign current = '{
          ts: stamp_i.ts,
          count: stamp_i.count,
          uncal: stamp_i.flags.uncal,
          clamp: stamp_i.flags.clamp | stamp_i.flags.overrange
      };

  assign is_switch = stamp_i.tag.epoch_switch;
  assign by_stop = stamp_i.flags.by_stop;

  // a stop never disarms a switch arm
  assign timeout = !by_stop || is_switch;
  assign gate_open = state_q == GATE_OPEN;
  assign samples_added = samples_q + 1'b1;

  // record decision
  always_comb begin
    close            = 1'b0;
    close_on_current = 1'b0;
    open_new         = 1'b0;
    open_with_gap    = 1'b0;
    add              = 1'b0;
    reserve          = 1'b0;
    release_d        = 1'b0;
    no_signal_d      = 1'b0;
    load             = 1'b0;
    close_cause      = '0;
    state_d          = state_q;

    if (stamp_valid_i) begin
      unique case (stamp_i.kind)
        REC_STAMP: begin
          if (is_switch) begin
            load     = 1'b1;
            open_new = 1'b1;
            if (gate_open) begin
              close   = 1'b1;
              reserve = 1'b1;
              if (active_cfg_i.fall_edge == loaded_q.fall_edge) begin
                close_on_current = 1'b1;
              end else begin
                close_cause.short_gate = 1'b1;
                open_with_gap          = 1'b1;
              end
            end else begin
              release_d     = 1'b1;
              open_with_gap = state_q == GATE_WAIT;
            end
          end else begin
            unique case (state_q)
              GATE_IDLE: open_new = 1'b1;
              GATE_WAIT: begin
                open_new      = 1'b1;
                open_with_gap = 1'b1;
              end
              default: begin
                if (stamp_i.tag.boundary) begin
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

        // A timeout leaves the channel waiting whether or not a gate was
        // open, so that the next stamp opens a gate flagged gap.
        REC_EMPTY: begin
          if (timeout) begin
            no_signal_d = 1'b1;
            load        = is_switch;
            state_d     = GATE_WAIT;
            if (gate_open) begin
              close                 = 1'b1;
              reserve               = is_switch;
              close_cause.no_signal = 1'b1;
            end else begin
              release_d = is_switch;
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
            release_d = 1'b1;
          end
        end

        default: ;
      endcase
    end

    if (open_new) begin
      state_d = GATE_OPEN;
    end
  end

  // Distance of this stamp from the opening one. Only the lower halves are subtracted here,
  // because the stamp comes straight from a register and the result still passes the close
  // decision and the queue's write select.
  assign {time_borrow, time_low} = {1'b0, current.ts[TIME_LOW_W-1:0]}
      - {1'b0, opening_q.ts[TIME_LOW_W-1:0]};
  assign {count_borrow, count_low} = {1'b0, current.count[COUNT_LOW_W-1:0]}
      - {1'b0, opening_q.count[COUNT_LOW_W-1:0]};

  assign distance = '{
          delta_time: {current.ts[TS_W-1:TIME_LOW_W], time_low},
          delta_count: {current.count[COUNT_W-1:COUNT_LOW_W], count_low},
          time_borrow: time_borrow,
          count_borrow: count_borrow,
          uncal: current.uncal,
          clamp: current.clamp
      };

  // gate counters and flags
  always_comb begin
    gap_d     = gap_q;
    latest_d  = latest_q;
    samples_d = samples_q;
    spacing_d = spacing_q;
    loaded_d  = loaded_q;

    if (open_new) begin
      gap_d = open_with_gap;
      latest_d = '{
          delta_time: {current.ts[TS_W-1:TIME_LOW_W], TIME_LOW_W'(0)},
          delta_count: {current.count[COUNT_W-1:COUNT_LOW_W], COUNT_LOW_W'(0)},
          time_borrow: 1'b0,
          count_borrow: 1'b0,
          uncal: current.uncal,
          clamp: current.clamp
      };
      samples_d = SAMPLES_W'(1);
      spacing_d = 1'b0;
    end else if (add) begin
      latest_d  = distance;
      samples_d = samples_added;
      spacing_d = spacing_q | stamp_i.flags.spacing;
    end

    if (load) begin
      loaded_d = '{
          mode: active_cfg_i.mode,
          fall_edge: active_cfg_i.fall_edge,
          epoch: stamp_i.tag.epoch,
          ftb: active_cfg_i.ftb,
          nominal: active_cfg_i.nominal,
          block: active_cfg_i.block
      };
    end
  end

  // control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= GATE_IDLE;
      loaded_q    <= LOADED_RESET;
      samples_q   <= '0;
      spacing_q   <= 1'b0;
      gap_q       <= 1'b0;
      release_o   <= 1'b0;
      no_signal_o <= 1'b0;
    end else begin
      state_q     <= state_d;
      loaded_q    <= loaded_d;
      samples_q   <= samples_d;
      spacing_q   <= spacing_d;
      gap_q       <= gap_d;
      release_o   <= release_d;
      no_signal_o <= no_signal_d;
    end
  end

  // gate contents
  always_ff @(posedge clk_i) begin
    if (open_new) begin
      opening_q <= current;
      gate_q    <= stamp_i.tag.gate;
    end
    if (open_new || add) begin
      latest_q <= latest_d;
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
    close_flags.spacing = spacing_q | (close_on_current & stamp_i.flags.spacing);
    close_flags.no_data = !several;
  end

  assign job_valid_o = close;
  assign time_borrow_o = closing.time_borrow;
  assign count_borrow_o = closing.count_borrow;
  assign open_count_o = opening_q.count;
  assign job_o = '{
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

  // settings that reciprocal mode does not use
  logic unused_cfg;
  assign unused_cfg = ^{
      active_cfg_i.enable,
      active_cfg_i.stream,
      active_cfg_i.arm_source,
      active_cfg_i.partner,
      active_cfg_i.sample,
      active_cfg_i.gate,
      active_cfg_i.holdoff,
      active_cfg_i.timeout
  };

`ifndef SYNTHESIS
  logic [   TS_W-1:0] time_joined;
  logic [COUNT_W-1:0] count_joined;
  logic               distance_plain;

  assign time_joined = {
    current.ts[TS_W-1:TIME_LOW_W] - opening_q.ts[TS_W-1:TIME_LOW_W] - TIME_LOW_W'(time_borrow),
    time_low
  };
  assign count_joined = {
    current.count[COUNT_W-1:COUNT_LOW_W] - opening_q.count[COUNT_W-1:COUNT_LOW_W]
        - (COUNT_W - COUNT_LOW_W)'(count_borrow),
    count_low
  };
  assign distance_plain = time_joined == current.ts - opening_q.ts
      && count_joined == current.count - opening_q.count;
`endif

  // record kinds and tags
  `KT_ASSERT(record_kind_valid,
             stamp_valid_i |-> stamp_i.kind inside {REC_STAMP, REC_EMPTY, REC_TOKEN})
  `KT_ASSERT(token_is_switch, (stamp_valid_i && stamp_i.kind == REC_TOKEN) |-> is_switch)
  `KT_ASSERT(start_token_gate_closed,
             (stamp_valid_i && stamp_i.kind == REC_TOKEN && !stamp_i.tag.stop) |-> !gate_open)
  `KT_ASSERT(stop_disarm_no_switch,
             (stamp_valid_i && stamp_i.kind == REC_EMPTY && by_stop) |-> !is_switch)

  // no result mixes two epochs
  `KT_ASSERT(epoch_matches, (stamp_valid_i && !is_switch) |-> stamp_i.tag.epoch == loaded_q.epoch)

  // only reciprocal mode is built
  `KT_ASSERT(mode_reciprocal, loaded_q.mode == MODE_RECIP)

  // every switch gives one reserved job or one release, and nothing else does
  `KT_ASSERT(switch_reserves_or_releases,
             (release_d || (close && reserve)) == (stamp_valid_i && is_switch))
  `KT_ASSERT_NEVER(release_and_job, release_d && close)

  `KT_ASSERT(samples_no_overflow, (gate_open && add) |-> (samples_q != '1))

  // split differences against the plain subtraction
  `KT_ASSERT(distance_matches, (add || close_on_current) |-> distance_plain)

endmodule
