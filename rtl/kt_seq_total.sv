`include "kt_assert.svh"

// Triggers of a channel in totalize gated by its partner's ticks.
// Each tick stamp of the partner arms this channel's edge once the answer to the previous trigger
// has come, and a tick of the partner that sends no trigger closes the open gate. The partner's
// record is taken two cycles after it arrives, after this channel's own record of that cycle, as
// for a time interval partner. A partner record counts only while the active settings are still
// gated totalize by the loaded partner, because once the timebase has switched this channel
// another sequencer may re-arm it, and an old-epoch trigger on top would make two.
module kt_seq_total
  import kt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // the active partner's record entering stage 0
  input logic                 partner_valid_i,
  input kt_stamp_t            partner_stamp_i,
  input logic      [CH_W-1:0] partner_i,
  input logic                 partner_follows_i,

  // this channel's record in its decision cycle, and the settings before and after it
  input logic                    record_valid_i,
  input kt_stamp_t               record_i,
  input logic                    by_partner_i,
  input logic      [EPOCH_W-1:0] epoch_i,
  input logic      [   CH_W-1:0] loaded_partner_i,
  input logic                    next_by_partner_i,
  input logic      [EPOCH_W-1:0] next_epoch_i,
  input logic      [   CH_W-1:0] next_partner_i,
  input logic                    next_fall_edge_i,

  output logic    trig_valid_o,
  output kt_tag_t trig_tag_o,
  output logic    miss_o,
  output logic    quiet_o
);

  logic                 partner_tick;
  logic                 partner_tick_entry_q;
  logic                 partner_tick_q;
  logic                 partner_record;
  logic                 partner_record_entry_q;
  logic                 partner_record_q;
  logic                 partner_miss;
  logic                 partner_miss_late_d;
  logic                 partner_miss_late_q;
  kt_tag_t              partner_tag_entry_q;
  kt_tag_t              partner_tag_q;
  logic    [  CH_W-1:0] partner_entry_q;
  logic    [  CH_W-1:0] partner_q;
  logic                 trig_d;
  logic                 waiting_q;
  logic                 waiting;
  logic    [TICK_W-1:0] own_tick_q;
  logic    [  CH_W-1:0] own_tick_channel_q;
  logic    [TICK_W-1:0] answered_tick_q;
  logic    [  CH_W-1:0] answered_tick_channel_q;
  logic    [TICK_W-1:0] answered_lead;
  logic    [TICK_W-1:0] answer_lead;
  logic    [TICK_W-1:0] stored_lead;
  logic                 behind_q;

  // the partner's tick records
  assign partner_record = partner_valid_i && partner_follows_i && partner_stamp_i.kind != REC_TOKEN
      && partner_stamp_i.tag.kind != TAG_TRIG
      && !(partner_stamp_i.kind == REC_EMPTY && partner_stamp_i.flags.by_stop);
  assign partner_tick = partner_record && partner_stamp_i.kind == REC_STAMP;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partner_tick_entry_q   <= 1'b0;
      partner_tick_q         <= 1'b0;
      partner_record_entry_q <= 1'b0;
      partner_record_q       <= 1'b0;
      partner_miss_late_q    <= 1'b0;
      trig_valid_o           <= 1'b0;
      waiting_q              <= 1'b0;
    end else begin
      partner_tick_entry_q   <= partner_tick;
      partner_tick_q         <= partner_tick_entry_q;
      partner_record_entry_q <= partner_record;
      partner_record_q       <= partner_record_entry_q;
      partner_miss_late_q    <= partner_miss_late_d;
      trig_valid_o           <= trig_d;
      waiting_q              <= waiting || trig_d;
    end
  end

  // A trigger waits for its answer, a record of kind TRIG, before the next one goes out, so that
  // the timebase never holds two when this channel's arms are slower than the partner's ticks.
  // Only a TRIG record of the loaded epoch answers. An older one is a partner's re-arm from before
  // the switch, and every switch record drops whatever trigger was still out.
  assign waiting = waiting_q && !(record_valid_i && ((record_i.tag.kind == TAG_TRIG
      && record_i.tag.epoch == epoch_i) || record_i.tag.epoch_switch));

  assign trig_d = partner_tick_q && !waiting && next_by_partner_i
      && partner_tag_q.epoch == next_epoch_i && partner_q == next_partner_i;

  // A tick of the partner that sends no trigger closes the open gate. It comes after this
  // channel's own record, so when that record is decided in the same cycle the close waits one
  // cycle, which is free because records are at least three cycles apart. Without a record in the
  // cycle the registered settings are the loaded ones.
  assign partner_miss = partner_record_q && !record_valid_i && (!partner_tick_q || waiting_q)
      && by_partner_i && partner_tag_q.epoch == epoch_i && partner_q == loaded_partner_i;
  assign partner_miss_late_d = partner_record_q && record_valid_i && !trig_d && next_by_partner_i
      && partner_tag_q.epoch == next_epoch_i && partner_q == next_partner_i;
  assign miss_o = partner_miss || partner_miss_late_q;

  // Data registers are reset too, so that bits that only ever load constants, and copies that
  // synthesis merges, start alike in the design and its netlist.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partner_tag_entry_q <= '0;
      partner_entry_q     <= '0;
      partner_tag_q       <= '0;
      partner_q           <= '0;
    end else begin
      if (partner_record) begin
        partner_tag_entry_q <= partner_stamp_i.tag;
        partner_entry_q     <= partner_i;
      end
      if (partner_record_entry_q) begin
        partner_tag_q <= partner_tag_entry_q;
        partner_q     <= partner_entry_q;
      end
    end
  end

  // trigger tag, reset because most of its fields are constants
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_tag_o <= '0;
    end else if (trig_d) begin
      trig_tag_o <= '{
          kind: TAG_TRIG,
          epoch: partner_tag_q.epoch,
          gate: partner_tag_q.gate,
          boundary: 1'b0,
          epoch_switch: 1'b0,
          stop: 1'b0,
          fall_edge: next_fall_edge_i,
          stream: partner_tag_q.stream,
          tick: partner_tag_q.tick,
          tick_channel: partner_tag_q.tick_channel,
          late: 1'b0
      };
    end
  end

  logic unused_partner_tag;
  assign unused_partner_tag = ^{
      partner_tag_q.kind,
      partner_tag_q.boundary,
      partner_tag_q.epoch_switch,
      partner_tag_q.stop,
      partner_tag_q.fall_edge,
      partner_tag_q.late,
      partner_stamp_i.ts,
      partner_stamp_i.count,
      partner_stamp_i.flags.uncal,
      partner_stamp_i.flags.clamp,
      partner_stamp_i.flags.overrange,
      partner_stamp_i.flags.spacing,
      partner_stamp_i.flags.bank,
      record_i.ts,
      record_i.count,
      record_i.flags,
      record_i.tag.gate,
      record_i.tag.boundary,
      record_i.tag.stop,
      record_i.tag.fall_edge,
      record_i.tag.stream,
      record_i.tag.late
  };

  // Quiet for background calibration. The counted channel is quiet once the partner's trigger of
  // its latest own tick has been answered, because the partner's record of a tick can still be
  // on its way after this channel's own record of it. The two ticks are compared only when one
  // of them arrives, while both are recent, and an own tick record of the same schedule keeps a
  // lag that was already there. Comparing the stored ticks instead would flip once a silent
  // partner let the own ticks run 2^(TICK_W-1) ahead of the latest answer.
  assign answered_lead = answered_tick_q - record_i.tag.tick;
  assign answer_lead   = record_i.tag.tick - own_tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_tick_q              <= '0;
      own_tick_channel_q      <= '0;
      answered_tick_q         <= '0;
      answered_tick_channel_q <= '0;
      behind_q                <= 1'b0;
    end else if (record_valid_i && record_i.kind != REC_TOKEN) begin
      if (record_i.tag.kind == TAG_TRIG) begin
        if (record_i.tag.epoch == epoch_i) begin
          answered_tick_q         <= record_i.tag.tick;
          answered_tick_channel_q <= record_i.tag.tick_channel;
          behind_q                <= answer_lead[TICK_W-1];
        end
      end else begin
        own_tick_q         <= record_i.tag.tick;
        own_tick_channel_q <= record_i.tag.tick_channel;
        behind_q           <= answered_lead[TICK_W-1]
            || (behind_q && record_i.tag.tick_channel == own_tick_channel_q);
      end
    end
  end

  assign quiet_o = !by_partner_i || (!waiting_q && !behind_q
      && answered_tick_channel_q == own_tick_channel_q);

  // while the stored ticks are near, the kept lag agrees with their difference
  assign stored_lead = answered_tick_q - own_tick_q;
  `KT_ASSERT(behind_near_ticks,
             answered_tick_channel_q == own_tick_channel_q
             && (stored_lead[TICK_W-1:20] == '0 || stored_lead[TICK_W-1:20] == '1)
             |-> behind_q == stored_lead[TICK_W-1])

  `KT_ASSERT_NEVER(partner_miss_on_record, partner_miss_late_q && record_valid_i)

endmodule
