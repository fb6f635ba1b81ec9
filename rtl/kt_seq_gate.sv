`include "kt_assert.svh"

// Gate bookkeeping of one channel's sequencer.
// A record is registered together with its full time and count distance from the gate's opening
// stamp, so both are ready when kt_seq_decide decides it in the next cycle. We keep the opening
// stamp, the latest distance, the sample count and the gap and spacing flags of the open gate,
// and turn them into the closed gate's job header and the close offered to a partner.
module kt_seq_gate
  import kt_pkg::*;
#(
  parameter int unsigned CHANNEL = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // own record entering stage 0, and its two later stages
  input  logic      own_valid_i,
  input  kt_stamp_t own_i,
  output logic      entry_valid_o,
  output kt_stamp_t entry_o,
  output logic      record_valid_o,
  output kt_stamp_t record_o,

  // decision on the record
  input logic             open_i,
  input logic             open_with_gap_i,
  input logic             add_i,
  input logic             close_i,
  input logic             close_on_current_i,
  input logic             reserve_i,
  input logic             switch_alone_i,
  input kt_result_flags_t cause_i,

  // settings of the last switch
  input kt_mode_e                 loaded_mode_i,
  input logic     [  EPOCH_W-1:0] loaded_epoch_i,
  input logic     [    FTB_W-1:0] loaded_ftb_i,
  input logic     [NOMINAL_W-1:0] loaded_nominal_i,
  input logic     [  BLOCK_W-1:0] loaded_block_i,

  // the record against the open gate
  output logic               current_uncal_o,
  output logic               current_clamp_o,
  output logic [LSQ_T_W-1:0] sample_t_o,
  output logic [LSQ_X_W-1:0] sample_x_o,

  // closed gate
  output logic          several_o,
  output kt_job_t       meta_o,
  output logic          close_valid_o,
  output kt_seq_close_t close_o
);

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

  // stage 0
  logic                              entry_valid_q;
  kt_stamp_t                         entry_q;
  logic                              record_valid_q;
  kt_stamp_t                         record_q;
  logic             [      TS_W-1:0] distance_time_q;
  logic             [   COUNT_W-1:0] distance_count_q;

  // open gate
  opening_t                          opening_q;
  logic             [GATE_IDX_W-1:0] gate_q;
  logic                              gap_q;
  logic                              gap_d;
  latest_t                           latest_q;
  logic             [ SAMPLES_W-1:0] samples_q;
  logic             [ SAMPLES_W-1:0] samples_added;
  logic                              spacing_q;
  logic                              spacing_d;

  // stage 1
  opening_t                          current;
  latest_t                           distance;
  latest_t                           closing;
  logic                              several;
  kt_result_flags_t                  close_flags;
  logic                              located;

  // The distances take two stages, which is why a stamp must be three cycles behind the
  // record before it: the opening stamp is read in both stages.
  kt_seq_sub #(
    .WIDTH(TS_W)
  ) u_distance_time (
    .clk_i  (clk_i),
    .valid_i(own_valid_i),
    .a_i    (own_i.ts),
    .b_i    (opening_q.ts),
    .diff_o (distance_time_q)
  );

  kt_seq_sub #(
    .WIDTH(COUNT_W)
  ) u_distance_count (
    .clk_i  (clk_i),
    .valid_i(own_valid_i),
    .a_i    (own_i.count),
    .b_i    (opening_q.count),
    .diff_o (distance_count_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q  <= 1'b0;
      record_valid_q <= 1'b0;
    end else begin
      entry_valid_q  <= own_valid_i;
      record_valid_q <= entry_valid_q;
    end
  end

  // Data registers are reset too, so that bits that only ever load constants, and copies that
  // synthesis merges, start alike in the design and its netlist.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q  <= '0;
      record_q <= '0;
    end else begin
      if (own_valid_i) begin
        entry_q <= own_i;
      end
      if (entry_valid_q) begin
        record_q <= entry_q;
      end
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

  // gate counters and flags
  kt_seq_count #(
    .WIDTH(SAMPLES_W),
    .START(SAMPLES_W'(1))
  ) u_samples (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .restart_i(open_i),
    .step_i   (add_i),
    .value_o  (samples_q),
    .next_o   (samples_added)
  );

  always_comb begin
    gap_d     = gap_q;
    spacing_d = spacing_q;

    if (open_i) begin
      gap_d     = open_with_gap_i;
      spacing_d = 1'b0;
    end else if (add_i) begin
      spacing_d = spacing_q | record_q.flags.spacing;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= 1'b0;
      gap_q     <= 1'b0;
    end else begin
      spacing_q <= spacing_d;
      gap_q     <= gap_d;
    end
  end

  // gate contents
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opening_q <= '0;
      gate_q    <= '0;
      latest_q  <= '0;
    end else begin
      if (open_i) begin
        opening_q <= current;
        gate_q    <= record_q.tag.gate;
        latest_q  <= '{delta_time: '0, delta_count: '0, uncal: current.uncal, clamp: current.clamp};
      end else if (add_i) begin
        latest_q <= distance;
      end
    end
  end

  // closed gate
  assign closing = close_on_current_i ? distance : latest_q;
  assign several = close_on_current_i || (samples_q != SAMPLES_W'(1));

  always_comb begin
    close_flags         = cause_i;
    close_flags.gap     = gap_q;
    close_flags.uncal   = opening_q.uncal | closing.uncal;
    close_flags.clamp   = opening_q.clamp | closing.clamp;
    close_flags.spacing = spacing_q | (close_on_current_i & record_q.flags.spacing);
    close_flags.no_data = !several;
  end

  assign meta_o = '{
          kind: several ? JOB_RECIP : JOB_PASS,
          channel: CH_W'(CHANNEL),
          mode: loaded_mode_i,
          epoch: loaded_epoch_i,
          gate: gate_q,
          flags: close_flags,
          reserved: reserve_i,
          samples: close_on_current_i ? samples_added : samples_q,
          delta_count: closing.delta_count,
          delta_time: closing.delta_time,
          open_ts: opening_q.ts,
          ftb: loaded_ftb_i,
          nominal: loaded_nominal_i,
          block: loaded_block_i
      };

  // The gate offered to a partner, and the position of the record. It leaves unregistered, so
  // that the partner sees it in the cycle after this record's decision, as it sees its own. A
  // TRIG record gives no position, because an old-epoch re-arm can answer after the switch.
  assign located = record_valid_q && record_q.tag.kind != TAG_TRIG;
  assign close_valid_o = close_i || located;
  assign close_o = '{
          none: !close_i,
          located: located,
          position_epoch: record_q.tag.epoch,
          position_gate: record_q.tag.gate,
          position_boundary: record_q.tag.boundary,
          position_switch: record_q.tag.epoch_switch,
          position_ticked: record_q.kind != REC_TOKEN,
          position_tick: record_q.tag.tick,
          position_tick_channel: record_q.tag.tick_channel,
          several: several,
          epoch: loaded_epoch_i,
          gate: gate_q,
          flags: close_flags,
          delta_count: closing.delta_count,
          delta_time: closing.delta_time
      };

  // outputs
  assign entry_valid_o = entry_valid_q;
  assign entry_o = entry_q;
  assign record_valid_o = record_valid_q;
  assign record_o = record_q;
  assign current_uncal_o = current.uncal;
  assign current_clamp_o = current.clamp;
  assign sample_t_o = distance.delta_time[LSQ_T_W-1:0];
  assign sample_x_o = distance.delta_count[LSQ_X_W-1:0];
  assign several_o = several;

  // a switch that closes no gate still offers its position
  `KT_ASSERT(switch_alone_located, switch_alone_i |-> located && record_q.tag.epoch_switch)

  // The distance is taken against the opening stamp before the records ahead of it have been
  // decided, so a stamp must be at least three cycles behind the previous record.
  `KT_ASSERT_NEVER(stamp_back_to_back,
                   own_valid_i && own_i.kind == REC_STAMP && (entry_valid_q || record_valid_q))

endmodule
