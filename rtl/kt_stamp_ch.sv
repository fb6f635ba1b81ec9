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

  // chunks of the coarse decrements
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = COARSE_W / CHUNK_W;

  logic      [  CHUNKS-1:0] arrival_zero;
  logic                     arrival_below_two;
  logic                     request_valid_q;
  logic      [  CHUNKS-1:0] request_zero_q;
  logic                     request_below_two_q;
  record_t                  request_q;
  logic                     assemble_valid_q;
  record_t                  assemble_q;
  logic      [COARSE_W-1:0] less_one;
  logic      [COARSE_W-1:0] less_two;
  logic      [COARSE_W-1:0] less_one_q;
  logic      [COARSE_W-1:0] less_two_q;
  kt_fine_t                 fine;
  logic      [  FRAC_W-1:0] fraction;
  logic                     fine_low_set;
  logic      [         1:0] coarse_take;
  logic      [COARSE_W-1:0] coarse;
  logic      [    TS_W-1:0] timestamp;
  kt_stamp_t                stamp_d;

  record_t                  arrival;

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

  // The sample cycle less one and less two is worked out in the lookup stage, so the assembly
  // only picks one of three registered values. The decrements go in chunks, and the zero
  // tests that make their borrows are registered on arrival, so no chain spans two chunks.
  always_comb begin
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      arrival_zero[chunk] = cap_i.sample_cycle[chunk*CHUNK_W+:CHUNK_W] == '0;
    end
    arrival_below_two = cap_i.sample_cycle[CHUNK_W-1:0] < CHUNK_W'(2);
  end

  always_comb begin
    logic [CHUNK_W-1:0] part;
    logic               borrow_one;
    logic               borrow_two;

    borrow_one = 1'b1;
    borrow_two = 1'b1;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      part = request_q.sample_cycle[chunk*CHUNK_W+:CHUNK_W];
      if (chunk == 0) begin
        less_one[0+:CHUNK_W] = part - CHUNK_W'(1);
        less_two[0+:CHUNK_W] = part - CHUNK_W'(2);
        borrow_one           = request_zero_q[0];
        borrow_two           = request_below_two_q;
      end else begin
        less_one[chunk*CHUNK_W+:CHUNK_W] = part - CHUNK_W'(borrow_one);
        less_two[chunk*CHUNK_W+:CHUNK_W] = part - CHUNK_W'(borrow_two);
        borrow_one                       = borrow_one && request_zero_q[chunk];
        borrow_two                       = borrow_two && request_zero_q[chunk];
      end
    end
  end

  // record payload
  always_ff @(posedge clk_i) begin
    if (cap_valid_i) begin
      request_q           <= arrival;
      request_zero_q      <= arrival_zero;
      request_below_two_q <= arrival_below_two;
    end
    if (request_valid_q) begin
      assemble_q <= request_q;
      less_one_q <= less_one;
      less_two_q <= less_two;
    end
    if (assemble_valid_q) begin
      stamp_o <= stamp_d;
    end
  end

  // The fine value is below 2^17, so the fraction is its negated lower half and the coarse
  // part loses its upper bit plus the borrow out of the fraction.
  assign fraction     = FRAC_W'(0) - fine.fine[FRAC_W-1:0];
  assign fine_low_set = fine.fine[FRAC_W-1:0] != '0;

  assign coarse_take  = {fine.fine[FINE_W-1], fine_low_set};

  always_comb begin
    case (coarse_take)
      2'b00:   coarse = assemble_q.sample_cycle;
      2'b11:   coarse = less_two_q;
      default: coarse = less_one_q;
    endcase
  end

  assign timestamp = {coarse, fraction};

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

  logic [TS_W-1:0] timestamp_plain;
  assign timestamp_plain = {assemble_q.sample_cycle, FRAC_W'(0)} - TS_W'(fine.fine);
`endif

  // timestamps strictly increase, modulo 2^64
  `KT_ASSERT(stamp_increases,
             (stamp_valid_o && stamp_o.kind == REC_STAMP && last_seen_q) |-> ts_rises)

  // fixed latency, so records leave in arrival order
  `KT_ASSERT(no_record_lost, stamp_valid_o == traced.valid)
  `KT_ASSERT(record_order, stamp_valid_o |-> traced_match)

  // assembly against the plain subtraction
  `KT_ASSERT(less_one_matches,
             assemble_valid_q |-> less_one_q == assemble_q.sample_cycle - COARSE_W'(1))
  `KT_ASSERT(less_two_matches,
             assemble_valid_q |-> less_two_q == assemble_q.sample_cycle - COARSE_W'(2))
  `KT_ASSERT(timestamp_matches, assemble_valid_q |-> timestamp == timestamp_plain)

  `KT_ASSERT(marker_has_switch, marker_o |-> (stamp_valid_o && stamp_o.tag.epoch_switch))

endmodule
