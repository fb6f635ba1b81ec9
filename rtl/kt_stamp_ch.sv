`include "kt_assert.svh"

// Timestamp assembly for one channel.
// A stamp record starts its fine lookup in the cycle it arrives, and the
// registered answer two cycles later is subtracted from the sample cycle on
// its way into the output register. Empty and token records ride the same
// pipeline with a fine value of zero, so every record leaves STAMP_LATENCY
// cycles after it arrived and the channel's order is kept.
module kt_stamp_ch
  import kt_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   cap_valid_i,
  input  kt_cap_t                cap_i,
  output logic                   lookup_valid_o,
  output logic      [CODE_W-1:0] lookup_code_o,
  input  kt_fine_t               lookup_i,
  output logic                   stamp_valid_o,
  output kt_stamp_t              stamp_o,
  output logic                   marker_o
);

  // capture record without its code
  typedef struct packed {
    kt_rec_kind_e        kind;
    kt_tag_t             tag;
    logic [COARSE_W-1:0] sample_cycle;
    logic [COUNT_W-1:0]  count;
    logic                overrange;
    logic                spacing;
    logic                by_stop;
  } record_t;

  logic                 request_valid_q;
  record_t              request_q;
  logic                 assemble_valid_q;
  record_t              assemble_q;
  kt_fine_t             fine;
  logic      [TS_W-1:0] timestamp;
  kt_stamp_t            stamp_d;

  record_t              arrival;

  assign arrival = '{
          kind: cap_i.kind,
          tag: cap_i.tag,
          sample_cycle: cap_i.sample_cycle,
          count: cap_i.count,
          overrange: cap_i.overrange,
          spacing: cap_i.spacing,
          by_stop: cap_i.by_stop
      };

  // fine lookup request
  assign lookup_valid_o = cap_valid_i && (cap_i.kind == REC_STAMP);
  assign lookup_code_o = cap_i.code;

  // valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q  <= 1'b0;
      assemble_valid_q <= 1'b0;
      stamp_valid_o    <= 1'b0;
      marker_o         <= 1'b0;
    end else begin
      request_valid_q  <= cap_valid_i;
      assemble_valid_q <= request_valid_q;
      stamp_valid_o    <= assemble_valid_q;
      marker_o         <= assemble_valid_q && assemble_q.tag.epoch_switch;
    end
  end

  // Empty and token records take a zero fine value. The lookup answer is
  // not defined in a cycle without a request of ours.
  assign fine = (assemble_q.kind == REC_STAMP) ? lookup_i : '0;

  // record payload
  always_ff @(posedge clk_i) begin
    if (cap_valid_i) begin
      request_q <= arrival;
    end
    if (request_valid_q) begin
      assemble_q <= request_q;
    end
    if (assemble_valid_q) begin
      stamp_o <= stamp_d;
    end
  end

  // The lookup answer comes from a register, so the 64-bit subtraction has
  // the whole cycle. The borrow runs into the coarse part.
  assign timestamp = {assemble_q.sample_cycle, FRAC_W'(0)} - TS_W'(fine.fine);

  assign stamp_d = '{
          kind: assemble_q.kind,
          tag: assemble_q.tag,
          ts: timestamp,
          count: assemble_q.count,
          flags: '{
              uncal: fine.uncal,
              clamp: fine.clamp,
              overrange: assemble_q.overrange,
              spacing: assemble_q.spacing,
              by_stop: assemble_q.by_stop,
              bank: fine.bank
          }
      };

`ifndef SYNTHESIS
  // request, lookup and assembly, output
  localparam int unsigned STAMP_LATENCY = 3;

  // what arrived STAMP_LATENCY cycles ago
  typedef struct packed {
    logic               valid;
    kt_rec_kind_e       kind;
    kt_tag_t            tag;
    logic [COUNT_W-1:0] count;
  } trace_t;

  trace_t [STAMP_LATENCY-1:0] trace_q;
  trace_t                     traced;
  logic                       last_seen_q;
  logic   [         TS_W-1:0] last_ts_q;
  logic   [         TS_W-1:0] ts_step;
  logic                       ts_rises;
  logic                       traced_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trace_q     <= '0;
      last_seen_q <= 1'b0;
      last_ts_q   <= '0;
    end else begin
      trace_q[0] <= '{valid: cap_valid_i, kind: cap_i.kind, tag: cap_i.tag, count: cap_i.count};
      for (int stage = 1; stage < STAMP_LATENCY; stage++) begin
        trace_q[stage] <= trace_q[stage-1];
      end
      if (stamp_valid_o && stamp_o.kind == REC_STAMP) begin
        last_seen_q <= 1'b1;
        last_ts_q   <= stamp_o.ts;
      end
    end
  end

  assign traced = trace_q[STAMP_LATENCY-1];
  assign ts_step = stamp_o.ts - last_ts_q;
  assign ts_rises = !ts_step[TS_W-1] && ts_step != '0;

  assign traced_match = stamp_o.kind == traced.kind && stamp_o.tag == traced.tag
      && stamp_o.count == traced.count;
`endif

  // timestamps strictly increase, modulo 2^64
  `KT_ASSERT(stamp_increases,
             (stamp_valid_o && stamp_o.kind == REC_STAMP && last_seen_q) |-> ts_rises)

  // fixed latency, so records leave in arrival order
  `KT_ASSERT(no_record_lost, stamp_valid_o == traced.valid)
  `KT_ASSERT(record_order, stamp_valid_o |-> traced_match)

  `KT_ASSERT(marker_has_switch, marker_o |-> (stamp_valid_o && stamp_o.tag.epoch_switch))

endmodule
